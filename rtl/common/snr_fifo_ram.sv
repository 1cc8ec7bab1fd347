// Synchronous FIFO with the snr_fifo handshake that keeps large arrays in a 1R1W RAM.
module snr_fifo_ram #(
    parameter  int unsigned DEPTH         = 16,
    parameter  int unsigned WIDTH         = 8,
    parameter  type         T             = logic             [WIDTH-1:0],
    // Arrays over this size go to the RAM wrapper.
    parameter  int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned BITS = $bits(T);
  localparam bit USE_RAM = (DEPTH > 2) && ((DEPTH * BITS) > FLOP_MAX_BITS);

  if (USE_RAM) begin : g_ram
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

    // The head and the entry behind it sit in a two-entry output stage, so
    // the RAM's read latency never shows at the output. Entries go to the
    // RAM only while the stage, with the read landing in this cycle, is
    // full or the RAM already holds older ones. At most DEPTH - 2 words are
    // in the RAM, so a read never meets the write of its own word.
    T     [        1:0] stage_q;  // entry 0 is the head
    T                   ram_rdata;
    logic [        1:0] stage_count_q;
    logic [COUNT_W-1:0] ram_count_q;  // written and not yet read
    logic               landing_q;  // read data arrives in this cycle
    logic [  PTR_W-1:0] wr_ptr_q;
    logic [  PTR_W-1:0] rd_ptr_q;
    logic [COUNT_W-1:0] count_q;
    logic               push;
    logic               pop;
    logic               read;
    logic               bypass;
    logic               ram_push;
    logic [        1:0] keep;
    logic [        1:0] filled;

    assign in_ready  = (count_q != COUNT_W'(DEPTH));
    assign out_valid = (count_q != '0);
    assign push      = in_valid && in_ready;
    assign pop       = out_valid && out_ready;
    assign out_data  = stage_q[0];
    assign count     = count_q;

    // ROUTING
    assign keep      = stage_count_q - 2'(pop);
    assign filled    = keep + 2'(landing_q);
    assign read      = (ram_count_q != '0) && (filled != 2'd2);
    assign bypass    = push && (ram_count_q == '0) && (filled != 2'd2);
    assign ram_push  = push && !bypass;

    // OUTPUT STAGE
    // After a pop the entries shift down, then the landing read data and
    // a bypassed push fill the next free places in that order.
    always_ff @(posedge clk) begin
      if (pop && (stage_count_q == 2'd2)) begin
        stage_q[0] <= stage_q[1];
      end else if (landing_q && (keep == 2'd0)) begin
        stage_q[0] <= ram_rdata;
      end else if (bypass && (filled == 2'd0)) begin
        stage_q[0] <= in_data;
      end
      if (landing_q && (keep == 2'd1)) begin
        stage_q[1] <= ram_rdata;
      end else if (bypass && (filled == 2'd1)) begin
        stage_q[1] <= in_data;
      end
    end

    // POINTERS AND COUNTS
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_count_q <= '0;
        ram_count_q   <= '0;
        landing_q     <= 1'b0;
        wr_ptr_q      <= '0;
        rd_ptr_q      <= '0;
        count_q       <= '0;
      end else begin
        stage_count_q <= filled + 2'(bypass);
        landing_q     <= read;
        if (ram_push != read) begin
          ram_count_q <= ram_push ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        if (ram_push) begin
          wr_ptr_q <= (wr_ptr_q == LAST) ? '0 : wr_ptr_q + 1'b1;
        end
        if (read) begin
          rd_ptr_q <= (rd_ptr_q == LAST) ? '0 : rd_ptr_q + 1'b1;
        end
        if (push != pop) begin
          count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
        end
      end
    end

    // STORAGE
    // The RAM is DEPTH words deep, two more than it can hold, so the
    // wrapper's choice between macro and flops follows the same size.
    logic [BITS-1:0] ram_rdata_bits;

    snr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BITS)
    ) u_ram (
        .clk  (clk),
        .we   (ram_push),
        .waddr(wr_ptr_q),
        .wmask('1),
        .wdata(BITS'(in_data)),
        .re   (read),
        .raddr(rd_ptr_q),
        .rdata(ram_rdata_bits)
    );

    assign ram_rdata = T'(ram_rdata_bits);

  end else begin : g_flop
    snr_fifo #(
        .DEPTH(DEPTH),
        .T    (T)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

endmodule

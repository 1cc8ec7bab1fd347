// Output skid FIFO on a 1R1W RAM, with the head read one cycle ahead.
module snr_gemm_skid #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic             empty
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;  // head entry
  logic [  PTR_W-1:0] rd_ptr_next;
  logic [COUNT_W-1:0] count_q;  // written in earlier cycles, not popped
  logic               head_valid_q;
  logic               push;
  logic               pop;
  logic               read;

  assign in_ready    = (count_q != COUNT_W'(DEPTH));
  assign push        = in_valid && in_ready;
  assign pop         = head_valid_q && out_ready;
  assign rd_ptr_next = (rd_ptr_q == LAST) ? '0 : rd_ptr_q + 1'b1;

  // HEAD READ
  // The head is read again in every cycle it is not taken, because the
  // macro's read data is defined only in the cycle after a read. An entry
  // written in this cycle is read from the next one on, so a read never
  // meets the write of its own word.
  assign read        = (count_q - COUNT_W'(pop)) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_next;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      head_valid_q <= read;
    end
  end

  // STORAGE
  snr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr_q),
      .wmask('1),
      .wdata(in_data),
      .re   (read),
      .raddr(pop ? rd_ptr_next : rd_ptr_q),
      .rdata(out_data)
  );

  assign out_valid = head_valid_q;
  assign empty     = (count_q == '0);

endmodule

// Corner turn: rows of a square block in, its columns out, one vector a cycle.
module snr_corner_turn #(
    parameter  int unsigned N     = 8,
    parameter  int unsigned W     = 16,
    localparam int unsigned VEC_W = N * W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             ctl_turn_clear,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [VEC_W-1:0] in_data,
    input  logic             in_last,         // last row of the stream, closes a block
    output logic             out_valid,
    input  logic             out_ready,
    output logic [VEC_W-1:0] out_data
);

  localparam int unsigned LOG = $clog2(N);
  localparam int unsigned FLOP_MAX_BITS = 4096;  // larger blocks go to RAM banks
  localparam bit USE_BANKS = (N * N * W) > FLOP_MAX_BITS;

  // A block is stored in the place the previous block leaves, one row in
  // and one column out per shift. Output j of a block is its column N-1-j.
  logic [VEC_W-1:0] column;

  // CONTROL
  logic             across_q;  // block shifts in from the left (layout B in banks)
  logic [  LOG-1:0] count_q;  // shifts done in this block
  logic             fifo_valid;
  logic             holding_q;  // square holds a full block to send
  logic             flushing_q;  // no rows left, shift in zeros
  logic             out_space;
  logic             shift;
  logic             block_end;

  // The shift enable reaches every cell of the square, so it depends on
  // registers only: the output FIFO's room, not on the reader's ready.
  assign in_ready  = !flushing_q && (!holding_q || out_space);
  assign shift     = (flushing_q || in_valid) && (!holding_q || out_space);
  assign block_end = shift && (count_q == LOG'(N - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      across_q   <= 1'b0;
      count_q    <= '0;
      holding_q  <= 1'b0;
      flushing_q <= 1'b0;
    end else if (ctl_turn_clear) begin
      across_q   <= 1'b0;
      count_q    <= '0;
      holding_q  <= 1'b0;
      flushing_q <= 1'b0;
    end else begin
      if (shift) begin
        count_q <= count_q + 1'b1;
      end
      if (block_end) begin
        across_q   <= !across_q;
        holding_q  <= !flushing_q;
        flushing_q <= !flushing_q && in_last;
      end
    end
  end

  // STORAGE
  if (!USE_BANKS) begin : g_square
    // One register square serves both blocks in flight. Its shift
    // direction alternates per block: a block shifted in downwards leaves
    // to the right, column by column, while the next block enters from the
    // left, and the other way round.
    logic [    W-1:0] cell_q[N][N];
    logic [VEC_W-1:0] fill;

    assign fill = flushing_q ? '0 : in_data;

    for (genvar r = 0; r < N; r++) begin : g_row
      for (genvar c = 0; c < N; c++) begin : g_col
        logic [W-1:0] from_left;
        logic [W-1:0] from_above;

        if (c == 0) begin : g_left_edge
          assign from_left = fill[r*W+:W];
        end else begin : g_left_cell
          assign from_left = cell_q[r][c-1];
        end

        if (r == 0) begin : g_top_edge
          assign from_above = fill[c*W+:W];
        end else begin : g_top_cell
          assign from_above = cell_q[r-1][c];
        end

        always_ff @(posedge clk) begin
          if (shift) begin
            cell_q[r][c] <= across_q ? from_left : from_above;
          end
        end
      end
    end

    always_comb begin
      for (int e = 0; e < N; e++) begin
        column[e*W+:W] = across_q ? cell_q[N-1-e][N-1] : cell_q[N-1][N-1-e];
      end
    end

  end else begin : g_banks
    // Element (r, c) of a block sits in bank (r + c) mod N, so a row and a
    // column each take one word of every bank. Blocks alternate between
    // two layouts, A at address r and B in bank (-r - c - 2) mod N at
    // address N-1-c, so that row k of a block is written exactly where
    // column N-1-k of the block before it was read. Each column is read one
    // cycle ahead of its shift, and the last row of a block stays in flops
    // because the block's first column is read in the cycle that row
    // arrives. N must be a power of two for the address arithmetic.
    localparam logic [LOG-1:0] LAST_STEP = LOG'(N - 1);

    logic [    N-1:0][W-1:0] last_row_q;
    logic                    writing;
    logic                    reading;
    logic                    read_b;  // block read has layout B
    logic [  LOG-1:0]        read_step;
    logic [  LOG-1:0]        write_turn;
    logic [  LOG-1:0]        read_turn;
    logic [VEC_W-1:0]        write_order;
    logic [VEC_W-1:0]        bank_wdata;
    logic [VEC_W-1:0]        bank_rdata;
    logic [VEC_W-1:0]        turned;

    assign writing   = shift && !flushing_q && (count_q != LAST_STEP);
    assign reading   = block_end ? !flushing_q : holding_q;
    assign read_b    = block_end ? across_q : !across_q;
    assign read_step = count_q + LOG'(shift);

    // WRITE ROTATION
    // Bank b takes element (b - k) mod N of row k in layout A, and element
    // (-b - k - 2) mod N in layout B, which is the reversed row turned by k + 1.
    always_comb begin
      for (int e = 0; e < N; e++) begin
        write_order[e*W+:W] = across_q ? in_data[(N-1-e)*W+:W] : in_data[e*W+:W];
      end
      write_turn = across_q ? count_q + 1'b1 : LOG'(0) - count_q;
      bank_wdata = write_order;
      for (int s = 0; s < LOG; s++) begin
        if (write_turn[s]) begin
          bank_wdata = (bank_wdata >> (W << s)) | (bank_wdata << (VEC_W - (W << s)));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (block_end && !flushing_q) begin
        last_row_q <= in_data;
      end
    end

    // BANKS
    for (genvar b = 0; b < N; b++) begin : g_bank
      logic [LOG-1:0] waddr;
      logic [LOG-1:0] raddr;

      assign waddr = across_q ? LOG'(b) + count_q + 1'b1 : count_q;
      assign raddr = read_b ? read_step : LOG'(b) + read_step + 1'b1;

      snr_ram_1r1w #(
          .DEPTH(N),
          .WIDTH(W),
          .BANK (1'b1)
      ) u_ram (
          .clk  (clk),
          .we   (writing),
          .waddr(waddr),
          .wmask('1),
          .wdata(bank_wdata[b*W+:W]),
          .re   (reading),
          .raddr(raddr),
          .rdata(bank_rdata[b*W+:W])
      );
    end

    // READ ROTATION
    // Row e of column N-1-k is in bank (e - k - 1) mod N in layout A and in
    // bank (k - 1 - e) mod N in layout B. Row N-1 comes from the flops.
    always_comb begin
      read_turn = across_q ? LOG'(0) - count_q - 1'b1 : count_q;
      turned    = bank_rdata;
      for (int s = 0; s < LOG; s++) begin
        if (read_turn[s]) begin
          turned = (turned >> (W << s)) | (turned << (VEC_W - (W << s)));
        end
      end
      for (int e = 0; e < N; e++) begin
        column[e*W+:W] = across_q ? turned[e*W+:W] : turned[(N-1-e)*W+:W];
      end
      column[(N-1)*W+:W] = last_row_q[LAST_STEP-count_q];
    end
  end

  // OUTPUT
  logic [1:0] out_count;

  snr_fifo #(
      .DEPTH(2),
      .WIDTH(VEC_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (shift && holding_q),
      .in_ready (out_space),
      .in_data  (column),
      .out_valid(fifo_valid),
      .out_ready(out_ready || ctl_turn_clear),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_valid = fifo_valid && !ctl_turn_clear;

  logic unused_count;
  assign unused_count = ^out_count;

endmodule

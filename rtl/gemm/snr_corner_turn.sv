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

  // One register square serves both blocks in flight. Its shift direction
  // alternates per block: a block shifted in downwards leaves to the right,
  // column by column, while the next block enters from the left, and the
  // other way round. Output j of a block is lane N-1-j.
  logic [  W-1:0] cell_q                                          [N][N];

  // CONTROL
  logic           across_q;  // block shifts in from the left
  logic [LOG-1:0] count_q;  // shifts done in this block
  logic           fifo_valid;
  logic           holding_q;  // square holds a full block to send
  logic           flushing_q;  // no rows left, shift in zeros
  logic           out_space;
  logic           shift;
  logic           block_end;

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

  // SQUARE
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

  // OUTPUT
  logic [VEC_W-1:0] column;
  logic [      1:0] out_count;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      column[e*W+:W] = across_q ? cell_q[N-1-e][N-1] : cell_q[N-1][N-1-e];
    end
  end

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

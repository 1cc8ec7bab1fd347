// Assertions for snr_corner_turn: blocks close on the last row, columns match a shift square, outputs hold.
module snr_corner_turn_chk #(
    parameter  int unsigned N     = 8,
    parameter  int unsigned W     = 16,
    localparam int unsigned LOG   = $clog2(N),
    localparam int unsigned VEC_W = N * W
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic             in_ready,
    input logic             in_last,
    input logic [VEC_W-1:0] in_data,
    input logic             shift,
    input logic             across,
    input logic [VEC_W-1:0] column,
    input logic [  LOG-1:0] count,
    input logic             flushing,
    input logic             holding,
    input logic             out_valid,
    input logic             out_ready,
    input logic [VEC_W-1:0] out_data
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_last_closes_block :
  assert property (in_valid && in_ready && in_last |-> count == LOG'(N - 1));
  a_flush_holds :
  assert property (flushing |-> holding);
  a_out_hold :
  assert property (out_valid && !out_ready |=> clear || (out_valid && $stable(out_data)));

  // SHIFT SQUARE
  // A square of registers that shifts rows in and columns out, with its
  // direction alternating per block, gives every column the RTL must send.
  logic [    W-1:0] shadow_q      [N][N];
  logic [VEC_W-1:0] shadow_fill;
  logic [VEC_W-1:0] shadow_column;

  assign shadow_fill = flushing ? '0 : in_data;

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int r = 0; r < N; r++) begin
        for (int c = 0; c < N; c++) begin
          if (across) begin
            shadow_q[r][c] <= (c == 0) ? shadow_fill[r*W+:W] : shadow_q[r][c-1];
          end else begin
            shadow_q[r][c] <= (r == 0) ? shadow_fill[c*W+:W] : shadow_q[r-1][c];
          end
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < N; e++) begin
      shadow_column[e*W+:W] = across ? shadow_q[N-1-e][N-1] : shadow_q[N-1][N-1-e];
    end
  end

  a_column :
  assert property (shift && holding |-> column == shadow_column);

endmodule

bind snr_corner_turn snr_corner_turn_chk #(
    .N(N),
    .W(W)
) u_snr_corner_turn_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_turn_clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_last  (in_last),
    .in_data  (in_data),
    .shift    (shift),
    .across   (across_q),
    .column   (column),
    .count    (count_q),
    .flushing (flushing_q),
    .holding  (holding_q),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

// Assertions for snr_fifo.
module snr_fifo_chk #(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned DATA_W  = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ DATA_W-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // OCCUPANCY
  // The bound is the full range of the count when DEPTH + 1 is a power of two.
  // verilator lint_off CMPCONST
  a_count_range :
  assert property (count <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  a_valid_count :
  assert property (out_valid == (count != '0));
  a_ready_count :
  assert property (in_ready == (count != COUNT_W'(DEPTH)));
  a_count_step :
  assert property (count == $past(
      count
  ) + COUNT_W'($past(
      in_valid && in_ready
  )) - COUNT_W'($past(
      out_valid && out_ready
  )));

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_no_x :
  assert property (!$isunknown({in_valid, out_ready}));

endmodule

bind snr_fifo snr_fifo_chk #(
    .DEPTH (DEPTH),
    .DATA_W($bits(T))
) u_snr_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

// Assertions for snr_fifo.
module snr_fifo_chk #(
    parameter  int unsigned DEPTH   = 2,
    parameter  type         T       = logic,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input T                   out_data,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OCCUPANCY
  a_count_range : assert property (count <= COUNT_W'(DEPTH));
  a_valid_count : assert property (out_valid == (count != '0));
  a_ready_count : assert property (in_ready == (count != COUNT_W'(DEPTH)));
  a_count_step :
  assert property (count == $past(
      count
  ) + COUNT_W'($past(
      in_valid && in_ready
  )) - COUNT_W'($past(
      out_valid && out_ready
  )));

  // OUTPUT HANDSHAKE
  a_out_hold : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_no_x : assert property (!$isunknown({in_valid, out_ready}));

endmodule

bind snr_fifo snr_fifo_chk #(
    .DEPTH(DEPTH),
    .T    (T)
) u_snr_fifo_chk (.*);

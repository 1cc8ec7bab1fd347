// Assertions for snr_spad_fence.
module snr_spad_fence_chk
  import snr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_UNITS-1:0] unit_rsp_valid,
    input logic [NUM_UNITS-1:0] unit_room,
    input logic [NUM_UNITS-1:0] unit_held,
    input logic [NUM_UNITS-1:0] unit_release,
    input logic                 ctl_rsp_valid,
    input logic                 ctl_held,
    input logic                 ctl_release
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // A unit answers once per op and the command processor counts an op as
  // held until its answer was passed on, so a held response is never
  // overwritten.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    a_no_overrun :
    assert property (unit_rsp_valid[u] |-> unit_room[u]);
    a_release_held :
    assert property (unit_release[u] |-> unit_held[u]);
  end

  a_ctl_no_overrun :
  assert property (ctl_rsp_valid |-> !ctl_held);
  a_ctl_release_held :
  assert property (ctl_release |-> ctl_held);

endmodule

bind snr_spad_fence snr_spad_fence_chk u_snr_spad_fence_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .unit_rsp_valid(unit_fence_rsp_valid),
    .unit_room     ({g_unit[4].room, g_unit[3].room, g_unit[2].room, g_unit[1].room, g_unit[0].room}),
    .unit_held     ({g_unit[4].held, g_unit[3].held, g_unit[2].held, g_unit[1].held, g_unit[0].held}),
    .unit_release  (fence_cp_rsp_valid),
    .ctl_rsp_valid (dma_fence_ctl_rsp_valid),
    .ctl_held      (ctl_held_q),
    .ctl_release   (fence_cp_ctl_rsp_valid)
);

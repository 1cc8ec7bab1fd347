// Assertions for snr_gemm_fetch: read data only for reads in flight, and always room for it.
module snr_gemm_fetch_chk #(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rsp_valid,
    input logic               rsp_pending,
    input logic               push,
    input logic               push_ready,
    input logic [COUNT_W-1:0] reserved,
    input logic [COUNT_W-1:0] fifo_count,
    input logic               walk_valid,
    input logic               walk_ready
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_rsp_in_flight :
  assert property (rsp_valid |-> rsp_pending);
  a_push_room :
  assert property (push |-> push_ready);
  a_reserved_bound :
  assert property (reserved <= COUNT_W'(DEPTH));
  a_reserved_covers :
  assert property (fifo_count <= reserved);
  a_entry_hold :
  assert property (walk_valid && !walk_ready |=> walk_valid);

endmodule

bind snr_gemm_fetch snr_gemm_fetch_chk #(
    .DEPTH(DEPTH)
) u_snr_gemm_fetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rsp_valid  (spad_fetch_rsp_valid),
    .rsp_pending(read_meta_valid),
    .push       (meta_q.valid),
    .push_ready (fifo_in_ready),
    .reserved   (reserved_q),
    .fifo_count (fifo_count),
    .walk_valid (walk_fetch_valid),
    .walk_ready (fetch_walk_ready)
);

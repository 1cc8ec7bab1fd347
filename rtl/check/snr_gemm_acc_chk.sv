// Assertions for snr_gemm_acc: no 48-bit accumulator add overflows, and the ring turns only for a column inside N.
module snr_gemm_acc_chk #(
    parameter int unsigned ACC_W = 48
) (
    input logic             clk,
    input logic             rst_n,
    input logic             col_acc_valid,
    input logic             col_acc_kfirst,
    input logic             col_acc_live,
    input logic             col_acc_row,
    input logic [ACC_W-1:0] prior,
    input logic [ACC_W-1:0] addend,
    input logic [ACC_W-1:0] sum,
    input logic [ACC_W-1:0] ring_head,
    input logic [ACC_W-1:0] ring_tail
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Two operands of one sign with a sum of the other sign have wrapped.
  a_no_wrap :
  assert property (col_acc_valid |->
      !((prior[ACC_W-1] == addend[ACC_W-1]) && (sum[ACC_W-1] != prior[ACC_W-1])));
  a_first_clean :
  assert property (col_acc_valid && col_acc_kfirst |-> prior == '0);
  a_live_in_row :
  assert property (col_acc_live |-> col_acc_row);
  a_ring_hold :
  assert property (!col_acc_row |=> $stable(ring_head) && $stable(ring_tail));
  a_no_x :
  assert property (!$isunknown({col_acc_valid, col_acc_kfirst, col_acc_live, col_acc_row}));

endmodule

bind snr_gemm_acc snr_gemm_acc_chk #(
    .ACC_W(ACC_W)
) u_snr_gemm_acc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .col_acc_valid (turn),
    .col_acc_kfirst(col_acc_kfirst),
    .col_acc_live  (col_acc_live),
    .col_acc_row   (col_acc_valid && col_acc_used),
    .prior         (prior),
    .addend        (addend),
    .sum           (sum),
    .ring_head     (ring_q[0]),
    .ring_tail     (ring_q[ARRAY-1])
);

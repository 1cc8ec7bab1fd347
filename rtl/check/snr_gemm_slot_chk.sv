// Assertions for snr_gemm_slot: credits stay in range, rows are taken only when present, and the slot register loads only for its slot.
module snr_gemm_slot_chk
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY    = 8,
    localparam int unsigned CREDIT_W = $clog2(gemm_skid_lines(ARRAY) + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CREDIT_W-1:0] credit,
    input logic                act_valid,
    input logic                act_ready,
    input logic                wgt_valid,
    input logic                wgt_ready,
    input logic                swap,
    input logic                acc,
    input logic [   ARRAY-1:0] capture,
    input logic [ARRAY*16-1:0] act_data,
    input logic [ARRAY*16-1:0] wgt_data
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_credit_bound :
  assert property (credit <= CREDIT_W'(gemm_skid_lines(ARRAY)));
  a_act_present :
  assert property (act_ready |-> act_valid);
  a_wgt_present :
  assert property (wgt_ready |-> wgt_valid);
  a_capture_onehot :
  assert property ($onehot0(capture));
  a_swap_on_row :
  assert property (swap |-> acc);

  // SLOT REGISTER
  // The data loads in the same edge as its tag, so it may differ from the
  // previous cycle only where the tag is set.
  a_act_hold :
  assert property (!acc |-> $stable(act_data));
  a_wgt_hold :
  assert property ((capture == '0) |-> $stable(wgt_data));

endmodule

bind snr_gemm_slot snr_gemm_slot_chk #(
    .ARRAY(ARRAY)
) u_snr_gemm_slot_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .credit   (credit_q),
    .act_valid(act_slot_valid),
    .act_ready(slot_act_ready),
    .wgt_valid(wgt_slot_valid),
    .wgt_ready(slot_wgt_ready),
    .swap     (slot_arr_swap_s0),
    .acc      (slot_arr_acc_s0),
    .capture  (slot_arr_capture_s0),
    .act_data (slot_arr_act_s0),
    .wgt_data (slot_arr_wgt_s0)
);

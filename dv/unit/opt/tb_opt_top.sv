// Optimizer testbench top: splits the op and scratchpad structs for the C++ harness.
module tb_opt_top
  import snr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   op_valid,
    output logic                   op_ready,
    input  logic [  LINE_BITS-1:0] op_line,
    input  logic [           31:0] op_start,
    input  logic [SPAD_LINE_W-1:0] win_base,
    input  logic [SPAD_LINE_W-1:0] win_limit,
    input  logic                   stop,
    output logic                   rsp_valid,
    output logic [            1:0] rsp_status,
    output logic [           31:0] rsp_next,
    output logic [            7:0] rsp_err,
    output logic                   rsp_sat,
    output logic                   r_valid,
    input  logic                   r_ready,
    output logic [SPAD_LINE_W-1:0] r_line,
    output logic                   r_write,
    input  logic                   r_rsp_valid,
    input  logic [  LINE_BITS-1:0] r_rsp_data,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [SPAD_LINE_W-1:0] w_line,
    output logic                   w_write,
    output logic [ LINE_BYTES-1:0] w_mask,
    output logic [  LINE_BITS-1:0] w_data,
    input  logic                   train_start,
    input  logic [           31:0] lr,
    input  logic [           31:0] mu,
    input  logic [           31:0] scale,
    output logic [           63:0] norm,
    output logic                   norm_sat,
    output logic                   busy
);

  unit_op_t  op;
  unit_rsp_t rsp;
  spad_req_t r_req;
  spad_req_t w_req;

  always_comb begin
    op           = '0;
    op.op        = op_line;
    op.cls       = CLS_TRAIN;
    op.start     = op_start;
    op.win_base  = win_base;
    op.win_limit = win_limit;
  end

  assign rsp_status = rsp.status;
  assign rsp_next   = rsp.next;
  assign rsp_err    = rsp.err;
  assign rsp_sat    = rsp.sat;
  assign r_line     = r_req.line;
  assign r_write    = r_req.write;
  assign w_line     = w_req.line;
  assign w_write    = w_req.write;
  assign w_mask     = w_req.mask;
  assign w_data     = w_req.data;

  snr_opt u_opt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_opt_op_valid     (op_valid),
      .opt_cp_op_ready     (op_ready),
      .cp_opt_op           (op),
      .cp_opt_stop         (stop),
      .opt_cp_rsp_valid    (rsp_valid),
      .opt_cp_rsp          (rsp),
      .opt_spad_r_req_valid(r_valid),
      .spad_opt_r_req_ready(r_ready),
      .opt_spad_r_req      (r_req),
      .spad_opt_r_rsp_valid(r_rsp_valid),
      .spad_opt_r_rsp_data (r_rsp_data),
      .opt_spad_w_req_valid(w_valid),
      .spad_opt_w_req_ready(w_ready),
      .opt_spad_w_req      (w_req),
      .cp_opt_train_start  (train_start),
      .cp_opt_lr           (lr),
      .cp_opt_mu           (mu),
      .cp_opt_scale        (scale),
      .opt_cp_norm         (norm),
      .opt_cp_norm_sat     (norm_sat),
      .opt_cp_busy         (busy)
  );

  // The request fields that a read or a write never uses.
  logic unused;
  assign unused = ^{r_req.mask, r_req.data, rsp.ctx};

endmodule

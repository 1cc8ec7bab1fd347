// Testbench shell around snr_vec with the packed op and request structs opened into plain ports.
module tb_vec
  import snr_pkg::*;
#(
    parameter int unsigned VEC_LANES = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // op port
    input  logic                 op_valid,
    output logic                 op_ready,
    input  logic [        511:0] op_line,
    input  logic                 op_cls,
    input  logic [         31:0] op_start,
    input  logic [          7:0] op_ctx,
    input  logic [         15:0] op_win_base,
    input  logic [         15:0] op_win_limit,
    input  logic                 op_stop,
    output logic                 rsp_valid,
    output logic [          1:0] rsp_status,
    output logic [         31:0] rsp_next,
    output logic [          7:0] rsp_ctx,
    output logic [          7:0] rsp_err,
    output logic                 rsp_sat,
    // scratchpad read
    output logic                 rd_valid,
    input  logic                 rd_ready,
    output logic [         15:0] rd_line,
    output logic                 rd_write,
    input  logic                 rd_rsp_valid,
    input  logic [LINE_BITS-1:0] rd_rsp_data,
    // scratchpad write
    output logic                 wr_valid,
    input  logic                 wr_ready,
    output logic [         15:0] wr_line,
    output logic                 wr_write,
    output logic [         63:0] wr_mask,
    output logic [LINE_BITS-1:0] wr_data,
    // training state
    input  logic                 train_start,
    output logic [         63:0] loss,
    output logic                 loss_sat,
    output logic [         23:0] table_status,
    output logic                 busy
);

  unit_op_t  op;
  unit_rsp_t rsp;
  spad_req_t rd_req;
  spad_req_t wr_req;

  assign op = '{
          op: op_line,
          cls: job_class_e'(op_cls),
          start: op_start,
          ctx: op_ctx,
          win_base: op_win_base,
          win_limit: op_win_limit
      };

  snr_vec #(
      .VEC_LANES(VEC_LANES)
  ) u_vec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_vec_op_valid     (op_valid),
      .vec_cp_op_ready     (op_ready),
      .cp_vec_op           (op),
      .cp_vec_stop         (op_stop),
      .vec_cp_rsp_valid    (rsp_valid),
      .vec_cp_rsp          (rsp),
      .vec_spad_r_req_valid(rd_valid),
      .spad_vec_r_req_ready(rd_ready),
      .vec_spad_r_req      (rd_req),
      .spad_vec_r_rsp_valid(rd_rsp_valid),
      .spad_vec_r_rsp_data (rd_rsp_data),
      .vec_spad_w_req_valid(wr_valid),
      .spad_vec_w_req_ready(wr_ready),
      .vec_spad_w_req      (wr_req),
      .cp_vec_train_start  (train_start),
      .vec_cp_loss         (loss),
      .vec_cp_loss_sat     (loss_sat),
      .vec_cp_table_status (table_status),
      .vec_cp_busy         (busy)
  );

  assign rsp_status = rsp.status;
  assign rsp_next   = rsp.next;
  assign rsp_ctx    = rsp.ctx;
  assign rsp_err    = rsp.err;
  assign rsp_sat    = rsp.sat;
  assign rd_line    = rd_req.line;
  assign rd_write   = rd_req.write;
  assign wr_line    = wr_req.line;
  assign wr_write   = wr_req.write;
  assign wr_mask    = wr_req.mask;
  assign wr_data    = wr_req.data;

  logic unused;
  assign unused = ^{rd_req.mask, rd_req.data};

endmodule

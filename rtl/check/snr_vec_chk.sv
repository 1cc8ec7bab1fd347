// Assertions for snr_vec: op and scratchpad handshakes, queues and accumulator ranges.
module snr_vec_chk
  import snr_pkg::*;
  import snr_vec_pkg::*;
#(
    parameter int unsigned VEC_LANES = 4
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned LANE_LOG2 = $clog2(VEC_LANES);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // OP PORT
  a_rsp_pulse :
  assert property (snr_vec.vec_cp_rsp_valid |=> !snr_vec.vec_cp_rsp_valid);
  a_ready_idle :
  assert property (snr_vec.vec_cp_op_ready |-> !snr_vec.vec_cp_busy);
  a_rsp_busy :
  assert property (snr_vec.vec_cp_rsp_valid |-> !snr_vec.vec_cp_busy);
  a_rsp_status :
  assert property (snr_vec.vec_cp_rsp_valid |->
                   ((snr_vec.vec_cp_rsp.status == RSP_ERROR) == (snr_vec.vec_cp_rsp.err != ERR_NONE)));
  a_stop_ctx :
  assert property (snr_vec.vec_cp_rsp_valid && (snr_vec.vec_cp_rsp.status == RSP_STOPPED) |->
                   snr_vec.vec_cp_rsp.ctx[7]);
  a_stop_group :
  assert property (snr_vec.vec_cp_rsp_valid && (snr_vec.vec_cp_rsp.status == RSP_STOPPED) |->
                   (((snr_vec.vec_cp_rsp.next - snr_vec.u_ctrl.op_q.start) % GROUP_ROWS) == 0));
  a_no_x :
  assert property (!$isunknown(
      {
        snr_vec.vec_cp_op_ready,
        snr_vec.vec_cp_rsp_valid,
        snr_vec.vec_spad_r_req_valid,
        snr_vec.vec_spad_w_req_valid,
        snr_vec.vec_cp_busy
      }
  ));

  // SCRATCHPAD REQUESTS
  // A request holds its line and data until it is granted.
  a_rd_hold :
  assert property (snr_vec.vec_spad_r_req_valid && !snr_vec.spad_vec_r_req_ready |=>
                   snr_vec.vec_spad_r_req_valid && $stable(
      snr_vec.vec_spad_r_req
  ));
  a_wr_hold :
  assert property (snr_vec.vec_spad_w_req_valid && !snr_vec.spad_vec_w_req_ready |=>
                   snr_vec.vec_spad_w_req_valid && $stable(
      snr_vec.vec_spad_w_req
  ));
  a_rd_is_read :
  assert property (snr_vec.vec_spad_r_req_valid |-> !snr_vec.vec_spad_r_req.write);
  a_wr_whole_line :
  assert property (snr_vec.vec_spad_w_req_valid |->
                   snr_vec.vec_spad_w_req.write && (snr_vec.vec_spad_w_req.mask == '1));
  a_wr_in_window :
  assert property (snr_vec.vec_spad_w_req_valid |->
                   (snr_vec.vec_spad_w_req.line >= snr_vec.u_ctrl.op_q.win_base) &&
                   (snr_vec.vec_spad_w_req.line < snr_vec.u_ctrl.op_q.win_limit));
  a_rd_in_window :
  assert property (snr_vec.vec_spad_r_req_valid |->
                   (snr_vec.vec_spad_r_req.line >= snr_vec.u_ctrl.op_q.win_base) &&
                   (snr_vec.vec_spad_r_req.line < snr_vec.u_ctrl.op_q.win_limit));

  // RESPONSE QUEUE
  // Space was reserved before each request, so a response always finds room.
  a_rsp_room :
  assert property (snr_vec.spad_vec_r_rsp_valid |-> snr_vec.u_rd.data_in_ready);
  a_tag_room :
  assert property (snr_vec.u_rd.load |-> snr_vec.u_rd.tag_in_ready);
  a_used_range :
  assert property (32'(snr_vec.u_rd.used_q) <= RD_DEPTH);
  a_no_write_when_idle :
  assert property (!snr_vec.vec_cp_busy |-> !snr_vec.vec_spad_w_req_valid && !snr_vec.vec_spad_r_req_valid);

  // WRITE QUEUES
  a_wq_lane_room :
  assert property (snr_vec.u_wasm.push[0] |-> snr_vec.u_wasm.q_in_ready[0]);
  a_wq_lane_room1 :
  assert property (snr_vec.u_wasm.push[1] |-> snr_vec.u_wasm.q_in_ready[1]);
  a_rstd_sat_in_op :
  assert property (snr_vec.rstd_sat |-> (snr_vec.u_ctrl.state_q == snr_vec.u_ctrl.C_RUN));

  // LANE ISSUE
  a_issue_lines :
  assert property (snr_vec.u_seq.issue |-> snr_vec.u_seq.lines_ok);
  a_take_ready :
  assert property (snr_vec.norm_take |-> snr_vec.norm_ready[snr_vec.norm_take_slot]);

  // PHASE ORDER
  // The lane walk starts a group only after the read walk has, and stops
  // where it stopped.
  a_walk_follows :
  assert property (snr_vec.u_seq.walk_started <= snr_vec.u_rd.lead_started);
  a_walk_stop_same :
  assert property (snr_vec.u_seq.walk_stopped |->
                   snr_vec.u_rd.lead_stopped && (snr_vec.u_seq.walk_stop_row == snr_vec.u_rd.walk_stop_row));
  a_walk_pass_range :
  assert property (snr_vec.u_seq.walk_valid |-> (snr_vec.u_seq.walk_pass <= fn_last_pass(snr_vec.fn)));

  // PER-ROW MATH
  // A slot gets its next scalars only after its row took the last ones,
  // so a slot is never reused by a row sixteen later while still in use.
  a_slot_free :
  assert property (snr_vec.u_norm.counts |-> !snr_vec.u_norm.ready_q[snr_vec.u_norm.late.tag.slot]);
  a_rstd_room :
  assert property (snr_vec.rstd_valid |-> snr_vec.rstd_ready);
  a_rstd_credit :
  assert property (32'(snr_vec.u_seq.rstd_used_q) <= RSTD_DEPTH);
  a_rstd_credit_covers :
  assert property (32'(snr_vec.u_wasm.rstd_count) <= 32'(snr_vec.u_seq.rstd_used_q));
  a_mul_latency :
  assert property ((snr_vec.u_norm.u_mul.LATENCY == snr_vec.u_norm.MUL_LAT) &&
                   (snr_vec.u_norm.u_look.u_mul.LATENCY == snr_vec.u_norm.u_look.MUL_LAT));
  a_rstd_line_held :
  assert property (snr_vec.load_write |-> (snr_vec.fn == VEC_LN_BWD));

  // ROW ACCUMULATORS
  // Each add is checked one bit wider, so a wrap would show as a changed sign.
  logic signed [ SUM_ACC_W:0] sum_wide;
  logic signed [SUMB_ACC_W:0] sumb_wide;

  assign sum_wide  = (SUM_ACC_W + 1)'(snr_vec.u_red.acc_sum_q) +
                     (SUM_ACC_W + 1)'(snr_vec.u_red.sum_q[LANE_LOG2][0]);
  assign sumb_wide = (SUMB_ACC_W + 1)'(snr_vec.u_red.acc_sumb_q) +
                     (SUMB_ACC_W + 1)'(snr_vec.u_red.sumb_q[LANE_LOG2][0]);

  a_sum_no_wrap :
  assert property (snr_vec.u_red.chunk_in |-> (sum_wide[SUM_ACC_W] == sum_wide[SUM_ACC_W-1]));
  a_sumb_no_wrap :
  assert property (snr_vec.u_red.chunk_in |-> (sumb_wide[SUMB_ACC_W] == sumb_wide[SUMB_ACC_W-1]));
  a_loss_sat_holds_max :
  assert property (snr_vec.vec_cp_loss_sat |-> (snr_vec.vec_cp_loss == '1));
  a_loss_sum_positive :
  assert property (snr_vec.u_red.loss_add_q |-> !snr_vec.u_red.result.sum_a[SUM_ACC_W-1]);
  a_loss_monotone :
  assert property (!$past(
      snr_vec.cp_vec_train_start
  ) |-> (snr_vec.vec_cp_loss >= $past(
      snr_vec.vec_cp_loss
  )));

  // The running max and min start from the extremes, so a valid lane
  // always replaces them.
  a_max_order :
  assert property (snr_vec.u_red.result_valid && (snr_vec.fn == VEC_LN_FWD) &&
                   (snr_vec.u_red.result.pass == 2'd0) |->
                   (snr_vec.u_red.result.min <= snr_vec.u_red.result.max));

  // TABLES
  a_tload_exclusive :
  assert property ((snr_vec.tw_exp || snr_vec.tw_gelu) |-> snr_vec.tload);
  a_active_valid_after_load :
  assert property (snr_vec.u_tables.state_q == snr_vec.u_tables.T_COMMIT |=>
                   snr_vec.u_tables.valid_q[snr_vec.cls][snr_vec.c0[1:0]][snr_vec.u_tables.active_q[snr_vec.cls][snr_vec.c0[1:0]]]);
  a_norm_header :
  assert property (snr_vec.norm_tbl_ce |->
                   (snr_vec.u_norm.u_look.hdr_q == ((snr_vec.fn == VEC_LN_FWD) ? snr_vec.hdr[TBL_RSQRT]
                                                                               : snr_vec.hdr[TBL_RECIP])));

endmodule

bind snr_vec snr_vec_chk #(
    .VEC_LANES(VEC_LANES)
) u_snr_vec_chk (
    .clk  (clk),
    .rst_n(rst_n)
);

// Assertions for snr_cp.
module snr_cp_chk
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    localparam int unsigned FIFO_COUNT_W = $clog2(OP_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // HOST SIDE
    input logic               s_axil_awready,
    input logic               s_axil_wready,
    input logic               s_axil_arready,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready,
    input logic [AXIL_DW-1:0] s_axil_rdata,
    input logic [        1:0] s_axil_rresp,
    input logic               irq,

    // UNIT OP PORTS
    input logic        [          1:0]               seq_head_pop,
    input logic        [NUM_UNITS-1:0]               seq_op_valid,
    input logic        [NUM_UNITS-1:0]               unit_op_ready,
    input unit_op_t                                  seq_op          [NUM_UNITS],
    input logic        [NUM_UNITS-1:0]               seq_stop,
    input logic        [          1:0]               seq_class_stop,
    input logic        [NUM_UNITS-1:0]               unit_rsp_valid,
    input unit_rsp_t                                 unit_rsp        [NUM_UNITS],
    input slot_state_e                               seq_slot_state  [NUM_UNITS],
    input job_class_e                                seq_slot_cls    [NUM_UNITS],
    input logic        [NUM_UNITS-1:0]               seq_slot_parked,
    input logic        [NUM_UNITS-1:0][         1:0] seq_slot_held,
    input logic        [NUM_UNITS-1:0][         1:0] seq_slot_records,
    input logic        [NUM_UNITS-1:0][SB_CNT_W-1:0] seq_issued      [        2],
    input logic        [NUM_UNITS-1:0][SB_CNT_W-1:0] seq_completed   [        2],

    // DMA CONTROL PORT
    input logic               cp_dma_ctl_valid,
    input logic               dma_cp_ctl_ready,
    input dma_ctl_req_t       cp_dma_ctl,
    input logic               dma_cp_ctl_rsp_valid,
    input logic         [1:0] dma_cp_wr_pending,
    input logic         [1:0] dma_cp_rd_pending,

    // SCRATCHPAD READ PORT
    input logic      cp_spad_req_valid,
    input logic      spad_cp_req_ready,
    input spad_req_t cp_spad_req,
    input logic      fetch_tag_ready,

    // OP FIFOS
    input logic [             1:0] job_run,
    input logic [FIFO_COUNT_W-1:0] ctx_fifo_count[2],
    input logic [FIFO_COUNT_W-1:0] ctx_inflight  [2],
    input logic [             1:0] ctx_fifo_push,
    input logic [             1:0] ctx_fifo_ready,

    // JOBS AND THE VERSION TABLE
    input job_state_e       job_state          [2],
    input logic       [1:0] job_busy,
    input logic       [1:0] job_issue_en,
    input logic       [1:0] job_commit_busy,
    input logic       [1:0] job_ring_advance,
    input logic             infer_hold,
    input logic             reg_tt_busy,
    input logic             cp_tt_prog_valid,
    input logic             cp_tt_pin,
    input logic             cp_tt_commit,
    input logic             cp_tt_discard,
    input logic             cp_unit_train_start,
    input logic       [1:0] cp_dma_flag_clear,

    // STATISTICS AND PROGRAM POSITION
    input logic [ NUM_UNITS-1:0]             seq_unit_busy [2],
    input logic [     LOOPS-1:0]             ctx_loop_busy [2],
    input logic [     LOOPS-1:0][LOOP_W-1:0] ctx_loop_count[2],
    input logic [AXI_OPEN_W-1:0]             stats_rd_open,
    input logic [AXI_OPEN_W-1:0]             stats_wr_open,
    input logic                              stats_timing,
    input logic                              stats_sampled,
    input logic                              m_axi_rvalid,
    input logic                              m_axi_rready,
    input logic                              m_axi_rlast,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // RESET
  // No port takes or offers a transfer while in reset.
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq &&
                   (seq_op_valid == '0) && !cp_dma_ctl_valid && !cp_spad_req_valid);

  // AXI4-LITE
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_r_error_zero :
  assert property (s_axil_rvalid && (s_axil_rresp != 2'b00) |-> s_axil_rdata == '0);

  // UNIT OP PORTS
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    localparam bit IS_ENGINE = (u == int'(UNIT_LD)) || (u == int'(UNIT_ST));

    logic        [SB_CNT_W-1:0] open_train;
    logic        [SB_CNT_W-1:0] open_infer;
    unit_op_t                   op;
    rsp_status_e                rsp_status;

    assign op = seq_op[u];
    assign rsp_status = unit_rsp[u].status;

    // The previous value is kept by hand because a $past here returned the
    // value of another generate instance in the simulator.
    unit_op_t op_q;
    logic     valid_q;
    logic     train_en_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_q       <= '0;
        valid_q    <= 1'b0;
        train_en_q <= 1'b0;
      end else begin
        op_q       <= op;
        valid_q    <= seq_op_valid[u];
        train_en_q <= job_issue_en[CLS_TRAIN];
      end
    end

    assign open_train = seq_issued[CLS_TRAIN][u] - seq_completed[CLS_TRAIN][u];
    assign open_infer = seq_issued[CLS_INFER][u] - seq_completed[CLS_INFER][u];

    a_op_hold :
    assert property (seq_op_valid[u] && !unit_op_ready[u] |=> seq_op_valid[u] && (op == op_q));
    a_op_class :
    assert property (seq_op_valid[u] |-> op.cls == seq_slot_cls[u]);
    a_valid_slot :
    assert property (seq_op_valid[u] == (seq_slot_state[u] == SLOT_PEND));
    a_parked_is_train :
    assert property (seq_slot_parked[u] |-> job_busy[CLS_TRAIN]);

    // A training op is only presented in the cycle after training could issue.
    a_no_train_under_hold :
    assert property (seq_op_valid[u] && !valid_q && (op.cls == CLS_TRAIN) |-> train_en_q);

    if (IS_ENGINE) begin : g_engine
      // Shadow of the ops the engine holds, in answer order, and of its
      // live training ops, in program order.
      localparam logic [1:0] T_FREE = 2'd0;
      localparam logic [1:0] T_PEND = 2'd1;
      localparam logic [1:0] T_HELD = 2'd2;
      localparam logic [1:0] T_REC = 2'd3;

      job_class_e       held_cls_q    [2];
      logic             held_exposed_q[2];
      logic             held_slot_q   [2];
      logic       [1:0] held_count_q;
      logic       [1:0] train_state_q [2];
      unit_op_t         train_op_q    [2];
      logic             older_q;
      logic             pend_slot_q;
      logic       [1:0] rec_count;
      logic       [1:0] rec_live;
      logic       [1:0] failed_q;
      logic             accept;
      logic             answer;
      logic             record;
      logic             resend;
      logic             new_train;
      logic             resend_slot;
      logic             free_slot;
      logic             has_free;
      logic             take_slot;
      logic       [1:0] held_train;
      logic       [1:0] held_infer;

      assign accept = seq_op_valid[u] && unit_op_ready[u];
      assign answer = unit_rsp_valid[u];
      assign record = answer && (held_cls_q[0] == CLS_TRAIN) && (rsp_status == RSP_STOPPED) &&
          (job_state[CLS_TRAIN] != JOB_STOP);
      assign rec_count = 2'(train_state_q[0] == T_REC) + 2'(train_state_q[1] == T_REC);
      assign resend = seq_op_valid[u] && !valid_q && (op.cls == CLS_TRAIN) && (rec_count != '0);
      assign new_train = seq_op_valid[u] && !valid_q && (op.cls == CLS_TRAIN) && (rec_count == '0);
      assign resend_slot = (rec_count == 2'd2) ? older_q : (train_state_q[0] != T_REC);
      assign free_slot = (train_state_q[0] != T_FREE);
      assign has_free = (train_state_q[0] == T_FREE) || (train_state_q[1] == T_FREE);
      assign take_slot = new_train ? free_slot : resend ? resend_slot : pend_slot_q;

      // A record leaves the design in the cycle before it is presented.
      assign rec_live = rec_count - 2'(resend);

      always_comb begin
        held_train = '0;
        held_infer = '0;
        for (int i = 0; i < 2; i++) begin
          if (2'(i) < held_count_q) begin
            if (held_cls_q[i] == CLS_TRAIN) begin
              held_train = held_train + 2'd1;
            end else begin
              held_infer = held_infer + 2'd1;
            end
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_cls_q     <= '{default: CLS_TRAIN};
          held_exposed_q <= '{default: 1'b0};
          held_slot_q    <= '{default: 1'b0};
          held_count_q   <= '0;
          train_state_q  <= '{default: T_FREE};
          train_op_q     <= '{default: unit_op_t'('0)};
          older_q        <= 1'b0;
          pend_slot_q    <= 1'b0;
          failed_q       <= '0;
        end else begin
          held_count_q <= held_count_q + 2'(accept) - 2'(answer);
          for (int i = 0; i < 2; i++) begin
            held_exposed_q[i] <= held_exposed_q[i] || seq_class_stop[held_cls_q[i]];
          end
          if (answer) begin
            held_cls_q[0]     <= held_cls_q[1];
            held_slot_q[0]    <= held_slot_q[1];
            held_exposed_q[0] <= held_exposed_q[1] || seq_class_stop[held_cls_q[1]];
          end
          if (accept) begin
            held_cls_q[answer?0 : int'(held_count_q[0])]     <= op.cls;
            held_slot_q[answer?0 : int'(held_count_q[0])]    <= take_slot;
            held_exposed_q[answer?0 : int'(held_count_q[0])] <= seq_class_stop[op.cls];
          end

          // Live training ops: a new one is younger than the other, a
          // reissued one keeps its age.
          if (new_train) begin
            train_op_q[free_slot] <= op;
            older_q <= (train_state_q[!free_slot] == T_FREE) ? free_slot : !free_slot;
          end
          if (new_train || resend) begin
            pend_slot_q <= take_slot;
            train_state_q[take_slot] <= T_PEND;
          end
          if (accept && (op.cls == CLS_TRAIN)) begin
            train_state_q[take_slot] <= T_HELD;
          end
          if (answer && (held_cls_q[0] == CLS_TRAIN)) begin
            train_state_q[held_slot_q[0]] <= record ? T_REC : T_FREE;
            train_op_q[held_slot_q[0]].start <= unit_rsp[u].next;
            train_op_q[held_slot_q[0]].ctx <= unit_rsp[u].ctx;
          end
          if (job_state[CLS_TRAIN] == JOB_STOP) begin
            for (int i = 0; i < 2; i++) begin
              if ((train_state_q[i] == T_REC) && !(resend && (resend_slot == 1'(i)))) begin
                train_state_q[i] <= T_FREE;
              end
            end
          end

          // An op held behind a failed op of its class is stopped by the engine.
          for (int c = 0; c < 2; c++) begin
            if (answer && (rsp_status == RSP_ERROR) && (held_cls_q[0] == job_class_e'(c))) begin
              failed_q[c] <= 1'b1;
            end else if (((c == int'(CLS_TRAIN)) ? held_train : held_infer) == '0) begin
              failed_q[c] <= 1'b0;
            end
          end

        end
      end

      // TWO OPS PER ENGINE
      a_engine_two_ops :
      assert property ((32'(held_count_q) + 32'(seq_op_valid[u])) <= 2);
      a_engine_held :
      assert property (seq_slot_held[u] == held_count_q);
      a_engine_rsp_held :
      assert property (answer |-> held_count_q != '0);
      a_engine_stopped_after_stop :
      assert property (answer && (rsp_status == RSP_STOPPED) |->
                       held_exposed_q[0] || failed_q[held_cls_q[0]]);
      a_engine_no_old_stop :
      assert property (seq_stop[u] == 1'b0);

      // RECORDS
      a_records_room :
      assert property (new_train |-> has_free);
      a_records_match :
      assert property (seq_slot_records[u] == rec_live);
      a_records_parked :
      assert property (seq_slot_parked[u] == (rec_live != '0));
      a_reissue_order :
      assert property (resend |-> op == train_op_q[resend_slot]);

      // SCOREBOARD
      a_sb_engine_train :
      assert property (open_train == (held_train + 2'(seq_op_valid[u] && (op.cls == CLS_TRAIN))));
      a_sb_engine_infer :
      assert property (open_infer == (held_infer + 2'(seq_op_valid[u] && (op.cls == CLS_INFER))));
      a_busy_engine :
      assert property ((seq_unit_busy[CLS_TRAIN][u] == (held_train != '0)) &&
                       (seq_unit_busy[CLS_INFER][u] == (held_infer != '0)));
    end else begin : g_single
      a_stop_in_flight :
      assert property (seq_stop[u] |-> seq_slot_state[u] == SLOT_RUN);
      a_stop_held :
      assert property (seq_stop[u] && !unit_rsp_valid[u] |=> seq_stop[u]);
      a_rsp_in_flight :
      assert property (unit_rsp_valid[u] |-> seq_slot_state[u] == SLOT_RUN);
      a_stopped_after_stop :
      assert property (unit_rsp_valid[u] && (rsp_status == RSP_STOPPED) |-> seq_stop[u]);
      a_train_stopped_on_hold :
      assert property ((seq_slot_state[u] == SLOT_RUN) && (seq_slot_cls[u] == CLS_TRAIN) &&
                       infer_hold && !unit_rsp_valid[u] |=> seq_stop[u]);

      // SCOREBOARD
      // Completed never passes issued, and a unit holds at most one op.
      a_sb_train :
      assert property (open_train <= SB_CNT_W'(1));
      a_sb_infer :
      assert property (open_infer <= SB_CNT_W'(1));
      a_sb_one_op :
      assert property ((open_train + open_infer) <= SB_CNT_W'(1));
      a_sb_slot :
      assert property ((open_train != '0) == ((seq_slot_state[u] != SLOT_IDLE) &&
                                             (seq_slot_cls[u] == CLS_TRAIN)));
      logic unused_counts;
      assign unused_counts = ^{seq_slot_held[u], seq_slot_records[u]};

      a_busy_one_class :
      assert property (!(seq_unit_busy[CLS_TRAIN][u] && seq_unit_busy[CLS_INFER][u]));
      a_busy_is_run :
      assert property ((seq_unit_busy[CLS_TRAIN][u] || seq_unit_busy[CLS_INFER][u]) ==
                       (seq_slot_state[u] == SLOT_RUN));
    end
  end

  // CLASS STOP
  // The engine stop of a class follows its hold or teardown by one cycle.
  logic [1:0] class_stop_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_stop_expect_q <= '0;
    end else begin
      class_stop_expect_q[CLS_TRAIN] <= infer_hold || (job_state[CLS_TRAIN] == JOB_STOP);
      class_stop_expect_q[CLS_INFER] <= (job_state[CLS_INFER] == JOB_STOP);
    end
  end

  a_class_stop :
  assert property (seq_class_stop == class_stop_expect_q);

  a_opt_training_only :
  assert property ((seq_slot_state[UNIT_OPT] != SLOT_IDLE) |-> seq_slot_cls[UNIT_OPT] == CLS_TRAIN);

  // DMA CONTROL PORT
  logic ctl_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_open_q <= 1'b0;
    end else if (cp_dma_ctl_valid && dma_cp_ctl_ready) begin
      ctl_open_q <= 1'b1;
    end else if (dma_cp_ctl_rsp_valid) begin
      ctl_open_q <= 1'b0;
    end
  end

  a_ctl_hold :
  assert property (cp_dma_ctl_valid && !dma_cp_ctl_ready |=> cp_dma_ctl_valid && $stable(
      cp_dma_ctl
  ));
  a_ctl_one_open :
  assert property (ctl_open_q |-> !cp_dma_ctl_valid);
  a_ctl_rsp_open :
  assert property (dma_cp_ctl_rsp_valid |-> ctl_open_q);

  // SCRATCHPAD READ PORT
  a_spad_hold :
  assert property (cp_spad_req_valid && !spad_cp_req_ready |=> cp_spad_req_valid && $stable(
      cp_spad_req
  ));
  a_spad_read_only :
  assert property (cp_spad_req_valid |-> !cp_spad_req.write);
  a_spad_tag_room :
  assert property (cp_spad_req_valid && spad_cp_req_ready |-> fetch_tag_ready);

  // OP FIFOS
  for (genvar c = 0; c < 2; c++) begin : g_ctx
    logic run_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= 1'b0;
      end else begin
        run_q <= job_run[c];
      end
    end

    a_fifo_no_overflow :
    assert property (ctx_fifo_push[c] |-> ctx_fifo_ready[c]);
    a_fifo_credit :
    assert property ((32'(ctx_fifo_count[c]) + 32'(ctx_inflight[c])) <= OP_FIFO_DEPTH);
    a_fifo_clean_start :
    assert property (job_run[c] && !run_q |-> (ctx_fifo_count[c] == '0) && (ctx_inflight[c] == '0));
    a_advance_after_status :
    assert property (job_ring_advance[c] |-> job_state[c] == JOB_STATUS);
    a_flag_clear_at_start :
    assert property (cp_dma_flag_clear[c] |-> job_state[c] == JOB_START);
    a_drained_at_end :
    assert property (job_state[c] == JOB_FINAL |-> !dma_cp_wr_pending[c] && !dma_cp_rd_pending[c]);
  end

  // CLASS ORDERING
  a_one_class_issues :
  assert property (!(job_issue_en[CLS_TRAIN] && job_issue_en[CLS_INFER]));
  a_train_held :
  assert property (job_issue_en[CLS_TRAIN] |-> !infer_hold);
  a_one_pop :
  assert property (!(seq_head_pop[CLS_TRAIN] && seq_head_pop[CLS_INFER]));
  a_records_first :
  assert property (seq_head_pop[CLS_TRAIN] |-> (seq_slot_parked == '0) && !infer_hold);

  // COMMIT AND PIN
  // Inference never starts during a commit drain or flip, so a pin sees all
  // old or all new versions.
  a_commit_train_only :
  assert property (!job_commit_busy[CLS_INFER]);
  a_commit_discard_excl :
  assert property (!(cp_tt_commit && cp_tt_discard));
  a_no_infer_in_commit :
  assert property (job_commit_busy[CLS_TRAIN] |-> job_state[CLS_INFER] == JOB_IDLE);
  a_pin_outside_commit :
  assert property (cp_tt_pin |-> !job_commit_busy[CLS_TRAIN]);
  a_pin_at_start :
  assert property (cp_tt_pin |-> job_state[CLS_INFER] == JOB_START);
  a_train_start :
  assert property (cp_unit_train_start |-> job_state[CLS_TRAIN] == JOB_START);
  a_flip_in_final :
  assert property (cp_tt_commit || cp_tt_discard |-> job_state[CLS_TRAIN] == JOB_FINAL);
  a_flip_quiet :
  assert property (cp_tt_commit || cp_tt_discard |-> !dma_cp_wr_pending[CLS_TRAIN] &&
                   (seq_slot_parked == '0));

  // TENSOR TABLE PROGRAMMING
  a_tt_prog_idle :
  assert property (cp_tt_prog_valid |-> $past(job_busy == '0));
  a_tt_no_job_start :
  assert property ((job_state[CLS_TRAIN] == JOB_IDLE) && reg_tt_busy |=>
                   job_state[CLS_TRAIN] == JOB_IDLE);
  a_tt_no_infer_start :
  assert property ((job_state[CLS_INFER] == JOB_IDLE) && reg_tt_busy |=>
                   job_state[CLS_INFER] == JOB_IDLE);

  // STATISTICS AND PROGRAM POSITION
  // An idle loop counter is 0, and every response closes a burst that was
  // counted open.
  for (genvar c = 0; c < 2; c++) begin : g_loop
    for (genvar l = 0; l < LOOPS; l++) begin : g_level
      a_idle_loop_zero :
      assert property (!ctx_loop_busy[c][l] |-> ctx_loop_count[c][l] == '0);
    end
  end

  a_rd_open_bound :
  assert property (stats_rd_open <= AXI_OPEN_W'(16));
  a_wr_open_bound :
  assert property (stats_wr_open <= AXI_OPEN_W'(16));
  a_r_last_open :
  assert property (m_axi_rvalid && m_axi_rready && m_axi_rlast |-> stats_rd_open != '0);
  a_b_open :
  assert property (m_axi_bvalid && m_axi_bready |-> stats_wr_open != '0);
  a_latency_one_phase :
  assert property (!(stats_timing && stats_sampled));

  // COVERAGE
  c_preempt_stop :
  cover property (seq_class_stop[CLS_TRAIN] && (seq_slot_held[UNIT_LD] != '0));
  c_two_records :
  cover property (seq_slot_records[UNIT_LD] == 2'd2 || seq_slot_records[UNIT_ST] == 2'd2);
  c_two_held :
  cover property (seq_slot_held[UNIT_ST] == 2'd2);
  c_parked :
  cover property (seq_slot_parked != '0);
  c_commit :
  cover property (cp_tt_commit);
  c_discard :
  cover property (cp_tt_discard);

endmodule

bind snr_cp snr_cp_chk u_snr_cp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wready       (s_axil_wready),
    .s_axil_arready      (s_axil_arready),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .irq                 (irq),
    .seq_head_pop        (seq_head_pop),
    .seq_op_valid        (seq_op_valid),
    .unit_op_ready       (unit_op_ready),
    .seq_op              (seq_op),
    .seq_stop            (seq_stop),
    .seq_class_stop      (seq_class_stop),
    .unit_rsp_valid      (unit_rsp_valid),
    .unit_rsp            (unit_rsp),
    .seq_slot_state      (seq_slot_state),
    .seq_slot_cls        (seq_slot_cls),
    .seq_slot_parked     (seq_slot_parked),
    .seq_slot_held       (seq_slot_held),
    .seq_slot_records    (seq_slot_records),
    .seq_issued          (seq_issued),
    .seq_completed       (seq_completed),
    .cp_dma_ctl_valid    (cp_dma_ctl_valid),
    .dma_cp_ctl_ready    (dma_cp_ctl_ready),
    .cp_dma_ctl          (cp_dma_ctl),
    .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid),
    .dma_cp_wr_pending   (dma_cp_wr_pending),
    .dma_cp_rd_pending   (dma_cp_rd_pending),
    .cp_spad_req_valid   (cp_spad_req_valid),
    .spad_cp_req_ready   (spad_cp_req_ready),
    .cp_spad_req         (cp_spad_req),
    .fetch_tag_ready     (fetch_tag_ready),
    .job_run             (job_run),
    .ctx_fifo_count      (ctx_fifo_count),
    .ctx_inflight        (ctx_inflight),
    .ctx_fifo_push       (ctx_fifo_push),
    .ctx_fifo_ready      (ctx_fifo_ready),
    .job_state           (job_state),
    .job_busy            (job_busy),
    .job_issue_en        (job_issue_en),
    .job_commit_busy     (job_commit_busy),
    .job_ring_advance    (job_ring_advance),
    .infer_hold          (infer_hold),
    .reg_tt_busy         (reg_tt_busy),
    .cp_tt_prog_valid    (cp_tt_prog_valid),
    .cp_tt_pin           (cp_tt_pin),
    .cp_tt_commit        (cp_tt_commit),
    .cp_tt_discard       (cp_tt_discard),
    .cp_unit_train_start (cp_unit_train_start),
    .cp_dma_flag_clear   (cp_dma_flag_clear),
    .seq_unit_busy       (seq_unit_busy),
    .ctx_loop_busy       (ctx_loop_busy),
    .ctx_loop_count      (ctx_loop_count),
    .stats_rd_open       (u_stats.rd_open_q),
    .stats_wr_open       (u_stats.wr_open_q),
    .stats_timing        (u_stats.timing_q),
    .stats_sampled       (u_stats.sampled_q),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rlast         (m_axi_rlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready)
);

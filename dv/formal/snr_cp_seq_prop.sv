// Formal wrapper for snr_cp_seq: per-class scoreboards, wait-mask issue and the DMA engine records.
module snr_cp_seq_prop
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic       [          1:0]                     head_valid,
    input op_entry_t  [          1:0]                     head,
    input logic       [          1:0][NUM_ARGS-1:0][31:0] args,
    input logic       [          1:0]                     issue_en,
    input logic       [          1:0]                     stop,
    input logic                                           train_hold,
    input spad_line_t [          1:0]                     win_base,
    input spad_line_t [          1:0]                     win_limit,
    input logic       [NUM_UNITS-1:0]                     op_ready,
    input logic       [NUM_UNITS-1:0]                     rsp_valid,
    input unit_rsp_t  [NUM_UNITS-1:0]                     rsp
);

  op_entry_t                                  head_array       [        2];
  logic        [  NUM_ARGS-1:0][        31:0] args_array       [        2];
  spad_line_t                                 win_base_array   [        2];
  spad_line_t                                 win_limit_array  [        2];
  unit_rsp_t                                  rsp_array        [NUM_UNITS];
  logic        [           1:0]               head_pop;
  logic        [           1:0]               quiet;
  logic                                       parked_any;
  logic        [           1:0]               err_valid;
  err_e                                       err_code         [        2];
  logic        [OP_INDEX_W-1:0]               err_index        [        2];
  logic                                       step_invalid_set;
  logic        [ NUM_UNITS-1:0]               op_valid;
  unit_op_t                                   op               [NUM_UNITS];
  logic        [ NUM_UNITS-1:0]               unit_stop;
  logic        [           1:0]               class_stop;
  slot_state_e                                slot_state       [NUM_UNITS];
  job_class_e                                 slot_cls         [NUM_UNITS];
  logic        [ NUM_UNITS-1:0]               slot_parked;
  logic        [ NUM_UNITS-1:0][         1:0] slot_held;
  logic        [ NUM_UNITS-1:0][         1:0] slot_records;
  logic        [ NUM_UNITS-1:0][SB_CNT_W-1:0] issued           [        2];
  logic        [ NUM_UNITS-1:0][SB_CNT_W-1:0] completed        [        2];
  logic        [ NUM_UNITS-1:0]               unit_busy        [        2];

  for (genvar c = 0; c < 2; c++) begin : g_class_in
    assign head_array[c]      = head[c];
    assign args_array[c]      = args[c];
    assign win_base_array[c]  = win_base[c];
    assign win_limit_array[c] = win_limit[c];
  end

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit_in
    assign rsp_array[u] = rsp[u];
  end

  snr_cp_seq u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_head_valid      (head_valid),
      .ctx_head            (head_array),
      .ctx_args            (args_array),
      .seq_head_pop        (head_pop),
      .job_issue_en        (issue_en),
      .job_stop            (stop),
      .seq_train_hold      (train_hold),
      .win_base            (win_base_array),
      .win_limit           (win_limit_array),
      .seq_quiet           (quiet),
      .seq_parked          (parked_any),
      .seq_err_valid       (err_valid),
      .seq_err_code        (err_code),
      .seq_err_index       (err_index),
      .seq_step_invalid_set(step_invalid_set),
      .seq_op_valid        (op_valid),
      .unit_op_ready       (op_ready),
      .seq_op              (op),
      .seq_stop            (unit_stop),
      .seq_class_stop      (class_stop),
      .unit_rsp_valid      (rsp_valid),
      .unit_rsp            (rsp_array),
      .seq_unit_busy       (unit_busy),
      .seq_slot_state      (slot_state),
      .seq_slot_cls        (slot_cls),
      .seq_slot_parked     (slot_parked),
      .seq_slot_held       (slot_held),
      .seq_slot_records    (slot_records),
      .seq_issued          (issued),
      .seq_completed       (completed)
  );

  // ENVIRONMENT
  // A unit answers only an op it has taken. The context decodes only the five
  // unit numbers, and optimizer ops are training-only.
  // The job control never enables both classes at once, enables training
  // only without a hold, and never enables a class that it is stopping.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!(issue_en[CLS_TRAIN] && issue_en[CLS_INFER]));
    if (issue_en[CLS_TRAIN]) assume (!train_hold && !stop[CLS_TRAIN]);
    if (issue_en[CLS_INFER]) assume (!stop[CLS_INFER]);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (rsp_valid[u]) assume (slot_held[u] != '0);
    end
    for (int c = 0; c < 2; c++) begin
      if (head_valid[c] && (head[c].kind == KIND_UNIT)) assume (int'(head[c].unit) < NUM_UNITS);
    end
    if (head_valid[CLS_INFER] && (head[CLS_INFER].kind == KIND_UNIT)) begin
      assume (head[CLS_INFER].unit != UNIT_OPT);
    end
  end

  // A job that sees an op error stops its class from the next cycle until
  // the class is quiet and nothing of it is recorded.
  logic [1:0] err_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_stop_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (err_valid[c]) begin
          err_stop_q[c] <= 1'b1;
        end else if (quiet[c] && !((c == int'(CLS_TRAIN)) && parked_any)) begin
          err_stop_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (err_stop_q[c]) assume (stop[c]);
    end
  end

  // REFERENCE OCCUPANCY
  // Each unit's taken ops, oldest first, as seen at its op port. A unit
  // answers in order, so the answer belongs to the oldest.
  logic       [NUM_UNITS-1:0][          1:0]      ref_count_q;
  job_class_e                                     ref_cls_q   [NUM_UNITS][2];
  logic       [          1:0][NUM_UNITS-1:0][1:0] open_ref;
  logic       [NUM_UNITS-1:0]                     valid_q;
  logic                                           train_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      train_en_q <= 1'b0;
    end else begin
      valid_q    <= op_valid;
      train_en_q <= issue_en[CLS_TRAIN];
    end
  end

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_ref
    localparam bit IS_ENGINE = (u == int'(UNIT_LD)) || (u == int'(UNIT_ST));
    localparam logic [1:0] DEPTH = IS_ENGINE ? 2'd2 : 2'd1;

    logic accept;
    logic answer;

    assign accept = op_valid[u] && op_ready[u];
    assign answer = rsp_valid[u];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_count_q[u]  <= '0;
        ref_cls_q[u][0] <= CLS_TRAIN;
        ref_cls_q[u][1] <= CLS_TRAIN;
      end else begin
        ref_count_q[u] <= ref_count_q[u] + 2'(accept) - 2'(answer);
        if (answer) ref_cls_q[u][0] <= ref_cls_q[u][1];
        if (accept) begin
          if (answer || (ref_count_q[u] == '0)) ref_cls_q[u][0] <= op[u].cls;
          else ref_cls_q[u][1] <= op[u].cls;
        end
      end
    end

    for (genvar c = 0; c < 2; c++) begin : g_class
      assign open_ref[c][u] =
          2'((ref_count_q[u] >= 2'd1) && (ref_cls_q[u][0] == job_class_e'(c))) +
          2'((ref_count_q[u] >= 2'd2) && (ref_cls_q[u][1] == job_class_e'(c))) +
          2'(op_valid[u] && (op[u].cls == job_class_e'(c)));
    end

    always_comb begin
      if (rst_n) begin
        // at most one op a single unit and two a DMA engine, presented ones included
        assert ((3'(ref_count_q[u]) + 3'(op_valid[u])) <= 3'(DEPTH));
        assert (slot_held[u] == ref_count_q[u]);
        assert (op[u].cls == slot_cls[u] || !op_valid[u]);
        // a new presentation of a training op follows a cycle in which training could issue
        if (op_valid[u] && !valid_q[u] && (op[u].cls == CLS_TRAIN)) assert (train_en_q);
        for (int c = 0; c < 2; c++) begin
          // scoreboard difference equals the open ops, so it is never negative
          assert (SB_CNT_W'(issued[c][u] - completed[c][u]) == SB_CNT_W'(open_ref[c][u]));
          assert (unit_busy[c][u] ==
                  (((ref_count_q[u] >= 2'd1) && (ref_cls_q[u][0] == job_class_e'(c))) ||
                   ((ref_count_q[u] >= 2'd2) && (ref_cls_q[u][1] == job_class_e'(c)))));
        end
      end
    end

    if (IS_ENGINE) begin : g_engine
      // An engine answers stopped only for an op that was held while its
      // class stop was high, or that was held behind a failed op of its class.
      logic [1:0] exposed_q;
      logic [1:0] behind_q;
      logic       fail_mark;

      assign fail_mark = answer && (rsp[u].status == RSP_ERROR) && (ref_count_q[u] == 2'd2) &&
          (ref_cls_q[u][1] == ref_cls_q[u][0]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exposed_q <= '0;
          behind_q  <= '0;
        end else begin
          for (int i = 0; i < 2; i++) begin
            exposed_q[i] <= exposed_q[i] || class_stop[ref_cls_q[u][i]];
          end
          if (answer) begin
            exposed_q[0] <= exposed_q[1] || class_stop[ref_cls_q[u][1]];
            behind_q[0]  <= behind_q[1] || fail_mark;
          end
          if (accept) begin
            if (answer || (ref_count_q[u] == '0)) begin
              exposed_q[0] <= class_stop[op[u].cls];
              behind_q[0]  <= 1'b0;
            end else begin
              exposed_q[1] <= class_stop[op[u].cls];
              behind_q[1]  <= 1'b0;
            end
          end
        end
      end

      always_comb begin
        if (answer && (rsp[u].status == RSP_STOPPED)) assume (exposed_q[0] || behind_q[0]);
      end

      // Live training ops as seen at the port, in program order: a new one
      // is younger than the other, a reissued one keeps its age. A stopped
      // answer outside a training teardown records start and context.
      logic [1:0] train_state_q[2];  // free, presented, held, recorded
      logic [1:0][31:0] train_start_q;
      logic [1:0][7:0] train_ctx_q;
      logic older_q;
      logic pend_slot_q;
      logic [1:0] slot_q;  // training slot of each taken op, oldest first
      logic [1:0] rec_count;
      logic record;
      logic resend;
      logic new_train;
      logic resend_slot;
      logic free_slot;
      logic take_slot;

      assign rec_count = 2'(train_state_q[0] == 2'd3) + 2'(train_state_q[1] == 2'd3);
      assign record = answer && (ref_cls_q[u][0] == CLS_TRAIN) &&
          (rsp[u].status == RSP_STOPPED) && !stop[CLS_TRAIN];
      assign resend = op_valid[u] && !valid_q[u] && (op[u].cls == CLS_TRAIN) && (rec_count != '0);
      assign new_train = op_valid[u] && !valid_q[u] && (op[u].cls == CLS_TRAIN) &&
          (rec_count == '0);
      assign resend_slot = (rec_count == 2'd2) ? older_q : (train_state_q[0] != 2'd3);
      assign free_slot = (train_state_q[0] != 2'd0);
      assign take_slot = new_train ? free_slot : resend ? resend_slot : pend_slot_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          train_state_q[0] <= 2'd0;
          train_state_q[1] <= 2'd0;
          train_start_q    <= '0;
          train_ctx_q      <= '0;
          older_q          <= 1'b0;
          pend_slot_q      <= 1'b0;
          slot_q           <= '0;
        end else begin
          if (answer) slot_q[0] <= slot_q[1];
          if (accept) begin
            if (answer || (ref_count_q[u] == '0)) slot_q[0] <= take_slot;
            else slot_q[1] <= take_slot;
          end
          if (new_train) begin
            older_q <= (train_state_q[!free_slot] == 2'd0) ? free_slot : !free_slot;
          end
          if (new_train || resend) begin
            pend_slot_q <= take_slot;
            train_state_q[take_slot] <= 2'd1;
          end
          if (accept && (op[u].cls == CLS_TRAIN)) train_state_q[take_slot] <= 2'd2;
          if (answer && (ref_cls_q[u][0] == CLS_TRAIN)) begin
            train_state_q[slot_q[0]] <= record ? 2'd3 : 2'd0;
            train_start_q[slot_q[0]] <= rsp[u].next;
            train_ctx_q[slot_q[0]]   <= rsp[u].ctx;
          end
          if (stop[CLS_TRAIN]) begin
            for (int i = 0; i < 2; i++) begin
              if ((train_state_q[i] == 2'd3) && !(resend && (resend_slot == 1'(i)))) begin
                train_state_q[i] <= 2'd0;
              end
            end
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          // a new training op finds room, and the records match the design's
          assert (!new_train || (train_state_q[0] == 2'd0) || (train_state_q[1] == 2'd0));
          assert (slot_records[u] == (rec_count - 2'(resend)));
          // a record goes out again oldest first in program order, from where it stopped
          if (resend) begin
            assert ((op[u].start == train_start_q[resend_slot]) &&
                    (op[u].ctx == train_ctx_q[resend_slot]));
          end
          assert (unit_stop[u] == 1'b0);
        end
      end
    end else begin : g_single
      always_comb begin
        if (rst_n) begin
          assert (u_dut.g_slot[u].g_single.train_op_q.cls == CLS_TRAIN);
        end
      end
    end
  end

  // CLASS STOP
  logic [1:0] class_stop_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_stop_ref_q <= '0;
    end else begin
      class_stop_ref_q[CLS_TRAIN] <= train_hold || stop[CLS_TRAIN];
      class_stop_ref_q[CLS_INFER] <= stop[CLS_INFER];
    end
  end

  // ISSUE
  logic [1:0][NUM_UNITS-1:0] wait_mask;

  for (genvar c = 0; c < 2; c++) begin : g_issue
    assign wait_mask[c] = head[c].line.hdr.wait_mask[NUM_UNITS-1:0];

    always_comb begin
      if (rst_n && head_pop[c]) begin
        assert (issue_en[c] && head_valid[c] && (head[c].kind == KIND_UNIT));
        // every earlier op of the class on a waited unit has completed
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (wait_mask[c][u]) assert (open_ref[c][u] == '0);
        end
        // nothing is being presented to the unit, so its ops go in issue order
        assert (!op_valid[head[c].unit]);
        // recorded training ops go out again before new training work
        if (c == int'(CLS_TRAIN)) assert (slot_parked == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(head_pop[CLS_TRAIN] && head_pop[CLS_INFER]));
      if (head_pop[CLS_TRAIN]) assert (!issue_en[CLS_INFER] && !train_hold);
      assert (class_stop == class_stop_ref_q);
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (head_pop[CLS_INFER] && (wait_mask[CLS_INFER] != '0) && (open_ref[CLS_TRAIN] != '0));
      cover (head_pop[CLS_TRAIN] && (open_ref[CLS_INFER] != '0));
      cover ((slot_parked != '0) && (open_ref[CLS_INFER] != '0));
      cover (slot_records[UNIT_LD] == 2'd2);
      cover ((slot_held[UNIT_ST] == 2'd2) && (open_ref[CLS_TRAIN][UNIT_ST] == 2'd1));
    end
  end

endmodule

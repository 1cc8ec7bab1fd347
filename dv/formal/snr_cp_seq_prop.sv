// Formal wrapper for snr_cp_seq: per-class scoreboards and wait-mask issue.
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
  slot_state_e                                slot_state       [NUM_UNITS];
  job_class_e                                 slot_cls         [NUM_UNITS];
  logic        [ NUM_UNITS-1:0]               slot_parked;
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
      .unit_rsp_valid      (rsp_valid),
      .unit_rsp            (rsp_array),
      .seq_unit_busy       (unit_busy),
      .seq_slot_state      (slot_state),
      .seq_slot_cls        (slot_cls),
      .seq_slot_parked     (slot_parked),
      .seq_issued          (issued),
      .seq_completed       (completed)
  );

  // ENVIRONMENT
  // A unit answers only an op it has taken. Optimizer ops are training-only.
  // The job control never enables both classes at once, because any
  // inference work holds training issue.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!(issue_en[CLS_TRAIN] && issue_en[CLS_INFER]));
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (rsp_valid[u]) assume (slot_state[u] == SLOT_RUN);
    end
    if (head_valid[CLS_INFER] && (head[CLS_INFER].kind == KIND_UNIT)) begin
      assume (head[CLS_INFER].unit != UNIT_OPT);
    end
  end

  // REFERENCE OCCUPANCY
  // Ops of each class held by each unit, counted from what is seen at the
  // ports: a slot that leaves idle takes one op of its owner's class, and a
  // response gives it back. The counters see a slot leave idle one cycle
  // after its issue, so the count of that cycle is added in.
  logic [          1:0][NUM_UNITS-1:0][1:0] held_q;
  logic [          1:0][NUM_UNITS-1:0][1:0] held;
  logic [NUM_UNITS-1:0]                     slot_take;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_held
    logic slot_idle_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_idle_q <= 1'b1;
      end else begin
        slot_idle_q <= (slot_state[u] == SLOT_IDLE);
      end
    end

    assign slot_take[u] = slot_idle_q && (slot_state[u] != SLOT_IDLE);

    for (genvar c = 0; c < 2; c++) begin : g_class
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[c][u] <= '0;
        end else begin
          held_q[c][u] <= held[c][u] - 2'(rsp_valid[u] && (slot_cls[u] == job_class_e'(c)));
        end
      end

      assign held[c][u] = held_q[c][u] + 2'(slot_take[u] && (slot_cls[u] == job_class_e'(c)));
    end
  end

  // SCOREBOARD
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          // never more completed than issued, and at most one op a unit
          assert (SB_CNT_W'(issued[c][u] - completed[c][u]) == SB_CNT_W'(held[c][u]));
          assert (held[c][u] <= 2'd1);
          assert ((held[c][u] == 2'd1) ==
                  ((slot_state[u] != SLOT_IDLE) && (slot_cls[u] == job_class_e'(c))));
        end
      end
    end
  end

  // BUSY TIME
  // A unit holds an op from the cycle after the op handshake to the cycle of
  // its response, both seen at the op port.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_busy
    logic       taken_q;
    job_class_e taken_cls_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q     <= 1'b0;
        taken_cls_q <= CLS_TRAIN;
      end else if (op_valid[u] && op_ready[u]) begin
        taken_q     <= 1'b1;
        taken_cls_q <= op[u].cls;
      end else if (rsp_valid[u]) begin
        taken_q <= 1'b0;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (op[u].cls == slot_cls[u]);
        assert (u_dut.g_slot[u].train_op_q.cls == CLS_TRAIN);
        for (int c = 0; c < 2; c++) begin
          assert (unit_busy[c][u] == (taken_q && (taken_cls_q == job_class_e'(c))));
        end
      end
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
          if (wait_mask[c][u]) assert (held[c][u] == '0);
        end
        // the unit is free, so its ops run in issue order
        assert (slot_state[head[c].unit] == SLOT_IDLE);
        // a stopped training op goes out again before new training work
        if (c == int'(CLS_TRAIN)) assert (slot_parked == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(head_pop[CLS_TRAIN] && head_pop[CLS_INFER]));
      if (head_pop[CLS_TRAIN]) assert (!issue_en[CLS_INFER]);
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (head_pop[CLS_INFER] && (wait_mask[CLS_INFER] != '0) && (held[CLS_TRAIN] != '0));
      cover (head_pop[CLS_TRAIN] && (slot_take != '0) && (held[CLS_INFER] != '0));
      cover ((slot_parked != '0) && (held[CLS_INFER] != '0));
    end
  end

endmodule

// Op issue to the execution units: wait masks, per-class scoreboards, stop and resume.
module snr_cp_seq
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PROGRAM HEADS
    input  logic      [         1:0]       ctx_head_valid,
    input  op_entry_t                      ctx_head      [2],
    input  logic      [NUM_ARGS-1:0][31:0] ctx_args      [2],
    output logic      [         1:0]       seq_head_pop,

    // JOB CONTROL
    input  logic       [           1:0] job_issue_en,
    input  logic       [           1:0] job_stop,
    input  logic                        seq_train_hold,
    input  spad_line_t                  win_base            [2],
    input  spad_line_t                  win_limit           [2],
    output logic       [           1:0] seq_quiet,
    output logic                        seq_parked,
    output logic       [           1:0] seq_err_valid,
    output err_e                        seq_err_code        [2],
    output logic       [OP_INDEX_W-1:0] seq_err_index       [2],
    output logic                        seq_step_invalid_set,

    // UNIT OP PORTS
    output logic      [NUM_UNITS-1:0] seq_op_valid,
    input  logic      [NUM_UNITS-1:0] unit_op_ready,
    output unit_op_t                  seq_op        [NUM_UNITS],
    output logic      [NUM_UNITS-1:0] seq_stop,
    output logic      [          1:0] seq_class_stop,
    input  logic      [NUM_UNITS-1:0] unit_rsp_valid,
    input  unit_rsp_t                 unit_rsp      [NUM_UNITS],
    output logic      [NUM_UNITS-1:0] seq_unit_busy [        2],

    // OBSERVATION
    output slot_state_e                               seq_slot_state  [NUM_UNITS],
    output job_class_e                                seq_slot_cls    [NUM_UNITS],
    output logic        [NUM_UNITS-1:0]               seq_slot_parked,
    output logic        [NUM_UNITS-1:0][         1:0] seq_slot_held,
    output logic        [NUM_UNITS-1:0][         1:0] seq_slot_records,
    output logic        [NUM_UNITS-1:0][SB_CNT_W-1:0] seq_issued      [        2],
    output logic        [NUM_UNITS-1:0][SB_CNT_W-1:0] seq_completed   [        2]
);

  // ISSUE SELECTION
  // At most one class may issue in a cycle: training is held whenever an
  // inference job is pending or running.
  job_class_e                                 icls;
  logic                                       icls_infer;
  logic        [  NUM_ARGS-1:0][        31:0] head_args;
  logic        [ NUM_UNITS-1:0]               head_sb_idle;
  spad_line_t                                 head_win_base;
  spad_line_t                                 head_win_limit;
  logic        [ NUM_UNITS-1:0]               slot_room      [        2];
  logic        [ 2**$bits(unit_e)-1:0]        head_room;  // unit numbers past NUM_UNITS have no room
  op_entry_t                                  head;
  op_dma_t                                    head_dma;
  logic        [          31:0]               arg_value;
  op_line_t                                   applied;
  unit_op_t                                   new_op;
  logic        [ NUM_UNITS-1:0]               wait_mask;
  logic        [ NUM_UNITS-1:0]               sb_idle        [        2];
  logic                                       fire;
  logic        [           1:0]               stop_cond;
  logic        [           1:0]               class_stop_q;

  // PER-UNIT STATE
  slot_state_e                                slot_q         [NUM_UNITS];
  job_class_e                                 cls_q          [NUM_UNITS];
  logic        [ NUM_UNITS-1:0]               parked_q;
  logic        [ NUM_UNITS-1:0]               rsp_error;
  logic        [ NUM_UNITS-1:0]               rsp_grad_sat;
  logic        [OP_INDEX_W-1:0]               index_q        [NUM_UNITS];
  job_class_e                                 rsp_cls        [NUM_UNITS];
  logic        [ NUM_UNITS-1:0]               reissued;
  logic        [ NUM_UNITS-1:0]               holds          [        2];
  logic        [ NUM_UNITS-1:0][SB_CNT_W-1:0] issued_q       [        2];
  logic        [ NUM_UNITS-1:0][SB_CNT_W-1:0] completed_q    [        2];

  assign icls_infer = job_issue_en[CLS_INFER];
  assign icls = icls_infer ? CLS_INFER : CLS_TRAIN;
  assign head = icls_infer ? ctx_head[CLS_INFER] : ctx_head[CLS_TRAIN];
  assign head_args = icls_infer ? ctx_args[CLS_INFER] : ctx_args[CLS_TRAIN];
  assign head_sb_idle = icls_infer ? sb_idle[CLS_INFER] : sb_idle[CLS_TRAIN];
  assign head_win_base = icls_infer ? win_base[CLS_INFER] : win_base[CLS_TRAIN];
  assign head_win_limit = icls_infer ? win_limit[CLS_INFER] : win_limit[CLS_TRAIN];
  assign wait_mask = head.line.hdr.wait_mask[NUM_UNITS-1:0];
  assign head_room = (2 ** $bits(unit_e))'(icls_infer ? slot_room[CLS_INFER] : slot_room[CLS_TRAIN]);

  for (genvar c = 0; c < 2; c++) begin : g_sb_idle
    for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
      assign sb_idle[c][u] = (issued_q[c][u] == completed_q[c][u]);
    end
  end

  // Recorded training ops go out again before anything new of their class.
  assign fire = job_issue_en[icls] && ctx_head_valid[icls] && (head.kind == KIND_UNIT) &&
      ((wait_mask & ~head_sb_idle) == '0) && head_room[head.unit] &&
      !((icls == CLS_TRAIN) && (parked_q != '0));

  for (genvar c = 0; c < 2; c++) begin : g_pop
    assign seq_head_pop[c] = fire && (icls == job_class_e'(c));
  end

  // ARGUMENT REGISTER
  always_comb begin
    head_dma  = op_dma_t'(head.line.body);
    arg_value = head_args[head_dma.arg[$clog2(NUM_ARGS)-1:0]];
    applied   = head.line;
    if ((head.line.hdr.opcode == OPC_DMA) && head_dma.mflags[DMA_MF_ARG]) begin
      head_dma.mem_offset = head_dma.mem_offset + {{32{arg_value[31]}}, arg_value};
      head_dma.mflags[DMA_MF_ARG] = 1'b0;
      applied.body = head_dma;
    end
  end

  assign new_op = '{
          op: applied,
          cls: icls,
          start: '0,
          ctx: '0,
          win_base: head_win_base,
          win_limit: head_win_limit
      };

  assign stop_cond[CLS_TRAIN] = seq_train_hold || job_stop[CLS_TRAIN];
  assign stop_cond[CLS_INFER] = job_stop[CLS_INFER];

  // The DMA engines take a stop level per class and apply it to their issuing
  // op of that class only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_stop_q <= '0;
    end else begin
      class_stop_q <= stop_cond;
    end
  end

  assign seq_class_stop = class_stop_q;

  // UNIT SLOTS
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_slot
    localparam bit IS_ENGINE = (u == int'(UNIT_LD)) || (u == int'(UNIT_ST));
    localparam bit HAS_INFER = (u != int'(UNIT_OPT));  // optimizer ops are training-only

    logic [1:0][SB_CNT_W-1:0] issued_u_q;
    logic [1:0][SB_CNT_W-1:0] completed_u_q;
    logic                     issue;

    assign issue = fire && (head.unit == unit_e'(u));

    if (IS_ENGINE) begin : g_engine
      logic [1:0] room;
      logic [1:0] engine_holds;
      logic [1:0] engine_busy;

      snr_cp_dma_slot u_slot (
          .clk                (clk),
          .rst_n              (rst_n),
          .seq_slot_issue     (issue),
          .seq_slot_cls       (icls),
          .seq_slot_op        (new_op),
          .seq_slot_index     (head.index),
          .job_train_issue_en (job_issue_en[CLS_TRAIN]),
          .job_train_stop     (job_stop[CLS_TRAIN]),
          .seq_class_stop     (class_stop_q),
          .slot_seq_room      (room),
          .slot_seq_reissue   (reissued[u]),
          .cp_engine_op_valid (seq_op_valid[u]),
          .engine_cp_op_ready (unit_op_ready[u]),
          .cp_engine_op       (seq_op[u]),
          .engine_cp_rsp_valid(unit_rsp_valid[u]),
          .engine_cp_rsp      (unit_rsp[u]),
          .slot_seq_rsp_cls   (rsp_cls[u]),
          .slot_seq_rsp_index (index_q[u]),
          .slot_seq_holds     (engine_holds),
          .slot_seq_busy      (engine_busy),
          .slot_seq_parked    (parked_q[u]),
          .slot_seq_state     (slot_q[u]),
          .slot_seq_state_cls (cls_q[u]),
          .slot_seq_held      (seq_slot_held[u]),
          .slot_seq_records   (seq_slot_records[u])
      );

      for (genvar c = 0; c < 2; c++) begin : g_class
        assign slot_room[c][u]     = room[c];
        assign holds[c][u]         = engine_holds[c];
        assign seq_unit_busy[c][u] = engine_busy[c];
      end

      // DMA ops carry no gradient flag.
      assign rsp_grad_sat[u] = 1'b0;
      assign seq_stop[u] = 1'b0;
    end else begin : g_single
      unit_op_t                     train_op_q;
      logic        [OP_INDEX_W-1:0] train_index_q;
      slot_state_e                  state_q;
      job_class_e                   owner_q;
      logic                         stop_q;
      logic                         park_q;
      logic                         reissue;
      logic                         accept;
      logic                         stopped;

      assign reissue = job_issue_en[CLS_TRAIN] && park_q && (state_q == SLOT_IDLE);
      assign accept = (state_q == SLOT_PEND) && unit_op_ready[u];
      assign stopped = unit_rsp_valid[u] && (unit_rsp[u].status == RSP_STOPPED) &&
          (owner_q == CLS_TRAIN);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q       <= SLOT_IDLE;
          owner_q       <= CLS_TRAIN;
          stop_q        <= 1'b0;
          park_q        <= 1'b0;
          train_op_q    <= '0;
          train_index_q <= '0;
        end else begin
          case (state_q)
            SLOT_IDLE: begin
              if (issue || reissue) begin
                state_q <= SLOT_PEND;
              end
            end
            SLOT_PEND: begin
              if (accept) begin
                state_q <= SLOT_RUN;
              end
            end
            SLOT_RUN: begin
              if (unit_rsp_valid[u]) begin
                state_q <= SLOT_IDLE;
              end
            end
            default: state_q <= SLOT_IDLE;
          endcase

          if (issue) begin
            owner_q <= icls;
          end else if (reissue) begin
            owner_q <= CLS_TRAIN;
          end

          // A stopped training op keeps its line here and is sent again from
          // the returned index and context.
          if (issue && (icls == CLS_TRAIN)) begin
            train_op_q    <= new_op;
            train_index_q <= head.index;
          end else if (stopped) begin
            train_op_q.start <= unit_rsp[u].next;
            train_op_q.ctx   <= unit_rsp[u].ctx;
          end

          if (job_stop[CLS_TRAIN]) begin
            park_q <= 1'b0;
          end else if (stopped) begin
            park_q <= 1'b1;
          end else if (reissue) begin
            park_q <= 1'b0;
          end

          // Stop is a level held from the cycle the op is taken, or the cycle
          // its class must stop, until the op responds.
          if (unit_rsp_valid[u]) begin
            stop_q <= 1'b0;
          end else if (((state_q == SLOT_RUN) || accept) && stop_cond[owner_q]) begin
            stop_q <= 1'b1;
          end
        end
      end

      if (HAS_INFER) begin : g_infer
        unit_op_t                  infer_op_q;
        logic     [OP_INDEX_W-1:0] infer_index_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            infer_op_q    <= '0;
            infer_index_q <= '0;
          end else if (issue && (icls == CLS_INFER)) begin
            infer_op_q    <= new_op;
            infer_index_q <= head.index;
          end
        end
        assign seq_op[u]  = (owner_q == CLS_INFER) ? infer_op_q : train_op_q;
        assign index_q[u] = (owner_q == CLS_INFER) ? infer_index_q : train_index_q;
      end else begin : g_train_only
        assign seq_op[u]  = train_op_q;
        assign index_q[u] = train_index_q;
      end

      assign rsp_grad_sat[u] = unit_rsp_valid[u] && (owner_q == CLS_TRAIN) && unit_rsp[u].sat &&
          ((train_op_q.op.hdr.opcode == OPC_OPT) ||
           (((train_op_q.op.hdr.opcode == OPC_GEMM) || (train_op_q.op.hdr.opcode == OPC_VEC)) &&
            train_op_q.op.hdr.flags[OP_FLAG_GRAD]));

      assign slot_q[u] = state_q;
      assign cls_q[u] = owner_q;
      assign rsp_cls[u] = owner_q;
      assign parked_q[u] = park_q;
      assign reissued[u] = reissue;
      assign seq_op_valid[u] = (state_q == SLOT_PEND);
      assign seq_stop[u] = stop_q;
      assign seq_slot_held[u] = {1'b0, (state_q == SLOT_RUN)};
      assign seq_slot_records[u] = {1'b0, park_q};
      for (genvar c = 0; c < 2; c++) begin : g_busy
        assign slot_room[c][u] = (state_q == SLOT_IDLE);
        assign holds[c][u] = (state_q != SLOT_IDLE) && (owner_q == job_class_e'(c));
        assign seq_unit_busy[c][u] = (state_q == SLOT_RUN) && (owner_q == job_class_e'(c));
      end
    end

    // SCOREBOARD
    // A stopped op counts as completed and is counted as issued again when
    // it is sent again, so it never holds up the other class.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_u_q    <= '0;
        completed_u_q <= '0;
      end else begin
        for (int c = 0; c < 2; c++) begin
          if ((issue && (icls == job_class_e'(c))) || (reissued[u] && (c == int'(CLS_TRAIN)))) begin
            issued_u_q[c] <= issued_u_q[c] + 1'b1;
          end
          if (unit_rsp_valid[u] && (rsp_cls[u] == job_class_e'(c))) begin
            completed_u_q[c] <= completed_u_q[c] + 1'b1;
          end
        end
      end
    end

    for (genvar c = 0; c < 2; c++) begin : g_count
      assign issued_q[c][u]    = issued_u_q[c];
      assign completed_q[c][u] = completed_u_q[c];
    end

    assign rsp_error[u] = unit_rsp_valid[u] && (unit_rsp[u].status == RSP_ERROR);
  end

  // JOB FEEDBACK
  // Several errors of one class in a cycle report the lowest unit.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      seq_err_valid[c] = 1'b0;
      seq_err_code[c]  = ERR_NONE;
      seq_err_index[c] = OP_INDEX_NONE;
      seq_quiet[c]     = 1'b1;
      for (int u = NUM_UNITS - 1; u >= 0; u--) begin
        if (rsp_error[u] && (rsp_cls[u] == job_class_e'(c))) begin
          seq_err_valid[c] = 1'b1;
          seq_err_code[c]  = unit_rsp[u].err;
          seq_err_index[c] = index_q[u];
        end
        if (holds[c][u]) begin
          seq_quiet[c] = 1'b0;
        end
      end
    end
  end

  assign seq_parked = (parked_q != '0);
  assign seq_step_invalid_set = (rsp_grad_sat != '0);

  assign seq_slot_state = slot_q;
  assign seq_slot_cls = cls_q;
  assign seq_slot_parked = parked_q;
  assign seq_issued = issued_q;
  assign seq_completed = completed_q;

  logic unused_head;
  assign unused_head = ^head.err;

endmodule

// Op slot of one DMA engine: two ops in flight, answered in order, and the stopped training ops.
module snr_cp_dma_slot
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ISSUE
    input  logic                        seq_slot_issue,
    input  job_class_e                  seq_slot_cls,
    input  unit_op_t                    seq_slot_op,
    input  logic       [OP_INDEX_W-1:0] seq_slot_index,
    input  logic                        job_train_issue_en,
    input  logic                        job_train_stop,
    input  logic       [           1:0] seq_class_stop,
    output logic       [           1:0] slot_seq_room,
    output logic                        slot_seq_reissue,

    // ENGINE OP PORT
    output logic      cp_engine_op_valid,
    input  logic      engine_cp_op_ready,
    output unit_op_t  cp_engine_op,
    input  logic      engine_cp_rsp_valid,
    input  unit_rsp_t engine_cp_rsp,

    // ANSWER AND STATE
    output job_class_e                   slot_seq_rsp_cls,
    output logic        [OP_INDEX_W-1:0] slot_seq_rsp_index,
    output logic        [           1:0] slot_seq_holds,
    output logic        [           1:0] slot_seq_busy,
    output logic                         slot_seq_parked,
    output slot_state_e                  slot_seq_state,
    output job_class_e                   slot_seq_state_cls,
    output logic        [           1:0] slot_seq_held,
    output logic        [           1:0] slot_seq_records
);

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_BUSY = 2'd1,  // presented or held by the engine
    BUF_REC  = 2'd2   // stopped, waiting to be sent again
  } buf_state_e;

  typedef struct packed {
    job_class_e            cls;
    logic                  buffer;   // training op buffer
    logic                  exposed;  // its class stop was high while held
    logic [OP_INDEX_W-1:0] index;
  } held_t;

  // TRAINING OP BUFFERS
  unit_op_t                    train_op_q                                            [2];
  logic       [OP_INDEX_W-1:0] train_index_q                                         [2];
  buf_state_e                  buf_q                                                 [2];
  logic                        older_q;  // buffer of the earlier op in program order
  logic                        free_buffer;
  logic                        has_free;
  logic       [           1:0] is_rec;
  logic                        rec_buffer;

  // PRESENTED OP
  unit_op_t                    infer_op_q;
  logic                        pend_q;
  job_class_e                  pend_cls_q;
  logic                        pend_buffer_q;
  logic       [OP_INDEX_W-1:0] pend_index_q;

  // HELD OPS, OLDEST FIRST
  held_t                       held_q                                                [2];
  logic       [           1:0] count_q;
  logic                        accept;
  logic                        answer;
  logic                        answer_train;
  logic                        record;
  logic                        reissue;
  logic                        train_exposed;
  logic                        issue_train;
  held_t                       taken;

  for (genvar b = 0; b < 2; b++) begin : g_rec
    assign is_rec[b] = (buf_q[b] == BUF_REC);
  end

  assign free_buffer = (buf_q[0] == BUF_FREE) ? 1'b0 : 1'b1;
  assign has_free = (buf_q[0] == BUF_FREE) || (buf_q[1] == BUF_FREE);
  assign rec_buffer = is_rec[older_q] ? older_q : !older_q;

  // A training op held while its stop was up may still answer stopped, so
  // no new training op is placed behind it.
  always_comb begin
    train_exposed = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if ((2'(i) < count_q) && (held_q[i].cls == CLS_TRAIN) && held_q[i].exposed) begin
        train_exposed = 1'b1;
      end
    end
  end

  assign slot_seq_room[CLS_INFER] = !pend_q && (count_q < 2'd2);
  assign slot_seq_room[CLS_TRAIN] = !pend_q && (count_q < 2'd2) && has_free && !train_exposed &&
      (is_rec == '0);

  assign accept = pend_q && engine_cp_op_ready;
  assign answer = engine_cp_rsp_valid;
  assign answer_train = answer && (held_q[0].cls == CLS_TRAIN);
  assign record = answer_train && (engine_cp_rsp.status == RSP_STOPPED) && !job_train_stop;
  assign issue_train = seq_slot_issue && (seq_slot_cls == CLS_TRAIN);

  // Recorded ops go out oldest first, never beside a new op. A held training
  // op that saw its stop may still be recorded, so nothing is sent again
  // until it has answered, which keeps the records in program order.
  assign reissue = job_train_issue_en && (is_rec != '0) && !pend_q && (count_q < 2'd2) &&
      !train_exposed && !seq_slot_issue;

  // BUFFERS
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic fill;
    logic save;
    logic send;
    logic free;

    assign fill = issue_train && (free_buffer == 1'(b));
    assign save = record && (held_q[0].buffer == 1'(b));
    assign send = reissue && (rec_buffer == 1'(b));
    assign free = answer_train && !record && (held_q[0].buffer == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_q[b]         <= BUF_FREE;
        train_op_q[b]    <= '0;
        train_index_q[b] <= '0;
      end else begin
        if (fill || send) begin
          buf_q[b] <= BUF_BUSY;
        end else if (save) begin
          buf_q[b] <= BUF_REC;
        end else if (free || (job_train_stop && (buf_q[b] == BUF_REC))) begin
          buf_q[b] <= BUF_FREE;
        end

        if (fill) begin
          train_op_q[b]    <= seq_slot_op;
          train_index_q[b] <= seq_slot_index;
        end else if (save) begin
          train_op_q[b].start <= engine_cp_rsp.next;
          train_op_q[b].ctx   <= engine_cp_rsp.ctx;
        end
      end
    end
  end

  // Records go out in program order. A new op is younger than any training
  // op the other buffer keeps, and a reissued op that stops again keeps its
  // age, so it goes out again ahead of a younger record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= 1'b0;
    end else if (issue_train) begin
      older_q <= (free_buffer ? (buf_q[0] == BUF_FREE) : (buf_q[1] == BUF_FREE)) ? free_buffer : !free_buffer;
    end
  end

  // PRESENTATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q        <= 1'b0;
      pend_cls_q    <= CLS_TRAIN;
      pend_buffer_q <= 1'b0;
      pend_index_q  <= '0;
      infer_op_q    <= '0;
    end else begin
      if (seq_slot_issue || reissue) begin
        pend_q <= 1'b1;
      end else if (accept) begin
        pend_q <= 1'b0;
      end

      if (seq_slot_issue) begin
        pend_cls_q    <= seq_slot_cls;
        pend_buffer_q <= free_buffer;
        pend_index_q  <= seq_slot_index;
      end else if (reissue) begin
        pend_cls_q    <= CLS_TRAIN;
        pend_buffer_q <= rec_buffer;
        pend_index_q  <= rec_buffer ? train_index_q[1] : train_index_q[0];
      end

      if (seq_slot_issue && (seq_slot_cls == CLS_INFER)) begin
        infer_op_q <= seq_slot_op;
      end
    end
  end

  assign cp_engine_op_valid = pend_q;
  assign cp_engine_op = (pend_cls_q == CLS_INFER) ? infer_op_q :
      (pend_buffer_q ? train_op_q[1] : train_op_q[0]);

  // HELD QUEUE
  assign taken = '{
          cls: pend_cls_q,
          buffer: pend_buffer_q,
          exposed: seq_class_stop[pend_cls_q],
          index: pend_index_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      for (int i = 0; i < 2; i++) begin
        held_q[i] <= held_t'('0);
      end
    end else begin
      count_q <= count_q + 2'(accept) - 2'(answer);

      for (int i = 0; i < 2; i++) begin
        held_q[i].exposed <= held_q[i].exposed || seq_class_stop[held_q[i].cls];
      end

      // An op taken in the cycle of an answer lands behind the shifted one.
      if (answer) begin
        held_q[0]         <= held_q[1];
        held_q[0].exposed <= held_q[1].exposed || seq_class_stop[held_q[1].cls];
      end
      if (accept && answer) begin
        held_q[0] <= taken;
      end else if (accept) begin
        held_q[count_q[0]] <= taken;
      end
    end
  end

  // The engine status, code and saturation flag are read by the sequencer.
  logic unused_rsp;
  assign unused_rsp         = ^{engine_cp_rsp.status, engine_cp_rsp.err, engine_cp_rsp.sat};

  // OUTPUTS
  assign slot_seq_reissue   = reissue;
  assign slot_seq_rsp_cls   = held_q[0].cls;
  assign slot_seq_rsp_index = held_q[0].index;
  assign slot_seq_parked    = (is_rec != '0);
  assign slot_seq_held      = count_q;
  assign slot_seq_records   = 2'(is_rec[0]) + 2'(is_rec[1]);

  always_comb begin
    slot_seq_holds = '0;
    slot_seq_busy  = '0;
    if (pend_q) begin
      slot_seq_holds[pend_cls_q] = 1'b1;
    end
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < count_q) begin
        slot_seq_holds[held_q[i].cls] = 1'b1;
        slot_seq_busy[held_q[i].cls]  = 1'b1;
      end
    end
  end

  always_comb begin
    if (pend_q) begin
      slot_seq_state     = SLOT_PEND;
      slot_seq_state_cls = pend_cls_q;
    end else begin
      slot_seq_state     = (count_q != '0) ? SLOT_RUN : SLOT_IDLE;
      slot_seq_state_cls = held_q[0].cls;
    end
  end

endmodule

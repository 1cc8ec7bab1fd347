// Job sequence of one class: descriptor fetch, preload, run, drain and status write-back.
module snr_cp_job
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    parameter job_class_e CLS = CLS_TRAIN
) (
    input logic clk,
    input logic rst_n,

    // RING
    input  logic              ring_nonempty,
    input  logic [AXI_AW-1:0] ring_slot_addr,
    input  logic              job_fetch_hold,
    output logic              job_ring_advance,

    // DMA CONTROL PORT
    output logic         job_ctl_valid,
    output dma_ctl_req_t job_ctl_req,
    input  logic         ctl_job_grant,
    input  logic         ctl_job_rsp_valid,
    input  dma_ctl_rsp_t dma_cp_ctl_rsp,

    // CLASS WINDOW
    input spad_line_t win_base,
    input spad_line_t win_limit,

    // PROGRAM CONTEXT
    output logic                      job_desc_load,
    output logic     [          31:0] job_prog_line,
    output logic                      job_run,
    output logic                      job_issue_en,
    input  logic                      job_may_issue,
    input  logic                      ctx_idle,
    input  logic                      ctx_head_valid,
    input  op_kind_e                  ctx_head_kind,
    input  err_e                      ctx_head_err,
    input  logic     [OP_INDEX_W-1:0] ctx_head_index,
    output logic                      job_head_pop,

    // SEQUENCER
    input  logic                  seq_quiet,
    input  logic                  seq_parked,
    input  logic                  seq_err_valid,
    input  err_e                  seq_err_code,
    input  logic [OP_INDEX_W-1:0] seq_err_index,
    input  logic                  seq_step_invalid_set,
    output logic                  job_stop,

    // DMA CLASS STATUS
    input  logic dma_wr_pending,
    input  logic dma_rd_pending,
    input  logic dma_rd_err,
    input  logic dma_wr_err,
    output logic job_flag_clear,

    // STEP STATE, TRAINING ONLY
    input  logic reg_abort_req,
    input  logic opt_norm_sat,
    input  logic vec_loss_sat,
    output logic job_abort_pending,
    output logic job_step_invalid,
    output logic job_commit,
    output logic job_discard,
    output logic job_commit_busy,

    // EVENTS
    output job_state_e                  job_state,
    output logic                        job_start,
    output logic                        job_active,
    output logic                        job_busy,
    output logic       [     IRQ_W-1:0] job_irq_set,
    output logic                        job_err_valid,
    output err_e                        job_err_code,
    output logic       [OP_INDEX_W-1:0] job_err_index,
    output logic                        job_uncommitted
);

  localparam bit TRAIN = (CLS == CLS_TRAIN);

  job_state_e                  state_q;
  job_state_e                  state_d;
  logic                        req_sent_q;
  logic                        fetch_err_q;
  logic                        preload_done_q;
  logic                        reason_commit_q;
  logic                        reason_end_q;  // reached END or COMMIT
  logic       [OP_INDEX_W-1:0] end_index_q;
  logic       [          31:0] prog_line_q;
  logic       [          15:0] preload_ops_q;
  logic       [    AXI_AW-1:0] preload_addr_q;
  logic                        irq_flag_q;
  err_e                        err_code_q;
  logic       [OP_INDEX_W-1:0] err_index_q;
  logic                        abort_pending_q;
  logic                        step_invalid_q;
  outcome_e                    outcome_q;
  logic       [          31:0] status_q;
  desc_t                       desc;

  // error capture, the first error or abort of a job wins
  logic                        rec_valid;
  err_e                        rec_code;
  logic       [OP_INDEX_W-1:0] rec_index;
  logic                        rec_first;

  // completion
  logic                        step_invalid;
  logic                        loss_sat;
  outcome_e                    fin_outcome;
  err_e                        fin_code;
  logic       [OP_INDEX_W-1:0] fin_index;
  logic       [          32:0] preload_end;
  logic                        preload_ok;
  logic                        abort_window;

  assign desc = desc_t'(dma_cp_ctl_rsp.data);

  // PRELOAD WINDOW CHECK
  assign preload_end = {1'b0, prog_line_q} + 33'(preload_ops_q);
  assign preload_ok = (prog_line_q >= 32'(win_base)) && (preload_end <= 33'(win_limit));

  // STATE MACHINE
  always_comb begin
    state_d      = state_q;
    rec_valid    = 1'b0;
    rec_code     = ERR_NONE;
    rec_index    = OP_INDEX_NONE;
    job_head_pop = 1'b0;
    case (state_q)
      JOB_IDLE: begin
        if (ring_nonempty && !job_fetch_hold) begin
          state_d = JOB_FETCH;
        end
      end
      JOB_FETCH: begin
        if (ctl_job_rsp_valid) begin
          state_d = JOB_START;
        end
      end
      JOB_START: state_d = JOB_SETUP;
      JOB_SETUP: begin
        if (fetch_err_q) begin
          rec_valid = 1'b1;
          rec_code  = ERR_DESC;
          state_d   = JOB_STOP;
        end else if (abort_pending_q) begin
          state_d = JOB_STOP;
        end else if ((preload_ops_q != '0) && !preload_done_q) begin
          if (preload_ok) begin
            state_d = JOB_PRELOAD;
          end else begin
            rec_valid = 1'b1;
            rec_code  = ERR_PRELOAD;
            state_d   = JOB_STOP;
          end
        end else if (ctx_idle) begin
          state_d = JOB_RUN;
        end
      end
      JOB_PRELOAD: begin
        if (ctl_job_rsp_valid) begin
          if (dma_cp_ctl_rsp.error) begin
            rec_valid = 1'b1;
            rec_code  = ERR_RD_RESP;
            state_d   = JOB_STOP;
          end else begin
            state_d = JOB_SETUP;
          end
        end
      end
      JOB_RUN: begin
        if (seq_err_valid) begin
          rec_valid = 1'b1;
          rec_code  = seq_err_code;
          rec_index = seq_err_index;
          state_d   = JOB_STOP;
        end else if (abort_pending_q) begin
          state_d = JOB_STOP;
        end else if (job_issue_en && ctx_head_valid) begin
          case (ctx_head_kind)
            // An op refused here fails only once every earlier op of the
            // class has completed, as if it had issued with a full wait.
            KIND_ERROR: begin
              if (seq_quiet && !seq_parked) begin
                rec_valid    = 1'b1;
                rec_code     = ctx_head_err;
                rec_index    = ctx_head_index;
                job_head_pop = 1'b1;
                state_d      = JOB_STOP;
              end
            end
            KIND_END: begin
              if (seq_quiet && !seq_parked) begin
                job_head_pop = 1'b1;
                state_d      = JOB_DRAIN;
              end
            end
            KIND_COMMIT: begin
              if (seq_quiet && !seq_parked) begin
                job_head_pop = 1'b1;
                state_d      = JOB_COMMIT;
              end
            end
            default: ;
          endcase
        end
      end
      JOB_STOP: begin
        if (seq_err_valid) begin
          rec_valid = 1'b1;
          rec_code  = seq_err_code;
          rec_index = seq_err_index;
        end
        if (seq_quiet && !seq_parked) begin
          state_d = JOB_DRAIN;
        end
      end
      // A job that reached END or COMMIT ends in error when a class flag
      // is set, with the index of that op, read error first. The flip cycle
      // looks again in case a flag rises with the last response.
      JOB_DRAIN, JOB_COMMIT, JOB_FINAL: begin
        if (reason_end_q && (dma_rd_err || dma_wr_err)) begin
          rec_valid = 1'b1;
          rec_code  = dma_rd_err ? ERR_RD_RESP : ERR_WR_RESP;
          rec_index = end_index_q;
        end
        if (state_q == JOB_FINAL) begin
          state_d = JOB_STATUS;
        end else if (!dma_wr_pending && !dma_rd_pending) begin
          state_d = JOB_FINAL;
        end
      end
      JOB_STATUS: begin
        if (ctl_job_rsp_valid) begin
          state_d = JOB_IDLE;
        end
      end
      default:   state_d = JOB_IDLE;
    endcase
  end

  assign rec_first = rec_valid && (err_code_q == ERR_NONE) && !abort_pending_q;

  // OUTCOME
  assign step_invalid = TRAIN && (step_invalid_q || opt_norm_sat);
  assign loss_sat = TRAIN && vec_loss_sat;

  always_comb begin
    fin_code  = ERR_NONE;
    fin_index = OP_INDEX_NONE;
    if (err_code_q != ERR_NONE) begin
      fin_outcome = OUT_ERROR;
      fin_code    = err_code_q;
      fin_index   = err_index_q;
    end else if (rec_first) begin
      fin_outcome = OUT_ERROR;
      fin_code    = rec_code;
      fin_index   = rec_index;
    end else if (abort_pending_q) begin
      fin_outcome = OUT_ABORTED;
    end else if (reason_commit_q) begin
      fin_outcome = step_invalid ? OUT_DISCARDED : OUT_COMMITTED;
    end else begin
      fin_outcome = OUT_DONE;
    end
  end

  // An abort counts from the cycle after its register write. It is taken
  // until the flip cycle (JOB_FINAL), so one written in that cycle is ignored.
  // A job whose descriptor fetch failed is not abortable.
  always_comb begin
    case (state_q)
      JOB_START, JOB_SETUP, JOB_PRELOAD, JOB_RUN, JOB_STOP, JOB_DRAIN, JOB_COMMIT:
      abort_window = TRAIN && !fetch_err_q;
      default: abort_window = 1'b0;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= JOB_IDLE;
      req_sent_q      <= 1'b0;
      fetch_err_q     <= 1'b0;
      preload_done_q  <= 1'b0;
      reason_commit_q <= 1'b0;
      reason_end_q    <= 1'b0;
      end_index_q     <= OP_INDEX_NONE;
      prog_line_q     <= '0;
      preload_ops_q   <= '0;
      preload_addr_q  <= '0;
      irq_flag_q      <= 1'b0;
      err_code_q      <= ERR_NONE;
      err_index_q     <= OP_INDEX_NONE;
      abort_pending_q <= 1'b0;
      step_invalid_q  <= 1'b0;
      outcome_q       <= OUT_NONE;
      status_q        <= '0;
    end else begin
      state_q <= state_d;

      // control port handshake
      if (ctl_job_grant) begin
        req_sent_q <= 1'b1;
      end else if (ctl_job_rsp_valid) begin
        req_sent_q <= 1'b0;
      end

      // descriptor
      if (job_desc_load) begin
        fetch_err_q     <= dma_cp_ctl_rsp.error;
        preload_done_q  <= 1'b0;
        reason_commit_q <= 1'b0;
        reason_end_q    <= 1'b0;
        prog_line_q     <= desc.prog_line;
        preload_ops_q   <= dma_cp_ctl_rsp.error ? '0 : desc.preload_ops;
        preload_addr_q  <= desc.preload_addr[AXI_AW-1:0];
        irq_flag_q      <= !dma_cp_ctl_rsp.error && desc.flags[DESC_FLAG_IRQ];
        err_code_q      <= ERR_NONE;
        err_index_q     <= OP_INDEX_NONE;
      end
      if ((state_q == JOB_PRELOAD) && ctl_job_rsp_valid) begin
        preload_done_q <= 1'b1;
      end
      if ((state_q == JOB_RUN) && (state_d == JOB_COMMIT)) begin
        reason_commit_q <= 1'b1;
      end
      if (job_head_pop && (ctx_head_kind != KIND_ERROR)) begin
        reason_end_q <= 1'b1;
        end_index_q  <= ctx_head_index;
      end
      if (rec_first) begin
        err_code_q  <= rec_code;
        err_index_q <= rec_index;
      end

      // step state
      if (state_d == JOB_IDLE) begin
        abort_pending_q <= 1'b0;
      end else if (reg_abort_req && abort_window) begin
        abort_pending_q <= 1'b1;
      end
      if (job_start) begin
        step_invalid_q <= 1'b0;
      end else if (TRAIN && seq_step_invalid_set) begin
        step_invalid_q <= 1'b1;
      end

      // completion
      if (state_q == JOB_FINAL) begin
        outcome_q <= fin_outcome;
        status_q <= {
          fin_index, fin_code, loss_sat, dma_rd_err, dma_wr_err, step_invalid, fin_outcome
        };
      end
    end
  end

  // DMA CONTROL REQUESTS
  always_comb begin
    job_ctl_req       = '0;
    job_ctl_req.cls   = CLS;
    job_ctl_req.line  = spad_line_t'(prog_line_q);
    job_ctl_req.lines = preload_ops_q;
    job_ctl_req.data  = status_q;
    case (state_q)
      JOB_PRELOAD: begin
        job_ctl_req.kind = CTL_PRELOAD;
        job_ctl_req.addr = preload_addr_q;
      end
      JOB_STATUS: begin
        job_ctl_req.kind = CTL_STATUS_WRITE;
        job_ctl_req.addr = {ring_slot_addr[AXI_AW-1:LINE_OFFSET_W], STATUS_WORD_OFFSET};
      end
      default: begin
        job_ctl_req.kind = CTL_DESC_FETCH;
        job_ctl_req.addr = ring_slot_addr;
      end
    endcase
  end

  assign job_ctl_valid = ((state_q == JOB_FETCH) || (state_q == JOB_PRELOAD) ||
                          (state_q == JOB_STATUS)) && !req_sent_q;

  // CONTEXT AND SEQUENCER CONTROL
  assign job_desc_load = (state_q == JOB_FETCH) && ctl_job_rsp_valid;
  assign job_prog_line = prog_line_q;
  assign job_run = (state_q == JOB_RUN);
  assign job_issue_en = (state_q == JOB_RUN) && job_may_issue && !abort_pending_q;
  assign job_stop = (state_q == JOB_STOP);

  // EVENTS
  assign job_state = state_q;
  // A failed descriptor fetch skips the start actions.
  assign job_start = (state_q == JOB_START) && !fetch_err_q;
  assign job_flag_clear = job_start;
  assign job_active = (state_q != JOB_IDLE) && (state_q != JOB_FETCH);
  assign job_busy = (state_q != JOB_IDLE);
  assign job_ring_advance = (state_q == JOB_STATUS) && ctl_job_rsp_valid;
  assign job_abort_pending = abort_pending_q;
  assign job_step_invalid = step_invalid;
  assign job_commit = TRAIN && (state_q == JOB_FINAL) && (fin_outcome == OUT_COMMITTED);
  assign job_discard = TRAIN && (state_q == JOB_FINAL) && (fin_outcome != OUT_COMMITTED);
  assign job_commit_busy = (state_q == JOB_COMMIT) || ((state_q == JOB_FINAL) && reason_commit_q);
  assign job_uncommitted = TRAIN && (state_q == JOB_FINAL) &&
      (fin_outcome != OUT_COMMITTED) && (fin_outcome != OUT_DONE);

  // Interrupt causes are raised with the head advance, after the status
  // write has been answered.
  always_comb begin
    job_irq_set = '0;
    if (job_ring_advance) begin
      if (TRAIN) begin
        job_irq_set[IRQ_TRAIN_COMMITTED] = irq_flag_q && (outcome_q == OUT_COMMITTED);
        job_irq_set[IRQ_TRAIN_UNCOMMITTED] = irq_flag_q && ((outcome_q == OUT_DONE) ||
            (outcome_q == OUT_DISCARDED) || (outcome_q == OUT_ABORTED));
      end else begin
        job_irq_set[IRQ_INFER_DONE] = irq_flag_q;
      end
      job_irq_set[IRQ_ERROR] = (outcome_q == OUT_ERROR) || dma_cp_ctl_rsp.error;
    end
  end

  // ERROR INFORMATION
  always_comb begin
    job_err_valid = 1'b0;
    job_err_code  = ERR_NONE;
    job_err_index = OP_INDEX_NONE;
    if (rec_first) begin
      job_err_valid = 1'b1;
      job_err_code  = rec_code;
      job_err_index = rec_index;
    end else if (job_ring_advance && dma_cp_ctl_rsp.error) begin
      job_err_valid = 1'b1;
      job_err_code  = ERR_DESC;
    end
  end

  // Descriptor fields that the block neither reads nor writes.
  logic unused_desc;
  assign unused_desc = ^{desc.rsvd60, desc.status, desc.user, desc.args,
                         desc.preload_addr[63:AXI_AW], desc.flags[15:1]};

endmodule

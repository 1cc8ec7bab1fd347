// Program context of one class: op fetch ahead, op FIFO, loops and argument registers.
module snr_cp_ctx
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    parameter job_class_e CLS = CLS_TRAIN,
    parameter int unsigned DEPTH = OP_FIFO_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                job_desc_load,
    input  dma_ctl_rsp_t        dma_cp_ctl_rsp,
    input  logic         [31:0] job_prog_line,
    input  logic                job_run,
    input  logic                job_issue_en,
    input  spad_line_t          win_base,
    input  spad_line_t          win_limit,
    output logic                ctx_idle,

    // OP FETCH
    output logic                        ctx_fetch_valid,
    output spad_line_t                  ctx_fetch_line,
    output logic       [OP_INDEX_W-1:0] ctx_fetch_index,
    output logic                        ctx_fetch_epoch,
    input  logic                        fetch_ctx_grant,
    input  logic                        fetch_ctx_rsp_valid,
    input  logic       [ LINE_BITS-1:0] fetch_ctx_rsp_data,
    input  logic       [OP_INDEX_W-1:0] fetch_ctx_rsp_index,
    input  logic                        fetch_ctx_rsp_epoch,

    // HEAD OF THE OP FIFO
    output logic                           ctx_head_valid,
    output op_entry_t                      ctx_head,
    input  logic                           seq_head_pop,
    input  logic                           job_head_pop,
    output logic      [NUM_ARGS-1:0][31:0] ctx_args,

    // PROGRAM POSITION
    input  logic                              job_err_valid,
    input  logic [OP_INDEX_W-1:0]             job_err_index,
    output logic [OP_INDEX_W-1:0]             ctx_op_index,
    output logic [     LOOPS-1:0]             ctx_loop_busy,
    output logic [     LOOPS-1:0][LOOP_W-1:0] ctx_loop_count,

    // OBSERVATION
    output logic [COUNT_W-1:0] ctx_fifo_count,
    output logic [COUNT_W-1:0] ctx_inflight,
    output logic               ctx_fifo_push,
    output logic               ctx_fifo_ready
);

  // FETCH STATE
  logic      [OP_INDEX_W-1:0]       pc_q;  // next op to fetch
  logic      [          31:0]       fetch_line_q;  // prog_line + pc_q
  logic                             hold_q;  // stopped at a LOOP, END, COMMIT or error
  logic                             epoch_q;
  logic                             win_err_q;
  logic      [   COUNT_W-1:0]       inflight_q;
  logic                             fetch_want;
  logic                             fetch_in_win;
  logic                             rsp_keep;

  // ARGUMENTS AND LOOPS
  logic      [  NUM_ARGS-1:0][31:0] args_q;
  logic      [     LOOPS-1:0]       loop_busy_q;
  logic      [     LOOPS-1:0][15:0] loop_count_q;

  // PROGRAM POSITION
  logic      [OP_INDEX_W-1:0]       op_index_q;  // next op to issue, or the op that ended the job
  logic                             ran_q;  // the program has been running

  // FIFO
  op_entry_t                        rsp_entry;
  op_entry_t                        fifo_head;
  logic                             fifo_valid;
  logic                             fifo_pop;
  logic      [   COUNT_W-1:0]       fifo_count;
  logic                             win_err_head;
  logic                             loop_pop;
  desc_t                            desc;
  op_loop_t                         head_loop;
  logic                             loop_level;
  logic      [          15:0]       loop_value;
  logic                             loop_jump;

  assign desc = desc_t'(dma_cp_ctl_rsp.data);

  // DECODE
  // Checks that need nothing but the op line are made here, so a bad op
  // reaches the head as an error entry in program order.
  op_line_t rsp_line;
  op_dma_t  rsp_dma;
  op_loop_t rsp_loop;

  assign rsp_line = op_line_t'(fetch_ctx_rsp_data);
  assign rsp_dma  = op_dma_t'(rsp_line.body);
  assign rsp_loop = op_loop_t'(rsp_line.body);

  always_comb begin
    rsp_entry.line  = rsp_line;
    rsp_entry.index = fetch_ctx_rsp_index;
    rsp_entry.kind  = KIND_UNIT;
    rsp_entry.unit  = (rsp_line.hdr.subop == DMA_STORE) ? UNIT_ST : UNIT_LD;
    rsp_entry.err   = ERR_NONE;
    case (rsp_line.hdr.opcode)
      OPC_END:  rsp_entry.kind = KIND_END;
      OPC_COMMIT: begin
        rsp_entry.kind = (CLS == CLS_INFER) ? KIND_ERROR : KIND_COMMIT;
        rsp_entry.err  = (CLS == CLS_INFER) ? ERR_CLASS : ERR_NONE;
      end
      OPC_LOOP: begin
        rsp_entry.kind = (rsp_loop.count == '0) ? KIND_ERROR : KIND_LOOP;
        rsp_entry.err  = (rsp_loop.count == '0) ? ERR_BAD_OP : ERR_NONE;
      end
      OPC_DMA: begin
        if (rsp_dma.mflags[DMA_MF_ARG] && (rsp_dma.arg >= 8'(NUM_ARGS))) begin
          rsp_entry.kind = KIND_ERROR;
          rsp_entry.err  = ERR_BAD_OP;
        end
      end
      OPC_GEMM: rsp_entry.unit = UNIT_GEMM;
      OPC_VEC: begin
        rsp_entry.unit = UNIT_VEC;
        if ((CLS == CLS_INFER) && (rsp_line.hdr.subop == VEC_MSE)) begin
          rsp_entry.kind = KIND_ERROR;
          rsp_entry.err  = ERR_CLASS;
        end
      end
      OPC_OPT: begin
        rsp_entry.unit = UNIT_OPT;
        if (CLS == CLS_INFER) begin
          rsp_entry.kind = KIND_ERROR;
          rsp_entry.err  = ERR_CLASS;
        end
      end
      default: begin
        rsp_entry.kind = KIND_ERROR;
        rsp_entry.err  = ERR_BAD_OP;
      end
    endcase
  end


  // FETCH REQUESTS
  // Lines are requested only while their FIFO slot is free, so a response
  // never meets a full FIFO.
  assign fetch_want = job_run && !hold_q && !win_err_q &&
      ((32'(fifo_count) + 32'(inflight_q)) < DEPTH);
  assign fetch_in_win = (fetch_line_q >= 32'(win_base)) && (fetch_line_q < 32'(win_limit));
  assign ctx_fetch_valid = fetch_want && fetch_in_win;
  assign ctx_fetch_line = spad_line_t'(fetch_line_q);
  assign ctx_fetch_index = pc_q;
  assign ctx_fetch_epoch = epoch_q;

  // Responses of an older epoch belong to lines past a LOOP, END, COMMIT
  // or error and are dropped.
  assign rsp_keep = fetch_ctx_rsp_valid && job_run && (fetch_ctx_rsp_epoch == epoch_q);

  // LOOP
  assign head_loop = op_loop_t'(fifo_head.line.body);
  assign loop_level = fifo_head.line.hdr.subop[LOOP_LEVEL_BIT];
  assign loop_value = loop_busy_q[loop_level] ? loop_count_q[loop_level] : head_loop.count - 1'b1;
  assign loop_jump = (loop_value != '0);
  assign loop_pop = job_issue_en && fifo_valid && (fifo_head.kind == KIND_LOOP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q         <= '0;
      fetch_line_q <= '0;
      hold_q       <= 1'b0;
      epoch_q      <= 1'b0;
      win_err_q    <= 1'b0;
      inflight_q   <= '0;
      args_q       <= '0;
      loop_busy_q  <= '0;
      loop_count_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(fetch_ctx_grant) - COUNT_W'(fetch_ctx_rsp_valid);

      if (job_desc_load) begin
        pc_q         <= '0;
        fetch_line_q <= desc.prog_line;
        hold_q       <= 1'b0;
        args_q       <= desc.args;
        loop_busy_q  <= '0;
        loop_count_q <= '0;
      end else if (rsp_keep && (rsp_entry.kind != KIND_UNIT)) begin
        // stop fetching and rewind to the op after this one
        pc_q         <= fetch_ctx_rsp_index + 1'b1;
        fetch_line_q <= job_prog_line + 32'(fetch_ctx_rsp_index) + 1'b1;
        hold_q       <= 1'b1;
        epoch_q      <= !epoch_q;
      end else if (loop_pop) begin
        hold_q <= 1'b0;
        if (loop_jump) begin
          pc_q         <= head_loop.target;
          fetch_line_q <= job_prog_line + 32'(head_loop.target);
        end
      end else if (fetch_ctx_grant) begin
        pc_q         <= pc_q + 1'b1;
        fetch_line_q <= fetch_line_q + 1'b1;
      end

      // A rewind refetches, and rechecks, the line that failed.
      if (job_desc_load || (rsp_keep && (rsp_entry.kind != KIND_UNIT))) begin
        win_err_q <= 1'b0;
      end else if (fetch_want && !fetch_in_win) begin
        win_err_q <= 1'b1;
      end

      if (loop_pop) begin
        for (int i = 0; i < NUM_ARGS; i++) begin
          args_q[i] <= args_q[i] + head_loop.step[i*32+:32];
        end
        loop_busy_q[loop_level]  <= loop_jump;
        loop_count_q[loop_level] <= loop_value - 16'(loop_jump);
      end
    end
  end

  // OP FIFO
  // Outside RUN the FIFO drains, so a new job starts from an empty FIFO.
  assign fifo_pop = !job_run || seq_head_pop || job_head_pop || loop_pop;

  snr_fifo #(
      .DEPTH(DEPTH),
      .T    (op_entry_t)
  ) u_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_keep),
      .in_ready (ctx_fifo_ready),
      .in_data  (rsp_entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  // HEAD
  // A fetch outside the window becomes an error entry once every earlier op
  // has left the FIFO.
  assign win_err_head   = win_err_q && !fifo_valid && (inflight_q == '0);
  assign ctx_head_valid = job_run && (fifo_valid || win_err_head);

  always_comb begin
    ctx_head = fifo_head;
    if (!fifo_valid) begin
      ctx_head       = '0;
      ctx_head.index = pc_q;
      ctx_head.kind  = KIND_ERROR;
      ctx_head.err   = ERR_WINDOW;
    end
  end

  // PROGRAM POSITION
  // Only ops leaving the head move the index, so prefetch never shows. The
  // op that ends a job, or its first error, stays until the next descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_index_q <= '0;
      ran_q      <= 1'b0;
    end else begin
      if (job_desc_load) begin
        ran_q <= 1'b0;
      end else if (job_run) begin
        ran_q <= 1'b1;
      end

      if (job_desc_load) begin
        op_index_q <= '0;
      end else if (job_err_valid) begin
        op_index_q <= job_err_index;
      end else if (job_head_pop) begin
        op_index_q <= ctx_head.index;
      end else if (loop_pop) begin
        op_index_q <= loop_jump ? head_loop.target : fifo_head.index + 1'b1;
      end else if (seq_head_pop) begin
        op_index_q <= fifo_head.index + 1'b1;
      end
    end
  end

  assign ctx_op_index = (ran_q || job_run) ? op_index_q : OP_INDEX_NONE;
  assign ctx_loop_busy = loop_busy_q;
  assign ctx_loop_count = loop_count_q;
  assign ctx_args = args_q;
  assign ctx_idle = !fifo_valid && (inflight_q == '0);
  assign ctx_fifo_count = fifo_count;
  assign ctx_inflight = inflight_q;
  assign ctx_fifo_push = rsp_keep;

  logic unused_desc;
  assign unused_desc = ^{desc.rsvd60, desc.status, desc.user, desc.preload_addr, desc.flags,
                         desc.preload_ops, dma_cp_ctl_rsp.error, head_loop.rsvd, head_loop.rsvd8,
                         rsp_dma, rsp_loop};

endmodule

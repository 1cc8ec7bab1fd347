// Command processor: registers, descriptor rings, job contexts, op issue and preemption.
module snr_cp
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    parameter int unsigned ARRAY = 8,
    parameter int unsigned SPAD_BYTES = 256 * 1024,
    parameter int unsigned VEC_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 irq,

    // UNIT OP PORTS
    output logic            cp_ld_op_valid,
    input  logic            ld_cp_op_ready,
    output unit_op_t        cp_ld_op,
    output logic      [1:0] cp_ld_stop,
    input  logic            ld_cp_rsp_valid,
    input  unit_rsp_t       ld_cp_rsp,
    output logic            cp_st_op_valid,
    input  logic            st_cp_op_ready,
    output unit_op_t        cp_st_op,
    output logic      [1:0] cp_st_stop,
    input  logic            st_cp_rsp_valid,
    input  unit_rsp_t       st_cp_rsp,
    output logic            cp_gemm_op_valid,
    input  logic            gemm_cp_op_ready,
    output unit_op_t        cp_gemm_op,
    output logic            cp_gemm_stop,
    input  logic            gemm_cp_rsp_valid,
    input  unit_rsp_t       gemm_cp_rsp,
    output logic            cp_vec_op_valid,
    input  logic            vec_cp_op_ready,
    output unit_op_t        cp_vec_op,
    output logic            cp_vec_stop,
    input  logic            vec_cp_rsp_valid,
    input  unit_rsp_t       vec_cp_rsp,
    output logic            cp_opt_op_valid,
    input  logic            opt_cp_op_ready,
    output unit_op_t        cp_opt_op,
    output logic            cp_opt_stop,
    input  logic            opt_cp_rsp_valid,
    input  unit_rsp_t       opt_cp_rsp,

    // DMA CONTROL PORT AND CLASS STATUS
    output logic               cp_dma_ctl_valid,
    input  logic               dma_cp_ctl_ready,
    output dma_ctl_req_t       cp_dma_ctl,
    input  logic               dma_cp_ctl_rsp_valid,
    input  dma_ctl_rsp_t       dma_cp_ctl_rsp,
    input  logic         [1:0] dma_cp_wr_pending,
    input  logic         [1:0] dma_cp_rd_pending,
    input  logic         [1:0] dma_cp_wr_err,
    input  logic         [1:0] dma_cp_rd_err,
    output logic         [1:0] cp_dma_flag_clear,

    // TENSOR VERSION TABLE
    output logic                             cp_tt_prog_valid,
    output tt_prog_t                         cp_tt_prog,
    input  logic                             tt_cp_prog_done,
    input  tt_prog_status_e                  tt_cp_prog_status,
    output logic            [    AXI_AW-1:0] cp_tt_ring_base  [2],
    output logic            [    AXI_AW-1:0] cp_tt_ring_bytes [2],
    output logic                             cp_tt_pin,
    output logic                             cp_tt_commit,
    output logic                             cp_tt_discard,
    input  logic            [TT_ENTRIES-1:0] tt_cp_committed,
    input  logic            [TT_ENTRIES-1:0] tt_cp_dirty,

    // SCRATCHPAD READ PORT
    output logic                      cp_spad_req_valid,
    input  logic                      spad_cp_req_ready,
    output spad_req_t                 cp_spad_req,
    input  logic                      spad_cp_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_cp_rsp_data,

    // TRAINING STATE
    output logic        cp_unit_train_start,
    output logic [31:0] cp_opt_lr,
    output logic [31:0] cp_opt_mu,
    output logic [31:0] cp_opt_scale,
    input  logic [63:0] vec_cp_loss,
    input  logic        vec_cp_loss_sat,
    input  logic [63:0] opt_cp_norm,
    input  logic        opt_cp_norm_sat,
    input  logic [23:0] vec_cp_table_status,

    // STATISTICS
    input logic                  arr_cp_mac_active,
    input logic                  gemm_cp_tile_done,
    input logic                  dma_cp_ld_beat,
    input logic                  dma_cp_st_beat,
    input logic [           1:0] dma_cp_data_burst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic                  m_axi_rlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [SPAD_PORTS-1:0] port_spad_req_valid,
    input logic [SPAD_PORTS-1:0] spad_port_req_ready
);

  localparam int unsigned FIFO_COUNT_W = $clog2(OP_FIFO_DEPTH + 1);

  // REGISTER FILE
  logic         [             3:0]               reg_ring_we           [        2];
  logic         [     AXIL_DW-1:0]               reg_wdata;
  logic         [   AXIL_DW/8-1:0]               reg_wstrb;
  logic                                          reg_abort_req;
  logic                                          reg_tt_busy;
  logic                                          reg_stats_clear;
  logic         [            31:0]               reg_act_lr;
  logic         [            31:0]               reg_act_mu;
  logic         [            31:0]               reg_act_scale;
  spad_line_t                                    reg_win_base          [        2];
  spad_line_t                                    reg_win_limit         [        2];
  logic         [     STATE_W-1:0]               job_reg_state;
  logic         [STEP_FLAGS_W-1:0]               job_reg_step_flags;
  logic         [       IRQ_W-1:0]               job_reg_irq_set;
  logic                                          job_reg_err_valid;
  job_class_e                                    job_reg_err_cls;
  err_e                                          job_reg_err_code;
  logic         [  OP_INDEX_W-1:0]               job_reg_err_index;
  logic         [            63:0]               stats_reg_value       [NUM_STATS];
  logic         [   LATENCY_W-1:0]               stats_reg_latency_max;
  logic                                          reg_stats_freeze;
  logic         [     AXIL_DW-1:0]               ctx_reg_position      [        2];
  logic         [     AXIL_DW-1:0]               ctx_reg_loops         [        2];

  // RINGS
  logic         [      AXI_AW-1:0]               ring_base             [        2];
  logic         [             3:0]               ring_size             [        2];
  logic         [  RING_PTR_W-1:0]               ring_head             [        2];
  logic         [  RING_PTR_W-1:0]               ring_tail             [        2];
  logic         [             1:0]               ring_nonempty;
  logic         [      AXI_AW-1:0]               ring_slot_addr        [        2];

  // JOBS
  job_state_e                                    job_state             [        2];
  logic         [             1:0]               job_fetch_hold;
  logic         [             1:0]               job_ring_advance;
  logic         [             1:0]               job_ctl_valid;
  dma_ctl_req_t                                  job_ctl_req           [        2];
  logic         [             1:0]               ctl_job_grant;
  logic         [             1:0]               ctl_job_rsp_valid;
  logic         [             1:0]               job_desc_load;
  logic         [            31:0]               job_prog_line         [        2];
  logic         [             1:0]               job_run;
  logic         [             1:0]               job_issue_en;
  logic         [             1:0]               job_may_issue;
  logic         [             1:0]               job_head_pop;
  logic         [             1:0]               job_stop;
  logic         [             1:0]               job_start;
  logic         [             1:0]               job_active;
  logic         [             1:0]               job_busy;
  logic         [             1:0]               job_abort_pending;
  logic         [             1:0]               job_step_invalid;
  logic         [             1:0]               job_commit;
  logic         [             1:0]               job_discard;
  logic         [             1:0]               job_commit_busy;
  logic         [             1:0]               job_uncommitted;
  logic         [       IRQ_W-1:0]               job_irq_set           [        2];
  logic         [             1:0]               job_err_valid;
  logic         [             1:0]               job_ctx_err_valid;
  err_e                                          job_err_code          [        2];
  logic         [  OP_INDEX_W-1:0]               job_err_index         [        2];
  logic                                          infer_hold;
  logic                                          train_preempted;

  // CONTEXTS
  logic         [             1:0]               ctx_idle;
  logic         [             1:0]               ctx_fetch_valid;
  spad_line_t                                    ctx_fetch_line        [        2];
  logic         [  OP_INDEX_W-1:0]               ctx_fetch_index       [        2];
  logic         [             1:0]               ctx_fetch_epoch;
  logic         [             1:0]               fetch_ctx_grant;
  logic         [             1:0]               fetch_ctx_rsp_valid;
  logic         [   LINE_BITS-1:0]               fetch_ctx_rsp_data;
  logic         [  OP_INDEX_W-1:0]               fetch_ctx_rsp_index;
  logic                                          fetch_ctx_rsp_epoch;
  logic                                          fetch_tag_ready;
  logic         [             1:0]               ctx_head_valid;
  op_entry_t                                     ctx_head              [        2];
  logic         [    NUM_ARGS-1:0][        31:0] ctx_args              [        2];
  // The bound checker is the only reader of the observation signals.
  // verilator lint_off UNUSEDSIGNAL
  logic         [FIFO_COUNT_W-1:0]               ctx_fifo_count        [        2];
  logic         [FIFO_COUNT_W-1:0]               ctx_inflight          [        2];
  slot_state_e                                   seq_slot_state        [NUM_UNITS];
  job_class_e                                    seq_slot_cls          [NUM_UNITS];
  logic         [   NUM_UNITS-1:0][SB_CNT_W-1:0] seq_issued            [        2];
  logic         [   NUM_UNITS-1:0][SB_CNT_W-1:0] seq_completed         [        2];
  logic         [   NUM_UNITS-1:0][         1:0] seq_slot_held;
  logic         [   NUM_UNITS-1:0][         1:0] seq_slot_records;
  // verilator lint_on UNUSEDSIGNAL
  logic         [             1:0]               ctx_fifo_push;
  logic         [             1:0]               ctx_fifo_ready;
  logic         [  OP_INDEX_W-1:0]               ctx_op_index          [        2];
  logic         [       LOOPS-1:0]               ctx_loop_busy         [        2];
  logic         [       LOOPS-1:0][  LOOP_W-1:0] ctx_loop_count        [        2];

  // SEQUENCER
  logic         [             1:0]               seq_head_pop;
  logic         [             1:0]               seq_quiet;
  logic                                          seq_parked;
  logic         [             1:0]               seq_err_valid;
  err_e                                          seq_err_code          [        2];
  logic         [  OP_INDEX_W-1:0]               seq_err_index         [        2];
  logic                                          seq_step_invalid_set;
  logic         [   NUM_UNITS-1:0]               seq_op_valid;
  logic         [   NUM_UNITS-1:0]               unit_op_ready;
  unit_op_t                                      seq_op                [NUM_UNITS];
  logic         [   NUM_UNITS-1:0]               seq_stop;
  logic         [             1:0]               seq_class_stop;
  logic         [   NUM_UNITS-1:0]               unit_rsp_valid;
  unit_rsp_t                                     unit_rsp              [NUM_UNITS];
  logic         [   NUM_UNITS-1:0]               seq_slot_parked;
  logic         [   NUM_UNITS-1:0]               seq_unit_busy         [        2];

  // REGISTERS
  snr_cp_regs #(
      .ARRAY     (ARRAY),
      .SPAD_BYTES(SPAD_BYTES),
      .VEC_LANES (VEC_LANES)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .irq                  (irq),
      .reg_ring_we          (reg_ring_we),
      .reg_wdata            (reg_wdata),
      .reg_wstrb            (reg_wstrb),
      .ring_reg_base        (ring_base),
      .ring_reg_size        (ring_size),
      .ring_reg_head        (ring_head),
      .ring_reg_tail        (ring_tail),
      .reg_abort_req        (reg_abort_req),
      .job_reg_state        (job_reg_state),
      .job_reg_irq_set      (job_reg_irq_set),
      .job_reg_err_valid    (job_reg_err_valid),
      .job_reg_err_cls      (job_reg_err_cls),
      .job_reg_err_code     (job_reg_err_code),
      .job_reg_err_index    (job_reg_err_index),
      .job_reg_any_busy     (job_busy != '0),
      .reg_tt_busy          (reg_tt_busy),
      .job_reg_train_copy   (job_start[CLS_TRAIN]),
      .job_reg_infer_copy   (job_start[CLS_INFER]),
      .reg_act_lr           (reg_act_lr),
      .reg_act_mu           (reg_act_mu),
      .reg_act_scale        (reg_act_scale),
      .reg_win_base         (reg_win_base),
      .reg_win_limit        (reg_win_limit),
      .cp_tt_prog_valid     (cp_tt_prog_valid),
      .cp_tt_prog           (cp_tt_prog),
      .tt_cp_prog_done      (tt_cp_prog_done),
      .tt_cp_prog_status    (tt_cp_prog_status),
      .tt_cp_committed      (tt_cp_committed),
      .tt_cp_dirty          (tt_cp_dirty),
      .vec_cp_loss          (vec_cp_loss),
      .opt_cp_norm          (opt_cp_norm),
      .job_reg_step_flags   (job_reg_step_flags),
      .vec_cp_table_status  (vec_cp_table_status),
      .ctx_reg_position     (ctx_reg_position),
      .ctx_reg_loops        (ctx_reg_loops),
      .stats_reg_value      (stats_reg_value),
      .stats_reg_latency_max(stats_reg_latency_max),
      .reg_stats_clear      (reg_stats_clear),
      .reg_stats_freeze     (reg_stats_freeze)
  );

  assign cp_opt_lr    = reg_act_lr;
  assign cp_opt_mu    = reg_act_mu;
  assign cp_opt_scale = reg_act_scale;

  // CLASS CONTROL
  // Any inference work waiting or running holds training issue and stops
  // training ops at their next work-unit boundary. Only a commit drain or
  // flip holds the inference descriptor fetch.
  assign infer_hold = ring_nonempty[CLS_INFER] || job_busy[CLS_INFER];
  assign job_may_issue[CLS_TRAIN] = !infer_hold;
  assign job_may_issue[CLS_INFER] = 1'b1;
  assign job_fetch_hold[CLS_TRAIN] = reg_tt_busy;
  assign job_fetch_hold[CLS_INFER] = reg_tt_busy || job_commit_busy[CLS_TRAIN];
  assign train_preempted = job_active[CLS_TRAIN] && job_active[CLS_INFER];

  for (genvar c = 0; c < 2; c++) begin : g_class
    localparam job_class_e CLS = job_class_e'(c);
    localparam bit TRAIN = (CLS == CLS_TRAIN);

    // RING
    snr_cp_ring u_ring (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_ring_we     (reg_ring_we[c]),
        .reg_wdata       (reg_wdata),
        .reg_wstrb       (reg_wstrb),
        .job_busy        (job_busy[c]),
        .job_ring_advance(job_ring_advance[c]),
        .ring_base       (ring_base[c]),
        .ring_size       (ring_size[c]),
        .ring_head       (ring_head[c]),
        .ring_tail       (ring_tail[c]),
        .ring_nonempty   (ring_nonempty[c]),
        .ring_slot_addr  (ring_slot_addr[c]),
        .ring_bytes      (cp_tt_ring_bytes[c])
    );

    assign cp_tt_ring_base[c] = ring_base[c];

    // JOB
    snr_cp_job #(
        .CLS(CLS)
    ) u_job (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ring_nonempty       (ring_nonempty[c]),
        .ring_slot_addr      (ring_slot_addr[c]),
        .job_fetch_hold      (job_fetch_hold[c]),
        .job_ring_advance    (job_ring_advance[c]),
        .job_ctl_valid       (job_ctl_valid[c]),
        .job_ctl_req         (job_ctl_req[c]),
        .ctl_job_grant       (ctl_job_grant[c]),
        .ctl_job_rsp_valid   (ctl_job_rsp_valid[c]),
        .dma_cp_ctl_rsp      (dma_cp_ctl_rsp),
        .win_base            (reg_win_base[c]),
        .win_limit           (reg_win_limit[c]),
        .job_desc_load       (job_desc_load[c]),
        .job_prog_line       (job_prog_line[c]),
        .job_run             (job_run[c]),
        .job_issue_en        (job_issue_en[c]),
        .job_may_issue       (job_may_issue[c]),
        .ctx_idle            (ctx_idle[c]),
        .ctx_head_valid      (ctx_head_valid[c]),
        .ctx_head_kind       (ctx_head[c].kind),
        .ctx_head_err        (ctx_head[c].err),
        .ctx_head_index      (ctx_head[c].index),
        .job_head_pop        (job_head_pop[c]),
        .seq_quiet           (seq_quiet[c]),
        .seq_parked          (TRAIN && seq_parked),
        .seq_err_valid       (seq_err_valid[c]),
        .seq_err_code        (seq_err_code[c]),
        .seq_err_index       (seq_err_index[c]),
        .seq_step_invalid_set(TRAIN && seq_step_invalid_set),
        .job_stop            (job_stop[c]),
        .dma_wr_pending      (dma_cp_wr_pending[c]),
        .dma_rd_pending      (dma_cp_rd_pending[c]),
        .dma_rd_err          (dma_cp_rd_err[c]),
        .dma_wr_err          (dma_cp_wr_err[c]),
        .job_flag_clear      (cp_dma_flag_clear[c]),
        .reg_abort_req       (TRAIN && reg_abort_req),
        .opt_norm_sat        (TRAIN && opt_cp_norm_sat),
        .vec_loss_sat        (TRAIN && vec_cp_loss_sat),
        .job_abort_pending   (job_abort_pending[c]),
        .job_step_invalid    (job_step_invalid[c]),
        .job_commit          (job_commit[c]),
        .job_discard         (job_discard[c]),
        .job_commit_busy     (job_commit_busy[c]),
        .job_state           (job_state[c]),
        .job_start           (job_start[c]),
        .job_active          (job_active[c]),
        .job_busy            (job_busy[c]),
        .job_irq_set         (job_irq_set[c]),
        .job_err_valid       (job_err_valid[c]),
        .job_err_code        (job_err_code[c]),
        .job_err_index       (job_err_index[c]),
        .job_uncommitted     (job_uncommitted[c])
    );

    // PROGRAM CONTEXT
    // A failed status write reports an error but ends no op, so it leaves
    // the op index alone.
    assign job_ctx_err_valid[c] = job_err_valid[c] && !job_ring_advance[c];

    snr_cp_ctx #(
        .CLS  (CLS),
        .DEPTH(OP_FIFO_DEPTH)
    ) u_ctx (
        .clk                (clk),
        .rst_n              (rst_n),
        .job_desc_load      (job_desc_load[c]),
        .dma_cp_ctl_rsp     (dma_cp_ctl_rsp),
        .job_prog_line      (job_prog_line[c]),
        .job_run            (job_run[c]),
        .job_issue_en       (job_issue_en[c]),
        .win_base           (reg_win_base[c]),
        .win_limit          (reg_win_limit[c]),
        .ctx_idle           (ctx_idle[c]),
        .ctx_fetch_valid    (ctx_fetch_valid[c]),
        .ctx_fetch_line     (ctx_fetch_line[c]),
        .ctx_fetch_index    (ctx_fetch_index[c]),
        .ctx_fetch_epoch    (ctx_fetch_epoch[c]),
        .fetch_ctx_grant    (fetch_ctx_grant[c]),
        .fetch_ctx_rsp_valid(fetch_ctx_rsp_valid[c]),
        .fetch_ctx_rsp_data (fetch_ctx_rsp_data),
        .fetch_ctx_rsp_index(fetch_ctx_rsp_index),
        .fetch_ctx_rsp_epoch(fetch_ctx_rsp_epoch),
        .ctx_head_valid     (ctx_head_valid[c]),
        .ctx_head           (ctx_head[c]),
        .seq_head_pop       (seq_head_pop[c]),
        .job_head_pop       (job_head_pop[c]),
        .ctx_args           (ctx_args[c]),
        .job_err_valid      (job_ctx_err_valid[c]),
        .job_err_index      (job_err_index[c]),
        .ctx_op_index       (ctx_op_index[c]),
        .ctx_loop_busy      (ctx_loop_busy[c]),
        .ctx_loop_count     (ctx_loop_count[c]),
        .ctx_fifo_count     (ctx_fifo_count[c]),
        .ctx_inflight       (ctx_inflight[c]),
        .ctx_fifo_push      (ctx_fifo_push[c]),
        .ctx_fifo_ready     (ctx_fifo_ready[c])
    );

    assign ctx_reg_position[c] = AXIL_DW'({ctx_loop_busy[c], ctx_op_index[c]});
    assign ctx_reg_loops[c]    = {ctx_loop_count[c][1], ctx_loop_count[c][0]};
  end

  // DMA CONTROL PORT
  snr_cp_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_ctl_valid       (job_ctl_valid),
      .job_ctl_req         (job_ctl_req),
      .ctl_job_grant       (ctl_job_grant),
      .ctl_job_rsp_valid   (ctl_job_rsp_valid),
      .cp_dma_ctl_valid    (cp_dma_ctl_valid),
      .dma_cp_ctl_ready    (dma_cp_ctl_ready),
      .cp_dma_ctl          (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid)
  );

  // OP FETCH
  snr_cp_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_fetch_valid    (ctx_fetch_valid),
      .ctx_fetch_line     (ctx_fetch_line),
      .ctx_fetch_index    (ctx_fetch_index),
      .ctx_fetch_epoch    (ctx_fetch_epoch),
      .fetch_ctx_grant    (fetch_ctx_grant),
      .fetch_ctx_rsp_valid(fetch_ctx_rsp_valid),
      .fetch_ctx_rsp_data (fetch_ctx_rsp_data),
      .fetch_ctx_rsp_index(fetch_ctx_rsp_index),
      .fetch_ctx_rsp_epoch(fetch_ctx_rsp_epoch),
      .cp_spad_req_valid  (cp_spad_req_valid),
      .spad_cp_req_ready  (spad_cp_req_ready),
      .cp_spad_req        (cp_spad_req),
      .spad_cp_rsp_valid  (spad_cp_rsp_valid),
      .spad_cp_rsp_data   (spad_cp_rsp_data),
      .fetch_tag_ready    (fetch_tag_ready)
  );

  // OP ISSUE
  assign unit_op_ready = {
    st_cp_op_ready, opt_cp_op_ready, vec_cp_op_ready, gemm_cp_op_ready, ld_cp_op_ready
  };
  assign unit_rsp_valid = {
    st_cp_rsp_valid, opt_cp_rsp_valid, vec_cp_rsp_valid, gemm_cp_rsp_valid, ld_cp_rsp_valid
  };
  assign unit_rsp[UNIT_LD] = ld_cp_rsp;
  assign unit_rsp[UNIT_ST] = st_cp_rsp;
  assign unit_rsp[UNIT_GEMM] = gemm_cp_rsp;
  assign unit_rsp[UNIT_VEC] = vec_cp_rsp;
  assign unit_rsp[UNIT_OPT] = opt_cp_rsp;

  snr_cp_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctx_head_valid      (ctx_head_valid),
      .ctx_head            (ctx_head),
      .ctx_args            (ctx_args),
      .seq_head_pop        (seq_head_pop),
      .job_issue_en        (job_issue_en),
      .job_stop            (job_stop),
      .seq_train_hold      (infer_hold),
      .win_base            (reg_win_base),
      .win_limit           (reg_win_limit),
      .seq_quiet           (seq_quiet),
      .seq_parked          (seq_parked),
      .seq_err_valid       (seq_err_valid),
      .seq_err_code        (seq_err_code),
      .seq_err_index       (seq_err_index),
      .seq_step_invalid_set(seq_step_invalid_set),
      .seq_op_valid        (seq_op_valid),
      .unit_op_ready       (unit_op_ready),
      .seq_op              (seq_op),
      .seq_stop            (seq_stop),
      .seq_class_stop      (seq_class_stop),
      .unit_rsp_valid      (unit_rsp_valid),
      .unit_rsp            (unit_rsp),
      .seq_unit_busy       (seq_unit_busy),
      .seq_slot_state      (seq_slot_state),
      .seq_slot_cls        (seq_slot_cls),
      .seq_slot_parked     (seq_slot_parked),
      .seq_slot_held       (seq_slot_held),
      .seq_slot_records    (seq_slot_records),
      .seq_issued          (seq_issued),
      .seq_completed       (seq_completed)
  );

  assign cp_ld_op_valid      = seq_op_valid[UNIT_LD];
  assign cp_ld_op            = seq_op[UNIT_LD];
  assign cp_ld_stop          = seq_class_stop;
  assign cp_st_op_valid      = seq_op_valid[UNIT_ST];
  assign cp_st_op            = seq_op[UNIT_ST];
  assign cp_st_stop          = seq_class_stop;
  assign cp_gemm_op_valid    = seq_op_valid[UNIT_GEMM];
  assign cp_gemm_op          = seq_op[UNIT_GEMM];
  assign cp_gemm_stop        = seq_stop[UNIT_GEMM];
  assign cp_vec_op_valid     = seq_op_valid[UNIT_VEC];
  assign cp_vec_op           = seq_op[UNIT_VEC];
  assign cp_vec_stop         = seq_stop[UNIT_VEC];
  assign cp_opt_op_valid     = seq_op_valid[UNIT_OPT];
  assign cp_opt_op           = seq_op[UNIT_OPT];
  assign cp_opt_stop         = seq_stop[UNIT_OPT];

  // VERSION TABLE AND TRAINING EVENTS
  assign cp_tt_pin           = job_start[CLS_INFER];
  assign cp_tt_commit        = job_commit[CLS_TRAIN];
  assign cp_tt_discard       = job_discard[CLS_TRAIN];
  assign cp_unit_train_start = job_start[CLS_TRAIN];

  // STATUS
  always_comb begin
    job_reg_state                        = '0;
    job_reg_state[STATE_TRAIN_ACTIVE]    = job_active[CLS_TRAIN];
    job_reg_state[STATE_TRAIN_PREEMPTED] = train_preempted;
    job_reg_state[STATE_INFER_ACTIVE]    = job_active[CLS_INFER];
    job_reg_state[STATE_COMMIT]          = job_commit_busy[CLS_TRAIN];
    job_reg_state[STATE_ABORT_PENDING]   = job_abort_pending[CLS_TRAIN];
  end
  assign job_reg_step_flags = {
    dma_cp_rd_err[CLS_INFER],
    dma_cp_wr_err[CLS_INFER],
    dma_cp_rd_err[CLS_TRAIN],
    dma_cp_wr_err[CLS_TRAIN],
    opt_cp_norm_sat,
    vec_cp_loss_sat,
    job_step_invalid[CLS_TRAIN]
  };
  assign job_reg_irq_set = job_irq_set[CLS_TRAIN] | job_irq_set[CLS_INFER];

  // The inference error is reported when both classes fail in one cycle.
  always_comb begin
    job_reg_err_valid = job_err_valid != '0;
    job_reg_err_cls = job_err_valid[CLS_INFER] ? CLS_INFER : CLS_TRAIN;
    job_reg_err_code = job_err_valid[CLS_INFER] ? job_err_code[CLS_INFER] : job_err_code[CLS_TRAIN];
    job_reg_err_index = job_err_valid[CLS_INFER] ? job_err_index[CLS_INFER] :
        job_err_index[CLS_TRAIN];
  end

  // STATISTICS
  // A preemption is an inference job starting while a training job is active.
  snr_cp_stats u_stats (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_stats_clear      (reg_stats_clear),
      .reg_stats_freeze     (reg_stats_freeze),
      .arr_cp_mac_active    (arr_cp_mac_active),
      .gemm_cp_tile_done    (gemm_cp_tile_done),
      .job_preempt          (job_start[CLS_INFER] && job_active[CLS_TRAIN]),
      .job_commit           (cp_tt_commit),
      .job_uncommitted      (job_uncommitted[CLS_TRAIN]),
      .job_ring_advance     (job_ring_advance),
      .seq_unit_busy        (seq_unit_busy),
      .dma_cp_ld_beat       (dma_cp_ld_beat),
      .dma_cp_st_beat       (dma_cp_st_beat),
      .dma_cp_data_burst    (dma_cp_data_burst),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .port_spad_req_valid  (port_spad_req_valid),
      .spad_port_req_ready  (spad_port_req_ready),
      .infer_ring_nonempty  (ring_nonempty[CLS_INFER]),
      .infer_job_idle       (job_state[CLS_INFER] == JOB_IDLE),
      .stats_reg_value      (stats_reg_value),
      .stats_reg_latency_max(stats_reg_latency_max)
  );

  // Protection bits are not used, and several job outputs exist for the
  // bound checker only.
  logic unused_cp;
  assign unused_cp = ^{s_axil_awprot, s_axil_arprot, job_commit[CLS_INFER],
                       job_discard[CLS_INFER], job_commit_busy[CLS_INFER],
                       job_abort_pending[CLS_INFER], job_step_invalid[CLS_INFER],
                       job_uncommitted[CLS_INFER], fetch_tag_ready, ctx_fifo_ready,
                       ctx_fifo_push, seq_slot_parked};

endmodule

// Both job sequences with the DMA control-port arbiter that serves them, started from reset.
module snr_cp_job_port
  import snr_pkg::*;
  import snr_cp_pkg::*;
#(
    localparam int unsigned STATE_W    = $bits(job_state_e),
    localparam int unsigned ERR_W      = $bits(err_e),
    localparam int unsigned REQ_W      = $bits(dma_ctl_req_t),
    localparam int unsigned JOB_W      = 22 + 32 + STATE_W + IRQ_W + ERR_W + OP_INDEX_W,
    localparam int unsigned OBSERVED_W = 2 * JOB_W + 1 + REQ_W
) (
    input logic clk,
    input logic rst_n,

    // RINGS
    input logic [       1:0] ring_nonempty,
    input logic [AXI_AW-1:0] ring_slot_addr[2],
    input logic [       1:0] job_fetch_hold,

    // DMA CONTROL PORT
    input logic         dma_cp_ctl_ready,
    input logic         dma_cp_ctl_rsp_valid,
    input dma_ctl_rsp_t dma_cp_ctl_rsp,

    // CLASS WINDOWS
    input spad_line_t win_base [2],
    input spad_line_t win_limit[2],

    // PROGRAM CONTEXTS
    input logic     [           1:0] job_may_issue,
    input logic     [           1:0] ctx_idle,
    input logic     [           1:0] ctx_head_valid,
    input op_kind_e                  ctx_head_kind [2],
    input err_e                      ctx_head_err  [2],
    input logic     [OP_INDEX_W-1:0] ctx_head_index[2],

    // SEQUENCER
    input logic [           1:0] seq_quiet,
    input logic                  seq_parked,
    input logic [           1:0] seq_err_valid,
    input err_e                  seq_err_code        [2],
    input logic [OP_INDEX_W-1:0] seq_err_index       [2],
    input logic                  seq_step_invalid_set,

    // DMA CLASS STATUS
    input logic [1:0] dma_wr_pending,
    input logic [1:0] dma_rd_pending,
    input logic [1:0] dma_rd_err,
    input logic [1:0] dma_wr_err,

    // STEP STATE
    input logic reg_abort_req,
    input logic opt_norm_sat,
    input logic vec_loss_sat,

    // EVERY OUTPUT, ONE CYCLE LATE
    output logic [OBSERVED_W-1:0] observed_q
);

  // RESET AT START
  // Registers without a reset value start unknown in the proof, so the
  // units are held in reset for the first two cycles.
  logic [1:0] boot_q = 2'b00;
  logic       unit_rst_n;

  always_ff @(posedge clk) begin
    if (!boot_q[1]) begin
      boot_q <= boot_q + 2'd1;
    end
  end

  assign unit_rst_n = rst_n && boot_q[1];

  // JOBS
  logic         [           1:0] job_ctl_valid;
  dma_ctl_req_t                  job_ctl_req       [2];
  logic         [           1:0] ctl_job_grant;
  logic         [           1:0] ctl_job_rsp_valid;
  logic         [          21:0] job_flags         [2];
  logic         [          31:0] job_prog_line     [2];
  job_state_e                    job_state         [2];
  logic         [     IRQ_W-1:0] job_irq_set       [2];
  err_e                          job_err_code      [2];
  logic         [OP_INDEX_W-1:0] job_err_index     [2];
  logic                          cp_dma_ctl_valid;
  dma_ctl_req_t                  cp_dma_ctl;

  for (genvar c = 0; c < 2; c++) begin : g_class
    localparam job_class_e CLS = job_class_e'(c);
    localparam bit TRAIN = (CLS == CLS_TRAIN);

    snr_cp_job #(
        .CLS(CLS)
    ) u_job (
        .clk                 (clk),
        .rst_n               (unit_rst_n),
        .ring_nonempty       (ring_nonempty[c]),
        .ring_slot_addr      (ring_slot_addr[c]),
        .job_fetch_hold      (job_fetch_hold[c]),
        .job_ring_advance    (job_flags[c][0]),
        .job_ctl_valid       (job_ctl_valid[c]),
        .job_ctl_req         (job_ctl_req[c]),
        .ctl_job_grant       (ctl_job_grant[c]),
        .ctl_job_rsp_valid   (ctl_job_rsp_valid[c]),
        .dma_cp_ctl_rsp      (dma_cp_ctl_rsp),
        .win_base            (win_base[c]),
        .win_limit           (win_limit[c]),
        .job_desc_load       (job_flags[c][1]),
        .job_prog_line       (job_prog_line[c]),
        .job_run             (job_flags[c][2]),
        .job_issue_en        (job_flags[c][3]),
        .job_may_issue       (job_may_issue[c]),
        .ctx_idle            (ctx_idle[c]),
        .ctx_head_valid      (ctx_head_valid[c]),
        .ctx_head_kind       (ctx_head_kind[c]),
        .ctx_head_err        (ctx_head_err[c]),
        .ctx_head_index      (ctx_head_index[c]),
        .job_head_pop        (job_flags[c][4]),
        .seq_quiet           (seq_quiet[c]),
        .seq_parked          (TRAIN && seq_parked),
        .seq_err_valid       (seq_err_valid[c]),
        .seq_err_code        (seq_err_code[c]),
        .seq_err_index       (seq_err_index[c]),
        .seq_step_invalid_set(TRAIN && seq_step_invalid_set),
        .job_stop            (job_flags[c][5]),
        .dma_wr_pending      (dma_wr_pending[c]),
        .dma_rd_pending      (dma_rd_pending[c]),
        .dma_rd_err          (dma_rd_err[c]),
        .dma_wr_err          (dma_wr_err[c]),
        .job_flag_clear      (job_flags[c][6]),
        .reg_abort_req       (TRAIN && reg_abort_req),
        .opt_norm_sat        (TRAIN && opt_norm_sat),
        .vec_loss_sat        (TRAIN && vec_loss_sat),
        .job_abort_pending   (job_flags[c][7]),
        .job_step_invalid    (job_flags[c][8]),
        .job_commit          (job_flags[c][9]),
        .job_discard         (job_flags[c][10]),
        .job_commit_busy     (job_flags[c][11]),
        .job_state           (job_state[c]),
        .job_start           (job_flags[c][12]),
        .job_active          (job_flags[c][13]),
        .job_busy            (job_flags[c][14]),
        .job_irq_set         (job_irq_set[c]),
        .job_err_valid       (job_flags[c][15]),
        .job_err_code        (job_err_code[c]),
        .job_err_index       (job_err_index[c]),
        .job_uncommitted     (job_flags[c][16])
    );

    assign job_flags[c][21:17] = '0;
  end

  // DMA CONTROL PORT
  snr_cp_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .job_ctl_valid       (job_ctl_valid),
      .job_ctl_req         (job_ctl_req),
      .ctl_job_grant       (ctl_job_grant),
      .ctl_job_rsp_valid   (ctl_job_rsp_valid),
      .cp_dma_ctl_valid    (cp_dma_ctl_valid),
      .dma_cp_ctl_ready    (dma_cp_ctl_ready),
      .cp_dma_ctl          (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid)
  );

  // OBSERVATION
  // eqy cuts the design at every net that carries a matched name, and an
  // output port would name a register inside a job. The outputs therefore
  // leave through one register of their own.
  logic [OBSERVED_W-1:0] observed_d;

  always_comb begin
    observed_d = {cp_dma_ctl_valid, cp_dma_ctl};
    for (int c = 0; c < 2; c++) begin
      observed_d = {
        observed_d,
        job_flags[c],
        job_prog_line[c],
        job_state[c],
        job_irq_set[c],
        job_err_code[c],
        job_err_index[c]
      };
    end
  end

  initial observed_q = '0;

  always_ff @(posedge clk) begin
    observed_q <= observed_d;
  end

endmodule

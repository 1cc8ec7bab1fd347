// Formal wrapper for snr_cp: commit against discard, and inference start against a commit.
module snr_cp_prop
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_axil_awvalid,
    input logic            [   AXIL_AW-1:0] s_axil_awaddr,
    input logic            [           2:0] s_axil_awprot,
    input logic                             s_axil_wvalid,
    input logic            [   AXIL_DW-1:0] s_axil_wdata,
    input logic            [ AXIL_DW/8-1:0] s_axil_wstrb,
    input logic                             s_axil_bready,
    input logic                             s_axil_arvalid,
    input logic            [   AXIL_AW-1:0] s_axil_araddr,
    input logic            [           2:0] s_axil_arprot,
    input logic                             s_axil_rready,
    input logic            [ NUM_UNITS-1:0] unit_op_ready,
    input logic            [ NUM_UNITS-1:0] unit_rsp_valid,
    input unit_rsp_t       [ NUM_UNITS-1:0] unit_rsp,
    input logic                             dma_cp_ctl_ready,
    input logic                             dma_cp_ctl_rsp_valid,
    input dma_ctl_rsp_t                     dma_cp_ctl_rsp,
    input logic            [           1:0] dma_cp_wr_pending,
    input logic            [           1:0] dma_cp_rd_pending,
    input logic            [           1:0] dma_cp_wr_err,
    input logic            [           1:0] dma_cp_rd_err,
    input logic                             tt_cp_prog_done,
    input tt_prog_status_e                  tt_cp_prog_status,
    input logic            [TT_ENTRIES-1:0] tt_cp_committed,
    input logic            [TT_ENTRIES-1:0] tt_cp_dirty,
    input logic                             spad_cp_req_ready,
    input logic                             spad_cp_rsp_valid,
    input logic            [ LINE_BITS-1:0] spad_cp_rsp_data,
    input logic            [          63:0] vec_cp_loss,
    input logic                             vec_cp_loss_sat,
    input logic            [          63:0] opt_cp_norm,
    input logic                             opt_cp_norm_sat,
    input logic            [          23:0] vec_cp_table_status,
    input logic            [           5:0] stat_events,           // statistics inputs
    input logic            [           9:0] axi_events,
    input logic            [SPAD_PORTS-1:0] spad_req_valid,
    input logic            [SPAD_PORTS-1:0] spad_req_ready
);

  logic                         s_axil_awready;
  logic                         s_axil_wready;
  logic                         s_axil_bvalid;
  logic         [          1:0] s_axil_bresp;
  logic                         s_axil_arready;
  logic                         s_axil_rvalid;
  logic         [  AXIL_DW-1:0] s_axil_rdata;
  logic         [          1:0] s_axil_rresp;
  logic                         irq;
  logic         [NUM_UNITS-1:0] op_valid;
  unit_op_t                     op                  [NUM_UNITS];
  logic         [NUM_UNITS-1:0] op_stop;
  logic         [          1:0] ld_stop;
  logic         [          1:0] st_stop;
  logic                         cp_dma_ctl_valid;
  dma_ctl_req_t                 cp_dma_ctl;
  logic         [          1:0] cp_dma_flag_clear;
  logic                         cp_tt_prog_valid;
  tt_prog_t                     cp_tt_prog;
  logic         [   AXI_AW-1:0] cp_tt_ring_base     [        2];
  logic         [   AXI_AW-1:0] cp_tt_ring_bytes    [        2];
  logic                         cp_tt_pin;
  logic                         cp_tt_commit;
  logic                         cp_tt_discard;
  logic                         cp_spad_req_valid;
  spad_req_t                    cp_spad_req;
  logic                         cp_unit_train_start;
  logic         [         31:0] cp_opt_lr;
  logic         [         31:0] cp_opt_mu;
  logic         [         31:0] cp_opt_scale;

  snr_cp u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .cp_ld_op_valid      (op_valid[UNIT_LD]),
      .ld_cp_op_ready      (unit_op_ready[UNIT_LD]),
      .cp_ld_op            (op[UNIT_LD]),
      .cp_ld_stop          (ld_stop),
      .ld_cp_rsp_valid     (unit_rsp_valid[UNIT_LD]),
      .ld_cp_rsp           (unit_rsp[UNIT_LD]),
      .cp_st_op_valid      (op_valid[UNIT_ST]),
      .st_cp_op_ready      (unit_op_ready[UNIT_ST]),
      .cp_st_op            (op[UNIT_ST]),
      .cp_st_stop          (st_stop),
      .st_cp_rsp_valid     (unit_rsp_valid[UNIT_ST]),
      .st_cp_rsp           (unit_rsp[UNIT_ST]),
      .cp_gemm_op_valid    (op_valid[UNIT_GEMM]),
      .gemm_cp_op_ready    (unit_op_ready[UNIT_GEMM]),
      .cp_gemm_op          (op[UNIT_GEMM]),
      .cp_gemm_stop        (op_stop[UNIT_GEMM]),
      .gemm_cp_rsp_valid   (unit_rsp_valid[UNIT_GEMM]),
      .gemm_cp_rsp         (unit_rsp[UNIT_GEMM]),
      .cp_vec_op_valid     (op_valid[UNIT_VEC]),
      .vec_cp_op_ready     (unit_op_ready[UNIT_VEC]),
      .cp_vec_op           (op[UNIT_VEC]),
      .cp_vec_stop         (op_stop[UNIT_VEC]),
      .vec_cp_rsp_valid    (unit_rsp_valid[UNIT_VEC]),
      .vec_cp_rsp          (unit_rsp[UNIT_VEC]),
      .cp_opt_op_valid     (op_valid[UNIT_OPT]),
      .opt_cp_op_ready     (unit_op_ready[UNIT_OPT]),
      .cp_opt_op           (op[UNIT_OPT]),
      .cp_opt_stop         (op_stop[UNIT_OPT]),
      .opt_cp_rsp_valid    (unit_rsp_valid[UNIT_OPT]),
      .opt_cp_rsp          (unit_rsp[UNIT_OPT]),
      .cp_dma_ctl_valid    (cp_dma_ctl_valid),
      .dma_cp_ctl_ready    (dma_cp_ctl_ready),
      .cp_dma_ctl          (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid),
      .dma_cp_ctl_rsp      (dma_cp_ctl_rsp),
      .dma_cp_wr_pending   (dma_cp_wr_pending),
      .dma_cp_rd_pending   (dma_cp_rd_pending),
      .dma_cp_wr_err       (dma_cp_wr_err),
      .dma_cp_rd_err       (dma_cp_rd_err),
      .cp_dma_flag_clear   (cp_dma_flag_clear),
      .cp_tt_prog_valid    (cp_tt_prog_valid),
      .cp_tt_prog          (cp_tt_prog),
      .tt_cp_prog_done     (tt_cp_prog_done),
      .tt_cp_prog_status   (tt_cp_prog_status),
      .cp_tt_ring_base     (cp_tt_ring_base),
      .cp_tt_ring_bytes    (cp_tt_ring_bytes),
      .cp_tt_pin           (cp_tt_pin),
      .cp_tt_commit        (cp_tt_commit),
      .cp_tt_discard       (cp_tt_discard),
      .tt_cp_committed     (tt_cp_committed),
      .tt_cp_dirty         (tt_cp_dirty),
      .cp_spad_req_valid   (cp_spad_req_valid),
      .spad_cp_req_ready   (spad_cp_req_ready),
      .cp_spad_req         (cp_spad_req),
      .spad_cp_rsp_valid   (spad_cp_rsp_valid),
      .spad_cp_rsp_data    (spad_cp_rsp_data),
      .cp_unit_train_start (cp_unit_train_start),
      .cp_opt_lr           (cp_opt_lr),
      .cp_opt_mu           (cp_opt_mu),
      .cp_opt_scale        (cp_opt_scale),
      .vec_cp_loss         (vec_cp_loss),
      .vec_cp_loss_sat     (vec_cp_loss_sat),
      .opt_cp_norm         (opt_cp_norm),
      .opt_cp_norm_sat     (opt_cp_norm_sat),
      .vec_cp_table_status (vec_cp_table_status),
      .arr_cp_mac_active   (stat_events[0]),
      .gemm_cp_tile_done   (stat_events[1]),
      .dma_cp_ld_beat      (stat_events[2]),
      .dma_cp_st_beat      (stat_events[3]),
      .dma_cp_data_burst   (stat_events[5:4]),
      .m_axi_arvalid       (axi_events[0]),
      .m_axi_arready       (axi_events[1]),
      .m_axi_rvalid        (axi_events[2]),
      .m_axi_rready        (axi_events[3]),
      .m_axi_rlast         (axi_events[4]),
      .m_axi_wvalid        (axi_events[5]),
      .m_axi_wready        (axi_events[6]),
      .m_axi_wlast         (axi_events[7]),
      .m_axi_bvalid        (axi_events[8]),
      .m_axi_bready        (axi_events[9]),
      .port_spad_req_valid (spad_req_valid),
      .spad_port_req_ready (spad_req_ready)
  );

  // ENVIRONMENT
  // A unit answers only an op it has taken.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (unit_rsp_valid[u]) assume (u_dut.seq_slot_held[u] != '0);
    end
  end

  // JOB STATES
  job_state_e train_state;
  job_state_e infer_state;
  logic       commit_busy;

  assign train_state = u_dut.job_state[CLS_TRAIN];
  assign infer_state = u_dut.job_state[CLS_INFER];
  assign commit_busy = u_dut.job_commit_busy[CLS_TRAIN];

  always_comb begin
    if (rst_n) begin
      // one outcome per step
      assert (!(cp_tt_commit && cp_tt_discard));
      // a commit flips only at the end of a commit drain
      if (cp_tt_commit) assert (commit_busy);
      // no inference job starts during a commit drain or its flip
      if (commit_busy) assert (infer_state == JOB_IDLE);
      if (cp_tt_pin) assert (!commit_busy && !cp_tt_commit);
      // one class issues at a time
      assert (!(u_dut.job_issue_en[CLS_TRAIN] && u_dut.job_issue_en[CLS_INFER]));
      // both engines see the same class stops
      assert (ld_stop == st_stop);
      // the commit reason lives from the commit op to the next descriptor
      if (u_dut.g_class[CLS_TRAIN].u_job.reason_commit_q) begin
        assert ((train_state == JOB_COMMIT) || (train_state == JOB_FINAL) ||
                (train_state == JOB_STATUS) || (train_state == JOB_IDLE) ||
                (train_state == JOB_FETCH));
      end
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (cp_tt_commit);
      cover (cp_tt_pin && (train_state != JOB_IDLE));
    end
  end

endmodule

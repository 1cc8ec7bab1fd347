// Sunrise-NPU top level: command processor, version table, DMA, scratchpad and execution units.
module snr_npu_top
  import snr_pkg::*;
#(
    parameter int unsigned ARRAY = 8,
    parameter int unsigned SPAD_BYTES = 256 * 1024,
    parameter int unsigned VEC_LANES = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AXIL_AW-1:0]   s_axil_awaddr,
    input  logic [2:0]           s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AXIL_DW-1:0]   s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [1:0]           s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AXIL_AW-1:0]   s_axil_araddr,
    input  logic [2:0]           s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AXIL_DW-1:0]   s_axil_rdata,
    output logic [1:0]           s_axil_rresp,

    // AXI4 MANAGER
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [AXI_IDW-1:0]   m_axi_awid,
    output logic [AXI_AW-1:0]    m_axi_awaddr,
    output logic [7:0]           m_axi_awlen,
    output logic [2:0]           m_axi_awsize,
    output logic [1:0]           m_axi_awburst,
    output logic                 m_axi_awlock,
    output logic [3:0]           m_axi_awcache,
    output logic [2:0]           m_axi_awprot,
    output logic [3:0]           m_axi_awqos,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output logic [AXI_DW-1:0]    m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  logic [AXI_IDW-1:0]   m_axi_bid,
    input  logic [1:0]           m_axi_bresp,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [AXI_IDW-1:0]   m_axi_arid,
    output logic [AXI_AW-1:0]    m_axi_araddr,
    output logic [7:0]           m_axi_arlen,
    output logic [2:0]           m_axi_arsize,
    output logic [1:0]           m_axi_arburst,
    output logic                 m_axi_arlock,
    output logic [3:0]           m_axi_arcache,
    output logic [2:0]           m_axi_arprot,
    output logic [3:0]           m_axi_arqos,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [AXI_IDW-1:0]   m_axi_rid,
    input  logic [AXI_DW-1:0]    m_axi_rdata,
    input  logic [1:0]           m_axi_rresp,
    input  logic                 m_axi_rlast,

    output logic                 irq
);

  // RESET
  logic rst_sync_n;

  snr_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_in_n  (rst_n),
      .rst_out_n (rst_sync_n)
  );

  // SCRATCHPAD PORTS
  logic      [SPAD_PORTS-1:0] port_spad_req_valid;
  logic      [SPAD_PORTS-1:0] spad_port_req_ready;
  spad_req_t                  port_spad_req       [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] spad_port_rsp_valid;
  logic      [LINE_BITS-1:0]  spad_port_rsp_data  [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] spad_port_req_idle;

  // UNIT OP PORTS
  logic      cp_ld_op_valid, ld_cp_op_ready, ld_cp_rsp_valid;
  logic      cp_st_op_valid, st_cp_op_ready, st_cp_rsp_valid;
  logic [1:0] cp_ld_stop, cp_st_stop;
  logic      cp_gemm_op_valid, gemm_cp_op_ready, cp_gemm_stop, gemm_cp_rsp_valid;
  logic      cp_vec_op_valid, vec_cp_op_ready, cp_vec_stop, vec_cp_rsp_valid;
  logic      cp_opt_op_valid, opt_cp_op_ready, cp_opt_stop, opt_cp_rsp_valid;
  unit_op_t  cp_ld_op, cp_st_op, cp_gemm_op, cp_vec_op, cp_opt_op;
  unit_rsp_t ld_cp_rsp, st_cp_rsp, gemm_cp_rsp, vec_cp_rsp, opt_cp_rsp;

  // RESPONSES AFTER THE WRITE FENCE
  logic         [NUM_UNITS-1:0] unit_fence_rsp_valid;
  unit_rsp_t                    unit_fence_rsp         [NUM_UNITS];
  logic         [NUM_UNITS-1:0] fence_cp_rsp_valid;
  unit_rsp_t                    fence_cp_rsp           [NUM_UNITS];
  logic                         fence_cp_ctl_rsp_valid;
  dma_ctl_rsp_t                 fence_cp_ctl_rsp;

  // DMA CONTROL AND CLASS STATUS
  logic         cp_dma_ctl_valid, dma_cp_ctl_ready, dma_cp_ctl_rsp_valid;
  dma_ctl_req_t cp_dma_ctl;
  dma_ctl_rsp_t dma_cp_ctl_rsp;
  logic [1:0]   dma_cp_wr_pending;
  logic [1:0]   dma_cp_rd_pending;
  logic [1:0]   dma_cp_wr_err;
  logic [1:0]   dma_cp_rd_err;
  logic [1:0]   cp_dma_flag_clear;

  // TENSOR TABLE
  logic                       cp_tt_prog_valid, tt_cp_prog_done;
  tt_prog_t                   cp_tt_prog;
  tt_prog_status_e            tt_cp_prog_status;
  logic      [AXI_AW-1:0]     cp_tt_ring_base  [2];
  logic      [AXI_AW-1:0]     cp_tt_ring_bytes [2];
  logic                       cp_tt_pin, cp_tt_commit, cp_tt_discard;
  logic      [TT_ENTRIES-1:0] tt_cp_committed;
  logic      [TT_ENTRIES-1:0] tt_cp_dirty;
  logic                       dma_tt_req_valid, tt_dma_req_ready, tt_dma_rsp_valid;
  tt_req_t                    dma_tt_req;
  tt_rsp_t                    tt_dma_rsp;

  // TRAINING STATE AND STATISTICS
  logic        cp_unit_train_start;
  logic [31:0] cp_opt_lr, cp_opt_mu, cp_opt_scale;
  logic [63:0] vec_cp_loss, opt_cp_norm;
  logic        vec_cp_loss_sat, opt_cp_norm_sat;
  logic [23:0] vec_cp_table_status;
  logic        ld_cp_busy, st_cp_busy, gemm_cp_busy, vec_cp_busy, opt_cp_busy;
  logic        arr_cp_mac_active, gemm_cp_tile_done;
  logic        dma_cp_ld_beat, dma_cp_st_beat;
  logic [1:0]  dma_cp_data_burst;

  // COMMAND PROCESSOR
  snr_cp #(
      .ARRAY      (ARRAY),
      .SPAD_BYTES (SPAD_BYTES),
      .VEC_LANES  (VEC_LANES)
  ) u_cp (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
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
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .irq                  (irq),
      .cp_ld_op_valid       (cp_ld_op_valid),
      .ld_cp_op_ready       (ld_cp_op_ready),
      .cp_ld_op             (cp_ld_op),
      .cp_ld_stop           (cp_ld_stop),
      .ld_cp_rsp_valid      (fence_cp_rsp_valid[UNIT_LD]),
      .ld_cp_rsp            (fence_cp_rsp[UNIT_LD]),
      .cp_st_op_valid       (cp_st_op_valid),
      .st_cp_op_ready       (st_cp_op_ready),
      .cp_st_op             (cp_st_op),
      .cp_st_stop           (cp_st_stop),
      .st_cp_rsp_valid      (fence_cp_rsp_valid[UNIT_ST]),
      .st_cp_rsp            (fence_cp_rsp[UNIT_ST]),
      .cp_gemm_op_valid     (cp_gemm_op_valid),
      .gemm_cp_op_ready     (gemm_cp_op_ready),
      .cp_gemm_op           (cp_gemm_op),
      .cp_gemm_stop         (cp_gemm_stop),
      .gemm_cp_rsp_valid    (fence_cp_rsp_valid[UNIT_GEMM]),
      .gemm_cp_rsp          (fence_cp_rsp[UNIT_GEMM]),
      .cp_vec_op_valid      (cp_vec_op_valid),
      .vec_cp_op_ready      (vec_cp_op_ready),
      .cp_vec_op            (cp_vec_op),
      .cp_vec_stop          (cp_vec_stop),
      .vec_cp_rsp_valid     (fence_cp_rsp_valid[UNIT_VEC]),
      .vec_cp_rsp           (fence_cp_rsp[UNIT_VEC]),
      .cp_opt_op_valid      (cp_opt_op_valid),
      .opt_cp_op_ready      (opt_cp_op_ready),
      .cp_opt_op            (cp_opt_op),
      .cp_opt_stop          (cp_opt_stop),
      .opt_cp_rsp_valid     (fence_cp_rsp_valid[UNIT_OPT]),
      .opt_cp_rsp           (fence_cp_rsp[UNIT_OPT]),
      .cp_dma_ctl_valid     (cp_dma_ctl_valid),
      .dma_cp_ctl_ready     (dma_cp_ctl_ready),
      .cp_dma_ctl           (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid (fence_cp_ctl_rsp_valid),
      .dma_cp_ctl_rsp       (fence_cp_ctl_rsp),
      .dma_cp_wr_pending    (dma_cp_wr_pending),
      .dma_cp_rd_pending    (dma_cp_rd_pending),
      .dma_cp_wr_err        (dma_cp_wr_err),
      .dma_cp_rd_err        (dma_cp_rd_err),
      .cp_dma_flag_clear    (cp_dma_flag_clear),
      .cp_tt_prog_valid     (cp_tt_prog_valid),
      .cp_tt_prog           (cp_tt_prog),
      .tt_cp_prog_done      (tt_cp_prog_done),
      .tt_cp_prog_status    (tt_cp_prog_status),
      .cp_tt_ring_base      (cp_tt_ring_base),
      .cp_tt_ring_bytes     (cp_tt_ring_bytes),
      .cp_tt_pin            (cp_tt_pin),
      .cp_tt_commit         (cp_tt_commit),
      .cp_tt_discard        (cp_tt_discard),
      .tt_cp_committed      (tt_cp_committed),
      .tt_cp_dirty          (tt_cp_dirty),
      .cp_spad_req_valid    (port_spad_req_valid[SPAD_PORT_CP_R]),
      .spad_cp_req_ready    (spad_port_req_ready[SPAD_PORT_CP_R]),
      .cp_spad_req          (port_spad_req[SPAD_PORT_CP_R]),
      .spad_cp_rsp_valid    (spad_port_rsp_valid[SPAD_PORT_CP_R]),
      .spad_cp_rsp_data     (spad_port_rsp_data[SPAD_PORT_CP_R]),
      .cp_unit_train_start  (cp_unit_train_start),
      .cp_opt_lr            (cp_opt_lr),
      .cp_opt_mu            (cp_opt_mu),
      .cp_opt_scale         (cp_opt_scale),
      .vec_cp_loss          (vec_cp_loss),
      .vec_cp_loss_sat      (vec_cp_loss_sat),
      .opt_cp_norm          (opt_cp_norm),
      .opt_cp_norm_sat      (opt_cp_norm_sat),
      .vec_cp_table_status  (vec_cp_table_status),
      .arr_cp_mac_active    (arr_cp_mac_active),
      .gemm_cp_tile_done    (gemm_cp_tile_done),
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
      .spad_port_req_ready  (spad_port_req_ready)
  );

  // TENSOR VERSION TABLE
  snr_tvt u_tvt (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cp_tt_prog_valid  (cp_tt_prog_valid),
      .cp_tt_prog        (cp_tt_prog),
      .tt_cp_prog_done   (tt_cp_prog_done),
      .tt_cp_prog_status (tt_cp_prog_status),
      .cp_tt_ring_base   (cp_tt_ring_base),
      .cp_tt_ring_bytes  (cp_tt_ring_bytes),
      .cp_tt_pin         (cp_tt_pin),
      .cp_tt_commit      (cp_tt_commit),
      .cp_tt_discard     (cp_tt_discard),
      .tt_cp_committed   (tt_cp_committed),
      .tt_cp_dirty       (tt_cp_dirty),
      .dma_tt_req_valid  (dma_tt_req_valid),
      .tt_dma_req_ready  (tt_dma_req_ready),
      .dma_tt_req        (dma_tt_req),
      .tt_dma_rsp_valid  (tt_dma_rsp_valid),
      .tt_dma_rsp        (tt_dma_rsp)
  );

  // DMA
  snr_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .cp_ld_op_valid       (cp_ld_op_valid),
      .ld_cp_op_ready       (ld_cp_op_ready),
      .cp_ld_op             (cp_ld_op),
      .cp_ld_stop           (cp_ld_stop),
      .ld_cp_rsp_valid      (ld_cp_rsp_valid),
      .ld_cp_rsp            (ld_cp_rsp),
      .cp_st_op_valid       (cp_st_op_valid),
      .st_cp_op_ready       (st_cp_op_ready),
      .cp_st_op             (cp_st_op),
      .cp_st_stop           (cp_st_stop),
      .st_cp_rsp_valid      (st_cp_rsp_valid),
      .st_cp_rsp            (st_cp_rsp),
      .cp_dma_ctl_valid     (cp_dma_ctl_valid),
      .dma_cp_ctl_ready     (dma_cp_ctl_ready),
      .cp_dma_ctl           (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid (dma_cp_ctl_rsp_valid),
      .dma_cp_ctl_rsp       (dma_cp_ctl_rsp),
      .dma_cp_wr_pending    (dma_cp_wr_pending),
      .dma_cp_rd_pending    (dma_cp_rd_pending),
      .dma_cp_wr_err        (dma_cp_wr_err),
      .dma_cp_rd_err        (dma_cp_rd_err),
      .cp_dma_flag_clear    (cp_dma_flag_clear),
      .dma_tt_req_valid     (dma_tt_req_valid),
      .tt_dma_req_ready     (tt_dma_req_ready),
      .dma_tt_req           (dma_tt_req),
      .tt_dma_rsp_valid     (tt_dma_rsp_valid),
      .tt_dma_rsp           (tt_dma_rsp),
      .dma_spad_r_req_valid (port_spad_req_valid[SPAD_PORT_DMA_R]),
      .spad_dma_r_req_ready (spad_port_req_ready[SPAD_PORT_DMA_R]),
      .dma_spad_r_req       (port_spad_req[SPAD_PORT_DMA_R]),
      .spad_dma_r_rsp_valid (spad_port_rsp_valid[SPAD_PORT_DMA_R]),
      .spad_dma_r_rsp_data  (spad_port_rsp_data[SPAD_PORT_DMA_R]),
      .dma_spad_w_req_valid (port_spad_req_valid[SPAD_PORT_DMA_W]),
      .spad_dma_w_req_ready (spad_port_req_ready[SPAD_PORT_DMA_W]),
      .dma_spad_w_req       (port_spad_req[SPAD_PORT_DMA_W]),
      .ld_cp_busy           (ld_cp_busy),
      .st_cp_busy           (st_cp_busy),
      .dma_cp_ld_beat       (dma_cp_ld_beat),
      .dma_cp_st_beat       (dma_cp_st_beat),
      .dma_cp_data_burst    (dma_cp_data_burst)
  );

  // GEMM: OPERAND STAGER AND MATRIX ARRAY
  snr_gemm #(
      .ARRAY (ARRAY)
  ) u_gemm (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cp_gemm_op_valid     (cp_gemm_op_valid),
      .gemm_cp_op_ready     (gemm_cp_op_ready),
      .cp_gemm_op           (cp_gemm_op),
      .cp_gemm_stop         (cp_gemm_stop),
      .gemm_cp_rsp_valid    (gemm_cp_rsp_valid),
      .gemm_cp_rsp          (gemm_cp_rsp),
      .stg_spad_a_req_valid (port_spad_req_valid[SPAD_PORT_STG_A]),
      .spad_stg_a_req_ready (spad_port_req_ready[SPAD_PORT_STG_A]),
      .stg_spad_a_req       (port_spad_req[SPAD_PORT_STG_A]),
      .spad_stg_a_rsp_valid (spad_port_rsp_valid[SPAD_PORT_STG_A]),
      .spad_stg_a_rsp_data  (spad_port_rsp_data[SPAD_PORT_STG_A]),
      .stg_spad_b_req_valid (port_spad_req_valid[SPAD_PORT_STG_B]),
      .spad_stg_b_req_ready (spad_port_req_ready[SPAD_PORT_STG_B]),
      .stg_spad_b_req       (port_spad_req[SPAD_PORT_STG_B]),
      .spad_stg_b_rsp_valid (spad_port_rsp_valid[SPAD_PORT_STG_B]),
      .spad_stg_b_rsp_data  (spad_port_rsp_data[SPAD_PORT_STG_B]),
      .arr_spad_req_valid   (port_spad_req_valid[SPAD_PORT_ARR_W]),
      .spad_arr_req_ready   (spad_port_req_ready[SPAD_PORT_ARR_W]),
      .arr_spad_req         (port_spad_req[SPAD_PORT_ARR_W]),
      .gemm_cp_busy         (gemm_cp_busy),
      .arr_cp_mac_active    (arr_cp_mac_active),
      .gemm_cp_tile_done    (gemm_cp_tile_done)
  );

  // VECTOR UNIT
  snr_vec #(
      .VEC_LANES (VEC_LANES)
  ) u_vec (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cp_vec_op_valid     (cp_vec_op_valid),
      .vec_cp_op_ready     (vec_cp_op_ready),
      .cp_vec_op           (cp_vec_op),
      .cp_vec_stop         (cp_vec_stop),
      .vec_cp_rsp_valid    (vec_cp_rsp_valid),
      .vec_cp_rsp          (vec_cp_rsp),
      .vec_spad_r_req_valid(port_spad_req_valid[SPAD_PORT_VEC_R]),
      .spad_vec_r_req_ready(spad_port_req_ready[SPAD_PORT_VEC_R]),
      .vec_spad_r_req      (port_spad_req[SPAD_PORT_VEC_R]),
      .spad_vec_r_rsp_valid(spad_port_rsp_valid[SPAD_PORT_VEC_R]),
      .spad_vec_r_rsp_data (spad_port_rsp_data[SPAD_PORT_VEC_R]),
      .vec_spad_w_req_valid(port_spad_req_valid[SPAD_PORT_VEC_W]),
      .spad_vec_w_req_ready(spad_port_req_ready[SPAD_PORT_VEC_W]),
      .vec_spad_w_req      (port_spad_req[SPAD_PORT_VEC_W]),
      .cp_vec_train_start  (cp_unit_train_start),
      .vec_cp_loss         (vec_cp_loss),
      .vec_cp_loss_sat     (vec_cp_loss_sat),
      .vec_cp_table_status (vec_cp_table_status),
      .vec_cp_busy         (vec_cp_busy)
  );

  // OPTIMIZER
  snr_opt u_opt (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cp_opt_op_valid     (cp_opt_op_valid),
      .opt_cp_op_ready     (opt_cp_op_ready),
      .cp_opt_op           (cp_opt_op),
      .cp_opt_stop         (cp_opt_stop),
      .opt_cp_rsp_valid    (opt_cp_rsp_valid),
      .opt_cp_rsp          (opt_cp_rsp),
      .opt_spad_r_req_valid(port_spad_req_valid[SPAD_PORT_OPT_R]),
      .spad_opt_r_req_ready(spad_port_req_ready[SPAD_PORT_OPT_R]),
      .opt_spad_r_req      (port_spad_req[SPAD_PORT_OPT_R]),
      .spad_opt_r_rsp_valid(spad_port_rsp_valid[SPAD_PORT_OPT_R]),
      .spad_opt_r_rsp_data (spad_port_rsp_data[SPAD_PORT_OPT_R]),
      .opt_spad_w_req_valid(port_spad_req_valid[SPAD_PORT_OPT_W]),
      .spad_opt_w_req_ready(spad_port_req_ready[SPAD_PORT_OPT_W]),
      .opt_spad_w_req      (port_spad_req[SPAD_PORT_OPT_W]),
      .cp_opt_train_start  (cp_unit_train_start),
      .cp_opt_lr           (cp_opt_lr),
      .cp_opt_mu           (cp_opt_mu),
      .cp_opt_scale        (cp_opt_scale),
      .opt_cp_norm         (opt_cp_norm),
      .opt_cp_norm_sat     (opt_cp_norm_sat),
      .opt_cp_busy         (opt_cp_busy)
  );

  // SCRATCHPAD
  snr_spad #(
      .SPAD_BYTES (SPAD_BYTES)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .port_spad_req_valid (port_spad_req_valid),
      .spad_port_req_ready (spad_port_req_ready),
      .port_spad_req       (port_spad_req),
      .spad_port_rsp_valid (spad_port_rsp_valid),
      .spad_port_rsp_data  (spad_port_rsp_data),
      .spad_port_req_idle  (spad_port_req_idle)
  );

  // WRITE FENCE
  assign unit_fence_rsp_valid = {st_cp_rsp_valid, opt_cp_rsp_valid, vec_cp_rsp_valid, gemm_cp_rsp_valid,
                                 ld_cp_rsp_valid};
  assign unit_fence_rsp[UNIT_LD]   = ld_cp_rsp;
  assign unit_fence_rsp[UNIT_ST]   = st_cp_rsp;
  assign unit_fence_rsp[UNIT_GEMM] = gemm_cp_rsp;
  assign unit_fence_rsp[UNIT_VEC]  = vec_cp_rsp;
  assign unit_fence_rsp[UNIT_OPT]  = opt_cp_rsp;

  snr_spad_fence u_fence (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .spad_fence_idle        (spad_port_req_idle),
      .unit_fence_rsp_valid   (unit_fence_rsp_valid),
      .unit_fence_rsp         (unit_fence_rsp),
      .fence_cp_rsp_valid     (fence_cp_rsp_valid),
      .fence_cp_rsp           (fence_cp_rsp),
      .dma_fence_ctl_rsp_valid(dma_cp_ctl_rsp_valid),
      .dma_fence_ctl_rsp      (dma_cp_ctl_rsp),
      .fence_cp_ctl_rsp_valid (fence_cp_ctl_rsp_valid),
      .fence_cp_ctl_rsp       (fence_cp_ctl_rsp)
  );

  // The statistics take unit busy time from the op slots of the command
  // processor, so the units' own busy outputs serve only their testbenches.
  logic unused_unit_busy;
  assign unused_unit_busy = ^{ld_cp_busy, st_cp_busy, gemm_cp_busy, vec_cp_busy, opt_cp_busy};

  // Write-only ports carry no read responses.
  logic unused_write_rsp;
  assign unused_write_rsp = ^{spad_port_rsp_valid[SPAD_PORT_ARR_W], spad_port_rsp_data[SPAD_PORT_ARR_W],
                              spad_port_rsp_valid[SPAD_PORT_VEC_W], spad_port_rsp_data[SPAD_PORT_VEC_W],
                              spad_port_rsp_valid[SPAD_PORT_OPT_W], spad_port_rsp_data[SPAD_PORT_OPT_W],
                              spad_port_rsp_valid[SPAD_PORT_DMA_W], spad_port_rsp_data[SPAD_PORT_DMA_W]};

endmodule

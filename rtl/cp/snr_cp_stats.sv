// Statistics counters and inference latency of the command processor.
module snr_cp_stats
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER CONTROL
    input logic reg_stats_clear,
    input logic reg_stats_freeze,

    // UNIT AND JOB EVENTS
    input logic                 arr_cp_mac_active,
    input logic                 gemm_cp_tile_done,
    input logic                 job_preempt,
    input logic                 job_commit,
    input logic                 job_uncommitted,
    input logic [          1:0] job_ring_advance,
    input logic [NUM_UNITS-1:0] seq_unit_busy    [2],

    // DMA EVENTS
    input logic       dma_cp_ld_beat,
    input logic       dma_cp_st_beat,
    input logic [1:0] dma_cp_data_burst,

    // AXI4 MANAGER HANDSHAKES
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,

    // SCRATCHPAD REQUEST PORTS
    input logic [SPAD_PORTS-1:0] port_spad_req_valid,
    input logic [SPAD_PORTS-1:0] spad_port_req_ready,

    // INFERENCE CLASS
    input logic infer_ring_nonempty,
    input logic infer_job_idle,

    output logic [         63:0] stats_reg_value      [NUM_STATS],
    output logic [LATENCY_W-1:0] stats_reg_latency_max
);

  localparam logic [63:0] BEAT_BYTES = 64'(AXI_STRBW);

  // SCRATCHPAD WAIT GROUPS
  function automatic logic [SPAD_PORTS-1:0] group_ports(input stat_e group);
    logic [SPAD_PORTS-1:0] ports;
    ports = '0;
    case (group)
      STAT_SPAD_WAIT_GEMM: begin
        ports[SPAD_PORT_STG_A] = 1'b1;
        ports[SPAD_PORT_STG_B] = 1'b1;
        ports[SPAD_PORT_ARR_W] = 1'b1;
      end
      STAT_SPAD_WAIT_VEC: begin
        ports[SPAD_PORT_VEC_R] = 1'b1;
        ports[SPAD_PORT_VEC_W] = 1'b1;
      end
      STAT_SPAD_WAIT_OPT: begin
        ports[SPAD_PORT_OPT_R] = 1'b1;
        ports[SPAD_PORT_OPT_W] = 1'b1;
      end
      STAT_SPAD_WAIT_DMA: begin
        ports[SPAD_PORT_DMA_R] = 1'b1;
        ports[SPAD_PORT_DMA_W] = 1'b1;
      end
      default: ports[SPAD_PORT_CP_R] = 1'b1;
    endcase
    return ports;
  endfunction

  // OPEN AXI BURSTS
  // A read burst is open from the cycle after its AR handshake to its last
  // R beat, a write burst from the cycle after its last W beat to its B.
  logic [AXI_OPEN_W-1:0] rd_open_q;
  logic [AXI_OPEN_W-1:0] wr_open_q;
  logic                  ar_take;
  logic                  r_last_take;
  logic                  w_last_take;
  logic                  b_take;

  assign ar_take     = m_axi_arvalid && m_axi_arready;
  assign r_last_take = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign w_last_take = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_take      = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      if (ar_take != r_last_take) begin
        rd_open_q <= ar_take ? rd_open_q + 1'b1 : rd_open_q - 1'b1;
      end
      if (w_last_take != b_take) begin
        wr_open_q <= w_last_take ? wr_open_q + 1'b1 : wr_open_q - 1'b1;
      end
    end
  end

  // EVENTS
  logic [NUM_STATS-1:0] event_now;
  logic [NUM_STATS-1:0] event_q;
  logic [2*STAT_UNITS-1:0] busy_now;
  logic [SPAD_PORTS-1:0] spad_wait;

  assign spad_wait = port_spad_req_valid & ~spad_port_req_ready;

  // Unit numbers at or past NUM_UNITS have no op slot yet.
  for (genvar c = 0; c < 2; c++) begin : g_busy_cls
    for (genvar u = 0; u < STAT_UNITS; u++) begin : g_busy_unit
      if (u < NUM_UNITS) begin : g_slot
        assign busy_now[STAT_UNITS*c+u] = seq_unit_busy[c][u];
      end else begin : g_none
        assign busy_now[STAT_UNITS*c+u] = 1'b0;
      end
    end
  end

  always_comb begin
    event_now                    = '0;
    event_now[STAT_CYCLES]       = 1'b1;
    event_now[STAT_MAC]          = arr_cp_mac_active;
    event_now[STAT_TILES]        = gemm_cp_tile_done;
    event_now[STAT_PREEMPT]      = job_preempt;
    event_now[STAT_COMMITS]      = job_commit;
    event_now[STAT_DISCARDS]     = job_uncommitted;
    event_now[STAT_JOBS_TRAIN]   = job_ring_advance[CLS_TRAIN];
    event_now[STAT_JOBS_INFER]   = job_ring_advance[CLS_INFER];
    event_now[STAT_BYTES_LOADED] = dma_cp_ld_beat;
    event_now[STAT_BYTES_STORED] = dma_cp_st_beat;
    event_now[STAT_AXI_RD_WAIT]  = (rd_open_q != '0) && !m_axi_rvalid;
    event_now[STAT_AXI_WR_WAIT]  = (wr_open_q != '0) && !m_axi_bvalid;
    for (int g = 0; g < SPAD_GROUPS; g++) begin
      event_now[int'(STAT_SPAD_WAIT_GEMM)+g] =
          |(spad_wait & group_ports(stat_e'(int'(STAT_SPAD_WAIT_GEMM) + g)));
    end
    event_now[int'(STAT_BUSY)+:2*STAT_UNITS] = busy_now;
  end

  // Events are registered before they are counted, so a counter add sees
  // only flops. STATS_FREEZE and STATS_CLEAR act one cycle later on the same
  // events, which keeps their effect tied to the cycle of the register write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_now;
    end
  end

  // COUNTERS
  // The inference optimizer and any unit number past NUM_UNITS never hold an
  // op, so their counters are constant.
  for (genvar k = 0; k < NUM_STATS; k++) begin : g_count
    localparam bit IS_BUSY = (k >= int'(STAT_BUSY));
    localparam int BUSY_INDEX = IS_BUSY ? k - int'(STAT_BUSY) : 0;
    localparam int UNIT = BUSY_INDEX % STAT_UNITS;
    localparam int CLS = BUSY_INDEX / STAT_UNITS;
    localparam bit LIVE = !IS_BUSY || ((UNIT < NUM_UNITS) &&
                                       !((CLS == int'(CLS_INFER)) && (UNIT == int'(UNIT_OPT))));
    localparam bit BYTES = (k == int'(STAT_BYTES_LOADED)) || (k == int'(STAT_BYTES_STORED));
    localparam logic [63:0] STEP = BYTES ? BEAT_BYTES : 64'd1;

    if (LIVE) begin : g_live
      logic [63:0] count_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (reg_stats_clear) begin
          count_q <= '0;
        end else if (event_q[k] && !reg_stats_freeze) begin
          count_q <= count_q + STEP;
        end
      end

      assign stats_reg_value[k] = count_q;
    end else begin : g_zero
      logic unused_event;
      assign unused_event = event_q[k];
      assign stats_reg_value[k] = '0;
    end
  end

  // INFERENCE LATENCY
  // The clock of a job starts when it becomes eligible, that is when the
  // ring is not empty and no inference job is busy, and its first data
  // burst samples it. It reads D - E in the cycle after that burst.
  logic                 timing_q;
  logic                 sampled_q;
  logic [LATENCY_W-1:0] clock_q;
  logic [LATENCY_W-1:0] latency_max_q;
  logic                 burst_q;
  logic                 job_gone;
  logic                 job_eligible;

  assign job_gone     = job_ring_advance[CLS_INFER] || (infer_job_idle && !infer_ring_nonempty);
  assign job_eligible = infer_job_idle && infer_ring_nonempty && !timing_q && !sampled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q  <= 1'b0;
      sampled_q <= 1'b0;
      clock_q   <= '0;
      burst_q   <= 1'b0;
    end else begin
      burst_q <= dma_cp_data_burst[CLS_INFER];
      if (job_gone) begin
        timing_q  <= 1'b0;
        sampled_q <= 1'b0;
      end else if (job_eligible) begin
        timing_q <= 1'b1;
        clock_q  <= '0;
      end else if (timing_q && burst_q) begin
        timing_q  <= 1'b0;
        sampled_q <= 1'b1;
      end else if (timing_q && (clock_q != '1)) begin
        clock_q <= clock_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_max_q <= '0;
    end else if (reg_stats_clear) begin
      latency_max_q <= '0;
    end else if (timing_q && burst_q && !reg_stats_freeze && (clock_q > latency_max_q)) begin
      latency_max_q <= clock_q;
    end
  end

  assign stats_reg_latency_max = latency_max_q;

  logic unused_train_burst;
  assign unused_train_burst = dma_cp_data_burst[CLS_TRAIN];

endmodule

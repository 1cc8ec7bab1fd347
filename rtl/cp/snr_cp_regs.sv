// Host registers of the command processor behind an AXI4-Lite subordinate.
module snr_cp_regs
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
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 irq,

    // RING REGISTER WRITES AND VALUES
    output logic [           3:0] reg_ring_we  [2],
    output logic [   AXIL_DW-1:0] reg_wdata,
    output logic [ AXIL_DW/8-1:0] reg_wstrb,
    input  logic [    AXI_AW-1:0] ring_reg_base[2],
    input  logic [           3:0] ring_reg_size[2],
    input  logic [RING_PTR_W-1:0] ring_reg_head[2],
    input  logic [RING_PTR_W-1:0] ring_reg_tail[2],

    // JOB CONTROL
    output logic                        reg_abort_req,
    input  logic       [   STATE_W-1:0] job_reg_state,
    input  logic       [     IRQ_W-1:0] job_reg_irq_set,
    input  logic                        job_reg_err_valid,
    input  job_class_e                  job_reg_err_cls,
    input  err_e                        job_reg_err_code,
    input  logic       [OP_INDEX_W-1:0] job_reg_err_index,
    input  logic                        job_reg_any_busy,
    output logic                        reg_tt_busy,

    // CONFIGURATION
    input  logic              job_reg_train_copy,
    input  logic              job_reg_infer_copy,
    output logic       [31:0] reg_act_lr,
    output logic       [31:0] reg_act_mu,
    output logic       [31:0] reg_act_scale,
    output spad_line_t        reg_win_base      [2],
    output spad_line_t        reg_win_limit     [2],

    // TENSOR TABLE
    output logic                             cp_tt_prog_valid,
    output tt_prog_t                         cp_tt_prog,
    input  logic                             tt_cp_prog_done,
    input  tt_prog_status_e                  tt_cp_prog_status,
    input  logic            [TT_ENTRIES-1:0] tt_cp_committed,
    input  logic            [TT_ENTRIES-1:0] tt_cp_dirty,

    // TRAINING STATE
    input logic [            63:0] vec_cp_loss,
    input logic [            63:0] opt_cp_norm,
    input logic [STEP_FLAGS_W-1:0] job_reg_step_flags,
    input logic [            23:0] vec_cp_table_status,

    // PROGRAM CONTEXTS
    input logic [AXIL_DW-1:0] ctx_reg_position[2],
    input logic [AXIL_DW-1:0] ctx_reg_loops   [2],

    // STATISTICS
    input  logic [         63:0] stats_reg_value      [NUM_STATS],
    input  logic [LATENCY_W-1:0] stats_reg_latency_max,
    output logic                 reg_stats_clear,
    output logic                 reg_stats_freeze
);

  localparam int unsigned SPAD_LINES_LOG2 = $clog2(SPAD_BYTES / LINE_BYTES);
  localparam logic [31:0] SPAD_LINES = SPAD_BYTES / LINE_BYTES;
  localparam logic [AXIL_DW-1:0] BUILD_VALUE = {
    8'd0, 8'(SPAD_LINES_LOG2), 8'(VEC_LANES), 8'(ARRAY)
  };
  localparam logic [AXIL_DW-1:0] VERSION_VALUE = {16'd0, VERSION_MAJOR, VERSION_MINOR};
  localparam logic [AXIL_AW-1:0] STATS_END = REG_STATS + AXIL_AW'(NUM_STATS * 8);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic spad_line_t clamp_line(input logic [31:0] value);
    return (value > SPAD_LINES) ? spad_line_t'(SPAD_LINES) : spad_line_t'(value);
  endfunction

  // AXI4-LITE CHANNEL STATE
  logic                                    live_q;
  logic                                    aw_full_q;
  logic                                    w_full_q;
  logic                                    ar_full_q;
  logic            [    AXIL_AW-1:0]       aw_addr_q;
  logic            [    AXIL_AW-1:0]       ar_addr_q;
  logic            [    AXIL_DW-1:0]       w_data_q;
  logic            [  AXIL_DW/8-1:0]       w_strb_q;
  logic                                    bvalid_q;
  logic            [            1:0]       bresp_q;
  logic                                    rvalid_q;
  logic            [            1:0]       rresp_q;
  logic            [    AXIL_DW-1:0]       rdata_q;
  logic                                    wr_fire;
  logic                                    rd_fire;
  logic            [    AXIL_AW-1:0]       wr_addr;
  logic            [    AXIL_AW-1:0]       rd_addr;
  logic                                    wr_listed;
  logic                                    rd_listed;

  // REGISTERS
  logic            [      IRQ_W-1:0]       irq_status_q;
  logic            [      IRQ_W-1:0]       irq_enable_q;
  logic            [    AXIL_DW-1:0]       err_info_q;
  logic            [           31:0]       cfg_lr_q;
  logic            [           31:0]       cfg_mu_q;
  logic            [           31:0]       cfg_scale_q;
  logic            [           31:0]       cfg_twin_base_q;
  logic            [           31:0]       cfg_twin_limit_q;
  logic            [           31:0]       inf_win_base_q;
  logic            [           31:0]       inf_win_limit_q;
  logic            [           31:0]       cfg_lr_d;
  logic            [           31:0]       cfg_mu_d;
  logic            [           31:0]       cfg_scale_d;
  logic            [           31:0]       cfg_twin_base_d;
  logic            [           31:0]       cfg_twin_limit_d;
  logic            [           31:0]       inf_win_base_d;
  logic            [           31:0]       inf_win_limit_d;
  logic            [           31:0]       act_lr_q;
  logic            [           31:0]       act_mu_q;
  logic            [           31:0]       act_scale_q;
  logic            [           31:0]       act_twin_base_q;
  logic            [           31:0]       act_twin_limit_q;
  logic            [           31:0]       act_iwin_base_q;
  logic            [           31:0]       act_iwin_limit_q;
  logic            [   TT_IDX_W-1:0]       tt_index_q;
  logic            [     AXI_AW-1:0]       tt_base0_q;
  logic            [     AXI_AW-1:0]       tt_base1_q;
  logic            [           31:0]       tt_size_q;
  logic                                    tt_pending_q;
  tt_prog_status_e                         tt_status_q;
  logic                                    tt_cmd_write;
  logic                                    tt_cmd_go;
  logic                                    tt_cmd_busy;
  tt_prog_t                                tt_prog_q;
  logic                                    tt_prog_valid_q;
  logic                                    stats_freeze_q;

  // 64-BIT READ LATCH
  logic            [(1<<STAT_W)-1:0][31:0] stat_lo;
  logic            [(1<<STAT_W)-1:0][31:0] stat_hi;  // HI word captured by the LO read
  logic                                    rd_stat_lo;
  logic                                    rd_stat_hi;
  logic            [     STAT_W-1:0]       rd_stat;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    end
    return result;
  endfunction

  // Offsets that have a register; everything else answers SLVERR.
  function automatic logic reg_listed(input logic [AXIL_AW-1:0] word);
    logic listed;
    listed = 1'b0;
    case (word)
      REG_ID, REG_BUILD, REG_VERSION, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ABORT, REG_STATE, REG_ERR_INFO,
      REG_CFG_LR, REG_CFG_MU, REG_CFG_GSCALE, REG_CFG_TWIN_BASE, REG_CFG_TWIN_LIMIT,
      REG_INF_WIN_BASE, REG_INF_WIN_LIMIT, REG_ACT_LR, REG_ACT_MU, REG_ACT_GSCALE,
      REG_ACT_TWIN_BASE, REG_ACT_TWIN_LIMIT, REG_TT_INDEX, REG_TT_BASE0_LO, REG_TT_BASE0_HI,
      REG_TT_BASE1_LO, REG_TT_BASE1_HI, REG_TT_SIZE, REG_TT_CMD, REG_TT_STATUS,
      REG_TT_COMMITTED_LO, REG_TT_COMMITTED_HI, REG_TT_DIRTY_LO, REG_TT_DIRTY_HI, REG_LOSS_LO,
      REG_LOSS_HI, REG_NORM_LO, REG_NORM_HI, REG_STEP_FLAGS, REG_TABLE_STATUS, REG_TRAIN_CTX,
      REG_TRAIN_LOOP, REG_INFER_CTX, REG_INFER_LOOP, REG_INFER_LATENCY_MAX, REG_STATS_FREEZE,
      REG_STATS_CLEAR:
      listed = 1'b1;
      REG_TRAIN_RING + RING_BASE_LO, REG_TRAIN_RING + RING_BASE_HI, REG_TRAIN_RING + RING_SIZE,
      REG_TRAIN_RING + RING_TAIL, REG_TRAIN_RING + RING_HEAD, REG_INFER_RING + RING_BASE_LO,
      REG_INFER_RING + RING_BASE_HI, REG_INFER_RING + RING_SIZE, REG_INFER_RING + RING_TAIL,
      REG_INFER_RING + RING_HEAD:
      listed = 1'b1;
      default: listed = (word >= REG_STATS) && (word < STATS_END);
    endcase
    return listed;
  endfunction

  // WRITE CHANNELS
  // One write is performed at a time, in the cycle after both its address
  // and its data are held, and BVALID rises in the cycle after that.
  assign s_axil_awready = live_q && !aw_full_q;
  assign s_axil_wready  = live_q && !w_full_q;
  assign wr_fire        = aw_full_q && w_full_q && !bvalid_q;
  assign wr_addr        = {aw_addr_q[AXIL_AW-1:2], 2'b00};
  assign wr_listed      = reg_listed(wr_addr);
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      live_q <= 1'b1;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end
      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_listed ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  assign reg_wdata = w_data_q;
  assign reg_wstrb = w_strb_q;
  assign reg_abort_req = wr_fire && (wr_addr == REG_ABORT) && w_strb_q[0] && w_data_q[0];
  assign reg_stats_clear = wr_fire && (wr_addr == REG_STATS_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_freeze_q <= 1'b0;
    end else if (wr_fire && (wr_addr == REG_STATS_FREEZE) && w_strb_q[0]) begin
      stats_freeze_q <= w_data_q[0];
    end
  end

  assign reg_stats_freeze = stats_freeze_q;

  for (genvar c = 0; c < 2; c++) begin : g_ring_we
    localparam logic [AXIL_AW-1:0] BLOCK = (c == int'(CLS_TRAIN)) ? REG_TRAIN_RING : REG_INFER_RING;
    assign reg_ring_we[c] = {
      wr_fire && (wr_addr == BLOCK + RING_TAIL),
      wr_fire && (wr_addr == BLOCK + RING_SIZE),
      wr_fire && (wr_addr == BLOCK + RING_BASE_HI),
      wr_fire && (wr_addr == BLOCK + RING_BASE_LO)
    };
  end

  // SHADOW CONFIGURATION AND WINDOWS
  // The next-state values feed the active copies, so a write in the cycle a
  // job starts is seen by that job.
  always_comb begin
    cfg_lr_d         = cfg_lr_q;
    cfg_mu_d         = cfg_mu_q;
    cfg_scale_d      = cfg_scale_q;
    cfg_twin_base_d  = cfg_twin_base_q;
    cfg_twin_limit_d = cfg_twin_limit_q;
    inf_win_base_d   = inf_win_base_q;
    inf_win_limit_d  = inf_win_limit_q;
    if (wr_fire) begin
      case (wr_addr)
        REG_CFG_LR: cfg_lr_d = merge(cfg_lr_q, w_data_q, w_strb_q);
        REG_CFG_MU: cfg_mu_d = merge(cfg_mu_q, w_data_q, w_strb_q);
        REG_CFG_GSCALE: cfg_scale_d = merge(cfg_scale_q, w_data_q, w_strb_q);
        REG_CFG_TWIN_BASE: cfg_twin_base_d = merge(cfg_twin_base_q, w_data_q, w_strb_q);
        REG_CFG_TWIN_LIMIT: cfg_twin_limit_d = merge(cfg_twin_limit_q, w_data_q, w_strb_q);
        REG_INF_WIN_BASE: inf_win_base_d = merge(inf_win_base_q, w_data_q, w_strb_q);
        REG_INF_WIN_LIMIT: inf_win_limit_d = merge(inf_win_limit_q, w_data_q, w_strb_q);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_lr_q         <= '0;
      cfg_mu_q         <= '0;
      cfg_scale_q      <= '0;
      cfg_twin_base_q  <= '0;
      cfg_twin_limit_q <= '0;
      inf_win_base_q   <= '0;
      inf_win_limit_q  <= '0;
      act_lr_q         <= '0;
      act_mu_q         <= '0;
      act_scale_q      <= '0;
      act_twin_base_q  <= '0;
      act_twin_limit_q <= '0;
      act_iwin_base_q  <= '0;
      act_iwin_limit_q <= '0;
    end else begin
      if (wr_fire) begin
        cfg_lr_q         <= cfg_lr_d;
        cfg_mu_q         <= cfg_mu_d;
        cfg_scale_q      <= cfg_scale_d;
        cfg_twin_base_q  <= cfg_twin_base_d;
        cfg_twin_limit_q <= cfg_twin_limit_d;
        inf_win_base_q   <= inf_win_base_d;
        inf_win_limit_q  <= inf_win_limit_d;
      end
      if (job_reg_train_copy) begin
        act_lr_q         <= cfg_lr_d;
        act_mu_q         <= cfg_mu_d;
        act_scale_q      <= cfg_scale_d;
        act_twin_base_q  <= cfg_twin_base_d;
        act_twin_limit_q <= cfg_twin_limit_d;
      end
      if (job_reg_infer_copy) begin
        act_iwin_base_q  <= inf_win_base_d;
        act_iwin_limit_q <= inf_win_limit_d;
      end
    end
  end

  assign reg_act_lr = act_lr_q;
  assign reg_act_mu = act_mu_q;
  assign reg_act_scale = act_scale_q;
  // Windows reach the units clamped to the scratchpad, so a line at or past
  // its end is always outside them.
  assign reg_win_base[CLS_TRAIN] = clamp_line(act_twin_base_q);
  assign reg_win_limit[CLS_TRAIN] = clamp_line(act_twin_limit_q);
  assign reg_win_base[CLS_INFER] = clamp_line(act_iwin_base_q);
  assign reg_win_limit[CLS_INFER] = clamp_line(act_iwin_limit_q);

  // INTERRUPTS AND ERROR CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_info_q   <= '0;
    end else begin
      if (wr_fire && (wr_addr == REG_IRQ_STATUS) && w_strb_q[0]) begin
        irq_status_q <= (irq_status_q & ~w_data_q[IRQ_W-1:0]) | job_reg_irq_set;
      end else begin
        irq_status_q <= irq_status_q | job_reg_irq_set;
      end
      if (wr_fire && (wr_addr == REG_IRQ_ENABLE) && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[IRQ_W-1:0];
      end
      if (job_reg_err_valid) begin
        err_info_q <= {job_reg_err_index, 7'd0, job_reg_err_cls, job_reg_err_code};
      end else if (wr_fire && (wr_addr == REG_ERR_INFO)) begin
        err_info_q <= '0;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // TENSOR TABLE PROGRAMMING
  // The command is refused with busy while any job is active or fetched, and
  // a descriptor fetch waits while a command is pending, so the table is never
  // reprogrammed under a job.
  assign tt_cmd_write = wr_fire && (wr_addr == REG_TT_CMD);
  assign tt_cmd_busy = tt_cmd_write && job_reg_any_busy && !tt_pending_q;
  assign tt_cmd_go = tt_cmd_write && !job_reg_any_busy && !tt_pending_q;
  assign reg_tt_busy = tt_pending_q || tt_cmd_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_index_q      <= '0;
      tt_base0_q      <= '0;
      tt_base1_q      <= '0;
      tt_size_q       <= '0;
      tt_pending_q    <= 1'b0;
      tt_status_q     <= TT_PROG_OK;
      tt_prog_valid_q <= 1'b0;
      tt_prog_q       <= '0;
    end else begin
      if (wr_fire) begin
        case (wr_addr)
          REG_TT_INDEX: tt_index_q <= TT_IDX_W'(merge(32'(tt_index_q), w_data_q, w_strb_q));
          REG_TT_BASE0_LO: tt_base0_q[31:0] <= merge(tt_base0_q[31:0], w_data_q, w_strb_q);
          REG_TT_BASE0_HI:
          tt_base0_q[AXI_AW-1:32] <= w_strb_q[0] ? w_data_q[7:0] : tt_base0_q[AXI_AW-1:32];
          REG_TT_BASE1_LO: tt_base1_q[31:0] <= merge(tt_base1_q[31:0], w_data_q, w_strb_q);
          REG_TT_BASE1_HI:
          tt_base1_q[AXI_AW-1:32] <= w_strb_q[0] ? w_data_q[7:0] : tt_base1_q[AXI_AW-1:32];
          REG_TT_SIZE: tt_size_q <= merge(tt_size_q, w_data_q, w_strb_q);
          default: ;
        endcase
      end
      tt_prog_valid_q <= tt_cmd_go;
      if (tt_cmd_go) begin
        tt_pending_q <= 1'b1;
        tt_prog_q <= '{
            index: tt_index_q,
            kind: tt_kind_e'(w_data_q[1:0] & {2{w_strb_q[0]}}),
            base0: tt_base0_q,
            base1: tt_base1_q,
            size: tt_size_q
        };
      end else if (tt_pending_q && tt_cp_prog_done) begin
        tt_pending_q <= 1'b0;
        tt_status_q  <= tt_cp_prog_status;
      end
      if (tt_cmd_busy) begin
        tt_status_q <= TT_PROG_BUSY;
      end
    end
  end

  assign cp_tt_prog_valid = tt_prog_valid_q;
  assign cp_tt_prog = tt_prog_q;

  // READ CHANNEL
  assign s_axil_arready = live_q && !ar_full_q;
  assign rd_fire = ar_full_q && !rvalid_q;
  assign rd_addr = {ar_addr_q[AXIL_AW-1:2], 2'b00};
  assign rd_listed = reg_listed(rd_addr);
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  // Each statistics counter keeps the HI word seen by its last LO read, so
  // a LO then HI pair is consistent. LOSS and NORM read live.
  for (genvar k = 0; k < (1 << STAT_W); k++) begin : g_stat
    if (k < NUM_STATS) begin : g_counter
      logic [31:0] hi_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hi_q <= '0;
        end else if (reg_stats_clear) begin
          hi_q <= '0;
        end else if (rd_fire && rd_stat_lo && (rd_stat == STAT_W'(k))) begin
          hi_q <= stats_reg_value[k][63:32];
        end
      end

      assign stat_lo[k] = stats_reg_value[k][31:0];
      assign stat_hi[k] = hi_q;
    end else begin : g_none
      assign stat_lo[k] = '0;
      assign stat_hi[k] = '0;
    end
  end

  assign rd_stat = rd_addr[3+:STAT_W];
  assign rd_stat_lo = (rd_addr >= REG_STATS) && (rd_addr < STATS_END) && !rd_addr[2];
  assign rd_stat_hi = (rd_addr >= REG_STATS) && (rd_addr < STATS_END) && rd_addr[2];

  // READ MUX
  logic [AXIL_DW-1:0] rd_value;

  always_comb begin
    rd_value = '0;
    if (rd_stat_lo) begin
      rd_value = stat_lo[rd_stat];
    end else if (rd_stat_hi) begin
      rd_value = stat_hi[rd_stat];
    end else begin
      case (rd_addr)
        REG_ID: rd_value = ID_VALUE;
        REG_BUILD: rd_value = BUILD_VALUE;
        REG_VERSION: rd_value = VERSION_VALUE;
        REG_IRQ_STATUS: rd_value = 32'(irq_status_q);
        REG_IRQ_ENABLE: rd_value = 32'(irq_enable_q);
        REG_STATE: rd_value = 32'(job_reg_state);
        REG_ERR_INFO: rd_value = err_info_q;
        REG_TRAIN_RING + RING_BASE_LO:
        rd_value = {ring_reg_base[CLS_TRAIN][31:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
        REG_TRAIN_RING + RING_BASE_HI: rd_value = 32'(ring_reg_base[CLS_TRAIN][AXI_AW-1:32]);
        REG_TRAIN_RING + RING_SIZE: rd_value = 32'(ring_reg_size[CLS_TRAIN]);
        REG_TRAIN_RING + RING_TAIL: rd_value = 32'(ring_reg_tail[CLS_TRAIN]);
        REG_TRAIN_RING + RING_HEAD: rd_value = 32'(ring_reg_head[CLS_TRAIN]);
        REG_INFER_RING + RING_BASE_LO:
        rd_value = {ring_reg_base[CLS_INFER][31:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
        REG_INFER_RING + RING_BASE_HI: rd_value = 32'(ring_reg_base[CLS_INFER][AXI_AW-1:32]);
        REG_INFER_RING + RING_SIZE: rd_value = 32'(ring_reg_size[CLS_INFER]);
        REG_INFER_RING + RING_TAIL: rd_value = 32'(ring_reg_tail[CLS_INFER]);
        REG_INFER_RING + RING_HEAD: rd_value = 32'(ring_reg_head[CLS_INFER]);
        REG_CFG_LR: rd_value = cfg_lr_q;
        REG_CFG_MU: rd_value = cfg_mu_q;
        REG_CFG_GSCALE: rd_value = cfg_scale_q;
        REG_CFG_TWIN_BASE: rd_value = cfg_twin_base_q;
        REG_CFG_TWIN_LIMIT: rd_value = cfg_twin_limit_q;
        REG_INF_WIN_BASE: rd_value = inf_win_base_q;
        REG_INF_WIN_LIMIT: rd_value = inf_win_limit_q;
        REG_ACT_LR: rd_value = act_lr_q;
        REG_ACT_MU: rd_value = act_mu_q;
        REG_ACT_GSCALE: rd_value = act_scale_q;
        REG_ACT_TWIN_BASE: rd_value = act_twin_base_q;
        REG_ACT_TWIN_LIMIT: rd_value = act_twin_limit_q;
        REG_TT_INDEX: rd_value = 32'(tt_index_q);
        REG_TT_BASE0_LO: rd_value = tt_base0_q[31:0];
        REG_TT_BASE0_HI: rd_value = 32'(tt_base0_q[AXI_AW-1:32]);
        REG_TT_BASE1_LO: rd_value = tt_base1_q[31:0];
        REG_TT_BASE1_HI: rd_value = 32'(tt_base1_q[AXI_AW-1:32]);
        REG_TT_SIZE: rd_value = tt_size_q;
        REG_TT_STATUS: rd_value = {tt_pending_q, 29'd0, tt_status_q};
        REG_TT_COMMITTED_LO: rd_value = tt_cp_committed[31:0];
        REG_TT_COMMITTED_HI: rd_value = tt_cp_committed[63:32];
        REG_TT_DIRTY_LO: rd_value = tt_cp_dirty[31:0];
        REG_TT_DIRTY_HI: rd_value = tt_cp_dirty[63:32];
        REG_LOSS_LO: rd_value = vec_cp_loss[31:0];
        REG_LOSS_HI: rd_value = vec_cp_loss[63:32];
        REG_NORM_LO: rd_value = opt_cp_norm[31:0];
        REG_NORM_HI: rd_value = opt_cp_norm[63:32];
        REG_STEP_FLAGS: rd_value = 32'(job_reg_step_flags);
        REG_TABLE_STATUS: rd_value = 32'(vec_cp_table_status);
        REG_TRAIN_CTX: rd_value = ctx_reg_position[CLS_TRAIN];
        REG_TRAIN_LOOP: rd_value = ctx_reg_loops[CLS_TRAIN];
        REG_INFER_CTX: rd_value = ctx_reg_position[CLS_INFER];
        REG_INFER_LOOP: rd_value = ctx_reg_loops[CLS_INFER];
        REG_INFER_LATENCY_MAX: rd_value = stats_reg_latency_max;
        REG_STATS_FREEZE: rd_value = 32'(stats_freeze_q);
        default: rd_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= RESP_OKAY;
      rdata_q   <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
      end else if (rd_fire) begin
        ar_full_q <= 1'b0;
      end
      if (rd_fire) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_listed ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
      if (rd_fire) begin
        rdata_q <= rd_listed ? rd_value : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // Registers are word-addressed.
  logic unused_byte_addr;
  assign unused_byte_addr = ^{aw_addr_q[1:0], ar_addr_q[1:0]};

endmodule

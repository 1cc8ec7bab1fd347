// Unit testbench of the command processor with behavioural units, table, DMA control port and scratchpad.
module snr_cp_tb;
  import snr_pkg::*;
  import snr_cp_pkg::*;
  import snr_cp_tb_pkg::*;

  localparam int unsigned ARRAY = 32;
  localparam int unsigned SPAD_BYTES = 2 * 1024 * 1024;
  localparam int unsigned VEC_LANES = 16;
  localparam longint unsigned WATCHDOG = 4_000_000;

  // OUTCOMES AND STATUS WORDS
  localparam logic [15:0] NO_INDEX = 16'hFFFF;
  localparam logic [31:0] ST_DONE = {NO_INDEX, 8'h00, 4'h0, 4'(OUT_DONE)};
  localparam logic [31:0] ST_COMMITTED = {NO_INDEX, 8'h00, 4'h0, 4'(OUT_COMMITTED)};
  localparam logic [31:0] ST_ABORTED = {NO_INDEX, 8'h00, 4'h0, 4'(OUT_ABORTED)};

  function automatic logic [31:0] st_error(input err_e code, input logic [15:0] index,
                                           input logic [3:0] flags = 4'h0);
    return {index, code, flags, 4'(OUT_ERROR)};
  endfunction

  // PROGRAM AND RING LAYOUT
  localparam longint unsigned TRAIN_RING = 40'h01_0000_0000;
  localparam longint unsigned INFER_RING = 40'h00_0000_2000;
  localparam int unsigned TWIN_BASE = 64;
  localparam int unsigned TWIN_LIMIT = 2048;
  localparam int unsigned IWIN_BASE = 2048;
  localparam int unsigned IWIN_LIMIT = 4096;
  localparam int unsigned TRAIN_PROG = 100;
  localparam int unsigned INFER_PROG = 2100;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    open_snap = open_ops;
    stopped_snap = stopped_ops;
  end

  // DUT CONNECTIONS
  logic                             s_axil_awvalid = 1'b0;
  logic                             s_axil_awready;
  logic            [   AXIL_AW-1:0] s_axil_awaddr = '0;
  logic                             s_axil_wvalid = 1'b0;
  logic                             s_axil_wready;
  logic            [   AXIL_DW-1:0] s_axil_wdata = '0;
  logic            [ AXIL_DW/8-1:0] s_axil_wstrb = '0;
  logic                             s_axil_bvalid;
  logic                             s_axil_bready = 1'b0;
  logic            [           1:0] s_axil_bresp;
  logic                             s_axil_arvalid = 1'b0;
  logic                             s_axil_arready;
  logic            [   AXIL_AW-1:0] s_axil_araddr = '0;
  logic                             s_axil_rvalid;
  logic                             s_axil_rready = 1'b0;
  logic            [   AXIL_DW-1:0] s_axil_rdata;
  logic            [           1:0] s_axil_rresp;
  logic                             irq;

  logic            [ NUM_UNITS-1:0] op_valid;
  logic            [ NUM_UNITS-1:0] op_ready;
  unit_op_t                         op                    [NUM_UNITS];
  logic            [ NUM_UNITS-1:0] stop;
  logic            [           1:0] engine_stop           [        2];
  logic            [           1:0] stop_level            [NUM_UNITS];
  logic            [ NUM_UNITS-1:0] rsp_valid;
  unit_rsp_t                        rsp                   [NUM_UNITS];
  logic            [ NUM_UNITS-1:0] unit_busy;
  logic            [ NUM_UNITS-1:0] unit_pulse;
  logic            [           1:0] wr_pending            [NUM_UNITS];
  logic            [           1:0] rd_pending            [NUM_UNITS];
  logic            [           1:0] wr_err                [NUM_UNITS];
  logic            [           1:0] rd_err                [NUM_UNITS];
  logic            [ NUM_UNITS-1:0] dirty_valid;
  logic            [           5:0] dirty_entry           [NUM_UNITS];

  logic                             ctl_valid;
  logic                             ctl_ready;
  dma_ctl_req_t                     ctl;
  logic                             ctl_rsp_valid;
  dma_ctl_rsp_t                     ctl_rsp;
  logic            [           1:0] flag_clear;

  logic                             tt_prog_valid;
  tt_prog_t                         tt_prog;
  logic                             tt_prog_done;
  tt_prog_status_e                  tt_prog_status;
  logic            [    AXI_AW-1:0] tt_ring_base          [        2];
  logic            [    AXI_AW-1:0] tt_ring_bytes         [        2];
  logic                             tt_pin;
  logic                             tt_commit;
  logic                             tt_discard;
  logic            [TT_ENTRIES-1:0] tt_committed;
  logic            [TT_ENTRIES-1:0] tt_dirty;

  logic                             spad_req_valid;
  logic                             spad_req_ready;
  spad_req_t                        spad_req;
  logic                             spad_rsp_valid;
  logic            [ LINE_BITS-1:0] spad_rsp_data;

  logic                             train_start;
  logic            [          31:0] opt_lr;
  logic            [          31:0] opt_mu;
  logic            [          31:0] opt_scale;
  logic            [          63:0] loss = '0;
  logic                             loss_sat = 1'b0;
  logic            [          63:0] norm = '0;
  logic                             norm_sat = 1'b0;
  logic            [          23:0] table_status = '0;
  logic                             mac_active;
  logic            [           1:0] dma_data_burst;
  logic            [SPAD_PORTS-1:0] port_req_valid;
  logic            [SPAD_PORTS-1:0] port_req_ready;

  assign mac_active = unit_busy[UNIT_GEMM];

  // The behavioural DMA has no bus, so its op handshake stands for the
  // first data burst of the op.
  for (genvar c = 0; c < 2; c++) begin : g_data_burst
    assign dma_data_burst[c] = (op_valid[UNIT_LD] && op_ready[UNIT_LD] &&
                                (op[UNIT_LD].cls == job_class_e'(c))) ||
        (op_valid[UNIT_ST] && op_ready[UNIT_ST] && (op[UNIT_ST].cls == job_class_e'(c)));
  end

  // The engines see a stop level per class, the other units one stop.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_stop
    if (u == int'(UNIT_LD)) begin : g_load
      assign stop_level[u] = engine_stop[0];
      assign stop[u] = engine_stop[0] != '0;
    end else if (u == int'(UNIT_ST)) begin : g_store
      assign stop_level[u] = engine_stop[1];
      assign stop[u] = engine_stop[1] != '0;
    end else begin : g_single
      assign stop_level[u] = {2{stop[u]}};
    end
  end

  always_comb begin
    port_req_valid = '0;
    port_req_ready = '0;
    port_req_valid[SPAD_PORT_CP_R] = spad_req_valid;
    port_req_ready[SPAD_PORT_CP_R] = spad_req_ready;
  end

  snr_cp #(
      .ARRAY     (ARRAY),
      .SPAD_BYTES(SPAD_BYTES),
      .VEC_LANES (VEC_LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (3'b000),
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
      .s_axil_arprot       (3'b000),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .cp_ld_op_valid      (op_valid[UNIT_LD]),
      .ld_cp_op_ready      (op_ready[UNIT_LD]),
      .cp_ld_op            (op[UNIT_LD]),
      .cp_ld_stop          (engine_stop[0]),
      .ld_cp_rsp_valid     (rsp_valid[UNIT_LD]),
      .ld_cp_rsp           (rsp[UNIT_LD]),
      .cp_st_op_valid      (op_valid[UNIT_ST]),
      .st_cp_op_ready      (op_ready[UNIT_ST]),
      .cp_st_op            (op[UNIT_ST]),
      .cp_st_stop          (engine_stop[1]),
      .st_cp_rsp_valid     (rsp_valid[UNIT_ST]),
      .st_cp_rsp           (rsp[UNIT_ST]),
      .cp_gemm_op_valid    (op_valid[UNIT_GEMM]),
      .gemm_cp_op_ready    (op_ready[UNIT_GEMM]),
      .cp_gemm_op          (op[UNIT_GEMM]),
      .cp_gemm_stop        (stop[UNIT_GEMM]),
      .gemm_cp_rsp_valid   (rsp_valid[UNIT_GEMM]),
      .gemm_cp_rsp         (rsp[UNIT_GEMM]),
      .cp_vec_op_valid     (op_valid[UNIT_VEC]),
      .vec_cp_op_ready     (op_ready[UNIT_VEC]),
      .cp_vec_op           (op[UNIT_VEC]),
      .cp_vec_stop         (stop[UNIT_VEC]),
      .vec_cp_rsp_valid    (rsp_valid[UNIT_VEC]),
      .vec_cp_rsp          (rsp[UNIT_VEC]),
      .cp_opt_op_valid     (op_valid[UNIT_OPT]),
      .opt_cp_op_ready     (op_ready[UNIT_OPT]),
      .cp_opt_op           (op[UNIT_OPT]),
      .cp_opt_stop         (stop[UNIT_OPT]),
      .opt_cp_rsp_valid    (rsp_valid[UNIT_OPT]),
      .opt_cp_rsp          (rsp[UNIT_OPT]),
      .cp_dma_ctl_valid    (ctl_valid),
      .dma_cp_ctl_ready    (ctl_ready),
      .cp_dma_ctl          (ctl),
      .dma_cp_ctl_rsp_valid(ctl_rsp_valid),
      .dma_cp_ctl_rsp      (ctl_rsp),
      .dma_cp_wr_pending   (wr_pending[UNIT_LD] | wr_pending[UNIT_ST]),
      .dma_cp_rd_pending   (rd_pending[UNIT_LD] | rd_pending[UNIT_ST]),
      .dma_cp_wr_err       (wr_err[UNIT_LD] | wr_err[UNIT_ST]),
      .dma_cp_rd_err       (rd_err[UNIT_LD] | rd_err[UNIT_ST]),
      .cp_dma_flag_clear   (flag_clear),
      .cp_tt_prog_valid    (tt_prog_valid),
      .cp_tt_prog          (tt_prog),
      .tt_cp_prog_done     (tt_prog_done),
      .tt_cp_prog_status   (tt_prog_status),
      .cp_tt_ring_base     (tt_ring_base),
      .cp_tt_ring_bytes    (tt_ring_bytes),
      .cp_tt_pin           (tt_pin),
      .cp_tt_commit        (tt_commit),
      .cp_tt_discard       (tt_discard),
      .tt_cp_committed     (tt_committed),
      .tt_cp_dirty         (tt_dirty),
      .cp_spad_req_valid   (spad_req_valid),
      .spad_cp_req_ready   (spad_req_ready),
      .cp_spad_req         (spad_req),
      .spad_cp_rsp_valid   (spad_rsp_valid),
      .spad_cp_rsp_data    (spad_rsp_data),
      .cp_unit_train_start (train_start),
      .cp_opt_lr           (opt_lr),
      .cp_opt_mu           (opt_mu),
      .cp_opt_scale        (opt_scale),
      .vec_cp_loss         (loss),
      .vec_cp_loss_sat     (loss_sat),
      .opt_cp_norm         (norm),
      .opt_cp_norm_sat     (norm_sat),
      .vec_cp_table_status (table_status),
      .arr_cp_mac_active   (mac_active),
      .gemm_cp_tile_done   (unit_pulse[UNIT_GEMM]),
      .dma_cp_ld_beat      (unit_pulse[UNIT_LD]),
      .dma_cp_st_beat      (unit_pulse[UNIT_ST]),
      .dma_cp_data_burst   (dma_data_burst),
      .m_axi_arvalid       (1'b0),
      .m_axi_arready       (1'b0),
      .m_axi_rvalid        (1'b0),
      .m_axi_rready        (1'b0),
      .m_axi_rlast         (1'b0),
      .m_axi_wvalid        (1'b0),
      .m_axi_wready        (1'b0),
      .m_axi_wlast         (1'b0),
      .m_axi_bvalid        (1'b0),
      .m_axi_bready        (1'b0),
      .port_spad_req_valid (port_req_valid),
      .spad_port_req_ready (port_req_ready)
  );

  // BEHAVIOURAL MODELS
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    snr_cp_tb_unit #(
        .UNIT(u)
    ) u_unit (
        .clk        (clk),
        .rst_n      (rst_n),
        .op_valid   (op_valid[u]),
        .op_ready   (op_ready[u]),
        .op         (op[u]),
        .stop       (stop_level[u]),
        .rsp_valid  (rsp_valid[u]),
        .rsp        (rsp[u]),
        .busy       (unit_busy[u]),
        .wu_pulse   (unit_pulse[u]),
        .wr_pending (wr_pending[u]),
        .rd_pending (rd_pending[u]),
        .wr_err     (wr_err[u]),
        .rd_err     (rd_err[u]),
        .flag_clear (flag_clear),
        .dirty_valid(dirty_valid[u]),
        .dirty_entry(dirty_entry[u])
    );
  end

  snr_cp_tb_ctl u_ctl (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl_valid(ctl_valid),
      .ctl_ready(ctl_ready),
      .ctl      (ctl),
      .rsp_valid(ctl_rsp_valid),
      .rsp      (ctl_rsp)
  );

  snr_cp_tb_spad u_spad (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(spad_req_valid),
      .req_ready(spad_req_ready),
      .req      (spad_req),
      .rsp_valid(spad_rsp_valid),
      .rsp_data (spad_rsp_data)
  );

  snr_cp_tb_tt u_tt (
      .clk        (clk),
      .rst_n      (rst_n),
      .prog_valid (tt_prog_valid),
      .prog       (tt_prog),
      .prog_done  (tt_prog_done),
      .prog_status(tt_prog_status),
      .ring_base  (tt_ring_base),
      .ring_bytes (tt_ring_bytes),
      .pin        (tt_pin),
      .commit     (tt_commit),
      .discard    (tt_discard),
      .committed  (tt_committed),
      .dirty      (tt_dirty),
      .dirty_valid(dirty_valid[UNIT_ST]),
      .dirty_entry(dirty_entry[UNIT_ST])
  );

  // EVENT MONITORS
  // Sampled on the falling edge, so cycle N is the interval after the N-th
  // rising edge.
  longint unsigned bvalid_rise_cycle;
  longint unsigned flip_cycle;
  longint unsigned pin_cycle;
  longint unsigned first_infer_dma_cycle;
  longint unsigned commit_seen_cycle;
  longint unsigned train_start_cycle;
  bit              bvalid_q = 1'b0;
  bit              state_preempted_seen;
  bit              state_commit_seen;

  always @(negedge clk) begin
    if (s_axil_bvalid && !bvalid_q) bvalid_rise_cycle = cycle;
    bvalid_q = s_axil_bvalid;
    if (tt_commit || tt_discard) flip_cycle = cycle;
    if (tt_pin) pin_cycle = cycle;
    if (train_start) begin
      train_start_count++;
      train_start_cycle = cycle;
    end
    if (((op_valid[UNIT_LD] && op_ready[UNIT_LD] && (op[UNIT_LD].cls == CLS_INFER)) ||
         (op_valid[UNIT_ST] && op_ready[UNIT_ST] && (op[UNIT_ST].cls == CLS_INFER))) &&
        (first_infer_dma_cycle == 0)) begin
      first_infer_dma_cycle = cycle;
    end
    if (u_dut.job_commit_busy[CLS_TRAIN] && (commit_seen_cycle == 0)) commit_seen_cycle = cycle;
    if (rst_n && irq != |(u_dut.u_regs.irq_status_q & u_dut.u_regs.irq_enable_q)) begin
      fail("irq does not follow IRQ_STATUS and IRQ_ENABLE");
    end
  end

  // TRACE
  bit trace = 0;
  initial trace = $test$plusargs("trace");
  always @(negedge clk) begin
    if (trace && rst_n) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (op_valid[u] || rsp_valid[u] || stop[u]) begin
          $display(
              "[%0d] unit %0d valid %0d ready %0d cls %0d tag %0d start %0d ctx %0d stop %0d rsp %0d st %0d next %0d op %h",
              cycle, u, op_valid[u], op_ready[u], op[u].cls, get(op[u].op, TB_TAG, 2), op[u].start,
              op[u].ctx, stop[u], rsp_valid[u], rsp[u].status, rsp[u].next, op[u]);
        end
      end
    end
  end

  // HOST ACCESS
  // One process drives the AXI4-Lite channels, and the tasks below only post
  // a request to it and wait, which keeps the test code small.
  logic [1:0] last_bresp;
  logic [1:0] last_rresp;
  bit host_pending = 1'b0;
  bit host_active = 1'b0;
  bit host_manual = 1'b0;  // a test drives the channels itself
  bit host_write;
  logic [AXIL_AW-1:0] host_addr;
  logic [31:0] host_wdata;
  logic [3:0] host_strb;
  logic [31:0] host_rdata;
  bit aw_go = 1'b0;
  bit w_go = 1'b0;
  bit ar_go = 1'b0;
  bit b_go = 1'b0;
  bit r_go = 1'b0;

  always @(negedge clk) begin
    if (!host_manual) begin
      // transfers taken at the last rising edge
      if (aw_go) s_axil_awvalid = 1'b0;
      if (w_go) s_axil_wvalid = 1'b0;
      if (ar_go) s_axil_arvalid = 1'b0;
      if (b_go || r_go) begin
        s_axil_bready = 1'b0;
        s_axil_rready = 1'b0;
        host_active   = 1'b0;
        host_pending  = 1'b0;
      end
      if (host_pending && !host_active) begin
        host_active = 1'b1;
        if (host_write) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr  = host_addr;
          s_axil_wvalid  = 1'b1;
          s_axil_wdata   = host_wdata;
          s_axil_wstrb   = host_strb;
          s_axil_bready  = 1'b1;
        end else begin
          s_axil_arvalid = 1'b1;
          s_axil_araddr  = host_addr;
          s_axil_rready  = 1'b1;
        end
      end
      // transfers that the next rising edge takes
      aw_go = s_axil_awvalid && s_axil_awready;
      w_go  = s_axil_wvalid && s_axil_wready;
      ar_go = s_axil_arvalid && s_axil_arready;
      b_go  = s_axil_bready && s_axil_bvalid;
      r_go  = s_axil_rready && s_axil_rvalid;
      if (b_go) last_bresp = s_axil_bresp;
      if (trace && (aw_go || w_go || ar_go || b_go || r_go)) begin
        $display("[%0d] host aw %0d w %0d ar %0d b %0d r %0d addr %03x wdata %08x rdata %08x",
                 cycle, aw_go, w_go, ar_go, b_go, r_go, host_addr, s_axil_wdata, s_axil_rdata);
      end
      if (r_go) begin
        last_rresp = s_axil_rresp;
        host_rdata = s_axil_rdata;
      end
    end
  end

  task automatic axil_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF, input bit check_ok = 1);
    host_write = 1'b1;
    host_addr = addr;
    host_wdata = data;
    host_strb = strb;
    host_pending = 1'b1;
    while (host_pending) @(negedge clk);
    if (check_ok && (last_bresp != 2'b00))
      fail($sformatf("write 0x%03x answered %0d", addr, last_bresp));
  endtask

  task automatic axil_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] data);
    host_write = 1'b0;
    host_addr = addr;
    host_pending = 1'b1;
    while (host_pending) @(negedge clk);
    data = host_rdata;
  endtask

  task automatic expect_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] value,
                            input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (last_rresp != 2'b00) fail($sformatf("%s: read answered %0d", what, last_rresp));
    if (data !== value) fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, data, value));
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // RING HELPERS
  longint unsigned ring_base_tb[2];
  int unsigned     ring_size_tb[2];
  int unsigned     ring_tail_tb[2];
  int unsigned     ring_head_tb[2];

  function automatic logic [AXIL_AW-1:0] ring_reg(input int unsigned cls);
    return (cls == 0) ? REG_TRAIN_RING : REG_INFER_RING;
  endfunction

  function automatic longint unsigned slot_addr(input int unsigned cls, input int unsigned index);
    return ring_base_tb[cls] + 64 * (index % (1 << ring_size_tb[cls]));
  endfunction

  task automatic setup_ring(input int unsigned cls, input longint unsigned base,
                            input int unsigned size);
    axil_write(ring_reg(cls) + RING_BASE_LO, base[31:0]);
    axil_write(ring_reg(cls) + RING_BASE_HI, 32'(base[39:32]));
    axil_write(ring_reg(cls) + RING_SIZE, size);
    ring_base_tb[cls] = base;
    ring_size_tb[cls] = size;
    ring_tail_tb[cls] = 0;
    ring_head_tb[cls] = 0;
  endtask

  // Writes the descriptor into the next slot and rings the doorbell. The
  // returned address is that of the status word.
  task automatic post_job(input int unsigned cls, input logic [LINE_BITS-1:0] desc,
                          output longint unsigned status_addr);
    longint unsigned addr = slot_addr(cls, ring_tail_tb[cls]);
    mem_lines[addr>>6] = desc;
    status_addr = addr + 56;
    ring_tail_tb[cls] = (ring_tail_tb[cls] + 1) % (2 << ring_size_tb[cls]);
    axil_write(ring_reg(cls) + RING_TAIL, ring_tail_tb[cls]);
  endtask

  task automatic wait_status(input int unsigned cls, input longint unsigned addr,
                             output logic [31:0] status, input longint unsigned timeout = 400000);
    longint unsigned limit = cycle + timeout;
    forever begin
      foreach (status_log[i]) begin
        if ((status_log[i].addr == addr) && (status_log[i].cls == cls)) begin
          status = status_log[i].data;
          status_log.delete(i);
          ring_head_tb[cls] = (ring_head_tb[cls] + 1) % (2 << ring_size_tb[cls]);
          return;
        end
      end
      if (cycle > limit) begin
        fail($sformatf("no status word of class %0d at 0x%0x", cls, addr));
        status = '0;
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic check_status(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) fail($sformatf("%s: status 0x%08x, expected 0x%08x", what, got, want));
  endtask

  // Compares the first issues of a class with the reference walk. A job
  // that ended early may have sent only a prefix.
  task automatic check_issues(input int unsigned cls, input string what, input bit prefix = 0,
                              input bit check_wu = 1);
    issue_t got[$];
    got = (cls == 0) ? issue_log_train : issue_log_infer;
    if (!prefix && (got.size() != exp_issues.size())) begin
      fail($sformatf("%s: %0d ops issued, expected %0d", what, got.size(), exp_issues.size()));
    end
    if (got.size() > exp_issues.size()) begin
      fail($sformatf("%s: %0d ops issued, at most %0d expected", what, got.size(), exp_issues.size()
           ));
    end
    foreach (got[i]) begin
      if (i >= exp_issues.size()) break;
      if ((got[i].unit != exp_issues[i].unit) || (got[i].tag != exp_issues[i].tag) ||
          (got[i].mem_offset != exp_issues[i].mem_offset)) begin
        fail($sformatf(
             "%s: issue %0d is unit %0d op %0d offset 0x%0x, expected unit %0d op %0d offset 0x%0x",
             what,
             i,
             got[i].unit,
             got[i].tag,
             got[i].mem_offset,
             exp_issues[i].unit,
             exp_issues[i].tag,
             exp_issues[i].mem_offset
             ));
      end
    end
    if (!prefix && check_wu && (wu_exec[cls] != exp_wu_total)) begin
      fail($sformatf("%s: %0d work units run, expected %0d", what, wu_exec[cls], exp_wu_total));
    end
    if (cls == 0) issue_log_train.delete();
    else issue_log_infer.delete();
    wu_exec[cls] = 0;
  endtask

  // SETUP
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    clear_tracking();
    unit_ready_pct = 80;
    spad_ready_pct = 75;
    ctl_ready_pct = 70;
    ctl_lat_min = 8;
    ctl_lat_max = 40;
    b_lat_min = 4;
    b_lat_max = 40;
    stop_early_pct = 30;
    dma_early_done = 1'b0;
    rd_lat_min = 0;
    rd_lat_max = 23;
    resolve_cycles = 1;
    ctl_fail_status = 1'b0;
    loss_sat = 1'b0;
    norm_sat = 1'b0;
    first_infer_dma_cycle = 0;
    commit_seen_cycle = 0;
    flip_cycle = 0;
    pin_cycle = 0;
    mem_lines.delete();
    spad_lines.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic standard_setup();
    setup_ring(0, TRAIN_RING, 2);
    setup_ring(1, INFER_RING, 2);
    axil_write(REG_CFG_TWIN_BASE, TWIN_BASE);
    axil_write(REG_CFG_TWIN_LIMIT, TWIN_LIMIT);
    axil_write(REG_INF_WIN_BASE, IWIN_BASE);
    axil_write(REG_INF_WIN_LIMIT, IWIN_LIMIT);
    axil_write(REG_CFG_LR, 32'h0000_0200);
    axil_write(REG_CFG_MU, 32'h0000_E666);
    axil_write(REG_CFG_GSCALE, 32'h0001_0000);
    axil_write(REG_IRQ_ENABLE, 32'hF);
    exp_win_base[0]  = TWIN_BASE;
    exp_win_limit[0] = TWIN_LIMIT;
    exp_win_base[1]  = IWIN_BASE;
    exp_win_limit[1] = IWIN_LIMIT;
  endtask

  // Writes a program into the scratchpad and returns its line count.
  task automatic load_program(input int unsigned at, input logic [LINE_BITS-1:0] ops[$]);
    foreach (ops[i]) spad_lines[at+i] = ops[i];
  endtask

  `include "snr_cp_tb_tests.svh"

endmodule

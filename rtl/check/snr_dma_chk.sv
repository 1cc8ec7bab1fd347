// Assertions for snr_dma.
module snr_dma_chk
  import snr_pkg::*;
  import snr_dma_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 8  // line queue of the write path
) (
    input logic clk,
    input logic rst_n,

    // AXI
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic [  AXI_IDW-1:0] m_axi_awid,
    input logic [   AXI_AW-1:0] m_axi_awaddr,
    input logic [          7:0] m_axi_awlen,
    input logic [          2:0] m_axi_awsize,
    input logic [          1:0] m_axi_awburst,
    input logic                 m_axi_awlock,
    input logic [          3:0] m_axi_awcache,
    input logic [          2:0] m_axi_awprot,
    input logic [          3:0] m_axi_awqos,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready,
    input logic [   AXI_DW-1:0] m_axi_wdata,
    input logic [AXI_STRBW-1:0] m_axi_wstrb,
    input logic                 m_axi_wlast,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic [  AXI_IDW-1:0] m_axi_arid,
    input logic [   AXI_AW-1:0] m_axi_araddr,
    input logic [          7:0] m_axi_arlen,
    input logic [          2:0] m_axi_arsize,
    input logic [          1:0] m_axi_arburst,
    input logic                 m_axi_arlock,
    input logic [          3:0] m_axi_arcache,
    input logic [          2:0] m_axi_arprot,
    input logic [          3:0] m_axi_arqos,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic                 m_axi_rlast,

    // OP PORTS
    input logic            cp_ld_op_valid,
    input logic            ld_cp_op_ready,
    input unit_op_t        cp_ld_op,
    input logic      [1:0] cp_ld_stop,
    input logic            ld_cp_rsp_valid,
    input unit_rsp_t       ld_cp_rsp,
    input logic            ld_cp_busy,
    input logic            cp_st_op_valid,
    input logic            st_cp_op_ready,
    input unit_op_t        cp_st_op,
    input logic      [1:0] cp_st_stop,
    input logic            st_cp_rsp_valid,
    input unit_rsp_t       st_cp_rsp,
    input logic            st_cp_busy,

    // ENGINE INTERNALS
    input logic       ld_tail,
    input logic       ld_head,
    input logic       ld_answer,
    input logic       ld_issuing,
    input logic       ld_active,
    input logic       ld_iss,
    input logic       ld_kill,
    input logic [1:0] ld_ended,
    input logic       st_tail,
    input logic       st_head,
    input logic       st_answer,
    input logic       st_issuing,
    input logic       st_active,
    input logic       st_iss,
    input logic       st_kill,
    input logic [1:0] st_ended,
    input logic       rd_data_take,
    input logic       rd_data_tag,

    // BURSTS OWED TO EACH RECORD
    input logic [BURST_COUNT_W-1:0] ld_open  [2],
    input logic [BURST_COUNT_W-1:0] st_open  [2],
    input logic [BURST_COUNT_W-1:0] st_bresp [2],
    input logic [BURST_COUNT_W-1:0] st_orphan,

    // CONTROL AND TABLE PORTS
    input logic    cp_dma_ctl_valid,
    input logic    dma_cp_ctl_ready,
    input logic    dma_cp_ctl_rsp_valid,
    input logic    dma_tt_req_valid,
    input logic    tt_dma_req_ready,
    input tt_req_t dma_tt_req,
    input logic    tt_dma_rsp_valid,

    // SCRATCHPAD
    input logic      dma_spad_r_req_valid,
    input logic      spad_dma_r_req_ready,
    input spad_req_t dma_spad_r_req,
    input logic      spad_dma_r_rsp_valid,
    input logic      dma_spad_w_req_valid,
    input logic      spad_dma_w_req_ready,
    input spad_req_t dma_spad_w_req,

    // CLASS STATUS
    input logic [              1:0] dma_cp_wr_pending,
    input logic [BURST_COUNT_W-1:0] wr_class_count   [2],
    input logic                     dma_cp_ld_beat,
    input logic                     dma_cp_st_beat,
    input logic [              1:0] dma_cp_data_burst,
    input logic                     line_in_ready,

    // STORE QUEUE
    input logic          wr_data_issue,
    input logic          wr_data_issue_tag,
    input dma_wr_state_t wr_state
);

  localparam int unsigned OPEN_W = 6;
  localparam int unsigned LEN_SLOTS = 32;
  localparam int unsigned SLOT_W = $clog2(LEN_SLOTS);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign r_hs  = m_axi_rvalid && m_axi_rready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  // RESET
  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |->
                   !ld_cp_op_ready && !st_cp_op_ready && !dma_cp_ctl_ready && !tt_dma_req_ready && !m_axi_arvalid &&
                   !m_axi_awvalid && !m_axi_wvalid && !ld_cp_rsp_valid && !st_cp_rsp_valid &&
                   !dma_cp_ctl_rsp_valid && !dma_spad_r_req_valid && !dma_spad_w_req_valid);
  // verilator lint_on SYNCASYNCNET

  // ADDRESS CHANNEL FORMAT
  a_ar_format :
  assert property (m_axi_arvalid |->
                   m_axi_arid == '0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 &&
                   !m_axi_arlock && m_axi_arcache == 4'b0011 && m_axi_arprot == '0 &&
                   m_axi_arqos == '0 && m_axi_arlen < 8'd16 && m_axi_araddr[3:0] == '0);
  a_aw_format :
  assert property (m_axi_awvalid |->
                   m_axi_awid == '0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
                   !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awprot == '0 &&
                   m_axi_awqos == '0 && m_axi_awlen < 8'd16 && m_axi_awaddr[3:0] == '0);
  a_ar_page :
  assert property (m_axi_arvalid |->
                   (13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen[4:0] + 5'd1, 4'h0})) <= 13'h1000);
  a_aw_page :
  assert property (m_axi_awvalid |->
                   (13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen[4:0] + 5'd1, 4'h0})) <= 13'h1000);

  // HELD PAYLOADS
  // Payloads are compared with flopped copies, because $stable on wide
  // structs compares the wrong samples in Verilator.
  logic                           ar_held_q;
  logic                           aw_held_q;
  logic                           w_held_q;
  logic                           tt_held_q;
  logic                           spad_r_held_q;
  logic                           spad_w_held_q;
  logic      [      AXI_AW+8-1:0] ar_payload_q;
  logic      [      AXI_AW+8-1:0] aw_payload_q;
  logic      [AXI_DW+AXI_STRBW:0] w_payload_q;
  tt_req_t                        tt_payload_q;
  spad_req_t                      spad_r_payload_q;
  spad_req_t                      spad_w_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q     <= 1'b0;
      aw_held_q     <= 1'b0;
      w_held_q      <= 1'b0;
      tt_held_q     <= 1'b0;
      spad_r_held_q <= 1'b0;
      spad_w_held_q <= 1'b0;
    end else begin
      ar_held_q     <= m_axi_arvalid && !m_axi_arready;
      aw_held_q     <= m_axi_awvalid && !m_axi_awready;
      w_held_q      <= m_axi_wvalid && !m_axi_wready;
      tt_held_q     <= dma_tt_req_valid && !tt_dma_req_ready;
      spad_r_held_q <= dma_spad_r_req_valid && !spad_dma_r_req_ready;
      spad_w_held_q <= dma_spad_w_req_valid && !spad_dma_w_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    ar_payload_q     <= {m_axi_araddr, m_axi_arlen};
    aw_payload_q     <= {m_axi_awaddr, m_axi_awlen};
    w_payload_q      <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    tt_payload_q     <= dma_tt_req;
    spad_r_payload_q <= dma_spad_r_req;
    spad_w_payload_q <= dma_spad_w_req;
  end

  a_ar_hold :
  assert property (ar_held_q |-> m_axi_arvalid && {m_axi_araddr, m_axi_arlen} == ar_payload_q);
  a_aw_hold :
  assert property (aw_held_q |-> m_axi_awvalid && {m_axi_awaddr, m_axi_awlen} == aw_payload_q);
  a_w_hold :
  assert property (w_held_q |-> m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_payload_q);
  a_tt_hold :
  assert property (tt_held_q |-> dma_tt_req_valid && dma_tt_req == tt_payload_q);
  a_spad_r_hold :
  assert property (spad_r_held_q |-> dma_spad_r_req_valid && dma_spad_r_req == spad_r_payload_q);
  a_spad_w_hold :
  assert property (spad_w_held_q |-> dma_spad_w_req_valid && dma_spad_w_req == spad_w_payload_q);

  // OUTSTANDING BURSTS
  // Counted from the handshakes, so these hold whatever the engines keep.
  logic [OPEN_W-1:0] reads_open_q;
  logic [OPEN_W-1:0] writes_open_q;
  logic [OPEN_W-1:0] aw_shown_q;  // AW presented, B not yet taken
  logic              aw_new;

  assign aw_new = m_axi_awvalid && !aw_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
      aw_shown_q    <= '0;
    end else begin
      reads_open_q  <= reads_open_q + OPEN_W'(ar_hs) - OPEN_W'(r_hs && m_axi_rlast);
      writes_open_q <= writes_open_q + OPEN_W'(aw_hs) - OPEN_W'(b_hs);
      aw_shown_q    <= aw_shown_q + OPEN_W'(aw_new) - OPEN_W'(b_hs);
    end
  end

  a_reads_limit :
  assert property (reads_open_q <= OPEN_W'(MAX_BURSTS));
  a_writes_limit :
  assert property (writes_open_q <= OPEN_W'(MAX_BURSTS));
  a_r_after_ar :
  assert property (m_axi_rvalid |-> reads_open_q != '0);
  a_b_after_aw :
  assert property (m_axi_bvalid |-> writes_open_q != '0);
  a_class_counts :
  assert property (OPEN_W'(wr_class_count[0]) + OPEN_W'(wr_class_count[1]) == aw_shown_q + OPEN_W'(aw_new));
  a_pending :
  assert property (dma_cp_wr_pending == {wr_class_count[1] != '0, wr_class_count[0] != '0});

  // BEATS PER BURST
  // W beats follow the order in which AW addresses are presented, and each
  // burst ends with WLAST on exactly its AxLEN-th beat. R is checked the same way.
  logic [       3:0] aw_len_q  [LEN_SLOTS];
  logic [       3:0] ar_len_q  [LEN_SLOTS];
  logic [SLOT_W-1:0] aw_wr_q;
  logic [SLOT_W-1:0] aw_rd_q;
  logic [SLOT_W-1:0] ar_wr_q;
  logic [SLOT_W-1:0] ar_rd_q;
  logic [  SLOT_W:0] aw_fill_q;
  logic [  SLOT_W:0] ar_fill_q;
  logic [       3:0] w_beat_q;
  logic [       3:0] r_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_q   <= '0;
      aw_rd_q   <= '0;
      ar_wr_q   <= '0;
      ar_rd_q   <= '0;
      aw_fill_q <= '0;
      ar_fill_q <= '0;
      w_beat_q  <= '0;
      r_beat_q  <= '0;
    end else begin
      if (aw_new) aw_wr_q <= aw_wr_q + 1'b1;
      if (ar_hs) ar_wr_q <= ar_wr_q + 1'b1;
      if (w_hs) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) aw_rd_q <= aw_rd_q + 1'b1;
      end
      if (r_hs) begin
        r_beat_q <= m_axi_rlast ? '0 : r_beat_q + 1'b1;
        if (m_axi_rlast) ar_rd_q <= ar_rd_q + 1'b1;
      end
      aw_fill_q <= aw_fill_q + (SLOT_W + 1)'(aw_new) - (SLOT_W + 1)'(w_hs && m_axi_wlast);
      ar_fill_q <= ar_fill_q + (SLOT_W + 1)'(ar_hs) - (SLOT_W + 1)'(r_hs && m_axi_rlast);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) aw_len_q[aw_wr_q] <= m_axi_awlen[3:0];
    if (ar_hs) ar_len_q[ar_wr_q] <= m_axi_arlen[3:0];
  end

  a_w_after_aw :
  assert property (m_axi_wvalid |-> aw_fill_q != '0);
  a_wlast :
  assert property (w_hs |-> m_axi_wlast == (w_beat_q == aw_len_q[aw_rd_q]));
  a_rlast :
  assert property (r_hs |-> m_axi_rlast == (r_beat_q == ar_len_q[ar_rd_q]));
  a_len_slots :
  assert property (aw_fill_q <= (SLOT_W + 1)'(LEN_SLOTS) && ar_fill_q <= (SLOT_W + 1)'(LEN_SLOTS));
  a_rready_open :
  assert property (m_axi_rready |-> (ar_fill_q != '0) || m_axi_arvalid);

  // OP PORTS
  logic ctl_open_q;
  logic tt_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_open_q <= 1'b0;
      tt_open_q  <= 1'b0;
    end else begin
      if (cp_dma_ctl_valid && dma_cp_ctl_ready) ctl_open_q <= 1'b1;
      else if (dma_cp_ctl_rsp_valid) ctl_open_q <= 1'b0;
      if (dma_tt_req_valid && tt_dma_req_ready) tt_open_q <= 1'b1;
      else if (tt_dma_rsp_valid) tt_open_q <= 1'b0;
    end
  end

  a_one_ctl :
  assert property (ctl_open_q && !dma_cp_ctl_rsp_valid |-> !dma_cp_ctl_ready);
  a_ctl_rsp_needs_req :
  assert property (dma_cp_ctl_rsp_valid |-> ctl_open_q);
  a_tt_rsp_needs_req :
  assert property (tt_dma_rsp_valid |-> tt_open_q);
  a_tt_one :
  assert property (tt_open_q |-> !dma_tt_req_valid);
  a_tt_during_op :
  assert property (dma_tt_req_valid |-> ld_cp_busy || st_cp_busy);

  // ENGINES
  // Each op gets a sequence number at its handshake, kept with the record
  // the engine put it in. Answers must come in sequence, at most two ops are
  // held, and a stopped answer needs a stop of the op's class, or a failed
  // op of that class ahead of it, seen while the op was issuing.
  localparam int unsigned SEQ_W = 8;

  for (genvar e = 0; e < 2; e++) begin : g_engine
    logic            op_valid;
    logic            op_ready;
    unit_op_t        op;
    logic      [1:0] stop;
    logic            rsp_valid;
    unit_rsp_t       rsp;
    logic            busy;
    logic            tail;
    logic            head;
    logic            answer;
    logic            issuing;
    logic            active;
    logic            iss;
    logic            kill;
    logic      [1:0] ended;

    if (e == 0) begin : g_load
      assign op_valid  = cp_ld_op_valid;
      assign op_ready  = ld_cp_op_ready;
      assign op        = cp_ld_op;
      assign stop      = cp_ld_stop;
      assign rsp_valid = ld_cp_rsp_valid;
      assign rsp       = ld_cp_rsp;
      assign busy      = ld_cp_busy;
      assign tail      = ld_tail;
      assign head      = ld_head;
      assign answer    = ld_answer;
      assign issuing   = ld_issuing;
      assign active    = ld_active;
      assign iss       = ld_iss;
      assign kill      = ld_kill;
      assign ended     = ld_ended;
    end else begin : g_store
      assign op_valid  = cp_st_op_valid;
      assign op_ready  = st_cp_op_ready;
      assign op        = cp_st_op;
      assign stop      = cp_st_stop;
      assign rsp_valid = st_cp_rsp_valid;
      assign rsp       = st_cp_rsp;
      assign busy      = st_cp_busy;
      assign tail      = st_tail;
      assign head      = st_head;
      assign answer    = st_answer;
      assign issuing   = st_issuing;
      assign active    = st_active;
      assign iss       = st_iss;
      assign kill      = st_kill;
      assign ended     = st_ended;
    end

    logic                   accept;
    logic       [      1:0] held_q;  // handshakes not yet answered on the port
    logic       [SEQ_W-1:0] in_seq_q;
    logic       [SEQ_W-1:0] out_seq_q;
    logic       [SEQ_W-1:0] seq_q                                               [2];
    job_class_e             cls_q                                               [2];
    logic                   saw_q                                               [2];
    logic                   answered_q;
    logic                   answered_saw_q;
    logic       [     31:0] start_q                                             [2];
    logic       [      1:0] stop_q;  // the engines sample the stop a cycle late

    assign accept = op_valid && op_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q         <= '0;
        in_seq_q       <= '0;
        out_seq_q      <= '0;
        answered_q     <= 1'b0;
        answered_saw_q <= 1'b0;
        stop_q         <= '0;
        for (int r = 0; r < 2; r++) begin
          seq_q[r]   <= '0;
          cls_q[r]   <= CLS_TRAIN;
          saw_q[r]   <= 1'b0;
          start_q[r] <= '0;
        end
      end else begin
        held_q <= held_q + 2'(accept) - 2'(rsp_valid);
        if (accept) begin
          in_seq_q      <= in_seq_q + 1'b1;
          seq_q[tail]   <= in_seq_q;
          cls_q[tail]   <= op.cls;
          saw_q[tail]   <= 1'b0;
          start_q[tail] <= op.start;
        end
        stop_q <= stop;
        if (active && (stop_q[cls_q[iss]] || kill)) saw_q[iss] <= 1'b1;
        if (answer) out_seq_q <= out_seq_q + 1'b1;
        answered_q <= answer;
        if (answer) answered_saw_q <= saw_q[head];
      end
    end

    a_ready_below_two :
    assert property (op_ready |-> held_q < 2'd2 || rsp_valid);
    a_held_at_most_two :
    assert property (held_q <= 2'd2);
    a_rsp_needs_op :
    assert property (rsp_valid |-> held_q != '0);
    a_busy_when_held :
    assert property (held_q > 2'(rsp_valid) |-> busy);
    a_answer_in_order :
    assert property (answer |-> seq_q[head] == out_seq_q);
    a_answer_is_port :
    assert property (answered_q == rsp_valid);
    a_stop_needs_stop :
    assert property (rsp_valid && rsp.status == RSP_STOPPED |-> answered_saw_q);
    a_stop_on_line :
    assert property (rsp_valid && rsp.status == RSP_STOPPED |-> rsp.next[LINE_OFFSET_W-1:0] == '0);
    a_err_code :
    assert property (rsp_valid |-> (rsp.status == RSP_ERROR) == (rsp.err != ERR_NONE));
    a_rsp_status :
    assert property (rsp_valid |-> rsp.status != rsp_status_e'(2'd3));

    // An inference op taken while a training op is still held
    logic infer_behind_train;
    assign infer_behind_train = accept && (op.cls == CLS_INFER) && (held_q == 2'd1) && !rsp_valid &&
        (cls_q[head] == CLS_TRAIN);

    c_two_held :
    cover property (held_q == 2'd2);
    c_stopped :
    cover property (rsp_valid && rsp.status == RSP_STOPPED);

    logic unused_engine;
    assign unused_engine = ^{ended, start_q[0], start_q[1], rsp.ctx, rsp.sat, op, issuing};
  end

  // The top level reaches the load case only through the scratchpad write
  // drain, because reads return in order and an inference job's descriptor
  // read follows the training load's data, so the unit testbench covers it.
  c_load_infer_behind_train :
  cover property (g_engine[0].infer_behind_train);
  c_store_infer_behind_train :
  cover property (g_engine[1].infer_behind_train);

  // Bursts owed to the records never exceed the bursts in flight.
  localparam int unsigned SUM_W = BURST_COUNT_W + 2;

  a_load_owed :
  assert property (SUM_W'(ld_open[0]) + SUM_W'(ld_open[1]) <= SUM_W'(MAX_BURSTS));
  a_store_owed_w :
  assert property (SUM_W'(st_open[0]) + SUM_W'(st_open[1]) <= SUM_W'(MAX_BURSTS));
  a_store_owed_b :
  assert property (SUM_W'(st_bresp[0]) + SUM_W'(st_bresp[1]) + SUM_W'(st_orphan) <= SUM_W'(MAX_BURSTS));

  // No burst leaves for a record whose issue has ended, so nothing follows a stop point.
  a_load_burst_of_issuing :
  assert property (rd_data_take |-> rd_data_tag == ld_iss && ld_issuing && !ld_ended[rd_data_tag]);
  a_store_burst_of_issuing :
  assert property (wr_data_issue |-> wr_data_issue_tag == st_iss && st_issuing &&
                   !st_ended[wr_data_issue_tag]);

  // SCRATCHPAD
  localparam int unsigned READS_W = $clog2(LINE_SLOTS + 1) + 1;

  logic [READS_W-1:0] spad_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_reads_q <= '0;
    end else begin
      spad_reads_q <= spad_reads_q + READS_W'(dma_spad_r_req_valid && spad_dma_r_req_ready) -
                      READS_W'(spad_dma_r_rsp_valid);
    end
  end

  a_spad_w_full_line :
  assert property (dma_spad_w_req_valid |-> dma_spad_w_req.write && (&dma_spad_w_req.mask));
  a_spad_r_is_read :
  assert property (dma_spad_r_req_valid |-> !dma_spad_r_req.write);
  a_spad_rsp_expected :
  assert property (spad_dma_r_rsp_valid |-> spad_reads_q != '0);
  a_spad_rsp_has_slot :
  assert property (spad_dma_r_rsp_valid |-> line_in_ready);
  a_spad_reads_reserved :
  assert property (spad_reads_q <= READS_W'(LINE_SLOTS));

  // STORE QUEUE
  // Bursts behind a stop point are dropped, never sent, and a store answers
  // only once none waits for AW and their lines are gone.
  a_cut_sends_nothing :
  assert property (wr_state.cut |-> !wr_data_issue);
  a_cut_on_line :
  assert property (wr_state.cut |-> wr_state.offset[LINE_OFFSET_W-1:0] == '0);
  a_store_answer_settled :
  assert property (st_answer |-> wr_state.settled || st_issuing);

  // STATISTICS
  // Beats and data bursts are events of their own handshake cycle.
  a_load_beat_on_r :
  assert property (dma_cp_ld_beat |-> r_hs);
  a_store_beat_on_w :
  assert property (dma_cp_st_beat |-> w_hs);
  a_data_burst_on_address :
  assert property ((dma_cp_data_burst != '0) |-> (ar_hs || aw_hs));

  logic unused_rsp;
  assign unused_rsp = ^{wr_state.row};

  // COVERAGE
  c_reads_full :
  cover property (reads_open_q == OPEN_W'(MAX_BURSTS));
  c_writes_full :
  cover property (writes_open_q == OPEN_W'(MAX_BURSTS));
  c_store_cut :
  cover property (wr_state.cut && wr_state.settled);
  c_full_duplex :
  cover property (ar_hs && aw_hs);
  c_ar_at_page_end :
  cover property (ar_hs && (13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen[4:0] + 5'd1, 4'h0})) == 13'h1000);

endmodule

bind snr_dma snr_dma_chk #(
    .LINE_SLOTS(LINE_DEPTH)
) u_snr_dma_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awlock        (m_axi_awlock),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_awqos         (m_axi_awqos),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arlock        (m_axi_arlock),
    .m_axi_arcache       (m_axi_arcache),
    .m_axi_arprot        (m_axi_arprot),
    .m_axi_arqos         (m_axi_arqos),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rlast         (m_axi_rlast),
    .cp_ld_op_valid      (cp_ld_op_valid),
    .ld_cp_op_ready      (ld_cp_op_ready),
    .cp_ld_op            (cp_ld_op),
    .cp_ld_stop          (cp_ld_stop),
    .ld_cp_rsp_valid     (ld_cp_rsp_valid),
    .ld_cp_rsp           (ld_cp_rsp),
    .ld_cp_busy          (ld_cp_busy),
    .cp_st_op_valid      (cp_st_op_valid),
    .st_cp_op_ready      (st_cp_op_ready),
    .cp_st_op            (cp_st_op),
    .cp_st_stop          (cp_st_stop),
    .st_cp_rsp_valid     (st_cp_rsp_valid),
    .st_cp_rsp           (st_cp_rsp),
    .st_cp_busy          (st_cp_busy),
    .ld_tail             (u_load_op.tail_q),
    .ld_head             (u_load_op.head_q),
    .ld_answer           (u_load_op.answer),
    .ld_issuing          (u_load_op.state_q == u_load_op.S_RUN),
    .ld_active           (u_load_op.state_q != u_load_op.S_IDLE),
    .ld_iss              (u_load_op.iss_q),
    .ld_kill             (u_load_op.kill_q),
    .ld_ended            ({u_load_op.ended_q[1], u_load_op.ended_q[0]}),
    .st_tail             (u_store_op.tail_q),
    .st_head             (u_store_op.head_q),
    .st_answer           (u_store_op.answer),
    .st_issuing          (u_store_op.state_q == u_store_op.S_RUN),
    .st_active           (u_store_op.state_q != u_store_op.S_IDLE),
    .st_iss              (u_store_op.iss_q),
    .st_kill             (u_store_op.kill_q),
    .st_ended            ({u_store_op.ended_q[1], u_store_op.ended_q[0]}),
    .rd_data_take        (rd_data_take),
    .rd_data_tag         (load_agen_burst.tag),
    .ld_open             (u_load_op.open_q),
    .st_open             (u_store_op.open_q),
    .st_bresp            (u_store_op.bresp_q),
    .st_orphan           (u_store_op.orphan_q),
    .cp_dma_ctl_valid    (cp_dma_ctl_valid),
    .dma_cp_ctl_ready    (dma_cp_ctl_ready),
    .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid),
    .dma_tt_req_valid    (dma_tt_req_valid),
    .tt_dma_req_ready    (tt_dma_req_ready),
    .dma_tt_req          (dma_tt_req),
    .tt_dma_rsp_valid    (tt_dma_rsp_valid),
    .dma_spad_r_req_valid(dma_spad_r_req_valid),
    .spad_dma_r_req_ready(spad_dma_r_req_ready),
    .dma_spad_r_req      (dma_spad_r_req),
    .spad_dma_r_rsp_valid(spad_dma_r_rsp_valid),
    .dma_spad_w_req_valid(dma_spad_w_req_valid),
    .spad_dma_w_req_ready(spad_dma_w_req_ready),
    .dma_spad_w_req      (dma_spad_w_req),
    .dma_cp_wr_pending   (dma_cp_wr_pending),
    .wr_class_count      (wr_class_count),
    .dma_cp_ld_beat      (dma_cp_ld_beat),
    .dma_cp_st_beat      (dma_cp_st_beat),
    .dma_cp_data_burst   (dma_cp_data_burst),
    .line_in_ready       (u_wr.line_in_ready),
    .wr_data_issue       (wr_data_issue),
    .wr_data_issue_tag   (u_wr.pend.burst.tag),
    .wr_state            (wr_state)
);

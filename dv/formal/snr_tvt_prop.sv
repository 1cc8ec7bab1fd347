// Formal wrapper for snr_tvt with a reference of two watched entries.
module snr_tvt_prop
  import snr_pkg::*;
#(
    localparam int unsigned END_W = AXI_AW + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         prog_valid,
    input tt_prog_t                     prog,
    input logic     [1:0][  AXI_AW-1:0] ring_base,
    input logic     [1:0][  AXI_AW-1:0] ring_bytes,
    input logic                         pin,
    input logic                         commit,
    input logic                         discard,
    input logic                         req_valid,
    input tt_req_t                      req,
    input logic     [1:0][TT_IDX_W-1:0] watch        // two entries, held for the whole run
);

  localparam logic [END_W-1:0] ADDR_SPACE = END_W'(1) << AXI_AW;

  // RESPONSE BOUNDS
  // A scan compares four entries a cycle and takes three more to drain. A
  // command can wait for a scan that was accepted in its own cycle.
  localparam int unsigned SCAN_CYCLES = TT_ENTRIES / 4 + 3;
  localparam int unsigned REQ_BOUND = SCAN_CYCLES + 1;
  localparam int unsigned PROG_BOUND = 2 * SCAN_CYCLES + 4;

  logic                             prog_done;
  tt_prog_status_e                  prog_status;
  logic            [    AXI_AW-1:0] ring_base_array [2];
  logic            [    AXI_AW-1:0] ring_bytes_array[2];
  logic            [TT_ENTRIES-1:0] committed;
  logic            [TT_ENTRIES-1:0] dirty;
  logic                             req_ready;
  logic                             rsp_valid;
  tt_rsp_t                          rsp;

  assign ring_base_array[0]  = ring_base[0];
  assign ring_base_array[1]  = ring_base[1];
  assign ring_bytes_array[0] = ring_bytes[0];
  assign ring_bytes_array[1] = ring_bytes[1];

  snr_tvt u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cp_tt_prog_valid (prog_valid),
      .cp_tt_prog       (prog),
      .tt_cp_prog_done  (prog_done),
      .tt_cp_prog_status(prog_status),
      .cp_tt_ring_base  (ring_base_array),
      .cp_tt_ring_bytes (ring_bytes_array),
      .cp_tt_pin        (pin),
      .cp_tt_commit     (commit),
      .cp_tt_discard    (discard),
      .tt_cp_committed  (committed),
      .tt_cp_dirty      (dirty),
      .dma_tt_req_valid (req_valid),
      .tt_dma_req_ready (req_ready),
      .dma_tt_req       (req),
      .tt_dma_rsp_valid (rsp_valid),
      .tt_dma_rsp       (rsp)
  );

  // REGION ARITHMETIC
  function automatic logic overlap(input logic [END_W-1:0] lo_a, input logic [END_W-1:0] hi_a,
                                   input logic [END_W-1:0] lo_b, input logic [END_W-1:0] hi_b);
    return (lo_a < hi_b) && (lo_b < hi_a);
  endfunction

  function automatic logic [END_W-1:0] region_end(input logic [AXI_AW-1:0] base,
                                                  input logic [AXI_AW-1:0] size);
    return END_W'(base) + END_W'(size);
  endfunction

  function automatic logic prog_bad(input tt_prog_t p);
    logic             versioned;
    logic [END_W-1:0] end0;
    logic [END_W-1:0] end1;
    versioned = (p.kind == TT_KIND_VERSIONED);
    end0 = region_end(p.base0, p.size);
    end1 = region_end(p.base1, p.size);
    return (p.kind == tt_kind_e'(2'd3)) ||
        ((p.kind != TT_KIND_INVALID) &&
         ((p.base0[5:0] != '0) || (p.size == '0) || (p.size[5:0] != '0) ||
          (end0 > ADDR_SPACE) || (versioned && ((p.base1[5:0] != '0) || (end1 > ADDR_SPACE)))));
  endfunction

  // ENVIRONMENT
  // The command processor sends one command at a time and keeps the ring
  // registers still while it is open. It never commits, discards or pins
  // while a request of the class concerned waits for its response.
  logic     started_q = 1'b0;
  logic     prog_open_q;
  tt_prog_t prog_seen_q;
  logic     req_open_q;
  tt_req_t  req_seen_q;
  logic     req_waiting;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign req_waiting = req_open_q && !rsp_valid;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (prog_open_q) assume (!prog_valid);
    if (req_waiting && (req_seen_q.cls == CLS_TRAIN)) assume (!commit && !discard);
    if (req_waiting && (req_seen_q.cls == CLS_INFER)) assume (!pin);
    assume (watch[0] != watch[1]);
  end

  logic [1:0][TT_IDX_W-1:0] watch_q;
  logic [1:0][  AXI_AW-1:0] ring_base_q;
  logic [1:0][  AXI_AW-1:0] ring_bytes_q;

  always_ff @(posedge clk) begin
    watch_q      <= watch;
    ring_base_q  <= ring_base;
    ring_bytes_q <= ring_bytes;
  end

  always_comb begin
    if (started_q) begin
      assume (watch == watch_q);
      if (prog_open_q) begin
        assume (ring_base == ring_base_q);
        assume (ring_bytes == ring_bytes_q);
      end
    end
  end

  // OPEN COMMAND AND REQUEST
  logic [$clog2(PROG_BOUND+1)-1:0] prog_age_q;
  logic [ $clog2(REQ_BOUND+1)-1:0] req_age_q;
  logic                            prog_ok;

  assign prog_ok = prog_done && (prog_status == TT_PROG_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_open_q <= 1'b0;
      prog_age_q  <= '0;
      req_open_q  <= 1'b0;
      req_age_q   <= '0;
    end else begin
      if (prog_valid) begin
        prog_open_q <= 1'b1;
        prog_age_q  <= '0;
      end else if (prog_done) begin
        prog_open_q <= 1'b0;
      end else if (prog_open_q) begin
        prog_age_q <= prog_age_q + 1'b1;
      end
      if (req_valid && req_ready) begin
        req_open_q <= 1'b1;
        req_age_q  <= '0;
      end else if (rsp_valid) begin
        req_open_q <= 1'b0;
      end else if (req_open_q) begin
        req_age_q <= req_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prog_valid) prog_seen_q <= prog;
    if (req_valid && req_ready) req_seen_q <= req;
  end

  // WATCHED ENTRIES
  // The reference takes a command's values in the cycle its result is
  // reported, which is the first cycle the table shows them.
  tt_kind_e [1:0]             ref_kind_q;
  logic     [1:0][AXI_AW-1:0] ref_base0_q;
  logic     [1:0][AXI_AW-1:0] ref_base1_q;
  logic     [1:0][      31:0] ref_size_q;
  logic     [1:0]             pin_known_q;
  logic     [1:0]             pin_ref_q;
  tt_kind_e [1:0]             ref_kind;
  logic     [1:0][AXI_AW-1:0] ref_base0;
  logic     [1:0][AXI_AW-1:0] ref_base1;
  logic     [1:0][      31:0] ref_size;
  logic     [1:0]             pin_known;  // pinned since the entry was last programmed
  logic     [1:0]             prog_here;

  for (genvar w = 0; w < 2; w++) begin : g_ref
    assign prog_here[w] = prog_ok && (prog_seen_q.index == watch[w]);
    assign ref_kind[w]  = prog_here[w] ? prog_seen_q.kind : ref_kind_q[w];
    assign ref_base0[w] = prog_here[w] ? prog_seen_q.base0 : ref_base0_q[w];
    assign ref_base1[w] = prog_here[w] ? prog_seen_q.base1 : ref_base1_q[w];
    assign ref_size[w]  = prog_here[w] ? prog_seen_q.size : ref_size_q[w];
    assign pin_known[w] = !prog_here[w] && pin_known_q[w];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_kind_q[w]  <= TT_KIND_INVALID;
        pin_known_q[w] <= 1'b0;
      end else begin
        ref_kind_q[w]  <= ref_kind[w];
        pin_known_q[w] <= pin || pin_known[w];
      end
    end

    always_ff @(posedge clk) begin
      ref_base0_q[w] <= ref_base0[w];
      ref_base1_q[w] <= ref_base1[w];
      ref_size_q[w]  <= ref_size[w];
      if (pin) pin_ref_q[w] <= committed[watch[w]];
    end
  end

  // PROGRAMMING
  logic                        prog_versioned;
  logic [END_W-1:0]            prog_lo0;
  logic [END_W-1:0]            prog_hi0;
  logic [END_W-1:0]            prog_lo1;
  logic [END_W-1:0]            prog_hi1;
  logic [      1:0][END_W-1:0] ring_lo;
  logic [      1:0][END_W-1:0] ring_hi;

  assign prog_versioned = (prog_seen_q.kind == TT_KIND_VERSIONED);
  assign prog_lo0 = END_W'(prog_seen_q.base0);
  assign prog_hi0 = region_end(prog_seen_q.base0, prog_seen_q.size);
  assign prog_lo1 = END_W'(prog_seen_q.base1);
  assign prog_hi1 = region_end(prog_seen_q.base1, prog_seen_q.size);

  for (genvar r = 0; r < 2; r++) begin : g_ring
    assign ring_lo[r] = END_W'(ring_base[r]);
    assign ring_hi[r] = region_end(ring_base[r], ring_bytes[r]);
  end

  always_comb begin
    if (rst_n) begin
      assert (!prog_done || prog_open_q);
      assert (!prog_open_q || (prog_age_q < PROG_BOUND));
      if (prog_done) begin
        assert (prog_status != TT_PROG_BUSY);
        assert ((prog_status == TT_PROG_BAD) == prog_bad(prog_seen_q));
        if (prog_seen_q.kind == TT_KIND_INVALID) assert (prog_status == TT_PROG_OK);
      end
      if (prog_ok && (prog_seen_q.kind != TT_KIND_INVALID)) begin
        for (int r = 0; r < 2; r++) begin
          if (ring_bytes[r] != '0) begin
            assert (!overlap(prog_lo0, prog_hi0, ring_lo[r], ring_hi[r]));
            if (prog_versioned) assert (!overlap(prog_lo1, prog_hi1, ring_lo[r], ring_hi[r]));
          end
        end
      end
    end
  end

  // NO TWO VALID ENTRIES OVERLAP
  logic [1:0][END_W-1:0] lo0;
  logic [1:0][END_W-1:0] hi0;
  logic [1:0][END_W-1:0] lo1;
  logic [1:0][END_W-1:0] hi1;
  logic [1:0]            valid;
  logic [1:0]            versioned;

  for (genvar w = 0; w < 2; w++) begin : g_region
    assign lo0[w]       = END_W'(ref_base0[w]);
    assign hi0[w]       = region_end(ref_base0[w], ref_size[w]);
    assign lo1[w]       = END_W'(ref_base1[w]);
    assign hi1[w]       = region_end(ref_base1[w], ref_size[w]);
    assign valid[w]     = (ref_kind[w] != TT_KIND_INVALID);
    assign versioned[w] = (ref_kind[w] == TT_KIND_VERSIONED);

    always_comb begin
      if (rst_n) begin
        assert (ref_kind[w] != tt_kind_e'(2'd3));
        if (versioned[w]) assert (!overlap(lo0[w], hi0[w], lo1[w], hi1[w]));
        if (!versioned[w]) assert (!dirty[watch[w]]);
      end
    end
  end

  always_comb begin
    if (rst_n && valid[0] && valid[1]) begin
      assert (!overlap(lo0[0], hi0[0], lo0[1], hi0[1]));
      if (versioned[0]) assert (!overlap(lo1[0], hi1[0], lo0[1], hi0[1]));
      if (versioned[1]) assert (!overlap(lo0[0], hi0[0], lo1[1], hi1[1]));
      if (versioned[0] && versioned[1]) assert (!overlap(lo1[0], hi1[0], lo1[1], hi1[1]));
    end
  end

  // VERSION BITS
  logic [TT_ENTRIES-1:0] committed_prev_q;
  logic [TT_ENTRIES-1:0] dirty_prev_q;
  logic                  commit_prev_q;
  logic                  discard_prev_q;
  logic                  live_q;
  logic [TT_ENTRIES-1:0] prog_mask;
  logic [TT_ENTRIES-1:0] write_mask;
  logic [TT_ENTRIES-1:0] flipped;
  logic                  train_write_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    committed_prev_q <= committed;
    dirty_prev_q     <= dirty;
    commit_prev_q    <= commit;
    discard_prev_q   <= discard;
  end

  assign train_write_ok = rsp_valid && !req_seen_q.absolute && (req_seen_q.cls == CLS_TRAIN) &&
      req_seen_q.write && (rsp.err == ERR_NONE);
  assign prog_mask = prog_ok ? (TT_ENTRIES'(1) << prog_seen_q.index) : '0;
  assign write_mask = train_write_ok ? (TT_ENTRIES'(1) << req_seen_q.entry) : '0;
  assign flipped = (committed ^ committed_prev_q) & ~prog_mask;

  always_comb begin
    if (rst_n) begin
      if (!live_q) begin
        assert (committed == '0 && dirty == '0);
      end else begin
        // committed bits move only in a commit cycle and only for dirty entries
        assert (flipped == (commit_prev_q ? (dirty_prev_q & ~prog_mask) : '0));
        // after a commit or a discard no entry is dirty
        if (commit_prev_q || discard_prev_q) assert (dirty == '0);
        // an entry turns dirty only through a training write resolved to it
        assert ((dirty & ~dirty_prev_q & ~write_mask) == '0);
      end
      assert ((committed & prog_mask) == '0);
      assert ((dirty & prog_mask) == '0);
    end
  end

  // RESOLUTION OF THE FIRST WATCHED ENTRY
  logic              rsp_watched;
  logic [ END_W-1:0] req_end;
  err_e              expect_err;
  logic              want_region1;
  logic [AXI_AW-1:0] expect_addr;
  logic [AXI_AW-1:0] committed_base;

  assign rsp_watched = rsp_valid && !req_seen_q.absolute && (req_seen_q.entry == watch[0]);
  assign req_end = END_W'(req_seen_q.offset) + END_W'(req_seen_q.length);
  assign committed_base = committed[watch[0]] ? ref_base1[0] : ref_base0[0];

  always_comb begin
    if (!valid[0]) begin
      expect_err = ERR_ENTRY;
    end else if (versioned[0] && (req_seen_q.cls == CLS_INFER) && req_seen_q.write) begin
      expect_err = ERR_VER_WRITE;
    end else if (req_end > END_W'(ref_size[0])) begin
      expect_err = ERR_BOUNDS;
    end else begin
      expect_err = ERR_NONE;
    end
    if (req_seen_q.cls == CLS_INFER) begin
      want_region1 = pin_ref_q[0];
    end else begin
      want_region1 = committed[watch[0]] ^ req_seen_q.write;
    end
    expect_addr = (versioned[0] && want_region1) ? ref_base1[0] : ref_base0[0];
  end

  always_comb begin
    if (rst_n) begin
      assert (!rsp_valid || req_open_q);
      assert (!req_open_q || (req_age_q < REQ_BOUND));
      if (rsp_watched) begin
        assert (rsp.err == expect_err);
        if (expect_err == ERR_NONE) begin
          if ((req_seen_q.cls == CLS_TRAIN) || pin_known[0]) assert (rsp.addr == expect_addr);
          if (versioned[0] && (req_seen_q.cls == CLS_TRAIN) && req_seen_q.write) begin
            assert (rsp.addr != committed_base);
            assert (dirty[watch[0]]);
          end
        end
      end
      // absolute accesses carry no base, and a read that reaches a versioned
      // region of the watched entry is refused
      if (rsp_valid && req_seen_q.absolute) begin
        assert (rsp.addr == '0);
        if (req_seen_q.write) begin
          assert (rsp.err == ERR_BAD_OP);
        end else if (versioned[0] && (overlap(
                END_W'(req_seen_q.offset), req_end, lo0[0], hi0[0]
            ) || overlap(
                END_W'(req_seen_q.offset), req_end, lo1[0], hi1[0]
            ))) begin
          assert (rsp.err == ERR_ABS_READ);
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the reference to the table's own registers and the scan
  // pipeline to its position, so that induction closes in a few steps. They
  // are proved like every other assertion. State codes follow the table's
  // state enum: 0 idle, 1 and 2 the command checks, 3 scan, 4 lookup, 5
  // resolve.
  localparam int unsigned LANES = 4;
  localparam int unsigned GROUPS = TT_ENTRIES / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  logic [2:0] state;
  logic       prog_scan;
  logic       in_scan;

  assign state     = 3'(u_dut.state_q);
  assign prog_scan = (state == 3'd3) && u_dut.scan_prog_q;
  assign in_scan   = (state == 3'd3);

  always_comb begin
    if (rst_n) begin
      // bookkeeping of the open command and request
      assert (prog_open_q == (u_dut.prog_pending_q || prog_done));
      if (u_dut.prog_pending_q) assert (u_dut.prog_q == prog_seen_q);
      if ((state == 3'd1) || (state == 3'd2) || prog_scan) assert (u_dut.prog_pending_q);
      assert (req_open_q == ((state == 3'd4) || (state == 3'd5) || (in_scan && !prog_scan) ||
                             rsp_valid));
      if (req_open_q) assert (u_dut.req_q == req_seen_q);
      if (state == 3'd4) assert (!req_seen_q.absolute);
      if (in_scan && !prog_scan) assert (req_seen_q.absolute && !req_seen_q.write);
      if ((state == 3'd5) && req_seen_q.absolute) assert (req_seen_q.write);
      assert (state <= 3'd5);

      // the lookup stage holds the entry it read
      if ((state == 3'd5) && !req_seen_q.absolute) begin
        assert (u_dut.look_kind_q == u_dut.kind_q[req_seen_q.entry]);
        assert (u_dut.look_base0_q == u_dut.base0_q[req_seen_q.entry]);
        assert (u_dut.look_base1_q == u_dut.base1_q[req_seen_q.entry]);
        assert (u_dut.look_size_q == u_dut.size_q[req_seen_q.entry]);
        assert (u_dut.look_end_q == req_end);
        if (req_seen_q.cls == CLS_TRAIN) begin
          assert (u_dut.look_committed_q == u_dut.committed_q[req_seen_q.entry]);
        end else begin
          assert (u_dut.look_pin_q == u_dut.pin_q[req_seen_q.entry]);
        end
      end

      // the probes hold the command or the request being checked
      if ((state == 3'd2) || prog_scan) begin
        assert (u_dut.probe_lo_q[0] == prog_lo0);
        assert (u_dut.probe_hi_q[0] == prog_hi0);
        assert (u_dut.probe_lo_q[1] == prog_lo1);
        assert (u_dut.probe_hi_q[1] == prog_hi1);
        assert (u_dut.probe_en_q == {prog_versioned, 1'b1});
        for (int r = 0; r < 2; r++) begin
          assert (u_dut.ring_lo_q[r] == ring_lo[r]);
          assert (u_dut.ring_hi_q[r] == ring_hi[r]);
          assert (u_dut.ring_en_q[r] == (ring_bytes[r] != '0));
        end
        assert (u_dut.bad_q == ((prog_seen_q.kind == tt_kind_e'(2'd3)) ||
                                ((prog_seen_q.kind != TT_KIND_INVALID) &&
                                 ((prog_seen_q.base0[5:0] != '0) || (prog_seen_q.size == '0) ||
                                  (prog_seen_q.size[5:0] != '0) ||
                                  (prog_versioned && (prog_seen_q.base1[5:0] != '0))))));
      end
      if (prog_scan) begin
        assert (!u_dut.prog_short);
        assert (u_dut.overlap_q == u_dut.range_overlap);
      end
      if (in_scan && !prog_scan) begin
        assert (u_dut.probe_lo_q[0] == END_W'(req_seen_q.offset));
        assert (u_dut.probe_hi_q[0] == req_end);
        assert (u_dut.probe_en_q == 2'b01);
      end
    end
  end

  // scan position
  logic               scan_run;
  logic [GROUP_W-1:0] scan_group;
  logic               s1_valid;
  logic               s1_last;
  logic               s2_valid;
  logic               s2_last;
  logic               scan_done;

  assign scan_run   = u_dut.u_scan.run_q;
  assign scan_group = u_dut.u_scan.group_q;
  assign s1_valid   = u_dut.u_scan.s1_valid_q;
  assign s1_last    = u_dut.u_scan.s1_last_q;
  assign s2_valid   = u_dut.u_scan.s2_valid_q;
  assign s2_last    = u_dut.u_scan.s2_last_q;
  assign scan_done  = u_dut.u_scan.done;

  logic [GROUP_W+1:0] scan_left;  // cycles to the scan's done flag

  always_comb begin
    if (scan_run) begin
      scan_left = (GROUP_W + 2)'(GROUPS + 2) - (GROUP_W + 2)'(scan_group);
    end else if (s1_valid) begin
      scan_left = (GROUP_W + 2)'(2);
    end else if (s2_valid) begin
      scan_left = (GROUP_W + 2)'(1);
    end else begin
      scan_left = '0;
    end
  end

  // the ages count against the response bounds
  always_comb begin
    if (rst_n) begin
      if (in_scan && !prog_scan) assert (32'(req_age_q) + 32'(scan_left) == SCAN_CYCLES - 1);
      if (state == 3'd4) assert (req_age_q == '0);
      if (state == 3'd5) assert (req_age_q <= 1);
      if (rsp_valid) assert (32'(req_age_q) <= SCAN_CYCLES);
      if (u_dut.prog_pending_q) begin
        if (state == 3'd0) assert (32'(prog_age_q) <= SCAN_CYCLES);
        if ((state >= 3'd4) || (in_scan && !prog_scan)) assert (prog_age_q <= req_age_q);
        if (state == 3'd1) assert (32'(prog_age_q) <= SCAN_CYCLES + 1);
        if (state == 3'd2) assert (32'(prog_age_q) <= SCAN_CYCLES + 2);
        if (prog_scan) assert (32'(prog_age_q) + 32'(scan_left) <= 2 * SCAN_CYCLES + 2);
      end
      if (prog_done) assert (32'(prog_age_q) <= 2 * SCAN_CYCLES + 3);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!in_scan) begin
        assert (!scan_run && !s1_valid && !s2_valid && !scan_done);
      end else if (scan_run) begin
        assert (!s1_last && !s2_last && !scan_done);
        assert (s1_valid == (scan_group != '0));
        assert (s2_valid == (scan_group > GROUP_W'(1)));
      end else begin
        assert ((s1_valid && s1_last && s2_valid && !s2_last && !scan_done) ||
                (!s1_valid && s2_valid && s2_last && !scan_done) ||
                (!s1_valid && !s2_valid && scan_done));
      end
    end
  end

  // what the scan has seen of the watched entries
  for (genvar w = 0; w < 2; w++) begin : g_scan_watch
    logic [GROUP_W-1:0] group;
    logic [        1:0] lane;
    logic               folded;  // compared, and any hit is in the hit flag
    logic               in_s1;
    logic               in_s2;
    logic               use0;
    logic               use1;
    logic               overlaps;

    assign group = watch[w][TT_IDX_W-1:2];
    assign lane  = watch[w][1:0];

    always_comb begin
      if (scan_run) begin
        folded = (32'(group) + 3) <= 32'(scan_group);
        in_s1  = s1_valid && (group == scan_group - 1'b1);
        in_s2  = s2_valid && (group == scan_group - 2'd2);
      end else if (s1_valid) begin
        folded = (32'(group) + 3) <= GROUPS;
        in_s1  = (32'(group) == GROUPS - 1);
        in_s2  = (32'(group) == GROUPS - 2);
      end else if (s2_valid) begin
        folded = (32'(group) + 2) <= GROUPS;
        in_s1  = 1'b0;
        in_s2  = (32'(group) == GROUPS - 1);
      end else begin
        folded = 1'b1;
        in_s1  = 1'b0;
        in_s2  = 1'b0;
      end
      use0 = (versioned[w] || (prog_scan && valid[w])) &&
             !(prog_scan && (watch[w] == prog_seen_q.index));
      use1 = versioned[w] && !(prog_scan && (watch[w] == prog_seen_q.index));
      overlaps = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (u_dut.probe_en_q[p]) begin
          if (use0 && overlap(u_dut.probe_lo_q[p], u_dut.probe_hi_q[p], lo0[w], hi0[w])) begin
            overlaps = 1'b1;
          end
          if (use1 && overlap(u_dut.probe_lo_q[p], u_dut.probe_hi_q[p], lo1[w], hi1[w])) begin
            overlaps = 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (u_dut.kind_q[watch[w]] == ref_kind[w]);
        if (valid[w]) begin
          assert ((ref_base0[w][5:0] == '0) && (ref_size[w][5:0] == '0));
          assert ((ref_size[w] != '0) && (hi0[w] <= ADDR_SPACE));
          assert (u_dut.base0_q[watch[w]] == ref_base0[w][AXI_AW-1:6]);
          assert (u_dut.size_q[watch[w]] == ref_size[w][31:6]);
        end
        if (versioned[w]) begin
          assert ((ref_base1[w][5:0] == '0) && (hi1[w] <= ADDR_SPACE));
          assert (u_dut.base1_q[watch[w]] == ref_base1[w][AXI_AW-1:6]);
        end
        if (pin_known[w]) assert (u_dut.pin_q[watch[w]] == pin_ref_q[w]);
        if (in_scan && folded && overlaps) assert (u_dut.u_scan.hit);
        if (in_scan && in_s1) begin
          assert (u_dut.u_scan.s1_use0_q[lane] == use0);
          assert (u_dut.u_scan.s1_use1_q[lane] == use1);
          assert (u_dut.u_scan.s1_base0_q[lane] == u_dut.base0_q[watch[w]]);
          assert (u_dut.u_scan.s1_base1_q[lane] == u_dut.base1_q[watch[w]]);
          assert (u_dut.u_scan.s1_size_q[lane] == u_dut.size_q[watch[w]]);
        end
        if (in_scan && in_s2) begin
          assert (u_dut.u_scan.s2_use0_q[lane] == use0);
          assert (u_dut.u_scan.s2_use1_q[lane] == use1);
          if (use0) begin
            assert (u_dut.u_scan.s2_lo0_q[lane] == lo0[w]);
            assert (u_dut.u_scan.s2_hi0_q[lane] == hi0[w]);
          end
          if (use1) begin
            assert (u_dut.u_scan.s2_lo1_q[lane] == lo1[w]);
            assert (u_dut.u_scan.s2_hi1_q[lane] == hi1[w]);
          end
        end
      end
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (prog_done && prog_status == TT_PROG_OVERLAP && valid[0]);
      cover (valid[0] && valid[1] && versioned[0]);
      cover (rsp_watched && versioned[0] && req_seen_q.cls == CLS_INFER && pin_known[0] &&
             pin_ref_q[0] != committed[watch[0]] && rsp.err == ERR_NONE);
      cover (commit_prev_q && flipped != '0);
    end
  end

endmodule

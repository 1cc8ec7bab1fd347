// Tensor version table: region pairs, committed and dirty bits, the inference pin and resolution.
module snr_tvt
  import snr_pkg::*;
#(
    parameter int unsigned ENTRIES = TT_ENTRIES,  // fewer only for reduced layout runs
    localparam int unsigned IDX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // PROGRAMMING
    input  logic                         cp_tt_prog_valid,
    input  tt_prog_t                     cp_tt_prog,
    output logic                         tt_cp_prog_done,
    output tt_prog_status_e              tt_cp_prog_status,
    input  logic            [AXI_AW-1:0] cp_tt_ring_base  [2],
    input  logic            [AXI_AW-1:0] cp_tt_ring_bytes [2],

    // VERSIONS
    input  logic               cp_tt_pin,
    input  logic               cp_tt_commit,
    input  logic               cp_tt_discard,
    output logic [ENTRIES-1:0] tt_cp_committed,
    output logic [ENTRIES-1:0] tt_cp_dirty,

    // RESOLUTION
    input  logic    dma_tt_req_valid,
    output logic    tt_dma_req_ready,
    input  tt_req_t dma_tt_req,
    output logic    tt_dma_rsp_valid,
    output tt_rsp_t tt_dma_rsp
);

  localparam int unsigned GRAIN_W = 6;
  localparam int unsigned BASE_W = AXI_AW - GRAIN_W;
  localparam int unsigned SIZE_W = 32 - GRAIN_W;
  localparam int unsigned END_W = AXI_AW + 1;
  localparam logic [END_W-1:0] ADDR_SPACE = END_W'(1) << AXI_AW;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PROG_CHECK,
    S_PROG_RANGE,
    S_SCAN,
    S_LOOKUP,
    S_RESOLVE
  } state_e;

  state_e                             state_q;

  // ENTRIES
  // Bases and sizes are not reset: every read of them is qualified by the
  // entry kind, which is.
  tt_kind_e [ENTRIES-1:0]             kind_q;
  logic     [ENTRIES-1:0][BASE_W-1:0] base0_q;
  logic     [ENTRIES-1:0][BASE_W-1:0] base1_q;
  logic     [ENTRIES-1:0][SIZE_W-1:0] size_q;
  logic     [ENTRIES-1:0]             committed_q;
  logic     [ENTRIES-1:0]             dirty_q;
  logic     [ENTRIES-1:0]             pin_q;

  // Nothing is taken until the first clock edge after reset.
  logic                               live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // PROGRAMMING REQUEST
  logic     prog_pending_q;
  tt_prog_t prog_q;
  logic     prog_finish;
  logic     prog_apply;
  logic     prog_versioned;

  assign prog_versioned = (prog_q.kind == TT_KIND_VERSIONED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_pending_q <= 1'b0;
    end else if (cp_tt_prog_valid && !prog_pending_q) begin
      prog_pending_q <= 1'b1;
    end else if (prog_finish) begin
      prog_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_tt_prog_valid && !prog_pending_q) begin
      prog_q <= cp_tt_prog;
    end
  end

  // ENTRY RANGE
  // Index fields are sized for the package's TT_ENTRIES. A reduced table
  // refuses a programming request past its last entry and resolves a request
  // for one as an invalid entry, so neither aliases onto a real entry.
  logic                prog_in_range;
  logic                req_in_range;
  logic    [IDX_W-1:0] prog_entry;
  logic    [IDX_W-1:0] req_entry;
  tt_req_t             req_q;

  if (ENTRIES < (1 << TT_IDX_W)) begin : g_reduced
    assign prog_in_range = (prog_q.index < TT_IDX_W'(ENTRIES));
    assign req_in_range  = (req_q.entry < TT_IDX_W'(ENTRIES));
    assign prog_entry    = prog_q.index[IDX_W-1:0];
    assign req_entry     = req_q.entry[IDX_W-1:0];
  end else begin : g_full
    assign prog_in_range = 1'b1;
    assign req_in_range  = 1'b1;
    assign prog_entry    = prog_q.index;
    assign req_entry     = req_q.entry;
  end

  // PROBES
  logic [END_W-1:0] probe_lo_q [2];
  logic [END_W-1:0] probe_hi_q [2];
  logic [      1:0] probe_en_q;
  logic [END_W-1:0] ring_lo_q  [2];
  logic [END_W-1:0] ring_hi_q  [2];
  logic [      1:0] ring_en_q;
  logic             bad_q;
  logic             overlap_q;
  logic             req_accept;

  assign tt_dma_req_ready = live_q && (state_q == S_IDLE) && !prog_pending_q;
  assign req_accept       = dma_tt_req_valid && tt_dma_req_ready;

  always_ff @(posedge clk) begin
    if (state_q == S_PROG_CHECK) begin
      probe_lo_q[0] <= END_W'(prog_q.base0);
      probe_hi_q[0] <= END_W'(prog_q.base0) + END_W'(prog_q.size);
      probe_lo_q[1] <= END_W'(prog_q.base1);
      probe_hi_q[1] <= END_W'(prog_q.base1) + END_W'(prog_q.size);
      probe_en_q    <= {prog_versioned, 1'b1};
      for (int r = 0; r < 2; r++) begin
        ring_lo_q[r] <= END_W'(cp_tt_ring_base[r]);
        ring_hi_q[r] <= END_W'(cp_tt_ring_base[r]) + END_W'(cp_tt_ring_bytes[r]);
        ring_en_q[r] <= (cp_tt_ring_bytes[r] != '0);
      end
      bad_q <= !prog_in_range || (prog_q.kind == tt_kind_e'(2'd3)) ||
               ((prog_q.kind != TT_KIND_INVALID) &&
                ((prog_q.base0[GRAIN_W-1:0] != '0) || (prog_q.size == '0) ||
                 (prog_q.size[GRAIN_W-1:0] != '0) ||
                 (prog_versioned && prog_q.base1[GRAIN_W-1:0] != '0)));
    end else if (req_accept) begin
      probe_lo_q[0] <= END_W'(dma_tt_req.offset);
      probe_hi_q[0] <= END_W'(dma_tt_req.offset) + END_W'(dma_tt_req.length);
      probe_en_q    <= 2'b01;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_q <= dma_tt_req;
    end
  end

  // FIXED RANGES
  // Own regions, the rings and the address space are checked in one cycle
  // ahead of the entry scan.
  logic range_bad;
  logic range_overlap;

  always_comb begin
    range_bad = (probe_hi_q[0] > ADDR_SPACE) || (probe_en_q[1] && probe_hi_q[1] > ADDR_SPACE);
    range_overlap = probe_en_q[1] && (probe_lo_q[0] < probe_hi_q[1]) && (probe_lo_q[1] < probe_hi_q[0]);
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < 2; p++) begin
        if (ring_en_q[r] && probe_en_q[p] && (probe_lo_q[p] < ring_hi_q[r]) &&
            (ring_lo_q[r] < probe_hi_q[p])) begin
          range_overlap = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_PROG_RANGE) begin
      overlap_q <= range_overlap;
    end
  end

  // ENTRY SCAN
  logic scan_start;
  logic scan_prog_q;
  logic scan_busy;
  logic scan_done;
  logic scan_hit;
  logic prog_short;

  assign prog_short = (prog_q.kind == TT_KIND_INVALID) || bad_q || range_bad;
  assign scan_start = ((state_q == S_PROG_RANGE) && !prog_short) ||
                      (req_accept && dma_tt_req.absolute && !dma_tt_req.write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_prog_q <= 1'b0;
    end else if (scan_start) begin
      scan_prog_q <= (state_q == S_PROG_RANGE);
    end
  end

  snr_tvt_scan #(
      .ENTRIES(ENTRIES)
  ) u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (scan_start),
      .versioned_only(!scan_prog_q),
      .skip_en       (scan_prog_q),
      .skip_index    (prog_entry),
      .probe_lo      (probe_lo_q),
      .probe_hi      (probe_hi_q),
      .probe_en      (probe_en_q),
      .entry_kind    (kind_q),
      .entry_base0   (base0_q),
      .entry_base1   (base1_q),
      .entry_size    (size_q),
      .busy          (scan_busy),
      .done          (scan_done),
      .hit           (scan_hit)
  );

  // PROGRAMMING RESULT
  tt_prog_status_e prog_status;
  logic            prog_done_q;
  tt_prog_status_e prog_status_q;

  assign prog_finish = ((state_q == S_PROG_RANGE) && prog_short) ||
                       ((state_q == S_SCAN) && scan_done && scan_prog_q);

  always_comb begin
    if (state_q == S_PROG_RANGE) begin
      prog_status = ((prog_q.kind == TT_KIND_INVALID) && prog_in_range) ? TT_PROG_OK : TT_PROG_BAD;
    end else begin
      prog_status = (overlap_q || scan_hit) ? TT_PROG_OVERLAP : TT_PROG_OK;
    end
  end

  assign prog_apply = prog_finish && (prog_status == TT_PROG_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_done_q   <= 1'b0;
      prog_status_q <= TT_PROG_OK;
    end else begin
      prog_done_q <= prog_finish;
      if (prog_finish) prog_status_q <= prog_status;
    end
  end

  assign tt_cp_prog_done   = prog_done_q;
  assign tt_cp_prog_status = prog_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        kind_q[e] <= TT_KIND_INVALID;
      end
    end else if (prog_apply) begin
      kind_q[prog_entry] <= prog_q.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (prog_apply) begin
      base0_q[prog_entry] <= prog_q.base0[AXI_AW-1:GRAIN_W];
      base1_q[prog_entry] <= prog_q.base1[AXI_AW-1:GRAIN_W];
      size_q[prog_entry]  <= prog_q.size[31:GRAIN_W];
    end
  end

  // LOOKUP
  tt_kind_e              look_kind_q;
  logic     [BASE_W-1:0] look_base0_q;
  logic     [BASE_W-1:0] look_base1_q;
  logic     [SIZE_W-1:0] look_size_q;
  logic                  look_committed_q;
  logic                  look_pin_q;
  logic     [ END_W-1:0] look_end_q;

  always_ff @(posedge clk) begin
    if (state_q == S_LOOKUP) begin
      look_kind_q      <= req_in_range ? kind_q[req_entry] : TT_KIND_INVALID;
      look_base0_q     <= base0_q[req_entry];
      look_base1_q     <= base1_q[req_entry];
      look_size_q      <= size_q[req_entry];
      look_committed_q <= committed_q[req_entry];
      look_pin_q       <= pin_q[req_entry];
      look_end_q       <= END_W'(req_q.offset) + END_W'(req_q.length);
    end
  end

  // RESOLUTION
  logic versioned;
  logic region;
  err_e resolve_err;
  logic respond;
  logic dirty_set;

  assign versioned = (look_kind_q == TT_KIND_VERSIONED);

  always_comb begin
    if (req_q.cls == CLS_TRAIN) begin
      region = versioned && (req_q.write ? !look_committed_q : look_committed_q);
    end else begin
      region = versioned && look_pin_q;
    end
  end

  always_comb begin
    resolve_err = ERR_NONE;
    if (req_q.absolute) begin
      resolve_err = ERR_BAD_OP;
    end else if (look_kind_q != TT_KIND_SCRATCH && !versioned) begin
      resolve_err = ERR_ENTRY;
    end else if (versioned && req_q.cls == CLS_INFER && req_q.write) begin
      resolve_err = ERR_VER_WRITE;
    end else if (look_end_q > END_W'({look_size_q, GRAIN_W'(0)})) begin
      resolve_err = ERR_BOUNDS;
    end
  end

  assign respond = (state_q == S_RESOLVE) || ((state_q == S_SCAN) && scan_done && !scan_prog_q);
  assign dirty_set = (state_q == S_RESOLVE) && (resolve_err == ERR_NONE) && versioned &&
                     (req_q.cls == CLS_TRAIN) && req_q.write;

  logic    rsp_valid_q;
  tt_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= respond;
      if (respond) begin
        if (state_q == S_SCAN) begin
          rsp_q.addr <= '0;
          rsp_q.err  <= scan_hit ? ERR_ABS_READ : ERR_NONE;
        end else begin
          rsp_q.addr <= (resolve_err != ERR_NONE) ? '0 :
                        {region ? look_base1_q : look_base0_q, GRAIN_W'(0)};
          rsp_q.err <= resolve_err;
        end
      end
    end
  end

  assign tt_dma_rsp_valid = rsp_valid_q;
  assign tt_dma_rsp       = rsp_q;

  // VERSION BITS
  // A commit or discard clears a dirty bit set by a resolution in the same
  // cycle. The command processor never lets the two meet.
  logic [ENTRIES-1:0] committed_next;
  logic [ENTRIES-1:0] dirty_next;
  logic [ENTRIES-1:0] pin_next;

  always_comb begin
    committed_next = committed_q;
    dirty_next     = dirty_q;
    pin_next       = pin_q;
    if (dirty_set) dirty_next[req_entry] = 1'b1;
    if (cp_tt_commit) begin
      committed_next = committed_q ^ dirty_q;
      dirty_next     = '0;
    end else if (cp_tt_discard) begin
      dirty_next = '0;
    end
    if (cp_tt_pin) pin_next = committed_q;
    if (prog_apply) begin
      committed_next[prog_entry] = 1'b0;
      dirty_next[prog_entry]     = 1'b0;
      pin_next[prog_entry]       = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
      dirty_q     <= '0;
      pin_q       <= '0;
    end else begin
      committed_q <= committed_next;
      dirty_q     <= dirty_next;
      pin_q       <= pin_next;
    end
  end

  assign tt_cp_committed = committed_q;
  assign tt_cp_dirty     = dirty_q;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (prog_pending_q) begin
            state_q <= S_PROG_CHECK;
          end else if (req_accept) begin
            state_q <= (dma_tt_req.absolute && !dma_tt_req.write) ? S_SCAN :
                       dma_tt_req.absolute ? S_RESOLVE : S_LOOKUP;
          end
        end
        S_PROG_CHECK: state_q <= S_PROG_RANGE;
        S_PROG_RANGE: state_q <= prog_short ? S_IDLE : S_SCAN;
        S_SCAN: if (scan_done) state_q <= S_IDLE;
        S_LOOKUP: state_q <= S_RESOLVE;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  logic unused_scan;
  assign unused_scan = scan_busy;

endmodule

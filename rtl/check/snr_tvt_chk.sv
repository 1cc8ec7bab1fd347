// Assertions for snr_tvt.
module snr_tvt_chk
  import snr_pkg::*;
#(
    parameter  int unsigned ENTRIES = TT_ENTRIES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned BASE_W  = AXI_AW - 6
) (
    input logic    clk,
    input logic    rst_n,
    input logic    cp_tt_prog_valid,
    input logic    tt_cp_prog_done,
    input logic    cp_tt_pin,
    input logic    cp_tt_commit,
    input logic    cp_tt_discard,
    input logic    dma_tt_req_valid,
    input logic    tt_dma_req_ready,
    input tt_req_t dma_tt_req,
    input logic    tt_dma_rsp_valid,
    input tt_rsp_t tt_dma_rsp,

    // TABLE STATE
    input tt_kind_e [ENTRIES-1:0]             kind_q,
    input logic     [ENTRIES-1:0][BASE_W-1:0] base0_q,
    input logic     [ENTRIES-1:0][BASE_W-1:0] base1_q,
    input logic     [ENTRIES-1:0]             committed_q,
    input logic     [ENTRIES-1:0]             dirty_q,
    input logic     [ENTRIES-1:0]             pin_q,
    input logic                               prog_pending_q,
    input logic                               prog_apply,
    input logic                               dirty_set,
    input logic     [  IDX_W-1:0]             prog_index
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // PREVIOUS CYCLE
  logic [ENTRIES-1:0] committed_prev_q;
  logic [ENTRIES-1:0] dirty_prev_q;
  logic               commit_prev_q;
  logic [ENTRIES-1:0] apply_mask_prev_q;
  logic               started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_prev_q  <= '0;
      dirty_prev_q      <= '0;
      commit_prev_q     <= 1'b0;
      apply_mask_prev_q <= '0;
      started_q         <= 1'b0;
    end else begin
      committed_prev_q  <= committed_q;
      dirty_prev_q      <= dirty_q;
      commit_prev_q     <= cp_tt_commit;
      apply_mask_prev_q <= prog_apply ? (ENTRIES'(1) << prog_index) : '0;
      started_q         <= 1'b1;
    end
  end

  // VERSION BITS
  a_commit_discard_apart :
  assert property (!(cp_tt_commit && cp_tt_discard));
  a_pin_commit_apart :
  assert property (!(cp_tt_pin && cp_tt_commit));
  a_no_flip_at_write :
  assert property (dirty_set |-> !cp_tt_commit && !cp_tt_discard);
  a_committed_only_on_commit :
  assert property (started_q && !commit_prev_q |->
                   ((committed_q ^ committed_prev_q) & ~apply_mask_prev_q) == '0);
  a_commit_flips_dirty :
  assert property (started_q && commit_prev_q |->
                   (committed_q & ~apply_mask_prev_q) ==
                   ((committed_prev_q ^ dirty_prev_q) & ~apply_mask_prev_q));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_dirty_versioned :
    assert property (dirty_q[e] |-> kind_q[e] == TT_KIND_VERSIONED);
  end

  // PROGRAMMING
  a_prog_one_at_a_time :
  assert property (cp_tt_prog_valid |-> !prog_pending_q);
  a_prog_done_answers :
  assert property (tt_cp_prog_done |-> $past(prog_pending_q));

  // RESOLUTION
  typedef struct packed {
    logic [TT_IDX_W-1:0] entry;
    job_class_e          cls;
    logic                write;
    logic                absolute;
  } req_seen_t;

  req_seen_t req_q;

  always_ff @(posedge clk) begin
    if (dma_tt_req_valid && tt_dma_req_ready) begin
      req_q.entry    <= dma_tt_req.entry;
      req_q.cls      <= dma_tt_req.cls;
      req_q.write    <= dma_tt_req.write;
      req_q.absolute <= dma_tt_req.absolute;
    end
  end

  logic unused_req;
  assign unused_req = ^{dma_tt_req.offset, dma_tt_req.length};

  logic [ IDX_W-1:0] req_entry;
  logic              resolved;
  logic              versioned;
  logic [AXI_AW-1:0] committed_base;
  logic [AXI_AW-1:0] pinned_base;

  assign req_entry = req_q.entry[IDX_W-1:0];
  assign resolved = tt_dma_rsp_valid && tt_dma_rsp.err == ERR_NONE && !req_q.absolute;
  assign versioned = kind_q[req_entry] == TT_KIND_VERSIONED;
  assign committed_base = {committed_q[req_entry] ? base1_q[req_entry] : base0_q[req_entry], 6'h0};
  assign pinned_base = {pin_q[req_entry] ? base1_q[req_entry] : base0_q[req_entry], 6'h0};

  a_train_write_to_shadow :
  assert property (resolved && versioned && req_q.cls == CLS_TRAIN && req_q.write |->
                   tt_dma_rsp.addr != committed_base && dirty_q[req_entry]);
  a_train_read_committed :
  assert property (resolved && versioned && req_q.cls == CLS_TRAIN && !req_q.write |->
                   tt_dma_rsp.addr == committed_base);
  a_infer_read_pinned :
  assert property (resolved && versioned && req_q.cls == CLS_INFER |->
                   !req_q.write && tt_dma_rsp.addr == pinned_base);
  a_absolute_no_base :
  assert property (tt_dma_rsp_valid && req_q.absolute |-> tt_dma_rsp.addr == '0);

  // COVERAGE
  c_commit_flip :
  cover property (cp_tt_commit && dirty_q != '0);
  c_infer_pinned_old :
  cover property (resolved && versioned && req_q.cls == CLS_INFER &&
                  pin_q[req_entry] != committed_q[req_entry]);

endmodule

bind snr_tvt snr_tvt_chk #(
    .ENTRIES(ENTRIES)
) u_snr_tvt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cp_tt_prog_valid(cp_tt_prog_valid),
    .tt_cp_prog_done (tt_cp_prog_done),
    .cp_tt_pin       (cp_tt_pin),
    .cp_tt_commit    (cp_tt_commit),
    .cp_tt_discard   (cp_tt_discard),
    .dma_tt_req_valid(dma_tt_req_valid),
    .tt_dma_req_ready(tt_dma_req_ready),
    .dma_tt_req      (dma_tt_req),
    .tt_dma_rsp_valid(tt_dma_rsp_valid),
    .tt_dma_rsp      (tt_dma_rsp),
    .kind_q          (kind_q),
    .base0_q         (base0_q),
    .base1_q         (base1_q),
    .committed_q     (committed_q),
    .dirty_q         (dirty_q),
    .pin_q           (pin_q),
    .prog_pending_q  (prog_pending_q),
    .prog_apply      (prog_apply),
    .dirty_set       (dirty_set),
    .prog_index      (prog_entry)
);

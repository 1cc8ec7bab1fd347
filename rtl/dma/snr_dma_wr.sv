// DMA write engine: AW issue, scratchpad line reads, W beats and B tracking per class.
module snr_dma_wr
  import snr_pkg::*;
  import snr_dma_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = 8,  // scratchpad lines read ahead of W
    parameter int unsigned PEND_DEPTH = 4   // store bursts waiting for an AW slot
) (
    input logic clk,
    input logic rst_n,

    // BURST SOURCES
    input  logic                         data_valid,
    output logic                         data_take,
    input  dma_burst_t                   data_burst,
    input  logic       [      ROW_W-1:0] data_row,
    input  logic       [ROW_BYTES_W-1:0] data_offset,
    input  logic                         hold,
    input  logic                         ctl_valid,
    output logic                         ctl_take,
    input  dma_burst_t                   ctl_burst,
    input  logic       [           31:0] status_word,

    // AXI WRITE CHANNELS
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [  AXI_IDW-1:0] m_axi_awid,
    output logic [   AXI_AW-1:0] m_axi_awaddr,
    output logic [          7:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic                 m_axi_awlock,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic [          3:0] m_axi_awqos,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output logic [   AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  logic [  AXI_IDW-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,

    // SCRATCHPAD READ PORT
    output logic                      dma_spad_r_req_valid,
    input  logic                      spad_dma_r_req_ready,
    output spad_req_t                 dma_spad_r_req,
    input  logic                      spad_dma_r_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_dma_r_rsp_data,

    // OP TRACKING
    input  logic          op_begin,
    output dma_wr_state_t state,

    // EVENTS
    output logic                           data_issue,
    output job_class_e                     data_issue_cls,
    output logic                           data_beat,
    output logic                           data_last,
    output logic                           data_tag,
    output logic                           data_resp,
    output logic                           data_resp_tag,
    output logic                           data_resp_err,
    output logic                           ctl_resp,
    output logic                           ctl_resp_err,
    output logic       [              1:0] class_err,
    output logic       [BURST_COUNT_W-1:0] class_count   [2]
);

  localparam int unsigned CREDIT_W = $clog2(LINE_DEPTH + 1);
  localparam logic [QUARTER_W-1:0] LAST_QUARTER = QUARTER_W'(BEATS_PER_LINE - 1);

  // PENDING DATA BURSTS
  // A data burst waits here for an AW slot. Its scratchpad lines are
  // requested when it arrives, so the scratchpad latency stays out of the
  // loop from a B response to the next burst's W beats. Under a stop or an
  // error the first waiting burst that starts a work unit is not sent. It
  // and every burst behind it are dropped with their lines, and the op
  // stops at its start.
  logic                                  lcmd_in_ready;
  logic                                  wcmd_valid;
  logic                                  pend_in_ready;
  logic                                  pend_valid;
  logic                                  pend_pop;
  logic                                  pend_drop;
  logic                                  pend_unit;
  dma_store_t                            pend_in;
  dma_store_t                            pend;
  logic       [$clog2(PEND_DEPTH+1)-1:0] pend_count;
  logic                                  cut_q;
  logic       [               ROW_W-1:0] cut_row_q;
  logic       [         ROW_BYTES_W-1:0] cut_offset_q;
  logic                                  cut;
  logic                                  flush;
  logic                                  line_drop;
  logic                                  line_valid;

  assign pend_in.burst  = data_burst;
  assign pend_in.row    = data_row;
  assign pend_in.offset = data_offset;
  assign data_take      = data_valid && pend_in_ready && lcmd_in_ready && !cut_q;

  snr_fifo #(
      .DEPTH(PEND_DEPTH),
      .T    (dma_store_t)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_take),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop || pend_drop),
      .out_data (pend),
      .count    (pend_count)
  );

  assign pend_unit = (pend.offset[LINE_OFFSET_W-1:0] == '0);
  assign cut       = hold && pend_valid && pend_unit && !cut_q;

  // Lines of the sent bursts are all used once no W command is left, so
  // every line still queued, in flight or to be read then belongs to a
  // dropped burst. Those reads still run, because a presented scratchpad
  // request must be held until granted, and their lines are discarded.
  assign flush     = cut_q && !wcmd_valid;
  assign pend_drop = flush && pend_valid;
  assign line_drop = flush && line_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q        <= 1'b0;
      cut_row_q    <= '0;
      cut_offset_q <= '0;
    end else if (op_begin) begin
      cut_q <= 1'b0;
    end else if (cut) begin
      cut_q        <= 1'b1;
      cut_row_q    <= pend.row;
      cut_offset_q <= pend.offset;
    end
  end

  // ADDRESS
  logic                    tag_in_ready;
  logic                    wcmd_in_ready;
  logic                    aw_free;
  logic                    aw_valid_q;
  logic       [AXI_AW-1:0] aw_addr_q;
  logic       [ LEN_W-1:0] aw_len_q;
  logic                    issue;
  dma_burst_t              chosen;

  // The status write goes ahead of data bursts. The tag and W command
  // queues are pushed when a burst enters the AW register, so W never waits
  // for AWREADY.
  assign aw_free        = (!aw_valid_q || m_axi_awready) && tag_in_ready && wcmd_in_ready;
  assign ctl_take       = aw_free && ctl_valid;
  assign pend_pop       = aw_free && !ctl_valid && pend_valid && !cut_q && !(hold && pend_unit);
  assign issue          = ctl_take || pend_pop;
  assign chosen         = ctl_valid ? ctl_burst : pend.burst;
  assign data_issue     = pend_pop;
  assign data_issue_cls = pend.burst.cls;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (!aw_valid_q || m_axi_awready) begin
      aw_valid_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      aw_len_q  <= '0;
    end else if (issue) begin
      aw_addr_q <= chosen.addr;
      aw_len_q  <= chosen.len;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = 8'(aw_len_q);
  assign m_axi_awsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;

  // RESPONSE TAGS
  // One tag per burst from AW issue to B, so the queue depth is the
  // outstanding write limit.
  logic                              tag_valid;
  dma_resp_tag_t                     tag_in;
  dma_resp_tag_t                     tag;
  logic          [BURST_COUNT_W-1:0] tag_count;
  logic                              b_take;
  logic                              b_err;

  assign tag_in.cls = chosen.cls;
  assign tag_in.ctl = ctl_take;
  assign tag_in.tag = chosen.tag;

  snr_fifo #(
      .DEPTH(MAX_BURSTS),
      .T    (dma_resp_tag_t)
  ) u_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(b_take),
      .out_data (tag),
      .count    (tag_count)
  );

  assign m_axi_bready = tag_valid;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_err        = m_axi_bresp[1];

  // PER-CLASS COUNTS
  for (genvar c = 0; c < 2; c++) begin : g_class
    logic                     count_up;
    logic                     count_down;
    logic [BURST_COUNT_W-1:0] count_q;

    assign count_up   = issue && (chosen.cls == job_class_e'(c));
    assign count_down = b_take && (tag.cls == job_class_e'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (count_up != count_down) begin
        count_q <= count_up ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    assign class_count[c] = count_q;
    assign class_err[c]   = b_take && b_err && (tag.cls == job_class_e'(c));
  end

  // RESPONSES
  assign data_resp     = b_take && !tag.ctl;
  assign data_resp_tag = tag.tag;
  assign data_resp_err = data_resp && b_err;
  assign ctl_resp      = b_take && tag.ctl;
  assign ctl_resp_err  = ctl_resp && b_err;

  // LINE READS
  dma_line_cmd_t lcmd_in;
  dma_line_cmd_t lcmd;
  logic lcmd_valid;
  logic lcmd_pop;
  logic [BURST_LINES_W-1:0] lindex_q;
  logic [CREDIT_W-1:0] credit_q;
  logic spad_grant;
  logic line_pop;
  logic [LINE_BITS-1:0] line_data;
  logic line_in_ready;  // always high, the credits reserve the slot
  logic [BURST_COUNT_W-1:0] lcmd_count;
  logic [$clog2(LINE_DEPTH+1)-1:0] line_count;
  logic [BURST_COUNT_W-1:0] wcmd_count;

  assign lcmd_in.line  = data_burst.line;
  assign lcmd_in.lines = data_burst.lines;

  snr_fifo #(
      .DEPTH(MAX_BURSTS),
      .T    (dma_line_cmd_t)
  ) u_lcmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_take),
      .in_ready (lcmd_in_ready),
      .in_data  (lcmd_in),
      .out_valid(lcmd_valid),
      .out_ready(lcmd_pop),
      .out_data (lcmd),
      .count    (lcmd_count)
  );

  // Read data has no backpressure, so a line is requested only with a free
  // slot in the line queue reserved for it.
  always_comb begin
    dma_spad_r_req      = '0;
    dma_spad_r_req.line = lcmd.line + SPAD_LINE_W'(lindex_q);
  end

  assign dma_spad_r_req_valid = lcmd_valid && (credit_q != '0);
  assign spad_grant           = dma_spad_r_req_valid && spad_dma_r_req_ready;
  assign lcmd_pop             = spad_grant && (lindex_q == lcmd.lines);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lindex_q <= '0;
    end else if (spad_grant) begin
      lindex_q <= lcmd_pop ? '0 : lindex_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(LINE_DEPTH);
    end else if (spad_grant != line_pop) begin
      credit_q <= spad_grant ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  snr_fifo #(
      .DEPTH(LINE_DEPTH),
      .T    (logic [LINE_BITS-1:0])
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spad_dma_r_rsp_valid),
      .in_ready (line_in_ready),
      .in_data  (spad_dma_r_rsp_data),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_data),
      .count    (line_count)
  );

  // W BEATS
  dma_track_t                 track;
  dma_track_t                 wcmd;
  logic                       wcmd_pop;
  logic       [    LEN_W-1:0] beat_q;
  logic       [QUARTER_W-1:0] quarter_q;
  logic       [QUARTER_W-1:0] quarter;
  logic                       last;
  logic                       status;
  logic                       w_free;
  logic                       w_load;
  logic       [   AXI_DW-1:0] beat_data;
  logic       [AXI_STRBW-1:0] beat_strb;

  always_comb begin
    track         = '0;
    track.kind    = chosen.kind;
    track.cls     = chosen.cls;
    track.len     = chosen.len;
    track.line    = chosen.line;
    track.quarter = chosen.quarter;
    track.row_end = chosen.row_end;
    track.tail    = chosen.tail;
    track.tag     = chosen.tag;
  end

  snr_fifo #(
      .DEPTH(MAX_BURSTS),
      .T    (dma_track_t)
  ) u_wcmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (wcmd_in_ready),
      .in_data  (track),
      .out_valid(wcmd_valid),
      .out_ready(wcmd_pop),
      .out_data (wcmd),
      .count    (wcmd_count)
  );

  assign quarter = (beat_q == '0) ? wcmd.quarter : quarter_q;
  assign last = (beat_q == wcmd.len);
  assign status = (wcmd.kind == KIND_STATUS);
  assign w_free = !m_axi_wvalid || m_axi_wready;
  assign w_load = w_free && wcmd_valid && (status || line_valid);
  assign wcmd_pop = w_load && last;
  assign line_pop = (w_load && !status && (last || quarter == LAST_QUARTER)) || line_drop;

  always_comb begin
    if (status) begin
      beat_data = {(AXI_DW / 32) {status_word}};
      beat_strb = AXI_STRBW'(4'hF) << {quarter, 2'b00};
    end else begin
      beat_data = line_data[quarter*AXI_DW+:AXI_DW];
      beat_strb = dma_tail_strb(last && wcmd.row_end, wcmd.tail);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q    <= '0;
      quarter_q <= '0;
    end else if (w_load) begin
      beat_q    <= last ? '0 : beat_q + 1'b1;
      quarter_q <= quarter + 1'b1;
    end
  end

  // W OUTPUT REGISTER
  logic w_valid_q;
  logic w_data_kind_q;
  logic w_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wdata   <= '0;
      m_axi_wstrb   <= '0;
      m_axi_wlast   <= 1'b0;
      w_data_kind_q <= 1'b0;
      w_tag_q       <= 1'b0;
    end else if (w_load) begin
      m_axi_wdata   <= beat_data;
      m_axi_wstrb   <= beat_strb;
      m_axi_wlast   <= last;
      w_data_kind_q <= !status;
      w_tag_q       <= wcmd.tag;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign data_beat    = m_axi_wvalid && m_axi_wready && w_data_kind_q;
  assign data_last    = data_beat && m_axi_wlast;
  assign data_tag     = w_tag_q;

  // OP STATE
  always_comb begin
    state         = '0;
    state.settled = !pend_valid && !(cut_q && (lcmd_valid || credit_q != CREDIT_W'(LINE_DEPTH)));
    state.cut     = cut_q;
    state.row     = cut_row_q;
    state.offset  = cut_offset_q;
  end

  logic unused_w;
  assign unused_w = ^{m_axi_bid, m_axi_bresp[0], wcmd.cls, wcmd.line, chosen.lines, lcmd_count,
                     line_count, line_in_ready, wcmd_count, pend_count, tag_count};

endmodule

// DMA control port: descriptor fetch, status write-back and program preload.
module snr_dma_ctl
  import snr_pkg::*;
  import snr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL PORT
    input  logic         cp_dma_ctl_valid,
    output logic         dma_cp_ctl_ready,
    input  dma_ctl_req_t cp_dma_ctl,
    output logic         dma_cp_ctl_rsp_valid,
    output dma_ctl_rsp_t dma_cp_ctl_rsp,

    // BURSTS
    output logic              rd_valid,
    input  logic              rd_take,
    output dma_burst_t        rd_burst,
    output logic              wr_valid,
    input  logic              wr_take,
    output dma_burst_t        wr_burst,
    output logic       [31:0] status_word,

    // ENGINE EVENTS
    input logic                 rd_last,
    input logic                 rd_err,
    input logic                 wr_resp,
    input logic                 wr_resp_err,
    input logic                 spad_w_idle,
    input logic [LINE_BITS-1:0] rd_line
);

  localparam int unsigned LINES_PER_BURST = MAX_BURSTS / BEATS_PER_LINE;
  localparam int unsigned PAGE_LINES_W = PAGE_W - LINE_OFFSET_W + 1;

  logic                           busy_q;
  ctl_kind_e                      kind_q;
  job_class_e                     cls_q;
  logic       [       AXI_AW-1:0] addr_q;
  spad_line_t                     line_q;
  logic       [             15:0] left_q;  // preload lines not yet requested
  logic       [BURST_COUNT_W-1:0] open_q;  // preload bursts not yet returned
  logic                           issued_q;
  logic                           err_q;
  logic       [             31:0] word_q;
  logic                           accept;
  logic                           finish;

  // Nothing is taken until the first clock edge after reset.
  logic                           live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign accept           = cp_dma_ctl_valid && dma_cp_ctl_ready;
  assign dma_cp_ctl_ready = live_q && !busy_q;

  // PRELOAD SPLIT
  // Preload bursts carry whole lines, at most four, and stop at 4 KB.
  logic [PAGE_LINES_W-1:0] page_lines;
  logic [             2:0] burst_lines;

  assign page_lines = PAGE_LINES_W'(((PAGE_W + 1)'(1 << PAGE_W) - {1'b0, addr_q[PAGE_W-1:0]}) >>
                                    LINE_OFFSET_W);

  always_comb begin
    burst_lines = 3'(LINES_PER_BURST);
    if (left_q < 16'(LINES_PER_BURST)) burst_lines = 3'(left_q);
    if (PAGE_LINES_W'(burst_lines) > page_lines) burst_lines = 3'(page_lines);
  end

  // BURSTS
  always_comb begin
    rd_burst         = '0;
    rd_burst.cls     = cls_q;
    rd_burst.line    = line_q;
    rd_burst.row_end = 1'b0;
    if (kind_q == CTL_DESC_FETCH) begin
      rd_burst.kind  = KIND_DESC;
      rd_burst.addr  = addr_q;
      rd_burst.len   = LEN_W'(BEATS_PER_LINE - 1);
      rd_burst.lines = '0;
    end else begin
      rd_burst.kind  = KIND_PRELOAD;
      rd_burst.addr  = addr_q;
      rd_burst.len   = LEN_W'({burst_lines, 2'b00} - 1'b1);
      rd_burst.lines = BURST_LINES_W'(burst_lines - 1'b1);
    end
  end

  always_comb begin
    wr_burst         = '0;
    wr_burst.kind    = KIND_STATUS;
    wr_burst.cls     = cls_q;
    wr_burst.addr    = {addr_q[AXI_AW-1:TAIL_W], TAIL_W'(0)};
    wr_burst.len     = '0;
    wr_burst.quarter = addr_q[TAIL_W-1:2];
  end

  assign rd_valid    = busy_q && ((kind_q == CTL_DESC_FETCH && !issued_q) ||
                                  (kind_q == CTL_PRELOAD && left_q != '0));
  assign wr_valid = busy_q && (kind_q == CTL_STATUS_WRITE) && !issued_q;
  assign status_word = word_q;

  // COMPLETION
  always_comb begin
    finish = 1'b0;
    if (busy_q) begin
      case (kind_q)
        CTL_DESC_FETCH: finish = rd_last;
        CTL_STATUS_WRITE: finish = wr_resp;
        default: finish = (left_q == '0) && (open_q == '0) && spad_w_idle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      issued_q <= 1'b0;
      err_q    <= 1'b0;
      open_q   <= '0;
      left_q   <= '0;
    end else begin
      if (accept) begin
        busy_q   <= 1'b1;
        issued_q <= 1'b0;
        err_q    <= 1'b0;
        open_q   <= '0;
        left_q   <= (cp_dma_ctl.kind == CTL_PRELOAD) ? cp_dma_ctl.lines : '0;
      end else begin
        if (finish) busy_q <= 1'b0;
        if (rd_take || wr_take) issued_q <= 1'b1;
        if (rd_err || wr_resp_err) err_q <= 1'b1;
        if (rd_take && kind_q == CTL_PRELOAD) left_q <= left_q - 16'(burst_lines);
        if ((rd_take && kind_q == CTL_PRELOAD) != rd_last) begin
          open_q <= rd_last ? open_q - 1'b1 : open_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= CTL_DESC_FETCH;
      cls_q  <= CLS_TRAIN;
      addr_q <= '0;
      line_q <= '0;
      word_q <= '0;
    end else if (accept) begin
      kind_q <= cp_dma_ctl.kind;
      cls_q  <= cp_dma_ctl.cls;
      addr_q <= cp_dma_ctl.addr;
      line_q <= cp_dma_ctl.line;
      if (cp_dma_ctl.kind != CTL_STATUS_WRITE) begin
        addr_q[LINE_OFFSET_W-1:0] <= '0;
      end
      word_q <= cp_dma_ctl.data;
    end else if (rd_take && kind_q == CTL_PRELOAD) begin
      addr_q <= addr_q + AXI_AW'({burst_lines, LINE_OFFSET_W'(0)});
      line_q <= line_q + SPAD_LINE_W'(burst_lines);
    end
  end

  // RESPONSE
  logic rsp_valid_q;
  logic rsp_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= finish;
      if (finish) rsp_err_q <= err_q || rd_err || wr_resp_err;
    end
  end

  assign dma_cp_ctl_rsp_valid = rsp_valid_q;
  assign dma_cp_ctl_rsp.data  = rd_line;
  assign dma_cp_ctl_rsp.error = rsp_err_q;

endmodule

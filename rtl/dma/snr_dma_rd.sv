// DMA read engine: AR issue, in-order R tracking and line assembly into the scratchpad.
module snr_dma_rd
  import snr_pkg::*;
  import snr_dma_pkg::*;
#(
    parameter int unsigned SPAD_W_DEPTH = 4  // assembled lines waiting for the scratchpad
) (
    input logic clk,
    input logic rst_n,

    // BURST SOURCES
    input  logic       data_valid,
    output logic       data_take,
    input  dma_burst_t data_burst,
    input  logic       ctl_valid,
    output logic       ctl_take,
    input  dma_burst_t ctl_burst,

    // AXI READ CHANNELS
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    output logic [AXI_IDW-1:0] m_axi_arid,
    output logic [ AXI_AW-1:0] m_axi_araddr,
    output logic [        7:0] m_axi_arlen,
    output logic [        2:0] m_axi_arsize,
    output logic [        1:0] m_axi_arburst,
    output logic               m_axi_arlock,
    output logic [        3:0] m_axi_arcache,
    output logic [        2:0] m_axi_arprot,
    output logic [        3:0] m_axi_arqos,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready,
    input  logic [AXI_IDW-1:0] m_axi_rid,
    input  logic [ AXI_DW-1:0] m_axi_rdata,
    input  logic [        1:0] m_axi_rresp,
    input  logic               m_axi_rlast,

    // SCRATCHPAD WRITE PORT
    output logic      dma_spad_w_req_valid,
    input  logic      spad_dma_w_req_ready,
    output spad_req_t dma_spad_w_req,

    // EVENTS
    output logic                 data_beat,
    output logic                 data_last,
    output logic                 data_err,
    output logic                 data_tag,
    output logic [          1:0] data_line_busy,
    output logic                 ctl_last,
    output logic                 ctl_err,
    output logic [          1:0] class_err,
    output logic [          1:0] class_pending,
    output logic                 ctl_lines_idle,
    output logic [LINE_BITS-1:0] ctl_line
);

  localparam logic [QUARTER_W-1:0] LAST_QUARTER = QUARTER_W'(BEATS_PER_LINE - 1);

  // ADDRESS
  logic                    track_in_ready;
  logic                    ar_free;
  logic                    ar_valid_q;
  logic       [AXI_AW-1:0] ar_addr_q;
  logic       [ LEN_W-1:0] ar_len_q;
  dma_burst_t              chosen;

  // Control bursts go ahead of data bursts.
  assign ar_free   = !ar_valid_q || m_axi_arready;
  assign ctl_take  = ar_free && track_in_ready && ctl_valid;
  assign data_take = ar_free && track_in_ready && !ctl_valid && data_valid;
  assign chosen    = ctl_valid ? ctl_burst : data_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ctl_take || data_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
      ar_len_q  <= '0;
    end else if (ctl_take || data_take) begin
      ar_addr_q <= chosen.addr;
      ar_len_q  <= chosen.len;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = '0;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = 8'(ar_len_q);
  assign m_axi_arsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // BURST TRACKING
  // One entry per burst from AR issue to its last beat, so the queue depth is
  // the outstanding read limit.
  logic                           track_valid;
  logic                           track_pop;
  dma_track_t                     track;
  dma_track_t                     head;
  logic       [BURST_COUNT_W-1:0] track_count;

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
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctl_take || data_take),
      .in_ready (track_in_ready),
      .in_data  (track),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (head),
      .count    (track_count)
  );

  // BEAT POSITION
  logic       [    LEN_W-1:0] beat_q;
  logic       [QUARTER_W-1:0] quarter_q;
  spad_line_t                 line_q;
  logic       [QUARTER_W-1:0] quarter;
  spad_line_t                 line;
  logic                       first;
  logic                       last;
  logic                       row_end_beat;
  logic                       to_spad;
  logic                       emit;
  logic                       spad_in_ready;
  logic                       r_take;
  logic                       resp_err;

  assign first        = (beat_q == '0);
  assign quarter      = first ? head.quarter : quarter_q;
  assign line         = first ? head.line : line_q;
  assign last         = (beat_q == head.len);
  assign row_end_beat = last && head.row_end && (head.kind == KIND_DATA);
  assign to_spad      = (head.kind == KIND_DATA) || (head.kind == KIND_PRELOAD);
  assign emit         = to_spad && ((quarter == LAST_QUARTER) || row_end_beat);
  assign m_axi_rready = track_valid && (!emit || spad_in_ready);
  assign r_take       = m_axi_rvalid && m_axi_rready;
  assign track_pop    = r_take && last;
  assign resp_err     = m_axi_rresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q    <= '0;
      quarter_q <= '0;
      line_q    <= '0;
    end else if (r_take) begin
      beat_q    <= last ? '0 : beat_q + 1'b1;
      quarter_q <= quarter + 1'b1;
      line_q    <= line + SPAD_LINE_W'(quarter == LAST_QUARTER);
    end
  end

  // LINE ASSEMBLY
  // Data lines and control lines keep separate partial buffers, because a
  // control burst can fall between two data bursts that share a line.
  logic [AXI_DW-1:0] data_part_q[BEATS_PER_LINE-1];
  logic [AXI_DW-1:0] ctl_part_q[BEATS_PER_LINE];
  logic [AXI_DW-1:0] beat;
  logic [BEAT_BYTES-1:0] keep;
  logic [LINE_BITS-1:0] line_data;

  assign keep = dma_tail_strb(row_end_beat, head.tail);

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      beat[b*8+:8] = keep[b] ? m_axi_rdata[b*8+:8] : 8'h00;
    end
  end

  always_comb begin
    for (int q = 0; q < BEATS_PER_LINE; q++) begin
      if (QUARTER_W'(q) == quarter) begin
        line_data[q*AXI_DW+:AXI_DW] = beat;
      end else if (QUARTER_W'(q) > quarter) begin
        line_data[q*AXI_DW+:AXI_DW] = '0;
      end else if (head.kind == KIND_DATA) begin
        line_data[q*AXI_DW+:AXI_DW] = data_part_q[q];
      end else begin
        line_data[q*AXI_DW+:AXI_DW] = ctl_part_q[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < BEATS_PER_LINE - 1; q++) begin
      if (r_take && head.kind == KIND_DATA && quarter == QUARTER_W'(q)) begin
        data_part_q[q] <= beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < BEATS_PER_LINE; q++) begin
      if (r_take && head.kind != KIND_DATA && quarter == QUARTER_W'(q)) begin
        ctl_part_q[q] <= m_axi_rdata;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < BEATS_PER_LINE; q++) begin
      ctl_line[q*AXI_DW+:AXI_DW] = ctl_part_q[q];
    end
  end

  // SCRATCHPAD WRITES
  // The class, kind and op record of every queued line ride with it, so
  // lines of one op never hold another op or class pending.
  typedef struct packed {
    job_class_e cls;
    logic       data;
    logic       tag;
    spad_req_t  req;
  } spad_entry_t;

  spad_req_t                                spad_req;
  spad_entry_t                              spad_in;
  spad_entry_t                              spad_out;
  logic        [$clog2(SPAD_W_DEPTH+1)-1:0] spad_count;

  always_comb begin
    spad_req       = '0;
    spad_req.line  = line;
    spad_req.write = 1'b1;
    spad_req.mask  = '1;
    spad_req.data  = line_data;
  end

  assign spad_in = '{
          cls: head.cls,
          data: (head.kind == KIND_DATA),
          tag: head.tag,
          req: spad_req
      };

  snr_fifo #(
      .DEPTH(SPAD_W_DEPTH),
      .T    (spad_entry_t)
  ) u_spad_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_take && emit),
      .in_ready (spad_in_ready),
      .in_data  (spad_in),
      .out_valid(dma_spad_w_req_valid),
      .out_ready(spad_dma_w_req_ready),
      .out_data (spad_out),
      .count    (spad_count)
  );

  assign dma_spad_w_req = spad_out.req;

  localparam int unsigned SPAD_COUNT_W = $clog2(SPAD_W_DEPTH + 1);

  logic spad_pop;

  assign spad_pop = dma_spad_w_req_valid && spad_dma_w_req_ready;

  // LINES PER OWNER
  // Index 0 and 1 count the data lines of each load record, 2 the control lines.
  logic [SPAD_COUNT_W-1:0] owner_count_q[3];

  for (genvar o = 0; o < 3; o++) begin : g_owner
    logic owner_push;
    logic owner_pop;

    if (o < 2) begin : g_data
      assign owner_push = r_take && emit && (head.kind == KIND_DATA) && (head.tag == 1'(o));
      assign owner_pop  = spad_pop && spad_out.data && (spad_out.tag == 1'(o));
    end else begin : g_ctl
      assign owner_push = r_take && emit && (head.kind != KIND_DATA);
      assign owner_pop  = spad_pop && !spad_out.data;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_count_q[o] <= '0;
      end else if (owner_push != owner_pop) begin
        owner_count_q[o] <= owner_push ? owner_count_q[o] + 1'b1 : owner_count_q[o] - 1'b1;
      end
    end
  end

  assign data_line_busy = {owner_count_q[1] != '0, owner_count_q[0] != '0};
  assign ctl_lines_idle = (owner_count_q[2] == '0);

  // EVENTS
  assign data_beat = r_take && (head.kind == KIND_DATA);
  assign data_last = data_beat && last;
  assign data_err = data_beat && resp_err;
  assign data_tag = head.tag;
  assign ctl_last = r_take && last && (head.kind != KIND_DATA);
  assign ctl_err = r_take && resp_err && (head.kind != KIND_DATA);

  for (genvar c = 0; c < 2; c++) begin : g_class
    assign class_err[c] = r_take && resp_err && (head.cls == job_class_e'(c));
  end

  // OUTSTANDING BURSTS PER CLASS
  // A class stays pending until its last burst has returned and every line
  // assembled so far has left for the scratchpad.
  logic [BURST_COUNT_W-1:0] class_count_q[2];

  for (genvar c = 0; c < 2; c++) begin : g_pending
    logic class_issue;
    logic class_done;

    assign class_issue = (ctl_take || data_take) && (chosen.cls == job_class_e'(c));
    assign class_done  = track_pop && (head.cls == job_class_e'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_count_q[c] <= '0;
      end else if (class_issue != class_done) begin
        class_count_q[c] <= class_issue ? class_count_q[c] + 1'b1 : class_count_q[c] - 1'b1;
      end
    end

    logic                    line_push;
    logic                    line_pop;
    logic [SPAD_COUNT_W-1:0] line_count_q;

    assign line_push = r_take && emit && (head.cls == job_class_e'(c));
    assign line_pop  = spad_pop && (spad_out.cls == job_class_e'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_count_q <= '0;
      end else if (line_push != line_pop) begin
        line_count_q <= line_push ? line_count_q + 1'b1 : line_count_q - 1'b1;
      end
    end

    assign class_pending[c] = (class_count_q[c] != '0) || (line_count_q != '0);
  end

  // Responses come back in order on ID 0, so the ID and RLAST carry nothing
  // that the tracking queue does not already hold.
  logic unused_r;
  assign unused_r = ^{m_axi_rid, m_axi_rlast, m_axi_rresp[0], chosen.lines, track_count, spad_count};

endmodule

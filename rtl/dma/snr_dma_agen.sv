// Splits a 2-D move into bursts that never cross 4 KB and end on line boundaries.
module snr_dma_agen
  import snr_pkg::*;
  import snr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // OP SHAPE, STABLE WHILE ACTIVE
    input logic                         op_load,
    input logic                         op_clear,
    input job_class_e                   op_cls,
    input logic                         op_tag,
    input logic       [      ROW_W-1:0] op_rows,
    input logic       [ROW_BYTES_W-1:0] op_row_bytes,
    input logic       [           31:0] op_mem_pitch,
    input logic       [           15:0] op_spad_pitch,

    // START POSITION, SAMPLED WITH op_load
    input logic       [      ROW_W-1:0] start_row,
    input logic       [ROW_BYTES_W-1:0] start_offset,
    input logic       [     AXI_AW-1:0] start_addr,
    input logic       [     AXI_AW-1:0] start_next_addr,
    input spad_line_t                   start_line,
    input spad_line_t                   start_next_line,

    input logic stop,
    input logic halt,

    // BURSTS
    output logic       burst_valid,
    input  logic       burst_take,
    output dma_burst_t burst,

    // POSITION
    output logic                   finished,
    output logic                   stopped,
    output logic [      ROW_W-1:0] pos_row,
    output logic [ROW_BYTES_W-1:0] pos_offset
);

  localparam int unsigned STEP_W = 9;  // up to 256 bytes
  localparam logic [STEP_W-1:0] FULL_STEP = STEP_W'(MAX_BURSTS * BEAT_BYTES);
  localparam logic [STEP_W-1:0] STOP_STEP = STEP_W'(LINE_BYTES);

  logic                           active_q;
  logic       [        ROW_W-1:0] row_q;
  logic       [  ROW_BYTES_W-1:0] offset_q;  // byte of the row, multiple of 16
  logic       [  ROW_BYTES_W-1:0] remain_q;  // bytes left in the row
  logic       [       AXI_AW-1:0] addr_q;
  logic       [       AXI_AW-1:0] next_addr_q;  // start of the next row
  spad_line_t                     line_q;
  spad_line_t                     next_line_q;

  // BURST LENGTH
  // Bursts end at the row end, the 4 KB boundary or a line boundary at most
  // 256 bytes on. A stop shortens the cap to the next line boundary.
  logic       [         PAGE_W:0] page_room;
  logic       [       STEP_W-1:0] cap;
  logic       [       STEP_W-1:0] limit;
  logic                           row_end;
  logic       [       STEP_W-1:0] step;
  logic       [       STEP_W-1:0] step_last;
  logic       [BURST_LINES_W-1:0] span_lines;  // lines touched minus one
  logic       [  BURST_LINES_W:0] span_next;  // lines advanced by the burst
  logic                           at_line;
  logic       [         PAGE_W:0] page_sum;
  logic       [       AXI_AW-1:0] addr_next;

  assign page_room = (PAGE_W + 1)'(1 << PAGE_W) - {1'b0, addr_q[PAGE_W-1:0]};
  assign cap = (stop ? STOP_STEP : FULL_STEP) - STEP_W'(offset_q[LINE_OFFSET_W-1:0]);
  assign limit = ((PAGE_W + 1)'(cap) <= page_room) ? cap : page_room[STEP_W-1:0];
  assign row_end = (ROW_BYTES_W'(limit) >= remain_q);
  assign step = row_end ? remain_q[STEP_W-1:0] : limit;
  assign step_last = step - 1'b1;
  assign span_lines = BURST_LINES_W'((STEP_W'(offset_q[LINE_OFFSET_W-1:0]) + step_last) >>
                                     LINE_OFFSET_W);
  assign span_next  = (BURST_LINES_W + 1)'((STEP_W'(offset_q[LINE_OFFSET_W-1:0]) + step) >>
                                           LINE_OFFSET_W);
  assign at_line = (offset_q[LINE_OFFSET_W-1:0] == '0);

  // A burst never crosses 4 KB, so only the page offset is added and the
  // page number steps when the burst ends exactly on the boundary.
  assign page_sum = {1'b0, addr_q[PAGE_W-1:0]} + (PAGE_W + 1)'(step);
  assign addr_next = {
    page_sum[PAGE_W] ? addr_q[AXI_AW-1:PAGE_W] + 1'b1 : addr_q[AXI_AW-1:PAGE_W],
    page_sum[PAGE_W-1:0]
  };

  assign finished = active_q && (row_q == op_rows);
  assign stopped = active_q && !finished && stop && at_line;
  assign burst_valid = active_q && !finished && !halt && !(stop && at_line);
  assign pos_row = row_q;
  assign pos_offset = offset_q;

  always_comb begin
    burst         = '0;
    burst.kind    = KIND_DATA;
    burst.cls     = op_cls;
    burst.addr    = addr_q;
    burst.len     = step_last[STEP_W-2:TAIL_W];
    burst.line    = line_q;
    burst.quarter = offset_q[LINE_OFFSET_W-1:TAIL_W];
    burst.lines   = span_lines;
    burst.row_end = row_end;
    burst.tail    = remain_q[TAIL_W-1:0];
    burst.tag     = op_tag;
  end

  // POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (op_load || op_clear) begin
      active_q <= op_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q       <= '0;
      offset_q    <= '0;
      remain_q    <= '0;
      addr_q      <= '0;
      next_addr_q <= '0;
      line_q      <= '0;
      next_line_q <= '0;
    end else if (op_load) begin
      row_q       <= start_row;
      offset_q    <= start_offset;
      remain_q    <= op_row_bytes - start_offset;
      addr_q      <= start_addr;
      next_addr_q <= start_next_addr;
      line_q      <= start_line;
      next_line_q <= start_next_line;
    end else if (burst_valid && burst_take) begin
      if (row_end) begin
        row_q       <= row_q + 1'b1;
        offset_q    <= '0;
        remain_q    <= op_row_bytes;
        addr_q      <= next_addr_q;
        next_addr_q <= next_addr_q + AXI_AW'(op_mem_pitch);
        line_q      <= next_line_q;
        next_line_q <= next_line_q + op_spad_pitch;
      end else begin
        offset_q <= offset_q + ROW_BYTES_W'(step);
        remain_q <= remain_q - ROW_BYTES_W'(step);
        addr_q   <= addr_next;
        line_q   <= line_q + SPAD_LINE_W'(span_next);
      end
    end
  end

endmodule

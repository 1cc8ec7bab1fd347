// Burst formats passed between the DMA engines.
package snr_dma_pkg;

  import snr_pkg::*;

  // AXI GEOMETRY
  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / BEAT_BYTES;
  localparam int unsigned MAX_BURSTS = 16;  // outstanding, per direction
  localparam int unsigned BURST_COUNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned LEN_W = 4;  // AxLEN bits in use
  localparam int unsigned QUARTER_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned TAIL_W = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_LINES_W = 2;  // a burst touches at most four lines
  localparam int unsigned PAGE_W = 12;  // 4 KB

  // OP GEOMETRY
  localparam int unsigned ROW_W = 16;
  localparam int unsigned ROW_BYTES_W = 16;
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);

  typedef enum logic [1:0] {
    KIND_DATA    = 2'd0,
    KIND_DESC    = 2'd1,
    KIND_PRELOAD = 2'd2,
    KIND_STATUS  = 2'd3
  } burst_kind_e;

  // A burst as a generator offers it to the read or write engine.
  typedef struct packed {
    burst_kind_e              kind;
    job_class_e               cls;
    logic [AXI_AW-1:0]        addr;
    logic [LEN_W-1:0]         len;      // beats minus one
    spad_line_t               line;     // line of the first beat
    logic [QUARTER_W-1:0]     quarter;  // first beat within its line, or the status lane
    logic [BURST_LINES_W-1:0] lines;    // lines touched minus one
    logic                     row_end;  // the last beat ends a row
    logic [TAIL_W-1:0]        tail;     // bytes in a row-end beat, 0 for all
    logic                     tag;      // op record of the engine that sent it
  } dma_burst_t;

  // What the data channel needs of a burst, kept from address to last beat.
  typedef struct packed {
    burst_kind_e          kind;
    job_class_e           cls;
    logic [LEN_W-1:0]     len;
    spad_line_t           line;
    logic [QUARTER_W-1:0] quarter;
    logic                 row_end;
    logic [TAIL_W-1:0]    tail;
    logic                 tag;
  } dma_track_t;

  typedef struct packed {
    spad_line_t               line;
    logic [BURST_LINES_W-1:0] lines;
  } dma_line_cmd_t;

  typedef struct packed {
    job_class_e cls;
    logic       ctl;  // status write of the control port
    logic       tag;
  } dma_resp_tag_t;

  // A store burst waiting for an AW slot, with the op position it starts at.
  typedef struct packed {
    dma_burst_t             burst;
    logic [ROW_W-1:0]       row;
    logic [ROW_BYTES_W-1:0] offset;
  } dma_store_t;

  // What the op answer needs of the write engine.
  typedef struct packed {
    logic                   settled;  // no store burst waits for AW or is being dropped
    logic                   cut;      // store bursts were dropped at a stop
    logic [ROW_W-1:0]       row;      // start of the first dropped burst
    logic [ROW_BYTES_W-1:0] offset;
  } dma_wr_state_t;

  // Keeps the low bytes of a row-end beat and zeroes the rest.
  function automatic logic [BEAT_BYTES-1:0] dma_tail_strb(logic row_end, logic [TAIL_W-1:0] tail);
    logic [BEAT_BYTES-1:0] strb;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      strb[b] = !row_end || (tail == '0) || (TAIL_W'(b) < tail);
    end
    return strb;
  endfunction

endpackage

// Types shared by the GEMM control, operand stager and matrix array.
package snr_gemm_pkg;

  import snr_pkg::*;

  localparam int unsigned DIM_W = 16;  // m, n, k and tile coordinates
  localparam int unsigned TILE_W = 32;  // tile index
  localparam int unsigned SHIFT_W = 6;  // requantization shift
  localparam int unsigned OFF_W = $clog2(LINE_BYTES);  // byte within a line
  localparam int unsigned BYTE_POS_W = DIM_W + 2;  // byte position along a row
  localparam int unsigned LANE_W = 6;  // lane counts, arrays of up to 32 x 32
  localparam int unsigned RQ_STAGES = 6;  // requantizer pipeline

  // Cycles from a slot's fire to its row leaving the de-skew: slot
  // register, grid and foot (2 x ARRAY + 2), accumulator, requantizer.
  function automatic int unsigned gemm_row_latency(int unsigned array);
    return 2 * array + RQ_STAGES + 3;
  endfunction

  // Output lines from fire to grant at full rate: the row latency, the
  // skid and the credit return, and for two-line rows the ARRAY lines that
  // queue while a tile's last K-step issues two a cycle.
  function automatic int unsigned gemm_skid_lines(int unsigned array);
    int unsigned lines;
    lines = gemm_row_latency(array) + 4;
    if (4 * array > LINE_BYTES) begin
      lines += array + 4;
    end
    return 1 << $clog2(lines);
  endfunction

  typedef enum logic [1:0] {
    MODE_AB  = 2'd0,
    MODE_ATB = 2'd1,
    MODE_ABT = 2'd2
  } gemm_mode_e;

  typedef enum logic [1:0] {
    OUT_INT8  = 2'd0,
    OUT_INT16 = 2'd1,
    OUT_INT32 = 2'd2
  } gemm_out_fmt_e;

  // One operand as the walkers see it.
  typedef struct packed {
    spad_line_t       line;      // row 0
    logic [DIM_W-1:0] pitch;     // lines between rows
    logic             int8;      // INT8 elements, else INT16
    logic [3:0]       shift;     // INT8 widening shift, 0 to 8
    spad_line_t       row_base;  // line of the first row of the start tile
  } gemm_operand_t;

  // Op parameters after the checks, stable while the op runs.
  typedef struct packed {
    gemm_mode_e         mode;
    logic [DIM_W-1:0]   m;
    logic [DIM_W-1:0]   n;
    logic [DIM_W-1:0]   k;
    gemm_operand_t      a;
    gemm_operand_t      b;
    spad_line_t         c_line;
    logic [DIM_W-1:0]   c_pitch;
    spad_line_t         c_row_base;  // line of the first row of the start tile
    gemm_out_fmt_e      c_fmt;
    logic [15:0]        m0;          // signed multiplier
    logic [SHIFT_W-1:0] out_shift;
    logic [DIM_W-1:0]   tile_rows;   // output tiles down M
    logic [DIM_W-1:0]   tile_cols;   // output tiles across N
    logic [DIM_W-1:0]   ksteps;      // K-steps per tile
    logic [TILE_W-1:0]  tiles;       // tiles from start to the end of the op
    logic [DIM_W-1:0]   tm_start;    // tile row of the start tile
    logic [DIM_W-1:0]   tn_start;    // tile column of the start tile
  } gemm_cfg_t;

  // One operand line to fetch, or a zero row that is not fetched.
  typedef struct packed {
    spad_line_t        line;
    logic [OFF_W-1:0]  offset;  // first byte of the segment
    logic [LANE_W-1:0] lanes;   // lanes that hold elements, the rest read as zero
    logic              zero;    // row past the operand, no read
    logic              last;    // last row of the op
  } gemm_entry_t;

  // One output row to write.
  typedef struct packed {
    spad_line_t        line;
    logic [OFF_W-1:0]  offset;
    logic [LANE_W-1:0] lanes;      // columns inside N
    logic              tile_last;  // last row of its tile in issue order
  } gemm_out_desc_t;

endpackage

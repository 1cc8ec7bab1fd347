// Operand walker: the line and segment of every operand row the tile order needs.
module snr_gemm_walk
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter int unsigned ARRAY = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_walk_start,  // load the op and begin
    input logic ctl_walk_abort,  // produce no further entries
    input gemm_cfg_t cfg,
    input gemm_operand_t opnd,
    input logic outer_is_row,  // operand follows the tile row (A), else the tile column (B)
    input logic rows_by_k,  // stored rows run along k, else along the outer coordinate
    input logic [DIM_W-1:0] extent,  // M for A, N for B
    output logic walk_fetch_valid,
    input logic fetch_walk_ready,
    output gemm_entry_t walk_fetch_entry
);

  localparam int unsigned LOG = $clog2(ARRAY);

  // STATE
  logic                         active_q;
  logic        [    TILE_W-1:0] tiles_left_q;
  logic        [     DIM_W-1:0] tm_q;
  logic        [     DIM_W-1:0] tn_q;
  logic        [     DIM_W-1:0] kstep_q;
  logic        [       LOG-1:0] row_q;
  spad_line_t                   row_base_q;  // outer coordinate row 0
  spad_line_t                   kstep_base_q;  // k0 row, when rows run along k
  spad_line_t                   row_ptr_q;  // current row, before the column offset
  logic        [BYTE_POS_W-1:0] kbyte_q;  // k0 times the element size
  logic        [BYTE_POS_W-1:0] obyte_q;  // outer origin times the element size
  logic                         entry_valid_q;
  gemm_entry_t                  entry_q;

  // EDGES
  logic        [BYTE_POS_W-1:0] step_bytes;
  spad_line_t                   step_lines;
  logic        [    LANE_W-1:0] outer_edge;
  logic        [    LANE_W-1:0] k_edge;
  logic                         tile_col_last;
  logic                         outer_last;
  logic                         kstep_last;
  logic        [    LANE_W-1:0] outer_lanes;
  logic        [    LANE_W-1:0] k_lanes;
  logic        [       LOG-1:0] extent_low;
  logic        [       LOG-1:0] k_low;

  assign step_bytes    = opnd.int8 ? BYTE_POS_W'(ARRAY) : BYTE_POS_W'(2 * ARRAY);
  assign step_lines    = opnd.pitch << LOG;
  assign extent_low    = LOG'(extent - 1'b1);
  assign k_low         = LOG'(cfg.k - 1'b1);
  assign outer_edge    = LANE_W'(extent_low) + 1'b1;
  assign k_edge        = LANE_W'(k_low) + 1'b1;
  assign tile_col_last = (tn_q == cfg.tile_cols - 1'b1);
  assign outer_last    = outer_is_row ? (tm_q == cfg.tile_rows - 1'b1) : tile_col_last;
  assign kstep_last    = (kstep_q == cfg.ksteps - 1'b1);
  assign outer_lanes   = outer_last ? outer_edge : LANE_W'(ARRAY);
  assign k_lanes       = kstep_last ? k_edge : LANE_W'(ARRAY);

  // ENTRY
  gemm_entry_t                  entry_next;
  logic        [BYTE_POS_W-1:0] col_byte;
  logic                         load;

  assign col_byte = rows_by_k ? obyte_q : kbyte_q;

  always_comb begin
    entry_next.line   = row_ptr_q + spad_line_t'(col_byte[BYTE_POS_W-1:OFF_W]);
    entry_next.offset = col_byte[OFF_W-1:0];
    entry_next.lanes  = rows_by_k ? outer_lanes : k_lanes;
    entry_next.zero   = rows_by_k ? (LANE_W'(row_q) >= k_lanes) : (LANE_W'(row_q) >= outer_lanes);
    entry_next.last   = (tiles_left_q == TILE_W'(1'b1)) && kstep_last && (row_q == LOG'(ARRAY - 1));
  end

  assign load = active_q && !ctl_walk_abort && (!entry_valid_q || fetch_walk_ready);

  // NEXT POSITION
  logic       row_wrap;
  logic       outer_moves;
  logic       outer_wraps;
  spad_line_t row_base_next;

  assign row_wrap    = (row_q == LOG'(ARRAY - 1));
  assign outer_moves = outer_is_row ? tile_col_last : 1'b1;
  assign outer_wraps = !outer_is_row && tile_col_last;

  always_comb begin
    row_base_next = row_base_q;
    if (outer_wraps) begin
      row_base_next = opnd.line;
    end else if (outer_moves) begin
      row_base_next = row_base_q + step_lines;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      entry_valid_q <= 1'b0;
      tiles_left_q  <= '0;
      tm_q          <= '0;
      tn_q          <= '0;
      kstep_q       <= '0;
      row_q         <= '0;
      row_base_q    <= '0;
      kstep_base_q  <= '0;
      row_ptr_q     <= '0;
      kbyte_q       <= '0;
      obyte_q       <= '0;
    end else if (ctl_walk_start) begin
      active_q <= (cfg.tiles != '0);
      entry_valid_q <= 1'b0;
      tiles_left_q <= cfg.tiles;
      tm_q <= cfg.tm_start;
      tn_q <= cfg.tn_start;
      kstep_q <= '0;
      row_q <= '0;
      row_base_q <= opnd.row_base;
      kstep_base_q <= opnd.line;
      row_ptr_q <= rows_by_k ? opnd.line : opnd.row_base;
      kbyte_q <= '0;
      obyte_q <= BYTE_POS_W'(outer_is_row ? cfg.tm_start : cfg.tn_start) << (LOG + 32'(!opnd.int8));
    end else if (load) begin
      entry_valid_q <= 1'b1;
      if (entry_next.last) begin
        active_q <= 1'b0;
      end
      if (!row_wrap) begin
        row_q     <= row_q + 1'b1;
        row_ptr_q <= row_ptr_q + opnd.pitch;
      end else if (!kstep_last) begin
        row_q        <= '0;
        kstep_q      <= kstep_q + 1'b1;
        kbyte_q      <= kbyte_q + step_bytes;
        kstep_base_q <= kstep_base_q + step_lines;
        row_ptr_q    <= rows_by_k ? kstep_base_q + step_lines : row_base_q;
      end else begin
        row_q        <= '0;
        kstep_q      <= '0;
        kbyte_q      <= '0;
        kstep_base_q <= opnd.line;
        row_base_q   <= row_base_next;
        row_ptr_q    <= rows_by_k ? opnd.line : row_base_next;
        tiles_left_q <= tiles_left_q - 1'b1;
        if (tile_col_last) begin
          tn_q <= '0;
          tm_q <= tm_q + 1'b1;
        end else begin
          tn_q <= tn_q + 1'b1;
        end
        if (outer_wraps) begin
          obyte_q <= '0;
        end else if (outer_moves) begin
          obyte_q <= obyte_q + step_bytes;
        end
      end
    end else begin
      if (fetch_walk_ready) begin
        entry_valid_q <= 1'b0;
      end
      if (ctl_walk_abort) begin
        active_q <= 1'b0;
      end
    end
  end

  // The entry is data and is read only while its valid bit is set.
  always_ff @(posedge clk) begin
    if (load) begin
      entry_q <= entry_next;
    end
  end

  // The configuration also carries fields for the other units.
  logic unused_cfg;
  assign unused_cfg = ^{cfg, opnd};

  assign walk_fetch_valid = entry_valid_q;
  assign walk_fetch_entry = entry_q;

endmodule

// Slot sequencer: pairs activation rows with next-step weight rows and tags them for the array.
module snr_gemm_slot
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY    = 8,
    localparam int unsigned VEC_W    = ARRAY * 16,
    localparam int unsigned CREDIT_W = $clog2(gemm_skid_lines(ARRAY) + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  gemm_cfg_t                   cfg,
    input  logic           [TILE_W-1:0] ctl_slot_first,       // index of the start tile
    input  logic                        ctl_slot_start,
    input  logic                        ctl_slot_stop,
    output logic                        slot_ctl_done,        // no further slot will issue
    output logic           [TILE_W-1:0] slot_ctl_next,        // first tile not started
    // activation and weight rows
    input  logic                        act_slot_valid,
    output logic                        slot_act_ready,
    input  logic           [ VEC_W-1:0] act_slot_data,
    input  logic                        wgt_slot_valid,
    output logic                        slot_wgt_ready,
    input  logic           [ VEC_W-1:0] wgt_slot_data,
    // output line credits
    input  logic                        out_slot_line_done,
    output logic                        slot_out_desc_valid,
    output gemm_out_desc_t              slot_out_desc,
    // array slot, before the skew
    output logic           [ VEC_W-1:0] slot_arr_act_s0,
    output logic           [ VEC_W-1:0] slot_arr_wgt_s0,
    output logic                        slot_arr_swap_s0,     // first row of a K-step
    output logic           [ ARRAY-1:0] slot_arr_capture_s0,  // weight row for the next K-step
    output logic                        slot_arr_acc_s0,      // activation row, accumulate
    output logic                        slot_arr_kfirst_s0,
    output logic                        slot_arr_out_s0,      // row is written
    output logic                        slot_arr_mac_s0       // row lies inside M
);

  localparam int unsigned LOG = $clog2(ARRAY);
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(gemm_skid_lines(ARRAY));
  localparam bit WIDE_OUT = (4 * ARRAY) > LINE_BYTES;  // an INT32 row needs two lines

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_FILL,
    SLOT_RUN,
    SLOT_END
  } slot_state_e;

  slot_state_e                  state_q;
  logic        [       LOG-1:0] row_q;
  logic        [     DIM_W-1:0] kstep_q;
  logic        [    TILE_W-1:0] tiles_left_q;
  logic        [    TILE_W-1:0] tile_next_q;
  logic        [     DIM_W-1:0] tm_q;
  logic        [     DIM_W-1:0] tn_q;
  spad_line_t                   crow_base_q;  // C line of the tile's row 0
  spad_line_t                   crow_ptr_q;  // C line of the current row
  logic        [BYTE_POS_W-1:0] cbyte_q;  // byte of the tile's column 0 in a C row
  logic        [  CREDIT_W-1:0] credit_q;

  // MODE
  logic                         turn_act;
  logic                         turn_wgt;

  assign turn_act = (cfg.mode == MODE_ATB);
  assign turn_wgt = (cfg.mode == MODE_ABT);

  // TILE EDGES
  // Edge flags are registered when the tile or the K-step changes, which
  // keeps the compares off the path from the FIFO heads to the slot fire.
  logic [   LOG-1:0] m_low;
  logic [   LOG-1:0] n_low;
  logic [LANE_W-1:0] rows_valid_q;
  logic [LANE_W-1:0] cols_valid_q;
  logic              tile_col_last_q;
  logic              kstep_last_q;
  logic              tiles_last_q;
  logic              row_last;
  logic              op_last_step;
  logic              tile_start;
  logic [ DIM_W-1:0] tm_load;
  logic [ DIM_W-1:0] tn_load;
  logic              col_last_load;
  logic [LANE_W-1:0] rows_valid_load;
  logic [LANE_W-1:0] cols_valid_load;

  assign m_low        = LOG'(cfg.m - 1'b1);
  assign n_low        = LOG'(cfg.n - 1'b1);
  assign row_last     = (row_q == LOG'(ARRAY - 1));
  assign op_last_step = tiles_last_q && kstep_last_q;
  assign tile_start   = (row_q == '0) && (kstep_q == '0);

  always_comb begin
    if (ctl_slot_start) begin
      tm_load = cfg.tm_start;
      tn_load = cfg.tn_start;
    end else begin
      tm_load = tile_col_last_q ? tm_q + 1'b1 : tm_q;
      tn_load = tile_col_last_q ? '0 : tn_q + 1'b1;
    end
    col_last_load   = (tn_load == cfg.tile_cols - 1'b1);
    rows_valid_load = (tm_load == cfg.tile_rows - 1'b1) ? LANE_W'(m_low) + 1'b1 : LANE_W'(ARRAY);
    cols_valid_load = col_last_load ? LANE_W'(n_low) + 1'b1 : LANE_W'(ARRAY);
  end

  // ROW OF THIS SLOT
  logic [     LOG-1:0] out_row;
  logic [     LOG-1:0] wgt_row;
  logic                row_valid;
  logic                row_two_lines;
  logic                need_credit;
  logic [CREDIT_W-1:0] credit_need;

  assign out_row = turn_act ? LOG'(ARRAY - 1) - row_q : row_q;
  assign wgt_row = turn_wgt ? LOG'(ARRAY - 1) - row_q : row_q;
  assign row_valid = (LANE_W'(out_row) < rows_valid_q);
  assign row_two_lines = WIDE_OUT && (cfg.c_fmt == OUT_INT32) &&
      (cols_valid_q > LANE_W'(ARRAY / 2));
  assign need_credit = kstep_last_q && row_valid;
  assign credit_need = row_two_lines ? CREDIT_W'(2) : CREDIT_W'(1);

  // FIRE
  logic fill_fire;
  logic run_fire;
  logic run_stop;
  logic need_wgt;
  logic credit_ok;

  assign need_wgt = !op_last_step;
  assign credit_ok = !need_credit || (credit_q >= credit_need);
  assign run_stop = (state_q == SLOT_RUN) && tile_start && ctl_slot_stop;
  assign fill_fire = (state_q == SLOT_FILL) && wgt_slot_valid;
  assign run_fire  = (state_q == SLOT_RUN) && !run_stop && act_slot_valid &&
      (!need_wgt || wgt_slot_valid) && credit_ok;

  assign slot_act_ready = run_fire;
  assign slot_wgt_ready = fill_fire || (run_fire && need_wgt);

  // C ADDRESSES
  logic       [BYTE_POS_W-1:0] cstep_bytes;
  spad_line_t                  cstep_lines;
  spad_line_t                  crow_last_off;  // (ARRAY - 1) rows of C
  spad_line_t                  crow_base_next;
  spad_line_t                  crow_first;

  always_comb begin
    case (cfg.c_fmt)
      OUT_INT8:  cstep_bytes = BYTE_POS_W'(ARRAY);
      OUT_INT16: cstep_bytes = BYTE_POS_W'(2 * ARRAY);
      default:   cstep_bytes = BYTE_POS_W'(4 * ARRAY);
    endcase
  end

  assign cstep_lines    = cfg.c_pitch << LOG;
  assign crow_last_off  = cstep_lines - cfg.c_pitch;
  assign crow_base_next = tile_col_last_q ? crow_base_q + cstep_lines : crow_base_q;
  assign crow_first     = turn_act ? crow_base_next + crow_last_off : crow_base_next;

  always_comb begin
    slot_out_desc.line      = crow_ptr_q + spad_line_t'(cbyte_q[BYTE_POS_W-1:OFF_W]);
    slot_out_desc.offset    = cbyte_q[OFF_W-1:0];
    slot_out_desc.lanes     = cols_valid_q;
    slot_out_desc.tile_last = turn_act ? row_last : (LANE_W'(out_row) == rows_valid_q - 1'b1);
  end

  assign slot_out_desc_valid = run_fire && need_credit;

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SLOT_IDLE;
      row_q           <= '0;
      kstep_q         <= '0;
      tiles_left_q    <= '0;
      tile_next_q     <= '0;
      tm_q            <= '0;
      tn_q            <= '0;
      rows_valid_q    <= '0;
      cols_valid_q    <= '0;
      tile_col_last_q <= 1'b0;
      kstep_last_q    <= 1'b0;
      tiles_last_q    <= 1'b0;
      crow_base_q     <= '0;
      crow_ptr_q      <= '0;
      cbyte_q         <= '0;
    end else if (ctl_slot_start) begin
      state_q         <= SLOT_FILL;
      row_q           <= '0;
      kstep_q         <= '0;
      tiles_left_q    <= cfg.tiles;
      tile_next_q     <= ctl_slot_first;
      tm_q            <= tm_load;
      tn_q            <= tn_load;
      rows_valid_q    <= rows_valid_load;
      cols_valid_q    <= cols_valid_load;
      tile_col_last_q <= col_last_load;
      kstep_last_q    <= (cfg.ksteps == DIM_W'(1));
      tiles_last_q    <= (cfg.tiles == TILE_W'(1'b1));
      crow_base_q     <= cfg.c_row_base;
      crow_ptr_q      <= turn_act ? cfg.c_row_base + crow_last_off : cfg.c_row_base;
      cbyte_q         <= BYTE_POS_W'(cfg.tn_start) << (LOG + 32'(cfg.c_fmt));
    end else begin
      case (state_q)
        SLOT_FILL: begin
          if (fill_fire) begin
            row_q <= row_q + 1'b1;
            if (row_last) begin
              state_q <= SLOT_RUN;
            end
          end
        end
        SLOT_RUN: begin
          if (run_stop) begin
            state_q <= SLOT_END;
          end else if (run_fire) begin
            if (tile_start) begin
              tile_next_q <= tile_next_q + 1'b1;
            end
            row_q      <= row_q + 1'b1;
            crow_ptr_q <= turn_act ? crow_ptr_q - cfg.c_pitch : crow_ptr_q + cfg.c_pitch;
            if (row_last && !kstep_last_q) begin
              kstep_q      <= kstep_q + 1'b1;
              kstep_last_q <= (kstep_q + DIM_W'(2) == cfg.ksteps);
              crow_ptr_q   <= turn_act ? crow_base_q + crow_last_off : crow_base_q;
            end else if (row_last) begin
              kstep_q         <= '0;
              kstep_last_q    <= (cfg.ksteps == DIM_W'(1));
              tiles_left_q    <= tiles_left_q - 1'b1;
              tiles_last_q    <= (tiles_left_q == TILE_W'(2'd2));
              tm_q            <= tm_load;
              tn_q            <= tn_load;
              rows_valid_q    <= rows_valid_load;
              cols_valid_q    <= cols_valid_load;
              tile_col_last_q <= col_last_load;
              crow_base_q     <= crow_base_next;
              crow_ptr_q      <= crow_first;
              cbyte_q         <= tile_col_last_q ? '0 : cbyte_q + cstep_bytes;
              if (op_last_step) begin
                state_q <= SLOT_END;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // CREDITS
  logic [CREDIT_W-1:0] credit_take;

  assign credit_take = slot_out_desc_valid ? credit_need : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDITS;
    end else if (ctl_slot_start) begin
      credit_q <= CREDITS;
    end else begin
      credit_q <= credit_q - credit_take + CREDIT_W'(out_slot_line_done);
    end
  end

  // The configuration also carries fields for the other units.
  logic unused_cfg;
  assign unused_cfg = ^cfg;

  assign slot_ctl_done = (state_q == SLOT_END);
  assign slot_ctl_next = tile_next_q;

  // SLOT REGISTER
  logic [ARRAY-1:0] capture;
  logic             wgt_fire;

  assign wgt_fire = fill_fire || (run_fire && need_wgt);

  always_comb begin
    for (int r = 0; r < ARRAY; r++) begin
      capture[r] = wgt_fire && (wgt_row == LOG'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_arr_swap_s0    <= 1'b0;
      slot_arr_capture_s0 <= '0;
      slot_arr_acc_s0     <= 1'b0;
      slot_arr_kfirst_s0  <= 1'b0;
      slot_arr_out_s0     <= 1'b0;
      slot_arr_mac_s0     <= 1'b0;
    end else begin
      slot_arr_swap_s0    <= run_fire && (row_q == '0);
      slot_arr_capture_s0 <= capture;
      slot_arr_acc_s0     <= run_fire;
      slot_arr_kfirst_s0  <= run_fire && (kstep_q == '0);
      slot_arr_out_s0     <= run_fire && need_credit;
      slot_arr_mac_s0     <= run_fire && row_valid;
    end
  end

  // The grid reads these only behind the tags above.
  always_ff @(posedge clk) begin
    if (run_fire) begin
      slot_arr_act_s0 <= act_slot_data;
    end
    if (wgt_fire) begin
      slot_arr_wgt_s0 <= wgt_slot_data;
    end
  end

endmodule

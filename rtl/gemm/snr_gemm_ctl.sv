// GEMM op control: field and window checks, start tile, run, drain and response.
module snr_gemm_ctl
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter int unsigned ARRAY = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   cp_gemm_op_valid,
    output logic                   gemm_cp_op_ready,
    input  unit_op_t               cp_gemm_op,
    input  logic                   cp_gemm_stop,
    output logic                   gemm_cp_rsp_valid,
    output unit_rsp_t              gemm_cp_rsp,
    output logic                   gemm_cp_busy,
    output logic                   gemm_cp_tile_done,
    // stager and array
    output gemm_cfg_t              ctl_cfg,
    output logic      [TILE_W-1:0] ctl_stg_first,
    output logic                   ctl_stg_start,
    output logic                   ctl_stg_stop,
    input  logic                   stg_ctl_done,
    input  logic      [TILE_W-1:0] stg_ctl_next,
    input  logic                   arr_ctl_idle,
    input  logic                   arr_ctl_sat,
    input  logic                   arr_ctl_tile_done
);

  localparam int unsigned LOG = $clog2(ARRAY);
  localparam int unsigned EXT_W = 34;  // window arithmetic, no wrap
  localparam int unsigned DIV_STEPS = DIM_W;

  typedef enum logic [3:0] {
    CTL_IDLE,
    CTL_FIELDS,
    CTL_PRODUCTS,
    CTL_EXTENTS,
    CTL_DECIDE,
    CTL_DIVIDE,
    CTL_BASES,
    CTL_LAUNCH,
    CTL_START,
    CTL_RUN,
    CTL_DRAIN,
    CTL_RESPOND
  } ctl_state_e;

  // Footprint of one operand: rows times lines per row, through the pitch.
  typedef struct packed {
    logic [31:0]      line;
    logic [DIM_W-1:0] pitch;
    logic [DIM_W-1:0] rows_minus;
    logic [12:0]      row_lines;
    logic [31:0]      span;        // (rows - 1) * pitch
    logic [EXT_W-1:0] last;
  } footprint_t;

  ctl_state_e                         state_q;
  op_gemm_t                           op_q;
  logic       [                  7:0] opcode_q;
  logic       [                  7:0] subop_q;
  logic       [           TILE_W-1:0] start_q;
  logic       [           TILE_W-1:0] total_q;
  spad_line_t                         win_base_q;
  spad_line_t                         win_limit_q;
  logic                               stop_q;
  logic                               sat_q;
  logic                               bad_field_q;
  footprint_t                         fp_q        [3];  // A, B, C
  gemm_cfg_t                          cfg_q;
  logic       [           TILE_W-1:0] remainder_q;
  logic       [            DIM_W-1:0] quotient_q;
  logic       [$clog2(DIV_STEPS)-1:0] step_q;
  spad_line_t                         a_offset_q;
  spad_line_t                         b_offset_q;
  spad_line_t                         c_offset_q;
  unit_rsp_t                          rsp_q;

  logic                               accept;

  assign gemm_cp_op_ready = (state_q == CTL_IDLE);
  assign accept           = cp_gemm_op_valid && gemm_cp_op_ready;

  // FIELD CHECKS
  function automatic logic operand_ok(logic [7:0] fmt, logic [7:0] frac);
    return ((fmt == FMT_INT8) && (frac <= 8'd8)) || ((fmt == FMT_INT16) && (frac == 8'd0));
  endfunction

  logic field_ok;

  assign field_ok = (opcode_q == OPC_GEMM) && (subop_q <= GEMM_ABT) && operand_ok(
      op_q.a.fmt, op_q.a.frac
  ) && operand_ok(
      op_q.b.fmt, op_q.b.frac
  ) && (op_q.out_fmt <= FMT_INT32) && (op_q.c.fmt == op_q.out_fmt) && (op_q.out_shift <= 8'd63) &&
      (op_q.m != '0) && (op_q.n != '0) && (op_q.k != '0);

  // SHAPES
  logic                  mode_atb;
  logic                  mode_abt;
  logic      [DIM_W-1:0] rows     [3];
  logic      [DIM_W-1:0] cols     [3];
  logic      [      1:0] size_log [3];
  spad_ref_t             refs     [3];

  assign mode_atb = (subop_q == GEMM_ATB);
  assign mode_abt = (subop_q == GEMM_ABT);
  assign refs[0]  = op_q.a;
  assign refs[1]  = op_q.b;
  assign refs[2]  = op_q.c;
  assign rows[0]  = mode_atb ? op_q.k : op_q.m;
  assign cols[0]  = mode_atb ? op_q.m : op_q.k;
  assign rows[1]  = mode_abt ? op_q.n : op_q.k;
  assign cols[1]  = mode_abt ? op_q.k : op_q.n;
  assign rows[2]  = op_q.m;
  assign cols[2]  = op_q.n;

  logic [18:0] row_bytes[3];

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      size_log[r]  = refs[r].fmt[1:0];
      row_bytes[r] = 19'(cols[r]) << size_log[r];
    end
  end

  // TILE COUNTS
  // Rounded-up sums carry one bit past DIM_W before the shift.
  logic [DIM_W:0] rows_round;
  logic [DIM_W:0] cols_round;
  logic [DIM_W:0] k_round;

  assign rows_round = {1'b0, op_q.m} + (DIM_W + 1)'(ARRAY - 1);
  assign cols_round = {1'b0, op_q.n} + (DIM_W + 1)'(ARRAY - 1);
  assign k_round    = {1'b0, op_q.k} + (DIM_W + 1)'(ARRAY - 1);

  // WINDOW
  logic window_ok;

  always_comb begin
    window_ok = 1'b1;
    for (int r = 0; r < 3; r++) begin
      if ((fp_q[r].line < 32'(win_base_q)) || (fp_q[r].last >= EXT_W'(win_limit_q))) begin
        window_ok = 1'b0;
      end
    end
  end

  // START TILE
  logic [TILE_W-1:0] trial;
  logic              trial_fits;

  assign trial      = TILE_W'(cfg_q.tile_cols) << step_q;
  assign trial_fits = (remainder_q >= trial);

  // RESPONSE
  unit_rsp_t rsp_error_bad;
  unit_rsp_t rsp_error_window;
  unit_rsp_t rsp_nothing;
  unit_rsp_t rsp_end;

  always_comb begin
    rsp_error_bad        = '0;
    rsp_error_bad.status = RSP_ERROR;
    rsp_error_bad.err    = ERR_BAD_OP;
    rsp_error_window     = rsp_error_bad;
    rsp_error_window.err = ERR_WINDOW;
    rsp_nothing          = '0;
    rsp_nothing.status   = RSP_DONE;
    rsp_nothing.next     = total_q;
    rsp_end              = '0;
    rsp_end.status       = (stg_ctl_next == total_q) ? RSP_DONE : RSP_STOPPED;
    rsp_end.next         = stg_ctl_next;
    rsp_end.sat          = sat_q;
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CTL_IDLE;
      op_q        <= '0;
      opcode_q    <= '0;
      subop_q     <= '0;
      start_q     <= '0;
      total_q     <= '0;
      win_base_q  <= '0;
      win_limit_q <= '0;
      bad_field_q <= 1'b0;
      for (int r = 0; r < 3; r++) begin
        fp_q[r] <= '0;
      end
      cfg_q       <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      step_q      <= '0;
      a_offset_q  <= '0;
      b_offset_q  <= '0;
      c_offset_q  <= '0;
      rsp_q       <= '0;
    end else begin
      case (state_q)
        CTL_IDLE: begin
          if (accept) begin
            op_q        <= op_gemm_t'(cp_gemm_op.op.body);
            opcode_q    <= cp_gemm_op.op.hdr.opcode;
            subop_q     <= cp_gemm_op.op.hdr.subop;
            start_q     <= cp_gemm_op.start;
            win_base_q  <= cp_gemm_op.win_base;
            win_limit_q <= cp_gemm_op.win_limit;
            state_q     <= CTL_FIELDS;
          end
        end

        // Row counts, lines per row and tile counts.
        CTL_FIELDS: begin
          bad_field_q <= !field_ok;
          for (int r = 0; r < 3; r++) begin
            fp_q[r].line <= refs[r].line;
            fp_q[r].pitch <= refs[r].pitch;
            fp_q[r].rows_minus <= rows[r] - 1'b1;
            fp_q[r].row_lines <= 13'((row_bytes[r] + 19'(LINE_BYTES - 1)) >> OFF_W);
          end
          cfg_q.mode      <= gemm_mode_e'(subop_q[1:0]);
          cfg_q.m         <= op_q.m;
          cfg_q.n         <= op_q.n;
          cfg_q.k         <= op_q.k;
          cfg_q.a.line    <= spad_line_t'(op_q.a.line);
          cfg_q.a.pitch   <= op_q.a.pitch;
          cfg_q.a.int8    <= (op_q.a.fmt == FMT_INT8);
          cfg_q.a.shift   <= op_q.a.frac[3:0];
          cfg_q.b.line    <= spad_line_t'(op_q.b.line);
          cfg_q.b.pitch   <= op_q.b.pitch;
          cfg_q.b.int8    <= (op_q.b.fmt == FMT_INT8);
          cfg_q.b.shift   <= op_q.b.frac[3:0];
          cfg_q.c_line    <= spad_line_t'(op_q.c.line);
          cfg_q.c_pitch   <= op_q.c.pitch;
          cfg_q.c_fmt     <= gemm_out_fmt_e'(op_q.out_fmt[1:0]);
          cfg_q.m0        <= op_q.m0;
          cfg_q.out_shift <= op_q.out_shift[SHIFT_W-1:0];
          cfg_q.tile_rows <= DIM_W'(rows_round[DIM_W:LOG]);
          cfg_q.tile_cols <= DIM_W'(cols_round[DIM_W:LOG]);
          cfg_q.ksteps    <= DIM_W'(k_round[DIM_W:LOG]);
          state_q         <= CTL_PRODUCTS;
        end

        CTL_PRODUCTS: begin
          for (int r = 0; r < 3; r++) begin
            fp_q[r].span <= fp_q[r].rows_minus * fp_q[r].pitch;
          end
          cfg_q.tiles <= TILE_W'(cfg_q.tile_rows) * TILE_W'(cfg_q.tile_cols);
          total_q     <= TILE_W'(cfg_q.tile_rows) * TILE_W'(cfg_q.tile_cols);
          state_q     <= CTL_EXTENTS;
        end

        CTL_EXTENTS: begin
          for (int r = 0; r < 3; r++) begin
            fp_q[r].last <= EXT_W'(fp_q[r].line) + EXT_W'(fp_q[r].span) +
                EXT_W'(fp_q[r].row_lines) - 1'b1;
          end
          state_q <= CTL_DECIDE;
        end

        // A field error is reported ahead of a window error.
        CTL_DECIDE: begin
          remainder_q <= start_q;
          quotient_q  <= '0;
          step_q      <= '1;
          if (bad_field_q) begin
            rsp_q   <= rsp_error_bad;
            state_q <= CTL_RESPOND;
          end else if (!window_ok) begin
            rsp_q   <= rsp_error_window;
            state_q <= CTL_RESPOND;
          end else if (start_q >= cfg_q.tiles) begin
            rsp_q   <= rsp_nothing;
            state_q <= CTL_RESPOND;
          end else begin
            state_q <= CTL_DIVIDE;
          end
        end

        // Restoring division of the start tile by the tile columns, one
        // quotient bit a cycle.
        CTL_DIVIDE: begin
          if (trial_fits) begin
            remainder_q        <= remainder_q - trial;
            quotient_q[step_q] <= 1'b1;
          end
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= CTL_BASES;
          end
        end

        CTL_BASES: begin
          cfg_q.tm_start <= quotient_q;
          cfg_q.tn_start <= DIM_W'(remainder_q);
          cfg_q.tiles    <= total_q - start_q;
          a_offset_q     <= spad_line_t'(quotient_q * cfg_q.a.pitch);
          b_offset_q     <= spad_line_t'(DIM_W'(remainder_q) * cfg_q.b.pitch);
          c_offset_q     <= spad_line_t'(quotient_q * cfg_q.c_pitch);
          state_q        <= CTL_LAUNCH;
        end

        CTL_LAUNCH: begin
          cfg_q.a.row_base <= cfg_q.a.line + (a_offset_q << LOG);
          cfg_q.b.row_base <= cfg_q.b.line + (b_offset_q << LOG);
          cfg_q.c_row_base <= cfg_q.c_line + (c_offset_q << LOG);
          state_q          <= CTL_START;
        end

        CTL_START: begin
          state_q <= CTL_RUN;
        end

        CTL_RUN: begin
          if (stg_ctl_done) begin
            state_q <= CTL_DRAIN;
          end
        end

        CTL_DRAIN: begin
          if (arr_ctl_idle) begin
            rsp_q   <= rsp_end;
            state_q <= CTL_RESPOND;
          end
        end

        CTL_RESPOND: begin
          state_q <= CTL_IDLE;
        end

        default: state_q <= CTL_IDLE;
      endcase
    end
  end

  // STOP AND SATURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
      sat_q  <= 1'b0;
    end else if (accept) begin
      stop_q <= 1'b0;
      sat_q  <= 1'b0;
    end else begin
      if (cp_gemm_stop && (state_q != CTL_IDLE)) begin
        stop_q <= 1'b1;
      end
      if (arr_ctl_sat) begin
        sat_q <= 1'b1;
      end
    end
  end

  // Reserved bytes, the job class, the context and the result's binary
  // point play no part in a GEMM, nor do the bits that the tile counts
  // shift out.
  logic unused_op;
  assign unused_op = ^{cp_gemm_op.cls, cp_gemm_op.ctx, op_q.rsvd, op_q.rsvd14, op_q.c.frac,
                       rows_round[LOG-1:0], cols_round[LOG-1:0], k_round[LOG-1:0]};

  assign ctl_cfg = cfg_q;
  assign ctl_stg_first = start_q;
  assign ctl_stg_start = (state_q == CTL_START);
  assign ctl_stg_stop = stop_q;
  assign gemm_cp_rsp_valid = (state_q == CTL_RESPOND);
  assign gemm_cp_rsp = rsp_q;
  assign gemm_cp_busy = (state_q != CTL_IDLE);
  assign gemm_cp_tile_done = arr_ctl_tile_done;

endmodule

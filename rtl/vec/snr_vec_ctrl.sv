// Vector op control: op port, field and window checks, table bank latch and response.
module snr_vec_ctrl
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // op port
    input logic cp_vec_op_valid,
    output logic vec_cp_op_ready,
    input unit_op_t cp_vec_op,
    input logic cp_vec_stop,
    output logic vec_cp_rsp_valid,
    output unit_rsp_t vec_cp_rsp,
    output logic vec_cp_busy,
    // op settings
    output logic start,
    output logic flush,
    output logic tload,
    output logic stop,
    output vec_fn_e fn,
    output logic cls,
    output logic [15:0] rows,
    output logic [31:0] first_row,
    output logic [15:0] cols,
    output logic causal,
    output q_t c0,
    output logic [31:0] c1,
    output logic [5:0][1:0] fmt,
    output logic [5:0][7:0] frac,
    output logic [5:0][15:0] row_base,  // line of the first row to run
    output logic [5:0][15:0] row_pitch,  // zero for a broadcast row
    output logic [31:0] image_line,
    output logic [15:0] win_limit,
    output logic load_begin,
    output logic [NUM_TABLES-1:0] lat_bank,
    // unit status
    input logic [1:0][NUM_TABLES-1:0][1:0] tbl_valid,
    input logic [1:0][NUM_TABLES-1:0] tbl_active,
    input logic run_done,
    input logic run_stopped,
    input logic [15:0] run_next_row,
    input logic run_error,
    input logic load_done,
    input err_e load_err,
    input logic pipe_idle,
    input logic rd_idle,
    input logic sat_seen
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_DECODE,
    C_WINDOW,
    C_TABLES,
    C_START,
    C_RUN,
    C_FLUSH,
    C_RESP
  } ctrl_state_e;

  localparam int unsigned CTX_RESUME = 7;
  localparam int unsigned WIN_STEPS = 6 + 1;  // six refs through two stages

  ctrl_state_e       state_q;
  unit_op_t          op_q;
  logic              live_q;
  logic              stop_q;
  logic              sat_q;
  err_e              err_q;
  logic        [3:0] step_q;
  logic              window_bad_q;

  op_vec_t           vec;
  spad_ref_t   [7:0] refs;  // two unused slots keep every 3-bit index in range
  logic        [7:0] code;
  logic        [7:0] flags;

  assign vec   = op_vec_t'(op_q.op.body);
  assign refs  = {{2{spad_ref_t'('0)}}, vec.r5, vec.r4, vec.r3, vec.r2, vec.r1, vec.r0};
  assign code  = op_q.op.hdr.subop;
  assign flags = op_q.op.hdr.flags;

  // DECODE
  // Refs read or written as elements, refs of one line per row, and refs
  // holding one row for every row.
  logic [7:0] elem_refs;
  logic [7:0] line_refs;
  logic [7:0] one_row;
  logic       fmt_bad;
  err_e       field_err;

  always_comb begin
    elem_refs = '0;
    line_refs = '0;
    case (code)
      8'(VEC_ADD), 8'(VEC_SUB), 8'(VEC_MUL), 8'(VEC_MSE), 8'(VEC_SMAX_BWD): elem_refs = 8'b00001011;
      8'(VEC_SCALE), 8'(VEC_CONVERT), 8'(VEC_SMAX_FWD): elem_refs = 8'b00001001;
      8'(VEC_LN_FWD): begin
        elem_refs = 8'b00011111;
        line_refs = 8'b00100000;
      end
      8'(VEC_LN_BWD): begin
        elem_refs = 8'b00001111;
        line_refs = 8'b00010000;
      end
      8'(VEC_GELU): elem_refs = 8'b00011001;
      8'(VEC_TLOAD): line_refs = 8'b00000001;
      default: ;
    endcase
    one_row    = '0;
    one_row[0] = (code == 8'(VEC_TLOAD));
    one_row[1] = flags[OP_FLAG_BCAST1] || (code == 8'(VEC_LN_FWD)) || (code == 8'(VEC_LN_BWD));
    one_row[2] = flags[OP_FLAG_BCAST2] || (code == 8'(VEC_LN_FWD));
    fmt_bad    = 1'b0;
    for (int k = 0; k < 6; k++) begin
      if ((elem_refs[k] || (line_refs[k] && (code != 8'(VEC_TLOAD)))) && (refs[k].fmt > 8'(FMT_INT32))) begin
        fmt_bad = 1'b1;
      end
    end
    if (!fn_known(code)) begin
      field_err = ERR_BAD_OP;
    end else if ((code == 8'(VEC_MSE)) && (op_q.cls == CLS_INFER)) begin
      field_err = ERR_CLASS;
    end else if ((vec.rows == '0) || (vec.cols == '0) || fmt_bad) begin
      field_err = ERR_BAD_OP;
    end else if ((code == 8'(VEC_TLOAD)) && (vec.c0 > 32'd3)) begin
      field_err = ERR_BAD_OP;
    end else begin
      field_err = ERR_NONE;
    end
  end

  // WINDOW EXTENTS
  // One ref a cycle: the products in the first stage, the last line and
  // the comparisons in the second.
  logic [ 2:0] win_ref;
  logic        win_used_s1;
  logic [ 2:0] win_ref_s1;
  logic [31:0] win_line_s1;
  logic [18:0] win_lines_s1;
  logic [31:0] win_span_s1;
  logic [15:0] win_offset_s1;
  logic [33:0] win_end;
  logic [18:0] elem_lines;

  assign win_ref    = (step_q < 4'd6) ? 3'(step_q) : 3'd0;
  assign elem_lines = ((19'(vec.cols) << refs[win_ref].fmt[1:0]) + 19'd63) >> 6;
  assign win_end    = 34'(win_line_s1) + 34'(win_lines_s1) + 34'(win_span_s1);

  always_ff @(posedge clk) begin
    if (state_q == C_WINDOW) begin
      win_used_s1   <= (step_q < 4'd6) && (elem_refs[win_ref] || line_refs[win_ref]);
      win_ref_s1    <= win_ref;
      win_line_s1   <= refs[win_ref].line;
      win_lines_s1  <= line_refs[win_ref] ? 19'd1 : elem_lines;
      win_span_s1   <= one_row[win_ref] ? '0 : 32'(vec.rows - 16'd1) * 32'(refs[win_ref].pitch);
      win_offset_s1 <= one_row[win_ref] ? '0 : op_q.start[15:0] * refs[win_ref].pitch;
      if (win_used_s1 && (step_q != '0)) begin
        row_base[win_ref_s1] <= win_line_s1[15:0] + win_offset_s1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      row_pitch[k] = one_row[k] ? '0 : refs[k].pitch;
    end
  end

  // TABLE BANKS
  logic [NUM_TABLES-1:0] needs;
  logic [NUM_TABLES-1:0] bank_next;
  logic                  tables_ok;

  always_comb begin
    // bit t stands for table id t: exp, reciprocal, rsqrt, GELU
    case (fn)
      VEC_SMAX_FWD: needs = 4'b0011;
      VEC_LN_FWD:   needs = 4'b0100;
      VEC_GELU:     needs = 4'b1000;
      default:      needs = 4'b0000;
    endcase
    tables_ok = 1'b1;
    for (int t = 0; t < NUM_TABLES; t++) begin
      bank_next[t] = op_q.ctx[CTX_RESUME] ? op_q.ctx[t] : tbl_active[op_q.cls][t];
      if (needs[t] && !tbl_valid[op_q.cls][t][bank_next[t]]) begin
        tables_ok = 1'b0;
      end
    end
  end

  // SEQUENCE
  logic accept;

  assign accept          = cp_vec_op_valid && vec_cp_op_ready;
  assign vec_cp_op_ready = live_q && (state_q == C_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= C_IDLE;
      live_q           <= 1'b0;
      stop_q           <= 1'b0;
      sat_q            <= 1'b0;
      err_q            <= ERR_NONE;
      step_q           <= '0;
      window_bad_q     <= 1'b0;
      lat_bank         <= '0;
      vec_cp_rsp_valid <= 1'b0;
    end else begin
      live_q           <= 1'b1;
      vec_cp_rsp_valid <= 1'b0;
      if (accept) begin
        stop_q <= cp_vec_stop;
      end else if (state_q != C_IDLE) begin
        stop_q <= stop_q || cp_vec_stop;
      end
      if (state_q == C_RUN) begin
        sat_q <= sat_q || sat_seen;
      end
      case (state_q)
        C_IDLE: begin
          if (accept) begin
            state_q <= C_DECODE;
            sat_q   <= 1'b0;
            err_q   <= ERR_NONE;
          end
        end
        C_DECODE: begin
          step_q       <= '0;
          window_bad_q <= 1'b0;
          if (field_err != ERR_NONE) begin
            err_q   <= field_err;
            state_q <= C_RESP;
          end else begin
            state_q <= C_WINDOW;
          end
        end
        C_WINDOW: begin
          step_q <= step_q + 4'd1;
          if (win_used_s1 && (step_q != '0) &&
              ((win_line_s1 < 32'(op_q.win_base)) || (win_end > 34'(op_q.win_limit)))) begin
            window_bad_q <= 1'b1;
          end
          if (step_q == 4'(WIN_STEPS - 1)) begin
            state_q <= C_TABLES;
          end
        end
        C_TABLES: begin
          lat_bank <= bank_next;
          if (window_bad_q) begin
            err_q   <= ERR_WINDOW;
            state_q <= C_RESP;
          end else if (!tables_ok && !tload) begin
            err_q   <= ERR_NO_TABLE;
            state_q <= C_RESP;
          end else begin
            state_q <= C_START;
          end
        end
        C_START: state_q <= C_RUN;
        C_RUN: begin
          if (tload ? load_done : (run_done && pipe_idle)) begin
            state_q <= C_FLUSH;
            if (tload) begin
              err_q <= load_err;
            end else if (run_error) begin
              err_q <= ERR_BAD_OP;
            end
          end
        end
        C_FLUSH: begin
          if (rd_idle) begin
            state_q <= C_RESP;
          end
        end
        C_RESP: begin
          state_q          <= C_IDLE;
          vec_cp_rsp_valid <= 1'b1;
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      op_q <= cp_vec_op;
    end
  end

  // RESPONSE
  logic stopped;

  assign stopped = (err_q == ERR_NONE) && !tload && run_stopped;

  always_ff @(posedge clk) begin
    if (state_q == C_RESP) begin
      vec_cp_rsp.status <= (err_q != ERR_NONE) ? RSP_ERROR : (stopped ? RSP_STOPPED : RSP_DONE);
      vec_cp_rsp.next   <= stopped ? 32'(run_next_row) : 32'(vec.rows);
      vec_cp_rsp.ctx    <= stopped ? {1'b1, 3'b000, lat_bank} : 8'd0;
      vec_cp_rsp.err    <= err_q;
      vec_cp_rsp.sat    <= sat_q;
    end
  end

  // SETTINGS
  assign start = (state_q == C_START);
  assign flush = (state_q == C_FLUSH);
  assign load_begin = (state_q == C_DECODE) && (code == 8'(VEC_TLOAD)) && (field_err == ERR_NONE);
  assign tload = (code == 8'(VEC_TLOAD));
  assign stop = stop_q;
  assign fn = vec_fn_e'(code);
  assign cls = op_q.cls;
  assign rows = vec.rows;
  assign first_row = op_q.start;
  assign cols = vec.cols;
  assign causal      = flags[OP_FLAG_CAUSAL] && ((code == 8'(VEC_SMAX_FWD)) || (code == 8'(VEC_SMAX_BWD)));
  assign c0 = vec.c0;
  assign c1 = vec.c1;
  assign image_line = vec.r0.line;
  assign win_limit = op_q.win_limit;
  assign vec_cp_busy = (state_q != C_IDLE);

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      fmt[k]  = refs[k].fmt[1:0];
      frac[k] = refs[k].frac;
    end
  end

  logic unused;
  assign unused = ^{op_q.op.hdr.opcode, op_q.op.hdr.wait_mask, flags[7:4], flags[0]};

endmodule

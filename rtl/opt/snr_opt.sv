// Optimizer: gradient accumulation and momentum update over scratchpad line groups.
module snr_opt
  import snr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // OP PORT
    input  logic      cp_opt_op_valid,
    output logic      opt_cp_op_ready,
    input  unit_op_t  cp_opt_op,
    input  logic      cp_opt_stop,
    output logic      opt_cp_rsp_valid,
    output unit_rsp_t opt_cp_rsp,

    // SCRATCHPAD
    output logic                      opt_spad_r_req_valid,
    input  logic                      spad_opt_r_req_ready,
    output spad_req_t                 opt_spad_r_req,
    input  logic                      spad_opt_r_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_opt_r_rsp_data,
    output logic                      opt_spad_w_req_valid,
    input  logic                      spad_opt_w_req_ready,
    output spad_req_t                 opt_spad_w_req,

    // STEP STATE
    input  logic        cp_opt_train_start,
    input  logic [31:0] cp_opt_lr,
    input  logic [31:0] cp_opt_mu,
    input  logic [31:0] cp_opt_scale,
    output logic [63:0] opt_cp_norm,
    output logic        opt_cp_norm_sat,
    output logic        opt_cp_busy
);

  localparam int unsigned LANES = 4;
  localparam int unsigned SLICE_ELEMS = 16;  // elements in one INT32 line
  localparam int unsigned BEATS = SLICE_ELEMS / LANES;
  localparam int unsigned SLICE_DEPTH = 3;  // read slices buffered ahead of the lanes
  localparam int unsigned OUT_DEPTH = 3;  // result slices between the lanes and the writes
  localparam int unsigned OPERANDS = 6;
  localparam int unsigned LEFT_W = 40;  // elements left, signed

  typedef enum logic [2:0] {
    S_IDLE,
    S_CHECK,
    S_DECIDE,
    S_RUN,
    S_RESP
  } state_e;

  // Read slice: the operand lines of 16 elements.
  typedef struct packed {
    logic [LINE_BITS-1:0] g;
    logic [LINE_BITS-1:0] x;
    logic [LINE_BITS-1:0] v;
  } slice_data_t;

  typedef struct packed {
    logic [4:0] elems;    // 1 to 16
    logic       upper;    // second slice of its group
    logic       last;     // last slice of its group
    spad_line_t line_x;   // accumulator or new master
    spad_line_t line_v;   // new momentum
    spad_line_t line_wc;  // working copy
  } slice_meta_t;


  // OP REGISTERS
  state_e             state_q;
  op_opt_t            op_body;
  logic               op_accept;
  logic               op_update_q;
  logic               op_first_q;
  logic        [ 7:0] op_subop_q;
  logic        [31:0] op_count_q;
  logic        [31:0] op_line_q      [OPERANDS];
  logic        [ 7:0] op_gfrac_q;
  logic        [ 7:0] op_wfrac_q;
  logic        [31:0] op_start_q;
  spad_line_t         op_win_base_q;
  spad_line_t         op_win_limit_q;
  logic signed [31:0] cfg_lr_q;
  logic signed [31:0] cfg_mu_q;
  logic signed [31:0] cfg_scale_q;

  assign op_body         = op_opt_t'(cp_opt_op.op.body);
  assign opt_cp_op_ready = rst_n && (state_q == S_IDLE);
  assign op_accept       = cp_opt_op_valid && opt_cp_op_ready;

  always_ff @(posedge clk) begin
    if (op_accept) begin
      op_subop_q     <= cp_opt_op.op.hdr.subop;
      op_update_q    <= (cp_opt_op.op.hdr.subop == OPT_UPD);
      op_first_q     <= cp_opt_op.op.hdr.flags[OP_FLAG_FIRST];
      op_count_q     <= op_body.count;
      op_line_q[0]   <= op_body.r0.line;
      op_line_q[1]   <= op_body.r1.line;
      op_line_q[2]   <= op_body.r2.line;
      op_line_q[3]   <= op_body.r3.line;
      op_line_q[4]   <= op_body.r4.line;
      op_line_q[5]   <= op_body.r5.line;
      op_gfrac_q     <= op_body.r0.frac;
      op_wfrac_q     <= op_body.r5.frac;
      op_start_q     <= cp_opt_op.start;
      op_win_base_q  <= cp_opt_op.win_base;
      op_win_limit_q <= cp_opt_op.win_limit;
      cfg_lr_q       <= cp_opt_lr;
      cfg_mu_q       <= cp_opt_mu;
      cfg_scale_q    <= cp_opt_scale;
    end
  end

  // CHECKS
  // Every operand's whole footprint is checked, whatever the start group.
  logic        [        28:0] lines32;
  logic        [        27:0] lines16;
  logic        [        27:0] groups;
  logic        [OPERANDS-1:0] used;
  logic        [OPERANDS-1:0] outside;
  logic        [        32:0] last_line   [OPERANDS];
  logic                       bad_q;
  logic        [OPERANDS-1:0] outside_q;
  logic        [        27:0] groups_q;
  logic signed [  LEFT_W-1:0] left_init_q;

  assign lines32 = 29'((33'(op_count_q) + 33'd15) >> 4);
  assign lines16 = 28'((33'(op_count_q) + 33'd31) >> 5);
  assign groups  = lines16;
  assign used    = op_update_q ? 6'b11_1111 : 6'b00_0011;

  for (genvar i = 0; i < OPERANDS; i++) begin : g_window
    assign last_line[i] = 33'(op_line_q[i]) + ((i == 5) ? 33'(lines16) : 33'(lines32));
    assign outside[i] = used[i] && ((op_line_q[i] < 32'(op_win_base_q)) ||
                                    (last_line[i] > 33'(op_win_limit_q)));
  end

  always_ff @(posedge clk) begin
    if (state_q == S_CHECK) begin
      bad_q       <= (op_subop_q > OPT_UPD) || (op_count_q == '0) ||
                     (op_update_q && (op_wfrac_q > 8'd16));
      outside_q <= outside;
      groups_q <= groups;
      left_init_q <= LEFT_W'(op_count_q) - (LEFT_W'(op_start_q) <<< 5);
    end
  end

  // READER
  // Slices of 16 elements are read operand by operand: g, then the
  // accumulator or master, then the momentum.
  logic                                    rd_active_q;  // groups still to be read
  logic                                    rd_open_q;  // first line of a group presented
  logic        [                     31:0] rd_group_q;
  logic                                    rd_upper_q;
  logic        [                      1:0] rd_operand_q;
  logic signed [               LEFT_W-1:0] rd_left_q;
  logic        [                      1:0] rd_operands;
  logic                                    rd_group_start;
  logic                                    rd_credit_ok;
  logic                                    rd_valid;
  logic                                    rd_fire;
  logic                                    rd_slice_end;
  spad_line_t                              rd_line;
  logic        [                      2:0] rd_base_sel;
  logic        [                     31:0] rd_offset;
  logic        [$clog2(SLICE_DEPTH+1)-1:0] slice_credit_q;
  logic                                    slice_take;
  logic                                    stop_seen;

  assign rd_operands = op_update_q ? 2'd3 : (op_first_q ? 2'd1 : 2'd2);
  assign rd_group_start = !rd_upper_q && (rd_operand_q == '0);
  assign rd_credit_ok = (rd_operand_q != '0) || (slice_credit_q != '0);
  assign stop_seen = cp_opt_stop && !rd_open_q;

  // A group, once its first line is presented, is read to its end, so a
  // request is never withdrawn and a stop always lands on a group boundary.
  assign rd_valid = (state_q == S_RUN) && rd_active_q && rd_credit_ok &&
                    !(rd_group_start && stop_seen);
  assign rd_fire = rd_valid && spad_opt_r_req_ready;
  assign rd_slice_end = rd_fire && (rd_operand_q == rd_operands - 2'd1);

  assign rd_base_sel = 3'(rd_operand_q);
  assign rd_offset = {rd_group_q[30:0], rd_upper_q};
  assign rd_line = spad_line_t'(op_line_q[rd_base_sel] + rd_offset);

  always_comb begin
    opt_spad_r_req       = '0;
    opt_spad_r_req.line  = rd_line;
    opt_spad_r_req.write = 1'b0;
  end
  assign opt_spad_r_req_valid = rd_valid;

  logic rd_last_slice;
  assign rd_last_slice = rd_upper_q || (rd_left_q <= LEFT_W'(SLICE_ELEMS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q  <= 1'b0;
      rd_open_q    <= 1'b0;
      rd_group_q   <= '0;
      rd_upper_q   <= 1'b0;
      rd_operand_q <= '0;
      rd_left_q    <= '0;
    end else if (state_q == S_DECIDE) begin
      rd_active_q  <= (left_init_q > 0);
      rd_open_q    <= 1'b0;
      rd_group_q   <= op_start_q;
      rd_upper_q   <= 1'b0;
      rd_operand_q <= '0;
      rd_left_q    <= left_init_q;
    end else if (state_q == S_RUN) begin
      if (rd_active_q && rd_group_start && stop_seen) begin
        rd_active_q <= 1'b0;
      end
      if (rd_valid && rd_group_start) begin
        rd_open_q <= !spad_opt_r_req_ready;
      end
      if (rd_fire) begin
        if (!rd_slice_end) begin
          rd_operand_q <= rd_operand_q + 2'd1;
        end else begin
          rd_operand_q <= '0;
          rd_left_q    <= rd_left_q - LEFT_W'(SLICE_ELEMS);
          if (rd_last_slice) begin
            rd_upper_q <= 1'b0;
            rd_group_q <= rd_group_q + 32'd1;
          end else begin
            rd_upper_q <= 1'b1;
          end
          if (rd_left_q <= LEFT_W'(SLICE_ELEMS)) begin
            rd_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // SLICE METADATA
  slice_meta_t                             meta_in;
  slice_meta_t                             meta_out;
  logic                                    meta_valid;
  logic                                    meta_ready;
  logic                                    meta_pop;
  logic        [$clog2(SLICE_DEPTH+1)-1:0] meta_count;

  always_comb begin
    meta_in.elems   = (rd_left_q >= LEFT_W'(SLICE_ELEMS)) ? 5'(SLICE_ELEMS) : 5'(rd_left_q);
    meta_in.upper   = rd_upper_q;
    meta_in.last    = rd_last_slice;
    meta_in.line_x  = spad_line_t'((op_update_q ? op_line_q[3] : op_line_q[1]) + rd_offset);
    meta_in.line_v  = spad_line_t'(op_line_q[4] + rd_offset);
    meta_in.line_wc = spad_line_t'(op_line_q[5] + rd_group_q);
  end

  assign slice_take = rd_fire && (rd_operand_q == '0);

  snr_fifo #(
      .DEPTH(SLICE_DEPTH),
      .T    (slice_meta_t)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_take),
      .in_ready (meta_ready),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta_out),
      .count    (meta_count)
  );

  // READ ASSEMBLY
  // Responses return in request order, so a count of lines places each one.
  logic        [                      1:0] asm_index_q;
  logic        [            LINE_BITS-1:0] asm_line_q  [2];
  logic                                    asm_last;
  slice_data_t                             asm_slice;
  slice_data_t                             slice_out;
  logic                                    slice_valid;
  logic                                    slice_ready;
  logic        [$clog2(SLICE_DEPTH+1)-1:0] slice_count;

  assign asm_last = spad_opt_r_rsp_valid && (asm_index_q == rd_operands - 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_index_q <= '0;
    end else if (state_q == S_DECIDE) begin
      asm_index_q <= '0;
    end else if (spad_opt_r_rsp_valid) begin
      asm_index_q <= asm_last ? 2'd0 : asm_index_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (spad_opt_r_rsp_valid && !asm_last) begin
      asm_line_q[asm_index_q[0]] <= spad_opt_r_rsp_data;
    end
  end

  always_comb begin
    asm_slice.g = asm_line_q[0];
    asm_slice.x = asm_line_q[1];
    asm_slice.v = spad_opt_r_rsp_data;
    case (rd_operands)
      2'd1: asm_slice.g = spad_opt_r_rsp_data;
      2'd2: asm_slice.x = spad_opt_r_rsp_data;
      default: ;
    endcase
  end

  snr_fifo #(
      .DEPTH(SLICE_DEPTH),
      .T    (slice_data_t)
  ) u_slice_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (asm_last),
      .in_ready (slice_ready),
      .in_data  (asm_slice),
      .out_valid(slice_valid),
      .out_ready(meta_pop),
      .out_data (slice_out),
      .count    (slice_count)
  );

  // LANE ISSUE
  // A slice enters the lanes only when a result slot is reserved for it, so
  // the results never wait for the write port inside the lanes.
  logic [      $clog2(BEATS)-1:0] beat_q;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_credit_q;
  logic                           out_pop;
  logic                           lane_go;
  logic                           slice_start;

  assign slice_start = slice_valid && (beat_q == '0) && (out_credit_q != '0);
  assign lane_go     = slice_start || (beat_q != '0);
  assign meta_pop    = lane_go && (beat_q == BEATS[$clog2(BEATS)-1:0] - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (lane_go) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_credit_q <= ($clog2(SLICE_DEPTH + 1))'(SLICE_DEPTH);
      out_credit_q   <= ($clog2(OUT_DEPTH + 1))'(OUT_DEPTH);
    end else begin
      if (slice_take != meta_pop) begin
        slice_credit_q <= meta_pop ? slice_credit_q + 1'b1 : slice_credit_q - 1'b1;
      end
      if (slice_start != out_pop) begin
        out_credit_q <= out_pop ? out_credit_q + 1'b1 : out_credit_q - 1'b1;
      end
    end
  end

  // LANES
  logic        [      6:0] gs_shift;
  logic        [      4:0] wc_shift;
  logic        [LANES-1:0] lane_valid;
  logic signed [     31:0] lane_acc   [LANES];
  logic signed [     31:0] lane_w     [LANES];
  logic signed [     31:0] lane_v     [LANES];
  logic signed [     15:0] lane_wc    [LANES];
  logic        [     63:0] lane_sq    [LANES];
  logic        [LANES-1:0] lane_sat;

  assign gs_shift = (op_gfrac_q > 8'd64) ? 7'd64 : 7'(op_gfrac_q);
  assign wc_shift = 5'(8'd16 - op_wfrac_q);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [$clog2(SLICE_ELEMS)-1:0] elem;
    assign elem = {beat_q, 2'(l)};

    snr_opt_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .update   (op_update_q),
        .first    (op_first_q),
        .scale    (cfg_scale_q),
        .mu       (cfg_mu_q),
        .lr       (cfg_lr_q),
        .gs_shift (gs_shift),
        .wc_shift (wc_shift),
        .valid_s0 (lane_go),
        .elem_s0  (5'(elem) < meta_out.elems),
        .g_s0     (slice_out.g[32*elem+:32]),
        .x_s0     (slice_out.x[32*elem+:32]),
        .v_s0     (slice_out.v[32*elem+:32]),
        .valid_s10(lane_valid[l]),
        .acc_s10  (lane_acc[l]),
        .w_s10    (lane_w[l]),
        .v_s10    (lane_v[l]),
        .wc_s10   (lane_wc[l]),
        .sq_s10   (lane_sq[l]),
        .sat_s10  (lane_sat[l])
    );
  end

  // RESULT METADATA
  // Slices leave the lanes in the order they entered, four beats each.
  slice_meta_t                           res_meta;
  logic                                  res_valid;
  logic                                  res_meta_ready;
  logic                                  res_meta_valid;
  logic                                  res_last;
  logic        [      $clog2(BEATS)-1:0] res_beat_q;
  logic        [$clog2(OUT_DEPTH+1)-1:0] res_meta_count;

  assign res_valid = lane_valid[0];
  assign res_last  = res_valid && (res_beat_q == BEATS[$clog2(BEATS)-1:0] - 1'b1);

  snr_fifo #(
      .DEPTH(OUT_DEPTH),
      .T    (slice_meta_t)
  ) u_res_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_pop),
      .in_ready (res_meta_ready),
      .in_data  (meta_out),
      .out_valid(res_meta_valid),
      .out_ready(res_last),
      .out_data (res_meta),
      .count    (res_meta_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_beat_q <= '0;
    end else if (res_valid) begin
      res_beat_q <= res_beat_q + 1'b1;
    end
  end

  snr_opt_out #(
      .LANES    (LANES),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .update              (op_update_q),
      .res_valid           (res_valid),
      .res_beat            (res_beat_q),
      .res_meta_elems      (res_meta.elems),
      .res_meta_upper      (res_meta.upper),
      .res_meta_last       (res_meta.last),
      .res_meta_line_x     (res_meta.line_x),
      .res_meta_line_v     (res_meta.line_v),
      .res_meta_line_wc    (res_meta.line_wc),
      .lane_acc            (lane_acc),
      .lane_w              (lane_w),
      .lane_v              (lane_v),
      .lane_wc             (lane_wc),
      .out_pop             (out_pop),
      .opt_spad_w_req_valid(opt_spad_w_req_valid),
      .spad_opt_w_req_ready(spad_opt_w_req_ready),
      .opt_spad_w_req      (opt_spad_w_req)
  );

  // NORM AND SATURATION
  logic [64:0] norm_pair_q  [2];
  logic [64:0] norm_sum_q;
  logic [ 1:0] norm_valid_q;
  logic [64:0] norm_next;
  logic [63:0] norm_q;
  logic        norm_sat_q;
  logic        norm_over;
  logic        op_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[0], res_valid && op_update_q};
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      norm_pair_q[0] <= 65'(lane_sq[0]) + 65'(lane_sq[1]);
      norm_pair_q[1] <= 65'(lane_sq[2]) + 65'(lane_sq[3]);
    end
    if (norm_valid_q[0]) begin
      norm_sum_q <= norm_pair_q[0] + norm_pair_q[1];
    end
  end

  assign norm_next = 65'(norm_q) + norm_sum_q;
  assign norm_over = norm_next[64];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_q     <= '0;
      norm_sat_q <= 1'b0;
    end else if (cp_opt_train_start) begin
      norm_q     <= '0;
      norm_sat_q <= 1'b0;
    end else if (norm_valid_q[1]) begin
      norm_q     <= norm_over ? '1 : norm_next[63:0];
      norm_sat_q <= norm_sat_q || norm_over;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_sat_q <= 1'b0;
    end else if (op_accept) begin
      op_sat_q <= 1'b0;
    end else if ((res_valid && (lane_sat != '0)) || (norm_valid_q[1] && norm_over)) begin
      op_sat_q <= 1'b1;
    end
  end

  assign opt_cp_norm     = norm_q;
  assign opt_cp_norm_sat = norm_sat_q;

  // SEQUENCE
  logic drained;

  assign drained = !rd_active_q && (slice_credit_q == ($clog2(
      SLICE_DEPTH + 1
  ))'(SLICE_DEPTH)) && (out_credit_q == ($clog2(
      OUT_DEPTH + 1
  ))'(OUT_DEPTH)) && (norm_valid_q == '0);

  unit_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      rsp_q   <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (op_accept) begin
            state_q <= S_CHECK;
          end
        end
        S_CHECK: state_q <= S_DECIDE;
        S_DECIDE: begin
          rsp_q      <= '0;
          rsp_q.next <= op_start_q;
          if (bad_q) begin
            rsp_q.status <= RSP_ERROR;
            rsp_q.err    <= ERR_BAD_OP;
            state_q      <= S_RESP;
          end else if (outside_q != '0) begin
            rsp_q.status <= RSP_ERROR;
            rsp_q.err    <= ERR_WINDOW;
            state_q      <= S_RESP;
          end else begin
            state_q <= S_RUN;
          end
        end
        S_RUN: begin
          if (drained) begin
            rsp_q.status <= (rd_group_q >= 32'(groups_q)) ? RSP_DONE : RSP_STOPPED;
            rsp_q.next   <= (rd_group_q >= 32'(groups_q)) ? 32'(groups_q) : rd_group_q;
            rsp_q.sat    <= op_sat_q;
            state_q      <= S_RESP;
          end
        end
        S_RESP:  state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign opt_cp_rsp_valid = (state_q == S_RESP);
  assign opt_cp_rsp       = rsp_q;
  assign opt_cp_busy      = (state_q != S_IDLE);

  // Credits keep every queue from overflowing, so its ready and level are
  // left to the checker.
  logic unused;
  assign unused = ^{cp_opt_op.cls, cp_opt_op.ctx, op_body.rsvd, op_body.r0.fmt, op_body.r0.pitch,
                    meta_valid, meta_ready, meta_count, slice_ready, slice_count, res_meta_ready,
                    res_meta_valid, res_meta_count, lane_valid[LANES-1:1]};

endmodule

// Per-row scalar math: max, sums, mean and variance, and the normalized reciprocal and rsqrt lookups.
module snr_vec_norm
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input vec_fn_e fn,
    input q_t c0,
    input logic [31:0] c1,
    input logic [1:0] rstd_fmt,  // r4 of LayerNorm backward
    input logic [7:0] rstd_frac,
    input tbl_hdr_t hdr_recip,
    input tbl_hdr_t hdr_rsqrt,
    // row reductions
    input logic result_valid,
    input red_result_t result,
    input logic [SLOT_W-1:0] result_slot,
    // rstd line of LayerNorm backward
    input logic line_full,
    input logic [LINE_BITS-1:0] line,
    output logic line_free,
    // lane side
    input logic take,  // the pass that needs the scalars has started
    input logic [SLOT_W-1:0] take_slot,
    output vec_scalar_t [ROW_SLOTS-1:0] scalar,
    output logic [ROW_SLOTS-1:0] ready,
    output logic [ROW_SLOTS-1:0] zero_row,
    output logic error,  // LayerNorm variance plus eps not positive
    output logic [SLOT_W-1:0] error_slot,
    // reciprocal and rsqrt table
    output logic tbl_ce,
    output logic [5:0] tbl_addr,
    input logic [63:0] tbl_rdata,
    // rstd store of LayerNorm forward
    output logic rstd_valid,
    input logic rstd_ready,
    output q_t rstd_value,
    output logic sat,
    output logic idle
);

  typedef enum logic [3:0] {
    N_IDLE,
    N_START,
    N_MUL,
    N_VAR,
    N_LOOK,
    N_RSTD,
    N_PUSH,
    N_LINE
  } norm_state_e;

  localparam int unsigned MUL_A_W = 48;
  localparam int unsigned MUL_B_W = 33;
  localparam int unsigned LOOK_WAIT = 9;
  localparam logic [47:0] V_LIMIT = 48'h7fff_ffff_ffff;  // 2^47 - 1
  localparam logic signed [SUM_ACC_W-1:0] V_LIMIT_WIDE = SUM_ACC_W'(V_LIMIT);

  norm_state_e                       state_q;
  red_result_t                       res_q;
  logic        [                3:0] wait_q;
  logic                              second_q;  // second product of LayerNorm backward
  logic        [      ROW_SLOTS-1:0] ready_q;
  logic        [      ROW_SLOTS-1:0] zero_q;
  logic                              error_q;
  logic        [         SLOT_W-1:0] error_slot_q;
  q_t                                c0_q;
  vec_scalar_t [      ROW_SLOTS-1:0] scalar_q;
  logic        [         SLOT_W-1:0] slot;
  logic        [                5:0] p_q;
  logic signed [                4:0] h_q;
  q_t                                var_q;
  q_t                                look_x_q;

  // ROW RESULT QUEUE
  // Each row of a group can have one pass result waiting, because its next
  // pass needs the scalars that the result gives.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    red_result_t       result;
  } queue_entry_t;

  logic         queue_in_ready;
  logic         queue_valid;
  logic         queue_pop;
  queue_entry_t queue_data;
  logic [SLOT_W-1:0] slot_q;
  logic [$clog2(ROW_SLOTS+1)-1:0] queue_count;

  snr_fifo #(
      .DEPTH(ROW_SLOTS),
      .T    (queue_entry_t)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid),
      .in_ready (queue_in_ready),
      .in_data  ('{slot: result_slot, result: result}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (queue_count)
  );

  // A result after a LayerNorm error is dropped, so no later row gets its
  // rstd written.
  assign queue_pop = queue_valid && (state_q == N_IDLE);
  assign slot      = slot_q;

  // WIDE PRODUCT
  logic signed [        MUL_A_W-1:0] mul_a_q;
  logic signed [MUL_A_W+MUL_B_W-1:0] mul_p;
  logic        [               32:0] mul_rounded;

  snr_vec_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (mul_a_q),
      .b  ({1'b0, c1}),
      .p  (mul_p)
  );

  assign mul_rounded = sat32(rnd80(80'(mul_p), 7'd31));

  // TABLE LOOKUP
  tbl_hdr_t           hdr_q;
  logic        [24:0] look_frac;
  tbl_ovr_e           look_ovr;
  q_t                 look_x_s2;
  q_t                 look_d_q;
  logic signed [25:0] look_f_q;  // fraction, below 2^25
  q_t                 look_v_q;
  logic        [ 6:0] look_sh_q;
  tbl_ovr_e           look_ovr_q;
  q_t                 look_ident_q;
  logic signed [57:0] look_p;
  logic signed [63:0] look_r_q;
  logic        [32:0] look_sum;
  q_t                 look_value;

  // The header is taken at start to keep the function decode off the table
  // address, which leaves the module unregistered. The op's function and
  // latched banks hold from start to its answer.
  always_ff @(posedge clk) begin
    if (start) begin
      hdr_q <= (fn == VEC_LN_FWD) ? hdr_rsqrt : hdr_recip;
    end
  end

  snr_vec_tidx u_tidx (
      .clk     (clk),
      .en      (1'b1),
      .x       (look_x_q),
      .hdr     (hdr_q),
      .ram_addr(tbl_addr),
      .frac_q  (look_frac),
      .ovr_q   (look_ovr),
      .x_q     (look_x_s2)
  );

  assign tbl_ce = (state_q == N_LOOK);

  // The lookup inputs stay still while the state waits, so the stages
  // below need no valid bits.
  always_ff @(posedge clk) begin
    look_d_q     <= tbl_rdata[63:32];
    look_f_q     <= {1'b0, look_frac};
    look_v_q     <= tbl_rdata[31:0];
    look_sh_q    <= 7'(hdr_q.shift);
    look_ovr_q   <= look_ovr;
    look_ident_q <= look_x_s2;
    look_r_q     <= 64'(rnd80(80'(look_p), look_sh_q));
  end

  snr_vec_mul #(
      .A_W(32),
      .B_W(26)
  ) u_look_mul (
      .clk(clk),
      .en (1'b1),
      .a  (look_d_q),
      .b  (look_f_q),
      .p  (look_p)
  );

  always_comb begin
    look_sum   = sat32(80'(look_r_q) + 80'(look_v_q));
    look_value = look_sum[31:0];
    case (look_ovr_q)
      OVR_ZERO:  look_value = '0;
      OVR_IDENT: look_value = look_ident_q;
      default:   ;
    endcase
  end

  // SOFTMAX NORMALIZATION
  // q = floor(S * 2^(16 - p)) lies in [2^16, 2^17).
  logic [47:0] sum48;
  logic [ 5:0] sum_msb;
  logic [47:0] sum_norm;

  assign sum48 = res_q.sum_a[47:0];
  assign sum_msb = msb48(sum48);
  assign sum_norm = (sum_msb >= 6'd16) ? (sum48 >> (sum_msb - 6'd16)) : (sum48 << (6'd16 - sum_msb));

  // LAYERNORM NORMALIZATION
  // q = floor(v * 2^(-2h)) lies in [2^16, 2^18) with h = floor((p - 16) / 2).
  logic        [32:0] v_sum;
  logic        [ 5:0] v_msb;
  logic signed [ 4:0] v_h;
  logic        [47:0] v_norm;

  always_comb begin
    v_sum  = sat32(80'(var_q) + 80'(c0));
    v_msb  = msb48(48'(v_sum[31:0]));
    v_h    = 5'(signed'({1'b0, v_msb}) - 7'sd16) >>> 1;
    v_norm = (v_h >= 0) ? (48'(v_sum[31:0]) >> (2 * v_h)) : (48'(v_sum[31:0]) << (-2 * v_h));
  end

  // rstd = rnd(t, h) when h >= 0, else sat_32(t * 2^(-h))
  logic [32:0] rstd_calc;

  always_comb begin
    if (h_q >= 0) begin
      rstd_calc = {1'b0, 32'(rnd80(80'(look_value), 7'(h_q)))};
    end else begin
      rstd_calc = sat32(80'(look_value) <<< (-h_q));
    end
  end

  // LayerNorm backward takes rstd from element 0 of its line.
  logic [32:0] rstd_loaded;

  assign rstd_loaded = load_q(sext_elem(line[31:0], rstd_fmt), rstd_frac);

  // B of LayerNorm backward is clamped to 48 bits before the product.
  logic        sumb_over;
  logic [47:0] sumb48;

  assign sumb_over = (res_q.sum_b[SUMB_ACC_W-1:47] != '0) && (res_q.sum_b[SUMB_ACC_W-1:47] != '1);
  assign sumb48 = sumb_over ? (res_q.sum_b[SUMB_ACC_W-1] ? 48'h8000_0000_0000 : 48'h7fff_ffff_ffff)
                            : res_q.sum_b[47:0];

  // SOFTMAX BACKWARD ROW SUM AND LAYERNORM VARIANCE CLAMP
  logic [32:0] g_sat;
  logic        v_over;

  assign g_sat  = sat32(res_q.sum_a);
  assign v_over = (res_q.sum_a > V_LIMIT_WIDE);

  // SEQUENCE
  logic sat_d;
  logic wait_done;

  assign wait_done = (wait_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= N_IDLE;
      wait_q   <= '0;
      second_q <= 1'b0;
      ready_q      <= '0;
      zero_q       <= '0;
      error_q      <= 1'b0;
      error_slot_q <= '0;
      sat          <= 1'b0;
    end else begin
      sat <= sat_d;
      if (!wait_done) begin
        wait_q <= wait_q - 4'd1;
      end
      if (take) begin
        ready_q[take_slot] <= 1'b0;
      end
      if (start) begin
        state_q <= N_IDLE;
        ready_q <= '0;
        zero_q  <= '0;
        error_q <= 1'b0;
      end else begin
        case (state_q)
          N_IDLE: begin
            if (queue_valid && !error_q) begin
              state_q <= N_START;
            end
          end
          N_START: begin
            state_q <= N_IDLE;
            ready_q[slot] <= 1'b1;
            case (fn)
              VEC_SMAX_FWD: begin
                if (res_q.pass == 2'd1) begin
                  zero_q[slot] <= (res_q.sum_a <= 0);
                  if (res_q.sum_a > 0) begin
                    state_q <= N_LOOK;
                    ready_q[slot] <= 1'b0;
                    wait_q  <= 4'(LOOK_WAIT);
                  end
                end
              end
              VEC_LN_FWD: begin
                if ((res_q.pass != 2'd0) || (res_q.min != res_q.max)) begin
                  state_q <= N_MUL;
                  ready_q[slot] <= 1'b0;
                  wait_q  <= 4'(u_mul.LATENCY);
                end
              end
              VEC_LN_BWD: begin
                state_q  <= N_MUL;
                ready_q[slot] <= 1'b0;
                second_q <= 1'b0;
                wait_q   <= 4'(u_mul.LATENCY);
              end
              default: ;
            endcase
          end
          N_MUL: begin
            if (wait_done) begin
              state_q <= N_IDLE;
              ready_q[slot] <= 1'b1;
              if (fn == VEC_LN_FWD && res_q.pass == 2'd1) begin
                state_q <= N_VAR;
                ready_q[slot] <= 1'b0;
              end else if (fn == VEC_LN_BWD) begin
                ready_q[slot] <= 1'b0;
                if (!second_q) begin
                  second_q <= 1'b1;
                  wait_q   <= 4'(u_mul.LATENCY);
                  state_q  <= N_MUL;
                end else begin
                  state_q <= N_LINE;
                end
              end
            end
          end
          N_VAR: begin
            if ($signed(v_sum[31:0]) <= 0) begin
              error_q      <= 1'b1;
              error_slot_q <= slot;
              state_q <= N_IDLE;
            end else begin
              state_q <= N_LOOK;
              wait_q  <= 4'(LOOK_WAIT);
            end
          end
          N_LOOK: begin
            if (wait_done) begin
              if (fn == VEC_LN_FWD) begin
                state_q <= N_RSTD;
              end else begin
                state_q <= N_IDLE;
                ready_q[slot] <= 1'b1;
              end
            end
          end
          N_RSTD:  state_q <= N_PUSH;
          N_PUSH: begin
            if (rstd_ready) begin
              state_q <= N_IDLE;
              ready_q[slot] <= 1'b1;
            end
          end
          N_LINE: begin
            if (line_full) begin
              state_q <= N_IDLE;
              ready_q[slot] <= 1'b1;
            end
          end
          default: state_q <= N_IDLE;
        endcase
      end
    end
  end

  // SCALARS AND OPERANDS
  // A step updates some scalars of the current row's slot, so the slot is
  // read, changed and written back whole.
  vec_scalar_t scalar_next;
  logic        scalar_write;

  always_comb begin
    scalar_next  = scalar_q[slot];
    scalar_write = 1'b0;
    case (state_q)
      N_START: begin
        scalar_write = 1'b1;
        if (fn == VEC_SMAX_FWD) begin
          scalar_next.smax_max = res_q.max;
          scalar_write         = (res_q.pass == 2'd0);
        end else if (fn == VEC_SMAX_BWD) begin
          scalar_next.smax_g = g_sat[31:0];
        end else begin
          scalar_next.ln_mean = res_q.min;
          scalar_write        = (fn == VEC_LN_FWD) && (res_q.pass == 2'd0);
        end
      end
      N_MUL: begin
        scalar_write = wait_done;
        if (fn == VEC_LN_FWD) begin
          scalar_next.ln_mean = mul_rounded[31:0];
          scalar_write        = wait_done && (res_q.pass == 2'd0);
        end else if (!second_q) begin
          scalar_next.ln_m1 = mul_rounded[31:0];
        end else begin
          scalar_next.ln_m2 = mul_rounded[31:0];
        end
      end
      N_LOOK: begin
        scalar_write = wait_done;
        if (fn == VEC_LN_FWD) begin
          scalar_next.ln_t     = look_value;
          scalar_next.ln_shift = 5'(7'sd16 + 7'(h_q));
        end else begin
          scalar_next.smax_recip = look_value;
          scalar_next.smax_shift = p_q;
        end
      end
      N_LINE: begin
        scalar_next.ln_rstd = rstd_loaded[31:0];
        scalar_write        = line_full;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROW_SLOTS; r++) begin
      if (scalar_write && (slot == SLOT_W'(r))) begin
        scalar_q[r] <= scalar_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      c0_q <= c0;
    end
    if (queue_pop) begin
      res_q  <= queue_data.result;
      slot_q <= queue_data.slot;
    end
    case (state_q)
      N_START: begin
        case (fn)
          VEC_SMAX_FWD: begin
            p_q      <= sum_msb;
            look_x_q <= q_t'(sum_norm[31:0]);
          end
          VEC_LN_FWD: begin
            if (res_q.pass == 2'd0) begin
              mul_a_q <= res_q.sum_a[47:0];
            end else begin
              mul_a_q <= v_over ? V_LIMIT : res_q.sum_a[47:0];
            end
          end
          VEC_LN_BWD: mul_a_q <= res_q.sum_a[47:0];
          default:    ;
        endcase
      end
      N_MUL: begin
        if (wait_done) begin
          if ((fn == VEC_LN_FWD) && (res_q.pass != 2'd0)) begin
            var_q <= mul_rounded[31:0];
          end else if ((fn == VEC_LN_BWD) && !second_q) begin
            mul_a_q <= sumb48;
          end
        end
      end
      N_VAR: begin
        h_q      <= v_h;
        look_x_q <= q_t'(v_norm[31:0]);
      end
      N_RSTD:  rstd_value <= rstd_calc[31:0];
      default: ;
    endcase
  end

  // SATURATIONS
  always_comb begin
    sat_d = 1'b0;
    case (state_q)
      N_START: begin
        if (fn == VEC_SMAX_BWD) begin
          sat_d = g_sat[32];
        end else if (fn == VEC_LN_FWD && res_q.pass == 2'd1) begin
          sat_d = v_over;
        end else if (fn == VEC_LN_BWD) begin
          sat_d = sumb_over;
        end
      end
      N_MUL: begin
        sat_d = wait_done && ((fn == VEC_LN_FWD) || (fn == VEC_LN_BWD)) && mul_rounded[32];
      end
      N_VAR:   sat_d = v_sum[32];
      N_LOOK:  sat_d = wait_done && (look_ovr_q == OVR_NONE) && look_sum[32];
      N_RSTD:  sat_d = rstd_calc[32];
      N_LINE:  sat_d = line_full && rstd_loaded[32];
      default: ;
    endcase
  end

  always_comb begin
    scalar = scalar_q;
    for (int r = 0; r < ROW_SLOTS; r++) begin
      scalar[r].c0 = c0_q;
    end
  end

  assign ready = ready_q;
  assign zero_row = zero_q;
  assign error = error_q;
  assign error_slot = error_slot_q;
  assign rstd_valid = (state_q == N_PUSH);
  assign line_free = (state_q == N_LINE) && line_full;
  assign idle = (state_q == N_IDLE) && !queue_valid && !result_valid;

  logic unused;
  assign unused = ^{line[LINE_BITS-1:32], queue_in_ready, queue_count, res_q.sum_a[SUM_ACC_W-1:48], mul_p[MUL_A_W+MUL_B_W-1],
                    sum_norm[47:32], v_norm[47:32]};

endmodule

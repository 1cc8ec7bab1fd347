// One vector lane: element load, table lookup, three multipliers and element store.
module snr_vec_lane
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                adv,        // every stage moves
    // op settings
    input  vec_fn_e                             fn,
    input  logic        [            2:0][ 7:0] in_frac,
    input  logic        [            1:0][ 1:0] out_fmt,
    input  logic        [            1:0][ 7:0] out_frac,
    input  tbl_hdr_t                            hdr_exp,
    input  tbl_hdr_t                            hdr_gelu,
    input  logic        [            1:0]       base_exp,   // class and bank of the latched images
    input  logic        [            1:0]       base_gelu,
    input  q_t                                  c0,
    input  vec_scalar_t                         scalar_s1,   // scalars of the row at each stage that reads them
    input  vec_scalar_t                         scalar_s4,
    input  vec_scalar_t                         scalar_s10,
    input  vec_scalar_t                         scalar_s12,
    input  logic        [   LANE_LAT:0][SLOT_W-1:0] stage_slot,
    // issue
    input  logic                                in_valid,
    input  logic        [            1:0]       in_pass,
    input  logic                                in_mask,
    input  logic                                in_last,
    input  logic        [            2:0][31:0] in_elem,
    // table load
    input  logic                                tw_exp,
    input  logic                                tw_gelu,
    input  logic        [            7:0]       tw_addr,
    input  logic        [          127:0]       tw_data,
    // reduction tap
    output logic                                red_valid,
    output logic                                red_mask,
    output logic                                red_last,
    output logic        [            1:0]       red_pass,
    output logic        [     SLOT_W-1:0]       red_slot,
    output logic signed [ SUM_TERM_W-1:0]       red_sum,
    output logic signed [SUMB_TERM_W-1:0]       red_sumb,
    output q_t                                  red_value,
    // result
    output logic                                out_valid,
    output logic                                out_sat,
    output logic        [            1:0][31:0] out_data
);

  localparam logic [6:0] SH16 = 7'd16;

  // STAGE CONTROL
  // Every stage carries valid, pass, lane mask, last chunk of the pass and
  // the saturations seen so far.
  logic [LANE_LAT:1]      v_q;
  logic [LANE_LAT:1][1:0] pass_q;
  logic [LANE_LAT:1]      mask_q;
  logic [LANE_LAT:1]      last_q;
  logic [LANE_LAT:1]      sat_q;
  logic [LANE_LAT:1]      sat_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= '0;
    end else if (adv) begin
      v_q <= {v_q[LANE_LAT-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      pass_q <= {pass_q[LANE_LAT-1:1], in_pass};
      mask_q <= {mask_q[LANE_LAT-1:1], in_mask};
      last_q <= {last_q[LANE_LAT-1:1], in_last};
      for (int n = 1; n <= LANE_LAT; n++) begin
        if (n == 1) begin
          sat_q[n] <= sat_new[n];
        end else begin
          sat_q[n] <= sat_q[n-1] || sat_new[n];
        end
      end
    end
  end

  // Saturations count only in valid lanes.
  logic [LANE_LAT:1] sat_raw;
  logic              in_sat_raw;
  assign sat_new = {
    sat_raw[LANE_LAT:2] & mask_q[LANE_LAT-1:1] & v_q[LANE_LAT-1:1],
    in_sat_raw && in_mask && in_valid
  };
  assign sat_raw[1] = 1'b0;

  function automatic logic is_fn(input vec_fn_e f, input vec_fn_e g);
    is_fn = (f == g);
  endfunction

  // S1 ELEMENT LOAD
  q_t   [2:0]       u_s1;
  logic [2:0][32:0] loaded;
  logic [2:0]       load_sat;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      loaded[k]   = load_q(in_elem[k], in_frac[k]);
      load_sat[k] = loaded[k][32];
    end
  end

  assign in_sat_raw = |(load_sat & fn_streams(fn, in_pass));

  always_ff @(posedge clk) begin
    if (adv && in_valid) begin
      for (int k = 0; k < 3; k++) begin
        u_s1[k] <= loaded[k][31:0];
      end
    end
  end

  // S2 PRE-ADD
  q_t   [ 2:0] u_s2;
  q_t          pre_s2;
  logic [32:0] pre_sum;
  logic        pre_counts;

  always_comb begin
    pre_counts = 1'b1;
    case (fn)
      VEC_ADD: pre_sum = sat32(80'(u_s1[0]) + 80'(u_s1[1]));
      VEC_SUB, VEC_MSE: pre_sum = sat32(80'(u_s1[0]) - 80'(u_s1[1]));
      VEC_SMAX_FWD: begin
        pre_sum    = sat32(80'(u_s1[0]) - 80'(scalar_s1.offset));
        pre_counts = (pass_q[1] != 2'd0);
      end
      VEC_SMAX_BWD: begin
        pre_sum    = sat32(80'(u_s1[1]) - 80'(scalar_s1.offset));
        pre_counts = (pass_q[1] == 2'd1);
      end
      VEC_LN_FWD: begin
        pre_sum    = sat32(80'(u_s1[0]) - 80'(scalar_s1.offset));
        pre_counts = (pass_q[1] != 2'd0);
      end
      default: begin
        pre_sum    = {1'b0, u_s1[0]};
        pre_counts = 1'b0;
      end
    endcase
  end

  assign sat_raw[2] = pre_sum[32] && pre_counts;

  always_ff @(posedge clk) begin
    if (adv && v_q[1]) begin
      u_s2   <= u_s1;
      pre_s2 <= pre_sum[31:0];
    end
  end

  // S3-S4 TABLE LOOKUP
  logic             table_gelu;
  tbl_hdr_t         hdr;
  logic     [  5:0] tbl_addr;
  logic     [ 24:0] tbl_frac_s4;
  tbl_ovr_e         tbl_ovr_s4;
  q_t               tbl_x_s4;
  logic     [ 63:0] exp_rdata;
  logic     [127:0] gelu_rdata;
  q_t       [  2:0] u_s3;
  q_t       [  2:0] u_s4;
  q_t               pre_s3;
  q_t               pre_s4;

  assign table_gelu = is_fn(fn, VEC_GELU);
  assign hdr        = table_gelu ? hdr_gelu : hdr_exp;
  assign sat_raw[3] = 1'b0;
  assign sat_raw[4] = 1'b0;

  snr_vec_tidx u_tidx (
      .clk     (clk),
      .en      (adv),
      .x       (pre_s2),
      .hdr     (hdr),
      .ram_addr(tbl_addr),
      .frac_q  (tbl_frac_s4),
      .ovr_q   (tbl_ovr_s4),
      .x_q     (tbl_x_s4)
  );

  always_ff @(posedge clk) begin
    if (adv) begin
      u_s3   <= u_s2;
      pre_s3 <= pre_s2;
      u_s4   <= u_s3;
      pre_s4 <= pre_s3;
    end
  end

  // Each RAM holds the four class and bank images of its table. Its read
  // data serves as the S4 register, so a read is issued only when the pipe
  // moves, and the wrapper keeps the data while ce is low.
  logic exp_ce;
  logic gelu_ce;

  assign exp_ce  = tw_exp || (adv && v_q[3] && is_fn(fn, VEC_SMAX_FWD));
  assign gelu_ce = tw_gelu || (adv && v_q[3] && table_gelu);

  snr_ram_sp #(
      .DEPTH(1 << TBL_ADDR_W),
      .WIDTH(64)
  ) u_exp_ram (
      .clk  (clk),
      .ce   (exp_ce),
      .we   (tw_exp),
      .addr (tw_exp ? tw_addr : {base_exp, tbl_addr}),
      .wdata(tw_data[63:0]),
      .rdata(exp_rdata)
  );

  snr_ram_sp #(
      .DEPTH(1 << TBL_ADDR_W),
      .WIDTH(128)
  ) u_gelu_ram (
      .clk  (clk),
      .ce   (gelu_ce),
      .we   (tw_gelu),
      .addr (tw_gelu ? tw_addr : {base_gelu, tbl_addr}),
      .wdata(tw_data),
      .rdata(gelu_rdata)
  );

  // S5 OPERANDS
  logic     [127:0] entry;
  q_t               xa_s5;
  q_t               ya_s5;
  q_t               xb_s5;
  q_t               yb_s5;
  q_t               adda_s5;
  q_t               addb_s5;
  logic     [  6:0] sha_s5;
  logic     [  6:0] shb_s5;
  tbl_ovr_e         ovr_s5;
  q_t               ident_s5;
  q_t       [  2:1] u_s5;
  q_t               pre_s5;

  assign entry      = table_gelu ? gelu_rdata : {64'd0, exp_rdata};
  assign sat_raw[5] = 1'b0;

  always_ff @(posedge clk) begin
    if (adv && v_q[4]) begin
      xa_s5   <= u_s4[0];
      ya_s5   <= u_s4[1];
      xb_s5   <= u_s4[2];
      yb_s5   <= scalar_s4.factor;
      adda_s5 <= '0;
      addb_s5 <= '0;
      sha_s5  <= SH16;
      shb_s5  <= SH16;
      ovr_s5  <= OVR_NONE;
      ident_s5 <= tbl_x_s4;
      u_s5    <= u_s4[2:1];
      pre_s5  <= pre_s4;
      case (fn)
        VEC_SMAX_FWD, VEC_GELU: begin
          xa_s5   <= entry[63:32];
          ya_s5   <= q_t'(tbl_frac_s4);
          adda_s5 <= entry[31:0];
          sha_s5  <= 7'(hdr.shift);
          xb_s5   <= entry[127:96];
          yb_s5   <= q_t'(tbl_frac_s4);
          addb_s5 <= entry[95:64];
          shb_s5  <= 7'(hdr.shift);
          ovr_s5  <= tbl_ovr_s4;
        end
        VEC_SCALE: ya_s5 <= c0;
        VEC_MSE: begin
          xa_s5  <= pre_s4;
          ya_s5  <= c0;
          xb_s5  <= pre_s4;
          yb_s5  <= pre_s4;
          shb_s5 <= '0;
        end
        VEC_SMAX_BWD: begin
          if (pass_q[4] == 2'd1) begin
            ya_s5 <= pre_s4;
          end
        end
        VEC_LN_FWD: begin
          xa_s5 <= pre_s4;
          if (pass_q[4] == 2'd2) begin
            ya_s5  <= scalar_s4.factor;
            sha_s5 <= 7'(scalar_s4.shift);
          end else begin
            ya_s5 <= pre_s4;
          end
        end
        default:   ;
      endcase
      // x times one in pass 0 of softmax and LayerNorm forward
      if ((is_fn(fn, VEC_SMAX_FWD) || is_fn(fn, VEC_LN_FWD)) && (pass_q[4] == 2'd0)) begin
        xa_s5   <= u_s4[0];
        ya_s5   <= 32'sd65536;
        adda_s5 <= '0;
        sha_s5  <= SH16;
        ovr_s5  <= OVR_NONE;
      end
    end
  end

  // S6-S8 MULTIPLIERS A AND B
  localparam int unsigned MUL_LAT = 3;

  logic signed [63:0] pa_s8;
  logic signed [63:0] pb_s8;

  snr_vec_mul #(
      .A_W(32),
      .B_W(32)
  ) u_mul_a (
      .clk(clk),
      .en (adv),
      .a  (xa_s5),
      .b  (ya_s5),
      .p  (pa_s8)
  );

  snr_vec_mul #(
      .A_W(32),
      .B_W(32)
  ) u_mul_b (
      .clk(clk),
      .en (adv),
      .a  (xb_s5),
      .b  (yb_s5),
      .p  (pb_s8)
  );

  // Side values ride along with the products.
  typedef struct packed {
    q_t         adda;
    q_t         addb;
    logic [6:0] sha;
    logic [6:0] shb;
    tbl_ovr_e   ovr;
    q_t         ident;
    q_t         u1;
    q_t         u2;
    q_t         pre;
  } side_t;

  side_t side_q  [6:MUL_LAT+5];
  side_t side_s8;

  always_ff @(posedge clk) begin
    if (adv) begin
      side_q[6] <= '{
          adda: adda_s5,
          addb: addb_s5,
          sha: sha_s5,
          shb: shb_s5,
          ovr: ovr_s5,
          ident: ident_s5,
          u1: u_s5[1],
          u2: u_s5[2],
          pre: pre_s5
      };
      for (int n = 7; n <= MUL_LAT + 5; n++) begin
        side_q[n] <= side_q[n-1];
      end
    end
  end

  assign side_s8    = side_q[MUL_LAT+5];
  assign sat_raw[6] = 1'b0;
  assign sat_raw[7] = 1'b0;
  assign sat_raw[8] = 1'b0;

  // S9 ROUND
  logic signed [63:0] ra_s9;
  logic signed [63:0] rb_s9;
  side_t              side_s9;

  always_ff @(posedge clk) begin
    if (adv) begin
      ra_s9   <= 64'(rnd80(80'(pa_s8), side_s8.sha));
      rb_s9   <= 64'(rnd80(80'(pb_s8), side_s8.shb));
      side_s9 <= side_s8;
    end
  end

  assign sat_raw[9] = 1'b0;

  // S10 ADD AND SATURATE
  logic [32:0] a_sum;
  logic [32:0] b_sum;
  q_t          a_val;
  q_t          b_val;
  logic        a_counts;
  logic        b_counts;

  always_comb begin
    a_sum = sat32(80'(ra_s9) + 80'(signed'(side_s9.adda)));
    b_sum = sat32(80'(rb_s9) + 80'(signed'(side_s9.addb)));
    a_val = a_sum[31:0];
    b_val = b_sum[31:0];
    case (side_s9.ovr)
      OVR_ZERO: begin
        a_val = '0;
        b_val = '0;
      end
      OVR_IDENT: begin
        a_val = side_s9.ident;
        b_val = 32'sd65536;
      end
      default: ;
    endcase
    case (fn)
      VEC_MUL, VEC_SCALE, VEC_MSE, VEC_GELU, VEC_LN_BWD: a_counts = 1'b1;
      VEC_SMAX_FWD: a_counts = (pass_q[9] != 2'd0);
      VEC_SMAX_BWD: a_counts = (pass_q[9] == 2'd1);
      VEC_LN_FWD: a_counts = (pass_q[9] == 2'd2);
      default: a_counts = 1'b0;
    endcase
    a_counts = a_counts && (side_s9.ovr == OVR_NONE);
    b_counts = (side_s9.ovr == OVR_NONE) &&
        (table_gelu || (is_fn(fn, VEC_LN_BWD) && (pass_q[9] == 2'd1)));
  end

  assign sat_raw[10] = (a_sum[32] && a_counts) || (b_sum[32] && b_counts);

  q_t                 a_s10;
  q_t                 b_s10;
  logic signed [63:0] ra_s10;
  logic signed [63:0] rb_s10;
  side_t              side_s10;

  always_ff @(posedge clk) begin
    if (adv && v_q[9]) begin
      a_s10    <= a_val;
      b_s10    <= b_val;
      ra_s10   <= ra_s9;
      rb_s10   <= rb_s9;
      side_s10 <= side_s9;
    end
  end

  // S11-S12 DIFFERENCES
  // dxhat - m1 - xhat * m2 for LayerNorm backward, a pass-through otherwise.
  logic         ln_bwd_out_s10;
  logic         ln_bwd_out_s11;
  logic  [32:0] mid1_sum;
  logic  [32:0] mid2_sum;
  q_t           mid_s11;
  q_t           mid_s12;
  q_t           a_s11;
  q_t           a_s12;
  q_t           b_s11;
  q_t           b_s12;
  side_t        side_s11;
  side_t        side_s12;

  assign ln_bwd_out_s10 = is_fn(fn, VEC_LN_BWD) && (pass_q[10] == 2'd1);
  assign ln_bwd_out_s11 = is_fn(fn, VEC_LN_BWD) && (pass_q[11] == 2'd1);
  assign mid1_sum = sat32(80'(a_s10) - 80'(scalar_s10.offset));
  assign mid2_sum = sat32(80'(mid_s11) - 80'(b_s11));
  assign sat_raw[11] = ln_bwd_out_s10 && mid1_sum[32];
  assign sat_raw[12] = ln_bwd_out_s11 && mid2_sum[32];

  always_ff @(posedge clk) begin
    if (adv) begin
      mid_s11  <= ln_bwd_out_s10 ? mid1_sum[31:0] : a_s10;
      a_s11    <= a_s10;
      b_s11    <= b_s10;
      side_s11 <= side_s10;
      mid_s12  <= ln_bwd_out_s11 ? mid2_sum[31:0] : mid_s11;
      a_s12    <= a_s11;
      b_s12    <= b_s11;
      side_s12 <= side_s11;
    end
  end

  // S13 OPERANDS FOR MULTIPLIER C
  q_t xc_s13;
  q_t yc_s13;

  always_ff @(posedge clk) begin
    if (adv && v_q[12]) begin
      xc_s13 <= a_s12;
      yc_s13 <= side_s12.u2;
      case (fn)
        VEC_SMAX_FWD: begin
          yc_s13 <= scalar_s12.scale;
        end
        VEC_LN_FWD: begin
          xc_s13 <= side_s12.u1;
          yc_s13 <= a_s12;
        end
        VEC_LN_BWD: begin
          if (pass_q[12] == 2'd1) begin
            xc_s13 <= scalar_s12.scale;
            yc_s13 <= mid_s12;
          end
        end
        default: ;
      endcase
    end
  end

  assign sat_raw[13] = 1'b0;

  // Result candidates ride along with multiplier C.
  typedef struct packed {
    q_t         res0;
    q_t         res1;
    q_t         g;
    q_t         beta;
    logic [6:0] shc;
  } tail_t;

  localparam int unsigned C_DONE = 13 + MUL_LAT;

  tail_t tail_q[13:C_DONE];
  tail_t tail_in;
  logic signed [63:0] pc_s16;

  always_comb begin
    tail_in.res0 = a_s12;
    tail_in.res1 = table_gelu ? b_s12 : a_s12;
    tail_in.g    = a_s12;
    tail_in.beta = side_s12.u2;
    tail_in.shc  = 7'(scalar_s12.shift);
    if (is_fn(fn, VEC_ADD) || is_fn(fn, VEC_SUB) || is_fn(fn, VEC_CONVERT)) begin
      tail_in.res0 = side_s12.pre;
    end
    if (!is_fn(fn, VEC_SMAX_FWD)) begin
      tail_in.shc = SH16;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      tail_q[13] <= tail_in;
      for (int n = 14; n <= C_DONE; n++) begin
        tail_q[n] <= tail_q[n-1];
      end
    end
  end

  // S14-S16 MULTIPLIER C
  snr_vec_mul #(
      .A_W(32),
      .B_W(32)
  ) u_mul_c (
      .clk(clk),
      .en (adv),
      .a  (xc_s13),
      .b  (yc_s13),
      .p  (pc_s16)
  );

  assign sat_raw[14] = 1'b0;
  assign sat_raw[15] = 1'b0;
  assign sat_raw[16] = 1'b0;

  // S17 ROUND
  logic signed [63:0] rc_s17;
  tail_t              tail_s17;

  always_ff @(posedge clk) begin
    if (adv) begin
      rc_s17   <= 64'(rnd80(80'(pc_s16), tail_q[C_DONE].shc));
      tail_s17 <= tail_q[C_DONE];
    end
  end

  assign sat_raw[17] = 1'b0;

  // S18 SATURATE
  logic        [32:0] c_sum;
  logic               c_counts;
  q_t                 c_s18;
  logic signed [63:0] rc_s18;
  tail_t              tail_s18;

  assign c_sum = sat32(80'(rc_s17));
  assign c_counts = (is_fn(
      fn, VEC_SMAX_FWD
  ) && (pass_q[17] == 2'd2)) || (is_fn(
      fn, VEC_LN_FWD
  ) && (pass_q[17] == 2'd2)) || (is_fn(
      fn, VEC_LN_BWD
  ) && (pass_q[17] == 2'd1));
  assign sat_raw[18] = c_counts && c_sum[32];

  always_ff @(posedge clk) begin
    if (adv && v_q[17]) begin
      c_s18    <= c_sum[31:0];
      rc_s18   <= rc_s17;
      tail_s18 <= tail_s17;
    end
  end

  // S19 RESULT
  logic [32:0] y_sum;
  logic        ln_fwd_out_s18;
  q_t   [ 1:0] res_s19;

  assign ln_fwd_out_s18 = is_fn(fn, VEC_LN_FWD) && (pass_q[18] == 2'd2);
  assign y_sum          = sat32(80'(c_s18) + 80'(signed'(tail_s18.beta)));
  assign sat_raw[19]    = ln_fwd_out_s18 && y_sum[32];

  always_ff @(posedge clk) begin
    if (adv && v_q[18]) begin
      res_s19[0] <= tail_s18.res0;
      res_s19[1] <= tail_s18.res1;
      case (fn)
        VEC_SMAX_FWD, VEC_LN_BWD: res_s19[0] <= c_s18;
        VEC_LN_FWD: res_s19[0] <= y_sum[31:0];
        default: ;
      endcase
    end
  end

  // S20 ELEMENT STORE
  logic [1:0][32:0] stored;
  logic             writes;
  logic [1:0][31:0] data_s20;

  assign writes = (pass_q[19] == fn_last_pass(fn)) && !is_fn(fn, VEC_TLOAD);

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      stored[o] = store_q(res_s19[o], out_fmt[o], out_frac[o]);
    end
  end

  assign sat_raw[20] = writes && (stored[0][32] || (fn_writes_out1(fn) && stored[1][32]));

  always_ff @(posedge clk) begin
    if (adv && v_q[19]) begin
      for (int o = 0; o < 2; o++) begin
        data_s20[o] <= mask_q[19] ? stored[o][31:0] : '0;
      end
    end
  end

  assign out_valid = v_q[LANE_LAT];
  assign out_sat   = sat_q[LANE_LAT];
  assign out_data  = data_s20;

  // REDUCTION TAPS
  // Pass 0 of softmax and LayerNorm forward taps x at TAP_MID too, so row
  // passes of any order reach the row accumulators one after another.
  logic tap_mid;
  logic tap_late;

  assign tap_mid = ((is_fn(
      fn, VEC_SMAX_FWD
  ) || is_fn(
      fn, VEC_LN_FWD
  )) && (pass_q[TAP_MID] != 2'd2)) || (is_fn(
      fn, VEC_SMAX_BWD
  ) && (pass_q[TAP_MID] == 2'd0)) || is_fn(
      fn, VEC_MSE
  );
  assign tap_late = is_fn(fn, VEC_LN_BWD) && (pass_q[TAP_LATE] == 2'd0);

  always_comb begin
    red_valid = 1'b0;
    red_mask  = 1'b0;
    red_last  = 1'b0;
    red_pass  = '0;
    red_slot  = '0;
    red_sum   = '0;
    red_sumb  = '0;
    red_value = a_s10;
    if (v_q[TAP_MID] && tap_mid) begin
      red_valid = adv;
      red_mask  = mask_q[TAP_MID];
      red_last  = last_q[TAP_MID];
      red_pass  = pass_q[TAP_MID];
      red_slot  = stage_slot[TAP_MID];
      if (is_fn(fn, VEC_MSE)) begin
        red_sum = rb_s10;
      end else if (is_fn(fn, VEC_SMAX_FWD) || (is_fn(fn, VEC_LN_FWD) && (pass_q[TAP_MID] == 2'd0))) begin
        red_sum = SUM_TERM_W'(a_s10);
      end else begin
        red_sum = ra_s10;
      end
    end else if (v_q[TAP_LATE] && tap_late) begin
      red_valid = adv;
      red_mask  = mask_q[TAP_LATE];
      red_last  = last_q[TAP_LATE];
      red_pass  = pass_q[TAP_LATE];
      red_slot  = stage_slot[TAP_LATE];
      red_sum   = SUM_TERM_W'(signed'(tail_s18.g));
      red_sumb  = SUMB_TERM_W'(rc_s18);
    end
  end

  // Unused bits of the carried values, and the scalars and slots that
  // other stages read.
  logic unused;
  assign unused = ^{scalar_s1, scalar_s4, scalar_s10, scalar_s12, stage_slot,
                    side_s10.adda, side_s10.addb, side_s10.sha, side_s10.shb, side_s10.ovr,
                    side_s10.ident, side_s12.adda, side_s12.addb, side_s12.sha, side_s12.shb,
                    side_s12.ovr, side_s12.ident, tail_s18.shc, rc_s18[63:SUMB_TERM_W],
                    sat_raw[1], u_s4[0]};

endmodule

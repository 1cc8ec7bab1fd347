// Reciprocal and rsqrt interpolation for the per-row math, and the second product of LayerNorm backward.
module snr_vec_look
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input  logic               clk,
    input  logic               start,
    input  vec_fn_e            fn,
    input  logic        [31:0] c1,
    input  tbl_hdr_t           hdr_recip,
    input  tbl_hdr_t           hdr_rsqrt,
    // request, one a cycle
    input  logic               in_valid,
    input  logic               in_lookup,  // table lookup of x, else sat_32(rnd(b * c1, 31))
    input  q_t                 in_x,
    input  logic        [47:0] in_b,
    input  logic signed [ 4:0] in_h,       // rstd of LayerNorm forward from t and h
    // reciprocal and rsqrt table
    output logic               tbl_ce,
    output logic        [ 5:0] tbl_addr,
    input  logic        [63:0] tbl_rdata,
    // result, LATENCY cycles after the request
    output q_t                 value,
    output logic               value_sat,
    output q_t                 rstd,
    output logic               rstd_sat
);

  localparam int unsigned MUL_A_W = 48;
  localparam int unsigned MUL_B_W = 33;

  // The header is taken at start to keep the function decode off the table
  // address. The op's function and latched banks hold from start to its
  // answer.
  tbl_hdr_t hdr_q;

  always_ff @(posedge clk) begin
    if (start) begin
      hdr_q <= (fn == VEC_LN_FWD) ? hdr_rsqrt : hdr_recip;
    end
  end

  // S1-S2 SEGMENT AND READ
  logic     [24:0]       frac_s2;
  tbl_ovr_e              ovr_s2;
  q_t                    x_s2;
  logic     [ 1:0]       lookup_q;
  logic     [ 1:0][47:0] b_q;
  logic     [ 1:0][ 4:0] h_q;

  snr_vec_tidx u_tidx (
      .clk     (clk),
      .en      (1'b1),
      .x       (in_x),
      .hdr     (hdr_q),
      .ram_addr(tbl_addr),
      .frac_q  (frac_s2),
      .ovr_q   (ovr_s2),
      .x_q     (x_s2)
  );

  always_ff @(posedge clk) begin
    lookup_q <= {lookup_q[0], in_valid && in_lookup};
    b_q      <= {b_q[0], in_b};
    h_q      <= {h_q[0], in_h};
  end

  assign tbl_ce = lookup_q[0];

  // S3 OPERANDS
  logic signed [MUL_A_W-1:0] a_s3;
  logic signed [MUL_B_W-1:0] b_s3;
  q_t                        v_s3;
  logic        [        6:0] sh_s3;
  tbl_ovr_e                  ovr_s3;
  q_t                        x_s3;
  logic signed [        4:0] h_s3;

  always_ff @(posedge clk) begin
    x_s3 <= x_s2;
    h_s3 <= h_q[1];
    if (lookup_q[1]) begin
      a_s3   <= MUL_A_W'(signed'(tbl_rdata[63:32]));
      b_s3   <= MUL_B_W'(frac_s2);
      v_s3   <= tbl_rdata[31:0];
      sh_s3  <= 7'(hdr_q.shift);
      ovr_s3 <= ovr_s2;
    end else begin
      a_s3   <= b_q[1];
      b_s3   <= {1'b0, c1};
      v_s3   <= '0;
      sh_s3  <= 7'd31;
      ovr_s3 <= OVR_NONE;
    end
  end

  // S4-S7 PRODUCT
  localparam int unsigned MUL_LAT = 4;

  logic signed [MUL_A_W+MUL_B_W-1:0] p;

  snr_vec_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (a_s3),
      .b  (b_s3),
      .p  (p)
  );

  typedef struct packed {
    q_t         v;
    logic [6:0] sh;
    tbl_ovr_e   ovr;
    q_t         x;
    logic [4:0] h;
  } side_t;

  side_t side_q[MUL_LAT];

  always_ff @(posedge clk) begin
    side_q[0] <= '{v: v_s3, sh: sh_s3, ovr: ovr_s3, x: x_s3, h: h_s3};
    for (int n = 1; n < MUL_LAT; n++) begin
      side_q[n] <= side_q[n-1];
    end
  end

  // S8 ROUND
  logic signed [63:0] r_s8;
  side_t              side_s8;

  always_ff @(posedge clk) begin
    r_s8    <= 64'(rnd80(80'(p), side_q[MUL_LAT-1].sh));
    side_s8 <= side_q[MUL_LAT-1];
  end

  // S9 ADD, SATURATE AND RANGE POLICY
  logic [32:0] sum;
  q_t          sum_value;

  always_comb begin
    sum       = sat32(80'(r_s8) + 80'(side_s8.v));
    sum_value = sum[31:0];
    case (side_s8.ovr)
      OVR_ZERO:  sum_value = '0;
      OVR_IDENT: sum_value = side_s8.x;
      default:   ;
    endcase
  end

  logic signed [4:0] h_s9;

  always_ff @(posedge clk) begin
    value     <= sum_value;
    value_sat <= (side_s8.ovr == OVR_NONE) && sum[32];
    h_s9      <= side_s8.h;
  end

  // S10 RSTD
  // rstd = rnd(t, h) when h >= 0, else sat_32(t * 2^(-h))
  logic [32:0] rstd_calc;

  always_comb begin
    if (h_s9 >= 0) begin
      rstd_calc = {1'b0, 32'(rnd80(80'(value), 7'(h_s9)))};
    end else begin
      rstd_calc = sat32(80'(value) <<< (-h_s9));
    end
  end

  always_ff @(posedge clk) begin
    rstd     <= rstd_calc[31:0];
    rstd_sat <= rstd_calc[32];
  end

  logic unused;
  assign unused = ^{p[MUL_A_W+MUL_B_W-1], side_s8.sh};

endmodule

// Signed 32 x 32 multiplier in two stages: four partial products, then their sum.
module snr_opt_mul #(
    parameter bit ROUND = 1'b0  // add 2^15, so p[63:16] is rnd(a * b, 16)
) (
    input  logic               clk,
    input  logic               en_s0,  // operands valid
    input  logic               en_s1,  // partial products valid
    input  logic signed [31:0] a_s0,
    input  logic signed [31:0] b_s0,
    output logic signed [63:0] p_s2
);

  localparam logic [63:0] ROUND_BIAS = ROUND ? 64'd32768 : 64'd0;

  // PARTIAL PRODUCTS
  // The high halves are signed and the low halves unsigned. A low half gets a
  // zero sign bit only where it meets a signed high half.
  logic signed [15:0] a_hi;
  logic signed [15:0] b_hi;
  logic signed [16:0] a_lo;
  logic signed [16:0] b_lo;
  logic signed [31:0] hh_s1_q;
  logic signed [32:0] hl_s1_q;
  logic signed [32:0] lh_s1_q;
  logic        [31:0] ll_s1_q;

  assign a_hi = a_s0[31:16];
  assign b_hi = b_s0[31:16];
  assign a_lo = {1'b0, a_s0[15:0]};
  assign b_lo = {1'b0, b_s0[15:0]};

  always_ff @(posedge clk) begin
    if (en_s0) begin
      hh_s1_q <= a_hi * b_hi;
      hl_s1_q <= 33'(a_hi) * 33'(b_lo);
      lh_s1_q <= 33'(a_lo) * 33'(b_hi);
      ll_s1_q <= a_s0[15:0] * b_s0[15:0];
    end
  end

  // SUM
  always_ff @(posedge clk) begin
    if (en_s1) begin
      p_s2 <= (64'(hh_s1_q) <<< 32) + (64'(hl_s1_q) <<< 16) + (64'(lh_s1_q) <<< 16) +
              64'(ll_s1_q) + ROUND_BIAS;
    end
  end

endmodule

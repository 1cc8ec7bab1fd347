// Signed 32 x 32 multiplier in two stages: four partial products, then their sum.
module snr_opt_mul (
    input  logic               clk,
    input  logic               en_s0,  // operands valid
    input  logic               en_s1,  // partial products valid
    input  logic signed [31:0] a_s0,
    input  logic signed [31:0] b_s0,
    output logic signed [63:0] p_s2
);

  // PARTIAL PRODUCTS
  // The high halves are signed and the low halves unsigned, so each product
  // is a 17 x 17 signed multiply.
  logic signed [16:0] a_hi;
  logic signed [16:0] a_lo;
  logic signed [16:0] b_hi;
  logic signed [16:0] b_lo;
  logic signed [33:0] hh_s1_q;
  logic signed [33:0] hl_s1_q;
  logic signed [33:0] lh_s1_q;
  logic signed [33:0] ll_s1_q;

  assign a_hi = {a_s0[31], a_s0[31:16]};
  assign a_lo = {1'b0, a_s0[15:0]};
  assign b_hi = {b_s0[31], b_s0[31:16]};
  assign b_lo = {1'b0, b_s0[15:0]};

  always_ff @(posedge clk) begin
    if (en_s0) begin
      hh_s1_q <= a_hi * b_hi;
      hl_s1_q <= a_hi * b_lo;
      lh_s1_q <= a_lo * b_hi;
      ll_s1_q <= a_lo * b_lo;
    end
  end

  // SUM
  always_ff @(posedge clk) begin
    if (en_s1) begin
      p_s2 <= (64'(hh_s1_q) <<< 32) + (64'(hl_s1_q) <<< 16) + (64'(lh_s1_q) <<< 16) + 64'(ll_s1_q);
    end
  end

endmodule

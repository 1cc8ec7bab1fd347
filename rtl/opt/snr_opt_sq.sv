// Signed 32-bit squarer in two stages: three partial products, then their sum.
module snr_opt_sq (
    input  logic               clk,
    input  logic               en_s0,  // operand valid
    input  logic               en_s1,  // partial products valid
    input  logic signed [31:0] a_s0,
    output logic        [63:0] sq_s2
);

  // PARTIAL PRODUCTS
  // Both cross products of a square are equal, so one is formed and doubled.
  logic signed [15:0] a_hi;
  logic signed [16:0] a_lo;
  logic signed [31:0] hh_s1_q;
  logic signed [32:0] hl_s1_q;
  logic        [31:0] ll_s1_q;

  assign a_hi = a_s0[31:16];
  assign a_lo = {1'b0, a_s0[15:0]};

  always_ff @(posedge clk) begin
    if (en_s0) begin
      hh_s1_q <= a_hi * a_hi;
      hl_s1_q <= 33'(a_hi) * 33'(a_lo);
      ll_s1_q <= a_s0[15:0] * a_s0[15:0];
    end
  end

  // SUM
  // The square is at most 2^62, so the signed sum never reaches bit 63.
  always_ff @(posedge clk) begin
    if (en_s1) begin
      sq_s2 <= (64'(hh_s1_q) <<< 32) + (64'(hl_s1_q) <<< 17) + 64'(ll_s1_q);
    end
  end

endmodule

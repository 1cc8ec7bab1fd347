// Every width pair at which the vector unit instantiates snr_vec_mul.
module snr_vec_mul_params (
    input  logic               clk,
    input  logic               en,
    input  logic signed [31:0] lane_a,
    input  logic signed [31:0] lane_b,
    output logic signed [63:0] lane_p,
    input  logic signed [47:0] norm_a,
    input  logic signed [32:0] norm_b,
    output logic signed [80:0] norm_p
);

  // LANE AND LOOKUP MULTIPLIERS
  snr_vec_mul #(
      .A_W(32),
      .B_W(32)
  ) u_lane (
      .clk(clk),
      .en (en),
      .a  (lane_a),
      .b  (lane_b),
      .p  (lane_p)
  );

  // LAYERNORM WIDE PRODUCT
  snr_vec_mul #(
      .A_W(48),
      .B_W(33)
  ) u_norm (
      .clk(clk),
      .en (en),
      .a  (norm_a),
      .b  (norm_b),
      .p  (norm_p)
  );

endmodule

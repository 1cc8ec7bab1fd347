// Requantizer: sat_out(rnd(acc * m0, shift)) in six stages.
module snr_requant
  import snr_gemm_pkg::*;
#(
    parameter int unsigned ACC_W = 48
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic          [       15:0] m0,
    input  logic          [SHIFT_W-1:0] shift,
    input  gemm_out_fmt_e               fmt,
    input  logic                        in_valid,
    input  logic                        in_used,    // column inside N
    input  logic          [  ACC_W-1:0] in_acc,
    output logic                        out_valid,
    output logic                        out_live,   // out_value holds a column inside N
    output logic          [       31:0] out_value,
    output logic                        out_sat
);

  localparam int unsigned STAGES = RQ_STAGES;
  localparam int unsigned PROD_W = 64;

  // Every row keeps its valid bit, so the row stays level across columns,
  // but a stage loads only for a column inside N.
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] live_q;
  logic              in_live;

  assign in_live = in_valid && in_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      live_q  <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      live_q  <= {live_q[STAGES-2:0], in_live};
    end
  end

  // S1 PARTIAL PRODUCTS
  // The 48 x 16 multiply is three 16-bit slices; the low two are unsigned.
  logic signed [32:0] part0_q;
  logic signed [32:0] part1_q;
  logic signed [31:0] part2_q;

  always_ff @(posedge clk) begin
    if (in_live) begin
      part0_q <= $signed({1'b0, in_acc[15:0]}) * $signed(m0);
      part1_q <= $signed({1'b0, in_acc[31:16]}) * $signed(m0);
      part2_q <= $signed(in_acc[47:32]) * $signed(m0);
    end
  end

  // S2 LOW SUM
  logic signed [49:0] low_q;
  logic signed [31:0] high_q;

  always_ff @(posedge clk) begin
    if (live_q[0]) begin
      low_q  <= 50'(part0_q) + (50'(part1_q) <<< 16);
      high_q <= part2_q;
    end
  end

  // S3 PRODUCT
  logic signed [PROD_W-1:0] prod_q;

  always_ff @(posedge clk) begin
    if (live_q[1]) begin
      prod_q <= PROD_W'(low_q) + (PROD_W'(high_q) <<< 32);
    end
  end

  // S4 ROUNDING BIAS
  logic signed [PROD_W-1:0] bias;
  logic signed [PROD_W-1:0] biased_q;

  assign bias = (shift == '0) ? '0 : PROD_W'(1) << (shift - 1'b1);

  always_ff @(posedge clk) begin
    if (live_q[2]) begin
      biased_q <= prod_q + bias;
    end
  end

  // S5 SHIFT
  logic signed [PROD_W-1:0] shifted_q;

  always_ff @(posedge clk) begin
    if (live_q[3]) begin
      shifted_q <= biased_q >>> shift;
    end
  end

  // S6 SATURATION
  logic signed [PROD_W-1:0] max_value;
  logic signed [PROD_W-1:0] min_value;
  logic                     over;
  logic                     under;
  logic        [      31:0] value_q;
  logic                     sat_q;

  always_comb begin
    case (fmt)
      OUT_INT8: begin
        max_value = {{(PROD_W - 7) {1'b0}}, {7{1'b1}}};
        min_value = {{(PROD_W - 7) {1'b1}}, 7'd0};
      end
      OUT_INT16: begin
        max_value = {{(PROD_W - 15) {1'b0}}, {15{1'b1}}};
        min_value = {{(PROD_W - 15) {1'b1}}, 15'd0};
      end
      default: begin
        max_value = {{(PROD_W - 31) {1'b0}}, {31{1'b1}}};
        min_value = {{(PROD_W - 31) {1'b1}}, 31'd0};
      end
    endcase
  end

  assign over  = (shifted_q > max_value);
  assign under = (shifted_q < min_value);

  always_ff @(posedge clk) begin
    if (live_q[STAGES-2]) begin
      if (over) begin
        value_q <= max_value[31:0];
      end else if (under) begin
        value_q <= min_value[31:0];
      end else begin
        value_q <= shifted_q[31:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= live_q[STAGES-2] && (over || under);
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_live  = live_q[STAGES-1];
  assign out_value = value_q;
  assign out_sat   = sat_q;

endmodule

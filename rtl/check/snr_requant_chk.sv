// Assertions for snr_requant: a stage loads only behind a value of a column inside N.
module snr_requant_chk
  import snr_gemm_pkg::*;
#(
    localparam int unsigned STAGES = RQ_STAGES
) (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        in_used,
    input logic        out_live,
    input logic [32:0] part0_q,
    input logic [32:0] part1_q,
    input logic [31:0] part2_q,
    input logic [49:0] low_q,
    input logic [31:0] high_q,
    input logic [63:0] prod_q,
    input logic [63:0] biased_q,
    input logic [63:0] shifted_q,
    input logic [31:0] value_q
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // LIVE VALUES BY STAGE
  logic              live;
  logic [STAGES-1:0] live_q;

  assign live = in_valid && in_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[STAGES-2:0], live};
    end
  end

  // HOLDS
  a_part_hold :
  assert property (!live |=> $stable({part0_q, part1_q, part2_q}));
  a_low_hold :
  assert property (!live_q[0] |=> $stable({low_q, high_q}));
  a_prod_hold :
  assert property (!live_q[1] |=> $stable(prod_q));
  a_biased_hold :
  assert property (!live_q[2] |=> $stable(biased_q));
  a_shifted_hold :
  assert property (!live_q[3] |=> $stable(shifted_q));
  a_value_hold :
  assert property (!live_q[STAGES-2] |=> $stable(value_q));
  a_out_live :
  assert property (out_live == live_q[STAGES-1]);

endmodule

bind snr_requant snr_requant_chk u_snr_requant_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_used  (in_used),
    .out_live (out_live),
    .part0_q  (part0_q),
    .part1_q  (part1_q),
    .part2_q  (part2_q),
    .low_q    (low_q),
    .high_q   (high_q),
    .prod_q   (prod_q),
    .biased_q (biased_q),
    .shifted_q(shifted_q),
    .value_q  (value_q)
);

// Assertions for snr_pe: each datapath register holds unless its own tag loads it.
module snr_pe_chk #(
    parameter int unsigned PSUM_W = 35
) (
    input logic              clk,
    input logic              rst_n,
    input logic              mac_in,
    input logic              wgt_valid_in,
    input logic              capture_in,
    input logic              swap_in,
    input logic [      15:0] act_q,
    input logic [      31:0] prod_q,
    input logic [PSUM_W-1:0] sum_q,
    input logic [      15:0] wgt_pass_q,
    input logic [      15:0] shadow_q,
    input logic [      15:0] active_q
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // MAC TAG, ONE AND TWO STAGES ON
  // Taken from the PE's input, not from its own tag flops, so a tag flop
  // stuck high shows up as a product or sum that moves.
  logic product_due_q;
  logic sum_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_due_q <= 1'b0;
      sum_due_q     <= 1'b0;
    end else begin
      product_due_q <= mac_in;
      sum_due_q     <= product_due_q;
    end
  end

  // HOLDS
  a_act_hold :
  assert property (!mac_in |=> $stable(act_q));
  a_prod_hold :
  assert property (!product_due_q |=> $stable(prod_q));
  a_sum_hold :
  assert property (!sum_due_q |=> $stable(sum_q));
  a_pass_hold :
  assert property (!wgt_valid_in |=> $stable(wgt_pass_q));
  a_shadow_hold :
  assert property (!capture_in |=> $stable(shadow_q));
  a_active_hold :
  assert property (!swap_in |=> $stable(active_q));

endmodule

bind snr_pe snr_pe_chk #(
    .PSUM_W(PSUM_W)
) u_snr_pe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mac_in      (mac_in),
    .wgt_valid_in(wgt_valid_in),
    .capture_in  (capture_in),
    .swap_in     (swap_in),
    .act_q       (act_q),
    .prod_q      (prod_q),
    .sum_q       (sum_q),
    .wgt_pass_q  (wgt_pass_q),
    .shadow_q    (shadow_q),
    .active_q    (active_q)
);

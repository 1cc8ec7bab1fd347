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

  // LOADS DUE
  // The product and sum are due one and two cycles after the PE's MAC
  // input, not after its own tag flops, so a tag flop stuck high shows up
  // as a product or sum that moves.
  typedef struct packed {
    logic act;
    logic prod;
    logic sum;
    logic pass;
    logic shadow;
    logic active;
  } pe_regs_t;

  logic     product_due_q;
  logic     sum_due_q;
  pe_regs_t loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_due_q <= 1'b0;
      sum_due_q     <= 1'b0;
      loaded_q      <= '0;
    end else begin
      product_due_q <= mac_in;
      sum_due_q <= product_due_q;
      loaded_q <= '{
          act: mac_in,
          prod: product_due_q,
          sum: sum_due_q,
          pass: wgt_valid_in,
          shadow: capture_in,
          active: swap_in
      };
    end
  end

  // REGISTERS MOVED
  logic     [      15:0] act_prev;
  logic     [      31:0] prod_prev;
  logic     [PSUM_W-1:0] sum_prev;
  logic     [      15:0] pass_prev;
  logic     [      15:0] shadow_prev;
  logic     [      15:0] active_prev;
  pe_regs_t              moved;

  always_ff @(posedge clk) begin
    act_prev    <= act_q;
    prod_prev   <= prod_q;
    sum_prev    <= sum_q;
    pass_prev   <= wgt_pass_q;
    shadow_prev <= shadow_q;
    active_prev <= active_q;
  end

  assign moved = '{
          act: act_q != act_prev,
          prod: prod_q != prod_prev,
          sum: sum_q != sum_prev,
          pass: wgt_pass_q != pass_prev,
          shadow: shadow_q != shadow_prev,
          active: active_q != active_prev
      };

  // HOLD
  // One property covers all six registers, because Verilator writes out the
  // code of every property once per instance, 1,024 times in the large
  // build. The message names the registers that moved.
  a_hold :
  assert property ((moved & ~loaded_q) == '0)
  else $error("moved without a load (act prod sum pass shadow active): %b", moved & ~loaded_q);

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

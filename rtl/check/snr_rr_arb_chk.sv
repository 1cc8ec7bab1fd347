// Assertions for snr_rr_arb.
module snr_rr_arb_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] gnt
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // GRANT SHAPE
  a_onehot :
  assert property ($onehot0(gnt));
  a_subset :
  assert property ((gnt & ~req) == '0);
  a_work_conserving :
  assert property ((req != '0) |-> (gnt != '0));

  // FAIRNESS
  // A waiting requester sees at most N-1 other grants taken before its own.
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!req[i] || (gnt[i] && advance)) begin
        wait_q <= '0;
      end else if (advance) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_fair :
    assert property (wait_q < WAIT_W'(N));
  end

endmodule

bind snr_rr_arb snr_rr_arb_chk #(
    .N(N)
) u_snr_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .gnt    (gnt)
);

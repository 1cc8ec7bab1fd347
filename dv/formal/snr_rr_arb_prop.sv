// Formal wrapper for snr_rr_arb: grant shape and a bound on the wait of every requester.
module snr_rr_arb_prop #(
    parameter  int unsigned N      = 3,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [N-1:0] gnt;

  snr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // GRANT SHAPE
  always_comb begin
    if (rst_n) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req) == '0);
      assert ((req == '0) || (gnt != '0));
    end
  end

  // WAIT BOUND
  // A requester that holds its request is passed over by at most N-1 taken
  // grants, so it is granted within N arbitration cycles. Cycles without
  // advance do not count, because the bank holds its arbiter during the
  // read half of a partial write.
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!req[i] || (gnt[i] && advance)) begin
        passed_q <= '0;
      end else if (advance) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (passed_q < WAIT_W'(N));
        if (passed_q == WAIT_W'(N - 1)) begin
          assert (req[i] ? gnt[i] : 1'b1);
        end
        cover (passed_q == WAIT_W'(N - 1) && req[i] && advance);
      end
    end
  end

endmodule

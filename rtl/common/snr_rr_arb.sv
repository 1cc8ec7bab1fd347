// Round-robin arbiter with a one-hot grant.
module snr_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,  // the grant was taken, move the priority
    output logic [N-1:0] gnt
);

  logic [N-1:0] mask_q;  // requesters after the last winner
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_plain;

  // PRIORITY PICK
  assign req_masked = req & mask_q;
  assign gnt_masked = req_masked & (~req_masked + 1'b1);
  assign gnt_plain  = req & (~req + 1'b1);
  assign gnt        = (req_masked != '0) ? gnt_masked : gnt_plain;

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (req != '0)) begin
      mask_q <= ~((gnt << 1) - 1'b1);
    end
  end

endmodule

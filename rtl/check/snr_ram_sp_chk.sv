// Assertions for snr_ram_sp.
module snr_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              ce,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  default clocking cb @(posedge clk);
  endclocking

  a_ce_known :
  assert property (!$isunknown(ce));
  a_access_known :
  assert property (ce |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (ce |-> (32'(addr) < DEPTH));

endmodule

bind snr_ram_sp snr_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_snr_ram_sp_chk (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);

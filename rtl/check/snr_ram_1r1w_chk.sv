// Assertions for snr_ram_1r1w.
module snr_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  default clocking cb @(posedge clk);
  endclocking

  a_enables_known :
  assert property (!$isunknown({we, re}));
  a_write_known :
  assert property (we |-> !$isunknown(waddr) && (32'(waddr) < DEPTH));
  a_read_known :
  assert property (re |-> !$isunknown(raddr) && (32'(raddr) < DEPTH));
  // The register-file macros return undefined data for a read of the word
  // written in the same cycle.
  a_no_collision :
  assert property (we && re |-> waddr != raddr);

endmodule

bind snr_ram_1r1w snr_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_snr_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

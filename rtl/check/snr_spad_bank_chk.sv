// Assertions for snr_spad_bank.
module snr_spad_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic bank_take,
    input logic rmw_hold,
    input logic acc_valid_q,
    input logic acc_merge_q,
    input logic ram_we
);

  default clocking cb @(posedge clk);
  endclocking

  // RAM CONTROLS ACROSS RESET
  // An access loaded while rst_n was high must still be presented at the
  // next edge when reset asserts in between, so these are not disabled in
  // reset. They fail if the stage valid or merge flop is cleared between edges.
  // verilator lint_off SYNCASYNCNET
  a_take_reaches_ram :
  assert property (disable iff (1'b0) rst_n && (bank_take || rmw_hold) |=> acc_valid_q);
  a_merge_reaches_ram :
  assert property (disable iff (1'b0) rst_n && rmw_hold |=> acc_merge_q && ram_we);
  a_no_access_untaken :
  assert property (disable iff (1'b0) rst_n && !bank_take && !rmw_hold |=> !acc_valid_q);
  a_ram_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !acc_valid_q && !acc_merge_q);
  // verilator lint_on SYNCASYNCNET

endmodule

bind snr_spad_bank snr_spad_bank_chk u_snr_spad_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank_take  (bank_take),
    .rmw_hold   (rmw_hold),
    .acc_valid_q(acc_valid_q),
    .acc_merge_q(acc_merge_q),
    .ram_we     (ram_we)
);

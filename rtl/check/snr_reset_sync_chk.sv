// Assertions for snr_reset_sync.
module snr_reset_sync_chk (
    input logic clk,
    input logic rst_in_n,
    input logic rst_out_n
);

  default clocking cb @(posedge clk);
  endclocking

  a_assert_with_input :
  assert property (!rst_in_n |-> !rst_out_n);
  a_release_after_two :
  assert property (rst_in_n && !rst_out_n && $past(rst_in_n) |=> rst_out_n);
  a_no_early_release :
  assert property ($rose(rst_out_n) |-> $past(rst_in_n));

endmodule

bind snr_reset_sync snr_reset_sync_chk u_snr_reset_sync_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);

// Assertions for snr_gemm_out: every row has a descriptor and every push finds room.
module snr_gemm_out_chk #(
    parameter int unsigned BANKS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             row_valid,
    input logic             desc_valid,
    input logic             desc_push,
    input logic             desc_ready,
    input logic [BANKS-1:0] skid_push,
    input logic [BANKS-1:0] skid_ready,
    input logic             grant,
    input logic             line_done,
    input logic             tile_done
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  a_row_has_desc :
  assert property (row_valid |-> desc_valid);
  a_desc_room :
  assert property (desc_push |-> desc_ready);
  a_skid_room :
  assert property ((skid_push & ~skid_ready) == '0);
  a_line_done :
  assert property (line_done == $past(grant));
  a_tile_done_line :
  assert property (tile_done |-> line_done);

endmodule

bind snr_gemm_out snr_gemm_out_chk #(
    .BANKS(BANKS)
) u_snr_gemm_out_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .row_valid (rq_out_row_valid),
    .desc_valid(desc_valid),
    .desc_push (stg_out_desc_valid),
    .desc_ready(desc_in_ready),
    .skid_push (skid_push),
    .skid_ready(skid_in_ready),
    .grant     (grant),
    .line_done (out_stg_line_done),
    .tile_done (out_ctl_tile_done)
);

// Assertions for snr_gemm: op port, scratchpad handshakes and the class window.
module snr_gemm_chk
  import snr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      cp_gemm_op_valid,
    input logic      gemm_cp_op_ready,
    input unit_op_t  cp_gemm_op,
    input logic      gemm_cp_rsp_valid,
    input unit_rsp_t gemm_cp_rsp,
    input logic      gemm_cp_busy,
    input logic      stg_spad_a_req_valid,
    input logic      spad_stg_a_req_ready,
    input spad_req_t stg_spad_a_req,
    input logic      stg_spad_b_req_valid,
    input logic      spad_stg_b_req_ready,
    input spad_req_t stg_spad_b_req,
    input logic      arr_spad_req_valid,
    input logic      spad_arr_req_ready,
    input spad_req_t arr_spad_req,
    input logic      gemm_cp_tile_done
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // OP IN FLIGHT
  logic              accept;
  logic              in_flight_q;
  spad_line_t        win_base_q;
  spad_line_t        win_limit_q;
  logic       [31:0] start_q;

  assign accept = cp_gemm_op_valid && gemm_cp_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
      win_base_q  <= '0;
      win_limit_q <= '0;
      start_q     <= '0;
    end else begin
      if (accept) begin
        in_flight_q <= 1'b1;
        win_base_q  <= cp_gemm_op.win_base;
        win_limit_q <= cp_gemm_op.win_limit;
        start_q     <= cp_gemm_op.start;
      end else if (gemm_cp_rsp_valid) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // OP PORT
  a_ready_idle :
  assert property (gemm_cp_op_ready |-> !gemm_cp_busy && !in_flight_q);
  a_busy_flight :
  assert property (gemm_cp_busy == in_flight_q);
  a_rsp_in_flight :
  assert property (gemm_cp_rsp_valid |-> in_flight_q);
  a_rsp_pulse :
  assert property (gemm_cp_rsp_valid |=> !gemm_cp_rsp_valid);
  a_rsp_status :
  assert property (gemm_cp_rsp_valid |-> gemm_cp_rsp.status != 2'd3);
  a_rsp_error_code :
  assert property (gemm_cp_rsp_valid |->
      ((gemm_cp_rsp.status == RSP_ERROR) == (gemm_cp_rsp.err != ERR_NONE)));
  a_rsp_error_clean :
  assert property (gemm_cp_rsp_valid && gemm_cp_rsp.status == RSP_ERROR |-> !gemm_cp_rsp.sat);
  a_rsp_next :
  assert property (gemm_cp_rsp_valid && gemm_cp_rsp.status != RSP_ERROR |->
      gemm_cp_rsp.next >= start_q);
  a_rsp_ctx :
  assert property (gemm_cp_rsp_valid |-> gemm_cp_rsp.ctx == '0);
  a_op_hold :
  assert property (cp_gemm_op_valid && !gemm_cp_op_ready |=> cp_gemm_op_valid && $stable(
      cp_gemm_op
  ));
  a_tile_in_flight :
  assert property (gemm_cp_tile_done |-> in_flight_q || $past(in_flight_q));

  // A response comes only once every write of the op has been granted.
  a_rsp_writes_done :
  assert property (gemm_cp_rsp_valid |-> !arr_spad_req_valid);
  a_rsp_reads_done :
  assert property (gemm_cp_rsp_valid |-> !stg_spad_a_req_valid && !stg_spad_b_req_valid);

  // SCRATCHPAD REQUESTS
  a_a_hold :
  assert property (stg_spad_a_req_valid && !spad_stg_a_req_ready |=>
      stg_spad_a_req_valid && $stable(
      stg_spad_a_req
  ));
  a_b_hold :
  assert property (stg_spad_b_req_valid && !spad_stg_b_req_ready |=>
      stg_spad_b_req_valid && $stable(
      stg_spad_b_req
  ));
  a_w_hold :
  assert property (arr_spad_req_valid && !spad_arr_req_ready |=> arr_spad_req_valid && $stable(
      arr_spad_req
  ));
  a_a_read :
  assert property (stg_spad_a_req_valid |-> !stg_spad_a_req.write);
  a_b_read :
  assert property (stg_spad_b_req_valid |-> !stg_spad_b_req.write);
  a_w_write :
  assert property (arr_spad_req_valid |-> arr_spad_req.write && arr_spad_req.mask != '0);

  // CLASS WINDOW
  a_a_window :
  assert property (stg_spad_a_req_valid |-> in_flight_q &&
      stg_spad_a_req.line >= win_base_q && stg_spad_a_req.line < win_limit_q);
  a_b_window :
  assert property (stg_spad_b_req_valid |-> in_flight_q &&
      stg_spad_b_req.line >= win_base_q && stg_spad_b_req.line < win_limit_q);
  a_w_window :
  assert property (arr_spad_req_valid |-> in_flight_q &&
      arr_spad_req.line >= win_base_q && arr_spad_req.line < win_limit_q);

  a_no_x :
  assert property (!$isunknown(
      {
        cp_gemm_op_valid,
        gemm_cp_op_ready,
        gemm_cp_rsp_valid,
        stg_spad_a_req_valid,
        stg_spad_b_req_valid,
        arr_spad_req_valid
      }
  ));

endmodule

bind snr_gemm snr_gemm_chk u_snr_gemm_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cp_gemm_op_valid    (cp_gemm_op_valid),
    .gemm_cp_op_ready    (gemm_cp_op_ready),
    .cp_gemm_op          (cp_gemm_op),
    .gemm_cp_rsp_valid   (gemm_cp_rsp_valid),
    .gemm_cp_rsp         (gemm_cp_rsp),
    .gemm_cp_busy        (gemm_cp_busy),
    .stg_spad_a_req_valid(stg_spad_a_req_valid),
    .spad_stg_a_req_ready(spad_stg_a_req_ready),
    .stg_spad_a_req      (stg_spad_a_req),
    .stg_spad_b_req_valid(stg_spad_b_req_valid),
    .spad_stg_b_req_ready(spad_stg_b_req_ready),
    .stg_spad_b_req      (stg_spad_b_req),
    .arr_spad_req_valid  (arr_spad_req_valid),
    .spad_arr_req_ready  (spad_arr_req_ready),
    .arr_spad_req        (arr_spad_req),
    .gemm_cp_tile_done   (gemm_cp_tile_done)
);

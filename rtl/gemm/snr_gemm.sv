// GEMM unit: op control, operand stager and matrix array.
module snr_gemm
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter int unsigned ARRAY = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // op port
    input  logic                      cp_gemm_op_valid,
    output logic                      gemm_cp_op_ready,
    input  unit_op_t                  cp_gemm_op,
    input  logic                      cp_gemm_stop,
    output logic                      gemm_cp_rsp_valid,
    output unit_rsp_t                 gemm_cp_rsp,
    // operand reads
    output logic                      stg_spad_a_req_valid,
    input  logic                      spad_stg_a_req_ready,
    output spad_req_t                 stg_spad_a_req,
    input  logic                      spad_stg_a_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_stg_a_rsp_data,
    output logic                      stg_spad_b_req_valid,
    input  logic                      spad_stg_b_req_ready,
    output spad_req_t                 stg_spad_b_req,
    input  logic                      spad_stg_b_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_stg_b_rsp_data,
    // output writes
    output logic                      arr_spad_req_valid,
    input  logic                      spad_arr_req_ready,
    output spad_req_t                 arr_spad_req,
    // status
    output logic                      gemm_cp_busy,
    output logic                      arr_cp_mac_active,
    output logic                      gemm_cp_tile_done
);

  localparam int unsigned VEC_W = ARRAY * 16;

  gemm_cfg_t              cfg;
  logic      [TILE_W-1:0] ctl_stg_first;
  logic                   ctl_stg_start;
  logic                   ctl_stg_stop;
  logic                   stg_ctl_done;
  logic      [TILE_W-1:0] stg_ctl_next;
  logic                   arr_ctl_idle;
  logic                   arr_ctl_sat;
  logic                   arr_ctl_tile_done;

  // CONTROL
  snr_gemm_ctl #(
      .ARRAY(ARRAY)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cp_gemm_op_valid (cp_gemm_op_valid),
      .gemm_cp_op_ready (gemm_cp_op_ready),
      .cp_gemm_op       (cp_gemm_op),
      .cp_gemm_stop     (cp_gemm_stop),
      .gemm_cp_rsp_valid(gemm_cp_rsp_valid),
      .gemm_cp_rsp      (gemm_cp_rsp),
      .gemm_cp_busy     (gemm_cp_busy),
      .gemm_cp_tile_done(gemm_cp_tile_done),
      .ctl_cfg          (cfg),
      .ctl_stg_first    (ctl_stg_first),
      .ctl_stg_start    (ctl_stg_start),
      .ctl_stg_stop     (ctl_stg_stop),
      .stg_ctl_done     (stg_ctl_done),
      .stg_ctl_next     (stg_ctl_next),
      .arr_ctl_idle     (arr_ctl_idle),
      .arr_ctl_sat      (arr_ctl_sat),
      .arr_ctl_tile_done(arr_ctl_tile_done)
  );

  // OPERAND STAGER
  logic                       arr_stg_line_done;
  logic                       stg_arr_desc_valid;
  gemm_out_desc_t             stg_arr_desc;
  logic           [VEC_W-1:0] stg_arr_act_s0;
  logic           [VEC_W-1:0] stg_arr_wgt_s0;
  logic                       stg_arr_swap_s0;
  logic           [ARRAY-1:0] stg_arr_capture_s0;
  logic                       stg_arr_acc_s0;
  logic                       stg_arr_kfirst_s0;
  logic                       stg_arr_out_s0;
  logic                       stg_arr_mac_s0;

  snr_stager #(
      .ARRAY(ARRAY)
  ) u_stager (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .ctl_stg_first       (ctl_stg_first),
      .ctl_stg_start       (ctl_stg_start),
      .ctl_stg_stop        (ctl_stg_stop),
      .stg_ctl_done        (stg_ctl_done),
      .stg_ctl_next        (stg_ctl_next),
      .stg_spad_a_req_valid(stg_spad_a_req_valid),
      .spad_stg_a_req_ready(spad_stg_a_req_ready),
      .stg_spad_a_req      (stg_spad_a_req),
      .spad_stg_a_rsp_valid(spad_stg_a_rsp_valid),
      .spad_stg_a_rsp_data (spad_stg_a_rsp_data),
      .stg_spad_b_req_valid(stg_spad_b_req_valid),
      .spad_stg_b_req_ready(spad_stg_b_req_ready),
      .stg_spad_b_req      (stg_spad_b_req),
      .spad_stg_b_rsp_valid(spad_stg_b_rsp_valid),
      .spad_stg_b_rsp_data (spad_stg_b_rsp_data),
      .arr_stg_line_done   (arr_stg_line_done),
      .stg_arr_desc_valid  (stg_arr_desc_valid),
      .stg_arr_desc        (stg_arr_desc),
      .stg_arr_act_s0      (stg_arr_act_s0),
      .stg_arr_wgt_s0      (stg_arr_wgt_s0),
      .stg_arr_swap_s0     (stg_arr_swap_s0),
      .stg_arr_capture_s0  (stg_arr_capture_s0),
      .stg_arr_acc_s0      (stg_arr_acc_s0),
      .stg_arr_kfirst_s0   (stg_arr_kfirst_s0),
      .stg_arr_out_s0      (stg_arr_out_s0),
      .stg_arr_mac_s0      (stg_arr_mac_s0)
  );

  // MATRIX ARRAY
  snr_array #(
      .ARRAY(ARRAY)
  ) u_array (
      .clk               (clk),
      .rst_n             (rst_n),
      .m0                (cfg.m0),
      .out_shift         (cfg.out_shift),
      .c_fmt             (cfg.c_fmt),
      .stg_arr_act_s0    (stg_arr_act_s0),
      .stg_arr_wgt_s0    (stg_arr_wgt_s0),
      .stg_arr_swap_s0   (stg_arr_swap_s0),
      .stg_arr_capture_s0(stg_arr_capture_s0),
      .stg_arr_acc_s0    (stg_arr_acc_s0),
      .stg_arr_kfirst_s0 (stg_arr_kfirst_s0),
      .stg_arr_out_s0    (stg_arr_out_s0),
      .stg_arr_mac_s0    (stg_arr_mac_s0),
      .stg_arr_desc_valid(stg_arr_desc_valid),
      .stg_arr_desc      (stg_arr_desc),
      .arr_stg_line_done (arr_stg_line_done),
      .arr_spad_req_valid(arr_spad_req_valid),
      .spad_arr_req_ready(spad_arr_req_ready),
      .arr_spad_req      (arr_spad_req),
      .arr_ctl_tile_done (arr_ctl_tile_done),
      .arr_ctl_sat       (arr_ctl_sat),
      .arr_ctl_idle      (arr_ctl_idle),
      .arr_cp_mac_active (arr_cp_mac_active)
  );

endmodule

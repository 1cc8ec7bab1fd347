// Operand stager: operand walks, scratchpad fetch, corner turn and slot sequencing.
module snr_stager
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY       = 8,
    parameter  int unsigned FETCH_DEPTH = 16,
    localparam int unsigned VEC_W       = ARRAY * 16
) (
    input logic clk,
    input logic rst_n,
    input gemm_cfg_t cfg,
    input logic [TILE_W-1:0] ctl_stg_first,
    input logic ctl_stg_start,
    input logic ctl_stg_stop,
    output logic stg_ctl_done,  // all slots issued, inputs drained
    output logic [TILE_W-1:0] stg_ctl_next,
    // scratchpad reads
    output logic stg_spad_a_req_valid,
    input logic spad_stg_a_req_ready,
    output spad_req_t stg_spad_a_req,
    input logic spad_stg_a_rsp_valid,
    input logic [LINE_BITS-1:0] spad_stg_a_rsp_data,
    output logic stg_spad_b_req_valid,
    input logic spad_stg_b_req_ready,
    output spad_req_t stg_spad_b_req,
    input logic spad_stg_b_rsp_valid,
    input logic [LINE_BITS-1:0] spad_stg_b_rsp_data,
    // array
    input logic arr_stg_line_done,
    output logic stg_arr_desc_valid,
    output gemm_out_desc_t stg_arr_desc,
    output logic [VEC_W-1:0] stg_arr_act_s0,
    output logic [VEC_W-1:0] stg_arr_wgt_s0,
    output logic stg_arr_swap_s0,
    output logic [ARRAY-1:0] stg_arr_capture_s0,
    output logic stg_arr_acc_s0,
    output logic stg_arr_kfirst_s0,
    output logic stg_arr_out_s0,
    output logic stg_arr_mac_s0
);

  logic turn_act;
  logic turn_wgt;
  logic slot_done;
  logic draining;

  assign turn_act = (cfg.mode == MODE_ATB);
  assign turn_wgt = (cfg.mode == MODE_ABT);
  // Once the last slot has issued, walks stop and whatever the fetch
  // units still hold or receive is dropped.
  assign draining = slot_done;

  // OPERAND A
  logic                    walk_a_valid;
  logic                    fetch_a_ready;
  gemm_entry_t             walk_a_entry;
  logic                    vec_a_valid;
  logic                    vec_a_ready;
  logic        [VEC_W-1:0] vec_a_data;
  logic                    vec_a_last;
  logic                    fetch_a_idle;

  snr_gemm_walk #(
      .ARRAY(ARRAY)
  ) u_walk_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_walk_start  (ctl_stg_start),
      .ctl_walk_abort  (draining),
      .cfg             (cfg),
      .opnd            (cfg.a),
      .outer_is_row    (1'b1),
      .rows_by_k       (turn_act),
      .extent          (cfg.m),
      .walk_fetch_valid(walk_a_valid),
      .fetch_walk_ready(fetch_a_ready),
      .walk_fetch_entry(walk_a_entry)
  );

  snr_gemm_fetch #(
      .ARRAY(ARRAY),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_a (
      .clk                 (clk),
      .rst_n               (rst_n),
      .opnd_int8           (cfg.a.int8),
      .opnd_shift          (cfg.a.shift),
      .walk_fetch_valid    (walk_a_valid),
      .fetch_walk_ready    (fetch_a_ready),
      .walk_fetch_entry    (walk_a_entry),
      .fetch_spad_req_valid(stg_spad_a_req_valid),
      .spad_fetch_req_ready(spad_stg_a_req_ready),
      .fetch_spad_req      (stg_spad_a_req),
      .spad_fetch_rsp_valid(spad_stg_a_rsp_valid),
      .spad_fetch_rsp_data (spad_stg_a_rsp_data),
      .fetch_vec_valid     (vec_a_valid),
      .vec_fetch_ready     (vec_a_ready),
      .fetch_vec_data      (vec_a_data),
      .fetch_vec_last      (vec_a_last),
      .fetch_idle          (fetch_a_idle)
  );

  // OPERAND B
  logic                    walk_b_valid;
  logic                    fetch_b_ready;
  gemm_entry_t             walk_b_entry;
  logic                    vec_b_valid;
  logic                    vec_b_ready;
  logic        [VEC_W-1:0] vec_b_data;
  logic                    vec_b_last;
  logic                    fetch_b_idle;

  snr_gemm_walk #(
      .ARRAY(ARRAY)
  ) u_walk_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_walk_start  (ctl_stg_start),
      .ctl_walk_abort  (draining),
      .cfg             (cfg),
      .opnd            (cfg.b),
      .outer_is_row    (1'b0),
      .rows_by_k       (!turn_wgt),
      .extent          (cfg.n),
      .walk_fetch_valid(walk_b_valid),
      .fetch_walk_ready(fetch_b_ready),
      .walk_fetch_entry(walk_b_entry)
  );

  snr_gemm_fetch #(
      .ARRAY(ARRAY),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_b (
      .clk                 (clk),
      .rst_n               (rst_n),
      .opnd_int8           (cfg.b.int8),
      .opnd_shift          (cfg.b.shift),
      .walk_fetch_valid    (walk_b_valid),
      .fetch_walk_ready    (fetch_b_ready),
      .walk_fetch_entry    (walk_b_entry),
      .fetch_spad_req_valid(stg_spad_b_req_valid),
      .spad_fetch_req_ready(spad_stg_b_req_ready),
      .fetch_spad_req      (stg_spad_b_req),
      .spad_fetch_rsp_valid(spad_stg_b_rsp_valid),
      .spad_fetch_rsp_data (spad_stg_b_rsp_data),
      .fetch_vec_valid     (vec_b_valid),
      .vec_fetch_ready     (vec_b_ready),
      .fetch_vec_data      (vec_b_data),
      .fetch_vec_last      (vec_b_last),
      .fetch_idle          (fetch_b_idle)
  );

  // CORNER TURN
  // A^T x B turns the activations and A x B^T the weights, never both, so
  // one turn serves either operand.
  logic             turn_in_valid;
  logic             turn_in_ready;
  logic [VEC_W-1:0] turn_in_data;
  logic             turn_in_last;
  logic             turn_out_valid;
  logic             turn_out_ready;
  logic [VEC_W-1:0] turn_out_data;

  assign turn_in_valid = turn_act ? vec_a_valid : (turn_wgt && vec_b_valid);
  assign turn_in_data  = turn_act ? vec_a_data : vec_b_data;
  assign turn_in_last  = turn_act ? vec_a_last : vec_b_last;

  snr_corner_turn #(
      .N(ARRAY),
      .W(16)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_turn_clear(draining || ctl_stg_start),
      .in_valid      (turn_in_valid && !draining),
      .in_ready      (turn_in_ready),
      .in_data       (turn_in_data),
      .in_last       (turn_in_last),
      .out_valid     (turn_out_valid),
      .out_ready     (turn_out_ready),
      .out_data      (turn_out_data)
  );

  // SLOTS
  logic             act_valid;
  logic             act_ready;
  logic [VEC_W-1:0] act_data;
  logic             wgt_valid;
  logic             wgt_ready;
  logic [VEC_W-1:0] wgt_data;

  assign act_valid      = turn_act ? turn_out_valid : vec_a_valid;
  assign act_data       = turn_act ? turn_out_data : vec_a_data;
  assign wgt_valid      = turn_wgt ? turn_out_valid : vec_b_valid;
  assign wgt_data       = turn_wgt ? turn_out_data : vec_b_data;
  assign turn_out_ready = turn_act ? act_ready : wgt_ready;
  assign vec_a_ready    = draining || (turn_act ? turn_in_ready : act_ready);
  assign vec_b_ready    = draining || (turn_wgt ? turn_in_ready : wgt_ready);

  snr_gemm_slot #(
      .ARRAY(ARRAY)
  ) u_slot (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctl_slot_first     (ctl_stg_first),
      .ctl_slot_start     (ctl_stg_start),
      .ctl_slot_stop      (ctl_stg_stop),
      .slot_ctl_done      (slot_done),
      .slot_ctl_next      (stg_ctl_next),
      .act_slot_valid     (act_valid),
      .slot_act_ready     (act_ready),
      .act_slot_data      (act_data),
      .wgt_slot_valid     (wgt_valid),
      .slot_wgt_ready     (wgt_ready),
      .wgt_slot_data      (wgt_data),
      .out_slot_line_done (arr_stg_line_done),
      .slot_out_desc_valid(stg_arr_desc_valid),
      .slot_out_desc      (stg_arr_desc),
      .slot_arr_act_s0    (stg_arr_act_s0),
      .slot_arr_wgt_s0    (stg_arr_wgt_s0),
      .slot_arr_swap_s0   (stg_arr_swap_s0),
      .slot_arr_capture_s0(stg_arr_capture_s0),
      .slot_arr_acc_s0    (stg_arr_acc_s0),
      .slot_arr_kfirst_s0 (stg_arr_kfirst_s0),
      .slot_arr_out_s0    (stg_arr_out_s0),
      .slot_arr_mac_s0    (stg_arr_mac_s0)
  );

  assign stg_ctl_done = slot_done && fetch_a_idle && fetch_b_idle;

endmodule

// Cover points of the test plan and the design review, bound into the block top.
module snr_cover
  import snr_pkg::*;
  import snr_cp_pkg::*;
  import snr_dma_pkg::*;
  import snr_vec_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter int unsigned ARRAY = 8
) (
    input logic clk,
    input logic rst_n,

    // HOST PORT
    input logic                          regs_live,
    input logic                          s_axil_awvalid,
    input logic            [AXIL_AW-1:0] s_axil_awaddr,
    input logic                          s_axil_arvalid,
    input logic                          reg_write,
    input logic            [AXIL_AW-1:0] reg_write_addr,
    input logic                          reg_write_strb0,
    input logic            [  IRQ_W-1:0] reg_write_data,
    input logic            [  IRQ_W-1:0] irq_status,
    input logic                          tt_prog_pending,
    input logic                          tt_prog_done,
    input tt_prog_status_e               tt_prog_status,
    input logic                          tt_cmd_busy,

    // JOBS
    input job_state_e                   train_state,
    input logic                         train_preempted,
    input logic                         train_commit_busy,
    input logic                         abort_write,
    input logic        [           3:0] infer_ring_write,
    input logic                         infer_advance,
    input logic        [RING_PTR_W-1:0] infer_head,
    input logic        [RING_PTR_W-1:0] infer_head_next,
    input logic        [RING_PTR_W-1:0] infer_slots,
    input logic        [           1:0] job_err_valid,
    input err_e                         job_err_code     [2],
    input logic        [           1:0] job_uncommitted,
    input logic                         seq_fire,
    input job_class_e                   seq_class,
    input logic        [ NUM_UNITS-1:0] seq_wait_mask,
    input logic        [ NUM_UNITS-1:0] seq_parked,
    input slot_state_e                  gemm_slot_state,
    input job_class_e                   gemm_slot_class,
    input outcome_e                     train_outcome,

    // VERSION TABLE
    input logic                        tt_commit,
    input logic       [TT_ENTRIES-1:0] tt_dirty,
    input logic                        tt_respond,
    input logic                        tt_absolute,
    input job_class_e                  tt_class,
    input logic                        tt_versioned,
    input err_e                        tt_error,
    input logic                        tt_pin,

    // DMA
    input logic [1:0] dma_stop,  // bit 0 load engine, bit 1 store engine
    input logic [ROW_BYTES_W-1:0] load_stop_offset,
    input logic [ROW_BYTES_W-1:0] store_stop_offset,
    input logic [1:0] dma_wr_err,
    input logic [1:0] engine_op_valid,  // bit 0 load engine, bit 1 store engine
    input logic [1:0] engine_op_ready,
    input logic [1:0] engine_op_class,
    input logic [1:0] engine_rsp_valid,
    input rsp_status_e load_rsp_status,
    input rsp_status_e store_rsp_status,

    // GEMM
    input logic       gemm_op_valid,
    input logic       gemm_op_ready,
    input op_gemm_t   gemm_op,
    input logic       gemm_rsp_valid,
    input unit_rsp_t  gemm_rsp,
    input gemm_mode_e gemm_mode,
    input logic       gemm_mac,

    // VECTOR UNIT
    input logic               vec_rsp_valid,
    input unit_rsp_t          vec_rsp,
    input vec_fn_e            vec_fn,
    input logic               vec_load_begin,
    input logic               vec_load_class,
    input logic               walk_causal,
    input logic               walk_row_load,
    input logic        [15:0] walk_row_count,
    input logic               norm_result_valid,
    input vec_fn_e            norm_fn,
    input red_result_t        norm_result,
    input logic               tidx_take,
    input logic               tidx_below,
    input logic               tidx_above,
    input logic        [ 1:0] tidx_policy,
    input logic               vec_loss_sat,

    // SCRATCHPAD AND UNIT CONCURRENCY
    input logic [ SPAD_PORTS-1:0] spad_head_valid,
    input logic [SPAD_BANK_W-1:0] spad_head_bank [SPAD_PORTS],
    input logic [  NUM_UNITS-1:0] unit_busy
);

  localparam int unsigned K_LOG2 = $clog2(ARRAY);

  default clocking @(posedge clk);
  endclocking

  // REGISTERS AND INTERRUPTS
  // The host drives no valid during reset, so a valid seen while the
  // register file is not yet live falls in the first cycles after reset.
  c_first_cycle_read :
  cover property (!regs_live && s_axil_arvalid);
  c_first_cycle_write :
  cover property (!regs_live && s_axil_awvalid);
  c_first_cycle_doorbell :
  cover property (!regs_live && s_axil_awvalid && (s_axil_awaddr == REG_INFER_RING + RING_TAIL));

  logic irq_clear;

  assign irq_clear = reg_write && (reg_write_addr == REG_IRQ_STATUS) && reg_write_strb0;

  c_irq_w1c_infer_done :
  cover property (irq_clear && reg_write_data[IRQ_INFER_DONE] && irq_status[IRQ_INFER_DONE]);
  c_irq_w1c_train_committed :
  cover property (irq_clear && reg_write_data[IRQ_TRAIN_COMMITTED] &&
                  irq_status[IRQ_TRAIN_COMMITTED]);
  c_irq_w1c_train_uncommitted :
  cover property (irq_clear && reg_write_data[IRQ_TRAIN_UNCOMMITTED] &&
                  irq_status[IRQ_TRAIN_UNCOMMITTED]);
  c_irq_w1c_error :
  cover property (irq_clear && reg_write_data[IRQ_ERROR] && irq_status[IRQ_ERROR]);

  c_irq_two_causes :
  cover property ($countones(irq_status) >= 2);

  c_tt_status_ok :
  cover property (tt_prog_pending && tt_prog_done && (tt_prog_status == TT_PROG_OK));
  c_tt_status_overlap :
  cover property (tt_prog_pending && tt_prog_done && (tt_prog_status == TT_PROG_OVERLAP));
  c_tt_status_bad :
  cover property (tt_prog_pending && tt_prog_done && (tt_prog_status == TT_PROG_BAD));
  c_tt_status_busy :
  cover property (tt_cmd_busy);

  // ERRORS
  // Codes that only one class can raise are covered for either class.
  logic error_train;
  logic error_infer;
  logic error_any;
  err_e error_code;

  assign error_train = job_err_valid[CLS_TRAIN];
  assign error_infer = job_err_valid[CLS_INFER];
  assign error_any   = error_train || error_infer;
  assign error_code  = error_infer ? job_err_code[CLS_INFER] : job_err_code[CLS_TRAIN];

  c_err_window_train :
  cover property (error_train && (job_err_code[CLS_TRAIN] == ERR_WINDOW));
  c_err_window_infer :
  cover property (error_infer && (job_err_code[CLS_INFER] == ERR_WINDOW));
  c_err_rd_resp_train :
  cover property (error_train && (job_err_code[CLS_TRAIN] == ERR_RD_RESP));
  c_err_rd_resp_infer :
  cover property (error_infer && (job_err_code[CLS_INFER] == ERR_RD_RESP));
  c_err_wr_resp :
  cover property (error_any && (error_code == ERR_WR_RESP));
  c_err_preload :
  cover property (error_any && (error_code == ERR_PRELOAD));
  c_err_bad_op :
  cover property (error_any && (error_code == ERR_BAD_OP));
  c_err_ver_write :
  cover property (error_any && (error_code == ERR_VER_WRITE));
  c_err_abs_read :
  cover property (error_any && (error_code == ERR_ABS_READ));
  c_err_bounds :
  cover property (error_any && (error_code == ERR_BOUNDS));
  c_err_entry :
  cover property (error_any && (error_code == ERR_ENTRY));
  c_err_no_table :
  cover property (error_any && (error_code == ERR_NO_TABLE));
  c_err_bad_table :
  cover property (error_any && (error_code == ERR_BAD_TABLE));
  c_err_class :
  cover property (error_any && (error_code == ERR_CLASS));

  c_infer_error_while_preempted :
  cover property (error_infer && train_preempted);
  c_step_uncommitted_write_error :
  cover property (job_uncommitted[CLS_TRAIN] && dma_wr_err[CLS_TRAIN]);

  // DMA ENGINE OCCUPANCY
  // Each engine answers in op order, so the class of an answer is the class
  // at the head of its queue. A stopped training answer counts towards the
  // records of the training context until a training op is taken again.
  localparam int unsigned ENGINE_LD = 0;
  localparam int unsigned ENGINE_ST = 1;

  logic [1:0] engine_two_held;
  logic [1:0] engine_held_train;
  logic [1:0] engine_held_infer;
  logic [1:0] engine_infer_behind_train;
  logic [1:0] engine_two_stopped;

  for (genvar e = 0; e < 2; e++) begin : g_engine
    logic [1:0] class_q;
    logic [1:0] count_q;
    logic [1:0] stopped_q;
    logic take, answer, stopped_train;
    rsp_status_e status;

    assign status = (e == ENGINE_LD) ? load_rsp_status : store_rsp_status;
    assign take = engine_op_valid[e] && engine_op_ready[e];
    assign answer = engine_rsp_valid[e] && (count_q != '0);
    assign stopped_train = answer && (status == RSP_STOPPED) && (class_q[0] == CLS_TRAIN);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_q   <= '0;
        count_q   <= '0;
        stopped_q <= '0;
      end else begin
        logic [1:0] queue;
        logic [1:0] count;
        queue = class_q;
        count = count_q;
        if (answer) begin
          queue = {1'b0, queue[1]};
          count = count - 1'b1;
        end
        if (take && (count < 2'd2)) begin
          queue[count[0]] = engine_op_class[e];
          count = count + 1'b1;
        end
        class_q <= queue;
        count_q <= count;
        if (take && (engine_op_class[e] == CLS_TRAIN)) begin
          stopped_q <= '0;
        end else if (stopped_train && (stopped_q != 2'd3)) begin
          stopped_q <= stopped_q + 1'b1;
        end
      end
    end

    assign engine_two_held[e] = count_q == 2'd2;
    assign engine_held_train[e] = ((count_q != '0) && (class_q[0] == CLS_TRAIN)) ||
        ((count_q == 2'd2) && (class_q[1] == CLS_TRAIN));
    assign engine_held_infer[e] = ((count_q != '0) && (class_q[0] == CLS_INFER)) ||
        ((count_q == 2'd2) && (class_q[1] == CLS_INFER));
    assign engine_infer_behind_train[e] = take && (engine_op_class[e] == CLS_INFER) &&
        engine_held_train[e];
    assign engine_two_stopped[e] = stopped_q == 2'd2;
  end

  c_load_holds_two :
  cover property (engine_two_held[ENGINE_LD]);
  c_store_holds_two :
  cover property (engine_two_held[ENGINE_ST]);
  // The load engine's case is covered in the DMA checker by its unit
  // testbench. Reads return in order under one ID, so at the top level an
  // inference job's descriptor read follows the training load's data.
  c_store_infer_behind_train :
  cover property (engine_infer_behind_train[ENGINE_ST]);
  c_load_two_stopped :
  cover property (engine_two_stopped[ENGINE_LD]);
  c_store_two_stopped :
  cover property (engine_two_stopped[ENGINE_ST]);

  // A write error response of a class whose stores have all answered.
  logic [1:0] wr_err_q;
  logic [1:0] wr_err_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_q <= '0;
    end else begin
      wr_err_q <= dma_wr_err;
    end
  end

  assign wr_err_rise = dma_wr_err & ~wr_err_q;

  c_late_write_error :
  cover property ((wr_err_rise[CLS_TRAIN] && !engine_held_train[ENGINE_ST]) ||
                  (wr_err_rise[CLS_INFER] && !engine_held_infer[ENGINE_ST]));

  // COMMIT, ABORT AND PREEMPTION
  logic pin_read;

  assign pin_read = tt_respond && !tt_absolute && tt_versioned && (tt_class == CLS_INFER) &&
      (tt_error == ERR_NONE);

  c_commit_three_entries :
  cover property (tt_commit && ($countones(tt_dirty) >= 3));
  c_pin_version0 :
  cover property (pin_read && !tt_pin);
  c_pin_version1 :
  cover property (pin_read && tt_pin);

  c_abort_before_commit :
  cover property (abort_write && (train_state == JOB_RUN));
  c_abort_in_commit_drain :
  cover property (abort_write && (train_state == JOB_COMMIT));
  c_abort_in_flip :
  cover property (abort_write && (train_state == JOB_FINAL));
  c_abort_preempted :
  cover property (abort_write && train_preempted);

  // Doorbells in the situations that the latency tests measure.
  c_doorbell_during_train_gemm :
  cover property (infer_ring_write[3] && (gemm_slot_state == SLOT_RUN) &&
                  (gemm_slot_class == CLS_TRAIN));
  c_doorbell_during_write_back :
  cover property (infer_ring_write[3] && engine_held_train[ENGINE_ST]);
  c_doorbell_in_commit_drain :
  cover property (infer_ring_write[3] && train_commit_busy);
  c_doorbell_after_flip :
  cover property (infer_ring_write[3] && (train_state == JOB_STATUS) &&
                  (train_outcome == OUT_COMMITTED));
  c_ring_wrap_preempted :
  cover property (infer_advance && (((infer_head ^ infer_head_next) & infer_slots) != '0) &&
                  train_preempted);
  c_infer_waits_past_parked_load :
  cover property (seq_fire && (seq_class == CLS_INFER) && seq_wait_mask[UNIT_LD] &&
                  seq_parked[UNIT_LD]);
  c_infer_waits_past_parked_store :
  cover property (seq_fire && (seq_class == CLS_INFER) && seq_wait_mask[UNIT_ST] &&
                  seq_parked[UNIT_ST]);

  // DMA
  // Where the issuing op of an engine stops, as an offset into its row.
  c_dma_stop_in_row :
  cover property ((dma_stop[ENGINE_LD] && (load_stop_offset != '0)) ||
                  (dma_stop[ENGINE_ST] && (store_stop_offset != '0)));
  c_dma_stop_at_row_end :
  cover property ((dma_stop[ENGINE_LD] && (load_stop_offset == '0)) ||
                  (dma_stop[ENGINE_ST] && (store_stop_offset == '0)));

  // GEMM
  c_gemm_k_partial :
  cover property (gemm_op_valid && gemm_op_ready && (gemm_op.k[K_LOG2-1:0] != '0));
  c_gemm_saturation :
  cover property (gemm_rsp_valid && gemm_rsp.sat);

  // A MAC run of four blocks crosses three corner-turn swaps without a bubble.
  localparam int unsigned RUN_W = $clog2(4 * ARRAY + 1);
  localparam logic [RUN_W-1:0] FULL_RUN = RUN_W'(4 * ARRAY);

  logic [RUN_W-1:0] mac_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_run_q <= '0;
    end else if (!gemm_mac) begin
      mac_run_q <= '0;
    end else if (mac_run_q != FULL_RUN) begin
      mac_run_q <= mac_run_q + 1'b1;
    end
  end

  c_full_rate_ab :
  cover property ((mac_run_q == FULL_RUN) && (gemm_mode == MODE_AB));
  c_full_rate_atb :
  cover property ((mac_run_q == FULL_RUN) && (gemm_mode == MODE_ATB));
  c_full_rate_abt :
  cover property ((mac_run_q == FULL_RUN) && (gemm_mode == MODE_ABT));

  // VECTOR UNIT
  logic vec_sat;

  assign vec_sat = vec_rsp_valid && vec_rsp.sat;

  c_vec_sat_add :
  cover property (vec_sat && (vec_fn == VEC_ADD));
  c_vec_sat_sub :
  cover property (vec_sat && (vec_fn == VEC_SUB));
  c_vec_sat_mul :
  cover property (vec_sat && (vec_fn == VEC_MUL));
  c_vec_sat_scale :
  cover property (vec_sat && (vec_fn == VEC_SCALE));
  c_vec_sat_convert :
  cover property (vec_sat && (vec_fn == VEC_CONVERT));

  c_causal_row_one :
  cover property (walk_causal && walk_row_load && (walk_row_count == 16'd1));
  c_causal_row_none :
  cover property (walk_causal && walk_row_load && (walk_row_count == '0));
  c_ln_zero_variance :
  cover property (norm_result_valid && (norm_fn == VEC_LN_FWD) && (norm_result.pass == 2'd0) &&
                  (norm_result.min == norm_result.max));

  c_gelu_below_zero :
  cover property (tidx_take && (vec_fn == VEC_GELU) && tidx_below &&
                  (tidx_policy == 2'(TPOL_ZERO)));
  c_gelu_above_identity :
  cover property (tidx_take && (vec_fn == VEC_GELU) && tidx_above &&
                  (tidx_policy == 2'(TPOL_IDENT)));

  c_loss_saturated :
  cover property (vec_loss_sat);
  c_infer_load_over_stopped_train :
  cover property (vec_load_begin && (vec_load_class == CLS_INFER) && seq_parked[UNIT_VEC]);

  // SCRATCHPAD BANK CONFLICTS
  // Two slice heads that wait for the same bank in the same cycle, for
  // every pair of ports.
  function automatic logic bank_conflict(input spad_port_e first, input spad_port_e second);
    return spad_head_valid[first] && spad_head_valid[second] &&
        (spad_head_bank[first] == spad_head_bank[second]);
  endfunction

  c_conflict_stg_a_stg_b :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_STG_B));
  c_conflict_stg_a_arr_w :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_ARR_W));
  c_conflict_stg_a_vec_r :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_VEC_R));
  c_conflict_stg_a_vec_w :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_VEC_W));
  c_conflict_stg_a_opt_r :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_OPT_R));
  c_conflict_stg_a_opt_w :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_OPT_W));
  c_conflict_stg_a_dma_r :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_DMA_R));
  c_conflict_stg_a_dma_w :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_DMA_W));
  c_conflict_stg_a_cp_r :
  cover property (bank_conflict(SPAD_PORT_STG_A, SPAD_PORT_CP_R));
  c_conflict_stg_b_arr_w :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_ARR_W));
  c_conflict_stg_b_vec_r :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_VEC_R));
  c_conflict_stg_b_vec_w :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_VEC_W));
  c_conflict_stg_b_opt_r :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_OPT_R));
  c_conflict_stg_b_opt_w :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_OPT_W));
  c_conflict_stg_b_dma_r :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_DMA_R));
  c_conflict_stg_b_dma_w :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_DMA_W));
  c_conflict_stg_b_cp_r :
  cover property (bank_conflict(SPAD_PORT_STG_B, SPAD_PORT_CP_R));
  c_conflict_arr_w_vec_r :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_VEC_R));
  c_conflict_arr_w_vec_w :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_VEC_W));
  c_conflict_arr_w_opt_r :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_OPT_R));
  c_conflict_arr_w_opt_w :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_OPT_W));
  c_conflict_arr_w_dma_r :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_DMA_R));
  c_conflict_arr_w_dma_w :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_DMA_W));
  c_conflict_arr_w_cp_r :
  cover property (bank_conflict(SPAD_PORT_ARR_W, SPAD_PORT_CP_R));
  c_conflict_vec_r_vec_w :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_VEC_W));
  c_conflict_vec_r_opt_r :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_OPT_R));
  c_conflict_vec_r_opt_w :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_OPT_W));
  c_conflict_vec_r_dma_r :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_DMA_R));
  c_conflict_vec_r_dma_w :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_DMA_W));
  c_conflict_vec_r_cp_r :
  cover property (bank_conflict(SPAD_PORT_VEC_R, SPAD_PORT_CP_R));
  c_conflict_vec_w_opt_r :
  cover property (bank_conflict(SPAD_PORT_VEC_W, SPAD_PORT_OPT_R));
  c_conflict_vec_w_opt_w :
  cover property (bank_conflict(SPAD_PORT_VEC_W, SPAD_PORT_OPT_W));
  c_conflict_vec_w_dma_r :
  cover property (bank_conflict(SPAD_PORT_VEC_W, SPAD_PORT_DMA_R));
  c_conflict_vec_w_dma_w :
  cover property (bank_conflict(SPAD_PORT_VEC_W, SPAD_PORT_DMA_W));
  c_conflict_vec_w_cp_r :
  cover property (bank_conflict(SPAD_PORT_VEC_W, SPAD_PORT_CP_R));
  c_conflict_opt_r_opt_w :
  cover property (bank_conflict(SPAD_PORT_OPT_R, SPAD_PORT_OPT_W));
  c_conflict_opt_r_dma_r :
  cover property (bank_conflict(SPAD_PORT_OPT_R, SPAD_PORT_DMA_R));
  c_conflict_opt_r_dma_w :
  cover property (bank_conflict(SPAD_PORT_OPT_R, SPAD_PORT_DMA_W));
  c_conflict_opt_r_cp_r :
  cover property (bank_conflict(SPAD_PORT_OPT_R, SPAD_PORT_CP_R));
  c_conflict_opt_w_dma_r :
  cover property (bank_conflict(SPAD_PORT_OPT_W, SPAD_PORT_DMA_R));
  c_conflict_opt_w_dma_w :
  cover property (bank_conflict(SPAD_PORT_OPT_W, SPAD_PORT_DMA_W));
  c_conflict_opt_w_cp_r :
  cover property (bank_conflict(SPAD_PORT_OPT_W, SPAD_PORT_CP_R));
  c_conflict_dma_r_dma_w :
  cover property (bank_conflict(SPAD_PORT_DMA_R, SPAD_PORT_DMA_W));
  c_conflict_dma_r_cp_r :
  cover property (bank_conflict(SPAD_PORT_DMA_R, SPAD_PORT_CP_R));
  c_conflict_dma_w_cp_r :
  cover property (bank_conflict(SPAD_PORT_DMA_W, SPAD_PORT_CP_R));

  // EXECUTION UNITS BUSY TOGETHER
  function automatic logic both_busy(input unit_e first, input unit_e second);
    return unit_busy[first] && unit_busy[second];
  endfunction

  c_busy_ld_gemm :
  cover property (both_busy(UNIT_LD, UNIT_GEMM));
  c_busy_ld_vec :
  cover property (both_busy(UNIT_LD, UNIT_VEC));
  c_busy_ld_opt :
  cover property (both_busy(UNIT_LD, UNIT_OPT));
  c_busy_ld_st :
  cover property (both_busy(UNIT_LD, UNIT_ST));
  c_busy_gemm_vec :
  cover property (both_busy(UNIT_GEMM, UNIT_VEC));
  c_busy_gemm_opt :
  cover property (both_busy(UNIT_GEMM, UNIT_OPT));
  c_busy_gemm_st :
  cover property (both_busy(UNIT_GEMM, UNIT_ST));
  c_busy_vec_opt :
  cover property (both_busy(UNIT_VEC, UNIT_OPT));
  c_busy_vec_st :
  cover property (both_busy(UNIT_VEC, UNIT_ST));
  c_busy_opt_st :
  cover property (both_busy(UNIT_OPT, UNIT_ST));

  // Fields the cover points do not look at.
  logic unused_cover;
  assign unused_cover = ^{infer_ring_write[2:0], job_uncommitted[CLS_INFER], seq_wait_mask[3:1],
                          seq_parked[3], seq_parked[1], gemm_op.rsvd, gemm_op.rsvd14, gemm_op.m,
                          gemm_op.n, gemm_op.m0, gemm_op.out_fmt, gemm_op.out_shift, gemm_op.a,
                          gemm_op.b, gemm_op.c, gemm_rsp, vec_rsp, norm_result.sum_a,
                          norm_result.sum_b};

endmodule

bind snr_npu_top snr_cover #(
    .ARRAY(ARRAY)
) u_snr_cover (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .regs_live        (u_cp.u_regs.live_q),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_arvalid   (s_axil_arvalid),
    .reg_write        (u_cp.u_regs.wr_fire),
    .reg_write_addr   (u_cp.u_regs.wr_addr),
    .reg_write_strb0  (u_cp.u_regs.w_strb_q[0]),
    .reg_write_data   (u_cp.u_regs.w_data_q[3:0]),
    .irq_status       (u_cp.u_regs.irq_status_q),
    .tt_prog_pending  (u_cp.u_regs.tt_pending_q),
    .tt_prog_done     (tt_cp_prog_done),
    .tt_prog_status   (tt_cp_prog_status),
    .tt_cmd_busy      (u_cp.u_regs.tt_cmd_busy),
    .train_state      (u_cp.job_state[0]),
    .train_preempted  (u_cp.train_preempted),
    .train_commit_busy(u_cp.job_commit_busy[0]),
    .abort_write      (u_cp.reg_abort_req),
    .infer_ring_write (u_cp.reg_ring_we[1]),
    .infer_advance    (u_cp.job_ring_advance[1]),
    .infer_head       (u_cp.g_class[1].u_ring.head_q),
    .infer_head_next  (u_cp.g_class[1].u_ring.head_d),
    .infer_slots      (u_cp.g_class[1].u_ring.slots),
    .job_err_valid    (u_cp.job_err_valid),
    .job_err_code     (u_cp.job_err_code),
    .job_uncommitted  (u_cp.job_uncommitted),
    .seq_fire         (u_cp.u_seq.fire),
    .seq_class        (u_cp.u_seq.icls),
    .seq_wait_mask    (u_cp.u_seq.wait_mask),
    .seq_parked       (u_cp.u_seq.parked_q),
    .gemm_slot_state  (u_cp.seq_slot_state[1]),
    .gemm_slot_class  (u_cp.seq_slot_cls[1]),
    .train_outcome    (u_cp.g_class[0].u_job.outcome_q),
    .tt_commit        (cp_tt_commit),
    .tt_dirty         (tt_cp_dirty),
    .tt_respond       (u_tvt.respond),
    .tt_absolute      (u_tvt.req_q.absolute),
    .tt_class         (u_tvt.req_q.cls),
    .tt_versioned     (u_tvt.versioned),
    .tt_error         (u_tvt.resolve_err),
    .tt_pin           (u_tvt.look_pin_q),
    .dma_stop         ({u_dma.u_store_op.agen_stopped, u_dma.u_load_op.agen_stopped}),
    .load_stop_offset (u_dma.u_load_op.agen_pos_offset),
    .store_stop_offset(u_dma.u_store_op.agen_pos_offset),
    .dma_wr_err       (dma_cp_wr_err),
    .engine_op_valid  ({cp_st_op_valid, cp_ld_op_valid}),
    .engine_op_ready  ({st_cp_op_ready, ld_cp_op_ready}),
    .engine_op_class  ({cp_st_op.cls, cp_ld_op.cls}),
    .engine_rsp_valid ({st_cp_rsp_valid, ld_cp_rsp_valid}),
    .load_rsp_status  (ld_cp_rsp.status),
    .store_rsp_status (st_cp_rsp.status),
    .gemm_op_valid    (cp_gemm_op_valid),
    .gemm_op_ready    (gemm_cp_op_ready),
    .gemm_op          (cp_gemm_op.op.body),
    .gemm_rsp_valid   (gemm_cp_rsp_valid),
    .gemm_rsp         (gemm_cp_rsp),
    .gemm_mode        (u_gemm.u_stager.cfg.mode),
    .gemm_mac         (u_gemm.u_stager.stg_arr_mac_s0),
    .vec_rsp_valid    (vec_cp_rsp_valid),
    .vec_rsp          (vec_cp_rsp),
    .vec_fn           (u_vec.fn),
    .vec_load_begin   (u_vec.u_ctrl.load_begin),
    .vec_load_class   (u_vec.u_ctrl.cls),
    .walk_causal      (u_vec.u_seq.u_walk.causal),
    .walk_row_load    (u_vec.u_seq.u_walk.b1_move),
    .walk_row_count   (u_vec.u_seq.u_walk.b1_count),
    .norm_result_valid(u_vec.u_norm.result_valid),
    .norm_fn          (u_vec.u_norm.fn),
    .norm_result      (u_vec.u_norm.result),
    .tidx_take        (u_vec.g_lane[0].u_lane.u_tidx.en),
    .tidx_below       (u_vec.g_lane[0].u_lane.u_tidx.below),
    .tidx_above       (u_vec.g_lane[0].u_lane.u_tidx.above),
    .tidx_policy      (u_vec.g_lane[0].u_lane.u_tidx.policy),
    .vec_loss_sat     (vec_cp_loss_sat),
    .spad_head_valid  (u_spad.head_valid),
    .spad_head_bank   (u_spad.head_bank),
    .unit_busy        ({st_cp_busy, opt_cp_busy, vec_cp_busy, gemm_cp_busy, ld_cp_busy})
);

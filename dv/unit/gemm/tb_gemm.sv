// Testbench wrapper: snr_gemm with flat ports, served by the C++ scratchpad model or by snr_spad.
module tb_gemm
  import snr_pkg::*;
#(
    parameter int unsigned ARRAY      = 8,
    parameter int unsigned SPAD_BYTES = 256 * 1024
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   use_rtl_spad,       // 1: snr_spad serves the unit
    // op port
    input  logic                   op_valid,
    output logic                   op_ready,
    input  logic [  LINE_BITS-1:0] op_line,
    input  logic [           31:0] op_start,
    input  logic [SPAD_LINE_W-1:0] op_win_base,
    input  logic [SPAD_LINE_W-1:0] op_win_limit,
    input  logic                   op_cls,
    input  logic                   stop,
    output logic                   rsp_valid,
    output logic [            1:0] rsp_status,
    output logic [           31:0] rsp_next,
    output logic [            7:0] rsp_ctx,
    output logic [            7:0] rsp_err,
    output logic                   rsp_sat,
    // unit requests, and the ready each one saw
    output logic                   a_req_valid,
    output logic                   a_req_ready,
    output logic [SPAD_LINE_W-1:0] a_req_line,
    output logic                   a_req_write,
    output logic                   b_req_valid,
    output logic                   b_req_ready,
    output logic [SPAD_LINE_W-1:0] b_req_line,
    output logic                   b_req_write,
    output logic                   w_req_valid,
    output logic                   w_req_ready,
    output logic [SPAD_LINE_W-1:0] w_req_line,
    output logic                   w_req_write,
    output logic [ LINE_BYTES-1:0] w_req_mask,
    output logic [  LINE_BITS-1:0] w_req_data,
    // C++ scratchpad model
    input  logic                   model_a_ready,
    input  logic                   model_a_rsp_valid,
    input  logic [  LINE_BITS-1:0] model_a_rsp_data,
    input  logic                   model_b_ready,
    input  logic                   model_b_rsp_valid,
    input  logic [  LINE_BITS-1:0] model_b_rsp_data,
    input  logic                   model_w_ready,
    // snr_spad loader and reader, on the DMA ports
    input  logic                   load_valid,
    output logic                   load_ready,
    input  logic [SPAD_LINE_W-1:0] load_line,
    input  logic [  LINE_BITS-1:0] load_data,
    input  logic                   read_valid,
    output logic                   read_ready,
    input  logic [SPAD_LINE_W-1:0] read_line,
    output logic                   read_rsp_valid,
    output logic [  LINE_BITS-1:0] read_rsp_data,
    // status
    output logic                   busy,
    output logic                   mac_active,
    output logic                   tile_done,
    // datapath register changes since the last clear
    input  logic                   toggle_clear,
    output logic [   ARRAY*32-1:0] col_toggles,
    output logic [           31:0] all_toggles
);

  unit_op_t                  op;
  unit_rsp_t                 rsp;
  spad_req_t                 a_req;
  spad_req_t                 b_req;
  spad_req_t                 w_req;
  logic                      a_rsp_valid;
  logic                      b_rsp_valid;
  logic      [LINE_BITS-1:0] a_rsp_data;
  logic      [LINE_BITS-1:0] b_rsp_data;

  always_comb begin
    op           = '0;
    op.op        = op_line_t'(op_line);
    op.cls       = job_class_e'(op_cls);
    op.start     = op_start;
    op.ctx       = '0;
    op.win_base  = op_win_base;
    op.win_limit = op_win_limit;
  end

  snr_gemm #(
      .ARRAY(ARRAY)
  ) u_gemm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_gemm_op_valid    (op_valid),
      .gemm_cp_op_ready    (op_ready),
      .cp_gemm_op          (op),
      .cp_gemm_stop        (stop),
      .gemm_cp_rsp_valid   (rsp_valid),
      .gemm_cp_rsp         (rsp),
      .stg_spad_a_req_valid(a_req_valid),
      .spad_stg_a_req_ready(a_req_ready),
      .stg_spad_a_req      (a_req),
      .spad_stg_a_rsp_valid(a_rsp_valid),
      .spad_stg_a_rsp_data (a_rsp_data),
      .stg_spad_b_req_valid(b_req_valid),
      .spad_stg_b_req_ready(b_req_ready),
      .stg_spad_b_req      (b_req),
      .spad_stg_b_rsp_valid(b_rsp_valid),
      .spad_stg_b_rsp_data (b_rsp_data),
      .arr_spad_req_valid  (w_req_valid),
      .spad_arr_req_ready  (w_req_ready),
      .arr_spad_req        (w_req),
      .gemm_cp_busy        (busy),
      .arr_cp_mac_active   (mac_active),
      .gemm_cp_tile_done   (tile_done)
  );

  // SCRATCHPAD
  logic      [SPAD_PORTS-1:0] port_valid;
  logic      [SPAD_PORTS-1:0] port_ready;
  spad_req_t                  port_req       [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] port_rsp_valid;
  logic      [ LINE_BITS-1:0] port_rsp_data  [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] port_idle;

  always_comb begin
    port_valid = '0;
    for (int p = 0; p < SPAD_PORTS; p++) begin
      port_req[p] = '0;
    end
    port_valid[SPAD_PORT_STG_A] = use_rtl_spad && a_req_valid;
    port_req[SPAD_PORT_STG_A] = a_req;
    port_valid[SPAD_PORT_STG_B] = use_rtl_spad && b_req_valid;
    port_req[SPAD_PORT_STG_B] = b_req;
    port_valid[SPAD_PORT_ARR_W] = use_rtl_spad && w_req_valid;
    port_req[SPAD_PORT_ARR_W] = w_req;
    port_valid[SPAD_PORT_DMA_W] = load_valid;
    port_req[SPAD_PORT_DMA_W] = '{line: load_line, write: 1'b1, mask: '1, data: load_data};
    port_valid[SPAD_PORT_DMA_R] = read_valid;
    port_req[SPAD_PORT_DMA_R].line = read_line;
  end

  snr_spad #(
      .SPAD_BYTES(SPAD_BYTES)
  ) u_spad (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_spad_req_valid(port_valid),
      .spad_port_req_ready(port_ready),
      .port_spad_req      (port_req),
      .spad_port_rsp_valid(port_rsp_valid),
      .spad_port_rsp_data (port_rsp_data),
      .spad_port_req_idle (port_idle)
  );

  assign a_req_ready    = use_rtl_spad ? port_ready[SPAD_PORT_STG_A] : model_a_ready;
  assign b_req_ready    = use_rtl_spad ? port_ready[SPAD_PORT_STG_B] : model_b_ready;
  assign w_req_ready    = use_rtl_spad ? port_ready[SPAD_PORT_ARR_W] : model_w_ready;
  assign a_rsp_valid    = use_rtl_spad ? port_rsp_valid[SPAD_PORT_STG_A] : model_a_rsp_valid;
  assign a_rsp_data     = use_rtl_spad ? port_rsp_data[SPAD_PORT_STG_A] : model_a_rsp_data;
  assign b_rsp_valid    = use_rtl_spad ? port_rsp_valid[SPAD_PORT_STG_B] : model_b_rsp_valid;
  assign b_rsp_data     = use_rtl_spad ? port_rsp_data[SPAD_PORT_STG_B] : model_b_rsp_data;
  assign load_ready     = port_ready[SPAD_PORT_DMA_W];
  assign read_ready     = port_ready[SPAD_PORT_DMA_R];
  assign read_rsp_valid = port_rsp_valid[SPAD_PORT_DMA_R];
  assign read_rsp_data  = port_rsp_data[SPAD_PORT_DMA_R];

  assign rsp_status     = rsp.status;
  assign rsp_next       = rsp.next;
  assign rsp_ctx        = rsp.ctx;
  assign rsp_err        = rsp.err;
  assign rsp_sat        = rsp.sat;
  assign a_req_line     = a_req.line;
  assign a_req_write    = a_req.write;
  assign b_req_line     = b_req.line;
  assign b_req_write    = b_req.write;
  assign w_req_line     = w_req.line;
  assign w_req_write    = w_req.write;
  assign w_req_mask     = w_req.mask;
  assign w_req_data     = w_req.data;

  // TOGGLE COUNT
  // Counts the datapath registers of the array that change value in each
  // cycle. A column counts the activation, product and partial sum of its
  // PEs, its accumulator ring head and its requantizer output. The total
  // adds the PE weights, the last skew stages and the de-skewed row.
  localparam int unsigned PSUM_W = 32 + $clog2(ARRAY);

  logic [ARRAY-1:0][ARRAY*3+1:0] col_changed;
  logic [ARRAY-1:0][ARRAY*3-1:0] weight_changed;
  logic [ARRAY-1:0][        1:0] skew_changed;

  for (genvar n = 0; n < ARRAY; n++) begin : g_watch_col
    logic [ACC_W-1:0] ring_prev;
    logic [     31:0] value_prev;
    logic [     15:0] row_act_prev;
    logic [     15:0] col_wgt_prev;

    always_ff @(posedge clk) begin
      ring_prev    <= u_gemm.u_array.g_col[n].u_acc.ring_q[0];
      value_prev   <= u_gemm.u_array.g_col[n].u_requant.value_q;
      row_act_prev <= u_gemm.u_array.row_act[n];
      col_wgt_prev <= u_gemm.u_array.col_wgt[n];
    end

    assign col_changed[n][ARRAY*3] = (u_gemm.u_array.g_col[n].u_acc.ring_q[0] != ring_prev);
    assign col_changed[n][ARRAY*3+1] = (u_gemm.u_array.g_col[n].u_requant.value_q != value_prev);
    assign skew_changed[n] = {
      u_gemm.u_array.row_act[n] != row_act_prev, u_gemm.u_array.col_wgt[n] != col_wgt_prev
    };

    for (genvar k = 0; k < ARRAY; k++) begin : g_watch_pe
      logic [      15:0] act_prev;
      logic [      31:0] prod_prev;
      logic [PSUM_W-1:0] sum_prev;
      logic [      15:0] pass_prev;
      logic [      15:0] shadow_prev;
      logic [      15:0] active_prev;

      always_ff @(posedge clk) begin
        act_prev    <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.act_q;
        prod_prev   <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.prod_q;
        sum_prev    <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.sum_q;
        pass_prev   <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.wgt_pass_q;
        shadow_prev <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.shadow_q;
        active_prev <= u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.active_q;
      end

      assign col_changed[n][k*3+:3] = {
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.act_q != act_prev,
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.prod_q != prod_prev,
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.sum_q != sum_prev
      };
      assign weight_changed[n][k*3+:3] = {
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.wgt_pass_q != pass_prev,
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.shadow_q != shadow_prev,
        u_gemm.u_array.g_pe_row[k].g_pe_col[n].u_pe.active_q != active_prev
      };
    end
  end

  logic [31:0] row_value_prev[ARRAY];
  logic [31:0] cycle_changes;

  always_ff @(posedge clk) begin
    for (int n = 0; n < ARRAY; n++) begin
      row_value_prev[n] <= u_gemm.u_array.row_value[n*32+:32];
    end
  end

  always_comb begin
    cycle_changes = 32'($countones(weight_changed)) + 32'($countones(skew_changed));
    for (int n = 0; n < ARRAY; n++) begin
      cycle_changes += 32'($countones(col_changed[n]));
      cycle_changes += 32'(u_gemm.u_array.row_value[n*32+:32] != row_value_prev[n]);
    end
  end

  always_ff @(posedge clk) begin
    if (toggle_clear) begin
      col_toggles <= '0;
      all_toggles <= '0;
    end else begin
      for (int n = 0; n < ARRAY; n++) begin
        col_toggles[n*32+:32] <= col_toggles[n*32+:32] + 32'($countones(col_changed[n]));
      end
      all_toggles <= all_toggles + cycle_changes;
    end
  end

  // Responses of the write-only and idle ports have no reader.
  logic unused_rsp;
  always_comb begin
    unused_rsp = ^port_idle;
    for (int p = 0; p < SPAD_PORTS; p++) begin
      if (p != int'(SPAD_PORT_STG_A) && p != int'(SPAD_PORT_STG_B) && p != int'(SPAD_PORT_DMA_R)) begin
        unused_rsp ^= port_rsp_valid[p] ^ (^port_rsp_data[p]) ^ port_ready[p];
      end
    end
  end

endmodule

// Testbench monitor of unit occupancy and scratchpad waits at the unit ports.
module snr_stats_mon
  import snr_pkg::*;
#(
    parameter int unsigned UNITS  = 5,
    parameter int unsigned GROUPS = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     UNITS-1:0] unit_op_valid,
    input logic [     UNITS-1:0] unit_op_ready,
    input logic [     UNITS-1:0] unit_op_class,
    input logic [     UNITS-1:0] unit_rsp_valid,
    input logic [SPAD_PORTS-1:0] port_req_valid,
    input logic [SPAD_PORTS-1:0] port_req_ready
);

  localparam int unsigned HELD_DEPTH = 4;
  localparam int unsigned HELD_W = $clog2(HELD_DEPTH + 1);
  localparam int unsigned EVENT_W = 2 * UNITS + GROUPS;

  // Bit 2 * UNITS + g of an event word is the wait of requester group g.
  import "DPI-C" function void snr_stats_mon_sample(input int events);

  // SCRATCHPAD GROUPS
  logic [GROUPS-1:0] group_wait;

  always_comb begin
    logic [SPAD_PORTS-1:0] port_wait;
    port_wait = port_req_valid & ~port_req_ready;
    group_wait = '0;
    group_wait[0] = port_wait[SPAD_PORT_STG_A] | port_wait[SPAD_PORT_STG_B] | port_wait[SPAD_PORT_ARR_W];
    group_wait[1] = port_wait[SPAD_PORT_VEC_R] | port_wait[SPAD_PORT_VEC_W];
    group_wait[2] = port_wait[SPAD_PORT_OPT_R] | port_wait[SPAD_PORT_OPT_W];
    group_wait[3] = port_wait[SPAD_PORT_DMA_R] | port_wait[SPAD_PORT_DMA_W];
    group_wait[4] = port_wait[SPAD_PORT_CP_R];
  end

  // HELD OPS PER UNIT
  // Answers leave in op order, so the class of each answer is the class at
  // the head of the unit's own queue.
  logic [UNITS-1:0] held_train, held_infer;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic [HELD_DEPTH-1:0] class_q;
    logic [HELD_W-1:0] count_q;
    logic take, answer;

    assign take   = unit_op_valid[u] & unit_op_ready[u];
    assign answer = unit_rsp_valid[u];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_q <= '0;
        count_q <= '0;
      end else begin
        logic [HELD_DEPTH-1:0] queue;
        logic [HELD_W-1:0] count;
        queue = class_q;
        count = count_q;
        if (answer && count != 0) begin
          queue = queue >> 1;
          count = count - 1'b1;
        end
        if (take && count < HELD_W'(HELD_DEPTH)) begin
          queue[count[HELD_W-2:0]] = unit_op_class[u];
          count = count + 1'b1;
        end
        class_q <= queue;
        count_q <= count;
      end
    end

    always_comb begin
      held_train[u] = 1'b0;
      held_infer[u] = 1'b0;
      for (int i = 0; i < HELD_DEPTH; i++) begin
        if (HELD_W'(i) < count_q) begin
          held_train[u] = held_train[u] | (class_q[i] == CLS_TRAIN);
          held_infer[u] = held_infer[u] | (class_q[i] == CLS_INFER);
        end
      end
    end

    a_answer_held :
    assert property (@(posedge clk) disable iff (!rst_n) answer |-> count_q != 0);
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> count_q < HELD_W'(HELD_DEPTH));
  end

  // EXPORT
  logic [EVENT_W-1:0] events;
  assign events = rst_n ? {group_wait, held_infer, held_train} : '0;

  always_ff @(posedge clk) begin
    snr_stats_mon_sample(int'(events));
  end

endmodule

bind snr_npu_top snr_stats_mon u_snr_stats_mon (
    .clk(clk),
    .rst_n(rst_n),
    .unit_op_valid({
      cp_st_op_valid, cp_opt_op_valid, cp_vec_op_valid, cp_gemm_op_valid, cp_ld_op_valid
    }),
    .unit_op_ready({
      st_cp_op_ready, opt_cp_op_ready, vec_cp_op_ready, gemm_cp_op_ready, ld_cp_op_ready
    }),
    .unit_op_class({cp_st_op.cls, cp_opt_op.cls, cp_vec_op.cls, cp_gemm_op.cls, cp_ld_op.cls}),
    .unit_rsp_valid(fence_cp_rsp_valid),
    .port_req_valid(port_spad_req_valid),
    .port_req_ready(spad_port_req_ready)
);

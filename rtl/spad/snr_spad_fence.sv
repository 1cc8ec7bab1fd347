// Holds op and control responses until the responding unit's scratchpad writes have left their slice.
module snr_spad_fence
  import snr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [SPAD_PORTS-1:0] spad_fence_idle,
    input  logic         [ NUM_UNITS-1:0] unit_fence_rsp_valid,
    input  unit_rsp_t                     unit_fence_rsp         [NUM_UNITS],
    output logic         [ NUM_UNITS-1:0] fence_cp_rsp_valid,
    output unit_rsp_t                     fence_cp_rsp           [NUM_UNITS],
    input  logic                          dma_fence_ctl_rsp_valid,
    input  dma_ctl_rsp_t                  dma_fence_ctl_rsp,
    output logic                          fence_cp_ctl_rsp_valid,
    output dma_ctl_rsp_t                  fence_cp_ctl_rsp
);

  // A write is acknowledged when its slice takes it, but reaches the bank
  // only when granted. A response waits here until the unit's write slice
  // is empty, so the next op, on any unit, reads what this one wrote. The
  // store engine writes no line and waits for nothing.
  logic [NUM_UNITS-1:0] unit_slice_idle;

  assign unit_slice_idle[UNIT_LD]   = spad_fence_idle[SPAD_PORT_DMA_W];
  assign unit_slice_idle[UNIT_GEMM] = spad_fence_idle[SPAD_PORT_ARR_W];
  assign unit_slice_idle[UNIT_VEC]  = spad_fence_idle[SPAD_PORT_VEC_W];
  assign unit_slice_idle[UNIT_OPT]  = spad_fence_idle[SPAD_PORT_OPT_W];
  assign unit_slice_idle[UNIT_ST]   = 1'b1;

  logic unused_read_idle;
  assign unused_read_idle = ^{spad_fence_idle[SPAD_PORT_STG_A], spad_fence_idle[SPAD_PORT_STG_B],
                              spad_fence_idle[SPAD_PORT_VEC_R], spad_fence_idle[SPAD_PORT_OPT_R],
                              spad_fence_idle[SPAD_PORT_DMA_R], spad_fence_idle[SPAD_PORT_CP_R]};

  // OP RESPONSES
  // A DMA engine holds two ops, so two of its answers can wait here in op
  // order. The command processor gives it no third op before one leaves.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    logic held;
    logic room;
    logic release_rsp;

    assign release_rsp = held && unit_slice_idle[u];

    if ((u == int'(UNIT_LD)) || (u == int'(UNIT_ST))) begin : g_queue
      logic [1:0] unused_count;

      snr_fifo #(
          .DEPTH(2),
          .T    (unit_rsp_t)
      ) u_held (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_fence_rsp_valid[u]),
          .in_ready (room),
          .in_data  (unit_fence_rsp[u]),
          .out_valid(held),
          .out_ready(release_rsp),
          .out_data (fence_cp_rsp[u]),
          .count    (unused_count)
      );
    end else begin : g_single
      logic      held_q;
      unit_rsp_t rsp_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= 1'b0;
        end else if (unit_fence_rsp_valid[u]) begin
          held_q <= 1'b1;
        end else if (release_rsp) begin
          held_q <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (unit_fence_rsp_valid[u]) begin
          rsp_q <= unit_fence_rsp[u];
        end
      end

      assign held            = held_q;
      assign room            = !held_q;
      assign fence_cp_rsp[u] = rsp_q;
    end

    assign fence_cp_rsp_valid[u] = release_rsp;
  end

  // CONTROL RESPONSE
  // A program preload writes through the DMA write port.
  logic         ctl_held_q;
  dma_ctl_rsp_t ctl_rsp_q;
  logic         ctl_release;

  assign ctl_release = ctl_held_q && spad_fence_idle[SPAD_PORT_DMA_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_held_q <= 1'b0;
    end else if (dma_fence_ctl_rsp_valid) begin
      ctl_held_q <= 1'b1;
    end else if (ctl_release) begin
      ctl_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_fence_ctl_rsp_valid) begin
      ctl_rsp_q <= dma_fence_ctl_rsp;
    end
  end

  assign fence_cp_ctl_rsp_valid = ctl_release;
  assign fence_cp_ctl_rsp       = ctl_rsp_q;

endmodule

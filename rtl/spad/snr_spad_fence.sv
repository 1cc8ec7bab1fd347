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
  // is empty, so the next op, on any unit, reads what this one wrote.
  function automatic spad_port_e write_port(input unit_e unit);
    case (unit)
      UNIT_DMA:  return SPAD_PORT_DMA_W;
      UNIT_GEMM: return SPAD_PORT_ARR_W;
      UNIT_VEC:  return SPAD_PORT_VEC_W;
      default:   return SPAD_PORT_OPT_W;
    endcase
  endfunction

  // OP RESPONSES
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    logic      held_q;
    unit_rsp_t rsp_q;
    logic      release_rsp;

    assign release_rsp = held_q && spad_fence_idle[write_port(unit_e'(u))];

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

    assign fence_cp_rsp_valid[u] = release_rsp;
    assign fence_cp_rsp[u]       = rsp_q;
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

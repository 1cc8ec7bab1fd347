// Statistics counters of the command processor.
module snr_cp_stats
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reg_stats_clear,

    // EVENTS
    input logic dma_cp_busy,
    input logic gemm_cp_busy,
    input logic vec_cp_busy,
    input logic opt_cp_busy,
    input logic arr_cp_mac_active,
    input logic gemm_cp_tile_done,
    input logic dma_cp_beat,
    input logic job_preempt,
    input logic job_commit,
    input logic job_uncommitted,

    output logic [63:0] stats_reg_value[NUM_STATS]
);

  localparam logic [63:0] BEAT_BYTES = 64'(AXI_STRBW);

  logic [63:0] step[NUM_STATS];

  // Every DMA beat counts as a full 16 bytes, partial beats included.
  assign step[STAT_CYCLES]    = 64'd1;
  assign step[STAT_DMA_BUSY]  = 64'(dma_cp_busy);
  assign step[STAT_GEMM_BUSY] = 64'(gemm_cp_busy);
  assign step[STAT_VEC_BUSY]  = 64'(vec_cp_busy);
  assign step[STAT_OPT_BUSY]  = 64'(opt_cp_busy);
  assign step[STAT_MAC]       = 64'(arr_cp_mac_active);
  assign step[STAT_TILES]     = 64'(gemm_cp_tile_done);
  assign step[STAT_PREEMPT]   = 64'(job_preempt);
  assign step[STAT_COMMITS]   = 64'(job_commit);
  assign step[STAT_DISCARDS]  = 64'(job_uncommitted);
  assign step[STAT_DMA_BYTES] = dma_cp_beat ? BEAT_BYTES : 64'd0;

  for (genvar k = 0; k < NUM_STATS; k++) begin : g_count
    logic [63:0] count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (reg_stats_clear) begin
        count_q <= '0;
      end else if (step[k] != '0) begin
        count_q <= count_q + step[k];
      end
    end

    assign stats_reg_value[k] = count_q;
  end

endmodule

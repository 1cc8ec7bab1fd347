// DMA control port: one request at a time, inference first.
module snr_cp_ctl
  import snr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB REQUESTS
    input  logic         [1:0] job_ctl_valid,
    input  dma_ctl_req_t       job_ctl_req      [2],
    output logic         [1:0] ctl_job_grant,
    output logic         [1:0] ctl_job_rsp_valid,

    // DMA CONTROL PORT
    output logic         cp_dma_ctl_valid,
    input  logic         dma_cp_ctl_ready,
    output dma_ctl_req_t cp_dma_ctl,
    input  logic         dma_cp_ctl_rsp_valid
);

  logic         valid_q;
  logic         busy_q;  // taken by the DMA, response not yet back
  job_class_e   owner_q;
  dma_ctl_req_t req_q;
  logic         take;
  job_class_e   pick;

  assign pick = job_ctl_valid[CLS_INFER] ? CLS_INFER : CLS_TRAIN;
  assign take = !valid_q && !busy_q && (job_ctl_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      busy_q  <= 1'b0;
      owner_q <= CLS_TRAIN;
      req_q   <= '0;
    end else begin
      if (take) begin
        valid_q <= 1'b1;
        owner_q <= pick;
        req_q   <= job_ctl_valid[CLS_INFER] ? job_ctl_req[CLS_INFER] : job_ctl_req[CLS_TRAIN];
      end else if (valid_q && dma_cp_ctl_ready) begin
        valid_q <= 1'b0;
        busy_q  <= 1'b1;
      end
      if (busy_q && dma_cp_ctl_rsp_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign cp_dma_ctl_valid = valid_q;
  assign cp_dma_ctl = req_q;

  for (genvar c = 0; c < 2; c++) begin : g_route
    assign ctl_job_grant[c]     = take && (pick == job_class_e'(c));
    assign ctl_job_rsp_valid[c] = busy_q && dma_cp_ctl_rsp_valid && (owner_q == job_class_e'(c));
  end

endmodule

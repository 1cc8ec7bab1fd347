// Behavioural scratchpad read port with backpressure and a fixed read latency.
module snr_cp_tb_spad
  import snr_pkg::*;
  import snr_cp_tb_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  spad_req_t                 req,
    output logic                      rsp_valid,
    output logic      [LINE_BITS-1:0] rsp_data
);

  bit          pipe_valid[SPAD_RD_LAT];
  int unsigned pipe_line [SPAD_RD_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (pipe_valid[i]) pipe_valid[i] = 0;
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_data  <= '0;
    end else begin
      rsp_valid <= pipe_valid[SPAD_RD_LAT-1];
      rsp_data  <= pipe_valid[SPAD_RD_LAT-1] ? spad_read(pipe_line[SPAD_RD_LAT-1]) : '0;
      for (int i = SPAD_RD_LAT - 1; i > 0; i--) begin
        pipe_valid[i] = pipe_valid[i-1];
        pipe_line[i]  = pipe_line[i-1];
      end
      pipe_valid[0] = req_valid && req_ready;
      pipe_line[0]  = int'(req.line);
      if (req_valid && req.write) fail("command processor wrote the scratchpad");
      req_ready <= chance(spad_ready_pct);
    end
  end

endmodule

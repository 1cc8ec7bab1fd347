// Scratchpad testbench top: flattens the port arrays for the C++ harness.
module tb_spad_top
  import snr_pkg::*;
#(
    parameter int unsigned SPAD_BYTES = 256 * 1024
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [SPAD_PORTS-1:0]                        req_valid,
    output logic [SPAD_PORTS-1:0]                        req_ready,
    input  logic [SPAD_PORTS-1:0][$bits(spad_req_t)-1:0] req_flat,
    output logic [SPAD_PORTS-1:0]                        rsp_valid,
    output logic [SPAD_PORTS-1:0][        LINE_BITS-1:0] rsp_flat,
    output logic [SPAD_PORTS-1:0]                        req_idle
);

  spad_req_t                 req     [SPAD_PORTS];
  logic      [LINE_BITS-1:0] rsp_data[SPAD_PORTS];

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port
    assign req[p]      = req_flat[p];
    assign rsp_flat[p] = rsp_data[p];
  end

  snr_spad #(
      .SPAD_BYTES(SPAD_BYTES)
  ) u_spad (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_spad_req_valid(req_valid),
      .spad_port_req_ready(req_ready),
      .port_spad_req      (req),
      .spad_port_rsp_valid(rsp_valid),
      .spad_port_rsp_data (rsp_data),
      .spad_port_req_idle (req_idle)
  );

endmodule

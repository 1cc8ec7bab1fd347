// Scratchpad testbench top: flattens the port arrays for the C++ harness.
module tb_spad_top
  import snr_pkg::*;
#(
    parameter  int unsigned SPAD_BYTES   = 256 * 1024,
    localparam int unsigned RAM_ROWS     = SPAD_BYTES / (LINE_BYTES * SPAD_BANKS),
    localparam int unsigned RAM_ADDR_W   = $clog2(RAM_ROWS),
    localparam int unsigned MACRO_ROWS   = (RAM_ROWS + 255) / 256,
    localparam int unsigned MACRO_COLS   = 2,
    localparam int unsigned MACROS       = MACRO_ROWS * MACRO_COLS,
    localparam int unsigned MACRO_ADDR_W = 8,
    localparam int unsigned MACRO_BITS   = LINE_BITS / MACRO_COLS
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [ SPAD_PORTS-1:0]                        req_valid,
    output logic [ SPAD_PORTS-1:0]                        req_ready,
    input  logic [ SPAD_PORTS-1:0][$bits(spad_req_t)-1:0] req_flat,
    output logic [ SPAD_PORTS-1:0]                        rsp_valid,
    output logic [ SPAD_PORTS-1:0][        LINE_BITS-1:0] rsp_flat,
    output logic [ SPAD_PORTS-1:0]                        req_idle,
    input  logic [SPAD_BANK_W-1:0]                        probe_bank,
    output logic                                          probe_ram_ce,
    output logic                                          probe_ram_we,
    output logic [ RAM_ADDR_W-1:0]                        probe_ram_addr,
    output logic [  LINE_BITS-1:0]                        probe_ram_wdata,
    output logic [     MACROS-1:0]                        probe_macro_ce,
    output logic [     MACROS-1:0]                        probe_macro_we,
    output logic [     MACROS-1:0][     MACRO_ADDR_W-1:0] probe_macro_addr,
    output logic [     MACROS-1:0][       MACRO_BITS-1:0] probe_macro_wd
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

  // RAM PROBES
  // The pins of one bank's RAM wrapper, and in the ASAP7 build of its
  // macros, are brought out by hierarchical reference for the reset checks.
  logic                                    ram_ce    [SPAD_BANKS];
  logic                                    ram_we    [SPAD_BANKS];
  logic [RAM_ADDR_W-1:0]                   ram_addr  [SPAD_BANKS];
  logic [ LINE_BITS-1:0]                   ram_wdata [SPAD_BANKS];
  logic [    MACROS-1:0]                   macro_ce  [SPAD_BANKS];
  logic [    MACROS-1:0]                   macro_we  [SPAD_BANKS];
  logic [    MACROS-1:0][MACRO_ADDR_W-1:0] macro_addr[SPAD_BANKS];
  logic [    MACROS-1:0][  MACRO_BITS-1:0] macro_wd  [SPAD_BANKS];

  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_probe
    assign ram_ce[b]    = u_spad.g_bank[b].u_bank.u_ram.ce;
    assign ram_we[b]    = u_spad.g_bank[b].u_bank.u_ram.we;
    assign ram_addr[b]  = u_spad.g_bank[b].u_bank.u_ram.addr;
    assign ram_wdata[b] = u_spad.g_bank[b].u_bank.u_ram.wdata;
`ifdef SNR_ASAP7
    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      for (genvar c = 0; c < MACRO_COLS; c++) begin : g_col
        assign macro_ce[b][r*MACRO_COLS+c]   = u_spad.g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_col[c].u_macro.ce_in;
        assign macro_we[b][r*MACRO_COLS+c]   = u_spad.g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_col[c].u_macro.we_in;
        assign macro_addr[b][r*MACRO_COLS+c] = u_spad.g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_col[c].u_macro.addr_in;
        assign macro_wd[b][r*MACRO_COLS+c]   = u_spad.g_bank[b].u_bank.u_ram.g_macro.g_row[r].g_col[c].u_macro.wd_in;
      end
    end
`else
    assign macro_ce[b]   = '0;
    assign macro_we[b]   = '0;
    assign macro_addr[b] = '0;
    assign macro_wd[b]   = '0;
`endif
  end

  assign probe_ram_ce     = ram_ce[probe_bank];
  assign probe_ram_we     = ram_we[probe_bank];
  assign probe_ram_addr   = ram_addr[probe_bank];
  assign probe_ram_wdata  = ram_wdata[probe_bank];
  assign probe_macro_ce   = macro_ce[probe_bank];
  assign probe_macro_we   = macro_we[probe_bank];
  assign probe_macro_addr = macro_addr[probe_bank];
  assign probe_macro_wd   = macro_wd[probe_bank];

endmodule

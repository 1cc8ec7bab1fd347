// One scratchpad bank: arbiter, registered RAM inputs and the partial-write merge.
module snr_spad_bank
  import snr_pkg::*;
#(
    parameter  int unsigned                  ROWS        = 256,
    parameter  logic        [SPAD_PORTS-1:0] WRITE_PORTS = '1,
    localparam int unsigned                  ROW_W       = $clog2(ROWS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [SPAD_PORTS-1:0] port_bank_valid,
    output logic      [SPAD_PORTS-1:0] bank_port_ready,
    input  logic      [     ROW_W-1:0] port_bank_row      [SPAD_PORTS],
    input  spad_req_t                  port_bank_req      [SPAD_PORTS],
    output logic                       bank_port_rsp_valid,
    output logic      [SPAD_PORTS-1:0] bank_port_rsp_sel,
    output logic      [ LINE_BITS-1:0] bank_port_rsp_data
);

  // ARBITRATION
  logic [SPAD_PORTS-1:0] arb_gnt;
  logic                  bank_open;
  logic                  bank_take;
  logic                  rmw_hold;

  // The bank takes nothing in the read cycle of a partial write, so that the
  // merged write follows the read with no access between. rst_n is left out
  // because the slices are empty in reset, and a direct path to the request
  // fields could load half a request when reset falls just before an edge.
  assign bank_open       = !rmw_hold;
  assign bank_take       = bank_open && (port_bank_valid != '0);
  assign bank_port_ready = bank_open ? arb_gnt : '0;

  snr_rr_arb #(
      .N(SPAD_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_bank_valid),
      .advance(bank_open),
      .gnt    (arb_gnt)
  );

  // WINNER SELECT
  // Mask and data are taken from the write ports only, and a port's kind
  // alone decides whether the winner writes.
  logic [     ROW_W-1:0] win_row;
  logic                  win_write;
  logic [LINE_BYTES-1:0] win_mask;
  logic [ LINE_BITS-1:0] win_data;

  assign win_write = (arb_gnt & WRITE_PORTS) != '0;

  always_comb begin
    win_row  = '0;
    win_mask = '0;
    win_data = '0;
    for (int p = 0; p < SPAD_PORTS; p++) begin
      if (arb_gnt[p]) begin
        win_row = win_row | port_bank_row[p];
      end
      if (WRITE_PORTS[p] && arb_gnt[p]) begin
        win_mask = win_mask | port_bank_req[p].mask;
        win_data = win_data | port_bank_req[p].data;
      end
    end
  end

  // ACCESS STAGE
  logic                  acc_valid_q;
  logic                  acc_merge_q;  // second cycle of a partial write
  logic [SPAD_PORTS-1:0] acc_port_q;
  logic [     ROW_W-1:0] acc_row_q;
  logic                  acc_write_q;
  logic                  acc_full_q;
  logic [LINE_BYTES-1:0] acc_mask_q;
  logic [ LINE_BITS-1:0] acc_data_q;

  assign rmw_hold = acc_valid_q && acc_write_q && !acc_full_q && !acc_merge_q;

  // These two drive the RAM enables and the write data select, so they reset
  // synchronously and change only just after an edge. An asynchronous clear
  // would move ce and we inside the macro's setup and hold window.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_merge_q <= 1'b0;
    end else begin
      acc_valid_q <= bank_take || rmw_hold;
      acc_merge_q <= rmw_hold;
    end
  end
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) begin
    if (bank_take) begin
      acc_port_q  <= arb_gnt;
      acc_row_q   <= win_row;
      acc_write_q <= win_write;
      acc_full_q  <= &win_mask;
      acc_mask_q  <= win_mask;
      acc_data_q  <= win_data;
    end
  end

  // RAM
  logic                 ram_we;
  logic [LINE_BITS-1:0] ram_wdata;
  logic [LINE_BITS-1:0] ram_rdata;
  logic [LINE_BITS-1:0] merge_data;

  for (genvar i = 0; i < LINE_BYTES; i++) begin : g_merge
    assign merge_data[i*8+:8] = acc_mask_q[i] ? acc_data_q[i*8+:8] : ram_rdata[i*8+:8];
  end

  assign ram_we    = acc_valid_q && acc_write_q && (acc_full_q || acc_merge_q);
  assign ram_wdata = acc_merge_q ? merge_data : acc_data_q;

  snr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(LINE_BITS)
  ) u_ram (
      .clk  (clk),
      .ce   (acc_valid_q),
      .we   (ram_we),
      .addr (acc_row_q),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ RETURN
  logic                  rd_valid_s2_q;
  logic [SPAD_PORTS-1:0] rd_sel_s2_q;
  logic                  rd_valid_s3_q;
  logic [SPAD_PORTS-1:0] rd_sel_s3_q;
  logic [ LINE_BITS-1:0] rd_data_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s2_q <= 1'b0;
      rd_valid_s3_q <= 1'b0;
    end else begin
      rd_valid_s2_q <= acc_valid_q && !acc_write_q;
      rd_valid_s3_q <= rd_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_q && !acc_write_q) begin
      rd_sel_s2_q <= acc_port_q;
    end
    if (rd_valid_s2_q) begin
      rd_sel_s3_q  <= rd_sel_s2_q;
      rd_data_s3_q <= ram_rdata;
    end
  end

  assign bank_port_rsp_valid = rd_valid_s3_q;
  assign bank_port_rsp_sel   = rd_sel_s3_q;
  assign bank_port_rsp_data  = rd_data_s3_q;

endmodule

// Reset check of the synthesized top from an unknown start.
`timescale 1ns / 1ps
module snr_gate_tb;

  localparam integer PERIOD = 4;
  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 64;
  localparam integer CONTROLS = 11;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;

  // AXI4-LITE
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire         s_axil_bvalid;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_arready;
  wire         s_axil_rvalid;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;

  // AXI4
  wire         m_axi_awvalid;
  wire [  3:0] m_axi_awid;
  wire [ 39:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awlock;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire [  3:0] m_axi_awqos;
  wire         m_axi_wvalid;
  wire [127:0] m_axi_wdata;
  wire [ 15:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_bready;
  wire         m_axi_arvalid;
  wire [  3:0] m_axi_arid;
  wire [ 39:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arlock;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire [  3:0] m_axi_arqos;
  wire         m_axi_rready;
  wire         irq;

  snr_npu_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (12'h000),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'h0000_0000),
      .s_axil_wstrb  (4'h0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (12'h000),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (4'h0),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (4'h0),
      .m_axi_rdata   (128'h0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .irq           (irq)
  );

  // CONTROL OUTPUTS
  wire [CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // No port accepts a transfer in reset, so every control is low then. After
  // reset the valids and irq stay low because nothing was requested.
  localparam [CONTROLS-1:0] LOW_IN_RESET = {CONTROLS{1'b1}};
  localparam [CONTROLS-1:0] LOW_AFTER_RESET = 11'b00101_11010_1;

  always #(PERIOD / 2) clk = ~clk;

  integer cycle;
  integer errors = 0;

  task check_controls(input [CONTROLS-1:0] low, input [8*5-1:0] phase);
    begin
      if (^controls === 1'bx) begin
        $display("FAIL %0s cycle %0d: unknown control output %b", phase, cycle, controls);
        errors = errors + 1;
      end else if ((controls & low) != 0) begin
        $display("FAIL %0s cycle %0d: control output high %b", phase, cycle, controls);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    // The synchronized reset takes two clock edges to reach the flops.
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 2) begin
        check_controls(LOW_IN_RESET, "reset");
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls(LOW_AFTER_RESET, "run");
    end

    if (errors == 0) begin
      $display("PASS: %0d control outputs known in reset and for %0d cycles after it",
               CONTROLS, RUN_CYCLES);
    end else begin
      $display("FAIL: %0d checks failed", errors);
    end
    $display("awready wready bvalid arready rvalid awvalid wvalid bready arvalid rready irq");
    $display("%b", controls);
    $finish;
  end

endmodule

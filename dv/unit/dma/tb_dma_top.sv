// DMA and version table testbench top: flattens the struct ports for the C++ harness.
module tb_dma_top
  import snr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 MANAGER
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [  AXI_IDW-1:0] m_axi_awid,
    output logic [   AXI_AW-1:0] m_axi_awaddr,
    output logic [          7:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic                 m_axi_awlock,
    output logic [          3:0] m_axi_awcache,
    output logic [          2:0] m_axi_awprot,
    output logic [          3:0] m_axi_awqos,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    output logic [   AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    input  logic [  AXI_IDW-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [  AXI_IDW-1:0] m_axi_arid,
    output logic [   AXI_AW-1:0] m_axi_araddr,
    output logic [          7:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic                 m_axi_arlock,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    output logic [          3:0] m_axi_arqos,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [  AXI_IDW-1:0] m_axi_rid,
    input  logic [   AXI_DW-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,

    // OP PORT
    input  logic                   op_valid,
    output logic                   op_ready,
    input  logic [            7:0] op_subop,
    input  logic [            7:0] op_mflags,
    input  logic [            7:0] op_entry,
    input  logic [           63:0] op_mem_offset,
    input  logic [           31:0] op_mem_pitch,
    input  logic [           31:0] op_row_bytes,
    input  logic [           15:0] op_rows,
    input  logic [           15:0] op_spad_pitch,
    input  logic [           31:0] op_spad_line,
    input  logic                   op_cls,
    input  logic [           31:0] op_start,
    input  logic [SPAD_LINE_W-1:0] op_win_base,
    input  logic [SPAD_LINE_W-1:0] op_win_limit,
    input  logic                   stop,
    output logic                   rsp_valid,
    output logic [            1:0] rsp_status,
    output logic [           31:0] rsp_next,
    output logic [            7:0] rsp_err,

    // CONTROL PORT
    input  logic                   ctl_valid,
    output logic                   ctl_ready,
    input  logic [            1:0] ctl_kind,
    input  logic                   ctl_cls,
    input  logic [     AXI_AW-1:0] ctl_addr,
    input  logic [SPAD_LINE_W-1:0] ctl_line,
    input  logic [           15:0] ctl_lines,
    input  logic [           31:0] ctl_data,
    output logic                   ctl_rsp_valid,
    output logic [  LINE_BITS-1:0] ctl_rsp_data,
    output logic                   ctl_rsp_error,

    // CLASS STATUS
    output logic [1:0] wr_pending,
    output logic [1:0] rd_pending,
    output logic [1:0] wr_err,
    output logic [1:0] rd_err,
    input  logic [1:0] flag_clear,

    // TABLE
    input  logic                  prog_valid,
    input  logic [  TT_IDX_W-1:0] prog_index,
    input  logic [           1:0] prog_kind,
    input  logic [    AXI_AW-1:0] prog_base0,
    input  logic [    AXI_AW-1:0] prog_base1,
    input  logic [          31:0] prog_size,
    output logic                  prog_done,
    output logic [           1:0] prog_status,
    input  logic [    AXI_AW-1:0] ring_base0,
    input  logic [    AXI_AW-1:0] ring_base1,
    input  logic [    AXI_AW-1:0] ring_bytes0,
    input  logic [    AXI_AW-1:0] ring_bytes1,
    input  logic                  pin,
    input  logic                  commit,
    input  logic                  discard,
    output logic [TT_ENTRIES-1:0] committed,
    output logic [TT_ENTRIES-1:0] dirty,

    // SCRATCHPAD
    output logic                   spad_r_valid,
    input  logic                   spad_r_ready,
    output logic [SPAD_LINE_W-1:0] spad_r_line,
    input  logic                   spad_r_rsp_valid,
    input  logic [  LINE_BITS-1:0] spad_r_rsp_data,
    output logic                   spad_w_valid,
    input  logic                   spad_w_ready,
    output logic [SPAD_LINE_W-1:0] spad_w_line,
    output logic                   spad_w_write,
    output logic [ LINE_BYTES-1:0] spad_w_mask,
    output logic [  LINE_BITS-1:0] spad_w_data,
    output logic [            7:0] spad_rd_lat,

    output logic       busy,
    output logic       ld_beat,
    output logic       st_beat,
    output logic [1:0] data_burst
);

  unit_op_t                  cp_dma_op;
  op_dma_t                   body;
  unit_rsp_t                 dma_cp_rsp;
  dma_ctl_req_t              cp_dma_ctl;
  dma_ctl_rsp_t              dma_cp_ctl_rsp;
  tt_prog_t                  cp_tt_prog;
  spad_req_t                 dma_spad_r_req;
  spad_req_t                 dma_spad_w_req;
  logic                      dma_tt_req_valid;
  logic                      tt_dma_req_ready;
  tt_req_t                   dma_tt_req;
  logic                      tt_dma_rsp_valid;
  tt_rsp_t                   tt_dma_rsp;
  logic         [AXI_AW-1:0] ring_base        [2];
  logic         [AXI_AW-1:0] ring_bytes       [2];

  // OP
  always_comb begin
    body                    = '0;
    body.mflags             = op_mflags;
    body.entry              = op_entry;
    body.mem_offset         = op_mem_offset;
    body.mem_pitch          = op_mem_pitch;
    body.row_bytes          = op_row_bytes;
    body.rows               = op_rows;
    body.spad_pitch         = op_spad_pitch;
    body.spad_line          = op_spad_line;

    cp_dma_op               = '0;
    cp_dma_op.op.hdr.opcode = OPC_DMA;
    cp_dma_op.op.hdr.subop  = op_subop;
    cp_dma_op.op.body       = body;
    cp_dma_op.cls           = job_class_e'(op_cls);
    cp_dma_op.start         = op_start;
    cp_dma_op.win_base      = op_win_base;
    cp_dma_op.win_limit     = op_win_limit;
  end

  assign rsp_status = dma_cp_rsp.status;
  assign rsp_next   = dma_cp_rsp.next;
  assign rsp_err    = dma_cp_rsp.err;

  // CONTROL
  always_comb begin
    cp_dma_ctl       = '0;
    cp_dma_ctl.kind  = ctl_kind_e'(ctl_kind);
    cp_dma_ctl.cls   = job_class_e'(ctl_cls);
    cp_dma_ctl.addr  = ctl_addr;
    cp_dma_ctl.line  = ctl_line;
    cp_dma_ctl.lines = ctl_lines;
    cp_dma_ctl.data  = ctl_data;
  end

  assign ctl_rsp_data  = dma_cp_ctl_rsp.data;
  assign ctl_rsp_error = dma_cp_ctl_rsp.error;

  // TABLE
  always_comb begin
    cp_tt_prog       = '0;
    cp_tt_prog.index = prog_index;
    cp_tt_prog.kind  = tt_kind_e'(prog_kind);
    cp_tt_prog.base0 = prog_base0;
    cp_tt_prog.base1 = prog_base1;
    cp_tt_prog.size  = prog_size;
  end

  assign ring_base[0]  = ring_base0;
  assign ring_base[1]  = ring_base1;
  assign ring_bytes[0] = ring_bytes0;
  assign ring_bytes[1] = ring_bytes1;

  tt_prog_status_e tt_cp_prog_status;
  assign prog_status  = tt_cp_prog_status;

  // SCRATCHPAD
  assign spad_r_line  = dma_spad_r_req.line;
  assign spad_w_line  = dma_spad_w_req.line;
  assign spad_w_write = dma_spad_w_req.write;
  assign spad_w_mask  = dma_spad_w_req.mask;
  assign spad_w_data  = dma_spad_w_req.data;
  assign spad_rd_lat  = 8'(SPAD_RD_LAT);

  snr_tvt u_tvt (
      .clk              (clk),
      .rst_n            (rst_n),
      .cp_tt_prog_valid (prog_valid),
      .cp_tt_prog       (cp_tt_prog),
      .tt_cp_prog_done  (prog_done),
      .tt_cp_prog_status(tt_cp_prog_status),
      .cp_tt_ring_base  (ring_base),
      .cp_tt_ring_bytes (ring_bytes),
      .cp_tt_pin        (pin),
      .cp_tt_commit     (commit),
      .cp_tt_discard    (discard),
      .tt_cp_committed  (committed),
      .tt_cp_dirty      (dirty),
      .dma_tt_req_valid (dma_tt_req_valid),
      .tt_dma_req_ready (tt_dma_req_ready),
      .dma_tt_req       (dma_tt_req),
      .tt_dma_rsp_valid (tt_dma_rsp_valid),
      .tt_dma_rsp       (tt_dma_rsp)
  );

  snr_dma u_dma (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awlock        (m_axi_awlock),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awqos         (m_axi_awqos),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_arqos         (m_axi_arqos),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .cp_dma_op_valid     (op_valid),
      .dma_cp_op_ready     (op_ready),
      .cp_dma_op           (cp_dma_op),
      .cp_dma_stop         (stop),
      .dma_cp_rsp_valid    (rsp_valid),
      .dma_cp_rsp          (dma_cp_rsp),
      .cp_dma_ctl_valid    (ctl_valid),
      .dma_cp_ctl_ready    (ctl_ready),
      .cp_dma_ctl          (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid(ctl_rsp_valid),
      .dma_cp_ctl_rsp      (dma_cp_ctl_rsp),
      .dma_cp_wr_pending   (wr_pending),
      .dma_cp_rd_pending   (rd_pending),
      .dma_cp_wr_err       (wr_err),
      .dma_cp_rd_err       (rd_err),
      .cp_dma_flag_clear   (flag_clear),
      .dma_tt_req_valid    (dma_tt_req_valid),
      .tt_dma_req_ready    (tt_dma_req_ready),
      .dma_tt_req          (dma_tt_req),
      .tt_dma_rsp_valid    (tt_dma_rsp_valid),
      .tt_dma_rsp          (tt_dma_rsp),
      .dma_spad_r_req_valid(spad_r_valid),
      .spad_dma_r_req_ready(spad_r_ready),
      .dma_spad_r_req      (dma_spad_r_req),
      .spad_dma_r_rsp_valid(spad_r_rsp_valid),
      .spad_dma_r_rsp_data (spad_r_rsp_data),
      .dma_spad_w_req_valid(spad_w_valid),
      .spad_dma_w_req_ready(spad_w_ready),
      .dma_spad_w_req      (dma_spad_w_req),
      .dma_cp_busy         (busy),
      .dma_cp_ld_beat      (ld_beat),
      .dma_cp_st_beat      (st_beat),
      .dma_cp_data_burst   (data_burst)
  );

  // Read requests carry no mask or data, and context and saturation are always zero.
  logic unused_tb;
  assign unused_tb = ^{dma_spad_r_req.write, dma_spad_r_req.mask, dma_spad_r_req.data, dma_cp_rsp.ctx,
                       dma_cp_rsp.sat};

endmodule

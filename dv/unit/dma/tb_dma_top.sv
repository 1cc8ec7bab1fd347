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

    // LOAD OP PORT
    input  logic                   ld_op_valid,
    output logic                   ld_op_ready,
    input  logic [            7:0] ld_op_subop,
    input  logic [            7:0] ld_op_mflags,
    input  logic [            7:0] ld_op_entry,
    input  logic [           63:0] ld_op_mem_offset,
    input  logic [           31:0] ld_op_mem_pitch,
    input  logic [           31:0] ld_op_row_bytes,
    input  logic [           15:0] ld_op_rows,
    input  logic [           15:0] ld_op_spad_pitch,
    input  logic [           31:0] ld_op_spad_line,
    input  logic                   ld_op_cls,
    input  logic [           31:0] ld_op_start,
    input  logic [SPAD_LINE_W-1:0] ld_op_win_base,
    input  logic [SPAD_LINE_W-1:0] ld_op_win_limit,
    input  logic [            1:0] ld_stop,
    output logic                   ld_rsp_valid,
    output logic [            1:0] ld_rsp_status,
    output logic [           31:0] ld_rsp_next,
    output logic [            7:0] ld_rsp_err,
    output logic                   ld_busy,

    // STORE OP PORT
    input  logic                   st_op_valid,
    output logic                   st_op_ready,
    input  logic [            7:0] st_op_subop,
    input  logic [            7:0] st_op_mflags,
    input  logic [            7:0] st_op_entry,
    input  logic [           63:0] st_op_mem_offset,
    input  logic [           31:0] st_op_mem_pitch,
    input  logic [           31:0] st_op_row_bytes,
    input  logic [           15:0] st_op_rows,
    input  logic [           15:0] st_op_spad_pitch,
    input  logic [           31:0] st_op_spad_line,
    input  logic                   st_op_cls,
    input  logic [           31:0] st_op_start,
    input  logic [SPAD_LINE_W-1:0] st_op_win_base,
    input  logic [SPAD_LINE_W-1:0] st_op_win_limit,
    input  logic [            1:0] st_stop,
    output logic                   st_rsp_valid,
    output logic [            1:0] st_rsp_status,
    output logic [           31:0] st_rsp_next,
    output logic [            7:0] st_rsp_err,
    output logic                   st_busy,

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

    output logic       ld_beat,
    output logic       st_beat,
    output logic [1:0] data_burst
);

  unit_op_t                  cp_ld_op;
  unit_op_t                  cp_st_op;
  op_dma_t                   ld_body;
  op_dma_t                   st_body;
  unit_rsp_t                 ld_cp_rsp;
  unit_rsp_t                 st_cp_rsp;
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

  // LD OP
  always_comb begin
    ld_body            = '0;
    ld_body.mflags     = ld_op_mflags;
    ld_body.entry      = ld_op_entry;
    ld_body.mem_offset = ld_op_mem_offset;
    ld_body.mem_pitch  = ld_op_mem_pitch;
    ld_body.row_bytes  = ld_op_row_bytes;
    ld_body.rows       = ld_op_rows;
    ld_body.spad_pitch = ld_op_spad_pitch;
    ld_body.spad_line  = ld_op_spad_line;

    cp_ld_op               = '0;
    cp_ld_op.op.hdr.opcode = OPC_DMA;
    cp_ld_op.op.hdr.subop  = ld_op_subop;
    cp_ld_op.op.body       = ld_body;
    cp_ld_op.cls           = job_class_e'(ld_op_cls);
    cp_ld_op.start         = ld_op_start;
    cp_ld_op.win_base      = ld_op_win_base;
    cp_ld_op.win_limit     = ld_op_win_limit;
  end

  assign ld_rsp_status = ld_cp_rsp.status;
  assign ld_rsp_next   = ld_cp_rsp.next;
  assign ld_rsp_err    = ld_cp_rsp.err;

  // ST OP
  always_comb begin
    st_body            = '0;
    st_body.mflags     = st_op_mflags;
    st_body.entry      = st_op_entry;
    st_body.mem_offset = st_op_mem_offset;
    st_body.mem_pitch  = st_op_mem_pitch;
    st_body.row_bytes  = st_op_row_bytes;
    st_body.rows       = st_op_rows;
    st_body.spad_pitch = st_op_spad_pitch;
    st_body.spad_line  = st_op_spad_line;

    cp_st_op               = '0;
    cp_st_op.op.hdr.opcode = OPC_DMA;
    cp_st_op.op.hdr.subop  = st_op_subop;
    cp_st_op.op.body       = st_body;
    cp_st_op.cls           = job_class_e'(st_op_cls);
    cp_st_op.start         = st_op_start;
    cp_st_op.win_base      = st_op_win_base;
    cp_st_op.win_limit     = st_op_win_limit;
  end

  assign st_rsp_status = st_cp_rsp.status;
  assign st_rsp_next   = st_cp_rsp.next;
  assign st_rsp_err    = st_cp_rsp.err;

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
      .cp_ld_op_valid      (ld_op_valid),
      .ld_cp_op_ready      (ld_op_ready),
      .cp_ld_op            (cp_ld_op),
      .cp_ld_stop          (ld_stop),
      .ld_cp_rsp_valid     (ld_rsp_valid),
      .ld_cp_rsp           (ld_cp_rsp),
      .cp_st_op_valid      (st_op_valid),
      .st_cp_op_ready      (st_op_ready),
      .cp_st_op            (cp_st_op),
      .cp_st_stop          (st_stop),
      .st_cp_rsp_valid     (st_rsp_valid),
      .st_cp_rsp           (st_cp_rsp),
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
      .ld_cp_busy          (ld_busy),
      .st_cp_busy          (st_busy),
      .dma_cp_ld_beat      (ld_beat),
      .dma_cp_st_beat      (st_beat),
      .dma_cp_data_burst   (data_burst)
  );

  // Read requests carry no mask or data, and context and saturation are always zero.
  logic unused_tb;
  assign unused_tb = ^{dma_spad_r_req.write, dma_spad_r_req.mask, dma_spad_r_req.data, ld_cp_rsp.ctx,
                       ld_cp_rsp.sat, st_cp_rsp.ctx, st_cp_rsp.sat};

endmodule

// DMA: 2-D moves between AXI memory and scratchpad, and the command processor's control port.
module snr_dma
  import snr_pkg::*;
  import snr_dma_pkg::*;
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
    input  logic      cp_dma_op_valid,
    output logic      dma_cp_op_ready,
    input  unit_op_t  cp_dma_op,
    input  logic      cp_dma_stop,
    output logic      dma_cp_rsp_valid,
    output unit_rsp_t dma_cp_rsp,

    // CONTROL PORT
    input  logic         cp_dma_ctl_valid,
    output logic         dma_cp_ctl_ready,
    input  dma_ctl_req_t cp_dma_ctl,
    output logic         dma_cp_ctl_rsp_valid,
    output dma_ctl_rsp_t dma_cp_ctl_rsp,

    // CLASS STATUS
    output logic [1:0] dma_cp_wr_pending,
    output logic [1:0] dma_cp_rd_pending,
    output logic [1:0] dma_cp_wr_err,
    output logic [1:0] dma_cp_rd_err,
    input  logic [1:0] cp_dma_flag_clear,

    // TENSOR TABLE
    output logic    dma_tt_req_valid,
    input  logic    tt_dma_req_ready,
    output tt_req_t dma_tt_req,
    input  logic    tt_dma_rsp_valid,
    input  tt_rsp_t tt_dma_rsp,

    // SCRATCHPAD
    output logic                      dma_spad_r_req_valid,
    input  logic                      spad_dma_r_req_ready,
    output spad_req_t                 dma_spad_r_req,
    input  logic                      spad_dma_r_rsp_valid,
    input  logic      [LINE_BITS-1:0] spad_dma_r_rsp_data,
    output logic                      dma_spad_w_req_valid,
    input  logic                      spad_dma_w_req_ready,
    output spad_req_t                 dma_spad_w_req,

    output logic       dma_cp_busy,
    output logic       dma_cp_ld_beat,
    output logic       dma_cp_st_beat,
    output logic [1:0] dma_cp_data_burst
);

  // OP FRONT END TO ADDRESS GENERATOR
  logic                              agen_load;
  logic                              agen_clear;
  job_class_e                        agen_cls;
  logic          [        ROW_W-1:0] agen_rows;
  logic          [  ROW_BYTES_W-1:0] agen_row_bytes;
  logic          [             31:0] agen_mem_pitch;
  logic          [             15:0] agen_spad_pitch;
  logic          [        ROW_W-1:0] agen_start_row;
  logic          [  ROW_BYTES_W-1:0] agen_start_offset;
  logic          [       AXI_AW-1:0] agen_start_addr;
  logic          [       AXI_AW-1:0] agen_start_next_addr;
  spad_line_t                        agen_start_line;
  spad_line_t                        agen_start_next_line;
  logic                              agen_stop;
  logic                              agen_halt;
  logic                              agen_finished;
  logic                              agen_stopped;
  logic          [        ROW_W-1:0] agen_pos_row;
  logic          [  ROW_BYTES_W-1:0] agen_pos_offset;
  logic                              agen_valid;
  dma_burst_t                        agen_burst;

  // ENGINE HANDSHAKES AND EVENTS
  logic                              op_store;
  logic                              op_begin;
  logic                              op_end;
  logic                              rd_data_take;
  logic                              wr_data_take;
  logic                              rd_ctl_valid;
  logic                              rd_ctl_take;
  dma_burst_t                        rd_ctl_burst;
  logic                              wr_ctl_valid;
  logic                              wr_ctl_take;
  dma_burst_t                        wr_ctl_burst;
  logic          [             31:0] status_word;
  logic                              rd_data_beat;
  logic                              rd_data_last;
  logic                              rd_data_err;
  logic                              rd_ctl_last;
  logic                              rd_ctl_err;
  logic          [              1:0] rd_class_err;
  logic                              spad_w_idle;
  logic          [    LINE_BITS-1:0] ctl_line;
  logic                              wr_data_issue;
  dma_wr_state_t                     wr_state;
  logic                              wr_data_beat;
  logic                              wr_data_last;
  logic                              wr_op_resp;
  logic                              wr_op_resp_err;
  logic                              wr_ctl_resp;
  logic                              wr_ctl_resp_err;
  logic          [              1:0] wr_class_err;
  logic          [BURST_COUNT_W-1:0] wr_class_count       [2];

  // OP FRONT END
  snr_dma_op u_op (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_dma_op_valid     (cp_dma_op_valid),
      .dma_cp_op_ready     (dma_cp_op_ready),
      .cp_dma_op           (cp_dma_op),
      .cp_dma_stop         (cp_dma_stop),
      .dma_cp_rsp_valid    (dma_cp_rsp_valid),
      .dma_cp_rsp          (dma_cp_rsp),
      .dma_tt_req_valid    (dma_tt_req_valid),
      .tt_dma_req_ready    (tt_dma_req_ready),
      .dma_tt_req          (dma_tt_req),
      .tt_dma_rsp_valid    (tt_dma_rsp_valid),
      .tt_dma_rsp          (tt_dma_rsp),
      .agen_load           (agen_load),
      .agen_clear          (agen_clear),
      .agen_cls            (agen_cls),
      .agen_rows           (agen_rows),
      .agen_row_bytes      (agen_row_bytes),
      .agen_mem_pitch      (agen_mem_pitch),
      .agen_spad_pitch     (agen_spad_pitch),
      .agen_start_row      (agen_start_row),
      .agen_start_offset   (agen_start_offset),
      .agen_start_addr     (agen_start_addr),
      .agen_start_next_addr(agen_start_next_addr),
      .agen_start_line     (agen_start_line),
      .agen_start_next_line(agen_start_next_line),
      .agen_stop           (agen_stop),
      .agen_halt           (agen_halt),
      .agen_finished       (agen_finished),
      .agen_stopped        (agen_stopped),
      .agen_pos_row        (agen_pos_row),
      .agen_pos_offset     (agen_pos_offset),
      .op_store            (op_store),
      .op_begin            (op_begin),
      .op_end              (op_end),
      .rd_data_issue       (rd_data_take),
      .rd_data_last        (rd_data_last),
      .rd_data_err         (rd_data_err),
      .spad_w_idle         (spad_w_idle),
      .wr_data_issue       (wr_data_issue),
      .wr_data_last        (wr_data_last),
      .wr_op_resp          (wr_op_resp),
      .wr_op_resp_err      (wr_op_resp_err),
      .wr_state            (wr_state),
      .dma_cp_busy         (dma_cp_busy)
  );

  // ADDRESS GENERATOR
  snr_dma_agen u_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_load        (agen_load),
      .op_clear       (agen_clear),
      .op_cls         (agen_cls),
      .op_rows        (agen_rows),
      .op_row_bytes   (agen_row_bytes),
      .op_mem_pitch   (agen_mem_pitch),
      .op_spad_pitch  (agen_spad_pitch),
      .start_row      (agen_start_row),
      .start_offset   (agen_start_offset),
      .start_addr     (agen_start_addr),
      .start_next_addr(agen_start_next_addr),
      .start_line     (agen_start_line),
      .start_next_line(agen_start_next_line),
      .stop           (agen_stop),
      .halt           (agen_halt),
      .burst_valid    (agen_valid),
      .burst_take     (rd_data_take || wr_data_take),
      .burst          (agen_burst),
      .finished       (agen_finished),
      .stopped        (agen_stopped),
      .pos_row        (agen_pos_row),
      .pos_offset     (agen_pos_offset)
  );

  // CONTROL PORT
  snr_dma_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_dma_ctl_valid    (cp_dma_ctl_valid),
      .dma_cp_ctl_ready    (dma_cp_ctl_ready),
      .cp_dma_ctl          (cp_dma_ctl),
      .dma_cp_ctl_rsp_valid(dma_cp_ctl_rsp_valid),
      .dma_cp_ctl_rsp      (dma_cp_ctl_rsp),
      .rd_valid            (rd_ctl_valid),
      .rd_take             (rd_ctl_take),
      .rd_burst            (rd_ctl_burst),
      .wr_valid            (wr_ctl_valid),
      .wr_take             (wr_ctl_take),
      .wr_burst            (wr_ctl_burst),
      .status_word         (status_word),
      .rd_last             (rd_ctl_last),
      .rd_err              (rd_ctl_err),
      .wr_resp             (wr_ctl_resp),
      .wr_resp_err         (wr_ctl_resp_err),
      .spad_w_idle         (spad_w_idle),
      .rd_line             (ctl_line)
  );

  // READ ENGINE
  snr_dma_rd u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .data_valid          (agen_valid && !op_store),
      .data_take           (rd_data_take),
      .data_burst          (agen_burst),
      .ctl_valid           (rd_ctl_valid),
      .ctl_take            (rd_ctl_take),
      .ctl_burst           (rd_ctl_burst),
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
      .dma_spad_w_req_valid(dma_spad_w_req_valid),
      .spad_dma_w_req_ready(spad_dma_w_req_ready),
      .dma_spad_w_req      (dma_spad_w_req),
      .data_beat           (rd_data_beat),
      .data_last           (rd_data_last),
      .data_err            (rd_data_err),
      .ctl_last            (rd_ctl_last),
      .ctl_err             (rd_ctl_err),
      .class_err           (rd_class_err),
      .class_pending       (dma_cp_rd_pending),
      .spad_w_idle         (spad_w_idle),
      .ctl_line            (ctl_line)
  );

  // WRITE ENGINE
  snr_dma_wr u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .data_valid          (agen_valid && op_store),
      .data_take           (wr_data_take),
      .data_burst          (agen_burst),
      .data_row            (agen_pos_row),
      .data_offset         (agen_pos_offset),
      .hold                (agen_stop || agen_halt),
      .ctl_valid           (wr_ctl_valid),
      .ctl_take            (wr_ctl_take),
      .ctl_burst           (wr_ctl_burst),
      .status_word         (status_word),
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
      .dma_spad_r_req_valid(dma_spad_r_req_valid),
      .spad_dma_r_req_ready(spad_dma_r_req_ready),
      .dma_spad_r_req      (dma_spad_r_req),
      .spad_dma_r_rsp_valid(spad_dma_r_rsp_valid),
      .spad_dma_r_rsp_data (spad_dma_r_rsp_data),
      .op_begin            (op_begin),
      .op_end              (op_end),
      .state               (wr_state),
      .data_issue          (wr_data_issue),
      .data_beat           (wr_data_beat),
      .data_last           (wr_data_last),
      .op_resp             (wr_op_resp),
      .op_resp_err         (wr_op_resp_err),
      .ctl_resp            (wr_ctl_resp),
      .ctl_resp_err        (wr_ctl_resp_err),
      .class_err           (wr_class_err),
      .class_count         (wr_class_count)
  );

  // CLASS FLAGS
  // A new error in the cycle of a clear is kept, so no error is lost.
  logic [1:0] wr_err_q;
  logic [1:0] rd_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_q <= '0;
      rd_err_q <= '0;
    end else begin
      wr_err_q <= (wr_err_q & ~cp_dma_flag_clear) | wr_class_err;
      rd_err_q <= (rd_err_q & ~cp_dma_flag_clear) | rd_class_err;
    end
  end

  // STATISTICS EVENTS
  // These copy the kind and class of the burst in the AR and AW registers,
  // which load exactly when a burst is taken. A store burst is taken from the
  // pending queue while its own op is current, because an op answers only
  // with that queue empty.
  logic       ar_data_q;
  logic       aw_data_q;
  job_class_e ar_cls_q;
  job_class_e aw_cls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_data_q <= 1'b0;
      aw_data_q <= 1'b0;
      ar_cls_q  <= CLS_TRAIN;
      aw_cls_q  <= CLS_TRAIN;
    end else begin
      if (rd_ctl_take || rd_data_take) begin
        ar_data_q <= rd_data_take;
        ar_cls_q  <= agen_cls;
      end
      if (wr_ctl_take || wr_data_issue) begin
        aw_data_q <= wr_data_issue;
        aw_cls_q  <= agen_cls;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_data_burst
    assign dma_cp_data_burst[c] =
        (m_axi_arvalid && m_axi_arready && ar_data_q && (ar_cls_q == job_class_e'(c))) ||
        (m_axi_awvalid && m_axi_awready && aw_data_q && (aw_cls_q == job_class_e'(c)));
  end

  assign dma_cp_ld_beat = rd_data_beat;
  assign dma_cp_st_beat = wr_data_beat;

  for (genvar c = 0; c < 2; c++) begin : g_pending
    assign dma_cp_wr_pending[c] = (wr_class_count[c] != '0);
  end

  assign dma_cp_wr_err = wr_err_q;
  assign dma_cp_rd_err = rd_err_q;

endmodule

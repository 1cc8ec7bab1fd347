// DMA: a load engine and a store engine behind one AXI4 manager, and the command processor's control port.
module snr_dma
  import snr_pkg::*;
  import snr_dma_pkg::*;
#(
    parameter int unsigned SPAD_W_DEPTH = 4,
    parameter int unsigned LINE_DEPTH   = 8,
    parameter int unsigned PEND_DEPTH   = 4
) (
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

    // LOAD ENGINE OP PORT
    input  logic            cp_ld_op_valid,
    output logic            ld_cp_op_ready,
    input  unit_op_t        cp_ld_op,
    input  logic      [1:0] cp_ld_stop,
    output logic            ld_cp_rsp_valid,
    output unit_rsp_t       ld_cp_rsp,

    // STORE ENGINE OP PORT
    input  logic            cp_st_op_valid,
    output logic            st_cp_op_ready,
    input  unit_op_t        cp_st_op,
    input  logic      [1:0] cp_st_stop,
    output logic            st_cp_rsp_valid,
    output unit_rsp_t       st_cp_rsp,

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

    output logic       ld_cp_busy,
    output logic       st_cp_busy,
    output logic       dma_cp_ld_beat,
    output logic       dma_cp_st_beat,
    output logic [1:0] dma_cp_data_burst
);

  // ENGINE SIGNALS
  logic                              load_agen_load;
  logic                              load_agen_clear;
  job_class_e                        load_agen_cls;
  logic                              load_agen_tag;
  logic          [        ROW_W-1:0] load_agen_rows;
  logic          [  ROW_BYTES_W-1:0] load_agen_row_bytes;
  logic          [             31:0] load_agen_mem_pitch;
  logic          [             15:0] load_agen_spad_pitch;
  logic          [        ROW_W-1:0] load_agen_start_row;
  logic          [  ROW_BYTES_W-1:0] load_agen_start_offset;
  logic          [       AXI_AW-1:0] load_agen_start_addr;
  logic          [       AXI_AW-1:0] load_agen_start_next_addr;
  spad_line_t                        load_agen_start_line;
  spad_line_t                        load_agen_start_next_line;
  logic                              load_agen_stop;
  logic                              load_agen_halt;
  logic                              load_agen_finished;
  logic                              load_agen_stopped;
  logic          [        ROW_W-1:0] load_agen_pos_row;
  logic          [  ROW_BYTES_W-1:0] load_agen_pos_offset;
  logic                              load_agen_valid;
  dma_burst_t                        load_agen_burst;
  logic                              load_op_begin;
  logic                              load_tt_req_valid;
  logic                              load_tt_req_ready;
  tt_req_t                           load_tt_req;
  logic                              load_tt_rsp_valid;

  logic                              store_agen_load;
  logic                              store_agen_clear;
  job_class_e                        store_agen_cls;
  logic                              store_agen_tag;
  logic          [        ROW_W-1:0] store_agen_rows;
  logic          [  ROW_BYTES_W-1:0] store_agen_row_bytes;
  logic          [             31:0] store_agen_mem_pitch;
  logic          [             15:0] store_agen_spad_pitch;
  logic          [        ROW_W-1:0] store_agen_start_row;
  logic          [  ROW_BYTES_W-1:0] store_agen_start_offset;
  logic          [       AXI_AW-1:0] store_agen_start_addr;
  logic          [       AXI_AW-1:0] store_agen_start_next_addr;
  spad_line_t                        store_agen_start_line;
  spad_line_t                        store_agen_start_next_line;
  logic                              store_agen_stop;
  logic                              store_agen_halt;
  logic                              store_agen_finished;
  logic                              store_agen_stopped;
  logic          [        ROW_W-1:0] store_agen_pos_row;
  logic          [  ROW_BYTES_W-1:0] store_agen_pos_offset;
  logic                              store_agen_valid;
  dma_burst_t                        store_agen_burst;
  logic                              store_op_begin;
  logic                              store_tt_req_valid;
  logic                              store_tt_req_ready;
  tt_req_t                           store_tt_req;
  logic                              store_tt_rsp_valid;

  // PATH HANDSHAKES AND EVENTS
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
  logic                              rd_data_tag;
  logic          [              1:0] rd_line_busy;
  logic                              rd_ctl_last;
  logic                              rd_ctl_err;
  logic          [              1:0] rd_class_err;
  logic                              ctl_lines_idle;
  logic          [    LINE_BITS-1:0] ctl_line;
  logic                              wr_data_issue;
  job_class_e                        wr_data_issue_cls;
  dma_wr_state_t                     wr_state;
  logic                              wr_data_beat;
  logic                              wr_data_last;
  logic                              wr_data_tag;
  logic                              wr_data_resp;
  logic                              wr_data_resp_tag;
  logic                              wr_data_resp_err;
  logic                              wr_ctl_resp;
  logic                              wr_ctl_resp_err;
  logic          [              1:0] wr_class_err;
  logic          [BURST_COUNT_W-1:0] wr_class_count             [2];

  // TABLE PORT
  // The engines share the one resolution port, granted in turn with one
  // request in flight, so the answer goes to the engine that asked.
  logic          [              1:0] tt_want;
  logic          [              1:0] tt_grant;
  logic                              tt_open_q;
  logic                              tt_owner_q;

  assign tt_want = {store_tt_req_valid, load_tt_req_valid} & {2{!tt_open_q}};

  snr_rr_arb #(
      .N(2)
  ) u_tt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (tt_want),
      .advance(dma_tt_req_valid && tt_dma_req_ready),
      .gnt    (tt_grant)
  );

  assign dma_tt_req_valid   = (tt_want != '0);
  assign dma_tt_req         = tt_grant[1] ? store_tt_req : load_tt_req;
  assign load_tt_req_ready  = tt_grant[0] && tt_dma_req_ready;
  assign store_tt_req_ready = tt_grant[1] && tt_dma_req_ready;
  assign load_tt_rsp_valid  = tt_dma_rsp_valid && tt_open_q && !tt_owner_q;
  assign store_tt_rsp_valid = tt_dma_rsp_valid && tt_open_q && tt_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_open_q  <= 1'b0;
      tt_owner_q <= 1'b0;
    end else if (dma_tt_req_valid && tt_dma_req_ready) begin
      tt_open_q  <= 1'b1;
      tt_owner_q <= tt_grant[1];
    end else if (tt_dma_rsp_valid) begin
      tt_open_q <= 1'b0;
    end
  end

  // LOAD ENGINE
  snr_dma_op #(
      .STORE(1'b0)
  ) u_load_op (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_op_valid         (cp_ld_op_valid),
      .op_ready            (ld_cp_op_ready),
      .cp_op               (cp_ld_op),
      .cp_stop             (cp_ld_stop),
      .rsp_valid           (ld_cp_rsp_valid),
      .rsp                 (ld_cp_rsp),
      .busy                (ld_cp_busy),
      .tt_req_valid        (load_tt_req_valid),
      .tt_req_ready        (load_tt_req_ready),
      .tt_req              (load_tt_req),
      .tt_rsp_valid        (load_tt_rsp_valid),
      .tt_rsp              (tt_dma_rsp),
      .agen_load           (load_agen_load),
      .agen_clear          (load_agen_clear),
      .agen_cls            (load_agen_cls),
      .agen_tag            (load_agen_tag),
      .agen_rows           (load_agen_rows),
      .agen_row_bytes      (load_agen_row_bytes),
      .agen_mem_pitch      (load_agen_mem_pitch),
      .agen_spad_pitch     (load_agen_spad_pitch),
      .agen_start_row      (load_agen_start_row),
      .agen_start_offset   (load_agen_start_offset),
      .agen_start_addr     (load_agen_start_addr),
      .agen_start_next_addr(load_agen_start_next_addr),
      .agen_start_line     (load_agen_start_line),
      .agen_start_next_line(load_agen_start_next_line),
      .agen_stop           (load_agen_stop),
      .agen_halt           (load_agen_halt),
      .agen_finished       (load_agen_finished),
      .agen_stopped        (load_agen_stopped),
      .agen_pos_row        (load_agen_pos_row),
      .agen_pos_offset     (load_agen_pos_offset),
      .op_begin            (load_op_begin),
      .issue               (rd_data_take),
      .done                (rd_data_last),
      .done_tag            (rd_data_tag),
      .fail                (rd_data_err),
      .fail_tag            (rd_data_tag),
      .line_busy           (rd_line_busy),
      .resp                (1'b0),
      .resp_tag            (1'b0),
      .resp_err            (1'b0),
      .wr_state            ('0)
  );

  snr_dma_agen u_load_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_load        (load_agen_load),
      .op_clear       (load_agen_clear),
      .op_cls         (load_agen_cls),
      .op_tag         (load_agen_tag),
      .op_rows        (load_agen_rows),
      .op_row_bytes   (load_agen_row_bytes),
      .op_mem_pitch   (load_agen_mem_pitch),
      .op_spad_pitch  (load_agen_spad_pitch),
      .start_row      (load_agen_start_row),
      .start_offset   (load_agen_start_offset),
      .start_addr     (load_agen_start_addr),
      .start_next_addr(load_agen_start_next_addr),
      .start_line     (load_agen_start_line),
      .start_next_line(load_agen_start_next_line),
      .stop           (load_agen_stop),
      .halt           (load_agen_halt),
      .burst_valid    (load_agen_valid),
      .burst_take     (rd_data_take),
      .burst          (load_agen_burst),
      .finished       (load_agen_finished),
      .stopped        (load_agen_stopped),
      .pos_row        (load_agen_pos_row),
      .pos_offset     (load_agen_pos_offset)
  );

  // STORE ENGINE
  snr_dma_op #(
      .STORE(1'b1)
  ) u_store_op (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cp_op_valid         (cp_st_op_valid),
      .op_ready            (st_cp_op_ready),
      .cp_op               (cp_st_op),
      .cp_stop             (cp_st_stop),
      .rsp_valid           (st_cp_rsp_valid),
      .rsp                 (st_cp_rsp),
      .busy                (st_cp_busy),
      .tt_req_valid        (store_tt_req_valid),
      .tt_req_ready        (store_tt_req_ready),
      .tt_req              (store_tt_req),
      .tt_rsp_valid        (store_tt_rsp_valid),
      .tt_rsp              (tt_dma_rsp),
      .agen_load           (store_agen_load),
      .agen_clear          (store_agen_clear),
      .agen_cls            (store_agen_cls),
      .agen_tag            (store_agen_tag),
      .agen_rows           (store_agen_rows),
      .agen_row_bytes      (store_agen_row_bytes),
      .agen_mem_pitch      (store_agen_mem_pitch),
      .agen_spad_pitch     (store_agen_spad_pitch),
      .agen_start_row      (store_agen_start_row),
      .agen_start_offset   (store_agen_start_offset),
      .agen_start_addr     (store_agen_start_addr),
      .agen_start_next_addr(store_agen_start_next_addr),
      .agen_start_line     (store_agen_start_line),
      .agen_start_next_line(store_agen_start_next_line),
      .agen_stop           (store_agen_stop),
      .agen_halt           (store_agen_halt),
      .agen_finished       (store_agen_finished),
      .agen_stopped        (store_agen_stopped),
      .agen_pos_row        (store_agen_pos_row),
      .agen_pos_offset     (store_agen_pos_offset),
      .op_begin            (store_op_begin),
      .issue               (wr_data_issue),
      .done                (wr_data_last),
      .done_tag            (wr_data_tag),
      .fail                (1'b0),
      .fail_tag            (1'b0),
      .line_busy           (2'b00),
      .resp                (wr_data_resp),
      .resp_tag            (wr_data_resp_tag),
      .resp_err            (wr_data_resp_err),
      .wr_state            (wr_state)
  );

  snr_dma_agen u_store_agen (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_load        (store_agen_load),
      .op_clear       (store_agen_clear),
      .op_cls         (store_agen_cls),
      .op_tag         (store_agen_tag),
      .op_rows        (store_agen_rows),
      .op_row_bytes   (store_agen_row_bytes),
      .op_mem_pitch   (store_agen_mem_pitch),
      .op_spad_pitch  (store_agen_spad_pitch),
      .start_row      (store_agen_start_row),
      .start_offset   (store_agen_start_offset),
      .start_addr     (store_agen_start_addr),
      .start_next_addr(store_agen_start_next_addr),
      .start_line     (store_agen_start_line),
      .start_next_line(store_agen_start_next_line),
      .stop           (store_agen_stop),
      .halt           (store_agen_halt),
      .burst_valid    (store_agen_valid),
      .burst_take     (wr_data_take),
      .burst          (store_agen_burst),
      .finished       (store_agen_finished),
      .stopped        (store_agen_stopped),
      .pos_row        (store_agen_pos_row),
      .pos_offset     (store_agen_pos_offset)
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
      .spad_w_idle         (ctl_lines_idle),
      .rd_line             (ctl_line)
  );

  // READ PATH
  snr_dma_rd #(
      .SPAD_W_DEPTH(SPAD_W_DEPTH)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .data_valid          (load_agen_valid),
      .data_take           (rd_data_take),
      .data_burst          (load_agen_burst),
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
      .data_tag            (rd_data_tag),
      .data_line_busy      (rd_line_busy),
      .ctl_last            (rd_ctl_last),
      .ctl_err             (rd_ctl_err),
      .class_err           (rd_class_err),
      .class_pending       (dma_cp_rd_pending),
      .ctl_lines_idle      (ctl_lines_idle),
      .ctl_line            (ctl_line)
  );

  // WRITE PATH
  snr_dma_wr #(
      .LINE_DEPTH(LINE_DEPTH),
      .PEND_DEPTH(PEND_DEPTH)
  ) u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .data_valid          (store_agen_valid),
      .data_take           (wr_data_take),
      .data_burst          (store_agen_burst),
      .data_row            (store_agen_pos_row),
      .data_offset         (store_agen_pos_offset),
      .hold                (store_agen_stop || store_agen_halt),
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
      .op_begin            (store_op_begin),
      .state               (wr_state),
      .data_issue          (wr_data_issue),
      .data_issue_cls      (wr_data_issue_cls),
      .data_beat           (wr_data_beat),
      .data_last           (wr_data_last),
      .data_tag            (wr_data_tag),
      .data_resp           (wr_data_resp),
      .data_resp_tag       (wr_data_resp_tag),
      .data_resp_err       (wr_data_resp_err),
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
  // which load exactly when a burst is taken.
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
        ar_cls_q  <= load_agen_burst.cls;
      end
      if (wr_ctl_take || wr_data_issue) begin
        aw_data_q <= wr_data_issue;
        aw_cls_q  <= wr_data_issue_cls;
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

  logic unused_dma;
  assign unused_dma = ^{load_op_begin, load_agen_stop, load_agen_halt, load_agen_pos_row,
                        load_agen_pos_offset};

endmodule

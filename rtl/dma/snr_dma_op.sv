// DMA op front end: checks, table resolution, start position and the op answer.
module snr_dma_op
  import snr_pkg::*;
  import snr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // OP PORT
    input  logic      cp_dma_op_valid,
    output logic      dma_cp_op_ready,
    input  unit_op_t  cp_dma_op,
    input  logic      cp_dma_stop,
    output logic      dma_cp_rsp_valid,
    output unit_rsp_t dma_cp_rsp,

    // TENSOR TABLE
    output logic    dma_tt_req_valid,
    input  logic    tt_dma_req_ready,
    output tt_req_t dma_tt_req,
    input  logic    tt_dma_rsp_valid,
    input  tt_rsp_t tt_dma_rsp,

    // ADDRESS GENERATOR
    output logic                         agen_load,
    output logic                         agen_clear,
    output job_class_e                   agen_cls,
    output logic       [      ROW_W-1:0] agen_rows,
    output logic       [ROW_BYTES_W-1:0] agen_row_bytes,
    output logic       [           31:0] agen_mem_pitch,
    output logic       [           15:0] agen_spad_pitch,
    output logic       [      ROW_W-1:0] agen_start_row,
    output logic       [ROW_BYTES_W-1:0] agen_start_offset,
    output logic       [     AXI_AW-1:0] agen_start_addr,
    output logic       [     AXI_AW-1:0] agen_start_next_addr,
    output spad_line_t                   agen_start_line,
    output spad_line_t                   agen_start_next_line,
    output logic                         agen_stop,
    output logic                         agen_halt,
    input  logic                         agen_finished,
    input  logic                         agen_stopped,
    input  logic       [      ROW_W-1:0] agen_pos_row,
    input  logic       [ROW_BYTES_W-1:0] agen_pos_offset,

    // ENGINE EVENTS
    output logic op_store,
    output logic op_begin,
    output logic op_end,
    input logic rd_data_issue,
    input logic rd_data_last,
    input logic rd_data_err,
    input logic spad_w_idle,
    input logic wr_data_issue,
    input logic wr_data_last,
    input logic wr_op_resp,
    input logic wr_op_resp_err,
    input dma_wr_state_t wr_state,

    output logic dma_cp_busy
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_MULTIPLY,
    S_SUM,
    S_CHECK,
    S_TT_REQ,
    S_TT_WAIT,
    S_ADDRESS,
    S_START,
    S_RUN
  } state_e;

  localparam int unsigned FOOT_W = 49;  // (rows - 1) * pitch + row bytes
  localparam int unsigned SKIP_W = 48;
  localparam int unsigned LINE_SUM_W = 34;
  localparam int unsigned ROW_LINES_W = ROW_BYTES_W - LINE_OFFSET_W + 1;
  localparam logic [64:0] ADDR_SPACE = 65'(1) << AXI_AW;

  state_e            state_q;

  // LATCHED OP
  op_dma_t           op_q;
  logic              store_q;
  job_class_e        cls_q;
  logic       [15:0] start_row_q;
  logic       [15:0] start_offset_q;
  spad_line_t        win_base_q;
  spad_line_t        win_limit_q;
  logic              absolute_q;

  op_dma_t           op_in;
  assign op_in = op_dma_t'(cp_dma_op.op.body);

  // PRODUCTS AND SUMS
  logic [           31:0] foot_lo_q;
  logic [           31:0] foot_hi_q;
  logic [           31:0] skip_lo_q;
  logic [           31:0] skip_hi_q;
  logic [           31:0] span_lines_q;
  logic [           31:0] skip_lines_q;
  logic                   bad_q;
  logic [     FOOT_W-1:0] foot_q;
  logic [     SKIP_W-1:0] skip_q;
  logic [ LINE_SUM_W-1:0] spad_end_q;
  logic [ LINE_SUM_W-1:0] row_line_q;
  logic [     AXI_AW-1:0] base_q;

  logic [           15:0] rows_less;
  logic [ROW_LINES_W-1:0] row_lines;
  logic                   bad_field;
  logic [           64:0] abs_end;
  logic                   window_bad;
  logic                   abs_over;

  assign rows_less = op_q.rows - 1'b1;
  assign row_lines = ROW_LINES_W'((17'(op_q.row_bytes[15:0]) + 17'(LINE_BYTES - 1)) >> LINE_OFFSET_W);

  // Field errors are found on the latched op, first cycle after accept.
  always_comb begin
    bad_field = 1'b0;
    if (op_q.rows == '0 || op_q.row_bytes == '0 || op_q.row_bytes[31:16] != '0) bad_field = 1'b1;
    if (op_q.mem_offset[3:0] != '0 || op_q.mem_pitch[3:0] != '0) bad_field = 1'b1;
    if (store_q && absolute_q) bad_field = 1'b1;
    if (!absolute_q && op_q.entry[7:TT_IDX_W] != '0) bad_field = 1'b1;
    if (start_row_q >= op_q.rows || start_offset_q >= op_q.row_bytes[15:0]) bad_field = 1'b1;
    if (start_offset_q[LINE_OFFSET_W-1:0] != '0) bad_field = 1'b1;
  end

  assign abs_end = 65'(op_q.mem_offset) + 65'(foot_q);
  assign abs_over = absolute_q && (abs_end > ADDR_SPACE);
  assign window_bad = (LINE_SUM_W'(op_q.spad_line) < LINE_SUM_W'(win_base_q)) ||
                      (spad_end_q > LINE_SUM_W'(win_limit_q));

  // STOP AND ERROR
  logic rsp_valid_q;
  logic op_accept;
  logic answer;
  logic stop_q;
  err_e err_q;
  err_e check_err;
  logic run_err;
  err_e run_err_code;

  assign op_accept = cp_dma_op_valid && dma_cp_op_ready;

  always_comb begin
    check_err = ERR_NONE;
    if (bad_q || abs_over) begin
      check_err = ERR_BAD_OP;
    end else if (window_bad) begin
      check_err = ERR_WINDOW;
    end
  end

  assign run_err      = (state_q == S_RUN) && (rd_data_err || wr_op_resp_err);
  assign run_err_code = rd_data_err ? ERR_RD_RESP : ERR_WR_RESP;

  // The stop level of the previous op is still high in its response cycle,
  // so it is not taken for an op accepted in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (answer || op_accept || (state_q != S_IDLE)) begin
      stop_q <= !answer && (stop_q || (cp_dma_stop && !rsp_valid_q));
    end
  end

  // COUNTERS
  // Bursts of the op that still owe data beats or responses.
  logic [BURST_COUNT_W-1:0] rd_open_q;
  logic [BURST_COUNT_W-1:0] w_open_q;
  logic [BURST_COUNT_W-1:0] b_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q <= '0;
      w_open_q  <= '0;
      b_open_q  <= '0;
    end else begin
      if (rd_data_issue != rd_data_last) begin
        rd_open_q <= rd_data_issue ? rd_open_q + 1'b1 : rd_open_q - 1'b1;
      end
      if (wr_data_issue != wr_data_last) begin
        w_open_q <= wr_data_issue ? w_open_q + 1'b1 : w_open_q - 1'b1;
      end
      if (op_accept) begin
        b_open_q <= '0;
      end else if (wr_data_issue != wr_op_resp) begin
        b_open_q <= wr_data_issue ? b_open_q + 1'b1 : b_open_q - 1'b1;
      end
    end
  end

  // ANSWER
  logic        rd_quiet;
  logic        w_quiet;
  rsp_status_e answer_status;

  assign rd_quiet = (rd_open_q == '0) && spad_w_idle;
  assign w_quiet  = (w_open_q == '0);

  always_comb begin
    answer        = 1'b0;
    answer_status = RSP_DONE;
    if (state_q == S_CHECK && check_err != ERR_NONE) begin
      answer        = 1'b1;
      answer_status = RSP_ERROR;
    end else if (state_q == S_TT_WAIT && tt_dma_rsp_valid && tt_dma_rsp.err != ERR_NONE) begin
      answer        = 1'b1;
      answer_status = RSP_ERROR;
    end else if (state_q == S_RUN) begin
      if (err_q != ERR_NONE) begin
        answer        = rd_quiet && w_quiet && wr_state.settled;
        answer_status = RSP_ERROR;
      end else if (store_q && wr_state.cut) begin
        answer        = w_quiet && wr_state.settled;
        answer_status = RSP_STOPPED;
      end else if (agen_finished) begin
        answer        = store_q ? (w_quiet && b_open_q == '0 && wr_state.settled) : rd_quiet;
        answer_status = RSP_DONE;
      end else if (agen_stopped) begin
        answer        = store_q ? (w_quiet && wr_state.settled) : rd_quiet;
        answer_status = RSP_STOPPED;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= ERR_NONE;
    end else if (op_accept) begin
      err_q <= ERR_NONE;
    end else if (err_q == ERR_NONE) begin
      if (state_q == S_CHECK) begin
        err_q <= check_err;
      end else if (state_q == S_TT_WAIT && tt_dma_rsp_valid) begin
        err_q <= tt_dma_rsp.err;
      end else if (run_err) begin
        err_q <= run_err_code;
      end
    end
  end

  unit_rsp_t rsp_q;
  err_e      answer_err;

  always_comb begin
    answer_err = err_q;
    if (state_q == S_CHECK) begin
      answer_err = check_err;
    end else if (state_q == S_TT_WAIT) begin
      answer_err = tt_dma_rsp.err;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= answer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else if (answer) begin
      rsp_q        <= '0;
      rsp_q.status <= answer_status;
      rsp_q.err    <= (answer_status == RSP_ERROR) ? answer_err : ERR_NONE;
      if (answer_status == RSP_STOPPED && store_q && wr_state.cut) begin
        rsp_q.next <= {wr_state.row, wr_state.offset};
      end else if (answer_status == RSP_STOPPED) begin
        rsp_q.next <= {agen_pos_row, agen_pos_offset};
      end
    end
  end

  assign dma_cp_rsp_valid = rsp_valid_q;
  assign dma_cp_rsp       = rsp_q;

  // STATE
  // Nothing is taken until the first clock edge after reset.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (answer) begin
      state_q <= S_IDLE;
    end else begin
      case (state_q)
        S_IDLE: if (op_accept) state_q <= S_MULTIPLY;
        S_MULTIPLY: state_q <= S_SUM;
        S_SUM: state_q <= S_CHECK;
        S_CHECK: state_q <= S_TT_REQ;
        S_TT_REQ: if (tt_dma_req_ready) state_q <= S_TT_WAIT;
        S_TT_WAIT: if (tt_dma_rsp_valid) state_q <= S_ADDRESS;
        S_ADDRESS: state_q <= S_START;
        S_START: state_q <= S_RUN;
        default: state_q <= state_q;
      endcase
    end
  end

  // OP FIELDS
  always_ff @(posedge clk) begin
    if (op_accept) begin
      op_q           <= op_in;
      store_q        <= (cp_dma_op.op.hdr.subop == DMA_STORE);
      cls_q          <= cp_dma_op.cls;
      start_row_q    <= cp_dma_op.start[31:16];
      start_offset_q <= cp_dma_op.start[15:0];
      win_base_q     <= cp_dma_op.win_base;
      win_limit_q    <= cp_dma_op.win_limit;
      absolute_q     <= !op_in.mflags[DMA_MF_ENTRY];
    end
  end

  logic subop_bad_q;

  always_ff @(posedge clk) begin
    if (op_accept) begin
      subop_bad_q <= (cp_dma_op.op.hdr.subop != DMA_LOAD) && (cp_dma_op.op.hdr.subop != DMA_STORE);
    end
  end

  // Both products are split in 16 x 16 halves to keep each stage short.
  always_ff @(posedge clk) begin
    if (state_q == S_MULTIPLY) begin
      foot_lo_q    <= rows_less * op_q.mem_pitch[15:0];
      foot_hi_q    <= rows_less * op_q.mem_pitch[31:16];
      skip_lo_q    <= start_row_q * op_q.mem_pitch[15:0];
      skip_hi_q    <= start_row_q * op_q.mem_pitch[31:16];
      span_lines_q <= rows_less * op_q.spad_pitch;
      skip_lines_q <= start_row_q * op_q.spad_pitch;
      bad_q        <= bad_field || subop_bad_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_SUM) begin
      foot_q <= {foot_hi_q, 16'h0} + FOOT_W'(foot_lo_q) + FOOT_W'(op_q.row_bytes[15:0]);
      skip_q <= {skip_hi_q, 16'h0} + SKIP_W'(skip_lo_q);
      spad_end_q <= LINE_SUM_W'(op_q.spad_line) + LINE_SUM_W'(span_lines_q) + LINE_SUM_W'(row_lines);
      row_line_q <= LINE_SUM_W'(op_q.spad_line) + LINE_SUM_W'(skip_lines_q);
    end
  end

  // TABLE REQUEST
  // Offsets and lengths past 40 bits saturate, so the size check fails them.
  tt_req_t tt_req_q;

  always_ff @(posedge clk) begin
    if (state_q == S_CHECK) begin
      tt_req_q.entry    <= op_q.entry[TT_IDX_W-1:0];
      tt_req_q.cls      <= cls_q;
      tt_req_q.write    <= store_q;
      tt_req_q.absolute <= absolute_q;
      tt_req_q.offset   <= (op_q.mem_offset[63:AXI_AW] != '0) ? '1 : op_q.mem_offset[AXI_AW-1:0];
      tt_req_q.length   <= (foot_q[FOOT_W-1:AXI_AW] != '0) ? '1 : foot_q[AXI_AW-1:0];
    end
  end

  assign dma_tt_req_valid = (state_q == S_TT_REQ);
  assign dma_tt_req       = tt_req_q;

  // START POSITION
  logic [AXI_AW-1:0] row_addr_q;

  always_ff @(posedge clk) begin
    if (state_q == S_TT_WAIT && tt_dma_rsp_valid) begin
      base_q <= tt_dma_rsp.addr;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_ADDRESS) begin
      row_addr_q <= base_q + op_q.mem_offset[AXI_AW-1:0] + skip_q[AXI_AW-1:0];
    end
  end

  assign agen_load = (state_q == S_START);
  assign agen_clear = answer;
  assign agen_cls = cls_q;
  assign agen_rows = op_q.rows;
  assign agen_row_bytes = op_q.row_bytes[ROW_BYTES_W-1:0];
  assign agen_mem_pitch = op_q.mem_pitch;
  assign agen_spad_pitch = op_q.spad_pitch;
  assign agen_start_row = start_row_q;
  assign agen_start_offset = start_offset_q;
  assign agen_start_addr = row_addr_q + AXI_AW'(start_offset_q);
  assign agen_start_next_addr = row_addr_q + AXI_AW'(op_q.mem_pitch);
  assign agen_start_line      = SPAD_LINE_W'(row_line_q) +
                                SPAD_LINE_W'(start_offset_q[15:LINE_OFFSET_W]);
  assign agen_start_next_line = SPAD_LINE_W'(row_line_q) + op_q.spad_pitch;
  assign agen_stop = stop_q;
  assign agen_halt = (err_q != ERR_NONE);

  assign op_store = store_q;
  assign op_begin = op_accept;
  assign op_end = answer;
  assign dma_cp_op_ready = live_q && (state_q == S_IDLE);
  assign dma_cp_busy = (state_q != S_IDLE);

  logic unused_op;
  assign unused_op = ^{op_q.rsvd, op_q.rsvd7, op_q.arg, op_q.mflags[7:1], cp_dma_op.op.hdr.opcode,
                       cp_dma_op.op.hdr.wait_mask, cp_dma_op.op.hdr.flags, cp_dma_op.ctx,
                       row_line_q[LINE_SUM_W-1:SPAD_LINE_W], skip_q[SKIP_W-1:AXI_AW]};

endmodule

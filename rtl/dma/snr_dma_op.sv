// DMA engine front end: checks, table resolution and start position of each op, and in-order answers.
module snr_dma_op
  import snr_pkg::*;
  import snr_dma_pkg::*;
#(
    parameter bit STORE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // OP PORT
    input  logic            cp_op_valid,
    output logic            op_ready,
    input  unit_op_t        cp_op,
    input  logic      [1:0] cp_stop,
    output logic            rsp_valid,
    output unit_rsp_t       rsp,
    output logic            busy,

    // TENSOR TABLE
    output logic    tt_req_valid,
    input  logic    tt_req_ready,
    output tt_req_t tt_req,
    input  logic    tt_rsp_valid,
    input  tt_rsp_t tt_rsp,

    // ADDRESS GENERATOR
    output logic                         agen_load,
    output logic                         agen_clear,
    output job_class_e                   agen_cls,
    output logic                         agen_tag,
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

    // PATH EVENTS
    output logic                op_begin,
    input  logic                issue,      // a data burst of the issuing op was sent
    input  logic                done,       // last R beat or last W beat of a data burst
    input  logic                done_tag,
    input  logic                fail,       // read error beat of a data burst
    input  logic                fail_tag,
    input  logic          [1:0] line_busy,  // lines of each record wait for the scratchpad
    input  logic                resp,       // B response of a data burst
    input  logic                resp_tag,
    input  logic                resp_err,
    input  dma_wr_state_t       wr_state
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
  job_class_e        cls_q;
  logic       [15:0] start_row_q;
  logic       [15:0] start_offset_q;
  spad_line_t        win_base_q;
  spad_line_t        win_limit_q;
  logic              absolute_q;

  op_dma_t           op_in;
  assign op_in = op_dma_t'(cp_op.op.body);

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
    if (STORE && absolute_q) bad_field = 1'b1;
    if (!absolute_q && op_q.entry[7:TT_IDX_W] != '0) bad_field = 1'b1;
    if (start_row_q >= op_q.rows || start_offset_q >= op_q.row_bytes[15:0]) bad_field = 1'b1;
    if (start_offset_q[LINE_OFFSET_W-1:0] != '0) bad_field = 1'b1;
  end

  assign abs_end = 65'(op_q.mem_offset) + 65'(foot_q);
  assign abs_over = absolute_q && (abs_end > ADDR_SPACE);
  assign window_bad = (LINE_SUM_W'(op_q.spad_line) < LINE_SUM_W'(win_base_q)) ||
                      (spad_end_q > LINE_SUM_W'(win_limit_q));

  // OP RECORDS
  // Two records in a ring, in op order. The issuing op is the newest and
  // leaves the issue stage when it has sent its last burst or stopped, while
  // its data and responses still drain.
  logic live_q;
  logic op_accept;
  logic head_q;
  logic tail_q;
  logic iss_q;
  logic valid_q[2];
  logic ended_q[2];
  logic stopped_q[2];
  job_class_e rec_cls_q[2];
  err_e err_q[2];
  logic [31:0] next_q[2];
  logic [BURST_COUNT_W-1:0] open_q[2];  // bursts owing data beats or W beats
  logic [BURST_COUNT_W-1:0] bresp_q[2];  // bursts owing B responses
  logic [BURST_COUNT_W-1:0] orphan_q;  // B responses of stores that have answered

  assign op_ready  = live_q && (state_q == S_IDLE) && !(valid_q[0] && valid_q[1]);
  assign op_accept = cp_op_valid && op_ready;
  assign busy      = valid_q[0] || valid_q[1];

  // RECORD VIEWS
  // Records are picked by muxes on the one-bit pointers.
  logic                           head_valid;
  logic                           head_ended;
  logic                           head_stopped;
  err_e                           head_err;
  logic       [             31:0] head_next;
  logic       [BURST_COUNT_W-1:0] head_open;
  logic       [BURST_COUNT_W-1:0] head_bresp;
  logic                           older_valid;
  err_e                           older_err;
  job_class_e                     older_cls;
  err_e                           issuing_err;

  assign head_valid   = head_q ? valid_q[1] : valid_q[0];
  assign head_ended   = head_q ? ended_q[1] : ended_q[0];
  assign head_stopped = head_q ? stopped_q[1] : stopped_q[0];
  assign head_err     = head_q ? err_q[1] : err_q[0];
  assign head_next    = head_q ? next_q[1] : next_q[0];
  assign head_open    = head_q ? open_q[1] : open_q[0];
  assign head_bresp   = head_q ? bresp_q[1] : bresp_q[0];
  assign older_valid  = iss_q ? valid_q[0] : valid_q[1];
  assign older_err    = iss_q ? err_q[0] : err_q[1];
  assign older_cls    = iss_q ? rec_cls_q[0] : rec_cls_q[1];
  assign issuing_err  = iss_q ? err_q[1] : err_q[0];

  // STOP
  // The class level is sampled a cycle late. An op of the same class held
  // ahead of the issuing op that has failed stops it like a stop.
  logic [1:0] stop_q;
  logic       kill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= '0;
      kill_q <= 1'b0;
    end else begin
      stop_q <= cp_stop;
      if (op_accept) begin
        kill_q <= 1'b0;
      end else if (older_valid && older_err != ERR_NONE && older_cls == cls_q &&
                   state_q != S_IDLE) begin
        kill_q <= 1'b1;
      end
    end
  end

  // ISSUE STAGE END
  err_e        check_err;
  logic        settled;
  logic        halted;
  logic        iss_end;
  logic        iss_stopped;
  logic [31:0] iss_next;
  err_e        iss_err;

  always_comb begin
    check_err = ERR_NONE;
    if (bad_q || abs_over) begin
      check_err = ERR_BAD_OP;
    end else if (window_bad) begin
      check_err = ERR_WINDOW;
    end
  end

  assign settled = !STORE || wr_state.settled;
  assign halted  = (issuing_err != ERR_NONE);

  always_comb begin
    iss_end     = 1'b0;
    iss_stopped = 1'b0;
    iss_next    = {agen_pos_row, agen_pos_offset};
    iss_err     = ERR_NONE;
    if (state_q == S_CHECK && check_err != ERR_NONE) begin
      iss_end = 1'b1;
      iss_err = check_err;
    end else if (state_q == S_TT_WAIT && tt_rsp_valid && tt_rsp.err != ERR_NONE) begin
      iss_end = 1'b1;
      iss_err = tt_rsp.err;
    end else if (state_q == S_RUN && settled) begin
      if (halted) begin
        iss_end = 1'b1;
      end else if (STORE && wr_state.cut) begin
        iss_end     = 1'b1;
        iss_stopped = 1'b1;
        iss_next    = {wr_state.row, wr_state.offset};
      end else if (agen_finished) begin
        iss_end = 1'b1;
      end else if (agen_stopped) begin
        iss_end     = 1'b1;
        iss_stopped = 1'b1;
      end
    end
  end

  // ANSWER
  logic        answer;
  logic        drained;
  rsp_status_e answer_status;
  logic        rsp_valid_q;
  unit_rsp_t   rsp_q;

  always_comb begin
    answer_status = RSP_DONE;
    if (head_err != ERR_NONE) begin
      answer_status = RSP_ERROR;
    end else if (head_stopped) begin
      answer_status = RSP_STOPPED;
    end
  end

  if (STORE) begin : g_store_drained
    assign drained = (head_open == '0) && ((answer_status != RSP_DONE) || (head_bresp == '0));
  end else begin : g_load_drained
    assign drained = (head_open == '0) && !line_busy[head_q];
  end

  assign answer = head_valid && head_ended && drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= answer;
      if (answer) begin
        rsp_q        <= '0;
        rsp_q.status <= answer_status;
        rsp_q.err    <= head_err;
        if (answer_status == RSP_STOPPED) begin
          rsp_q.next <= head_next;
        end
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp       = rsp_q;

  // RING POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      head_q <= 1'b0;
      tail_q <= 1'b0;
      iss_q  <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (answer) head_q <= !head_q;
      if (op_accept) begin
        tail_q <= !tail_q;
        iss_q  <= tail_q;
      end
    end
  end

  // RECORDS
  logic resp_live;

  assign resp_live = resp && (orphan_q == '0);

  for (genvar r = 0; r < 2; r++) begin : g_rec
    logic take;
    logic leave;
    logic sent;
    logic back;
    logic acked;

    assign take  = op_accept && (tail_q == 1'(r));
    assign leave = answer && (head_q == 1'(r));
    assign sent  = issue && (iss_q == 1'(r));
    assign back  = done && (done_tag == 1'(r));
    assign acked = resp_live && (resp_tag == 1'(r));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[r]   <= 1'b0;
        ended_q[r]   <= 1'b0;
        stopped_q[r] <= 1'b0;
        rec_cls_q[r] <= CLS_TRAIN;
        err_q[r]     <= ERR_NONE;
        next_q[r]    <= '0;
      end else if (take) begin
        valid_q[r]   <= 1'b1;
        ended_q[r]   <= 1'b0;
        stopped_q[r] <= 1'b0;
        rec_cls_q[r] <= cp_op.cls;
        err_q[r]     <= ERR_NONE;
        next_q[r]    <= '0;
      end else if (leave) begin
        valid_q[r] <= 1'b0;
      end else begin
        if (iss_end && iss_q == 1'(r)) begin
          ended_q[r]   <= 1'b1;
          stopped_q[r] <= iss_stopped;
          next_q[r]    <= iss_next;
        end
        if (err_q[r] == ERR_NONE && valid_q[r]) begin
          if (iss_end && iss_q == 1'(r) && iss_err != ERR_NONE) begin
            err_q[r] <= iss_err;
          end else if (fail && fail_tag == 1'(r)) begin
            err_q[r] <= ERR_RD_RESP;
          end else if (acked && resp_err) begin
            err_q[r] <= ERR_WR_RESP;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[r]  <= '0;
        bresp_q[r] <= '0;
      end else if (take || leave) begin
        open_q[r]  <= '0;
        bresp_q[r] <= '0;
      end else begin
        if (sent != back) open_q[r] <= sent ? open_q[r] + 1'b1 : open_q[r] - 1'b1;
        if (STORE && (sent != acked)) bresp_q[r] <= sent ? bresp_q[r] + 1'b1 : bresp_q[r] - 1'b1;
      end
    end
  end

  // A stopped or failed store answers before its B responses, which then
  // come back ahead of every later burst because B keeps AW order.
  logic [BURST_COUNT_W-1:0] left_behind;

  assign left_behind = (STORE && answer) ?
      head_bresp - BURST_COUNT_W'(resp_live && resp_tag == head_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= '0;
    end else begin
      orphan_q <= orphan_q - BURST_COUNT_W'(resp && orphan_q != '0) + left_behind;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (iss_end) begin
      state_q <= S_IDLE;
    end else begin
      case (state_q)
        S_IDLE: if (op_accept) state_q <= S_MULTIPLY;
        S_MULTIPLY: state_q <= S_SUM;
        S_SUM: state_q <= S_CHECK;
        S_CHECK: state_q <= S_TT_REQ;
        S_TT_REQ: if (tt_req_ready) state_q <= S_TT_WAIT;
        S_TT_WAIT: if (tt_rsp_valid) state_q <= S_ADDRESS;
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
      cls_q          <= cp_op.cls;
      start_row_q    <= cp_op.start[31:16];
      start_offset_q <= cp_op.start[15:0];
      win_base_q     <= cp_op.win_base;
      win_limit_q    <= cp_op.win_limit;
      absolute_q     <= !op_in.mflags[DMA_MF_ENTRY];
    end
  end

  logic subop_bad_q;

  always_ff @(posedge clk) begin
    if (op_accept) begin
      subop_bad_q <= (cp_op.op.hdr.subop != (STORE ? DMA_STORE : DMA_LOAD));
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
      tt_req_q.write    <= STORE;
      tt_req_q.absolute <= absolute_q;
      tt_req_q.offset   <= (op_q.mem_offset[63:AXI_AW] != '0) ? '1 : op_q.mem_offset[AXI_AW-1:0];
      tt_req_q.length   <= (foot_q[FOOT_W-1:AXI_AW] != '0) ? '1 : foot_q[AXI_AW-1:0];
    end
  end

  assign tt_req_valid = (state_q == S_TT_REQ);
  assign tt_req       = tt_req_q;

  // START POSITION
  logic [AXI_AW-1:0] row_addr_q;

  always_ff @(posedge clk) begin
    if (state_q == S_TT_WAIT && tt_rsp_valid) begin
      base_q <= tt_rsp.addr;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_ADDRESS) begin
      row_addr_q <= base_q + op_q.mem_offset[AXI_AW-1:0] + skip_q[AXI_AW-1:0];
    end
  end

  assign agen_load = (state_q == S_START);
  assign agen_clear = iss_end;
  assign agen_cls = cls_q;
  assign agen_tag = iss_q;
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
  assign agen_stop = stop_q[cls_q] || kill_q;
  assign agen_halt = halted;
  assign op_begin = op_accept;

  logic unused_op;
  assign unused_op = ^{op_q.rsvd, op_q.rsvd7, op_q.arg, op_q.mflags[7:1], cp_op.op.hdr.opcode,
                       cp_op.op.hdr.wait_mask, cp_op.op.hdr.flags, cp_op.ctx,
                       row_line_q[LINE_SUM_W-1:SPAD_LINE_W], skip_q[SKIP_W-1:AXI_AW],
                       wr_state, line_busy, resp_err, fail_tag};

endmodule

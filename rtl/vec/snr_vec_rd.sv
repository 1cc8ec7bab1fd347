// Scratchpad reads of a vector op: line requests and the response queue in front of the line holds.
module snr_vec_rd
  import snr_pkg::*;
  import snr_vec_pkg::*;
#(
    parameter int unsigned LANE_LOG2 = 2
) (
    input logic clk,
    input logic rst_n,
    // op settings
    input logic start,
    input logic flush,  // drop every line still coming
    input logic tload,
    input vec_fn_e fn,
    input logic [15:0] rows,
    input logic [31:0] first_row,
    input logic [15:0] cols,
    input logic causal,
    input logic [31:0] c1,
    input logic [2:0][1:0] in_fmt,
    input logic [3:0][15:0] base,  // streams 0..2 and the rstd line, first row
    input logic [3:0][15:0] pitch,  // zero for a broadcast row
    input logic [6:0] tload_lines,  // lines of the table image granted so far
    input logic stop,
    // group starts, for the lane walk
    output logic [15:0] lead_started,
    output logic lead_stopped,
    // scratchpad read port
    output logic rd_req_valid,
    input logic rd_req_ready,
    output spad_req_t rd_req,
    input logic rd_rsp_valid,
    input logic [LINE_BITS-1:0] rd_rsp_data,
    // line holds
    output logic [NUM_HOLDS-1:0][LINE_BITS-1:0] hold_line,
    output logic [NUM_HOLDS-1:0] hold_full,
    input logic [NUM_HOLDS-1:0] hold_free,
    output logic idle
);

  localparam int unsigned USED_W = $clog2(RD_DEPTH + 1);
  localparam int unsigned CPL_TOP = 6 - LANE_LOG2;  // log2 chunks per line for INT8

  // WALK
  logic                    walk_valid;
  logic [      15:0]       walk_row;
  logic [       1:0]       walk_pass;
  logic [      15:0]       walk_chunk;
  logic                    walk_next;
  logic                    walk_done;
  logic [      15:0]       walk_count;
  logic [      15:0]       walk_chunks;
  logic [SLOT_W-1:0]       walk_slot;
  logic [       3:0][15:0] walk_line;
  logic [      15:0]       walk_stop_row;
  logic                    walk_pass_last;
  logic                    walk_row_last;
  logic [       2:0]       step_log2;
  logic [       2:0]       streams;
  logic [       1:0]       widest;

  always_comb begin
    streams = fn_streams(fn, walk_pass);
    widest  = '0;
    for (int s = 0; s < 3; s++) begin
      if (streams[s] && (in_fmt[s] > widest)) begin
        widest = in_fmt[s];
      end
    end
    step_log2 = 3'(CPL_TOP) - 3'(widest);
  end

  // The read walk runs ahead of the lanes, so it decides where a stop is
  // taken and the lane walk follows it.
  snr_vec_walk #(
      .LANE_LOG2(LANE_LOG2)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start && !tload),
      .read_walk   (1'b1),
      .rows        (rows),
      .first_row   (first_row),
      .cols        (cols),
      .last_pass   (fn_last_pass(fn)),
      .causal      (causal),
      .c1          (c1),
      .base        (base),
      .pitch       (pitch),
      .step_log2   (step_log2),
      .next        (walk_next),
      .halt        (flush),
      .stop        (stop),
      .lead_started('0),
      .lead_stopped(1'b0),
      .started     (lead_started),
      .stopped     (lead_stopped),
      .stop_row    (walk_stop_row),
      .valid       (walk_valid),
      .row         (walk_row),
      .slot        (walk_slot),
      .pass        (walk_pass),
      .chunk       (walk_chunk),
      .valid_count (walk_count),
      .valid_chunks(walk_chunks),
      .line        (walk_line),
      .pass_last   (walk_pass_last),
      .row_last    (walk_row_last),
      .done        (walk_done)
  );

  // REQUEST CHOICE
  // At one position the rstd line goes first, then streams 2, 1 and 0. The
  // broadcast rows of LayerNorm thus queue ahead of the row's own line, and
  // their deeper holds take them while stream 0 still drains a one-stream
  // pass.
  logic [ 3:0] needs;
  logic [ 3:0] done_q;
  logic [ 3:0] pending;
  logic [ 3:0] pick;
  logic [15:0] pick_line;
  logic [ 1:0] pick_tag;
  logic [ 6:0] tload_sent_q;
  logic        tload_more;
  logic        running_q;

  always_comb begin
    needs[0] = (fn == VEC_LN_BWD) && (walk_pass == 2'd1) && (walk_chunk == '0);
    for (int s = 0; s < 3; s++) begin
      logic [3:0] cpl_log2;
      cpl_log2   = 4'(CPL_TOP) - 4'(in_fmt[s]);
      needs[s+1] = streams[s] && ((walk_chunk & ((16'd1 << cpl_log2) - 16'd1)) == '0);
    end
    pending = needs & ~done_q;
    pick    = '0;
    for (int k = 0; k < 4; k++) begin
      logic [1:0] bit_index;
      bit_index = (k == 0) ? 2'd0 : 2'(4 - k);
      if ((pick == '0) && pending[bit_index]) begin
        pick[bit_index] = 1'b1;
      end
    end
    pick_line = walk_line[HOLD_LINE];
    pick_tag  = 2'(HOLD_LINE);
    for (int s = 0; s < 3; s++) begin
      if (pick[s+1]) begin
        pick_line = walk_line[s] + (walk_chunk >> (CPL_TOP - 32'(in_fmt[s])));
        pick_tag  = 2'(s);
      end
    end
  end

  assign tload_more = tload && running_q && (tload_sent_q < tload_lines);

  // REQUEST REGISTER
  // Space in the response queue is reserved when a request is loaded, so
  // every response finds room.
  logic [USED_W-1:0] used_q;
  logic              room;
  logic              slot_free;
  logic              load;
  logic              load_walk;
  logic              pop;
  logic [      15:0] req_line_q;

  assign room      = (used_q < USED_W'(RD_DEPTH));
  assign slot_free = !rd_req_valid || rd_req_ready;
  assign load_walk = slot_free && room && !flush && !tload && walk_valid;
  assign load      = load_walk || (slot_free && room && !flush && tload_more);
  assign walk_next = load_walk && ((pending & ~pick) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      running_q    <= 1'b0;
      done_q       <= '0;
      tload_sent_q <= '0;
      used_q       <= '0;
    end else begin
      if (slot_free) begin
        rd_req_valid <= load;
      end
      if (start) begin
        running_q <= 1'b1;
      end else if (flush) begin
        running_q <= 1'b0;
      end
      if (start) begin
        done_q       <= '0;
        tload_sent_q <= '0;
      end else if (load_walk) begin
        done_q <= walk_next ? '0 : (done_q | pick);
      end else if (load) begin
        tload_sent_q <= tload_sent_q + 7'd1;
      end
      if (load != pop) begin
        used_q <= load ? used_q + 1'b1 : used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_line_q <= tload ? base[0] + 16'(tload_sent_q) : pick_line;
    end
  end

  assign rd_req = '{line: req_line_q, write: 1'b0, mask: '0, data: '0};

  // RESPONSE QUEUE
  logic                 data_valid;
  logic [LINE_BITS-1:0] data_line;
  logic                 tag_valid;
  logic [          1:0] tag;
  logic                 data_in_ready;
  logic                 tag_in_ready;
  logic [   USED_W-1:0] data_count;
  logic [   USED_W-1:0] tag_count;

  snr_fifo_ram #(
      .DEPTH(RD_DEPTH),
      .WIDTH(LINE_BITS)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid),
      .in_ready (data_in_ready),
      .in_data  (rd_rsp_data),
      .out_valid(data_valid),
      .out_ready(pop),
      .out_data (data_line),
      .count    (data_count)
  );

  snr_fifo #(
      .DEPTH(RD_DEPTH),
      .WIDTH(2)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load),
      .in_ready (tag_in_ready),
      .in_data  (tload ? 2'(HOLD_LINE) : pick_tag),
      .out_valid(tag_valid),
      .out_ready(pop),
      .out_data (tag),
      .count    (tag_count)
  );

  // LINE HOLDS
  logic                 place;
  logic [NUM_HOLDS-1:0] hold_room;
  logic [NUM_HOLDS-1:0] hold_push;

  assign place     = data_valid && !flush && hold_room[tag];
  assign pop       = data_valid && (flush || place);
  assign hold_push = place ? (NUM_HOLDS'(1) << tag) : '0;

  snr_vec_hold u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .line_push(hold_push),
      .line_data(data_line),
      .line_room(hold_room),
      .hold_line(hold_line),
      .hold_full(hold_full),
      .hold_free(hold_free)
  );

  assign idle = !rd_req_valid && (used_q == '0) && (hold_full == '0);

  // Unused outputs of the walk and the queue handshakes, which the
  // reservation keeps ready.
  logic unused;
  assign unused = ^{walk_row, walk_slot, walk_done, walk_count, walk_chunks, walk_pass_last,
                    walk_row_last, walk_stop_row, data_in_ready, tag_in_ready, tag_valid, data_count, tag_count};

endmodule

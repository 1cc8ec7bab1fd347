// Operand fetch: scratchpad reads with reserved FIFO space, segment select and widening.
module snr_gemm_fetch
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned VEC_W   = ARRAY * 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        opnd_int8,
    input  logic        [          3:0] opnd_shift,
    input  logic                        walk_fetch_valid,
    output logic                        fetch_walk_ready,
    input  gemm_entry_t                 walk_fetch_entry,
    output logic                        fetch_spad_req_valid,
    input  logic                        spad_fetch_req_ready,
    output spad_req_t                   fetch_spad_req,
    input  logic                        spad_fetch_rsp_valid,
    input  logic        [LINE_BITS-1:0] spad_fetch_rsp_data,
    output logic                        fetch_vec_valid,
    input  logic                        vec_fetch_ready,
    output logic        [    VEC_W-1:0] fetch_vec_data,
    output logic                        fetch_vec_last,
    output logic                        fetch_idle
);

  localparam int unsigned LOG = $clog2(ARRAY);
  localparam int unsigned POS16 = LINE_BYTES / (2 * ARRAY);  // segment places in a line
  localparam int unsigned POS8 = LINE_BYTES / ARRAY;

  typedef struct packed {
    logic              valid;
    logic              zero;
    logic [OFF_W-1:0]  offset;
    logic [LANE_W-1:0] lanes;
    logic              last;
  } meta_t;

  typedef struct packed {
    logic             last;
    logic [VEC_W-1:0] data;
  } vec_entry_t;

  // ISSUE
  // Read latency varies with bank conflicts, so a zero row waits until
  // every earlier read has returned, to keep rows in order.
  logic [COUNT_W-1:0] reserved_q;  // issued and not yet popped from the FIFO
  logic               credit_ok;
  logic               reads_idle;
  logic               issue;
  logic               issue_read;
  logic               vec_pop;

  assign credit_ok = (reserved_q < COUNT_W'(DEPTH));
  assign fetch_walk_ready = credit_ok &&
      (walk_fetch_entry.zero ? reads_idle : spad_fetch_req_ready);
  assign issue = walk_fetch_valid && fetch_walk_ready;
  assign issue_read = issue && !walk_fetch_entry.zero;
  assign fetch_spad_req_valid = walk_fetch_valid && credit_ok && !walk_fetch_entry.zero;

  always_comb begin
    fetch_spad_req       = '0;
    fetch_spad_req.line  = walk_fetch_entry.line;
    fetch_spad_req.write = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (issue != vec_pop) begin
      reserved_q <= issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // READS IN FLIGHT
  meta_t               issue_meta;
  meta_t               read_meta;
  logic                read_meta_valid;
  logic                read_meta_ready;
  logic  [COUNT_W-1:0] read_meta_count;

  always_comb begin
    issue_meta.valid  = issue;
    issue_meta.zero   = walk_fetch_entry.zero;
    issue_meta.offset = walk_fetch_entry.offset;
    issue_meta.lanes  = walk_fetch_entry.lanes;
    issue_meta.last   = walk_fetch_entry.last;
  end

  snr_fifo #(
      .DEPTH(DEPTH),
      .T    (meta_t)
  ) u_read_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_read),
      .in_ready (read_meta_ready),
      .in_data  (issue_meta),
      .out_valid(read_meta_valid),
      .out_ready(spad_fetch_rsp_valid),
      .out_data (read_meta),
      .count    (read_meta_count)
  );

  assign reads_idle = !read_meta_valid;

  // RESPONSE CAPTURE
  meta_t                 meta_q;
  logic  [LINE_BITS-1:0] raw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (spad_fetch_rsp_valid) begin
      meta_q <= read_meta;
    end else begin
      meta_q <= (issue && walk_fetch_entry.zero) ? issue_meta : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (spad_fetch_rsp_valid) begin
      raw_q <= spad_fetch_rsp_data;
    end
  end

  // SEGMENT AND WIDENING
  logic [  VEC_W-1:0] seg16;
  logic [ARRAY*8-1:0] seg8;
  logic [  VEC_W-1:0] widened;
  logic [  OFF_W-1:0] offset;

  assign offset = meta_q.offset;

  always_comb begin
    seg16 = '0;
    seg8  = '0;
    for (int p = 0; p < POS16; p++) begin
      if ((32'(offset) >> (LOG + 1)) == p) begin
        seg16 = raw_q[p*VEC_W+:VEC_W];
      end
    end
    for (int p = 0; p < POS8; p++) begin
      if ((32'(offset) >> LOG) == p) begin
        seg8 = raw_q[p*ARRAY*8+:ARRAY*8];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ARRAY; e++) begin
      logic [15:0] wide8;
      wide8 = 16'(signed'(seg8[e*8+:8])) << opnd_shift;
      if (meta_q.zero || (LANE_W'(e) >= meta_q.lanes)) begin
        widened[e*16+:16] = '0;
      end else begin
        widened[e*16+:16] = opnd_int8 ? wide8 : seg16[e*16+:16];
      end
    end
  end

  // VECTOR FIFO
  vec_entry_t                         fifo_in;
  vec_entry_t                         fifo_out;
  logic                               fifo_in_ready;
  logic       [$clog2(DEPTH + 1)-1:0] fifo_count;

  assign fifo_in.last = meta_q.last;
  assign fifo_in.data = widened;

  snr_fifo_ram #(
      .DEPTH(DEPTH),
      .T    (vec_entry_t)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_q.valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fetch_vec_valid),
      .out_ready(vec_fetch_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign vec_pop        = fetch_vec_valid && vec_fetch_ready;
  assign fetch_vec_data = fifo_out.data;
  assign fetch_vec_last = fifo_out.last;
  assign fetch_idle     = (reserved_q == '0) && !walk_fetch_valid;

  // Space is reserved at issue, so the FIFO always takes the push; the
  // ready and the count are checked in the bound checker.
  logic unused_fifo;
  assign unused_fifo = ^{fifo_in_ready, fifo_count, read_meta_ready, read_meta_count};

endmodule

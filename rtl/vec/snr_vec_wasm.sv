// Write assembly: packs lane results into whole lines and drives the scratchpad write port.
module snr_vec_wasm
  import snr_pkg::*;
  import snr_vec_pkg::*;
#(
    parameter  int unsigned LANE_LOG2 = 2,
    localparam int unsigned LANES     = 1 << LANE_LOG2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // op settings
    input  logic                              start,
    input  logic      [      1:0]             out_used,
    input  logic      [      1:0][ 1:0]       out_fmt,
    input  logic      [      1:0][15:0]       out_base,      // first row
    input  logic      [      1:0][15:0]       out_pitch,
    input  logic      [      1:0]             rstd_fmt,
    input  logic      [      7:0]             rstd_frac,
    input  logic      [     15:0]             rstd_base,
    input  logic      [     15:0]             rstd_pitch,
    // lane results
    output logic                              adv,
    input  logic                              in_write,
    input  logic                              in_row_end,
    input  logic      [     15:0]             in_chunk,
    input  logic      [LANES-1:0][ 1:0][31:0] in_data,
    // rstd of LayerNorm forward
    input  logic                              rstd_valid,
    output logic                              rstd_ready,
    input  q_t                                rstd_value,
    output logic                              rstd_sat,
    output logic                              rstd_pop,
    // scratchpad write port
    output logic                              wr_req_valid,
    input  logic                              wr_req_ready,
    output spad_req_t                         wr_req,
    output logic                              idle
);

  localparam int unsigned CPL_TOP = 6 - LANE_LOG2;
  localparam int unsigned COUNT_W = $clog2(WR_DEPTH + 1);

  typedef struct packed {
    logic [15:0]          line;
    logic [LINE_BITS-1:0] data;
  } wline_t;

  logic take;

  assign take = adv && in_write;

  // LINE ASSEMBLY
  logic   [1:0][LINE_BITS-1:0] line_q;
  logic   [1:0][LINE_BITS-1:0] merged;
  logic   [1:0][         15:0] row_base_q;
  logic   [1:0]                push;
  wline_t [1:0]                push_line;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      logic [ 3:0] cpl_log2;
      logic [15:0] slot;
      logic [ 1:0] size_log2;
      size_log2 = (out_fmt[o] == 2'd3) ? 2'd2 : out_fmt[o];
      cpl_log2  = 4'(CPL_TOP) - 4'(size_log2);
      slot      = in_chunk & ((16'd1 << cpl_log2) - 16'd1);
      merged[o] = line_q[o];
      for (int b = 0; b < LINE_BYTES; b++) begin
        int unsigned                 element;
        logic        [          1:0] part;
        logic        [LANE_LOG2-1:0] lane;
        element = b >> size_log2;
        part    = 2'(b & ((1 << size_log2) - 1));
        lane    = LANE_LOG2'(element);
        if ((element >> LANE_LOG2) == 32'(slot)) begin
          merged[o][8*b+:8] = 8'(in_data[lane][o] >> {part, 3'b000});
        end
      end
      push[o] = take && out_used[o] && ((slot == ((16'd1 << cpl_log2) - 16'd1)) || in_row_end);
      push_line[o] = '{line: row_base_q[o] + (in_chunk >> cpl_log2), data: merged[o]};
    end
  end

  // Lines start out zero, so bytes past the row end are written as zero.
  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      if (start) begin
        line_q[o]     <= '0;
        row_base_q[o] <= out_base[o];
      end else if (take) begin
        line_q[o] <= push[o] ? '0 : merged[o];
        if (in_row_end) begin
          row_base_q[o] <= row_base_q[o] + out_pitch[o];
        end
      end
    end
  end

  // RSTD LINE
  // Only the first element of an rstd line is nonzero, so its queue holds
  // the line address and that element alone.
  typedef struct packed {
    logic [15:0] line;
    logic [31:0] data;
  } rstd_entry_t;

  logic        [32:0] rstd_stored;
  logic        [15:0] rstd_base_q;
  rstd_entry_t        rstd_entry;
  logic               rstd_push;

  assign rstd_stored = store_q(rstd_value, rstd_fmt, rstd_frac);
  logic [31:0] rstd_bytes;

  always_comb begin
    case (rstd_fmt)
      2'd0:    rstd_bytes = {24'd0, rstd_stored[7:0]};
      2'd1:    rstd_bytes = {16'd0, rstd_stored[15:0]};
      default: rstd_bytes = rstd_stored[31:0];
    endcase
  end

  assign rstd_entry = '{line: rstd_base_q, data: rstd_bytes};
  assign rstd_push  = rstd_valid && rstd_ready;

  // The flag is registered to keep the rounding and clamp of the store off
  // the port. It still counts for the op, because the op cannot end in the
  // push cycle while the per-row math holds the rstd.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstd_sat <= 1'b0;
    end else begin
      rstd_sat <= rstd_push && rstd_stored[32];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rstd_base_q <= rstd_base;
    end else if (rstd_push) begin
      rstd_base_q <= rstd_base_q + rstd_pitch;
    end
  end

  // WRITE QUEUES
  // Queue 0 and 1 take lines from the lanes, queue 2 the rstd lines.
  logic        [                     2:0]              q_in_valid;
  logic        [                     2:0]              q_in_ready;
  logic        [                     2:0]              q_out_valid;
  logic        [                     2:0]              q_pop;
  wline_t                                              q_out       [3];
  rstd_entry_t                                         rstd_out;
  logic        [                     1:0][COUNT_W-1:0] q_count;
  logic        [$clog2(RSTD_DEPTH+1)-1:0]              rstd_count;

  assign q_in_valid = {rstd_valid, push};
  assign rstd_ready = q_in_ready[2];

  for (genvar q = 0; q < 2; q++) begin : g_queue
    snr_fifo #(
        .DEPTH(WR_DEPTH),
        .T    (wline_t)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (q_in_valid[q]),
        .in_ready (q_in_ready[q]),
        .in_data  (push_line[q]),
        .out_valid(q_out_valid[q]),
        .out_ready(q_pop[q]),
        .out_data (q_out[q]),
        .count    (q_count[q])
    );
  end

  snr_fifo #(
      .DEPTH(RSTD_DEPTH),
      .T    (rstd_entry_t)
  ) u_rstd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (q_in_valid[2]),
      .in_ready (q_in_ready[2]),
      .in_data  (rstd_entry),
      .out_valid(q_out_valid[2]),
      .out_ready(q_pop[2]),
      .out_data (rstd_out),
      .count    (rstd_count)
  );

  assign q_out[2] = '{line: rstd_out.line, data: LINE_BITS'(rstd_out.data)};

  // LANE STALL
  // The lanes move only while queues 0 and 1 can take one more line. The
  // flag is registered, so it leaves room for the line pushed in the
  // cycle it is computed.
  logic adv_q;
  logic adv_next;

  always_comb begin
    adv_next = 1'b1;
    for (int q = 0; q < 2; q++) begin
      if ((32'(q_count[q]) + 32'(push[q])) > (WR_DEPTH - 2)) begin
        adv_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_q <= 1'b0;
    end else begin
      adv_q <= adv_next;
    end
  end

  assign adv = adv_q;

  // WRITE PORT
  // A request holds its queue until it is granted.
  logic   [2:0] grant;
  logic   [2:0] sel_q;
  logic         locked_q;
  logic   [2:0] sel;
  wline_t       head;

  snr_rr_arb #(
      .N(3)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (locked_q ? sel_q : q_out_valid),
      .advance(wr_req_valid && wr_req_ready),
      .gnt    (grant)
  );

  always_comb begin
    sel  = grant;
    head = '0;
    for (int q = 0; q < 3; q++) begin
      if (sel[q]) begin
        head = q_out[q];
      end
    end
  end

  assign wr_req_valid = (sel != '0);
  assign wr_req       = '{line: head.line, write: 1'b1, mask: '1, data: head.data};
  assign q_pop        = (wr_req_valid && wr_req_ready) ? sel : 3'b000;

  // The rstd pop is reported a cycle late, which holds its credit one cycle
  // longer and keeps the port's ready off the sequencer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      sel_q    <= '0;
      rstd_pop <= 1'b0;
    end else begin
      locked_q <= wr_req_valid && !wr_req_ready;
      sel_q    <= sel;
      rstd_pop <= q_pop[2];
    end
  end

  assign idle = (q_out_valid == '0);

  logic unused;
  assign unused = ^{q_in_ready[1:0], rstd_count};

endmodule

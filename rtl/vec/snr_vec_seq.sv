// Row sequencer: walks rows, passes and chunks and issues chunks into the lanes.
module snr_vec_seq
  import snr_pkg::*;
  import snr_vec_pkg::*;
#(
    parameter  int unsigned LANE_LOG2 = 2,
    localparam int unsigned LANES     = 1 << LANE_LOG2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // op settings
    input  logic                                         start,
    input  vec_fn_e                                      fn,
    input  logic    [         15:0]                      rows,
    input  logic    [         31:0]                      first_row,
    input  logic    [         15:0]                      cols,
    input  logic                                         causal,
    input  logic    [         31:0]                      c1,
    input  logic    [          2:0][          1:0]       in_fmt,
    input  logic                                         stop,
    // stream lines
    input  logic    [          2:0][LINE_BITS-1:0]       hold_line,
    input  logic    [          2:0]                      hold_full,
    output logic    [          2:0]                      hold_free,
    // row scalars
    input  logic    [ROW_SLOTS-1:0]                      norm_ready,
    input  logic    [ROW_SLOTS-1:0]                      norm_zero,
    input  logic                                         norm_error,
    input  logic    [   SLOT_W-1:0]                      norm_error_slot,
    output logic                                         norm_take,
    output logic    [   SLOT_W-1:0]                      norm_take_slot,
    // lanes
    input  logic                                         adv,
    output logic                                         lane_valid,
    output logic    [          1:0]                      lane_pass,
    output logic                                         lane_last,
    output logic    [    LANES-1:0]                      lane_mask,
    output logic    [    LANES-1:0][          2:0][31:0] lane_elem,
    output logic    [   LANE_LAT:0][   SLOT_W-1:0]       stage_slot,       // row slot of each lane stage
    // chunk at the lane output
    output logic                                         out_write,
    output logic                                         out_row_end,
    output logic    [         15:0]                      out_chunk,
    // status
    output logic                                         busy,             // chunks in the lanes
    output logic                                         done,
    output logic                                         stopped,
    output logic    [         15:0]                      next_row
);

  localparam int unsigned CPL_TOP = 6 - LANE_LOG2;

  // WALK
  logic              walk_valid;
  logic [      15:0] walk_row;
  logic [SLOT_W-1:0] walk_slot;
  logic [       1:0] walk_pass;
  logic [      15:0] walk_chunk;
  logic [      15:0] walk_count;
  logic [      15:0] walk_chunks;
  logic              walk_group_first;
  logic              walk_pass_last;
  logic              walk_row_last;
  logic              walk_done;
  logic              walk_row_inc;
  logic              walk_row_wrap;
  logic              walk_group_inc;
  logic              issue;
  logic              halt;

  snr_vec_walk #(
      .LANE_LOG2(LANE_LOG2)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .read_walk   (1'b0),
      .rows        (rows),
      .first_row   (first_row),
      .cols        (cols),
      .last_pass   (fn_last_pass(fn)),
      .causal      (causal),
      .c1          (c1),
      .step_log2   (3'd0),
      .next        (issue),
      .halt        (halt),
      .valid       (walk_valid),
      .row         (walk_row),
      .slot        (walk_slot),
      .pass        (walk_pass),
      .chunk       (walk_chunk),
      .valid_count (walk_count),
      .valid_chunks(walk_chunks),
      .group_first (walk_group_first),
      .pass_last   (walk_pass_last),
      .row_last    (walk_row_last),
      .row_inc     (walk_row_inc),
      .row_wrap    (walk_row_wrap),
      .group_inc   (walk_group_inc),
      .done        (walk_done)
  );

  // ISSUE CONDITIONS
  // A stop is taken only where a row group would start, so every started
  // row finishes. A pass after the first waits for the scalars of its row.
  // After a LayerNorm error the walk halts at the failing row, which comes
  // after every earlier row of its group in the last pass.
  logic [2:0] streams;
  logic       reads;
  logic       lines_ok;
  logic       needs_scalar;
  logic       stop_here;
  logic       error_here;
  logic [2:0] line_end;

  always_comb begin
    streams      = fn_streams(fn, walk_pass);
    reads        = (walk_chunk < walk_chunks);
    lines_ok     = !reads || ((streams & ~hold_full) == '0);
    needs_scalar = (walk_pass != '0) && (walk_chunk == '0) && (walk_chunks != '0);
    stop_here    = walk_valid && walk_group_first && stop;
    error_here   = norm_error && (walk_slot == norm_error_slot);
    for (int s = 0; s < 3; s++) begin
      logic [3:0] cpl_log2;
      cpl_log2 = 4'(CPL_TOP) - 4'(in_fmt[s]);
      line_end[s] = ((walk_chunk & ((16'd1 << cpl_log2) - 16'd1)) == ((16'd1 << cpl_log2) - 16'd1))
                  || (walk_chunk == walk_chunks - 16'd1);
    end
  end

  assign halt           = stop_here || error_here;
  assign issue          = walk_valid && !halt && adv && lines_ok && (!needs_scalar || norm_ready[walk_slot]);
  assign norm_take      = issue && needs_scalar;
  assign norm_take_slot = walk_slot;
  assign hold_free      = (issue && reads) ? (streams & line_end) : 3'b000;

  // LANE INPUTS
  logic        zero;
  logic [16:0] remaining;

  assign zero      = (fn == VEC_SMAX_FWD) && (walk_pass == 2'd2) && norm_zero[walk_slot];
  assign remaining = 17'(walk_count) - 17'({walk_chunk, LANE_LOG2'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else if (adv) begin
      lane_valid <= issue;
    end
  end

  // Element j of a chunk sits at slot (chunk mod lines per chunk) of its line.
  logic [LANES-1:0][2:0][31:0] elem;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      logic [3:0] cpl_log2;
      cpl_log2 = 4'(CPL_TOP) - 4'(in_fmt[s]);
      for (int l = 0; l < LANES; l++) begin
        logic [5:0] index;
        index = 6'(((walk_chunk & ((16'd1 << cpl_log2) - 16'd1)) << LANE_LOG2) + 16'(l));
        elem[l][s] = hold_line[s][32*index[3:0]+:32];
        if (in_fmt[s] == 2'd0) begin
          elem[l][s] = 32'(signed'(hold_line[s][8*index[5:0]+:8]));
        end else if (in_fmt[s] == 2'd1) begin
          elem[l][s] = 32'(signed'(hold_line[s][16*index[4:0]+:16]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && issue) begin
      lane_pass <= walk_pass;
      lane_last <= walk_pass_last;
      lane_elem <= elem;
      for (int l = 0; l < LANES; l++) begin
        lane_mask[l] <= !zero && !remaining[16] && (remaining > 17'(l));
      end
    end
  end

  // CHUNK TRACK
  // Follows each chunk down the lanes for the line assembly.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              row_end;
    logic [SLOT_W-1:0] slot;
    logic [15:0]       chunk;
  } track_t;

  track_t track_q[LANE_LAT+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n <= LANE_LAT; n++) begin
        track_q[n] <= '0;
      end
    end else if (adv) begin
      track_q[0] <= '{
          valid: issue,
          write: (walk_pass == fn_last_pass(fn)),
          row_end: walk_row_last,
          slot: walk_slot,
          chunk: walk_chunk
      };
      for (int n = 1; n <= LANE_LAT; n++) begin
        track_q[n] <= track_q[n-1];
      end
    end
  end

  assign out_write   = track_q[LANE_LAT].valid && track_q[LANE_LAT].write;
  assign out_row_end = track_q[LANE_LAT].row_end;
  assign out_chunk   = track_q[LANE_LAT].chunk;

  always_comb begin
    busy = 1'b0;
    for (int n = 0; n <= LANE_LAT; n++) begin
      busy          = busy || track_q[n].valid;
      stage_slot[n] = track_q[n].slot;
    end
  end

  // STOP RECORD
  logic        stopped_q;
  logic [15:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q  <= 1'b0;
      next_row_q <= '0;
    end else if (start) begin
      stopped_q  <= 1'b0;
      next_row_q <= '0;
    end else if (stop_here && !norm_error) begin
      stopped_q  <= 1'b1;
      next_row_q <= walk_row;
    end
  end

  assign done = walk_done;

  logic unused;
  assign unused   = ^{walk_row_inc, walk_row_wrap, walk_group_inc};
  assign stopped  = stopped_q;
  assign next_row = next_row_q;

endmodule

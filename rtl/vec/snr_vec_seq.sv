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
    input  logic    [          1:0]                      rstd_fmt,         // r4 of LayerNorm backward
    input  logic    [          7:0]                      rstd_frac,
    // group starts of the read walk
    input  logic    [         15:0]                      lead_started,
    input  logic                                         lead_stopped,
    // stream lines and the rstd line
    input  logic    [          3:0][LINE_BITS-1:0]       hold_line,
    input  logic    [          3:0]                      hold_full,
    output logic    [          3:0]                      hold_free,
    // row scalars
    input  logic    [ROW_SLOTS-1:0]                      norm_ready,
    input  logic    [ROW_SLOTS-1:0]                      norm_zero,
    input  logic                                         norm_error,
    input  logic    [   SLOT_W-1:0]                      norm_error_slot,
    output logic                                         norm_take,
    output logic    [   SLOT_W-1:0]                      norm_take_slot,
    output logic                                         rstd_write,       // rstd of LayerNorm backward
    output logic    [   SLOT_W-1:0]                      rstd_slot,
    output q_t                                           rstd_value,
    output logic                                         rstd_sat,
    // rstd queue of LayerNorm forward
    input  logic                                         rstd_pop,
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
  logic                    walk_valid;
  logic [      15:0]       walk_row;
  logic [SLOT_W-1:0]       walk_slot;
  logic [       1:0]       walk_pass;
  logic [      15:0]       walk_chunk;
  logic [      15:0]       walk_count;
  logic [      15:0]       walk_chunks;
  logic [       3:0][15:0] walk_line;
  logic                    walk_pass_last;
  logic                    walk_row_last;
  logic                    walk_done;
  logic [      15:0]       walk_started;
  logic                    walk_stopped;
  logic [      15:0]       walk_stop_row;
  logic                    issue;
  logic                    halt;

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
      .base        ('0),
      .pitch       ('0),
      .step_log2   (3'd0),
      .next        (issue),
      .halt        (halt),
      .stop        (1'b0),
      .lead_started(lead_started),
      .lead_stopped(lead_stopped),
      .started     (walk_started),
      .stopped     (walk_stopped),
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

  // CHUNK TRACK
  // Follows each chunk down the lanes for the line assembly.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              row_end;
    logic [SLOT_W-1:0] slot;
    logic [15:0]       chunk;
  } track_t;

  track_t                            track_q      [LANE_LAT+1];

  // ISSUE CONDITIONS
  // A pass after the first waits for the scalars of its row. After a
  // LayerNorm error no more scalars come, so nothing waits for them, and the
  // walk halts at the failing row's last pass, which comes after the last
  // pass of every earlier row.
  logic   [                     2:0] streams;
  logic                              reads;
  logic                              lines_ok;
  logic                              needs_scalar;
  logic                              rstd_line;
  logic                              rstd_claim;
  logic                              rstd_ok;
  logic                              error_here;
  logic   [                     2:0] line_end;
  logic   [$clog2(RSTD_DEPTH+1)-1:0] rstd_used_q;

  always_comb begin
    streams      = fn_streams(fn, walk_pass);
    reads        = (walk_chunk < walk_chunks);
    rstd_line    = (fn == VEC_LN_BWD) && (walk_pass == 2'd1) && (walk_chunk == '0);
    lines_ok     = (!reads || ((streams & ~hold_full[2:0]) == '0)) && (!rstd_line || hold_full[HOLD_LINE]);
    needs_scalar = (walk_pass != '0) && (walk_chunk == '0) && (walk_chunks != '0);
    rstd_claim   = (fn == VEC_LN_FWD) && (walk_pass == 2'd1) && (walk_chunk == '0) && !norm_error;
    rstd_ok      = !rstd_claim || (32'(rstd_used_q) < RSTD_DEPTH);
    error_here   = norm_error && (walk_slot == norm_error_slot) && (walk_pass == fn_last_pass(fn));
    for (int s = 0; s < 3; s++) begin
      logic [3:0] cpl_log2;
      cpl_log2 = 4'(CPL_TOP) - 4'(in_fmt[s]);
      line_end[s] = ((walk_chunk & ((16'd1 << cpl_log2) - 16'd1)) == ((16'd1 << cpl_log2) - 16'd1))
                  || (walk_chunk == walk_chunks - 16'd1);
    end
  end

  assign halt = error_here;
  assign issue          = walk_valid && !halt && adv && lines_ok && rstd_ok &&
                          (!needs_scalar || norm_error || norm_ready[walk_slot]);
  assign norm_take = issue && needs_scalar && !norm_error;
  assign norm_take_slot = walk_slot;
  assign hold_free = {issue && rstd_line, (issue && reads) ? (streams & line_end) : 3'b000};

  // RSTD CREDITS
  // LayerNorm forward reserves its rstd queue entry when its variance pass
  // starts, because the per-row math cannot wait for the write port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstd_used_q <= '0;
    end else if (start) begin
      rstd_used_q <= '0;
    end else if ((issue && rstd_claim) != rstd_pop) begin
      rstd_used_q <= rstd_pop ? rstd_used_q - 1'b1 : rstd_used_q + 1'b1;
    end
  end

  // RSTD OF LAYERNORM BACKWARD
  // Element 0 of the rstd line goes straight into the row's slot. The lanes
  // read it twelve stages after the issue.
  logic [32:0] rstd_loaded;

  assign rstd_loaded = load_q(sext_elem(hold_line[HOLD_LINE][31:0], rstd_fmt), rstd_frac);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstd_write <= 1'b0;
      rstd_sat   <= 1'b0;
    end else begin
      rstd_write <= issue && rstd_line;
      rstd_sat   <= issue && rstd_line && rstd_loaded[32];
    end
  end

  always_ff @(posedge clk) begin
    if (issue && rstd_line) begin
      rstd_slot  <= walk_slot;
      rstd_value <= rstd_loaded[31:0];
    end
  end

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

  assign done     = walk_done;
  assign stopped  = walk_stopped;
  assign next_row = walk_stop_row;

  logic unused;
  assign unused = ^{walk_row, walk_line, walk_started, hold_line[HOLD_LINE][LINE_BITS-1:32]};

endmodule

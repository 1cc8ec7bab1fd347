// Row, pass and chunk walk of a vector op in phase order, for the read requests or the lane issue.
module snr_vec_walk
  import snr_vec_pkg::*;
#(
    parameter int unsigned LANE_LOG2 = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    read_walk,     // only chunks holding a valid element
    input  logic [      15:0]       rows,
    input  logic [      31:0]       first_row,
    input  logic [      15:0]       cols,
    input  logic [       1:0]       last_pass,
    input  logic                    causal,
    input  logic [      31:0]       c1,
    input  logic [       3:0][15:0] base,          // line of the first row, per ref
    input  logic [       3:0][15:0] pitch,
    input  logic [       2:0]       step_log2,     // chunk step in the current pass
    input  logic                    next,          // the current position is taken
    input  logic                    halt,
    // group starts
    input  logic                    stop,          // read walk: no new group starts
    input  logic [      15:0]       lead_started,  // issue walk: groups the read walk started
    input  logic                    lead_stopped,
    output logic [      15:0]       started,
    output logic                    stopped,
    output logic [      15:0]       stop_row,      // first row not started
    // position
    output logic                    valid,
    output logic [      15:0]       row,
    output logic [SLOT_W-1:0]       slot,
    output logic [       1:0]       pass,
    output logic [      15:0]       chunk,
    output logic [      15:0]       valid_count,   // valid elements of the row
    output logic [      15:0]       valid_chunks,  // chunks holding a valid element
    output logic [       3:0][15:0] line,          // first line of the row, per ref
    output logic                    pass_last,
    output logic                    row_last,
    output logic                    done
);

  localparam int unsigned LANES = 1 << LANE_LOG2;

  typedef enum logic [1:0] {
    G_IDLE,
    G_RUN,
    G_DONE
  } gen_state_e;

  function automatic logic [15:0] chunks_of(input logic [15:0] n);
    logic [16:0] rounded;
    rounded   = 17'(n) + 17'(LANES - 1);
    chunks_of = 16'(rounded >> LANE_LOG2);
  endfunction

  function automatic logic [15:0] count_of(input logic signed [33:0] limit);
    count_of = cols;
    if (causal && (limit <= 34'sd0)) begin
      count_of = '0;
    end else if (causal && (limit < 34'(cols))) begin
      count_of = limit[15:0];
    end
  endfunction

  typedef struct packed {
    logic [15:0]      row;
    logic [1:0]       pass;
    logic [3:0][15:0] line;
  } block_t;

  logic                     b1_valid_q;
  block_t                   b1_q;
  logic signed [33:0]       b1_limit_q;
  logic                     b2_valid_q;
  block_t                   b2_q;
  logic        [15:0]       b2_count_q;
  logic        [15:0]       b2_chunks_q;
  logic                     b1_move;
  logic                     b2_move;
  logic                     w_load;

  // BLOCK GENERATOR
  // Phase k holds pass 0 of group k, pass 1 of group k - 1 and pass 2 of
  // group k - 2. Two-pass functions take the phase pass by pass, so a row's
  // passes lie eleven row passes apart, and three-pass functions row by row,
  // which puts them twelve apart and spreads the three-stream pass of
  // LayerNorm forward over the other two. The generator tries one (pass,
  // member) step a cycle and sends the valid ones on. A group starts only
  // at its pass 0, where a stop is taken.
  gen_state_e               gen_q;
  logic        [15:0]       phase_q;
  logic        [15:0]       groups_q;
  logic        [15:0]       last_group_q;
  logic        [ 2:0]       last_size_q;  // rows of the op's last group
  logic        [ 1:0]       gen_pass_q;
  logic        [ 1:0]       member_q;  // row within the group
  logic        [15:0]       phase_row_q;  // first row of group phase_q
  logic        [ 3:0][15:0] phase_line_q;
  logic        [ 3:0][15:0] member_line_q;  // member_q * pitch
  logic        [15:0]       started_q;
  logic                     stopped_q;
  logic        [15:0]       stop_row_q;

  logic                     by_row;
  logic        [15:0]       group;
  logic                     group_ok;
  logic                     step_ok;
  logic                     entering;
  logic                     enter_stop;
  logic                     enter_ok;
  logic                     finished;
  logic                     gen_take;
  logic                     step;
  logic                     step_pass;
  logic                     step_member;
  logic        [15:0]       gen_row;
  logic        [ 3:0][15:0] gen_line;

  always_comb begin
    by_row     = (last_pass == 2'd2);
    group      = phase_q - 16'(gen_pass_q);
    group_ok   = (phase_q >= 16'(gen_pass_q)) && (group < groups_q);
    step_ok    = group_ok && ((group != last_group_q) || (3'(member_q) < last_size_q));
    entering   = (gen_pass_q == '0) && (member_q == '0) && (phase_q < groups_q);
    enter_stop = read_walk ? stop : (lead_stopped && (phase_q >= lead_started));
    enter_ok   = read_walk || (phase_q < lead_started);
    finished   = (32'(phase_q) >= (32'(groups_q) + 32'(last_pass))) || (groups_q == '0);
    gen_row    = phase_row_q - 16'({gen_pass_q, 2'b00}) + 16'(member_q);
    for (int s = 0; s < 4; s++) begin
      case (gen_pass_q)
        2'd1:    gen_line[s] = phase_line_q[s] + member_line_q[s] - (pitch[s] << 2);
        2'd2:    gen_line[s] = phase_line_q[s] + member_line_q[s] - (pitch[s] << 3);
        default: gen_line[s] = phase_line_q[s] + member_line_q[s];
      endcase
    end
    step_pass   = by_row ? 1'b1 : (member_q == 2'(GROUP_ROWS - 1));
    step_member = by_row ? (gen_pass_q == last_pass) : 1'b1;
  end

  // A step moves on when it is sent, or at once when it holds no row.
  assign gen_take = (gen_q == G_RUN) && step_ok && !(entering && (enter_stop || !enter_ok)) && !finished &&
                    (!b1_valid_q || b1_move);
  assign step = (gen_q == G_RUN) && !finished && !(entering && (enter_stop || !enter_ok)) && (gen_take || !step_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q        <= G_IDLE;
      phase_q      <= '0;
      groups_q     <= '0;
      last_group_q <= '0;
      last_size_q  <= '0;
      gen_pass_q   <= '0;
      member_q     <= '0;
      phase_row_q  <= '0;
      started_q    <= '0;
      stopped_q    <= 1'b0;
      stop_row_q   <= '0;
    end else if (start) begin
      gen_q        <= (first_row >= 32'(rows)) ? G_DONE : G_RUN;
      phase_q      <= '0;
      groups_q     <= 16'((17'(rows) - 17'(first_row[15:0]) + 17'(GROUP_ROWS - 1)) >> $clog2(GROUP_ROWS));
      last_group_q <= 16'((17'(rows) - 17'(first_row[15:0]) - 17'd1) >> $clog2(GROUP_ROWS));
      last_size_q  <= 3'(2'(rows - first_row[15:0] - 16'd1)) + 3'd1;
      gen_pass_q   <= '0;
      member_q     <= '0;
      phase_row_q  <= first_row[15:0];
      started_q    <= '0;
      stopped_q    <= 1'b0;
      stop_row_q   <= '0;
    end else if (halt && (gen_q != G_IDLE)) begin
      gen_q <= G_DONE;
    end else if (gen_q == G_RUN) begin
      if (finished) begin
        gen_q <= G_DONE;
      end else if (entering && enter_stop) begin
        groups_q   <= phase_q;
        stopped_q  <= 1'b1;
        stop_row_q <= phase_row_q;
      end else if (step) begin
        if (entering) begin
          started_q <= phase_q + 16'd1;
        end
        if (step_pass) begin
          gen_pass_q <= (gen_pass_q == last_pass) ? '0 : gen_pass_q + 2'd1;
        end
        if (step_member) begin
          member_q <= member_q + 2'd1;
        end
        if (step_pass && step_member && (gen_pass_q == last_pass) && (member_q == 2'(GROUP_ROWS - 1))) begin
          phase_q     <= phase_q + 16'd1;
          phase_row_q <= phase_row_q + 16'(GROUP_ROWS);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 4; s++) begin
      if (start) begin
        phase_line_q[s]  <= base[s];
        member_line_q[s] <= '0;
      end else if ((gen_q == G_RUN) && step && step_member) begin
        if (member_q == 2'(GROUP_ROWS - 1)) begin
          member_line_q[s] <= '0;
          if (step_pass && (gen_pass_q == last_pass)) begin
            phase_line_q[s] <= phase_line_q[s] + (pitch[s] << 2);
          end
        end else begin
          member_line_q[s] <= member_line_q[s] + pitch[s];
        end
      end
    end
  end

  // BLOCK PIPELINE
  // Stage 1 holds the causal limit of the row, stage 2 its valid count and
  // chunks. Blocks with no chunk to walk leave at stage 2.

  logic [15:0] b1_count;
  logic [15:0] b1_chunks;
  logic        b1_keep;

  assign b2_move = b2_valid_q && w_load;
  assign b1_move = b1_valid_q && (!b2_valid_q || b2_move);

  always_comb begin
    b1_count  = count_of(b1_limit_q);
    b1_chunks = chunks_of(b1_count);
    b1_keep   = (b1_chunks != '0) || (!read_walk && (b1_q.pass == last_pass));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else if (start || halt) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else begin
      if (gen_take || b1_move) begin
        b1_valid_q <= gen_take;
      end
      if (b1_move || b2_move) begin
        b2_valid_q <= b1_move && b1_keep;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take) begin
      b1_q       <= '{row: gen_row, pass: gen_pass_q, line: gen_line};
      b1_limit_q <= 34'(gen_row) + 34'(signed'(c1)) + 34'sd1;
    end
    if (b1_move) begin
      b2_q        <= b1_q;
      b2_count_q  <= b1_count;
      b2_chunks_q <= b1_chunks;
    end
  end

  // CHUNK WALK
  logic          w_valid_q;
  block_t        w_q;
  logic   [15:0] w_count_q;
  logic   [15:0] w_chunks_q;
  logic   [15:0] w_chunk_q;
  logic   [15:0] all_chunks_q;
  logic   [15:0] pass_limit;
  logic   [16:0] chunk_step;

  assign pass_limit = (!read_walk && (w_q.pass == last_pass)) ? all_chunks_q : w_chunks_q;
  assign chunk_step = 17'(w_chunk_q) + (17'd1 << step_log2);
  assign pass_last  = (chunk_step >= 17'(pass_limit));
  assign w_load     = !w_valid_q || (next && pass_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_chunk_q <= '0;
    end else if (start || halt) begin
      w_valid_q <= 1'b0;
      w_chunk_q <= '0;
    end else if (w_load) begin
      w_valid_q <= b2_valid_q;
      w_chunk_q <= '0;
    end else if (next) begin
      w_chunk_q <= chunk_step[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      all_chunks_q <= chunks_of(cols);
    end
    if (b2_move) begin
      w_q        <= b2_q;
      w_count_q  <= b2_count_q;
      w_chunks_q <= b2_chunks_q;
    end
  end

  assign valid        = w_valid_q;
  assign row          = w_q.row;
  assign slot         = w_q.row[SLOT_W-1:0];
  assign pass         = w_q.pass;
  assign chunk        = w_chunk_q;
  assign valid_count  = w_count_q;
  assign valid_chunks = w_chunks_q;
  assign line         = w_q.line;
  assign row_last     = pass_last && (w_q.pass == last_pass);
  assign done         = (gen_q == G_DONE) && !b1_valid_q && !b2_valid_q && !w_valid_q;
  assign started      = started_q;
  assign stopped      = stopped_q;
  assign stop_row     = stop_row_q;

endmodule

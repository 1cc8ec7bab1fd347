// Row group, pass and chunk walk of a vector op, for the read requests or the lane issue.
module snr_vec_walk
  import snr_vec_pkg::*;
#(
    parameter int unsigned LANE_LOG2 = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              read_walk,     // only chunks holding a valid element
    input  logic [      15:0] rows,
    input  logic [      31:0] first_row,
    input  logic [      15:0] cols,
    input  logic [       1:0] last_pass,
    input  logic              causal,
    input  logic [      31:0] c1,
    input  logic [       2:0] step_log2,     // chunk step in the current pass
    input  logic              next,          // the current position is taken
    input  logic              halt,
    output logic              valid,
    output logic [      15:0] row,
    output logic [SLOT_W-1:0] slot,
    output logic [       1:0] pass,
    output logic [      15:0] chunk,
    output logic [      15:0] valid_count,   // valid elements of the row
    output logic [      15:0] valid_chunks,  // chunks holding a valid element
    output logic              group_first,   // first position of a row group
    output logic              pass_last,
    output logic              row_last,
    output logic              row_inc,       // the walk moves on to the next row
    output logic              row_wrap,      // the walk returns to the first row of its group
    output logic              group_inc,     // row_inc into a new group
    output logic              done
);

  localparam int unsigned LANES = 1 << LANE_LOG2;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_INIT,
    WALK_RUN,
    WALK_SKIP,
    WALK_DONE
  } walk_state_e;

  walk_state_e        state_q;
  logic        [15:0] row_q;
  logic        [15:0] group_row_q;  // first row of the group
  logic        [15:0] end_row_q;  // last row of the group
  logic        [ 1:0] pass_q;
  logic        [15:0] chunk_q;
  logic        [15:0] count_q;
  logic        [15:0] chunks_q;
  logic        [15:0] all_chunks_q;
  logic               group_first_q;
  logic signed [33:0] limit_next_q;  // unclamped valid count of row_q + 1
  logic signed [33:0] limit_group_q;  // unclamped valid count of the group's first row

  function automatic logic [15:0] chunks_of(input logic [15:0] n);
    logic [16:0] rounded;
    rounded   = 17'(n) + 17'(LANES - 1);
    chunks_of = 16'(rounded >> LANE_LOG2);
  endfunction

  // POSITION
  logic [16:0] chunk_step;
  logic [15:0] pass_limit;
  logic        moving;
  logic        leaving;
  logic        group_row_end;
  logic        group_pass_end;
  logic        op_end;

  assign pass_limit     = (!read_walk && (pass_q == last_pass)) ? all_chunks_q : chunks_q;
  assign chunk_step     = 17'(chunk_q) + (17'd1 << step_log2);
  assign pass_last      = (chunk_step >= 17'(pass_limit));
  assign row_last       = pass_last && (pass_q == last_pass);
  assign valid          = (state_q == WALK_RUN);
  assign moving         = valid && next;
  assign leaving        = (moving && pass_last) || (state_q == WALK_SKIP);
  assign group_row_end  = (row_q == end_row_q);
  assign group_pass_end = (pass_q == last_pass);
  assign op_end         = ((end_row_q + 16'd1) == rows);

  // Positions go row by row through the group, then to the next pass.
  assign row_wrap       = leaving && group_row_end && !group_pass_end;
  assign row_inc        = leaving && (!group_row_end || (group_pass_end && !op_end));
  assign done           = (state_q == WALK_DONE);
  assign group_inc      = row_inc && group_row_end;

  // NEXT POSITION
  // The row the walk goes to is row_q + 1 or the group's first row. Both
  // candidates are sized ahead, so the step itself only selects.
  function automatic logic [15:0] count_of(input logic signed [33:0] limit);
    count_of = cols;
    if (causal && (limit <= 34'sd0)) begin
      count_of = '0;
    end else if (causal && (limit < 34'(cols))) begin
      count_of = limit[15:0];
    end
  endfunction

  logic        load_row;
  logic        to_first;
  logic        new_group;
  logic [ 1:0] pass_next;
  logic [15:0] count_first;
  logic [15:0] count_row;
  logic [15:0] chunks_first;
  logic [15:0] chunks_row;
  logic [15:0] count_next;
  logic [15:0] chunks_next;
  logic [15:0] end_next;
  logic        skip_next;

  always_comb begin
    load_row     = (state_q == WALK_INIT) || row_wrap || row_inc;
    to_first     = (state_q == WALK_INIT) || row_wrap;
    new_group    = leaving && group_row_end && group_pass_end;
    pass_next    = (state_q == WALK_INIT) ? 2'd0 : (row_wrap ? pass_q + 2'd1 : (new_group ? 2'd0 : pass_q));
    count_first  = count_of(limit_group_q);
    count_row    = count_of(limit_next_q);
    chunks_first = chunks_of(count_first);
    chunks_row   = chunks_of(count_row);
    count_next   = to_first ? count_first : count_row;
    chunks_next  = to_first ? chunks_first : chunks_row;
    skip_next    = (chunks_next == '0) && (read_walk || (pass_next != last_pass));
    if ((32'(row_q) + ROW_SLOTS) >= 32'(rows)) begin
      end_next = rows - 16'd1;
    end else begin
      end_next = row_q + 16'(ROW_SLOTS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WALK_IDLE;
      row_q         <= '0;
      group_row_q   <= '0;
      end_row_q     <= '0;
      pass_q        <= '0;
      chunk_q       <= '0;
      count_q       <= '0;
      chunks_q      <= '0;
      all_chunks_q  <= '0;
      group_first_q <= 1'b0;
      limit_next_q  <= '0;
      limit_group_q <= '0;
    end else if (start) begin
      state_q       <= (first_row >= 32'(rows)) ? WALK_DONE : WALK_INIT;
      row_q         <= first_row[15:0];
      group_row_q   <= first_row[15:0];
      all_chunks_q  <= chunks_of(cols);
      limit_group_q <= 34'(first_row) + 34'(signed'(c1)) + 34'sd1;
      limit_next_q  <= 34'(first_row) + 34'(signed'(c1)) + 34'sd2;
      if ((first_row + ROW_SLOTS) > 32'(rows)) begin
        end_row_q <= rows - 16'd1;
      end else begin
        end_row_q <= first_row[15:0] + 16'(ROW_SLOTS - 1);
      end
    end else if (halt && (state_q != WALK_IDLE)) begin
      state_q <= WALK_DONE;
    end else if (load_row) begin
      count_q       <= count_next;
      chunks_q      <= chunks_next;
      pass_q        <= pass_next;
      chunk_q       <= '0;
      state_q       <= skip_next ? WALK_SKIP : WALK_RUN;
      group_first_q <= (state_q == WALK_INIT) || new_group;
      if (to_first) begin
        row_q        <= group_row_q;
        limit_next_q <= limit_group_q + 34'sd1;
      end else begin
        row_q        <= row_q + 16'd1;
        limit_next_q <= limit_next_q + 34'sd1;
      end
      if (new_group) begin
        group_row_q   <= row_q + 16'd1;
        end_row_q     <= end_next;
        limit_group_q <= limit_next_q;
      end
    end else if (leaving) begin
      state_q <= WALK_DONE;
    end else if (moving) begin
      chunk_q       <= chunk_step[15:0];
      group_first_q <= 1'b0;
    end
  end

  assign row          = row_q;
  assign slot         = row_q[SLOT_W-1:0];
  assign pass         = pass_q;
  assign chunk        = chunk_q;
  assign valid_count  = count_q;
  assign valid_chunks = chunks_q;
  assign group_first  = group_first_q && (chunk_q == '0);

endmodule

// Row, pass and chunk walk of a vector op, for the read requests or the lane issue.
module snr_vec_walk #(
    parameter int unsigned LANE_LOG2 = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  logic        read_walk,     // only chunks holding a valid element
    input  logic [15:0] rows,
    input  logic [31:0] first_row,
    input  logic [15:0] cols,
    input  logic [ 1:0] last_pass,
    input  logic        causal,
    input  logic [31:0] c1,
    input  logic [ 2:0] step_log2,     // chunk step in the current pass
    input  logic        next,          // the current position is taken
    input  logic        halt,
    output logic        valid,
    output logic [15:0] row,
    output logic [ 1:0] pass,
    output logic [15:0] chunk,
    output logic [15:0] valid_count,   // valid elements of the row
    output logic [15:0] valid_chunks,  // chunks holding a valid element
    output logic        row_first,
    output logic        pass_last,
    output logic        row_last,
    output logic        row_step,      // the walk leaves the current row
    output logic        done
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
  logic        [ 1:0] pass_q;
  logic        [15:0] chunk_q;
  logic        [15:0] count_q;
  logic        [15:0] chunks_q;
  logic        [15:0] all_chunks_q;
  logic signed [33:0] limit_next_q;  // unclamped valid count of the next row to load

  function automatic logic [15:0] chunks_of(input logic [15:0] n);
    logic [16:0] rounded;
    rounded   = 17'(n) + 17'(LANES - 1);
    chunks_of = 16'(rounded >> LANE_LOG2);
  endfunction

  // NEXT ROW
  logic [15:0] count_next;
  logic [15:0] chunks_next;
  logic        skip_next;
  logic        last_row;

  always_comb begin
    if (!causal) begin
      count_next = cols;
    end else if (limit_next_q <= 34'sd0) begin
      count_next = '0;
    end else if (limit_next_q >= 34'(cols)) begin
      count_next = cols;
    end else begin
      count_next = limit_next_q[15:0];
    end
    chunks_next = chunks_of(count_next);
    skip_next   = read_walk && (chunks_next == '0);
  end

  assign last_row = ((row_q + 16'd1) == rows);

  // POSITION
  logic [16:0] chunk_step;
  logic [15:0] pass_limit;
  logic        moving;
  logic        load_row;

  assign pass_limit   = (!read_walk && (pass_q == last_pass)) ? all_chunks_q : chunks_q;
  assign chunk_step   = 17'(chunk_q) + (17'd1 << step_log2);
  assign pass_last    = (chunk_step >= 17'(pass_limit));
  assign row_last     = pass_last && (pass_q == last_pass);
  assign row_first    = (chunk_q == '0) && ((pass_q == '0) || (chunks_q == '0));
  assign valid        = (state_q == WALK_RUN);
  assign moving       = valid && next;
  assign row_step     = (moving && row_last) || (state_q == WALK_SKIP);
  assign done         = (state_q == WALK_DONE);
  assign load_row     = (state_q == WALK_INIT) || (row_step && !last_row);

  assign row          = row_q;
  assign pass         = pass_q;
  assign chunk        = chunk_q;
  assign valid_count  = count_q;
  assign valid_chunks = chunks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= WALK_IDLE;
      row_q        <= '0;
      pass_q       <= '0;
      chunk_q      <= '0;
      count_q      <= '0;
      chunks_q     <= '0;
      all_chunks_q <= '0;
      limit_next_q <= '0;
    end else if (start) begin
      state_q      <= (first_row >= 32'(rows)) ? WALK_DONE : WALK_INIT;
      row_q        <= first_row[15:0];
      all_chunks_q <= chunks_of(cols);
      limit_next_q <= 34'(first_row) + 34'(signed'(c1)) + 34'sd1;
    end else if (halt && (state_q != WALK_IDLE)) begin
      state_q <= WALK_DONE;
    end else if (load_row) begin
      if (state_q != WALK_INIT) begin
        row_q <= row_q + 16'd1;
      end
      count_q      <= count_next;
      chunks_q     <= chunks_next;
      limit_next_q <= limit_next_q + 34'sd1;
      pass_q       <= (read_walk || (chunks_next != '0)) ? 2'd0 : last_pass;
      chunk_q      <= '0;
      state_q      <= skip_next ? WALK_SKIP : WALK_RUN;
    end else if (row_step) begin
      state_q <= WALK_DONE;
    end else if (moving) begin
      if (!pass_last) begin
        chunk_q <= chunk_step[15:0];
      end else begin
        pass_q  <= pass_q + 2'd1;
        chunk_q <= '0;
      end
    end
  end

endmodule

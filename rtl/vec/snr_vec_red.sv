// Row reductions over the lanes (sums, max and min) and the MSE loss register.
module snr_vec_red
  import snr_pkg::*;
  import snr_vec_pkg::*;
#(
    parameter int unsigned LANE_LOG2 = 2,
    localparam int unsigned LANES = 1 << LANE_LOG2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  vec_fn_e                                   fn,
    input  logic                                      train_start,
    // lane taps
    input  logic                                      tap_valid,
    input  logic                                      tap_last,
    input  logic        [       1:0]                  tap_pass,
    input  logic        [SLOT_W-1:0]                  tap_slot,
    input  logic        [ LANES-1:0]                  tap_mask,
    input  logic        [ LANES-1:0][ SUM_TERM_W-1:0] tap_sum,
    input  logic        [ LANES-1:0][SUMB_TERM_W-1:0] tap_sumb,
    input  logic        [ LANES-1:0][           31:0] tap_value,
    // row result
    output logic                                      result_valid,
    output red_result_t                               result,
    output logic        [SLOT_W-1:0]                  result_slot,
    // loss register
    output logic        [LOSS_W-1:0]                  loss,
    output logic                                      loss_sat,
    output logic                                      loss_clamp,    // this add saturated
    output logic                                      idle
);

  localparam int unsigned LEVELS = LANE_LOG2;
  localparam logic signed [31:0] Q_MIN = 32'sh8000_0000;
  localparam logic signed [31:0] Q_MAX = 32'sh7fff_ffff;

  typedef logic signed [SUM_ACC_W-1:0] sum_t;
  typedef logic signed [SUMB_ACC_W-1:0] sumb_t;

  // LANE TREE
  // Masked lanes add zero and do not take part in max or min.
  logic        [LEVELS:0]      v_q;
  logic        [LEVELS:0]      last_q;
  logic        [LEVELS:0][1:0] pass_q;
  logic        [LEVELS:0][SLOT_W-1:0] slot_q;
  sum_t                        sum_q  [LEVELS+1][LANES];
  sumb_t                       sumb_q [LEVELS+1][LANES];
  logic signed [    31:0]      max_q  [LEVELS+1][LANES];
  logic signed [    31:0]      min_q  [LEVELS+1][LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= '0;
    end else begin
      v_q <= {v_q[LEVELS-1:0], tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    last_q <= {last_q[LEVELS-1:0], tap_last};
    pass_q <= {pass_q[LEVELS-1:0], tap_pass};
    slot_q <= {slot_q[LEVELS-1:0], tap_slot};
    if (tap_valid) begin
      for (int l = 0; l < LANES; l++) begin
        sum_q[0][l]  <= tap_mask[l] ? SUM_ACC_W'(signed'(tap_sum[l])) : '0;
        sumb_q[0][l] <= tap_mask[l] ? SUMB_ACC_W'(signed'(tap_sumb[l])) : '0;
        max_q[0][l]  <= tap_mask[l] ? tap_value[l] : Q_MIN;
        min_q[0][l]  <= tap_mask[l] ? tap_value[l] : Q_MAX;
      end
    end
    for (int n = 1; n <= LEVELS; n++) begin
      if (v_q[n-1]) begin
        for (int l = 0; l < LANES; l++) begin
          if (l < (LANES >> n)) begin
            sum_q[n][l] <= sum_q[n-1][2*l] + sum_q[n-1][2*l+1];
            sumb_q[n][l] <= sumb_q[n-1][2*l] + sumb_q[n-1][2*l+1];
            max_q[n][l]  <= (max_q[n-1][2*l] > max_q[n-1][2*l+1]) ? max_q[n-1][2*l] : max_q[n-1][2*l+1];
            min_q[n][l]  <= (min_q[n-1][2*l] < min_q[n-1][2*l+1]) ? min_q[n-1][2*l] : min_q[n-1][2*l+1];
          end else begin
            sum_q[n][l]  <= '0;
            sumb_q[n][l] <= '0;
            max_q[n][l]  <= Q_MIN;
            min_q[n][l]  <= Q_MAX;
          end
        end
      end
    end
  end

  // ROW ACCUMULATORS
  sum_t               acc_sum_q;
  sumb_t              acc_sumb_q;
  logic signed [31:0] acc_max_q;
  logic signed [31:0] acc_min_q;
  sum_t               row_sum;
  sumb_t              row_sumb;
  logic signed [31:0] row_max;
  logic signed [31:0] row_min;
  logic               chunk_in;
  logic               row_done;

  assign chunk_in = v_q[LEVELS];
  assign row_done = chunk_in && last_q[LEVELS];
  assign row_sum  = acc_sum_q + sum_q[LEVELS][0];
  assign row_sumb = acc_sumb_q + sumb_q[LEVELS][0];
  assign row_max  = (acc_max_q > max_q[LEVELS][0]) ? acc_max_q : max_q[LEVELS][0];
  assign row_min  = (acc_min_q < min_q[LEVELS][0]) ? acc_min_q : min_q[LEVELS][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sum_q  <= '0;
      acc_sumb_q <= '0;
      acc_max_q  <= Q_MIN;
      acc_min_q  <= Q_MAX;
    end else if (start || row_done) begin
      acc_sum_q  <= '0;
      acc_sumb_q <= '0;
      acc_max_q  <= Q_MIN;
      acc_min_q  <= Q_MAX;
    end else if (chunk_in) begin
      acc_sum_q  <= row_sum;
      acc_sumb_q <= row_sumb;
      acc_max_q  <= row_max;
      acc_min_q  <= row_min;
    end
  end

  // ROW RESULT
  logic result_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= row_done && (fn != VEC_MSE);
    end
  end

  always_ff @(posedge clk) begin
    if (row_done) begin
      result_slot <= slot_q[LEVELS];
      result <= '{
          pass: pass_q[LEVELS],
          sum_a: row_sum,
          sum_b: row_sumb,
          max: row_max,
          min: row_min
      };
    end
  end

  assign result_valid = result_valid_q;

  // LOSS REGISTER
  // Every term is non-negative, so adding a whole row with one saturating
  // add gives the same register as adding element by element.
  // The row sum is taken from the result register, a cycle after the row
  // ends, to keep the two wide adds in separate stages.
  logic [ LOSS_W-1:0] loss_q;
  logic               loss_sat_q;
  logic               loss_add_q;
  logic [SUM_ACC_W:0] loss_next;
  logic               loss_over;

  assign loss_next = (SUM_ACC_W + 1)'(loss_q) + (SUM_ACC_W + 1)'(unsigned'(result.sum_a));
  assign loss_over = (loss_next[SUM_ACC_W:LOSS_W] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_q     <= '0;
      loss_sat_q <= 1'b0;
      loss_add_q <= 1'b0;
    end else begin
      loss_add_q <= row_done && (fn == VEC_MSE) && !train_start;
      if (train_start) begin
        loss_q     <= '0;
        loss_sat_q <= 1'b0;
      end else if (loss_add_q) begin
        loss_q     <= loss_over ? '1 : loss_next[LOSS_W-1:0];
        loss_sat_q <= loss_sat_q || loss_over;
      end
    end
  end

  assign loss_clamp = loss_add_q && loss_over && !train_start;
  assign loss       = loss_q;
  assign loss_sat   = loss_sat_q;
  assign idle       = (v_q == '0) && !result_valid_q && !loss_add_q;

endmodule

// Matrix array: input skew, weight-stationary PE grid, column accumulators, requantizers, de-skew and output.
module snr_array
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY = 8,
    localparam int unsigned VEC_W = ARRAY * 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic           [       15:0] m0,
    input  logic           [SHIFT_W-1:0] out_shift,
    input  gemm_out_fmt_e                c_fmt,
    // slots from the stager
    input  logic           [  VEC_W-1:0] stg_arr_act_s0,
    input  logic           [  VEC_W-1:0] stg_arr_wgt_s0,
    input  logic                         stg_arr_swap_s0,
    input  logic           [  ARRAY-1:0] stg_arr_capture_s0,
    input  logic                         stg_arr_acc_s0,
    input  logic                         stg_arr_kfirst_s0,
    input  logic                         stg_arr_out_s0,
    input  logic                         stg_arr_mac_s0,
    input  logic                         stg_arr_desc_valid,
    input  gemm_out_desc_t               stg_arr_desc,
    output logic                         arr_stg_line_done,
    // output writes
    output logic                         arr_spad_req_valid,
    input  logic                         spad_arr_req_ready,
    output spad_req_t                    arr_spad_req,
    output logic                         arr_ctl_tile_done,
    output logic                         arr_ctl_sat,
    output logic                         arr_ctl_idle,
    output logic                         arr_cp_mac_active
);

  localparam int unsigned LOG = $clog2(ARRAY);
  localparam int unsigned PSUM_W = 32 + LOG;  // ARRAY products of at most 2^30
  localparam int unsigned FOOT_DELAY = ARRAY + 2;  // slot register to the foot of column 0

  // ACTIVATION SKEW
  // Row k enters k cycles late with its swap and capture tags. A stage
  // loads only behind a row inside M.
  logic [15:0] row_act    [ARRAY];
  logic        row_swap   [ARRAY];
  logic        row_capture[ARRAY];

  for (genvar k = 0; k < ARRAY; k++) begin : g_row_skew
    if (k == 0) begin : g_direct
      assign row_act[k]     = stg_arr_act_s0[15:0];
      assign row_swap[k]    = stg_arr_swap_s0;
      assign row_capture[k] = stg_arr_capture_s0[0];
    end else begin : g_delay
      logic [15:0] act_q    [k];
      logic        live_q   [k];
      logic        swap_q   [k];
      logic        capture_q[k];

      always_ff @(posedge clk) begin
        if (stg_arr_mac_s0) begin
          act_q[0] <= stg_arr_act_s0[k*16+:16];
        end
        for (int d = 1; d < k; d++) begin
          if (live_q[d-1]) begin
            act_q[d] <= act_q[d-1];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int d = 0; d < k; d++) begin
            live_q[d]    <= 1'b0;
            swap_q[d]    <= 1'b0;
            capture_q[d] <= 1'b0;
          end
        end else begin
          live_q[0]    <= stg_arr_mac_s0;
          swap_q[0]    <= stg_arr_swap_s0;
          capture_q[0] <= stg_arr_capture_s0[k];
          for (int d = 1; d < k; d++) begin
            live_q[d]    <= live_q[d-1];
            swap_q[d]    <= swap_q[d-1];
            capture_q[d] <= capture_q[d-1];
          end
        end
      end

      assign row_act[k]     = act_q[k-1];
      assign row_swap[k]    = swap_q[k-1];
      assign row_capture[k] = capture_q[k-1];
    end
  end

  // COLUMNS INSIDE N
  // The descriptor's lane count is the current tile's column count in every
  // cycle, so a copy taken with the slot register belongs to that slot.
  logic [LANE_W-1:0] cols_s0;
  logic [ ARRAY-1:0] col_mac_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols_s0 <= '0;
    end else begin
      cols_s0 <= stg_arr_desc.lanes;
    end
  end

  always_comb begin
    for (int c = 0; c < ARRAY; c++) begin
      col_mac_s0[c] = stg_arr_mac_s0 && (LANE_W'(c) < cols_s0);
    end
  end

  // WEIGHT SKEW
  // Column n takes its weight and its MAC enable n cycles late, level with
  // the activations that reach the top of that column. A weight stage
  // loads only behind a weight row.
  logic        wgt_valid_s0;
  logic [15:0] col_wgt      [ARRAY];
  logic        col_wgt_valid[ARRAY];
  logic        col_mac      [ARRAY];

  assign wgt_valid_s0 = (stg_arr_capture_s0 != '0);

  for (genvar n = 0; n < ARRAY; n++) begin : g_col_skew
    if (n == 0) begin : g_direct
      assign col_wgt[n]       = stg_arr_wgt_s0[15:0];
      assign col_wgt_valid[n] = wgt_valid_s0;
      assign col_mac[n]       = col_mac_s0[0];
    end else begin : g_delay
      logic [15:0] wgt_q      [n];
      logic        wgt_valid_q[n];
      logic        mac_q      [n];

      always_ff @(posedge clk) begin
        if (wgt_valid_s0) begin
          wgt_q[0] <= stg_arr_wgt_s0[n*16+:16];
        end
        for (int d = 1; d < n; d++) begin
          if (wgt_valid_q[d-1]) begin
            wgt_q[d] <= wgt_q[d-1];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int d = 0; d < n; d++) begin
            wgt_valid_q[d] <= 1'b0;
            mac_q[d]       <= 1'b0;
          end
        end else begin
          wgt_valid_q[0] <= wgt_valid_s0;
          mac_q[0]       <= col_mac_s0[n];
          for (int d = 1; d < n; d++) begin
            wgt_valid_q[d] <= wgt_valid_q[d-1];
            mac_q[d]       <= mac_q[d-1];
          end
        end
      end

      assign col_wgt[n]       = wgt_q[n-1];
      assign col_wgt_valid[n] = wgt_valid_q[n-1];
      assign col_mac[n]       = mac_q[n-1];
    end
  end

  // PE GRID
  logic [      15:0] h_act    [  ARRAY]                              [ARRAY+1];
  logic              h_swap   [  ARRAY]                              [ARRAY+1];
  logic              h_capture[  ARRAY]                              [ARRAY+1];
  logic [      15:0] v_wgt    [ARRAY+1]                              [  ARRAY];
  logic              v_wvalid [ARRAY+1]                              [  ARRAY];
  logic              v_mac    [ARRAY+1]                              [  ARRAY];
  logic [PSUM_W-1:0] v_sum    [ARRAY+1]                              [  ARRAY];
  logic              foot_sum [  ARRAY];  // bottom partial sum loads

  for (genvar k = 0; k < ARRAY; k++) begin : g_pe_row
    assign h_act[k][0]     = row_act[k];
    assign h_swap[k][0]    = row_swap[k];
    assign h_capture[k][0] = row_capture[k];

    for (genvar n = 0; n < ARRAY; n++) begin : g_pe_col
      logic sum_valid;

      if (k == 0) begin : g_top
        assign v_wgt[0][n]    = col_wgt[n];
        assign v_wvalid[0][n] = col_wgt_valid[n];
        assign v_mac[0][n]    = col_mac[n];
        assign v_sum[0][n]    = '0;
      end

      if (k == ARRAY - 1) begin : g_bottom
        assign foot_sum[n] = sum_valid;
      end else begin : g_inner
        logic unused_sum_valid;
        assign unused_sum_valid = sum_valid;
      end

      snr_pe #(
          .PSUM_W(PSUM_W)
      ) u_pe (
          .clk          (clk),
          .rst_n        (rst_n),
          .act_in       (h_act[k][n]),
          .swap_in      (h_swap[k][n]),
          .capture_in   (h_capture[k][n]),
          .mac_in       (v_mac[k][n]),
          .wgt_in       (v_wgt[k][n]),
          .wgt_valid_in (v_wvalid[k][n]),
          .sum_in       (v_sum[k][n]),
          .act_out      (h_act[k][n+1]),
          .swap_out     (h_swap[k][n+1]),
          .capture_out  (h_capture[k][n+1]),
          .mac_out      (v_mac[k+1][n]),
          .wgt_out      (v_wgt[k+1][n]),
          .wgt_valid_out(v_wvalid[k+1][n]),
          .sum_out      (v_sum[k+1][n]),
          .sum_valid    (sum_valid)
      );
    end
  end

  // FOOT TAGS
  // The tags of a slot reach the foot of column n FOOT_DELAY + n cycles
  // after the slot register, with that column's last partial sum.
  localparam int unsigned TAG_STAGES = FOOT_DELAY + ARRAY - 1;

  typedef struct packed {
    logic              acc;
    logic              kfirst;
    logic              out;
    logic [LANE_W-1:0] cols;
  } foot_tag_t;

  foot_tag_t tag_q[TAG_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < TAG_STAGES; d++) begin
        tag_q[d] <= '0;
      end
    end else begin
      tag_q[0] <= '{
          acc: stg_arr_acc_s0,
          kfirst: stg_arr_kfirst_s0,
          out: stg_arr_out_s0,
          cols: cols_s0
      };
      for (int d = 1; d < TAG_STAGES; d++) begin
        tag_q[d] <= tag_q[d-1];
      end
    end
  end

  // ACCUMULATE, REQUANTIZE, DE-SKEW
  logic [ARRAY-1:0] rq_valid;
  logic [ARRAY-1:0] rq_live;
  logic [ARRAY-1:0] rq_sat;
  logic [ARRAY*32-1:0] row_value;

  for (genvar n = 0; n < ARRAY; n++) begin : g_col
    foot_tag_t             tag;
    logic                  used;
    logic                  foot_live_q;
    logic                  acc_valid;
    logic                  acc_used;
    logic      [ACC_W-1:0] acc_value;
    logic      [     31:0] rq_value;

    assign tag  = tag_q[FOOT_DELAY+n-1];
    assign used = (LANE_W'(n) < tag.cols);

    // The bottom sum loads one cycle before the foot takes it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        foot_live_q <= 1'b0;
      end else begin
        foot_live_q <= foot_sum[n];
      end
    end

    snr_gemm_acc #(
        .ARRAY (ARRAY),
        .PSUM_W(PSUM_W),
        .ACC_W (ACC_W)
    ) u_acc (
        .clk           (clk),
        .rst_n         (rst_n),
        .col_acc_valid (tag.acc),
        .col_acc_used  (used),
        .col_acc_live  (foot_live_q),
        .col_acc_kfirst(tag.kfirst),
        .col_acc_out   (tag.out),
        .col_acc_psum  (v_sum[ARRAY][n]),
        .acc_rq_valid  (acc_valid),
        .acc_rq_used   (acc_used),
        .acc_rq_value  (acc_value)
    );

    snr_requant #(
        .ACC_W(ACC_W)
    ) u_requant (
        .clk      (clk),
        .rst_n    (rst_n),
        .m0       (m0),
        .shift    (out_shift),
        .fmt      (c_fmt),
        .in_valid (acc_valid),
        .in_used  (acc_used),
        .in_acc   (acc_value),
        .out_valid(rq_valid[n]),
        .out_live (rq_live[n]),
        .out_value(rq_value),
        .out_sat  (rq_sat[n])
    );

    // Column n leaves ARRAY - 1 - n cycles ahead of the last column, and
    // a stage loads only behind a value of a column inside N.
    if (n == ARRAY - 1) begin : g_direct
      assign row_value[n*32+:32] = rq_value;
    end else begin : g_delay
      logic [31:0] value_q[ARRAY-1-n];
      logic        live_q [ARRAY-1-n];

      always_ff @(posedge clk) begin
        if (rq_live[n]) begin
          value_q[0] <= rq_value;
        end
        for (int d = 1; d < ARRAY - 1 - n; d++) begin
          if (live_q[d-1]) begin
            value_q[d] <= value_q[d-1];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int d = 0; d < ARRAY - 1 - n; d++) begin
            live_q[d] <= 1'b0;
          end
        end else begin
          live_q[0] <= rq_live[n];
          for (int d = 1; d < ARRAY - 1 - n; d++) begin
            live_q[d] <= live_q[d-1];
          end
        end
      end

      assign row_value[n*32+:32] = value_q[ARRAY-2-n];
    end
  end

  // OUTPUT
  snr_gemm_out #(
      .ARRAY(ARRAY)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .c_fmt             (c_fmt),
      .stg_out_desc_valid(stg_arr_desc_valid),
      .stg_out_desc      (stg_arr_desc),
      .rq_out_row_valid  (rq_valid[ARRAY-1]),
      .rq_out_row        (row_value),
      .arr_spad_req_valid(arr_spad_req_valid),
      .spad_arr_req_ready(spad_arr_req_ready),
      .arr_spad_req      (arr_spad_req),
      .out_stg_line_done (arr_stg_line_done),
      .out_ctl_tile_done (arr_ctl_tile_done),
      .out_ctl_idle      (arr_ctl_idle)
  );

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_ctl_sat <= 1'b0;
    end else begin
      arr_ctl_sat <= (rq_sat != '0);
    end
  end

  assign arr_cp_mac_active = stg_arr_mac_s0;

  // Outputs at the right and bottom edges of the grid, and the skewed
  // valid bits of all but the last column, have no reader.
  logic unused_edges;
  always_comb begin
    unused_edges = ^{rq_valid[ARRAY-2:0], rq_live[ARRAY-1]};
    for (int k = 0; k < ARRAY; k++) begin
      unused_edges ^= ^{h_act[k][ARRAY], h_swap[k][ARRAY], h_capture[k][ARRAY]};
      unused_edges ^= ^{v_wgt[ARRAY][k], v_wvalid[ARRAY][k], v_mac[ARRAY][k]};
    end
  end

endmodule

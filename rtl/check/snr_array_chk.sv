// Assertions for snr_array: every tag reaches its PE on the cycle the dataflow gives, and skew stages hold between rows.
module snr_array_chk
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY      = 8,
    localparam int unsigned FOOT_DELAY = ARRAY + 2,
    localparam int unsigned ROW_DELAY  = ARRAY - 1 + RQ_STAGES + FOOT_DELAY,
    localparam int unsigned DEPTH      = ROW_DELAY + 1
) (
    input logic                clk,
    input logic                rst_n,
    // slot register
    input logic                slot_mac,
    input logic                slot_acc,
    input logic                slot_out,
    input logic                slot_swap,
    input logic [   ARRAY-1:0] slot_capture,
    input logic [  LANE_W-1:0] slot_cols,
    // tags at every PE input
    input logic                grid_mac    [ARRAY+1][  ARRAY],
    input logic                grid_wvalid [ARRAY+1][  ARRAY],
    input logic                grid_swap   [  ARRAY][ARRAY+1],
    input logic                grid_capture[  ARRAY][ARRAY+1],
    input logic                foot_sum    [  ARRAY],
    // last skew stages and the de-skewed row
    input logic [        15:0] row_act     [  ARRAY],
    input logic [        15:0] col_wgt     [  ARRAY],
    input logic [ARRAY*32-1:0] row_value
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // SLOT HISTORY
  // Entry d holds the slot register of d cycles ago, and entry 0 the
  // present one. Reset clears it as it clears the tag flops of the grid.
  typedef struct packed {
    logic              mac;
    logic              wvalid;
    logic              swap;
    logic              written;  // activation row of a last K-step
    logic [ARRAY-1:0]  capture;
    logic [LANE_W-1:0] cols;
  } slot_t;

  slot_t slot_q[DEPTH];
  slot_t slot  [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d < DEPTH; d++) begin
        slot_q[d] <= '0;
      end
    end else begin
      slot_q[1] <= slot[0];
      for (int d = 2; d < DEPTH; d++) begin
        slot_q[d] <= slot_q[d-1];
      end
    end
  end

  always_comb begin
    slot[0] = '{
        mac: slot_mac,
        wvalid: (slot_capture != '0),
        swap: slot_swap,
        written: slot_acc && slot_out,
        capture: slot_capture,
        cols: slot_cols
    };
    for (int d = 1; d < DEPTH; d++) begin
      slot[d] = slot_q[d];
    end
  end

  // TAGS AT THE PE INPUTS
  // PE (k, n) sees the slot of k + n cycles ago. Its MAC tag is set only for
  // a row inside M and a column inside N, the weight, swap and capture tags
  // for every column. The bottom partial sum loads two stages after the
  // MAC tag of the last row.
  logic [ARRAY*ARRAY-1:0] mac_seen;
  logic [ARRAY*ARRAY-1:0] mac_expected;
  logic [ARRAY*ARRAY-1:0] wvalid_seen;
  logic [ARRAY*ARRAY-1:0] wvalid_expected;
  logic [ARRAY*ARRAY-1:0] swap_seen;
  logic [ARRAY*ARRAY-1:0] swap_expected;
  logic [ARRAY*ARRAY-1:0] capture_seen;
  logic [ARRAY*ARRAY-1:0] capture_expected;
  logic [      ARRAY-1:0] foot_seen;
  logic [      ARRAY-1:0] foot_expected;

  always_comb begin
    for (int k = 0; k < ARRAY; k++) begin
      for (int n = 0; n < ARRAY; n++) begin
        mac_seen[k*ARRAY+n]         = grid_mac[k][n];
        mac_expected[k*ARRAY+n]     = slot[k+n].mac && (LANE_W'(n) < slot[k+n].cols);
        wvalid_seen[k*ARRAY+n]      = grid_wvalid[k][n];
        wvalid_expected[k*ARRAY+n]  = slot[k+n].wvalid;
        swap_seen[k*ARRAY+n]        = grid_swap[k][n];
        swap_expected[k*ARRAY+n]    = slot[k+n].swap;
        capture_seen[k*ARRAY+n]     = grid_capture[k][n];
        capture_expected[k*ARRAY+n] = slot[k+n].capture[k];
      end
    end
    for (int n = 0; n < ARRAY; n++) begin
      foot_seen[n]     = foot_sum[n];
      foot_expected[n] = slot[ARRAY+1+n].mac && (LANE_W'(n) < slot[ARRAY+1+n].cols);
    end
  end

  a_mac_tags :
  assert property (mac_seen == mac_expected);
  a_wvalid_tags :
  assert property (wvalid_seen == wvalid_expected);
  a_swap_tags :
  assert property (swap_seen == swap_expected);
  a_capture_tags :
  assert property (capture_seen == capture_expected);
  a_foot_tags :
  assert property (foot_seen == foot_expected);

  // SKEW STAGES
  // The last skew stage of row k loads k - 1 cycles behind a row inside M,
  // and that of column n loads n - 1 cycles behind a weight row.
  logic [ARRAY*16-1:0] row_act_flat;
  logic [ARRAY*16-1:0] col_wgt_flat;

  always_comb begin
    for (int i = 0; i < ARRAY; i++) begin
      row_act_flat[i*16+:16] = row_act[i];
      col_wgt_flat[i*16+:16] = col_wgt[i];
    end
  end

  for (genvar k = 1; k < ARRAY; k++) begin : g_row
    a_row_hold :
    assert property (!slot[k-1].mac |=> $stable(row_act_flat[k*16+:16]));
  end

  for (genvar n = 1; n < ARRAY; n++) begin : g_col
    a_col_hold :
    assert property (!slot[n-1].wvalid |=> $stable(col_wgt_flat[n*16+:16]));
  end

  // DE-SKEWED ROW
  // Every column of a written row leaves the de-skew in the same cycle,
  // ROW_DELAY cycles behind its slot, and only a column inside N loads.
  for (genvar n = 0; n < ARRAY; n++) begin : g_out
    a_value_hold :
    assert property (!(slot[ROW_DELAY].written && (LANE_W'(n) < slot[ROW_DELAY].cols)) |=> $stable(
        row_value[n*32+:32]
    ));
  end

  // Tags past the grid edges have no reader.
  logic unused_edges;
  always_comb begin
    unused_edges = 1'b0;
    for (int k = 0; k < ARRAY; k++) begin
      unused_edges ^= grid_swap[k][ARRAY] ^ grid_capture[k][ARRAY] ^ grid_mac[ARRAY][k] ^
          grid_wvalid[ARRAY][k];
    end
    unused_edges ^= ^{row_act_flat[15:0], col_wgt_flat[15:0]};
  end

endmodule

bind snr_array snr_array_chk #(
    .ARRAY(ARRAY)
) u_snr_array_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_mac    (stg_arr_mac_s0),
    .slot_acc    (stg_arr_acc_s0),
    .slot_out    (stg_arr_out_s0),
    .slot_swap   (stg_arr_swap_s0),
    .slot_capture(stg_arr_capture_s0),
    .slot_cols   (cols_s0),
    .grid_mac    (v_mac),
    .grid_wvalid (v_wvalid),
    .grid_swap   (h_swap),
    .grid_capture(h_capture),
    .foot_sum    (foot_sum),
    .row_act     (row_act),
    .col_wgt     (col_wgt),
    .row_value   (row_value)
);

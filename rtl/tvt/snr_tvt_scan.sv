// Compares up to two probe ranges with the regions of every table entry, a few entries a cycle.
module snr_tvt_scan
  import snr_pkg::*;
#(
    parameter  int unsigned ENTRIES = TT_ENTRIES,
    parameter  int unsigned LANES   = 4,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned GRAIN_W = 6,                 // regions are in 64-byte units
    localparam int unsigned BASE_W  = AXI_AW - GRAIN_W,
    localparam int unsigned SIZE_W  = 32 - GRAIN_W,
    localparam int unsigned END_W   = AXI_AW + 1,
    localparam int unsigned GROUPS  = ENTRIES / LANES,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned LANE_W  = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic             versioned_only,     // else every valid entry
    input logic             skip_en,
    input logic [IDX_W-1:0] skip_index,
    input logic [END_W-1:0] probe_lo      [2],
    input logic [END_W-1:0] probe_hi      [2],
    input logic [      1:0] probe_en,

    input tt_kind_e [ENTRIES-1:0] entry_kind,
    input logic [ENTRIES-1:0][BASE_W-1:0] entry_base0,
    input logic [ENTRIES-1:0][BASE_W-1:0] entry_base1,
    input logic [ENTRIES-1:0][SIZE_W-1:0] entry_size,

    output logic busy,
    output logic done,
    output logic hit
);

  // GROUP SELECT
  logic               run_q;
  logic [GROUP_W-1:0] group_q;
  logic               group_last;

  assign group_last = (group_q == GROUP_W'(GROUPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      group_q <= '0;
    end else if (start) begin
      run_q   <= 1'b1;
      group_q <= '0;
    end else if (run_q) begin
      run_q   <= !group_last;
      group_q <= group_q + 1'b1;
    end
  end

  // STAGE 1: ENTRY FIELDS
  logic     [ LANES-1:0] use0;
  logic     [ LANES-1:0] use1;
  tt_kind_e              lane_kind [LANES];
  logic     [BASE_W-1:0] lane_base0[LANES];
  logic     [BASE_W-1:0] lane_base1[LANES];
  logic     [SIZE_W-1:0] lane_size [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [IDX_W-1:0] index;
    logic             skip;

    assign index = {group_q, LANE_W'(l)};
    assign skip = skip_en && (index == skip_index);
    assign lane_kind[l] = entry_kind[index];
    assign lane_base0[l] = entry_base0[index];
    assign lane_base1[l] = entry_base1[index];
    assign lane_size[l] = entry_size[index];
    assign use0[l]       = run_q && !skip &&
                           ((lane_kind[l] == TT_KIND_VERSIONED) ||
                            (!versioned_only && lane_kind[l] == TT_KIND_SCRATCH));
    assign use1[l] = run_q && !skip && (lane_kind[l] == TT_KIND_VERSIONED);
  end

  logic              s1_valid_q;
  logic              s1_last_q;
  logic [ LANES-1:0] s1_use0_q;
  logic [ LANES-1:0] s1_use1_q;
  logic [BASE_W-1:0] s1_base0_q [LANES];
  logic [BASE_W-1:0] s1_base1_q [LANES];
  logic [SIZE_W-1:0] s1_size_q  [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_use0_q  <= '0;
      s1_use1_q  <= '0;
    end else begin
      s1_valid_q <= run_q;
      s1_last_q  <= run_q && group_last;
      s1_use0_q  <= use0;
      s1_use1_q  <= use1;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      s1_base0_q <= lane_base0;
      s1_base1_q <= lane_base1;
      s1_size_q  <= lane_size;
    end
  end

  // STAGE 2: REGION ENDS
  logic             s2_valid_q;
  logic             s2_last_q;
  logic [LANES-1:0] s2_use0_q;
  logic [LANES-1:0] s2_use1_q;
  logic [END_W-1:0] s2_lo0_q   [LANES];
  logic [END_W-1:0] s2_hi0_q   [LANES];
  logic [END_W-1:0] s2_lo1_q   [LANES];
  logic [END_W-1:0] s2_hi1_q   [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_use0_q  <= '0;
      s2_use1_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      s2_use0_q  <= s1_use0_q;
      s2_use1_q  <= s1_use1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      for (int l = 0; l < LANES; l++) begin
        s2_lo0_q[l] <= {1'b0, s1_base0_q[l], GRAIN_W'(0)};
        s2_lo1_q[l] <= {1'b0, s1_base1_q[l], GRAIN_W'(0)};
        s2_hi0_q[l] <= {1'b0, s1_base0_q[l], GRAIN_W'(0)} + END_W'({s1_size_q[l], GRAIN_W'(0)});
        s2_hi1_q[l] <= {1'b0, s1_base1_q[l], GRAIN_W'(0)} + END_W'({s1_size_q[l], GRAIN_W'(0)});
      end
    end
  end

  // STAGE 3: COMPARE
  logic group_hit;

  always_comb begin
    group_hit = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < 2; p++) begin
        if (probe_en[p] && s2_use0_q[l] && probe_lo[p] < s2_hi0_q[l] && s2_lo0_q[l] < probe_hi[p]) begin
          group_hit = 1'b1;
        end
        if (probe_en[p] && s2_use1_q[l] && probe_lo[p] < s2_hi1_q[l] && s2_lo1_q[l] < probe_hi[p]) begin
          group_hit = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit  <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= s2_valid_q && s2_last_q;
      if (start) begin
        hit <= 1'b0;
      end else if (s2_valid_q && group_hit) begin
        hit <= 1'b1;
      end
    end
  end

  assign busy = run_q || s1_valid_q || s2_valid_q;

endmodule

// Vector unit types, function decode and fixed-point helpers.
package snr_vec_pkg;
  import snr_pkg::*;

  // WIDTHS
  localparam int unsigned ROW_LOG2 = 16;  // rows hold at most 65,535 elements
  localparam int unsigned SUM_TERM_W = 64;  // widest per-element sum term (MSE d^2)
  localparam int unsigned SUM_ACC_W = SUM_TERM_W + ROW_LOG2;
  localparam int unsigned SUMB_TERM_W = 48;  // rnd(g * xhat, 16)
  localparam int unsigned SUMB_ACC_W = SUMB_TERM_W + ROW_LOG2;
  localparam int unsigned LOSS_W = 64;
  // A read response queue entry is reserved for every line between the
  // request register and the line holds. Beyond the read latency the queue
  // lets the reads run ahead through the one-stream passes, so the
  // three-stream pass of LayerNorm forward finds its lines waiting. 32 lines
  // fill the register-file macros that nine lines took.
  localparam int unsigned RD_DEPTH = 32;
  localparam int unsigned WR_DEPTH = 4;  // lines per write queue
  localparam int unsigned RSTD_DEPTH = 8;  // rstd values of LayerNorm forward reserved at issue
  localparam int unsigned NUM_HOLDS = 4;  // streams 0..2, and the single-line stream
  localparam int unsigned HOLD_LINE = 3;
  localparam int unsigned TBL_ADDR_W = 8;  // class, bank, entry

  // ROW GROUPS
  // Rows start in groups of GROUP_ROWS. Pass p of group k runs in phase k + p,
  // so up to three groups are in flight and a row's scalar math overlaps two
  // groups of other passes. A row's scalars live in slot row mod ROW_SLOTS,
  // which must cover the twelve rows in flight.
  localparam int unsigned GROUP_ROWS = 4;
  localparam int unsigned ROW_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(ROW_SLOTS);

  // LANE PIPELINE
  // Stage numbers of the lane pipeline and of the taps into the row reductions.
  localparam int unsigned LANE_LAT = 20;
  localparam int unsigned TAP_MID = 10;
  localparam int unsigned TAP_LATE = 18;

  typedef logic signed [31:0] q_t;

  // TABLES
  typedef struct packed {
    logic [31:0] x0;
    logic [4:0]  shift;
    logic [6:0]  count;
    logic [1:0]  below;
    logic [1:0]  above;
  } tbl_hdr_t;

  typedef enum logic [1:0] {
    OVR_NONE  = 2'd0,
    OVR_ZERO  = 2'd1,
    OVR_IDENT = 2'd2
  } tbl_ovr_e;

  // ROW SCALARS
  // One slot serves every function, and each field holds what its function needs.
  typedef struct packed {
    q_t         offset;  // softmax max or G, LayerNorm mean or m1
    q_t         factor;  // LayerNorm t or m2
    q_t         scale;   // softmax reciprocal, LayerNorm backward rstd
    logic [5:0] shift;   // softmax p, or 16 + h of LayerNorm forward
  } vec_scalar_t;

  // ROW REDUCTION RESULT
  typedef struct packed {
    logic [1:0]                   pass;
    logic signed [SUM_ACC_W-1:0]  sum_a;
    logic signed [SUMB_ACC_W-1:0] sum_b;
    q_t                           max;
    q_t                           min;
  } red_result_t;

  // FUNCTION DECODE
  // Every function assigns its result before any branch, so elaboration
  // leaves no undefined value behind.
  function automatic logic [1:0] fn_last_pass(input vec_fn_e fn);
    fn_last_pass = 2'd0;
    case (fn)
      VEC_SMAX_FWD, VEC_LN_FWD: fn_last_pass = 2'd2;
      VEC_SMAX_BWD, VEC_LN_BWD: fn_last_pass = 2'd1;
      default: ;
    endcase
  endfunction

  // Streams 0..2 read refs r0..r2 in the given pass.
  function automatic logic [2:0] fn_streams(input vec_fn_e fn, input logic [1:0] pass);
    fn_streams = 3'b001;
    case (fn)
      VEC_ADD, VEC_SUB, VEC_MUL, VEC_MSE, VEC_SMAX_BWD: fn_streams = 3'b011;
      VEC_LN_FWD: fn_streams = (pass == 2'd2) ? 3'b111 : 3'b001;
      VEC_LN_BWD: fn_streams = 3'b111;
      VEC_TLOAD: fn_streams = 3'b000;
      default: ;
    endcase
  endfunction

  function automatic logic fn_writes_out1(input vec_fn_e fn);
    fn_writes_out1 = (fn == VEC_GELU) || (fn == VEC_LN_FWD);
  endfunction

  function automatic logic fn_known(input logic [7:0] code);
    fn_known = (code <= 8'(VEC_TLOAD));
  endfunction

  // FIXED POINT
  // Values come back as {saturated, value}.
  function automatic logic [32:0] sat32(input logic signed [79:0] x);
    logic fits;
    fits  = (x[79:31] == '0) || (x[79:31] == '1);
    sat32 = {1'b0, x[31:0]};
    if (!fits) begin
      sat32 = {1'b1, x[79] ? 32'h8000_0000 : 32'h7fff_ffff};
    end
  endfunction

  // rnd(x, s) = floor(x / 2^s) plus the bit just below the cut.
  function automatic logic signed [79:0] rnd80(input logic signed [79:0] x, input logic [6:0] s);
    logic signed [79:0] shifted;
    logic               half;
    shifted = x >>> s;
    half    = (s != '0) && ((x & (80'sd1 <<< (s - 7'd1))) != '0);
    rnd80   = shifted + 80'(half);
  endfunction

  function automatic logic signed [31:0] sext_elem(input logic [31:0] raw, input logic [1:0] fmt);
    sext_elem = raw;
    case (fmt)
      2'd0:    sext_elem = 32'(signed'(raw[7:0]));
      2'd1:    sext_elem = 32'(signed'(raw[15:0]));
      default: ;
    endcase
  endfunction

  // Element load: shift up to Q16.16 with saturation, or round down.
  function automatic logic [32:0] load_q(input logic signed [31:0] e, input logic [7:0] frac);
    logic [6:0] right;
    right  = (frac >= 8'd48) ? 7'd32 : 7'(frac - 8'd16);
    load_q = {1'b0, 32'(rnd80(80'(e), right))};
    if (frac <= 8'd16) begin
      load_q = sat32(80'(e) <<< (5'd16 - frac[4:0]));
    end
  endfunction

  // Element store: Q16.16 to the format and binary point, saturating.
  function automatic logic [32:0] store_q(input logic signed [31:0] x, input logic [1:0] fmt,
                                          input logic [7:0] frac);
    logic signed [79:0] scaled;
    logic signed [79:0] lo;
    logic signed [79:0] hi;
    scaled = rnd80(80'(x), 7'(5'd16 - frac[4:0]));
    if (frac >= 8'd16) begin
      scaled = 80'(x) <<< ((frac >= 8'd48) ? 6'd32 : 6'(frac - 8'd16));
    end
    lo = -80'sd2147483648;
    hi = 80'sd2147483647;
    if (fmt == 2'd0) begin
      lo = -80'sd128;
      hi = 80'sd127;
    end else if (fmt == 2'd1) begin
      lo = -80'sd32768;
      hi = 80'sd32767;
    end
    store_q = {1'b0, scaled[31:0]};
    if (scaled < lo) begin
      store_q = {1'b1, lo[31:0]};
    end else if (scaled > hi) begin
      store_q = {1'b1, hi[31:0]};
    end
  endfunction

  // Index of the most significant one.
  function automatic logic [5:0] msb48(input logic [47:0] x);
    msb48 = '0;
    for (int i = 0; i < 48; i++) begin
      if (x[i]) msb48 = 6'(i);
    end
  endfunction

endpackage

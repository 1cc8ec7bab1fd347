// Optimizer result assembly into lines and the scratchpad write port.
module snr_opt_out
  import snr_pkg::*;
#(
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned OUT_DEPTH = 3,
    localparam int unsigned BEATS     = 16 / LANES,
    localparam int unsigned BEAT_W    = $clog2(BEATS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     update,
    input  logic                     res_valid,
    input  logic        [BEAT_W-1:0] res_beat,
    input  logic        [       4:0] res_meta_elems,
    input  logic                     res_meta_upper,
    input  logic                     res_meta_last,
    input  spad_line_t               res_meta_line_x,
    input  spad_line_t               res_meta_line_v,
    input  spad_line_t               res_meta_line_wc,
    input  logic signed [      31:0] lane_acc            [LANES],
    input  logic signed [      31:0] lane_w              [LANES],
    input  logic signed [      31:0] lane_v              [LANES],
    input  logic signed [      15:0] lane_wc             [LANES],
    output logic                     out_pop,
    output logic                     opt_spad_w_req_valid,
    input  logic                     spad_opt_w_req_ready,
    output spad_req_t                opt_spad_w_req
);

  localparam int unsigned HALF_BITS = LINE_BITS / 2;

  typedef struct packed {
    logic                  write_v;
    logic                  write_wc;
    spad_line_t            line_x;
    spad_line_t            line_v;
    spad_line_t            line_wc;
    logic [LINE_BYTES-1:0] mask_x;    // also the momentum mask
    logic [LINE_BYTES-1:0] mask_wc;
    logic [LINE_BITS-1:0]  data_x;
    logic [LINE_BITS-1:0]  data_v;
    logic [LINE_BITS-1:0]  data_wc;
  } out_entry_t;

  // LINE ASSEMBLY
  // Each beat fills four elements. The working copy line holds a whole
  // group, so the lower half of its first slice waits for the upper half.
  logic [LINE_BITS-1:0] asm_x_q;
  logic [LINE_BITS-1:0] asm_v_q;
  logic [LINE_BITS-1:0] asm_wc_q;
  logic [LINE_BITS-1:0] asm_x;
  logic [LINE_BITS-1:0] asm_v;
  logic [LINE_BITS-1:0] asm_wc;

  always_comb begin
    asm_x  = asm_x_q;
    asm_v  = asm_v_q;
    asm_wc = asm_wc_q;
    for (int l = 0; l < LANES; l++) begin
      asm_x[32*(LANES*int'(res_beat)+l)+:32] = update ? lane_w[l] : lane_acc[l];
      asm_v[32*(LANES*int'(res_beat)+l)+:32] = lane_v[l];
      asm_wc[16*(16*int'(res_meta_upper)+LANES*int'(res_beat)+l)+:16] = lane_wc[l];
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      asm_x_q  <= asm_x;
      asm_v_q  <= asm_v;
      asm_wc_q <= asm_wc;
    end
  end

  // MASKS
  logic [LINE_BYTES-1:0] mask_x;
  logic [LINE_BYTES-1:0] mask_wc;

  always_comb begin
    mask_x  = '0;
    mask_wc = '0;
    for (int e = 0; e < 16; e++) begin
      if (5'(e) < res_meta_elems) begin
        mask_x[4*e+:4] = '1;
        mask_wc[2*e+(res_meta_upper?32 : 0)+:2] = '1;
      end
    end
    if (res_meta_upper) begin
      mask_wc[HALF_BITS/8-1:0] = '1;
    end
  end

  // RESULT QUEUE
  out_entry_t                           entry_in;
  out_entry_t                           entry;
  logic                                 entry_valid;
  logic                                 entry_ready;
  logic                                 push;
  logic       [$clog2(OUT_DEPTH+1)-1:0] entry_count;

  assign push = res_valid && (res_beat == BEAT_W'(BEATS - 1));

  always_comb begin
    entry_in.write_v  = update;
    entry_in.write_wc = update && res_meta_last;
    entry_in.line_x   = res_meta_line_x;
    entry_in.line_v   = res_meta_line_v;
    entry_in.line_wc  = res_meta_line_wc;
    entry_in.mask_x   = mask_x;
    entry_in.mask_wc  = mask_wc;
    entry_in.data_x   = asm_x;
    entry_in.data_v   = asm_v;
    entry_in.data_wc  = asm_wc;
  end

  snr_fifo #(
      .DEPTH(OUT_DEPTH),
      .T    (out_entry_t)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (entry_ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(out_pop),
      .out_data (entry),
      .count    (entry_count)
  );

  // WRITER
  // A result slice is written as its accumulator or master line, then the
  // momentum line, then the working copy line at the end of a group.
  typedef enum logic [1:0] {
    W_X,
    W_V,
    W_WC
  } wsel_e;

  wsel_e wsel_q;
  wsel_e wsel_next;
  logic  wr_fire;
  logic  wr_done;

  assign wr_fire = entry_valid && spad_opt_w_req_ready;

  always_comb begin
    wsel_next = W_X;
    wr_done   = 1'b1;
    case (wsel_q)
      W_X: begin
        if (entry.write_v) begin
          wsel_next = W_V;
          wr_done   = 1'b0;
        end else if (entry.write_wc) begin
          wsel_next = W_WC;
          wr_done   = 1'b0;
        end
      end
      W_V: begin
        if (entry.write_wc) begin
          wsel_next = W_WC;
          wr_done   = 1'b0;
        end
      end
      default: ;
    endcase
  end

  assign out_pop = wr_fire && wr_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsel_q <= W_X;
    end else if (wr_fire) begin
      wsel_q <= wsel_next;
    end
  end

  always_comb begin
    opt_spad_w_req       = '0;
    opt_spad_w_req.write = 1'b1;
    case (wsel_q)
      W_V: begin
        opt_spad_w_req.line = entry.line_v;
        opt_spad_w_req.mask = entry.mask_x;
        opt_spad_w_req.data = entry.data_v;
      end
      W_WC: begin
        opt_spad_w_req.line = entry.line_wc;
        opt_spad_w_req.mask = entry.mask_wc;
        opt_spad_w_req.data = entry.data_wc;
      end
      default: begin
        opt_spad_w_req.line = entry.line_x;
        opt_spad_w_req.mask = entry.mask_x;
        opt_spad_w_req.data = entry.data_x;
      end
    endcase
  end

  assign opt_spad_w_req_valid = entry_valid;

  logic unused_level;
  assign unused_level = ^{entry_ready, entry_count};

endmodule

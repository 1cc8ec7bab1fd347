// Optimizer result slots and the scratchpad write walker.
module snr_opt_out
  import snr_pkg::*;
#(
    parameter  int unsigned LANES  = 4,
    localparam int unsigned BEATS  = 16 / LANES,
    localparam int unsigned BEAT_W = $clog2(BEATS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,                        // pointers load
    input  logic                     update,
    input  spad_line_t               line_x_init,                  // accumulator or master
    input  spad_line_t               line_v_init,                  // momentum
    input  spad_line_t               line_wc_init,                 // working copy
    input  logic                     res_valid,                    // a beat leaves the lanes
    input  logic        [BEAT_W-1:0] res_beat,
    input  logic        [       4:0] res_elems,
    input  logic                     res_upper,
    input  logic                     res_last,
    input  logic signed [      31:0] lane_x              [LANES],
    input  logic signed [      31:0] lane_v              [LANES],
    input  logic signed [      15:0] lane_wc             [LANES],
    output logic                     out_room,                     // next beat has a slot
    output logic                     out_empty,
    output logic                     opt_spad_w_req_valid,
    input  logic                     spad_opt_w_req_ready,
    output spad_req_t                opt_spad_w_req
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned HALF_BITS = LINE_BITS / 2;
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;

  typedef struct packed {
    logic [4:0] elems;  // 1 to 16
    logic       upper;  // second slice of its group
    logic       last;   // last slice of its group
  } slot_meta_t;

  // SLOTS
  // Beats are written straight into the slot of their slice. The lanes stall
  // before a beat would reach a slot that is still being written out.
  logic       [SLOTS-1:0]                slot_full_q;
  logic                                  fill_q;
  logic                                  drain_q;
  slot_meta_t [SLOTS-1:0]                meta_q;
  logic       [SLOTS-1:0][LINE_BITS-1:0] data_x_q;
  logic       [SLOTS-1:0][LINE_BITS-1:0] data_v_q;
  logic       [SLOTS-1:0][HALF_BITS-1:0] data_wc_q;
  logic                                  slice_done;
  logic                                  fill_next;
  logic                                  out_pop;

  assign slice_done = res_valid && (res_beat == BEAT_W'(BEATS - 1));
  assign fill_next  = slice_done ? !fill_q : fill_q;

  // A pop in this cycle is not counted, which keeps the stall off the
  // scratchpad ready and costs no rate because a slot drains in three writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_room <= 1'b1;
    end else begin
      out_room <= !slot_full_q[fill_next];
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      for (int l = 0; l < LANES; l++) begin
        data_x_q[fill_q][32*(LANES*int'(res_beat)+l)+:32]  <= lane_x[l];
        data_v_q[fill_q][32*(LANES*int'(res_beat)+l)+:32]  <= lane_v[l];
        data_wc_q[fill_q][16*(LANES*int'(res_beat)+l)+:16] <= lane_wc[l];
      end
    end
    if (slice_done) begin
      meta_q[fill_q] <= '{elems: res_elems, upper: res_upper, last: res_last};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
      fill_q      <= 1'b0;
      drain_q     <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slice_done && (fill_q == 1'(s))) begin
          slot_full_q[s] <= 1'b1;
        end else if (out_pop && (drain_q == 1'(s))) begin
          slot_full_q[s] <= 1'b0;
        end
      end
      if (slice_done) begin
        fill_q <= !fill_q;
      end
      if (out_pop) begin
        drain_q <= !drain_q;
      end
    end
  end

  assign out_empty = (slot_full_q == '0);

  // WRITER
  // A slice is written as its accumulator or master line, then the momentum
  // line, then the working copy line at the end of a group.
  typedef enum logic [1:0] {
    W_X,
    W_V,
    W_WC
  } wsel_e;

  wsel_e                       wsel_q;
  wsel_e                       wsel_next;
  slot_meta_t                  meta;
  logic                        wr_valid;
  logic                        wr_fire;
  logic                        wr_done;
  logic       [ HALF_BITS-1:0] wc_lower_q;  // lower half of the group's working copy
  spad_line_t                  line_x_q;
  spad_line_t                  line_v_q;
  spad_line_t                  line_wc_q;
  logic       [LINE_BYTES-1:0] mask_x;
  logic       [LINE_BYTES-1:0] mask_wc;
  logic       [ LINE_BITS-1:0] data_wc;

  assign meta     = meta_q[drain_q];
  assign wr_valid = slot_full_q[drain_q];
  assign wr_fire  = wr_valid && spad_opt_w_req_ready;

  always_comb begin
    wsel_next = W_X;
    wr_done   = 1'b1;
    case (wsel_q)
      W_X: begin
        if (update) begin
          wsel_next = W_V;
          wr_done   = 1'b0;
        end
      end
      W_V: begin
        if (meta.last) begin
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

  // Each pointer steps by one line after its own write.
  always_ff @(posedge clk) begin
    if (start) begin
      line_x_q  <= line_x_init;
      line_v_q  <= line_v_init;
      line_wc_q <= line_wc_init;
    end else if (wr_fire) begin
      case (wsel_q)
        W_X:     line_x_q <= line_x_q + 1'b1;
        W_V:     line_v_q <= line_v_q + 1'b1;
        default: line_wc_q <= line_wc_q + 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop && !meta.upper) begin
      wc_lower_q <= data_wc_q[drain_q];
    end
  end

  // MASKS
  always_comb begin
    mask_x  = '0;
    mask_wc = '0;
    for (int e = 0; e < 16; e++) begin
      if (5'(e) < meta.elems) begin
        mask_x[4*e+:4] = '1;
        mask_wc[2*e+(meta.upper?HALF_BYTES : 0)+:2] = '1;
      end
    end
    if (meta.upper) begin
      mask_wc[HALF_BYTES-1:0] = '1;
    end
  end

  assign data_wc = meta.upper ? {data_wc_q[drain_q], wc_lower_q} : {{HALF_BITS{1'b0}}, data_wc_q[drain_q]};

  always_comb begin
    opt_spad_w_req       = '0;
    opt_spad_w_req.write = 1'b1;
    case (wsel_q)
      W_V: begin
        opt_spad_w_req.line = line_v_q;
        opt_spad_w_req.mask = mask_x;
        opt_spad_w_req.data = data_v_q[drain_q];
      end
      W_WC: begin
        opt_spad_w_req.line = line_wc_q;
        opt_spad_w_req.mask = mask_wc;
        opt_spad_w_req.data = data_wc;
      end
      default: begin
        opt_spad_w_req.line = line_x_q;
        opt_spad_w_req.mask = mask_x;
        opt_spad_w_req.data = data_x_q[drain_q];
      end
    endcase
  end

  assign opt_spad_w_req_valid = wr_valid;

endmodule

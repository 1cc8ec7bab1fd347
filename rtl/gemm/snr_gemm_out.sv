// Output writer: row packing, byte masks, two-line skid buffer and the write port.
module snr_gemm_out
  import snr_pkg::*;
  import snr_gemm_pkg::*;
#(
    parameter  int unsigned ARRAY = 8,
    localparam int unsigned ROW_W = ARRAY * 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  gemm_out_fmt_e              c_fmt,
    input  logic                       stg_out_desc_valid,
    input  gemm_out_desc_t             stg_out_desc,
    input  logic                       rq_out_row_valid,
    input  logic           [ROW_W-1:0] rq_out_row,
    output logic                       arr_spad_req_valid,
    input  logic                       spad_arr_req_ready,
    output spad_req_t                  arr_spad_req,
    output logic                       out_stg_line_done,
    output logic                       out_ctl_tile_done,
    output logic                       out_ctl_idle
);

  localparam int unsigned LOG = $clog2(ARRAY);
  localparam int unsigned WIDE_BYTES = 2 * LINE_BYTES;
  localparam int unsigned POS8 = LINE_BYTES / ARRAY;
  localparam int unsigned POS16 = LINE_BYTES / (2 * ARRAY);
  localparam int unsigned POS32 = (4 * ARRAY >= LINE_BYTES) ? 1 : LINE_BYTES / (4 * ARRAY);
  localparam int unsigned DESC_DEPTH = 2 * ARRAY;  // one per credit

  typedef struct packed {
    logic      tile_last;
    spad_req_t req;
  } skid_entry_t;

  // ROW DESCRIPTORS
  // Descriptors are pushed when the row's slot issues, long before the row
  // leaves the requantizers, so a row always finds its descriptor.
  gemm_out_desc_t                              desc;
  logic                                        desc_valid;
  logic                                        desc_in_ready;
  logic           [$clog2(DESC_DEPTH + 1)-1:0] desc_count;

  snr_fifo #(
      .DEPTH(DESC_DEPTH),
      .T    (gemm_out_desc_t)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stg_out_desc_valid),
      .in_ready (desc_in_ready),
      .in_data  (stg_out_desc),
      .out_valid(desc_valid),
      .out_ready(rq_out_row_valid),
      .out_data (desc),
      .count    (desc_count)
  );

  // PACKING
  logic [WIDE_BYTES*8-1:0] wide_data;
  logic [  WIDE_BYTES-1:0] wide_mask;

  always_comb begin
    wide_data = '0;
    wide_mask = '0;
    case (c_fmt)
      OUT_INT8: begin
        for (int p = 0; p < POS8; p++) begin
          if ((32'(desc.offset) >> LOG) == p) begin
            for (int e = 0; e < ARRAY; e++) begin
              wide_data[(p*ARRAY+e)*8+:8] = rq_out_row[e*32+:8];
              wide_mask[p*ARRAY+e]        = (LANE_W'(e) < desc.lanes);
            end
          end
        end
      end
      OUT_INT16: begin
        for (int p = 0; p < POS16; p++) begin
          if ((32'(desc.offset) >> (LOG + 1)) == p) begin
            for (int e = 0; e < ARRAY; e++) begin
              wide_data[(p*ARRAY+e)*16+:16] = rq_out_row[e*32+:16];
              wide_mask[(p*ARRAY+e)*2+:2]   = {2{LANE_W'(e) < desc.lanes}};
            end
          end
        end
      end
      default: begin
        for (int p = 0; p < POS32; p++) begin
          if ((32'(desc.offset) >> (LOG + 2)) == p) begin
            for (int e = 0; e < ARRAY; e++) begin
              wide_data[(p*ARRAY+e)*32+:32] = rq_out_row[e*32+:32];
              wide_mask[(p*ARRAY+e)*4+:4]   = {4{LANE_W'(e) < desc.lanes}};
            end
          end
        end
      end
    endcase
  end

  skid_entry_t line_lo;
  skid_entry_t line_hi;
  logic        two_lines;

  assign two_lines = (wide_mask[WIDE_BYTES-1:LINE_BYTES] != '0);

  always_comb begin
    line_lo.tile_last = desc.tile_last && !two_lines;
    line_lo.req.line  = desc.line;
    line_lo.req.write = 1'b1;
    line_lo.req.mask  = wide_mask[LINE_BYTES-1:0];
    line_lo.req.data  = wide_data[LINE_BITS-1:0];
    line_hi.tile_last = desc.tile_last;
    line_hi.req.line  = desc.line + 1'b1;
    line_hi.req.write = 1'b1;
    line_hi.req.mask  = wide_mask[WIDE_BYTES-1:LINE_BYTES];
    line_hi.req.data  = wide_data[WIDE_BYTES*8-1:LINE_BITS];
  end

  // SKID BUFFER
  // Two FIFOs of ARRAY lines taken in turn hold 2 x ARRAY lines and accept
  // both lines of an INT32 row in one cycle.
  logic                                push_sel_q;
  logic                                pop_sel_q;
  logic        [                  1:0] skid_push;
  skid_entry_t                         skid_in       [2];
  logic        [                  1:0] skid_in_ready;
  logic        [                  1:0] skid_valid;
  logic        [                  1:0] skid_pop;
  skid_entry_t                         skid_out      [2];
  logic        [$clog2(ARRAY + 1)-1:0] skid_count    [2];
  logic                                grant;

  // A lone line goes to the FIFO whose turn it is; an INT32 row puts its
  // low line there and its high line in the other one.
  always_comb begin
    for (int f = 0; f < 2; f++) begin
      skid_push[f] = rq_out_row_valid && ((push_sel_q == f[0]) || two_lines);
      skid_in[f]   = (push_sel_q == f[0]) ? line_lo : line_hi;
    end
  end

  for (genvar f = 0; f < 2; f++) begin : g_skid
    snr_fifo #(
        .DEPTH(ARRAY),
        .T    (skid_entry_t)
    ) u_skid_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (skid_push[f]),
        .in_ready (skid_in_ready[f]),
        .in_data  (skid_in[f]),
        .out_valid(skid_valid[f]),
        .out_ready(skid_pop[f]),
        .out_data (skid_out[f]),
        .count    (skid_count[f])
    );
  end

  skid_entry_t head;

  assign head               = pop_sel_q ? skid_out[1] : skid_out[0];
  assign arr_spad_req_valid = pop_sel_q ? skid_valid[1] : skid_valid[0];
  assign arr_spad_req       = head.req;
  assign grant              = arr_spad_req_valid && spad_arr_req_ready;
  assign skid_pop           = {pop_sel_q && spad_arr_req_ready, !pop_sel_q && spad_arr_req_ready};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sel_q        <= 1'b0;
      pop_sel_q         <= 1'b0;
      out_stg_line_done <= 1'b0;
      out_ctl_tile_done <= 1'b0;
    end else begin
      if (rq_out_row_valid && !two_lines) begin
        push_sel_q <= !push_sel_q;
      end
      if (grant) begin
        pop_sel_q <= !pop_sel_q;
      end
      out_stg_line_done <= grant;
      out_ctl_tile_done <= grant && head.tile_last;
    end
  end

  assign out_ctl_idle = !desc_valid && (skid_valid == '0);

  // Credits bound every FIFO here, so their ready outputs and counts are
  // left to the bound checkers.
  logic unused_flow;
  assign unused_flow = ^{desc_in_ready, desc_count, skid_in_ready, skid_count[0], skid_count[1]};

endmodule

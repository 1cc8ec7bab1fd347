// Output writer: row compaction, skid buffer on RAM, line placement, byte masks and the write port.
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
  localparam bit WIDE_OUT = ROW_W > LINE_BITS;  // an INT32 row needs two lines
  localparam int unsigned ENTRY_W = WIDE_OUT ? LINE_BITS : ROW_W;
  localparam int unsigned BANKS = WIDE_OUT ? 2 : 1;
  localparam int unsigned BANK_DEPTH = gemm_skid_lines(ARRAY) / BANKS;
  localparam int unsigned DESC_DEPTH = gemm_row_latency(ARRAY) + 1;  // rows from fire to de-skew
  localparam int unsigned EL32 = ENTRY_W / 32;  // INT32 elements in one line
  localparam int unsigned POS8 = LINE_BYTES / ARRAY;
  localparam int unsigned POS16 = LINE_BYTES / (2 * ARRAY);
  localparam int unsigned POS32 = LINE_BYTES / (4 * EL32);

  typedef struct packed {
    spad_line_t         line;
    logic [OFF_W-1:0]   offset;
    logic [LANE_W-1:0]  lanes;      // elements of this line inside N
    logic               tile_last;
    logic [ENTRY_W-1:0] data;       // elements packed from bit 0
  } skid_entry_t;

  localparam int unsigned ENTRY_BITS = $bits(skid_entry_t);

  // ROW DESCRIPTORS
  // Descriptors are pushed when the row's slot fires, long before the row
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

  // COMPACTION
  // Elements are packed from bit 0 at their format's width, so one line
  // of the skid holds any row but a two-line INT32 row.
  logic [ROW_W-1:0] compact;

  always_comb begin
    compact = '0;
    case (c_fmt)
      OUT_INT8: begin
        for (int e = 0; e < ARRAY; e++) begin
          compact[e*8+:8] = rq_out_row[e*32+:8];
        end
      end
      OUT_INT16: begin
        for (int e = 0; e < ARRAY; e++) begin
          compact[e*16+:16] = rq_out_row[e*32+:16];
        end
      end
      default: compact = rq_out_row;
    endcase
  end

  skid_entry_t line_lo;
  skid_entry_t line_hi;
  logic        two_lines;

  assign two_lines = WIDE_OUT && (c_fmt == OUT_INT32) && (desc.lanes > LANE_W'(EL32));

  always_comb begin
    line_lo.line      = desc.line;
    line_lo.offset    = desc.offset;
    line_lo.lanes     = two_lines ? LANE_W'(EL32) : desc.lanes;
    line_lo.tile_last = desc.tile_last && !two_lines;
    line_lo.data      = compact[ENTRY_W-1:0];
    line_hi.line      = desc.line + 1'b1;
    line_hi.offset    = '0;
    line_hi.lanes     = desc.lanes - LANE_W'(EL32);
    line_hi.tile_last = desc.tile_last;
    line_hi.data      = compact[ROW_W-1-:ENTRY_W];
  end

  // SKID BUFFER
  // With two banks, a lone line goes to the bank whose turn it is and a
  // two-line row puts its low line there and its high line in the other.
  logic                    push_sel_q;
  logic                    pop_sel_q;
  logic        [BANKS-1:0] skid_push;
  logic        [BANKS-1:0] skid_in_ready;
  logic        [BANKS-1:0] skid_valid;
  logic        [BANKS-1:0] skid_pop;
  logic        [BANKS-1:0] skid_empty;
  skid_entry_t             skid_in       [BANKS];
  skid_entry_t             skid_out      [BANKS];
  logic                    grant;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      skid_push[b] = rq_out_row_valid && ((push_sel_q == b[0]) || two_lines);
      skid_in[b]   = (push_sel_q == b[0]) ? line_lo : line_hi;
      skid_pop[b]  = (pop_sel_q == b[0]) && spad_arr_req_ready;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [ENTRY_BITS-1:0] bank_out;

    snr_gemm_skid #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_BITS)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (skid_push[b]),
        .in_ready (skid_in_ready[b]),
        .in_data  (skid_in[b]),
        .out_valid(skid_valid[b]),
        .out_ready(skid_pop[b]),
        .out_data (bank_out),
        .empty    (skid_empty[b])
    );

    assign skid_out[b] = skid_entry_t'(bank_out);
  end

  skid_entry_t head;

  if (BANKS > 1) begin : g_two_banks
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_sel_q <= 1'b0;
        pop_sel_q  <= 1'b0;
      end else begin
        if (rq_out_row_valid && !two_lines) begin
          push_sel_q <= !push_sel_q;
        end
        if (grant) begin
          pop_sel_q <= !pop_sel_q;
        end
      end
    end

    assign head               = pop_sel_q ? skid_out[1] : skid_out[0];
    assign arr_spad_req_valid = pop_sel_q ? skid_valid[1] : skid_valid[0];
  end else begin : g_one_bank
    assign push_sel_q         = 1'b0;
    assign pop_sel_q          = 1'b0;
    assign head               = skid_out[0];
    assign arr_spad_req_valid = skid_valid[0];
  end

  assign grant = arr_spad_req_valid && spad_arr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stg_line_done <= 1'b0;
      out_ctl_tile_done <= 1'b0;
    end else begin
      out_stg_line_done <= grant;
      out_ctl_tile_done <= grant && head.tile_last;
    end
  end

  // PLACEMENT
  // A line's elements go to their format's position in the line, and the
  // byte mask covers the elements inside N.
  logic [ LINE_BITS-1:0] place_data;
  logic [LINE_BYTES-1:0] place_mask;

  always_comb begin
    place_data = '0;
    place_mask = '0;
    case (c_fmt)
      OUT_INT8: begin
        for (int p = 0; p < POS8; p++) begin
          if ((32'(head.offset) >> LOG) == p) begin
            for (int e = 0; e < ARRAY; e++) begin
              place_data[(p*ARRAY+e)*8+:8] = head.data[e*8+:8];
              place_mask[p*ARRAY+e]        = (LANE_W'(e) < head.lanes);
            end
          end
        end
      end
      OUT_INT16: begin
        for (int p = 0; p < POS16; p++) begin
          if ((32'(head.offset) >> (LOG + 1)) == p) begin
            for (int e = 0; e < ARRAY; e++) begin
              place_data[(p*ARRAY+e)*16+:16] = head.data[e*16+:16];
              place_mask[(p*ARRAY+e)*2+:2]   = {2{LANE_W'(e) < head.lanes}};
            end
          end
        end
      end
      default: begin
        for (int p = 0; p < POS32; p++) begin
          if ((32'(head.offset) >> $clog2(4 * EL32)) == p) begin
            for (int e = 0; e < EL32; e++) begin
              place_data[(p*EL32+e)*32+:32] = head.data[e*32+:32];
              place_mask[(p*EL32+e)*4+:4]   = {4{LANE_W'(e) < head.lanes}};
            end
          end
        end
      end
    endcase
  end

  always_comb begin
    arr_spad_req       = '0;
    arr_spad_req.line  = head.line;
    arr_spad_req.write = 1'b1;
    arr_spad_req.mask  = place_mask;
    arr_spad_req.data  = place_data;
  end

  assign out_ctl_idle = !desc_valid && (skid_empty == '1);

  // Credits bound every FIFO here, so their ready outputs and counts are
  // left to the bound checkers.
  logic unused_flow;
  assign unused_flow = ^{desc_in_ready, desc_count, skid_in_ready};

endmodule

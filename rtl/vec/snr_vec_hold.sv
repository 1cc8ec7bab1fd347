// Line holds of the vector read side: the lines each stream's chunks are picked from.
module snr_vec_hold
  import snr_pkg::*;
  import snr_vec_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,      // drop every held line
    // lines from the response queue, in request order
    input  logic [NUM_HOLDS-1:0]                line_push,
    input  logic [LINE_BITS-1:0]                line_data,
    output logic [NUM_HOLDS-1:0]                line_room,
    // lane side
    output logic [NUM_HOLDS-1:0][LINE_BITS-1:0] hold_line,
    output logic [NUM_HOLDS-1:0]                hold_full,
    input  logic [NUM_HOLDS-1:0]                hold_free
);

  // HOLD DEPTHS
  // Stream 0 holds eight lines and streams 1 and 2 four, so in LayerNorm
  // forward the loader gets past the one-stream passes and takes the
  // three-stream pass's lines ahead of it. The single-line stream needs two.
  logic [NUM_HOLDS-1:0]      pop;
  logic [NUM_HOLDS-1:0][3:0] count;

  for (genvar h = 0; h < NUM_HOLDS; h++) begin : g_hold
    localparam int unsigned DEPTH = (h == 0) ? 8 : ((h == 1) || (h == 2)) ? 4 : 2;

    assign pop[h] = hold_full[h] && (flush || hold_free[h]);

    snr_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(LINE_BITS)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (line_push[h]),
        .in_ready (line_room[h]),
        .in_data  (line_data),
        .out_valid(hold_full[h]),
        .out_ready(pop[h]),
        .out_data (hold_line[h]),
        .count    (count[h][$clog2(DEPTH+1)-1:0])
    );

    if (DEPTH < 8) begin : g_count_top
      assign count[h][3:$clog2(DEPTH+1)] = '0;
    end
  end

  logic unused;
  assign unused = ^count;

endmodule

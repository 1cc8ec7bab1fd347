// Two-port RAM wrapper with one read and one write port, a bit write mask and a one-cycle read latency.
module snr_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    // A bank of a larger array goes to a macro whatever its own size.
    parameter  bit          BANK   = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wmask,  // bits to write
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata   // valid in the cycle after re
);

`ifdef SNR_ASAP7
  localparam int unsigned MACRO_MAX_BITS = 4096;  // larger arrays go to macros
  localparam bit USE_MACRO = BANK || ((DEPTH * WIDTH) > MACRO_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO SELECTION
    // The shallowest register file that holds DEPTH words is used, tiled
    // in width, and the 128-word one is also tiled in depth.
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned PAD_WIDTH = TILE_COLS * MACRO_WIDTH;

    logic [  PAD_ADDR_W-1:0] waddr_pad;
    logic [  PAD_ADDR_W-1:0] raddr_pad;
    logic [       ROW_W-1:0] wrow;
    logic [       ROW_W-1:0] rrow;
    logic [       ROW_W-1:0] rrow_q;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] wmask_pad;
    logic [   PAD_WIDTH-1:0] row_rdata   [TILE_ROWS];

    assign waddr_pad   = PAD_ADDR_W'(waddr);
    assign raddr_pad   = PAD_ADDR_W'(raddr);
    assign wrow        = waddr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
    assign rrow        = raddr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
    assign macro_waddr = waddr_pad[MACRO_ADDR_W-1:0];
    assign macro_raddr = raddr_pad[MACRO_ADDR_W-1:0];
    assign wdata_pad   = PAD_WIDTH'(wdata);
    assign wmask_pad   = PAD_WIDTH'(wmask);

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (wrow == ROW_W'(r));
      assign row_re = re && (rrow == ROW_W'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign rdata = row_rdata[rrow_q][WIDTH-1:0];

  end else begin : g_flop
    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[b]) begin
            mem[waddr][b] <= wdata[b];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule

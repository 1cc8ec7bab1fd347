// Single-port RAM wrapper with a one-cycle read latency and held read data.
module snr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SNR_ASAP7
  localparam int unsigned MACRO_MAX_BITS = 4096;  // larger arrays go to macros
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO TILING
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned PAD_WIDTH = TILE_COLS * MACRO_WIDTH;

    logic [  PAD_ADDR_W-1:0] addr_pad;
    logic [       ROW_W-1:0] row_sel;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [       ROW_W-1:0] row_sel_q;
    logic [   PAD_WIDTH-1:0] row_rdata  [TILE_ROWS];

    assign addr_pad   = PAD_ADDR_W'(addr);
    assign row_sel    = addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
    assign macro_addr = addr_pad[MACRO_ADDR_W-1:0];
    assign wdata_pad  = PAD_WIDTH'(wdata);

    // The read mux selects the macro row of the last access, so the row
    // select is captured with the address.
    always_ff @(posedge clk) begin
      if (ce) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic row_ce;
      assign row_ce = ce && (row_sel == ROW_W'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The macros drive their outputs on every enabled cycle, writes included,
    // while the flop array holds its last read. A hold register gives the
    // macro path the same contract.
    logic             read_q;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] hold_q;

    assign macro_rdata = row_rdata[row_sel_q][WIDTH-1:0];

    always_ff @(posedge clk) begin
      read_q <= ce && !we;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata = read_q ? macro_rdata : hold_q;

  end else begin : g_flop
    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule

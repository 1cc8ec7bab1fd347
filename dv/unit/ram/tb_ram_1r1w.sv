// Testbench of the 1R1W RAM wrapper in the shapes that the GEMM output skid and the macro tiling use.
module tb_ram_1r1w;
  import snr_pkg::*;
  import snr_gemm_pkg::*;

  // SHAPES
  // The skid entry holds a line address, a byte offset, a lane count and a
  // tile-end flag beside the data (snr_gemm_out).
  localparam int unsigned ENTRY_META = SPAD_LINE_W + OFF_W + LANE_W + 1;
  localparam int unsigned SMALL_DEPTH = gemm_skid_lines(8);
  localparam int unsigned SMALL_WIDTH = ENTRY_META + 8 * 32;
  localparam int unsigned LARGE_DEPTH = gemm_skid_lines(32) / 2;
  localparam int unsigned LARGE_WIDTH = ENTRY_META + LINE_BITS;
  localparam int unsigned SHAPES = 4;

  logic        clk = 1'b0;
  logic        done       [SHAPES];
  int unsigned errors     [SHAPES];

  always #5 clk = ~clk;

  // Small build skid (32-word macros), large build skid (64-word macros),
  // and two that the design does not use today: 128-word macros tiled in
  // depth, and a depth between macro sizes.
  tb_ram_1r1w_shape #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(SMALL_WIDTH)
  ) u_small_skid (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1r1w_shape #(
      .DEPTH(LARGE_DEPTH),
      .WIDTH(LARGE_WIDTH)
  ) u_large_skid (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_1r1w_shape #(
      .DEPTH(256),
      .WIDTH(70)
  ) u_depth_tiled (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1r1w_shape #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_odd_depth (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int unsigned passed;
    int unsigned failed;

`ifdef SNR_ASAP7
    $display("snr_ram_1r1w on the register-file macro models");
`else
    $display("snr_ram_1r1w on its flop array");
`endif
    wait (done[0] && done[1] && done[2] && done[3]);
    passed = 0;
    failed = 0;
    for (int s = 0; s < SHAPES; s++) begin
      if (errors[s] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("ram: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Formal wrapper that runs snr_fifo_ram on its RAM side beside snr_fifo on the same inputs.
module snr_fifo_ram_prop #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned WIDTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic               ram_in_ready;
  logic               ram_out_valid;
  logic [  WIDTH-1:0] ram_out_data;
  logic [COUNT_W-1:0] ram_count;
  logic               ref_in_ready;
  logic               ref_out_valid;
  logic [  WIDTH-1:0] ref_out_data;
  logic [COUNT_W-1:0] ref_count;

  // A limit of zero puts even this tiny FIFO on the RAM side.
  snr_fifo_ram #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .FLOP_MAX_BITS(0)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (ram_in_ready),
      .in_data  (in_data),
      .out_valid(ram_out_valid),
      .out_ready(out_ready),
      .out_data (ram_out_data),
      .count    (ram_count)
  );

  snr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (ref_in_ready),
      .in_data  (in_data),
      .out_valid(ref_out_valid),
      .out_ready(out_ready),
      .out_data (ref_out_data),
      .count    (ref_count)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (ram_in_ready == ref_in_ready);
      assert (ram_out_valid == ref_out_valid);
      assert (ram_count == ref_count);
      if (ref_out_valid) begin
        assert (ram_out_data == ref_out_data);
      end
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (ref_count == COUNT_W'(DEPTH) && out_ready);
      cover (ref_count == COUNT_W'(DEPTH - 1) && out_ready && in_valid);
      cover (ref_count == COUNT_W'(1) && out_ready && in_valid);
    end
  end

endmodule

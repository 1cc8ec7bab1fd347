// Formal wrapper for snr_fifo that follows one chosen element through the queue.
module snr_fifo_prop #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned WIDTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick        // follow the element pushed in this cycle
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  snr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // RESET AT START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE OCCUPANCY
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] model_count_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // FOLLOWED ELEMENT
  logic               follow_q;
  logic [  WIDTH-1:0] follow_data_q;
  logic [COUNT_W-1:0] ahead_q;  // elements still in front of it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
      ahead_q  <= '0;
    end else if (!follow_q) begin
      if (push && pick) begin
        follow_q <= 1'b1;
        ahead_q  <= model_count_q - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        follow_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!follow_q && push && pick) begin
      follow_data_q <= in_data;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (count == model_count_q);
      assert (model_count_q <= COUNT_W'(DEPTH));
      assert (in_ready == (model_count_q != COUNT_W'(DEPTH)));
      assert (out_valid == (model_count_q != '0));
      if (follow_q) begin
        assert (ahead_q < model_count_q);
        if (ahead_q == '0) begin
          assert (out_valid && out_data == follow_data_q);
        end
      end
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      cover (follow_q && ahead_q == COUNT_W'(DEPTH - 1) && pop);
      cover (follow_q && ahead_q == '0 && pop && model_count_q == COUNT_W'(DEPTH));
      cover (follow_q && ahead_q == '0 && pop && push);
    end
  end

endmodule

// Processing element: double-buffered weight, registered product, column partial sum.
module snr_pe #(
    parameter int unsigned PSUM_W = 35
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      15:0] act_in,
    input  logic              swap_in,      // first row of a K-step reaches this PE
    input  logic              capture_in,   // weight below is this row's next weight
    input  logic [      15:0] wgt_in,
    input  logic [PSUM_W-1:0] sum_in,
    output logic [      15:0] act_out,
    output logic              swap_out,
    output logic              capture_out,
    output logic [      15:0] wgt_out,
    output logic [PSUM_W-1:0] sum_out
);

  // TAGS
  logic swap_q;
  logic capture_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q    <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      swap_q    <= swap_in;
      capture_q <= capture_in;
    end
  end

  // WEIGHTS
  // The swap copies the shadow into the active weight in the same edge as
  // the row's activation enters, and a capture in that edge still sees
  // the old shadow, so one row may both swap and capture.
  logic [15:0] shadow_q;
  logic [15:0] active_q;
  logic [15:0] wgt_pass_q;

  always_ff @(posedge clk) begin
    wgt_pass_q <= wgt_in;
    if (capture_in) begin
      shadow_q <= wgt_in;
    end
    if (swap_in) begin
      active_q <= shadow_q;
    end
  end

  // MULTIPLY AND ADD
  logic [15:0] act_q;
  logic [31:0] prod_q;
  logic [PSUM_W-1:0] sum_q;

  always_ff @(posedge clk) begin
    act_q  <= act_in;
    prod_q <= 32'($signed(act_q) * $signed(active_q));
    sum_q  <= sum_in + PSUM_W'($signed(prod_q));
  end

  assign act_out     = act_q;
  assign swap_out    = swap_q;
  assign capture_out = capture_q;
  assign wgt_out     = wgt_pass_q;
  assign sum_out     = sum_q;

endmodule

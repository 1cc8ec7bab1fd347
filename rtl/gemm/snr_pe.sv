// Processing element: double-buffered weight, registered product, column partial sum.
module snr_pe #(
    parameter int unsigned PSUM_W = 35
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      15:0] act_in,
    input  logic              swap_in,        // first row of a K-step reaches this PE
    input  logic              capture_in,     // weight below is this row's next weight
    input  logic              mac_in,         // activation row inside M, column inside N
    input  logic [      15:0] wgt_in,
    input  logic              wgt_valid_in,
    input  logic [PSUM_W-1:0] sum_in,
    output logic [      15:0] act_out,
    output logic              swap_out,
    output logic              capture_out,
    output logic              mac_out,
    output logic [      15:0] wgt_out,
    output logic              wgt_valid_out,
    output logic [PSUM_W-1:0] sum_out,
    output logic              sum_valid       // sum_out loads in this cycle
);

  // TAGS
  logic swap_q;
  logic capture_q;
  logic mac_q;
  logic sum_en_q;
  logic wgt_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q      <= 1'b0;
      capture_q   <= 1'b0;
      mac_q       <= 1'b0;
      sum_en_q    <= 1'b0;
      wgt_valid_q <= 1'b0;
    end else begin
      swap_q      <= swap_in;
      capture_q   <= capture_in;
      mac_q       <= mac_in;
      sum_en_q    <= mac_q;
      wgt_valid_q <= wgt_valid_in;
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
    if (wgt_valid_in) begin
      wgt_pass_q <= wgt_in;
    end
    if (capture_in) begin
      shadow_q <= wgt_in;
    end
    if (swap_in) begin
      active_q <= shadow_q;
    end
  end

  // MULTIPLY AND ADD
  // Each stage loads only for a row that is written, so idle slots, rows
  // past M and columns past N leave the datapath still.
  logic [      15:0] act_q;
  logic [      31:0] prod_q;
  logic [PSUM_W-1:0] sum_q;

  always_ff @(posedge clk) begin
    if (mac_in) begin
      act_q <= act_in;
    end
    if (mac_q) begin
      prod_q <= 32'($signed(act_q) * $signed(active_q));
    end
    if (sum_en_q) begin
      sum_q <= sum_in + PSUM_W'($signed(prod_q));
    end
  end

  assign act_out       = act_q;
  assign swap_out      = swap_q;
  assign capture_out   = capture_q;
  assign mac_out       = mac_q;
  assign wgt_out       = wgt_pass_q;
  assign wgt_valid_out = wgt_valid_q;
  assign sum_out       = sum_q;
  assign sum_valid     = sum_en_q;

endmodule

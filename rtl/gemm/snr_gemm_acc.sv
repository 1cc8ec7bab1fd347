// Column accumulator: one 48-bit sum per tile row, in a ring that turns once per K-step.
module snr_gemm_acc #(
    parameter int unsigned ARRAY  = 8,
    parameter int unsigned PSUM_W = 35,
    parameter int unsigned ACC_W  = 48
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              col_acc_valid,   // activation row reaches the column foot
    input  logic              col_acc_used,    // column inside N
    input  logic              col_acc_live,    // row inside M, partial sum loaded
    input  logic              col_acc_kfirst,  // first K-step of the tile
    input  logic              col_acc_out,     // last K-step, row is written
    input  logic [PSUM_W-1:0] col_acc_psum,
    output logic              acc_rq_valid,
    output logic              acc_rq_used,
    output logic [ ACC_W-1:0] acc_rq_value
);

  // Every K-step brings exactly ARRAY rows in the same order, so the entry
  // leaving the ring is always the same row of the previous K-step and no
  // address is needed. The ring of a column past N stands still, and a row
  // past M adds zero, because the grid does not load its partial sum.
  logic [ACC_W-1:0] ring_q     [ARRAY];
  logic [ACC_W-1:0] prior;
  logic [ACC_W-1:0] addend;
  logic [ACC_W-1:0] sum;
  logic             turn;
  logic             rq_valid_q;
  logic             rq_used_q;

  assign turn   = col_acc_valid && col_acc_used;
  assign prior  = col_acc_kfirst ? '0 : ring_q[ARRAY-1];
  assign addend = col_acc_live ? ACC_W'($signed(col_acc_psum)) : '0;
  assign sum    = prior + addend;

  always_ff @(posedge clk) begin
    if (turn) begin
      ring_q[0] <= sum;
      for (int e = 1; e < ARRAY; e++) begin
        ring_q[e] <= ring_q[e-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= 1'b0;
      rq_used_q  <= 1'b0;
    end else begin
      rq_valid_q <= col_acc_valid && col_acc_out;
      rq_used_q  <= col_acc_used;
    end
  end

  assign acc_rq_valid = rq_valid_q;
  assign acc_rq_used  = rq_used_q;
  assign acc_rq_value = ring_q[0];

endmodule

// Pipelined signed multiplier built from 17 x 17 partial products and an adder tree.
module snr_vec_mul #(
    parameter  int unsigned A_W     = 32,
    parameter  int unsigned B_W     = 32,
    localparam int unsigned P_W     = A_W + B_W,
    localparam int unsigned NA      = (A_W > 17) ? (A_W - 2) / 16 + 1 : 1,
    localparam int unsigned NB      = (B_W > 17) ? (B_W - 2) / 16 + 1 : 1,
    localparam int unsigned NP      = NA * NB,
    localparam int unsigned LEVELS  = (NP > 1) ? $clog2(NP) : 0,
    localparam int unsigned LATENCY = LEVELS + 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic signed [A_W-1:0] a,
    input  logic signed [B_W-1:0] b,
    output logic signed [P_W-1:0] p
);

  localparam int unsigned WIDTH = 1 << LEVELS;

  // OPERAND SLICES
  // Low slices are unsigned 16-bit, the top slice keeps the sign.
  logic signed [16:0] a_part[NA];
  logic signed [16:0] b_part[NB];

  for (genvar i = 0; i < NA; i++) begin : g_a_part
    if ((i == NA - 1) && (A_W - 16 * i == 17)) begin : g_top_full
      assign a_part[i] = signed'(a[A_W-1:16*i]);
    end else if (i == NA - 1) begin : g_top
      assign a_part[i] = 17'(signed'(a[A_W-1:16*i]));
    end else begin : g_low
      assign a_part[i] = {1'b0, a[16*i+:16]};
    end
  end

  for (genvar j = 0; j < NB; j++) begin : g_b_part
    if ((j == NB - 1) && (B_W - 16 * j == 17)) begin : g_top_full
      assign b_part[j] = signed'(b[B_W-1:16*j]);
    end else if (j == NB - 1) begin : g_top
      assign b_part[j] = 17'(signed'(b[B_W-1:16*j]));
    end else begin : g_low
      assign b_part[j] = {1'b0, b[16*j+:16]};
    end
  end

  // PARTIAL PRODUCTS
  // Sums are taken modulo 2^P_W. The exact product fits, so wrapped
  // intermediate sums still give it.
  logic signed [P_W-1:0] leaf[WIDTH];
  logic signed [P_W-1:0] tree_q[LEVELS+1][WIDTH];

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      if (k < NP) begin
        leaf[k] = P_W'(a_part[k/NB] * b_part[k%NB]) <<< (16 * (k / NB + k % NB));
      end else begin
        leaf[k] = '0;
      end
    end
  end

  // ADDER TREE
  always_ff @(posedge clk) begin
    if (en) begin
      tree_q[0] <= leaf;
      for (int l = 1; l <= LEVELS; l++) begin
        for (int k = 0; k < WIDTH; k++) begin
          if (k < (WIDTH >> l)) begin
            tree_q[l][k] <= tree_q[l-1][2*k] + tree_q[l-1][2*k+1];
          end else begin
            tree_q[l][k] <= '0;
          end
        end
      end
    end
  end

  assign p = tree_q[LEVELS][0];

endmodule

// Assertions for snr_fifo_ram, with a shadow queue for loss, duplication and order.
module snr_fifo_ram_chk #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned DATA_W  = 1,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [ DATA_W-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ DATA_W-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // OCCUPANCY
  // The bound is the full range of the count when DEPTH + 1 is a power of two.
  // verilator lint_off CMPCONST
  a_count_range :
  assert property (count <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST
  a_valid_count :
  assert property (out_valid == (count != '0));
  a_ready_count :
  assert property (in_ready == (count != COUNT_W'(DEPTH)));
  a_count_step :
  assert property (count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_no_x :
  assert property (!$isunknown({in_valid, out_ready}));
  a_out_known :
  assert property (out_valid |-> !$isunknown(out_data));

  // SHADOW QUEUE
  // Every pushed word is kept here in push order, and the head must match
  // it, so a lost, repeated or reordered entry fails at once.
  logic [ DATA_W-1:0] shadow_q       [DEPTH];
  logic [  PTR_W-1:0] shadow_wr_q;
  logic [  PTR_W-1:0] shadow_rd_q;
  logic [COUNT_W-1:0] shadow_count_q;

  always_ff @(posedge clk) begin
    if (push) begin
      shadow_q[shadow_wr_q] <= in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else begin
      if (push) begin
        shadow_wr_q <= (shadow_wr_q == LAST) ? '0 : shadow_wr_q + 1'b1;
      end
      if (pop) begin
        shadow_rd_q <= (shadow_rd_q == LAST) ? '0 : shadow_rd_q + 1'b1;
      end
      if (push != pop) begin
        shadow_count_q <= push ? shadow_count_q + 1'b1 : shadow_count_q - 1'b1;
      end
    end
  end

  a_shadow_count :
  assert property (count == shadow_count_q);
  a_head_order :
  assert property (out_valid |-> out_data == shadow_q[shadow_rd_q]);

endmodule

bind snr_fifo_ram snr_fifo_ram_chk #(
    .DEPTH (DEPTH),
    .DATA_W($bits(T))
) u_snr_fifo_ram_chk (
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

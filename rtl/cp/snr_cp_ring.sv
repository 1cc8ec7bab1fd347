// Descriptor ring of one job class: base, size, doorbell tail and head.
module snr_cp_ring
  import snr_pkg::*;
  import snr_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER WRITES: base lo, base hi, size, tail
    input logic [          3:0] reg_ring_we,
    input logic [  AXIL_DW-1:0] reg_wdata,
    input logic [AXIL_DW/8-1:0] reg_wstrb,

    // JOB
    input logic job_busy,
    input logic job_ring_advance,

    // RING STATE
    output logic [    AXI_AW-1:0] ring_base,
    output logic [           3:0] ring_size,
    output logic [RING_PTR_W-1:0] ring_head,
    output logic [RING_PTR_W-1:0] ring_tail,
    output logic                  ring_nonempty,
    output logic [    AXI_AW-1:0] ring_slot_addr,  // descriptor at the head
    output logic [    AXI_AW-1:0] ring_bytes
);

  localparam int unsigned BASE_W = AXI_AW - LINE_OFFSET_W;

  logic [    BASE_W-1:0] base_q;
  logic [           3:0] size_q;
  logic [RING_PTR_W-1:0] head_q;
  logic [RING_PTR_W-1:0] tail_q;
  logic [RING_PTR_W-1:0] ptr_mask;
  logic [RING_PTR_W-1:0] slot_mask;
  logic [RING_PTR_W-1:0] head_d;
  logic [RING_PTR_W-1:0] tail_new;
  logic [RING_PTR_W-1:0] count_new;
  logic [RING_PTR_W-1:0] slots;
  logic                  tail_ok;
  logic                  config_ok;
  logic [    AXI_AW-1:0] base_full;
  logic [    AXI_AW-1:0] base_lo_new;
  logic [    AXI_AW-1:0] base_hi_new;
  logic [           3:0] size_new;

  // POINTER ARITHMETIC
  assign slots = RING_PTR_W'(1) << size_q;
  assign slot_mask = slots - 1'b1;
  assign ptr_mask = (slots << 1) - 1'b1;
  assign head_d = job_ring_advance ? ((head_q + 1'b1) & ptr_mask) : head_q;

  // A doorbell that would overfill the ring is dropped. The count uses the
  // head after this cycle's advance.
  assign tail_new  = RING_PTR_W'({reg_wstrb[1] ? reg_wdata[15:8] : 8'(tail_q >> 8),
                                  reg_wstrb[0] ? reg_wdata[7:0] : tail_q[7:0]}) & ptr_mask;
  assign count_new = (tail_new - head_d) & ptr_mask;
  assign tail_ok = (count_new <= slots);

  // Base and size change only on an empty, idle ring.
  assign config_ok = (head_q == tail_q) && !job_busy;
  assign base_full = {base_q, LINE_OFFSET_W'(0)};
  always_comb begin
    base_lo_new = base_full;
    base_hi_new = base_full;
    for (int b = 0; b < 4; b++) begin
      if (reg_wstrb[b]) begin
        base_lo_new[b*8+:8] = reg_wdata[b*8+:8];
      end
    end
    if (reg_wstrb[0]) begin
      base_hi_new[AXI_AW-1:32] = reg_wdata[AXI_AW-33:0];
    end
  end
  assign size_new = reg_wstrb[0] ? reg_wdata[3:0] : size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      size_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      if (reg_ring_we[3] && tail_ok) begin
        tail_q <= tail_new;
      end
      if (reg_ring_we[0] && config_ok) begin
        base_q <= base_lo_new[AXI_AW-1:LINE_OFFSET_W];
        head_q <= '0;
        tail_q <= '0;
      end
      if (reg_ring_we[1] && config_ok) begin
        base_q <= base_hi_new[AXI_AW-1:LINE_OFFSET_W];
        head_q <= '0;
        tail_q <= '0;
      end
      if (reg_ring_we[2] && config_ok && (size_new <= 4'(RING_SIZE_MAX))) begin
        size_q <= size_new;
        head_q <= '0;
        tail_q <= '0;
      end
    end
  end

  // OUTPUTS
  assign ring_base      = {base_q, LINE_OFFSET_W'(0)};
  assign ring_size      = size_q;
  assign ring_head      = head_q;
  assign ring_tail      = tail_q;
  assign ring_nonempty  = (head_q != tail_q);
  assign ring_slot_addr = {base_q + BASE_W'(head_q & slot_mask), LINE_OFFSET_W'(0)};
  assign ring_bytes     = AXI_AW'(LINE_BYTES) << size_q;

  logic unused_offset;
  assign unused_offset = ^{base_lo_new[LINE_OFFSET_W-1:0], base_hi_new[LINE_OFFSET_W-1:0]};

endmodule

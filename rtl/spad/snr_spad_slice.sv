// Two-entry request slice with a registered ready in front of the bank arbiters.
module snr_spad_slice
  import snr_pkg::*;
#(
    parameter bit WRITE = 1'b0  // the port writes and carries mask and data
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        port_slice_valid,
    output logic                        slice_port_ready,
    input  spad_req_t                   port_slice_req,
    input  logic      [SPAD_BANK_W-1:0] port_slice_bank,
    output logic                        slice_bank_valid,
    input  logic                        bank_slice_take,
    output spad_req_t                   slice_bank_req,
    output logic      [SPAD_BANK_W-1:0] slice_bank_sel,
    output logic                        slice_port_idle
);

  typedef struct packed {
    logic [SPAD_BANK_W-1:0] bank;
    spad_line_t             line;
  } addr_t;

  typedef struct packed {
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_BITS-1:0]  data;
  } payload_t;

  // OCCUPANCY
  // Ready comes from a flop, so the requester never sees the arbitration.
  // It is computed for the next cycle from the count after this cycle's
  // accept and take, which leaves room for one request every cycle while
  // the head is granted every cycle.
  logic [1:0] count_q;
  logic [1:0] count_next;
  logic       ready_q;
  logic       accept;
  logic       load_head;
  logic       load_tail;
  logic       shift;

  assign accept     = port_slice_valid && ready_q;
  assign count_next = count_q + 2'(accept) - 2'(bank_slice_take);
  assign load_head  = accept && ((count_q == 2'd0) || ((count_q == 2'd1) && bank_slice_take));
  assign load_tail  = accept && !load_head;
  assign shift      = bank_slice_take && (count_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next != 2'd2);
    end
  end

  assign slice_port_ready = ready_q;
  assign slice_bank_valid = (count_q != 2'd0);
  assign slice_port_idle  = (count_q == 2'd0);

  // ADDRESS
  addr_t addr_in;
  addr_t head_addr_q;
  addr_t tail_addr_q;

  assign addr_in = '{bank: port_slice_bank, line: port_slice_req.line};

  always_ff @(posedge clk) begin
    if (load_tail) begin
      tail_addr_q <= addr_in;
    end
    if (load_head) begin
      head_addr_q <= addr_in;
    end else if (shift) begin
      head_addr_q <= tail_addr_q;
    end
  end

  assign slice_bank_sel = head_addr_q.bank;

  // WRITE PAYLOAD
  if (WRITE) begin : g_write
    payload_t payload_in;
    payload_t head_payload_q;
    payload_t tail_payload_q;

    assign payload_in = '{mask: port_slice_req.mask, data: port_slice_req.data};

    always_ff @(posedge clk) begin
      if (load_tail) begin
        tail_payload_q <= payload_in;
      end
      if (load_head) begin
        head_payload_q <= payload_in;
      end else if (shift) begin
        head_payload_q <= tail_payload_q;
      end
    end

    always_comb begin
      slice_bank_req       = '0;
      slice_bank_req.line  = head_addr_q.line;
      slice_bank_req.write = 1'b1;
      slice_bank_req.mask  = head_payload_q.mask;
      slice_bank_req.data  = head_payload_q.data;
    end

    logic unused_write;
    assign unused_write = port_slice_req.write;
  end else begin : g_read
    always_comb begin
      slice_bank_req       = '0;
      slice_bank_req.line  = head_addr_q.line;
      slice_bank_req.write = 1'b0;
    end

    logic unused_payload;
    assign unused_payload = ^{port_slice_req.write, port_slice_req.mask, port_slice_req.data};
  end

endmodule

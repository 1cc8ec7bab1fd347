// Assertions for snr_spad.
module snr_spad_chk
  import snr_pkg::*;
#(
    parameter  int unsigned                  SPAD_BYTES = 256 * 1024,
    parameter  logic        [SPAD_PORTS-1:0] READ_PORTS = '1,
    localparam int unsigned                  LINES      = SPAD_BYTES / LINE_BYTES,
    localparam int unsigned                  BANK_LAT   = SPAD_RD_LAT - 1,
    localparam int unsigned                  MAX_WAIT   = 2 * (SPAD_PORTS - 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic      [ SPAD_PORTS-1:0] port_spad_req_valid,
    input logic      [ SPAD_PORTS-1:0] spad_port_req_ready,
    input spad_req_t                   port_spad_req      [SPAD_PORTS],
    input logic      [ SPAD_PORTS-1:0] spad_port_rsp_valid,
    input logic      [ SPAD_PORTS-1:0] spad_port_req_idle,
    input logic      [ SPAD_PORTS-1:0] head_valid,
    input logic      [ SPAD_PORTS-1:0] head_take,
    input spad_req_t                   head_req           [SPAD_PORTS],
    input logic      [SPAD_BANK_W-1:0] head_bank          [SPAD_PORTS]
);

  default clocking cb @(posedge clk);
  endclocking
  // Lint sees the disable as a synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic [SPAD_PORTS-1:0] accept;
  logic [SPAD_PORTS-1:0] take_partial;

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_accept
    assign accept[p]       = port_spad_req_valid[p] && spad_port_req_ready[p];
    assign take_partial[p] = head_take[p] && head_req[p].write && !(&head_req[p].mask);
  end

  // RESET
  // verilator lint_off SYNCASYNCNET
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> spad_port_req_ready == '0);
  a_no_rsp_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> spad_port_rsp_valid == '0);
  // verilator lint_on SYNCASYNCNET

  // PER PORT
  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port
    // The held request is kept in flops because $stable on this struct
    // compares the wrong samples in Verilator.
    logic                               held_q;
    spad_req_t                          held_req_q;
    logic      [                   1:0] count_q;  // requests in the slice
    logic      [$clog2(MAX_WAIT+2)-1:0] wait_q;  // cycles the slice head has waited

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= 1'b0;
        count_q <= '0;
        wait_q  <= '0;
      end else begin
        held_q  <= port_spad_req_valid[p] && !spad_port_req_ready[p];
        count_q <= count_q + 2'(accept[p]) - 2'(head_take[p]);
        wait_q  <= (head_valid[p] && !head_take[p]) ? wait_q + 1'b1 : '0;
      end
    end

    always_ff @(posedge clk) begin
      held_req_q <= port_spad_req[p];
    end

    a_request_holds :
    assert property (held_q |-> port_spad_req_valid[p] && port_spad_req[p] == held_req_q);
    a_line_in_range :
    assert property (port_spad_req_valid[p] |-> 32'(port_spad_req[p].line) < LINES);
    a_slice_room :
    assert property (spad_port_req_ready[p] |-> count_q < 2'd2);
    a_slice_count :
    assert property (head_valid[p] == (count_q != '0) && spad_port_req_idle[p] == (count_q == '0));
    a_take_head :
    assert property (head_take[p] |-> head_valid[p]);
    a_head_waits_bounded :
    assert property (32'(wait_q) <= MAX_WAIT);

    if (READ_PORTS[p]) begin : g_read
      logic [BANK_LAT-1:0] read_q;  // granted reads, newest in bit 0

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= '0;
        end else begin
          read_q <= {read_q[BANK_LAT-2:0], head_take[p]};
        end
      end

      a_read_only :
      assert property (port_spad_req_valid[p] |-> !port_spad_req[p].write);
      a_read_latency :
      assert property (spad_port_rsp_valid[p] == read_q[BANK_LAT-1]);
    end else begin : g_write
      a_write_only :
      assert property (port_spad_req_valid[p] |-> port_spad_req[p].write);
      a_no_response :
      assert property (!spad_port_rsp_valid[p]);
    end
  end

  // PER BANK
  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    logic [SPAD_PORTS-1:0] bank_take;
    logic [SPAD_PORTS-1:0] bank_partial;

    for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_bank_port
      assign bank_take[p]    = head_take[p] && (head_bank[p] == SPAD_BANK_W'(b));
      assign bank_partial[p] = take_partial[p] && (head_bank[p] == SPAD_BANK_W'(b));
    end

    logic partial_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partial_q <= 1'b0;
      end else begin
        partial_q <= (bank_partial != '0);
      end
    end

    a_one_per_cycle :
    assert property ($onehot0(bank_take));
    a_partial_locks :
    assert property (partial_q |-> (bank_take == '0));
  end

endmodule

bind snr_spad snr_spad_chk #(
    .SPAD_BYTES(SPAD_BYTES),
    .READ_PORTS(READ_PORTS)
) u_snr_spad_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_spad_req_valid(port_spad_req_valid),
    .spad_port_req_ready(spad_port_req_ready),
    .port_spad_req      (port_spad_req),
    .spad_port_rsp_valid(spad_port_rsp_valid),
    .spad_port_req_idle (spad_port_req_idle),
    .head_valid         (head_valid),
    .head_take          (head_take),
    .head_req           (head_req),
    .head_bank          (head_bank)
);

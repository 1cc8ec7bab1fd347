// Banked scratchpad with round-robin arbitration per bank.
module snr_spad
  import snr_pkg::*;
#(
    parameter int unsigned SPAD_BYTES = 256 * 1024
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [SPAD_PORTS-1:0] port_spad_req_valid,
    output logic      [SPAD_PORTS-1:0] spad_port_req_ready,
    input  spad_req_t                  port_spad_req      [SPAD_PORTS],
    output logic      [SPAD_PORTS-1:0] spad_port_rsp_valid,
    output logic      [ LINE_BITS-1:0] spad_port_rsp_data [SPAD_PORTS],
    output logic      [SPAD_PORTS-1:0] spad_port_req_idle
);

  localparam int unsigned LINES = SPAD_BYTES / LINE_BYTES;
  localparam int unsigned ADDR_W = $clog2(LINES);
  localparam int unsigned ROWS = LINES / SPAD_BANKS;
  localparam int unsigned ROW_W = ADDR_W - SPAD_BANK_W;
  localparam int unsigned FOLDS = (ADDR_W + SPAD_BANK_W - 1) / SPAD_BANK_W;

  // Read ports. The others only write and get no response.
  localparam logic [SPAD_PORTS-1:0] READ_PORTS =
      (SPAD_PORTS'(1) << SPAD_PORT_STG_A) | (SPAD_PORTS'(1) << SPAD_PORT_STG_B) |
      (SPAD_PORTS'(1) << SPAD_PORT_VEC_R) | (SPAD_PORTS'(1) << SPAD_PORT_OPT_R) |
      (SPAD_PORTS'(1) << SPAD_PORT_DMA_R) | (SPAD_PORTS'(1) << SPAD_PORT_CP_R);
  localparam logic [SPAD_PORTS-1:0] WRITE_PORTS = ~READ_PORTS;

  // Slice, grant, access, RAM output, bank output and port register make the
  // package read latency.
  if (SPAD_RD_LAT != 5) begin : g_latency_check
    $error("snr_spad: the pipeline gives a read latency of 5");
  end
  if ((1 << ADDR_W) != LINES || ADDR_W <= SPAD_BANK_W || ADDR_W > SPAD_LINE_W) begin : g_size_check
    $error("snr_spad: SPAD_BYTES must be a power of two of 1 KiB to 4 MiB");
  end

  // BANK SELECT
  // The bank is the XOR of the line address in groups of four bits, so
  // power-of-two strides spread over every bank. The row is the bits above
  // the low four, which keeps the map one-to-one.
  function automatic logic [SPAD_BANK_W-1:0] bank_of(input logic [ADDR_W-1:0] line);
    logic [FOLDS*SPAD_BANK_W-1:0] padded;
    logic [      SPAD_BANK_W-1:0] bank;
    padded             = '0;
    padded[ADDR_W-1:0] = line;
    bank               = '0;
    for (int i = 0; i < FOLDS; i++) begin
      bank = bank ^ padded[i*SPAD_BANK_W+:SPAD_BANK_W];
    end
    return bank;
  endfunction

  logic      [SPAD_BANK_W-1:0] port_bank      [SPAD_PORTS];
  logic      [ SPAD_PORTS-1:0] head_valid;
  spad_req_t                   head_req       [SPAD_PORTS];
  logic      [SPAD_BANK_W-1:0] head_bank      [SPAD_PORTS];
  logic      [      ROW_W-1:0] head_row       [SPAD_PORTS];
  logic      [ SPAD_PORTS-1:0] head_take;
  logic      [ SPAD_PORTS-1:0] bank_valid     [SPAD_BANKS];
  logic      [ SPAD_PORTS-1:0] bank_ready     [SPAD_BANKS];
  logic      [ SPAD_BANKS-1:0] bank_rsp_valid;
  logic      [ SPAD_PORTS-1:0] bank_rsp_sel   [SPAD_BANKS];
  logic      [  LINE_BITS-1:0] bank_rsp_data  [SPAD_BANKS];

  // Line bits above the build's address width are ignored.
  if (ADDR_W < SPAD_LINE_W) begin : g_unused_line
    logic unused_line;
    always_comb begin
      unused_line = 1'b0;
      for (int p = 0; p < SPAD_PORTS; p++) begin
        unused_line = unused_line ^ (^port_spad_req[p].line[SPAD_LINE_W-1:ADDR_W]);
        unused_line = unused_line ^ (^head_req[p].line[SPAD_LINE_W-1:ADDR_W]);
      end
    end
  end

  // REQUEST SLICES
  // The bank is hashed on the way in, so arbitration starts from flops.
  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port
    assign port_bank[p] = bank_of(port_spad_req[p].line[ADDR_W-1:0]);

    snr_spad_slice #(
        .WRITE(WRITE_PORTS[p])
    ) u_slice (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_slice_valid(port_spad_req_valid[p]),
        .slice_port_ready(spad_port_req_ready[p]),
        .port_slice_req  (port_spad_req[p]),
        .port_slice_bank (port_bank[p]),
        .slice_bank_valid(head_valid[p]),
        .bank_slice_take (head_take[p]),
        .slice_bank_req  (head_req[p]),
        .slice_bank_sel  (head_bank[p]),
        .slice_port_idle (spad_port_req_idle[p])
    );

    assign head_row[p] = head_req[p].line[ADDR_W-1:SPAD_BANK_W];
  end

  // BANKS
  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_req
      assign bank_valid[b][p] = head_valid[p] && (head_bank[p] == SPAD_BANK_W'(b));
    end

    snr_spad_bank #(
        .ROWS       (ROWS),
        .WRITE_PORTS(WRITE_PORTS)
    ) u_bank (
        .clk                (clk),
        .rst_n              (rst_n),
        .port_bank_valid    (bank_valid[b]),
        .bank_port_ready    (bank_ready[b]),
        .port_bank_row      (head_row),
        .port_bank_req      (head_req),
        .bank_port_rsp_valid(bank_rsp_valid[b]),
        .bank_port_rsp_sel  (bank_rsp_sel[b]),
        .bank_port_rsp_data (bank_rsp_data[b])
    );
  end

  always_comb begin
    head_take = '0;
    for (int b = 0; b < SPAD_BANKS; b++) begin
      head_take = head_take | bank_ready[b];
    end
  end

  // RESPONSE RETURN
  // A port has at most one read in each bank pipeline slot, so its response
  // comes from exactly one bank and an AND-OR select is enough.
  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_rsp
    if (READ_PORTS[p]) begin : g_read
      logic                 rsp_hit;
      logic [LINE_BITS-1:0] rsp_data;
      logic                 rsp_valid_q;
      logic [LINE_BITS-1:0] rsp_data_q;

      always_comb begin
        rsp_hit  = 1'b0;
        rsp_data = '0;
        for (int b = 0; b < SPAD_BANKS; b++) begin
          if (bank_rsp_valid[b] && bank_rsp_sel[b][p]) begin
            rsp_hit  = 1'b1;
            rsp_data = rsp_data | bank_rsp_data[b];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_valid_q <= 1'b0;
        end else begin
          rsp_valid_q <= rsp_hit;
        end
      end

      always_ff @(posedge clk) begin
        if (rsp_hit) begin
          rsp_data_q <= rsp_data;
        end
      end

      assign spad_port_rsp_valid[p] = rsp_valid_q;
      assign spad_port_rsp_data[p]  = rsp_data_q;
    end else begin : g_write
      assign spad_port_rsp_valid[p] = 1'b0;
      assign spad_port_rsp_data[p]  = '0;
    end
  end

endmodule

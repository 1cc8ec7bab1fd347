// Formal wrapper for snr_spad with one watched line byte.
module snr_spad_prop
  import snr_pkg::*;
#(
    parameter int unsigned SPAD_BYTES = 2048,
    parameter bit DATA = 1'b1,  // also check read data of the watched byte
    parameter int unsigned WATCH_BYTE = 0,
    localparam int unsigned LINES = SPAD_BYTES / LINE_BYTES,
    localparam int unsigned ADDR_W = $clog2(LINES),
    localparam int unsigned BANK_LAT = SPAD_RD_LAT - 1  // grant to read data
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [SPAD_PORTS-1:0] req_valid,
    input spad_req_t [SPAD_PORTS-1:0] req,
    input logic      [    ADDR_W-1:0] watch_line  // held for the whole run
);

  localparam logic [SPAD_PORTS-1:0] READ_PORTS =
      (SPAD_PORTS'(1) << SPAD_PORT_STG_A) | (SPAD_PORTS'(1) << SPAD_PORT_STG_B) |
      (SPAD_PORTS'(1) << SPAD_PORT_VEC_R) | (SPAD_PORTS'(1) << SPAD_PORT_OPT_R) |
      (SPAD_PORTS'(1) << SPAD_PORT_DMA_R) | (SPAD_PORTS'(1) << SPAD_PORT_CP_R);
  localparam int unsigned FOLDS = (ADDR_W + SPAD_BANK_W - 1) / SPAD_BANK_W;

  spad_req_t                  req_array [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] ready;
  logic      [SPAD_PORTS-1:0] rsp_valid;
  logic      [ LINE_BITS-1:0] rsp_data  [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] idle;

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_req
    assign req_array[p] = req[p];
  end

  snr_spad #(
      .SPAD_BYTES(SPAD_BYTES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_spad_req_valid(req_valid),
      .spad_port_req_ready(ready),
      .port_spad_req      (req_array),
      .spad_port_rsp_valid(rsp_valid),
      .spad_port_rsp_data (rsp_data),
      .spad_port_req_idle (idle)
  );

  // ENVIRONMENT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    for (int p = 0; p < SPAD_PORTS; p++) begin
      assume (req[p].line < SPAD_LINE_W'(LINES));
      if (!READ_PORTS[p]) assume (req[p].write);
    end
  end

  // The watched line is chosen once, before the first cycle.
  logic [ADDR_W-1:0] watch_line_q;

  always_ff @(posedge clk) begin
    watch_line_q <= watch_line;
  end

  always_comb begin
    if (started_q) assume (watch_line == watch_line_q);
  end

  // BANK OF A LINE
  // Written from the scratchpad description rather than taken from the RTL.
  function automatic logic [SPAD_BANK_W-1:0] bank_of(input logic [SPAD_LINE_W-1:0] line);
    logic [FOLDS*SPAD_BANK_W-1:0] padded;
    logic [SPAD_BANK_W-1:0] bank;
    padded = '0;
    padded[ADDR_W-1:0] = line[ADDR_W-1:0];
    bank = '0;
    for (int i = 0; i < FOLDS; i++) begin
      bank = bank ^ padded[i*SPAD_BANK_W+:SPAD_BANK_W];
    end
    return bank;
  endfunction

  // PORT SIDE AND BANK SIDE
  // A request is accepted at the port into its slice and later taken from
  // the slice head by a bank. The bank-side properties below are stated on
  // the take, and the slice properties tie every take to an accepted request.
  logic      [SPAD_PORTS-1:0] accept;
  logic      [SPAD_PORTS-1:0] take;
  spad_req_t                  head      [SPAD_PORTS];
  logic      [SPAD_PORTS-1:0] take_read;
  logic      [SPAD_PORTS-1:0] take_partial;

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_accept
    assign accept[p]       = req_valid[p] && ready[p];
    assign take[p]         = u_dut.head_take[p];
    assign head[p]         = u_dut.head_req[p];
    assign take_read[p]    = take[p] && !head[p].write;
    assign take_partial[p] = take[p] && head[p].write && !(&head[p].mask);
  end

  // REQUEST SLICES
  // A reference queue per port holds what was accepted and not yet taken.
  // The slice must present exactly its oldest entry, hold at most two, and
  // keep ready low when full or in reset.
  localparam int unsigned BYTE_SEL = WATCH_BYTE;

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_slice
    logic [             1:0] count_q;
    logic [SPAD_LINE_W-1:0] line_q [2];
    logic [             1:0] after_take;

    assign after_take = count_q - 2'(take[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= after_take + 2'(accept[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (take[p]) begin
        line_q[0] <= line_q[1];
      end
      if (accept[p]) begin
        line_q[after_take[0]] <= req[p].line;
      end
    end

    always_comb begin
      if (!rst_n) begin
        assert (!ready[p]);
      end else begin
        assert (count_q <= 2'd2);
        assert (u_dut.g_port[p].u_slice.count_q == count_q);
        // ready rises one cycle after reset, so an empty slice may be not ready
        assert ((ready[p] == (count_q != 2'd2)) || (!ready[p] && (count_q == '0)));
        assert (u_dut.head_valid[p] == (count_q != '0));
        assert (idle[p] == (count_q == '0));
        assert (!take[p] || (count_q != '0));
        if (count_q != '0) begin
          assert (head[p].line == line_q[0]);
          assert (u_dut.head_bank[p] == bank_of(line_q[0]));
          assert (head[p].write == !READ_PORTS[p]);
        end
        if (count_q == 2'd2) begin
          assert (u_dut.g_port[p].u_slice.tail_addr_q.line == line_q[1]);
          assert (u_dut.g_port[p].u_slice.tail_addr_q.bank == bank_of(line_q[1]));
        end
      end
    end

    // Write ports also keep what the properties read of the payload: a
    // full mask, the watched mask bit and the watched data byte.
    if (!READ_PORTS[p] && DATA) begin : g_write
      typedef struct packed {
        logic       full;
        logic       hit;
        logic [7:0] value;
      } watch_t;

      watch_t watch_q[2];
      watch_t watch_in;
      watch_t head_watch;
      watch_t tail_watch;
      logic [LINE_BYTES-1:0] tail_mask;
      logic [LINE_BITS-1:0] tail_data;

      assign tail_mask = u_dut.g_port[p].u_slice.g_write.tail_payload_q.mask;
      assign tail_data = u_dut.g_port[p].u_slice.g_write.tail_payload_q.data;
      assign watch_in = '{full: &req[p].mask, hit: req[p].mask[BYTE_SEL],
                          value: req[p].data[BYTE_SEL*8+:8]};
      assign head_watch = '{full: &head[p].mask, hit: head[p].mask[BYTE_SEL],
                            value: head[p].data[BYTE_SEL*8+:8]};
      assign tail_watch = '{full: &tail_mask, hit: tail_mask[BYTE_SEL],
                            value: tail_data[BYTE_SEL*8+:8]};

      always_ff @(posedge clk) begin
        if (take[p]) begin
          watch_q[0] <= watch_q[1];
        end
        if (accept[p]) begin
          watch_q[after_take[0]] <= watch_in;
        end
      end

      always_comb begin
        if (rst_n && (count_q != '0)) assert (head_watch == watch_q[0]);
        if (rst_n && (count_q == 2'd2)) assert (tail_watch == watch_q[1]);
      end
    end

    always_comb begin
      if (rst_n) cover ((count_q == 2'd1) && take[p] && accept[p]);
      if (rst_n) cover ((count_q == 2'd2) && take[p]);
    end
  end

  // READ TIMING
  // Every taken read answers exactly BANK_LAT cycles later on its own port
  // and nothing else answers, so each port also sees its reads in order.
  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_timing
    logic [BANK_LAT-1:0] reads_q;  // taken reads, newest in bit 0

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_q <= '0;
      end else begin
        reads_q <= {reads_q[BANK_LAT-2:0], take_read[p]};
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (rsp_valid[p] == (READ_PORTS[p] && reads_q[BANK_LAT-1]));
      end
    end
  end

  // BANK EXCLUSION AND PARTIAL-WRITE LOCK
  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    logic [SPAD_PORTS-1:0] bank_accept;
    logic                  locked_q;  // a partial write was taken last cycle

    for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port
      assign bank_accept[p] = take[p] && (bank_of(head[p].line) == SPAD_BANK_W'(b));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        locked_q <= 1'b0;
      end else begin
        locked_q <= (bank_accept & take_partial) != '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert ((bank_accept & (bank_accept - 1'b1)) == '0);
        if (locked_q) assert (bank_accept == '0);
        cover (locked_q && (bank_accept == '0) && (u_dut.head_valid != '0));
      end
    end
  end

  // READ-BACK OF THE WATCHED BYTE
  // The byte is a parameter because a symbolic byte keeps all 512 data bits
  // of every stage in the proof. Order is set where a bank takes a request.

  if (DATA) begin : g_data
    logic [SPAD_PORTS-1:0] watch_write;
    logic [SPAD_PORTS-1:0] watch_read;
    logic [           7:0] write_byte;
    logic                  write_hit;
    logic                  write_partial;
    logic                  known_q = 1'b0;  // the byte has a value the block must return
    logic [           7:0] value_q;
    logic [           1:0] landing_q = '0;  // a write to the byte has not reached the RAM yet
    logic                  partial_q;  // the write taken last cycle is a partial one
    logic                  run_q = 1'b0;  // rst_n was high last cycle

    always_comb begin
      write_hit     = 1'b0;
      write_byte    = '0;
      write_partial = 1'b0;
      for (int p = 0; p < SPAD_PORTS; p++) begin
        watch_write[p] = take[p] && head[p].write &&
            (head[p].line[ADDR_W-1:0] == watch_line) && head[p].mask[BYTE_SEL];
        watch_read[p] = take_read[p] && (head[p].line[ADDR_W-1:0] == watch_line);
        if (watch_write[p]) begin
          write_hit     = 1'b1;
          write_byte    = head[p].data[BYTE_SEL*8+:8];
          write_partial = take_partial[p];
        end
      end
    end

    // The access stage finishes what it holds at the first edge of reset.
    // A full write taken in the cycle before lands, and so does the merge of
    // a partial write taken two cycles before. A partial write taken in the
    // cycle before is read and never merged, so the byte becomes unknown.
    always_ff @(posedge clk) begin
      run_q <= rst_n;
      if (!rst_n) begin
        if (landing_q[0] && partial_q) known_q <= 1'b0;
        landing_q <= '0;
      end else begin
        landing_q <= {landing_q[0], write_hit};
        partial_q <= write_partial;
        if (write_hit) begin
          known_q <= 1'b1;
          value_q <= write_byte;
        end
      end
    end

    for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port
      if (READ_PORTS[p]) begin : g_read
        logic [BANK_LAT-1:0]      expect_q;
        logic [BANK_LAT-1:0][7:0] expect_value_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            expect_q <= '0;
          end else begin
            expect_q <= {expect_q[BANK_LAT-2:0], watch_read[p] && known_q};
          end
        end

        always_ff @(posedge clk) begin
          expect_value_q <= {expect_value_q[BANK_LAT-2:0], value_q};
        end

        always_comb begin
          if (rst_n && expect_q[BANK_LAT-1]) begin
            assert (rsp_data[p][BYTE_SEL*8+:8] == expect_value_q[BANK_LAT-1]);
          end
        end
      end
    end

    // RAM CONTENT
    // Holds the watched byte once its last write has landed. This is what
    // lets induction close, and it is proved like the other assertions.
    localparam int unsigned ROW_W = ADDR_W - SPAD_BANK_W;

    logic [ROW_W-1:0] watch_row;

    assign watch_row = watch_line[ADDR_W-1:SPAD_BANK_W];

    for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_ram
      logic [7:0] ram_byte;
      logic       acc_on_watch;

      assign ram_byte = u_dut.g_bank[b].u_bank.u_ram.g_flop.mem[watch_row][BYTE_SEL*8+:8];
      assign acc_on_watch = u_dut.g_bank[b].u_bank.acc_valid_q &&
          u_dut.g_bank[b].u_bank.acc_write_q && (u_dut.g_bank[b].u_bank.acc_row_q == watch_row);

      always_comb begin
        // Reset leaves the RAM alone, so this one holds in reset as well.
        if ((bank_of(
                SPAD_LINE_W'(watch_line)
            ) == SPAD_BANK_W'(b)) && known_q && (landing_q == '0)) begin
          assert (ram_byte == value_q);
        end
        // The stage keeps its request into the first cycle of reset, so
        // these also hold there.
        if ((rst_n || run_q) && (bank_of(SPAD_LINE_W'(watch_line)) == SPAD_BANK_W'(b))) begin
          // a write on its way to the watched byte is the one last taken
          if (acc_on_watch && (u_dut.g_bank[b].u_bank.acc_full_q ||
                               u_dut.g_bank[b].u_bank.acc_mask_q[BYTE_SEL])) begin
            assert (known_q && (landing_q != '0));
            assert (u_dut.g_bank[b].u_bank.acc_data_q[BYTE_SEL*8+:8] == value_q);
          end
          if (landing_q[0]) begin
            assert (acc_on_watch && (u_dut.g_bank[b].u_bank.acc_full_q ||
                                     u_dut.g_bank[b].u_bank.acc_mask_q[BYTE_SEL]));
          end
          if (landing_q == 2'b10) begin
            assert ((ram_byte == value_q) ||
                    (acc_on_watch && u_dut.g_bank[b].u_bank.acc_merge_q &&
                     u_dut.g_bank[b].u_bank.acc_mask_q[BYTE_SEL]));
          end
          // the merge writes back what the read half of the partial write saw
          if (acc_on_watch && u_dut.g_bank[b].u_bank.acc_merge_q) begin
            assert (u_dut.g_bank[b].u_bank.ram_rdata[BYTE_SEL*8+:8] == ram_byte);
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (known_q && watch_read[SPAD_PORT_CP_R] && (landing_q != '0));
        cover (g_port[SPAD_PORT_STG_A].g_read.expect_q[BANK_LAT-1] &&
               rsp_valid[SPAD_PORT_STG_B]);
      end
    end
  end

endmodule

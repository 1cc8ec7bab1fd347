// Random traffic on one shape of the 1R1W RAM wrapper, checked against a reference array.
module tb_ram_1r1w_shape #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  snr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wmask(wmask),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // REFERENCE ARRAY
  logic [WIDTH-1:0] expected_mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // CASE COUNTS
  int unsigned reads_checked;
  int unsigned reads_same_cycle;  // of the word written at the same edge, not compared
  int unsigned reads_next_cycle;  // of the word written at the edge before
  int unsigned reads_after_idle;  // with idle cycles since the last read
  int unsigned writes_masked;

  initial begin
    logic                     check_pending;
    logic        [ WIDTH-1:0] check_data;
    logic        [ADDR_W-1:0] check_address;
    logic                     last_we;
    logic        [ADDR_W-1:0] last_waddr;
    int unsigned              idle;
    int unsigned              pick;

    done             = 1'b0;
    errors           = 0;
    reads_checked    = 0;
    reads_same_cycle = 0;
    reads_next_cycle = 0;
    reads_after_idle = 0;
    writes_masked    = 0;
    we               = 1'b0;
    re               = 1'b0;
    waddr            = '0;
    raddr            = '0;
    wmask            = '0;
    wdata            = '0;
    check_pending    = 1'b0;
    check_data       = '0;
    check_address    = '0;
    last_we          = 1'b0;
    last_waddr       = '0;
    idle             = 0;

    // FILL
    // Every word is written whole first, so every later read has a known
    // expected value.
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we    = 1'b1;
      waddr = ADDR_W'(a);
      wmask = '1;
      wdata = random_word();
      expected_mem[a] = wdata;
    end
    @(negedge clk);
    we = 1'b0;

    // RANDOM TRAFFIC
    // Inputs change at the falling edge, and a read's data is compared in
    // the cycle after the rising edge that took it.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      we    = ($urandom_range(99) < 60);
      waddr = random_address();
      wdata = random_word();
      pick = $urandom_range(3);
      case (pick)
        0: wmask = random_word();
        1: wmask = random_word() & random_word();
        default: wmask = '1;
      endcase

      re   = ($urandom_range(99) < 60);
      pick = $urandom_range(9);
      case (pick)
        0, 1, 2: raddr = waddr;
        3, 4, 5: raddr = last_we ? last_waddr : random_address();
        default: raddr = random_address();
      endcase

      // The last read's data is compared after this cycle's inputs have
      // settled, so a read path that follows the new address fails.
      #1;
      if (check_pending) begin
        reads_checked++;
        if (rdata !== check_data) begin
          errors++;
          if (errors <= 5) begin
            $display("FAIL ram %0d x %0d: word %0d read %h, expected %h", DEPTH, WIDTH,
                     check_address, rdata, check_data);
          end
        end
      end
      check_pending = 1'b0;

      // The read takes the word before this edge's write. A read of the
      // word being written is undefined for the macros and not compared.
      if (re) begin
        if (we && (raddr == waddr)) begin
          reads_same_cycle++;
        end else begin
          check_pending = 1'b1;
          check_data    = expected_mem[raddr];
          check_address = raddr;
          if (last_we && (raddr == last_waddr)) begin
            reads_next_cycle++;
          end
          if (idle > 0) begin
            reads_after_idle++;
          end
        end
        idle = 0;
      end else begin
        idle++;
      end

      if (we) begin
        expected_mem[waddr] = (wdata & wmask) | (expected_mem[waddr] & ~wmask);
        if (wmask != '1) begin
          writes_masked++;
        end
      end
      last_we    = we;
      last_waddr = waddr;
    end

    @(negedge clk);
    #1;
    if (check_pending) begin
      reads_checked++;
      if (rdata !== check_data) begin
        errors++;
      end
    end
    we = 1'b0;
    re = 1'b0;

    // A run that met too few of the cases proves nothing.
    if ((reads_same_cycle < CYCLES / 50) || (reads_next_cycle < CYCLES / 50) ||
        (reads_after_idle < CYCLES / 50) || (writes_masked < CYCLES / 50)) begin
      $display("FAIL ram %0d x %0d: too few cases", DEPTH, WIDTH);
      errors++;
    end
    $display(
        "%s ram %0d x %0d: %0d reads compared (%0d of the word written the cycle before, %0d after idle cycles), %0d reads of the word being written, %0d masked writes, %0d errors",
        (errors == 0) ? "PASS" : "FAIL", DEPTH, WIDTH, reads_checked, reads_next_cycle,
        reads_after_idle, reads_same_cycle, writes_masked, errors);
    done = 1'b1;
  end

endmodule

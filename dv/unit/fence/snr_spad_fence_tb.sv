// Unit testbench of the scratchpad response fence with random slice occupancy, answers and resets.
module snr_spad_fence_tb;
  import snr_pkg::*;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT CONNECTIONS
  logic         [SPAD_PORTS-1:0] idle;
  logic         [ NUM_UNITS-1:0] unit_rsp_valid;
  unit_rsp_t                     unit_rsp         [NUM_UNITS];
  logic         [ NUM_UNITS-1:0] cp_rsp_valid;
  unit_rsp_t                     cp_rsp           [NUM_UNITS];
  logic                          ctl_rsp_valid;
  dma_ctl_rsp_t                  ctl_rsp;
  logic                          cp_ctl_rsp_valid;
  dma_ctl_rsp_t                  cp_ctl_rsp;

  snr_spad_fence u_fence (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .spad_fence_idle        (idle),
      .unit_fence_rsp_valid   (unit_rsp_valid),
      .unit_fence_rsp         (unit_rsp),
      .fence_cp_rsp_valid     (cp_rsp_valid),
      .fence_cp_rsp           (cp_rsp),
      .dma_fence_ctl_rsp_valid(ctl_rsp_valid),
      .dma_fence_ctl_rsp      (ctl_rsp),
      .fence_cp_ctl_rsp_valid (cp_ctl_rsp_valid),
      .fence_cp_ctl_rsp       (cp_ctl_rsp)
  );

  // MODEL
  // Each unit answers through the fence of its own write slice, and the
  // control answer through the DMA write slice. An answer sent in cycle t
  // is held from t + 1 and leaves in the first cycle from then on in which
  // the slice is empty.
  localparam int unsigned SOURCES = NUM_UNITS + 1;
  localparam int unsigned CTL = NUM_UNITS;

  typedef logic [$bits(dma_ctl_rsp_t)-1:0] answer_t;

  // The store engine writes no line, so its answers wait for no slice.
  function automatic logic slice_idle(input int unsigned source);
    case (source)
      int'(UNIT_LD):   return idle[SPAD_PORT_DMA_W];
      int'(UNIT_GEMM): return idle[SPAD_PORT_ARR_W];
      int'(UNIT_VEC):  return idle[SPAD_PORT_VEC_W];
      int'(UNIT_OPT):  return idle[SPAD_PORT_OPT_W];
      int'(UNIT_ST):   return 1'b1;
      default:         return idle[SPAD_PORT_DMA_W];
    endcase
  endfunction

  // A DMA engine holds two ops, so two of its answers can be held at once.
  function automatic int unsigned capacity(input int unsigned source);
    return ((source == int'(UNIT_LD)) || (source == int'(UNIT_ST))) ? 2 : 1;
  endfunction

  answer_t held       [SOURCES] [$];
  longint  sent       [SOURCES];
  longint  passed_on  [SOURCES];
  longint  dropped    [SOURCES];
  longint  waits      [SOURCES];
  longint  doubles    [SOURCES];
  longint  errors = 0;
  longint  cycle = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endfunction

  // STIMULUS
  // Every slice runs through busy and empty stretches of random length.
  // The phase sets how often a slice is busy and how often units answer.
  int unsigned busy_left      [SPAD_PORTS];
  int unsigned busy_percent;
  int unsigned answer_percent;

  function automatic answer_t random_answer();
    answer_t value;
    for (int w = 0; w < ($bits(answer_t) + 31) / 32; w++) begin
      value = (value << 32) | answer_t'($urandom);
    end
    return value;
  endfunction

  task automatic drive_slices();
    for (int p = 0; p < SPAD_PORTS; p++) begin
      if (busy_left[p] != 0) begin
        busy_left[p]--;
      end else if ($urandom_range(99) < busy_percent) begin
        busy_left[p] = $urandom_range(($urandom_range(3) == 0) ? 40 : 4);
      end
      idle[p] = (busy_left[p] == 0);
    end
  endtask

  // A unit answers only while it has room, because it gets its next op
  // only after an earlier answer was passed on.
  task automatic drive_answers();
    unit_rsp_valid = '0;
    ctl_rsp_valid  = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      answer_t value;
      logic    send;
      value = random_answer();
      send  = rst_n && (held[s].size() < capacity(s)) && ($urandom_range(99) < answer_percent);
      if (s == CTL) begin
        ctl_rsp_valid = send;
        ctl_rsp       = dma_ctl_rsp_t'(value);
      end else begin
        unit_rsp_valid[s] = send;
        unit_rsp[s]       = unit_rsp_t'(value[$bits(unit_rsp_t)-1:0]);
      end
    end
  endtask

  // CHECK ONE CYCLE
  // Runs after the inputs of the cycle have settled and before its clock
  // edge, so the outputs seen are those the command processor takes.
  task automatic check_cycle();
    for (int s = 0; s < SOURCES; s++) begin
      logic    valid;
      answer_t value;
      logic    expect_valid;
      if (s == CTL) begin
        valid = cp_ctl_rsp_valid;
        value = answer_t'(cp_ctl_rsp);
      end else begin
        valid = cp_rsp_valid[s];
        value = answer_t'(cp_rsp[s]);
      end
      expect_valid = rst_n && (held[s].size() != 0) && slice_idle(s);

      if (valid && !slice_idle(s)) begin
        fail($sformatf("source %0d answered while its slice holds a write", s));
      end
      if (valid && (held[s].size() == 0)) begin
        fail($sformatf("source %0d answered with nothing held", s));
      end else if (valid != expect_valid) begin
        fail($sformatf("source %0d valid %0b, expected %0b", s, valid, expect_valid));
      end
      if (valid && (held[s].size() != 0)) begin
        if (value != held[s][0]) begin
          fail($sformatf("source %0d passed on %h, expected %h", s, value, held[s][0]));
        end
        void'(held[s].pop_front());
        passed_on[s]++;
      end else if (held[s].size() != 0) begin
        waits[s]++;
      end
      if (held[s].size() == 2) begin
        doubles[s]++;
      end
    end
  endtask

  // Answers taken at this edge are held from the next cycle.
  task automatic take_answers();
    if (!rst_n) begin
      return;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if ((s == CTL) ? ctl_rsp_valid : unit_rsp_valid[s]) begin
        held[s].push_back((s == CTL) ? answer_t'(ctl_rsp) : answer_t'(unit_rsp[s]));
        sent[s]++;
      end
    end
  endtask

  // Reset clears the fence, and a held answer is never presented.
  task automatic reset_model();
    for (int s = 0; s < SOURCES; s++) begin
      dropped[s] += longint'(held[s].size());
      held[s].delete();
    end
  endtask

  // MAIN
  int unsigned seed;
  longint      cycles;
  longint      resets = 0;
  int unsigned reset_left = 4;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));
    for (int s = 0; s < SOURCES; s++) begin
      sent[s]      = 0;
      passed_on[s] = 0;
      dropped[s]   = 0;
      waits[s]     = 0;
      doubles[s]   = 0;
    end
    for (int p = 0; p < SPAD_PORTS; p++) begin
      busy_left[p] = 0;
    end
    idle           = '1;
    unit_rsp_valid = '0;
    ctl_rsp_valid  = 1'b0;
    unit_rsp       = '{default: '0};
    ctl_rsp        = '0;
    busy_percent   = 30;
    answer_percent = 50;

    while (cycle < cycles + 200) begin
      @(negedge clk);

      // phases, then a drain with every slice empty
      if (cycle % 5000 == 0) begin
        busy_percent   = $urandom_range(100);
        answer_percent = $urandom_range(1, 100);
      end
      if (cycle >= cycles) begin
        busy_percent   = 0;
        answer_percent = 0;
        for (int p = 0; p < SPAD_PORTS; p++) busy_left[p] = 0;
      end

      // resets at random cycles, a few cycles long
      if (reset_left != 0) begin
        reset_left--;
        rst_n = (reset_left == 0);
        if (rst_n) begin
          resets++;
        end
      end else if ((cycle < cycles) && ($urandom_range(9999) == 0)) begin
        reset_left = $urandom_range(1, 4);
        rst_n = 1'b0;
        reset_model();
      end

      drive_slices();
      drive_answers();
      #0.5;
      check_cycle();
      take_answers();
      cycle++;
    end

    // every answer sent was passed on or dropped by a reset
    for (int s = 0; s < SOURCES; s++) begin
      if (held[s].size() != 0) begin
        fail($sformatf("source %0d still holds %0d answers after the drain", s, held[s].size()));
      end
      if (sent[s] != passed_on[s] + dropped[s]) begin
        fail($sformatf(
             "source %0d sent %0d, passed on %0d, dropped %0d", s, sent[s], passed_on[s], dropped[s]
             ));
      end
      if ((passed_on[s] == 0) || ((waits[s] == 0) && (s != int'(UNIT_ST)))) begin
        fail($sformatf(
             "source %0d passed on %0d answers and waited %0d cycles", s, passed_on[s], waits[s]));
      end
      if ((capacity(s) == 2) && (s != int'(UNIT_ST)) && (doubles[s] == 0)) begin
        fail($sformatf("source %0d never held two answers", s));
      end
      if ((s == int'(UNIT_ST)) && (waits[s] != 0)) begin
        fail($sformatf("store engine answers waited %0d cycles", waits[s]));
      end
      $display("source %0d: %0d answers sent, %0d passed on, %0d dropped by reset, %0d cycles held",
               s, sent[s], passed_on[s], dropped[s], waits[s]);
    end
    if (resets == 0) begin
      fail("no reset in mid-traffic");
    end

    if (errors == 0) begin
      $display("PASS fence seed %0d: %0d cycles, %0d resets", seed, cycle, resets);
      $finish;
    end else begin
      $display("FAIL fence seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule

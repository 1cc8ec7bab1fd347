// Directed tests of the command processor, included in snr_cp_tb.

typedef logic [LINE_BITS-1:0] prog_t[$];

function automatic logic [31:0] stat_reg(input stat_e which);
  return 32'(REG_STATS) + 32'(which) * 8;
endfunction

task automatic read_stat(input stat_e which, output longint unsigned value);
  logic [31:0] lo;
  logic [31:0] hi;
  axil_read(AXIL_AW'(stat_reg(which)), lo);
  axil_read(AXIL_AW'(stat_reg(which) + 4), hi);
  value = {hi, lo};
endtask

// Loads a program, walks it with the reference rules, posts it and
// checks the status word and the ops it sent.
task automatic run_job(input int unsigned cls, input prog_t ops, input string what,
                       input logic [31:0] want, input bit exact = 1, input logic [31:0] arg0 = 0,
                       input logic [31:0] arg1 = 0);
  longint unsigned addr;
  logic [31:0] st;
  int unsigned at = (cls == 0) ? TRAIN_PROG : INFER_PROG;
  load_program(at, ops);
  walk_program(cls, at, arg0, arg1, exp_win_base[cls], exp_win_limit[cls]);
  post_job(cls, desc_line(at, 1, 0, 0, arg0, arg1), addr);
  wait_status(cls, addr, st);
  check_status(what, st, want);
  if (mem_read(addr) [56*8+:32] !== want) fail($sformatf("%s: status word not in memory", what));
  check_issues(cls, what, !exact, want[3:0] != 4'(OUT_ERROR));
endtask

function automatic prog_t train_program();
  prog_t p;
  p.push_back(op_dma(8'h0, 0, 4, 20));
  p.push_back(op_unit(OPC_GEMM, 8'b10001, 1, 6, 40));
  p.push_back(op_unit(OPC_VEC, 8'b0010, 2, 3, 30));
  p.push_back(op_unit(OPC_OPT, 8'b0100, 3, 4, 20));
  p.push_back(op_dma(8'b1000, 4, 3, 10, 1, 8'h1, 5));
  p.push_back(op_plain(OPC_COMMIT));
  return p;
endfunction

function automatic prog_t infer_program(input int unsigned vec_units = 2,
                                        input int unsigned vec_cycles = 20);
  prog_t p;
  p.push_back(op_dma(8'h0, 100, 2, 16));
  p.push_back(op_unit(OPC_GEMM, 8'b10001, 101, 3, 30));
  p.push_back(op_unit(OPC_VEC, 8'b0010, 102, vec_units, vec_cycles));
  p.push_back(op_dma(8'b0100, 103, 2, 16, 1, 8'h1, 7));
  p.push_back(op_plain(OPC_END));
  return p;
endfunction

task automatic wait_state_bit(input int unsigned bit_index, input bit value,
                              input longint unsigned timeout = 200000);
  logic [31:0] d;
  longint unsigned limit = cycle + timeout;
  do begin
    axil_read(REG_STATE, d);
    if (cycle > limit) begin
      fail($sformatf("STATE bit %0d never became %0d", bit_index, value));
      return;
    end
  end while (d[bit_index] != value);
endtask

// REGISTERS
task automatic t_registers();
  logic [31:0] d;
  longint unsigned a;
  longint unsigned b;
  $display("TEST registers");
  reset_dut();
  expect_reg(REG_ID, 32'h534E_5231, "ID");
  expect_reg(REG_BUILD, {8'd0, 8'd15, 8'd16, 8'd32}, "BUILD");
  expect_reg(REG_VERSION, 32'h0000_0100, "VERSION");
  axil_read(12'h00C, d);
  if ((last_rresp != 2'b10) || (d != 0)) fail("read of 0x00C is not SLVERR with zero data");
  axil_read(12'h2D8, d);
  if (last_rresp != 2'b10) fail("read of 0x2D8 is not SLVERR");
  axil_read(12'h2F4, d);
  if (last_rresp != 2'b10) fail("read of 0x2F4 is not SLVERR");
  axil_write(12'h024, 32'h1, 4'hF, 0);
  if (last_bresp != 2'b10) fail("write of 0x024 is not SLVERR");
  axil_write(12'h2E4, 32'h1, 4'hF, 0);
  if (last_bresp != 2'b10) fail("write of 0x2E4 is not SLVERR");
  expect_reg(REG_TRAIN_CTX, 32'h0000_FFFF, "TRAIN_CTX after reset");
  expect_reg(REG_INFER_CTX, 32'h0000_FFFF, "INFER_CTX after reset");
  expect_reg(REG_TRAIN_LOOP, 32'h0, "TRAIN_LOOP after reset");
  expect_reg(REG_INFER_LATENCY_MAX, 32'h0, "INFER_LATENCY_MAX after reset");
  expect_reg(REG_STATS_FREEZE, 32'h0, "STATS_FREEZE after reset");
  axil_write(REG_ID, 32'h0);
  expect_reg(REG_ID, 32'h534E_5231, "ID after a write");

  axil_write(REG_CFG_LR, 32'h1122_3344);
  axil_write(REG_CFG_LR, 32'hAABB_CCDD, 4'b0101);
  expect_reg(REG_CFG_LR, 32'h11BB_33DD, "CFG_LR after a partial write");
  axil_write(REG_CFG_TWIN_BASE, 32'hFFFF_1234);
  expect_reg(REG_CFG_TWIN_BASE, 32'hFFFF_1234, "window registers hold 32 bits");
  axil_write(REG_IRQ_ENABLE, 32'hFF);
  expect_reg(REG_IRQ_ENABLE, 32'hF, "IRQ_ENABLE width");
  expect_reg(REG_ABORT, 32'h0, "ABORT reads zero");
  expect_reg(REG_TT_CMD, 32'h0, "TT_CMD reads zero");
  expect_reg(REG_STATE, 32'h0, "STATE idle");
  expect_reg(REG_ERR_INFO, 32'h0, "ERR_INFO after reset");
  expect_reg(REG_ACT_LR, 32'h0, "ACT_LR before any job");

  // ring registers
  setup_ring(0, TRAIN_RING | 40'h3F, 3);
  ring_base_tb[0] = TRAIN_RING;
  expect_reg(REG_TRAIN_RING + RING_BASE_LO, TRAIN_RING[31:0], "ring base low bits");
  expect_reg(REG_TRAIN_RING + RING_BASE_HI, 32'(TRAIN_RING[39:32]), "ring base high");
  expect_reg(REG_TRAIN_RING + RING_SIZE, 3, "ring size");
  axil_write(REG_TRAIN_RING + RING_SIZE, 13);
  expect_reg(REG_TRAIN_RING + RING_SIZE, 3, "ring size above 12 ignored");
  axil_write(REG_TRAIN_RING + RING_TAIL, 9);
  expect_reg(REG_TRAIN_RING + RING_TAIL, 0, "overfilling doorbell ignored");

  // tensor table programming
  axil_write(REG_TT_INDEX, 3);
  axil_write(REG_TT_BASE0_LO, 32'h0004_0000);
  axil_write(REG_TT_BASE0_HI, 32'h0);
  axil_write(REG_TT_SIZE, 32'h1000);
  axil_write(REG_TT_CMD, 2);
  do axil_read(REG_TT_STATUS, d); while (d[31]);
  if (d[1:0] != TT_PROG_OK) fail($sformatf("TT command answered %0d, expected ok", d[1:0]));
  axil_write(REG_TT_SIZE, 32'h0);
  axil_write(REG_TT_CMD, 2);
  do axil_read(REG_TT_STATUS, d); while (d[31]);
  if (d[1:0] != TT_PROG_BAD) fail($sformatf("TT command answered %0d, expected bad", d[1:0]));
  axil_write(REG_TT_BASE0_LO, TRAIN_RING[31:0]);
  axil_write(REG_TT_BASE0_HI, 32'(TRAIN_RING[39:32]));
  axil_write(REG_TT_SIZE, 32'h40);
  axil_write(REG_TT_CMD, 1);
  do axil_read(REG_TT_STATUS, d); while (d[31]);
  if (d[1:0] != TT_PROG_OVERLAP) fail("TT entry over a ring not refused");

  // loss and norm read live
  loss = 64'h0000_0001_FFFF_FFFF;
  expect_reg(REG_LOSS_LO, 32'hFFFF_FFFF, "LOSS_LO");
  loss = 64'h0000_0002_0000_0000;
  expect_reg(REG_LOSS_HI, 32'h2, "LOSS_HI live");
  norm = 64'h0000_0003_0000_0004;
  expect_reg(REG_NORM_LO, 32'h4, "NORM_LO");
  expect_reg(REG_NORM_HI, 32'h3, "NORM_HI");
  norm_sat = 1'b1;
  expect_reg(REG_STEP_FLAGS, 32'h5, "norm saturation marks the step invalid");
  norm_sat = 1'b0;
  table_status = 24'hABCDEF;
  expect_reg(REG_TABLE_STATUS, 32'h00AB_CDEF, "TABLE_STATUS");

  // statistics
  read_stat(STAT_CYCLES, a);
  read_stat(STAT_CYCLES, b);
  if (b <= a) fail("cycle counter does not advance");
  axil_write(REG_STATS_CLEAR, 0);
  read_stat(STAT_CYCLES, a);
  if (a > 20) fail($sformatf("cycle counter %0d after a clear", a));
  expect_reg(AXIL_AW'(stat_reg(STAT_TILES) + 4), 32'h0, "statistics HI before its LO read");
  axil_write(REG_STATS_FREEZE, 32'h3);
  expect_reg(REG_STATS_FREEZE, 32'h1, "STATS_FREEZE width");
  read_stat(STAT_CYCLES, a);
  wait_cycles(10);
  read_stat(STAT_CYCLES, b);
  if (b != a) fail($sformatf("cycle counter moved from %0d to %0d while frozen", a, b));
  axil_write(REG_STATS_CLEAR, 0);
  read_stat(STAT_CYCLES, a);
  if (a != 0) fail($sformatf("cycle counter %0d after a clear while frozen", a));
  axil_write(REG_STATS_FREEZE, 32'h0);
  read_stat(STAT_CYCLES, b);
  if (b == 0) fail("cycle counter does not resume after the freeze");

  // a TT_CMD write without byte 0 is a kind 0 command
  axil_write(REG_TT_CMD, 32'h2, 4'b0010);
  do axil_read(REG_TT_STATUS, d); while (d[31]);
  if (d[1:0] != TT_PROG_OK) fail("kind 0 command refused");
  if (tt_prog.kind != TT_KIND_INVALID) fail("TT_CMD without byte 0 sent another kind than 0");
endtask

// TRAINING JOB TO COMMIT, THEN A DISCARDED STEP
task automatic t_train_commit();
  prog_t p;
  longint unsigned value;
  longint unsigned stored;
  $display("TEST training commit and discard");
  reset_dut();
  standard_setup();
  run_job(0, train_program(), "training commit", ST_COMMITTED);
  wait_cycles(4);
  if (tt_committed[5] !== 1'b1) fail("entry 5 not committed");
  if (tt_dirty != '0) fail("dirty bits left after commit");
  expect_reg(REG_TRAIN_RING + RING_HEAD, 1, "training head after one job");
  expect_reg(REG_IRQ_STATUS, 32'h2, "committed interrupt");
  if (!irq) fail("irq low with a cause enabled");
  axil_write(REG_IRQ_STATUS, 32'h2);
  expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after write-one-to-clear");
  if (irq) fail("irq high after clear");
  expect_reg(REG_ACT_LR, 32'h200, "ACT_LR");
  expect_reg(REG_ACT_MU, 32'hE666, "ACT_MU");
  expect_reg(REG_ACT_TWIN_LIMIT, TWIN_LIMIT, "ACT_TWIN_LIMIT");
  if (opt_lr !== 32'h200 || opt_mu !== 32'hE666 || opt_scale !== 32'h1_0000) begin
    fail("optimizer configuration outputs");
  end
  if (train_start_count != 1) fail("cp_unit_train_start count");
  read_stat(STAT_COMMITS, value);
  if (value != 1) fail($sformatf("commit counter %0d", value));
  read_stat(STAT_TILES, value);
  if (value != 6) fail($sformatf("tile counter %0d, expected 6", value));
  read_stat(STAT_BYTES_LOADED, value);
  read_stat(STAT_BYTES_STORED, stored);
  if (value + stored != 7 * 16) fail($sformatf("DMA byte counters %0d and %0d", value, stored));

  // A shadow write during a job waits for the next job.
  p.push_back(op_unit(OPC_VEC, 8'h0, 0, 2, 20, 8'(1 << OP_FLAG_GRAD), 0, 8'(1 << BEH_SAT)));
  p.push_back(op_dma(8'b0100, 1, 2, 10, 1, 8'h1, 6));
  p.push_back(op_plain(OPC_COMMIT));
  axil_write(REG_CFG_LR, 32'h300);
  run_job(0, p, "saturated gradient", {NO_INDEX, 8'h00, 4'h1, 4'(OUT_DISCARDED)});
  expect_reg(REG_ACT_LR, 32'h300, "ACT_LR copied at the next job");
  wait_cycles(4);
  if (tt_committed[6] !== 1'b0 || tt_committed[5] !== 1'b1)
    fail("discarded step changed committed bits");
  if (tt_dirty != '0) fail("dirty bits left after discard");
  expect_reg(REG_IRQ_STATUS, 32'h4, "uncommitted interrupt");
  read_stat(STAT_DISCARDS, value);
  if (value != 1) fail($sformatf("discard counter %0d", value));

  // saturation without GRAD, an END job, and the loss flag
  p.delete();
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 2, 20, 8'h0, 0, 8'(1 << BEH_SAT)));
  p.push_back(op_plain(OPC_COMMIT));
  loss_sat = 1'b1;
  run_job(0, p, "saturation without GRAD", {NO_INDEX, 8'h00, 4'h8, 4'(OUT_COMMITTED)});
  loss_sat = 1'b0;
  p.delete();
  p.push_back(op_unit(OPC_OPT, 8'h0, 0, 2, 20, 8'h0, 0, 8'(1 << BEH_SAT)));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(0, p, "optimizer saturation", {NO_INDEX, 8'h00, 4'h1, 4'(OUT_DISCARDED)});
  p.delete();
  p.push_back(op_dma(8'h0, 0, 2, 10, 1, 8'h1, 8));
  p.push_back(op_plain(OPC_END));
  run_job(0, p, "training END", ST_DONE);
  wait_cycles(4);
  if (tt_committed[8] !== 1'b0 || tt_dirty[8] !== 1'b0) fail("END did not discard");
  p.delete();
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 1, 400));
  p.push_back(op_plain(OPC_COMMIT));
  fork
    run_job(0, p, "norm saturation", {NO_INDEX, 8'h00, 4'h1, 4'(OUT_DISCARDED)});
    begin
      wait_cycles(150);
      norm_sat = 1'b1;
    end
  join
  norm_sat = 1'b0;
endtask

// INFERENCE WITH LOOPS AND ARGUMENT REGISTERS
task automatic t_infer_loop();
  prog_t p;
  $display("TEST inference loops and arguments");
  reset_dut();
  standard_setup();
  p.push_back(op_dma(8'h0, 0, 1, 4, 0, 8'h2, 0, 0, 64'h1000));
  p.push_back(op_dma(8'h0, 1, 1, 4, 0, 8'h2, 0, 1, 64'h8000));
  p.push_back(op_loop(0, 0, 3, 32'sh40, -32'sh10));
  p.push_back(op_unit(OPC_GEMM, 8'b10001, 3, 1, 10));
  p.push_back(op_loop(1, 0, 2, 32'sh100, 0));
  p.push_back(op_dma(8'b0010, 5, 1, 4, 0, 8'h3, 4, 1, 64'h0));
  p.push_back(op_plain(OPC_END));
  run_job(1, p, "inference loops", ST_DONE, 1, 32'h10, 32'hFFFF_FFF0);
  if (pin_cycles.size() != 1) fail("inference start did not pin once");
  expect_reg(REG_IRQ_STATUS, 32'h1, "inference done interrupt");
  expect_reg(REG_INFER_RING + RING_HEAD, 1, "inference head");
endtask

// PREEMPTION AT WORK-UNIT BOUNDARIES
task automatic t_preempt();
  prog_t tp;
  prog_t ip;
  logic [LINE_BITS-1:0] idesc;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  longint unsigned value;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  $display("TEST preemption and resume");
  reset_dut();
  standard_setup();
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 0, 30, 200));
  tp.push_back(op_dma(8'h0, 1, 40, 30));
  tp.push_back(op_unit(OPC_VEC, 8'b10011, 2, 10, 50));
  tp.push_back(op_unit(OPC_OPT, 8'b0100, 3, 8, 40));
  tp.push_back(op_dma(8'b1000, 4, 6, 20, 1, 8'h1, 2));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  exp_train = exp_issues;
  exp_train_wu = exp_wu_total;
  ip = infer_program(4, 60);
  load_program(INFER_PROG, ip);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  for (int round = 0; round < 3; round++) begin
    wait_cycles(1200);
    walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
    post_job(1, desc_line(INFER_PROG), iaddr);
    wait_state_bit(STATE_TRAIN_PREEMPTED, 1);
    wait_status(1, iaddr, st);
    check_status("inference during training", st, ST_DONE);
    check_issues(1, "inference during training");
  end
  wait_status(0, taddr, st);
  check_status("preempted training", st, ST_COMMITTED);
  exp_issues   = exp_train;
  exp_wu_total = exp_train_wu;
  check_issues(0, "preempted training");
  if (stops == 0 || reissues == 0) fail("no op was stopped and sent again");
  read_stat(STAT_PREEMPT, value);
  if (value != 3) fail($sformatf("preemption counter %0d, expected 3", value));
  $display("  %0d stops, %0d reissues", stops, reissues);
endtask

// PER-CLASS SCOREBOARDS
// A training DMA op is stopped while the inference GEMM waits on the DMA
// bit. With one shared scoreboard this deadlocks.
task automatic t_scoreboard();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  $display("TEST per-class scoreboards");
  reset_dut();
  standard_setup();
  stop_early_pct = 0;
  tp.push_back(op_dma(8'h0, 0, 60, 30));
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 1, 20, 100));
  tp.push_back(op_unit(OPC_VEC, 8'b10011, 2, 2, 10));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  exp_train = exp_issues;
  exp_train_wu = exp_wu_total;
  ip.push_back(op_dma(8'h0, 10, 2, 10));
  ip.push_back(op_unit(OPC_GEMM, 8'b10001, 11, 2, 30));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(400);
  if (!((unit_busy[UNIT_LD] || unit_busy[UNIT_ST]) && unit_busy[UNIT_GEMM]))
    fail("training DMA and GEMM not both running");
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_status(1, iaddr, st, 20000);
  check_status("inference GEMM waiting on DMA", st, ST_DONE);
  check_issues(1, "inference GEMM waiting on DMA");
  wait_status(0, taddr, st);
  check_status("training after the inference job", st, ST_COMMITTED);
  exp_issues   = exp_train;
  exp_wu_total = exp_train_wu;
  check_issues(0, "training after the inference job");
endtask

// FIRST INFERENCE DMA WITHIN 5,000 CYCLES
task automatic latency_case(input string what, input prog_t tp, input int unsigned delay,
                            input bit at_commit);
  longint unsigned taddr;
  longint unsigned iaddr;
  longint unsigned bell;
  longint unsigned latency;
  logic [31:0] st;
  prog_t ip;
  reset_dut();
  standard_setup();
  ctl_lat_min = 100;
  ctl_lat_max = 200;
  b_lat_min = 150;
  b_lat_max = 300;
  unit_ready_pct = 100;
  stop_early_pct = 0;
  if (at_commit) begin
    dma_early_done = 1'b1;
    b_lat_min = 2500;
    b_lat_max = 2500;
  end
  ip.push_back(op_dma(8'h0, 0, 4, 32));
  ip.push_back(op_unit(OPC_GEMM, 8'b10001, 1, 1, 200));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  load_program(TRAIN_PROG, tp);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  if (at_commit) begin
    while (commit_seen_cycle == 0) @(negedge clk);
  end else begin
    wait_cycles(delay);
  end
  first_infer_dma_cycle = 0;
  post_job(1, desc_line(INFER_PROG), iaddr);
  bell = bvalid_rise_cycle - 1;
  wait_status(1, iaddr, st);
  check_status(what, st, ST_DONE);
  latency = first_infer_dma_cycle - bell;
  $display("  %s: first inference DMA %0d cycles after the doorbell", what, latency);
  if (first_infer_dma_cycle == 0 || latency >= 5000)
    fail($sformatf("%s: latency %0d", what, latency));
  // The measurement starts in the cycle in which BVALID of the tail write rises.
  expect_reg(REG_INFER_LATENCY_MAX, 32'(latency - 1), {what, ": INFER_LATENCY_MAX"});
  if (at_commit && !(pin_cycle > flip_cycle)) fail("inference pinned before the commit flip");
  wait_status(0, taddr, st);
  check_status({what, " training"}, st, ST_COMMITTED);
endtask

task automatic t_latency();
  prog_t tp;
  $display("TEST inference latency under training");
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 0, 4, 4096));
  tp.push_back(op_dma(8'h0, 1, 64, 32));
  tp.push_back(op_plain(OPC_COMMIT));
  latency_case("GEMM with K = 4096 in flight", tp, 6000, 0);
  tp.delete();
  tp.push_back(op_dma(8'h0, 0, 200, 16, 1, 8'h1, 3));
  tp.push_back(op_plain(OPC_COMMIT));
  latency_case("shadow write-back", tp, 1500, 0);
  tp.delete();
  tp.push_back(op_dma(8'h0, 0, 4, 16, 1, 8'h1, 3));
  tp.push_back(op_plain(OPC_COMMIT));
  latency_case("commit drain", tp, 0, 1);
endtask

// ABORT AROUND THE FLIP CYCLE
task automatic abort_setup();
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  spad_ready_pct = 100;
  ctl_ready_pct = 100;
  ctl_lat_min = 20;
  ctl_lat_max = 20;
  b_lat_min = 10;
  b_lat_max = 10;
  stop_early_pct = 0;
endtask

task automatic t_abort_flip();
  prog_t p;
  longint unsigned addr;
  longint unsigned bell;
  longint unsigned flip_offset;
  logic [31:0] st;
  logic [31:0] late_state;
  bit seen_before = 0;
  bit seen_in = 0;
  $display("TEST abort on each side of the flip cycle");
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 1, 40));
  p.push_back(op_dma(8'b0010, 1, 1, 8, 1, 8'h1, 9));
  p.push_back(op_plain(OPC_COMMIT));

  abort_setup();
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  bell = bvalid_rise_cycle;
  wait_status(0, addr, st);
  check_status("abort calibration", st, ST_COMMITTED);
  flip_offset = flip_cycle - bell;

  for (int d = -14; d <= 3; d++) begin
    longint unsigned write_cycle;
    bit aborted;
    abort_setup();
    load_program(TRAIN_PROG, p);
    post_job(0, desc_line(TRAIN_PROG), addr);
    bell = bvalid_rise_cycle;
    while (longint'(cycle) < longint'(bell + flip_offset) + longint'(d) - 2) @(negedge clk);
    axil_write(REG_ABORT, 1);
    write_cycle = bvalid_rise_cycle - 1;
    axil_read(REG_STATE, late_state);
    wait_status(0, addr, st);
    aborted = (write_cycle < flip_cycle);
    if (!aborted && late_state[STATE_ABORT_PENDING])
      fail("abort in or after the flip cycle shown as pending");
    check_status(
        $sformatf(
        "abort written %0d cycles from the flip", longint'(write_cycle) - longint'(flip_cycle)), st,
        aborted ? ST_ABORTED : ST_COMMITTED);
    wait_cycles(2);
    if (tt_committed[9] !== !aborted) fail("committed bit disagrees with the outcome");
    if (aborted && (write_cycle + 1 == flip_cycle)) seen_before = 1;
    if (!aborted && (write_cycle == flip_cycle)) seen_in = 1;
  end
  if (!seen_before) fail("no abort written in the cycle before the flip");
  if (!seen_in) fail("no abort written in the flip cycle");

  // abort during a long drain
  abort_setup();
  dma_early_done = 1'b1;
  b_lat_min = 200;
  b_lat_max = 200;
  p.delete();
  p.push_back(op_dma(8'h0, 0, 2, 8, 1, 8'h1, 9));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  wait_state_bit(STATE_COMMIT, 1);
  axil_write(REG_ABORT, 1);
  expect_reg(REG_STATE, 32'h19, "STATE during an aborted commit drain");
  wait_status(0, addr, st);
  check_status("abort during the commit drain", st, ST_ABORTED);
  wait_cycles(2);
  if (tt_committed[9] !== 1'b0 || tt_dirty != '0) fail("aborted drain changed the table");
  if (wr_pending[UNIT_ST][0]) fail("training writes still pending after the job ended");
  expect_reg(REG_STATE, 32'h0, "STATE after the abort");
  expect_reg(REG_IRQ_STATUS, 32'h4, "aborted interrupt");
  axil_write(REG_ABORT, 1);
  expect_reg(REG_STATE, 32'h0, "abort with no job ignored");

  // A write error that arrives during the drain ends the job in error at
  // the COMMIT index, unless an abort came first.
  p.delete();
  p.push_back(op_dma(8'h0, 0, 1, 8, 1, 8'h1, 9, 0, 0, 8'(1 << BEH_WR_ERR), 0));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  wait_status(0, addr, st);
  check_status("write error during the drain", st, st_error(ERR_WR_RESP, 1, 4'h2));
  post_job(0, desc_line(TRAIN_PROG), addr);
  wait_state_bit(STATE_COMMIT, 1);
  axil_write(REG_ABORT, 1);
  wait_status(0, addr, st);
  check_status("abort before a write error in the drain", st, {
               NO_INDEX, 8'h00, 4'h2, 4'(OUT_ABORTED)});
  wait_cycles(2);
  if (tt_committed[9] !== 1'b0) fail("step with a write error committed");

  // an op error after the abort leaves the job aborted
  abort_setup();
  p.delete();
  p.push_back(op_unit(OPC_VEC, 8'h0, 0, 4, 200, 0, 0, 8'(1 << BEH_ERROR), 0, ERR_NO_TABLE));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  while (!unit_busy[UNIT_VEC]) @(negedge clk);
  axil_write(REG_ABORT, 1);
  wait_status(0, addr, st);
  check_status("op error after an abort", st, ST_ABORTED);

  // an abort after an op error leaves the job in error
  p.delete();
  p.push_back(op_unit(OPC_VEC, 8'h0, 0, 1, 10, 0, 0, 8'(1 << BEH_ERROR), 0, ERR_NO_TABLE));
  p.push_back(op_unit(OPC_GEMM, 8'h0, 1, 4, 200));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  while (!rsp_valid[UNIT_VEC]) @(negedge clk);
  axil_write(REG_ABORT, 1);
  wait_status(0, addr, st);
  check_status("abort after an op error", st, st_error(ERR_NO_TABLE, 0));
  issue_log_train.delete();
endtask

// ABORT OF A PREEMPTED JOB AND JUST AFTER RESUME
task automatic t_abort_preempted();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  int unsigned r0;
  int unsigned s0;
  $display("TEST abort of a preempted training job");
  reset_dut();
  standard_setup();
  stop_early_pct = 0;
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 0, 20, 300));
  tp.push_back(op_dma(8'b0010, 1, 2, 10, 1, 8'h1, 4));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  ip.push_back(op_unit(OPC_VEC, 8'h0, 0, 10, 200));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(1000);
  post_job(1, desc_line(INFER_PROG), iaddr);
  while (stopped_ops[0][UNIT_GEMM] == 0) @(negedge clk);
  r0 = reissues;
  axil_write(REG_ABORT, 1);
  wait_status(0, taddr, st);
  check_status("abort while preempted", st, ST_ABORTED);
  if (!unit_busy[UNIT_VEC]) fail("training did not end while the inference job ran");
  wait_status(1, iaddr, st);
  check_status("inference beside the abort", st, ST_DONE);
  wait_cycles(50);
  if (reissues != r0) fail("aborted training op was sent again");
  if (tt_committed[4] !== 1'b0) fail("aborted step committed");

  // abort just after the resume
  issue_log_train.delete();
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(1000);
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_status(1, iaddr, st);
  check_status("short inference", st, ST_DONE);
  r0 = reissues;
  while (reissues == r0) @(negedge clk);
  s0 = stops;
  wait_cycles(20);
  axil_write(REG_ABORT, 1);
  wait_status(0, taddr, st);
  check_status("abort after resume", st, ST_ABORTED);
  if (stops == s0) fail("resumed op not stopped by the abort");
endtask

// ERRORS OF EACH CLASS
task automatic t_errors();
  prog_t p;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  int unsigned pins;
  $display("TEST errors");
  reset_dut();
  standard_setup();

  // training unit error
  p.push_back(op_dma(8'h0, 0, 2, 10));
  p.push_back(op_unit(OPC_GEMM, 8'b10001, 1, 5, 20, 0, 0, 8'(1 << BEH_ERROR), 2, ERR_BOUNDS));
  p.push_back(op_dma(8'b0010, 2, 2, 10, 1, 8'h1, 11));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(0, p, "training unit error", st_error(ERR_BOUNDS, 1), 0);
  expect_reg(REG_ERR_INFO, 32'h0001_0004, "ERR_INFO of a training error");
  expect_reg(REG_IRQ_STATUS, 32'h8, "error interrupt");
  if (tt_committed[11] !== 1'b0) fail("failed step committed");
  axil_write(REG_ERR_INFO, 0);
  expect_reg(REG_ERR_INFO, 32'h0, "ERR_INFO after a write");
  axil_write(REG_IRQ_STATUS, 32'hF);

  // inference unit error while training is preempted; training commits
  p.delete();
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 12, 200));
  p.push_back(op_dma(8'b0010, 1, 2, 10, 1, 8'h1, 12));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  exp_train = exp_issues;
  exp_train_wu = exp_wu_total;
  ip.push_back(op_dma(8'h0, 0, 2, 10));
  ip.push_back(op_unit(OPC_GEMM, 8'b10001, 1, 2, 20));
  ip.push_back(op_unit(OPC_VEC, 8'b0010, 2, 4, 20, 0, 0, 8'(1 << BEH_ERROR), 1, ERR_NO_TABLE));
  ip.push_back(op_plain(OPC_END));
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(600);
  run_job(1, ip, "inference unit error", st_error(ERR_NO_TABLE, 2), 0);
  expect_reg(REG_ERR_INFO, 32'h0002_0109, "ERR_INFO of an inference error");
  wait_status(0, taddr, st);
  check_status("training beside an inference error", st, ST_COMMITTED);
  exp_issues   = exp_train;
  exp_wu_total = exp_train_wu;
  check_issues(0, "training beside an inference error");

  // decode errors
  p.delete();
  p.push_back(op_dma(8'h0, 0, 1, 10));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(1, p, "COMMIT in inference", st_error(ERR_CLASS, 1));
  p.delete();
  p.push_back(op_unit(OPC_OPT, 8'h0, 0, 1, 10));
  run_job(1, p, "optimizer in inference", st_error(ERR_CLASS, 0));
  p.delete();
  p.push_back(op_unit(OPC_VEC, 8'h0, 0, 1, 10, 0, VEC_MSE));
  run_job(1, p, "MSE in inference", st_error(ERR_CLASS, 0));
  p.delete();
  p.push_back(op_dma(8'h0, 0, 1, 10));
  p.push_back(op_unit(OPC_GEMM, 8'h0, 1, 1, 10));
  p.push_back(op_plain(8'h55));
  run_job(0, p, "unknown opcode", st_error(ERR_BAD_OP, 2));
  p.delete();
  p.push_back(op_unit(OPC_VEC, 8'h0, 0, 1, 10));
  p.push_back(op_loop(0, 0, 0));
  run_job(0, p, "LOOP count 0", st_error(ERR_BAD_OP, 1));
  p.delete();
  p.push_back(op_dma(8'h0, 0, 1, 10, 0, 8'h2, 0, 9));
  run_job(1, p, "argument register 9", st_error(ERR_BAD_OP, 0));

  // program running off the end of its window
  p.delete();
  for (int i = 0; i < 8; i++) p.push_back(op_unit(OPC_VEC, 8'h0, i, 1, 5));
  load_program(TWIN_LIMIT - 8, p);
  walk_program(0, TWIN_LIMIT - 8, 0, 0, TWIN_BASE, TWIN_LIMIT);
  if (exp_end != END_ERROR || exp_err != ERR_WINDOW) fail("reference walk missed the window");
  post_job(0, desc_line(TWIN_LIMIT - 8), taddr);
  wait_status(0, taddr, st);
  check_status("op line outside the window", st, st_error(ERR_WINDOW, 8));
  check_issues(0, "op line outside the window", 0, 0);

  // DMA status errors
  p.delete();
  p.push_back(op_dma(8'h0, 0, 3, 10, 1, 8'h1, 13, 0, 0, 8'(1 << BEH_WR_ERR), 1));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(0, p, "late training write error", st_error(ERR_WR_RESP, 1, 4'h2));
  if (tt_committed[13] !== 1'b0) fail("step with a write error committed");
  p.delete();
  p.push_back(op_dma(8'h0, 0, 3, 10, 1, 8'h1, 14, 0, 0, 8'(1 << BEH_WR_ERR), 2));
  p.push_back(op_plain(OPC_END));
  run_job(1, p, "late inference write error", st_error(ERR_WR_RESP, 1, 4'h2));
  p.delete();
  p.push_back(op_dma(8'h0, 0, 3, 10, 0, 8'h0, 0, 0, 0, 8'(1 << BEH_RD_ERR), 1));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(0, p, "training read error", st_error(ERR_RD_RESP, 0, 4'h4));
  expect_reg(REG_STEP_FLAGS, 32'h30, "training read error and earlier inference write error flags");
  p.delete();
  p.push_back(op_dma(8'h0, 0, 1, 10));
  p.push_back(op_plain(OPC_END));
  run_job(1, p, "inference after errors", ST_DONE);

  // windows reach the units clamped to the scratchpad
  axil_write(REG_CFG_TWIN_LIMIT, 32'h0001_0000);
  exp_win_limit[0] = SPAD_BYTES / 64;
  p.delete();
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 1, 10));
  p.push_back(op_plain(OPC_COMMIT));
  run_job(0, p, "training window past the scratchpad", ST_COMMITTED);
  expect_reg(REG_ACT_TWIN_LIMIT, 32'h0001_0000, "ACT_TWIN_LIMIT keeps 32 bits");
  axil_write(REG_CFG_TWIN_LIMIT, TWIN_LIMIT);
  exp_win_limit[0] = TWIN_LIMIT;

  // descriptor fetch and status write failures
  pins = pin_cycles.size();
  ctl_fail_addr.push_back(slot_addr(1, ring_tail_tb[1]));
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_cycles(400);
  expect_reg(REG_INFER_RING + RING_HEAD, ring_tail_tb[1], "head after a failed descriptor");
  expect_reg(REG_ERR_INFO, 32'hFFFF_010D, "ERR_INFO of a failed descriptor");
  if (mem_read(iaddr) [56*8+:32] !== 32'hDEAD_BEEF) fail("status written to a failed descriptor");
  if (pin_cycles.size() != pins) fail("a failed descriptor fetch pinned the table");
  expect_reg(REG_STEP_FLAGS, 32'h60, "inference flags after a failed fetch and status write");
  ctl_fail_addr.delete();
  status_log.delete();
  ring_head_tb[1] = ring_tail_tb[1];
  ctl_fail_status = 1'b1;
  axil_write(REG_IRQ_STATUS, 32'hF);
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_status(1, iaddr, st);
  check_status("status write failure", st, ST_DONE);
  check_issues(1, "status write failure");
  wait_cycles(4);
  expect_reg(REG_ERR_INFO, 32'hFFFF_010D, "ERR_INFO of a failed status write");
  expect_reg(REG_IRQ_STATUS, 32'h9, "interrupts of a failed status write");
  ctl_fail_status = 1'b0;
endtask

// PRELOAD
task automatic t_preload();
  prog_t p;
  longint unsigned addr;
  logic [31:0] st;
  $display("TEST program preload");
  reset_dut();
  standard_setup();
  p.push_back(op_dma(8'h0, 0, 2, 10));
  p.push_back(op_unit(OPC_GEMM, 8'b10001, 1, 2, 10));
  p.push_back(op_plain(OPC_COMMIT));
  foreach (p[i]) mem_lines[(64'h4000_0000>>6)+i] = p[i];
  post_job(0, desc_line(300, 1, 3, 64'h4000_0000), addr);
  wait_status(0, addr, st);
  check_status("preloaded program", st, ST_COMMITTED);
  walk_program(0, 300, 0, 0, TWIN_BASE, TWIN_LIMIT);
  check_issues(0, "preloaded program");
  post_job(0, desc_line(TWIN_LIMIT - 10, 1, 20, 64'h4000_0000), addr);
  wait_status(0, addr, st);
  check_status("preload past the window", st, st_error(ERR_PRELOAD, NO_INDEX));
  if (spad_lines.exists(TWIN_LIMIT - 10)) fail("preload outside the window wrote the scratchpad");
  ctl_fail_addr.push_back(64'h4000_0000);
  post_job(0, desc_line(400, 1, 3, 64'h4000_0000), addr);
  wait_status(0, addr, st);
  check_status("preload read error", st, st_error(ERR_RD_RESP, NO_INDEX, 4'h4));
  ctl_fail_addr.delete();
  issue_log_train.delete();
endtask

// RULES WHILE A JOB IS ACTIVE
task automatic t_busy_rules();
  prog_t p;
  longint unsigned addr;
  logic [31:0] st;
  logic [31:0] d;
  $display("TEST register rules while a job runs");
  reset_dut();
  standard_setup();
  p.push_back(op_unit(OPC_GEMM, 8'h0, 0, 4, 200));
  p.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, p);
  post_job(0, desc_line(TRAIN_PROG), addr);
  wait_state_bit(STATE_TRAIN_ACTIVE, 1);
  axil_write(REG_TT_INDEX, 1);
  axil_write(REG_TT_BASE0_LO, 32'h0010_0000);
  axil_write(REG_TT_SIZE, 32'h100);
  axil_write(REG_TT_CMD, 1);
  expect_reg(REG_TT_STATUS, TT_PROG_BUSY, "TT command while a job runs");
  axil_write(REG_TRAIN_RING + RING_BASE_LO, 32'h0000_8000);
  expect_reg(REG_TRAIN_RING + RING_BASE_LO, TRAIN_RING[31:0], "ring base change while busy");
  axil_write(REG_INFER_RING + RING_SIZE, 1);
  expect_reg(REG_INFER_RING + RING_SIZE, 1, "idle ring accepts a new size");
  ring_size_tb[1] = 1;
  wait_status(0, addr, st);
  check_status("job beside busy rules", st, ST_COMMITTED);
  issue_log_train.delete();
  wait_cycles(5);
  axil_write(REG_TT_CMD, 1);
  do axil_read(REG_TT_STATUS, d); while (d[31]);
  if (d[1:0] != TT_PROG_OK) fail("TT command after the job");
endtask

// RING WRAP WHILE TRAINING IS PREEMPTED
task automatic t_ring_wrap();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr[3];
  longint unsigned iaddr[5];
  logic [31:0] st;
  $display("TEST ring wrap while training is preempted");
  reset_dut();
  standard_setup();
  setup_ring(0, TRAIN_RING, 1);
  setup_ring(1, INFER_RING, 1);
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 0, 40, 100));
  tp.push_back(op_dma(8'b0010, 1, 2, 10, 1, 8'h1, 20));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  ip.push_back(op_dma(8'h0, 0, 1, 10));
  ip.push_back(op_unit(OPC_VEC, 8'b10001, 1, 2, 200));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  post_job(0, desc_line(TRAIN_PROG), taddr[0]);
  wait_cycles(300);
  post_job(0, desc_line(TRAIN_PROG), taddr[1]);
  axil_write(REG_TRAIN_RING + RING_TAIL, 3);
  expect_reg(REG_TRAIN_RING + RING_TAIL, 2, "doorbell past a full ring ignored");
  for (int j = 0; j < 5; j += 2) begin
    post_job(1, desc_line(INFER_PROG), iaddr[j]);
    if (j + 1 < 5) post_job(1, desc_line(INFER_PROG), iaddr[j+1]);
    wait_state_bit(STATE_TRAIN_PREEMPTED, 1);
    for (int k = j; k < j + 2 && k < 5; k++) begin
      wait_status(1, iaddr[k], st);
      check_status($sformatf("inference job %0d", k), st, ST_DONE);
    end
  end
  wait_status(0, taddr[0], st);
  check_status("training job 0", st, ST_COMMITTED);
  post_job(0, desc_line(TRAIN_PROG), taddr[2]);
  wait_status(0, taddr[1], st);
  check_status("training job 1", st, ST_COMMITTED);
  wait_status(0, taddr[2], st);
  check_status("training job 2 after the wrap", st, ST_COMMITTED);
  expect_reg(REG_INFER_RING + RING_HEAD, 1, "inference head after a wrap");
  expect_reg(REG_TRAIN_RING + RING_HEAD, 3, "training head after a wrap");
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  if (issue_log_infer.size() != 5 * exp_issues.size()) fail("inference ops across the wrap");
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  if (issue_log_train.size() != 3 * exp_issues.size()) fail("training ops across the wrap");
  issue_log_infer.delete();
  issue_log_train.delete();
endtask

// RESET IN MID-JOB AND AN ACCESS IN THE FIRST CYCLE AFTER IT
task automatic t_reset();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  logic [31:0] d;
  $display("TEST reset in mid-job");
  reset_dut();
  standard_setup();
  tp.push_back(op_unit(OPC_GEMM, 8'h0, 0, 40, 100));
  tp.push_back(op_dma(8'h0, 1, 40, 20, 1, 8'h1, 21));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  ip.push_back(op_unit(OPC_VEC, 8'h0, 0, 10, 200));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(500);
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_state_bit(STATE_INFER_ACTIVE, 1);
  wait_cycles(37);

  // asynchronous assertion between edges
  @(posedge clk);
  #0.3;
  rst_n = 1'b0;
  clear_tracking();
  repeat (3) @(negedge clk);
  mem_lines[0] = desc_line(10, 1);
  host_manual  = 1'b1;
  fork
    begin
      rst_n = 1'b1;
      s_axil_arvalid = 1'b1;
      s_axil_araddr = REG_ID;
      s_axil_rready = 1'b1;
      while (!s_axil_arready) @(negedge clk);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      while (!s_axil_rvalid) @(negedge clk);
      if (s_axil_rdata != 32'h534E_5231) fail("first-cycle read after reset");
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
    begin
      #0;
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = REG_INFER_RING + RING_TAIL;
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h1;
      s_axil_wstrb   = 4'hF;
      s_axil_bready  = 1'b1;
      while (!s_axil_awready) @(negedge clk);
      @(negedge clk);
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      while (!s_axil_bvalid) @(negedge clk);
      if (s_axil_bresp != 2'b00) fail("first-cycle doorbell after reset");
      @(negedge clk);
      s_axil_bready = 1'b0;
    end
  join
  host_manual = 1'b0;
  ring_base_tb[1] = 0;
  ring_size_tb[1] = 0;
  ring_tail_tb[1] = 1;
  ring_head_tb[1] = 0;
  exp_win_base[1] = 0;
  exp_win_limit[1] = 0;
  wait_status(1, 56, st);
  check_status("doorbell in the first cycle after reset", st, st_error(ERR_WINDOW, 0));
  expect_reg(REG_INFER_RING + RING_HEAD, 1, "head after the first-cycle job");
  expect_reg(REG_TRAIN_RING + RING_TAIL, 0, "training tail after reset");
  expect_reg(REG_TRAIN_RING + RING_BASE_LO, 0, "training base after reset");
  expect_reg(REG_CFG_LR, 0, "CFG_LR after reset");
  expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  expect_reg(REG_IRQ_STATUS, 32'h9, "only the new job causes after reset");
  expect_reg(REG_STATE, 0, "STATE after reset");
  if (irq) fail("irq with every cause disabled");
  if (tt_committed != '0) fail("table not reset");

  clear_tracking();
  standard_setup();
  run_job(0, train_program(), "training after reset", ST_COMMITTED);
  if (tt_committed[5] !== 1'b1) fail("commit after reset");
endtask

// RANDOM JOBS
// Programs of random ops, wait masks and loops, sometimes with a bad
// opcode. Inference jobs arrive while the training job runs, and some
// rounds abort the training job just after an inference doorbell.
function automatic prog_t random_program(input int unsigned cls);
  prog_t p;
  int unsigned n = 3 + rand_below(8);
  int unsigned tag = 0;
  int unsigned loops = 0;
  int bad_at = chance(10) ? int'(rand_below(n)) : -1;
  for (int i = 0; i < n; i++) begin
    int unsigned unit = rand_below((cls == 0) ? 4 : 3);
    logic [7:0] mask = 8'(rand_below(32));
    int unsigned wus = 1 + rand_below(12);
    int unsigned cyc = 1 + rand_below(60);
    logic [7:0] flags = chance(30) ? 8'(1 << OP_FLAG_GRAD) : 8'h0;
    if (i == bad_at) begin
      p.push_back(op_plain(8'h55));
    end else begin
      case (unit)
        0:
        p.push_back(op_dma(
                    mask,
                    tag,
                    wus,
                    cyc,
                    chance(
                        40
                    ),
                    8'(chance(
                        50
                    ) ? 3 : 1),
                    16 + rand_below(
                        8
                    ),
                    rand_below(
                        8
                    ),
                    64'(rand_below(
                        1 << 20)) << 4
                    ));
        1: p.push_back(op_unit(OPC_GEMM, mask, tag, wus, cyc, flags));
        2: p.push_back(op_unit(OPC_VEC, mask, tag, wus, cyc, flags));
        default: p.push_back(op_unit(OPC_OPT, mask, tag, wus, cyc));
      endcase
    end
    tag++;
    // one LOOP per counter keeps every program finite
    if (chance(15) && (p.size() > 1) && (loops < 2)) begin
      p.push_back(op_loop(
                  loops++,
                  rand_below(
                      p.size()
                  ),
                  1 + rand_below(
                      3
                  ),
                  int'(rand_below(
                      256
                  )) - 128,
                  int'(rand_below(
                      256)) - 128
                  ));
      tag++;
    end
  end
  p.push_back(op_plain((cls == 0) ? OPC_COMMIT : OPC_END));
  return p;
endfunction

function automatic logic [31:0] expected_status();
  case (exp_end)
    END_COMMIT: return ST_COMMITTED;
    END_DONE: return ST_DONE;
    default: return st_error(err_e'(exp_err), 16'(exp_err_index));
  endcase
endfunction

task automatic t_random(input int unsigned rounds);
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  logic [31:0] want;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  logic [31:0] train_want;
  logic [TT_ENTRIES-1:0] flips;
  logic [TT_ENTRIES-1:0] committed_before;
  logic [31:0] arg0;
  logic [31:0] arg1;
  bit abort_sent;
  longint unsigned abort_cycle;
  int unsigned aborts = 0;
  $display("TEST random jobs, %0d rounds", rounds);
  reset_dut();
  standard_setup();
  for (int r = 0; r < rounds; r++) begin
    unit_ready_pct = 30 + rand_below(71);
    spad_ready_pct = 30 + rand_below(71);
    ctl_ready_pct = 30 + rand_below(71);
    stop_early_pct = rand_below(60);
    arg0 = 32'(rand_below(1 << 16)) - 32'h8000;
    arg1 = 32'(rand_below(1 << 16));
    tp = random_program(0);
    load_program(TRAIN_PROG, tp);
    walk_program(0, TRAIN_PROG, arg0, arg1, TWIN_BASE, TWIN_LIMIT);
    exp_train = exp_issues;
    exp_train_wu = exp_wu_total;
    train_want = expected_status();
    flips = '0;
    foreach (exp_train[i])
    if (exp_train[i].store_entry >= 0) flips[exp_train[i].store_entry] = 1'b1;
    committed_before = tt_committed;
    abort_sent = 0;
    flip_cycle = 0;
    post_job(0, desc_line(TRAIN_PROG, 1, 0, 0, arg0, arg1), taddr);
    for (int j = 0; j < 1 + rand_below(3); j++) begin
      wait_cycles(rand_below(800));
      ip = random_program(1);
      load_program(INFER_PROG, ip);
      walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
      want = expected_status();
      post_job(1, desc_line(INFER_PROG), iaddr);
      if (!abort_sent && chance(15)) begin
        axil_write(REG_ABORT, 1);
        abort_sent  = 1;
        abort_cycle = bvalid_rise_cycle - 1;
      end
      wait_status(1, iaddr, st);
      check_status($sformatf("random inference %0d.%0d", r, j), st, want);
      check_issues(1, $sformatf("random inference %0d.%0d", r, j), 0, want[3:0] != 4'(OUT_ERROR));
    end
    wait_status(0, taddr, st);
    wait_cycles(2);
    exp_issues   = exp_train;
    exp_wu_total = exp_train_wu;
    // An abort between the start and the flip wins, unless the job had
    // already failed at a bad op.
    if (abort_sent && (abort_cycle >= train_start_cycle) && (abort_cycle < flip_cycle) &&
        ((train_want[3:0] != 4'(OUT_ERROR)) || (st == ST_ABORTED))) begin
      train_want = ST_ABORTED;
      aborts++;
    end
    check_status($sformatf("random training %0d", r), st, train_want);
    check_issues(0, $sformatf("random training %0d", r), train_want != ST_COMMITTED, 0);
    if (train_want == ST_COMMITTED) begin
      if (tt_committed !== (committed_before ^ flips)) begin
        fail($sformatf("random training %0d: committed bits", r));
      end
    end else if (tt_committed !== committed_before) begin
      fail($sformatf("random training %0d: committed bits changed", r));
    end
  end
  $display("  %0d aborted rounds, %0d stops, %0d reissues", aborts, stops, reissues);
endtask

// TWO RECORDS ON ONE ENGINE
// The second load is taken behind the first once it stops, sees the stop
// before its first work unit, and both are recorded and sent again in order.
task automatic t_two_records();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  reissue_t sent[$];
  bit both_seen = 0;
  $display("TEST two stopped ops recorded on one engine");
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  stop_early_pct = 100;
  tp.push_back(op_dma(8'h0, 0, 40, 30));
  tp.push_back(op_dma(8'h0, 1, 12, 30));
  tp.push_back(op_unit(OPC_GEMM, 8'b10001, 2, 2, 20));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  exp_train = exp_issues;
  exp_train_wu = exp_wu_total;
  ip.push_back(op_unit(OPC_VEC, 8'h0, 10, 4, 50));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  wait_cycles(300);
  post_job(1, desc_line(INFER_PROG), iaddr);
  for (int i = 0; i < 2000; i++) begin
    if (u_dut.seq_slot_records[UNIT_LD] == 2'd2) both_seen = 1;
    if (both_seen) break;
    @(negedge clk);
  end
  if (!both_seen) fail("the load engine never held two records");
  wait_status(1, iaddr, st);
  check_status("inference beside two records", st, ST_DONE);
  check_issues(1, "inference beside two records");
  wait_status(0, taddr, st);
  check_status("training with two records", st, ST_COMMITTED);
  exp_issues   = exp_train;
  exp_wu_total = exp_train_wu;
  check_issues(0, "training with two records");
  foreach (reissue_log[i]) if (reissue_log[i].unit == UNIT_LD) sent.push_back(reissue_log[i]);
  if (sent.size() != 2) begin
    fail($sformatf("%0d load ops sent again, expected 2", sent.size()));
  end else begin
    if ((sent[0].tag != 0) || (sent[1].tag != 1)) fail("records sent again out of order");
    if (sent[0].start == 0) fail("first load resumed at 0");
    if (sent[1].start != 0)
      fail($sformatf("second load resumed at %0d, expected 0", sent[1].start));
  end
endtask

// INFERENCE BEHIND A FULLY ISSUED TRAINING OP
// The training op waits 2,500 cycles for its responses, the inference op of
// the same engine is taken behind it and runs without a stop.
task automatic held_case(input string what, input bit store);
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  longint unsigned bell;
  logic [31:0] st;
  issue_t exp_train[$];
  int unsigned exp_train_wu;
  int unsigned s0;
  unit_e engine = store ? UNIT_ST : UNIT_LD;
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  stop_early_pct = 0;
  b_lat_min = 2500;
  b_lat_max = 2500;
  if (!store) begin
    rd_lat_min = 2500;
    rd_lat_max = 2500;
  end
  tp.push_back(op_dma(8'h0, 0, 4, 16, store, 8'(store), 3));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  exp_train = exp_issues;
  exp_train_wu = exp_wu_total;
  ip.push_back(op_dma(8'h0, 10, 3, 16, store, 8'(store), 7));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  while (wu_exec[0] < 4) @(negedge clk);
  wait_cycles(2);
  if (u_dut.seq_slot_held[engine] != 2'd1) fail($sformatf("%s: training op not held", what));
  s0 = stops;
  first_infer_dma_cycle = 0;
  post_job(1, desc_line(INFER_PROG), iaddr);
  bell = bvalid_rise_cycle - 1;
  while (first_infer_dma_cycle == 0) @(negedge clk);
  wait_cycles(1);
  if (u_dut.seq_slot_held[engine] != 2'd2) begin
    fail($sformatf("%s: inference op not taken behind the training op", what));
  end
  $display("  %s: inference op taken %0d cycles after the doorbell", what,
           first_infer_dma_cycle - bell);
  if (first_infer_dma_cycle - bell >= 5000) fail($sformatf("%s: inference op taken late", what));
  wait_status(1, iaddr, st, 20000);
  check_status({what, ": inference"}, st, ST_DONE);
  check_issues(1, {what, ": inference"});
  if (stops != s0) fail($sformatf("%s: %0d ops stopped", what, stops - s0));
  wait_status(0, taddr, st, 20000);
  check_status({what, ": training"}, st, ST_COMMITTED);
  exp_issues   = exp_train;
  exp_wu_total = exp_train_wu;
  check_issues(0, {what, ": training"});
endtask

task automatic t_held_train();
  $display("TEST inference op behind a fully issued training op");
  held_case("store", 1);
  held_case("load", 0);
endtask

// RESUME WHILE A TRAINING OP IS HELD
// The stopped second store can only answer after the first one's write
// responses, which come after the hold has ended. It is still recorded,
// sent again, and the third store follows it.
task automatic t_resume_held();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  issue_t got[$];
  longint unsigned third_cycle = 0;
  longint unsigned resend_cycle = 0;
  $display("TEST resume while a training op is held");
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  stop_early_pct = 0;
  b_lat_min = 2500;
  b_lat_max = 2500;
  tp.push_back(op_dma(8'h0, 0, 2, 16, 1, 8'h1, 3));
  tp.push_back(op_dma(8'h0, 1, 30, 30, 1, 8'h1, 3));
  tp.push_back(op_dma(8'h0, 2, 2, 16, 1, 8'h1, 3));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  ip.push_back(op_unit(OPC_VEC, 8'h0, 10, 2, 20));
  ip.push_back(op_plain(OPC_END));
  post_job(0, desc_line(TRAIN_PROG), taddr);
  while (wu_exec[0] < 4) @(negedge clk);
  load_program(INFER_PROG, ip);
  post_job(1, desc_line(INFER_PROG), iaddr);
  wait_status(1, iaddr, st, 5000);
  check_status("short inference", st, ST_DONE);
  wait_cycles(10);
  if (u_dut.seq_slot_held[UNIT_ST] != 2'd2) fail("the hold ended with fewer than two stores held");
  if (u_dut.seq_class_stop[CLS_TRAIN]) fail("training stop still high after the hold");
  wait_status(0, taddr, st, 20000);
  check_status("training resumed behind a held op", st, ST_COMMITTED);
  got = issue_log_train;
  foreach (got[i]) if (got[i].tag == 2) third_cycle = got[i].cycle;
  foreach (reissue_log[i]) if (reissue_log[i].tag == 1) resend_cycle = reissue_log[i].cycle;
  if (resend_cycle == 0) fail("stopped store not sent again");
  if (third_cycle <= resend_cycle) fail("third store presented before the recorded one");
  check_issues(0, "training resumed behind a held op");
endtask

// DOORBELL DURING A REISSUED OP'S RESOLUTION
// The reissued load spends resolve_cycles between its handshake and its
// first work unit. A second doorbell is placed at each cycle around that
// window, and the op must resume from the index it stopped at.
task automatic bell_window_run(input int offset, input int unsigned window,
                               output longint unsigned accept_at, output longint unsigned bell_at,
                               output longint unsigned post_delay, output bit at_start);
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  longint unsigned iaddr2;
  longint unsigned bell0;
  longint unsigned call;
  logic [31:0] st;
  int unsigned starts[$];
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  spad_ready_pct = 100;
  ctl_ready_pct = 100;
  ctl_lat_min = 20;
  ctl_lat_max = 20;
  b_lat_min = 10;
  b_lat_max = 10;
  rd_lat_min = 8;
  rd_lat_max = 8;
  stop_early_pct = 100;
  resolve_cycles = window;
  tp.push_back(op_dma(8'h0, 0, 30, 20));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  walk_program(0, TRAIN_PROG, 0, 0, TWIN_BASE, TWIN_LIMIT);
  ip.push_back(op_unit(OPC_VEC, 8'h0, 10, 2, 20));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  bell0 = bvalid_rise_cycle - 1;
  wait_cycles(200);
  call = cycle;
  post_job(1, desc_line(INFER_PROG), iaddr);
  post_delay = bvalid_rise_cycle - 1 - call;
  if (offset >= 0) begin
    fork
      begin
        while (cycle < bell0 + longint'(offset)) @(negedge clk);
        post_job(1, desc_line(INFER_PROG), iaddr2);
        bell_at = bvalid_rise_cycle - 1 - bell0;
        wait_status(1, iaddr2, st, 20000);
        check_status("second inference", st, ST_DONE);
      end
      begin
        wait_status(1, iaddr, st, 20000);
        check_status("first inference", st, ST_DONE);
      end
    join
  end else begin
    wait_status(1, iaddr, st, 20000);
    check_status("first inference", st, ST_DONE);
  end
  wait_status(0, taddr, st, 40000);
  check_status("training with a doorbell in the resolution window", st, ST_COMMITTED);
  check_issues(0, "training with a doorbell in the resolution window");
  foreach (reissue_log[i]) starts.push_back(reissue_log[i].start);
  for (int i = 1; i < starts.size(); i++) begin
    if (starts[i] < starts[i-1])
      fail($sformatf("resumed at %0d after %0d", starts[i], starts[i-1]));
  end
  at_start = (starts.size() == 2) && (starts[1] == starts[0]);
  if (starts.size() == 0) fail("the load was never stopped");
  else accept_at = reissue_log[0].cycle - bell0;
  issue_log_infer.delete();
  wu_exec[1] = 0;
endtask

task automatic t_bell_window();
  localparam int unsigned WINDOW = 12;
  longint unsigned accept_at;
  longint unsigned bell_at;
  longint unsigned delay;
  longint unsigned unused;
  bit at_start;
  int unsigned stopped_at_start = 0;
  bit hit[int];
  $display("TEST doorbell in each cycle of a reissued op's resolution");
  bell_window_run(-1, WINDOW, accept_at, unused, delay, at_start);
  for (int o = -3; o <= int'(WINDOW) + 3; o++) begin
    automatic int target = int'(accept_at) + o - int'(delay);
    bell_window_run(target, WINDOW, unused, bell_at, delay, at_start);
    hit[int'(bell_at)-int'(accept_at)] = 1;
    if (at_start) stopped_at_start++;
  end
  for (int o = 0; o < int'(WINDOW); o++) begin
    if (!hit.exists(o)) fail($sformatf("no doorbell %0d cycles after the reissue", o));
  end
  if (stopped_at_start == 0) fail("no reissued op was stopped before its first work unit");
  $display(
      "  reissue presented %0d cycles after the training doorbell, %0d of %0d runs stopped it at its start",
      accept_at, stopped_at_start, WINDOW + 7);
endtask

// ABORT DURING INFERENCE WITH TRAINING OPS HELD
task automatic t_abort_held();
  prog_t tp;
  prog_t ip;
  longint unsigned taddr;
  longint unsigned iaddr;
  logic [31:0] st;
  int unsigned r0;
  bit recorded = 0;
  $display("TEST abort of training during inference with training ops held");
  reset_dut();
  standard_setup();
  unit_ready_pct = 100;
  stop_early_pct = 0;
  b_lat_min = 2500;
  b_lat_max = 2500;
  tp.push_back(op_dma(8'h0, 0, 2, 16, 1, 8'h1, 3));
  tp.push_back(op_dma(8'h0, 1, 40, 30));
  tp.push_back(op_plain(OPC_COMMIT));
  load_program(TRAIN_PROG, tp);
  ip.push_back(op_unit(OPC_VEC, 8'h0, 10, 10, 100));
  ip.push_back(op_dma(8'h0, 11, 2, 16));
  ip.push_back(op_plain(OPC_END));
  load_program(INFER_PROG, ip);
  walk_program(1, INFER_PROG, 0, 0, IWIN_BASE, IWIN_LIMIT);
  post_job(0, desc_line(TRAIN_PROG), taddr);
  while (wu_exec[0] < 4) @(negedge clk);
  r0 = reissues;
  post_job(1, desc_line(INFER_PROG), iaddr);
  for (int i = 0; i < 2000; i++) begin
    if (u_dut.seq_slot_records[UNIT_LD] == 2'd1) recorded = 1;
    if (recorded) break;
    @(negedge clk);
  end
  if (!recorded) fail("training load not recorded");
  if (u_dut.seq_slot_held[UNIT_ST] != 2'd1) fail("training store not held at the abort");
  axil_write(REG_ABORT, 1);
  wait_status(0, taddr, st, 20000);
  check_status("abort with training ops held", st, ST_ABORTED);
  if (u_dut.seq_slot_records[UNIT_LD] != '0) fail("records kept after the abort");
  wait_status(1, iaddr, st, 20000);
  check_status("inference beside the abort", st, ST_DONE);
  check_issues(1, "inference beside the abort");
  if (stops_cls[1] != 0) fail("an inference op was stopped");
  wait_cycles(50);
  if (reissues != r0) fail("aborted training op was sent again");
  if (tt_committed[3] !== 1'b0) fail("aborted step committed");
endtask

// SEQUENCE
// Each test runs in its own process, which keeps every generated
// coroutine small enough to compile quickly.
localparam int unsigned NUM_TESTS = 19;
localparam string TEST_NAMES[NUM_TESTS] = '{
    "registers",
    "train_commit",
    "infer_loop",
    "preempt",
    "scoreboard",
    "latency",
    "abort_flip",
    "abort_preempted",
    "errors",
    "preload",
    "busy_rules",
    "ring_wrap",
    "reset",
    "random",
    "two_records",
    "held_train",
    "resume_held",
    "bell_window",
    "abort_held"
};
bit [NUM_TESTS-1:0] test_start = '0;
bit [NUM_TESTS-1:0] test_done = '0;
int unsigned rounds = 20;

initial begin
  wait (test_start[0]);
  t_registers();
  test_done[0] = 1'b1;
end
initial begin
  wait (test_start[1]);
  t_train_commit();
  test_done[1] = 1'b1;
end
initial begin
  wait (test_start[2]);
  t_infer_loop();
  test_done[2] = 1'b1;
end
initial begin
  wait (test_start[3]);
  t_preempt();
  test_done[3] = 1'b1;
end
initial begin
  wait (test_start[4]);
  t_scoreboard();
  test_done[4] = 1'b1;
end
initial begin
  wait (test_start[5]);
  t_latency();
  test_done[5] = 1'b1;
end
initial begin
  wait (test_start[6]);
  t_abort_flip();
  test_done[6] = 1'b1;
end
initial begin
  wait (test_start[7]);
  t_abort_preempted();
  test_done[7] = 1'b1;
end
initial begin
  wait (test_start[8]);
  t_errors();
  test_done[8] = 1'b1;
end
initial begin
  wait (test_start[9]);
  t_preload();
  test_done[9] = 1'b1;
end
initial begin
  wait (test_start[10]);
  t_busy_rules();
  test_done[10] = 1'b1;
end
initial begin
  wait (test_start[11]);
  t_ring_wrap();
  test_done[11] = 1'b1;
end
initial begin
  wait (test_start[12]);
  t_reset();
  test_done[12] = 1'b1;
end
initial begin
  wait (test_start[13]);
  t_random(rounds);
  test_done[13] = 1'b1;
end
initial begin
  wait (test_start[14]);
  t_two_records();
  test_done[14] = 1'b1;
end
initial begin
  wait (test_start[15]);
  t_held_train();
  test_done[15] = 1'b1;
end
initial begin
  wait (test_start[16]);
  t_resume_held();
  test_done[16] = 1'b1;
end
initial begin
  wait (test_start[17]);
  t_bell_window();
  test_done[17] = 1'b1;
end
initial begin
  wait (test_start[18]);
  t_abort_held();
  test_done[18] = 1'b1;
end

initial begin
  string only;
  int unsigned seed;
  int unsigned passed;
  int unsigned failed;
  passed = 0;
  failed = 0;
  void'($value$plusargs("test=%s", only));
  void'($value$plusargs("rounds=%d", rounds));
  if ($value$plusargs("seed=%d", seed))
    rng_state = rng_state ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15);
  for (int k = 0; k < NUM_TESTS; k++) begin
    if ((only == "") || (only == TEST_NAMES[k])) begin
      automatic int unsigned errors_before = errors;
      test_start[k] = 1'b1;
      wait (test_done[k]);
      if (errors == errors_before) passed++;
      else begin
        failed++;
        $display("FAILED: %s", TEST_NAMES[k]);
      end
    end
  end
  $display("cp: %0d passed, %0d failed", passed, failed);
  if (errors == 0) begin
    $display("PASS: command processor unit tests, %0d cycles", cycle);
    $finish;
  end else begin
    $display("FAIL: %0d errors", errors);
    $fatal(1);
  end
end

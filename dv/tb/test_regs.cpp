#include <set>

#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

enum Access { kRO, kRW, kWO, kW1C };

struct RegInfo {
  uint32_t offset;
  const char* name;
  Access access;
  uint32_t mask;  // bits the specification makes writable, 0 when it gives none
};

std::vector<RegInfo> listed_registers() {
  std::vector<RegInfo> regs = {
      {SNR_REG_ID, "ID", kRO, 0},
      {SNR_REG_BUILD, "BUILD", kRO, 0},
      {SNR_REG_VERSION, "VERSION", kRO, 0},
      {SNR_REG_IRQ_STATUS, "IRQ_STATUS", kW1C, 0},
      {SNR_REG_IRQ_ENABLE, "IRQ_ENABLE", kRW, SNR_IRQ_MASK},
      {SNR_REG_ABORT, "ABORT", kWO, 0},
      {SNR_REG_STATE, "STATE", kRO, 0},
      {SNR_REG_ERR_INFO, "ERR_INFO", kW1C, 0},
      {SNR_REG_CFG_LR, "CFG_LR", kRW, 0xFFFFFFFFu},
      {SNR_REG_CFG_MU, "CFG_MU", kRW, 0xFFFFFFFFu},
      {SNR_REG_CFG_GSCALE, "CFG_GSCALE", kRW, 0xFFFFFFFFu},
      {SNR_REG_CFG_TWIN_BASE, "CFG_TWIN_BASE", kRW, 0},
      {SNR_REG_CFG_TWIN_LIMIT, "CFG_TWIN_LIMIT", kRW, 0},
      {SNR_REG_INF_WIN_BASE, "INF_WIN_BASE", kRW, 0},
      {SNR_REG_INF_WIN_LIMIT, "INF_WIN_LIMIT", kRW, 0},
      {SNR_REG_ACT_LR, "ACT_LR", kRO, 0},
      {SNR_REG_ACT_MU, "ACT_MU", kRO, 0},
      {SNR_REG_ACT_GSCALE, "ACT_GSCALE", kRO, 0},
      {SNR_REG_ACT_TWIN_BASE, "ACT_TWIN_BASE", kRO, 0},
      {SNR_REG_ACT_TWIN_LIMIT, "ACT_TWIN_LIMIT", kRO, 0},
      {SNR_REG_TT_INDEX, "TT_INDEX", kRW, SNR_TT_INDEX_MASK},
      {SNR_REG_TT_BASE0_LO, "TT_BASE0_LO", kRW, 0xFFFFFFFFu},
      {SNR_REG_TT_BASE0_HI, "TT_BASE0_HI", kRW, SNR_TT_BASE_HI_MASK},
      {SNR_REG_TT_BASE1_LO, "TT_BASE1_LO", kRW, 0xFFFFFFFFu},
      {SNR_REG_TT_BASE1_HI, "TT_BASE1_HI", kRW, SNR_TT_BASE_HI_MASK},
      {SNR_REG_TT_SIZE, "TT_SIZE", kRW, 0xFFFFFFFFu},
      {SNR_REG_TT_CMD, "TT_CMD", kWO, 0},
      {SNR_REG_TT_STATUS, "TT_STATUS", kRO, 0},
      {SNR_REG_TT_COMMITTED_LO, "TT_COMMITTED_LO", kRO, 0},
      {SNR_REG_TT_COMMITTED_HI, "TT_COMMITTED_HI", kRO, 0},
      {SNR_REG_TT_DIRTY_LO, "TT_DIRTY_LO", kRO, 0},
      {SNR_REG_TT_DIRTY_HI, "TT_DIRTY_HI", kRO, 0},
      {SNR_REG_LOSS_LO, "LOSS_LO", kRO, 0},
      {SNR_REG_LOSS_HI, "LOSS_HI", kRO, 0},
      {SNR_REG_NORM_LO, "NORM_LO", kRO, 0},
      {SNR_REG_NORM_HI, "NORM_HI", kRO, 0},
      {SNR_REG_STEP_FLAGS, "STEP_FLAGS", kRO, 0},
      {SNR_REG_TABLE_STATUS, "TABLE_STATUS", kRO, 0},
      {SNR_REG_TRAIN_CTX, "TRAIN_CTX", kRO, 0},
      {SNR_REG_TRAIN_LOOP, "TRAIN_LOOP", kRO, 0},
      {SNR_REG_INFER_CTX, "INFER_CTX", kRO, 0},
      {SNR_REG_INFER_LOOP, "INFER_LOOP", kRO, 0},
      {SNR_REG_INFER_LATENCY_MAX, "INFER_LATENCY_MAX", kRO, 0},
      {SNR_REG_STATS_FREEZE, "STATS_FREEZE", kRW, SNR_STATS_FREEZE_HOLD},
      {SNR_REG_STATS_CLEAR, "STATS_CLEAR", kWO, 0},
  };
  static const char* ring_names[2][5] = {
      {"TRAIN_RING_BASE_LO", "TRAIN_RING_BASE_HI", "TRAIN_RING_SIZE", "TRAIN_RING_TAIL", "TRAIN_RING_HEAD"},
      {"INFER_RING_BASE_LO", "INFER_RING_BASE_HI", "INFER_RING_SIZE", "INFER_RING_TAIL", "INFER_RING_HEAD"}};
  for (unsigned c = 0; c < 2; ++c) {
    regs.push_back({SNR_REG_RING_BASE_LO(c), ring_names[c][0], kRW, SNR_RING_BASE_LO_MASK});
    regs.push_back({SNR_REG_RING_BASE_HI(c), ring_names[c][1], kRW, SNR_RING_BASE_HI_MASK});
    regs.push_back({SNR_REG_RING_SIZE(c), ring_names[c][2], kRW, SNR_RING_SIZE_MASK});
    regs.push_back({SNR_REG_RING_TAIL(c), ring_names[c][3], kRW, 0});
    regs.push_back({SNR_REG_RING_HEAD(c), ring_names[c][4], kRO, 0});
  }
  static const char* stat_names[SNR_NUM_STATS * 2] = {
      "CYCLES_LO",         "CYCLES_HI",         "MAC_ACTIVE_LO",     "MAC_ACTIVE_HI",     "TILES_LO",
      "TILES_HI",          "PREEMPTIONS_LO",    "PREEMPTIONS_HI",    "COMMITS_LO",        "COMMITS_HI",
      "DISCARDS_LO",       "DISCARDS_HI",       "JOBS_TRAIN_LO",     "JOBS_TRAIN_HI",     "JOBS_INFER_LO",
      "JOBS_INFER_HI",     "BYTES_LOADED_LO",   "BYTES_LOADED_HI",   "BYTES_STORED_LO",   "BYTES_STORED_HI",
      "AXI_RD_WAIT_LO",    "AXI_RD_WAIT_HI",    "AXI_WR_WAIT_LO",    "AXI_WR_WAIT_HI",    "SPAD_WAIT_GEMM_LO",
      "SPAD_WAIT_GEMM_HI", "SPAD_WAIT_VEC_LO",  "SPAD_WAIT_VEC_HI",  "SPAD_WAIT_OPT_LO",  "SPAD_WAIT_OPT_HI",
      "SPAD_WAIT_DMA_LO",  "SPAD_WAIT_DMA_HI",  "SPAD_WAIT_CP_LO",   "SPAD_WAIT_CP_HI",   "BUSY_0_0_LO",
      "BUSY_0_0_HI",       "BUSY_0_1_LO",       "BUSY_0_1_HI",       "BUSY_0_2_LO",       "BUSY_0_2_HI",
      "BUSY_0_3_LO",       "BUSY_0_3_HI",       "BUSY_0_4_LO",       "BUSY_0_4_HI",       "BUSY_1_0_LO",
      "BUSY_1_0_HI",       "BUSY_1_1_LO",       "BUSY_1_1_HI",       "BUSY_1_2_LO",       "BUSY_1_2_HI",
      "BUSY_1_3_LO",       "BUSY_1_3_HI",       "BUSY_1_4_LO",       "BUSY_1_4_HI"};
  for (unsigned i = 0; i < SNR_NUM_STATS; ++i) {
    regs.push_back({SNR_REG_STAT_LO(i), stat_names[2 * i], kRO, 0});
    regs.push_back({SNR_REG_STAT_HI(i), stat_names[2 * i + 1], kRO, 0});
  }
  return regs;
}

uint32_t expected_build(const Harness& h) {
  unsigned log2_lines = 0;
  while ((1u << log2_lines) < h.build.lines()) ++log2_lines;
  return h.build.array | h.build.vec_lanes << SNR_BUILD_VEC_LANES_SHIFT | log2_lines << SNR_BUILD_LOG2_LINES_SHIFT;
}

// Every readable register against its reset value and the model.
void check_reset_values(Harness& h, const std::string& when) {
  for (const auto& reg : listed_registers()) {
    if (reg.offset == SNR_REG_STAT_LO(SNR_STAT_CYCLES) || reg.offset == SNR_REG_STAT_HI(SNR_STAT_CYCLES)) continue;
    const AxilAccess got = h.env.access(false, reg.offset);
    h.expect_eq(got.resp, kRespOkay, when + ": RRESP of " + reg.name);
    const uint32_t model_value = h.model.reg_read(reg.offset).data;
    if (reg.access == kWO) {
      h.expect_eq(got.data, model_value, when + ": read of write-only " + std::string(reg.name) + " against the model");
      continue;
    }
    uint32_t want = 0;
    if (reg.offset == SNR_REG_ID) want = SNR_ID_VALUE;
    if (reg.offset == SNR_REG_BUILD) want = expected_build(h);
    if (reg.offset == SNR_REG_VERSION) want = SNR_VERSION_VALUE;
    if (reg.offset == SNR_REG_TRAIN_CTX || reg.offset == SNR_REG_INFER_CTX) want = SNR_CTX_OP_NONE;
    h.expect_eq(got.data, want, when + ": reset value of " + reg.name);
    h.expect_eq(model_value, want, when + ": model reset value of " + std::string(reg.name));
  }
}

// A register access whose valid rises in the first cycle after reset.
AxilAccess first_cycle_access(Harness& h, bool write, uint32_t offset, uint32_t value) {
  h.env.set_reset(true);
  h.env.step(6);
  h.model.reset();
  h.env.axil.set_max_delay(0);
  AxilAccess request;
  request.write = write;
  request.addr = offset;
  request.data = value;
  h.env.axil.push(request);
  h.env.set_reset(false);
  AxilAccess done;
  h.env.wait_until([&] { return h.env.axil.pop_done(done); }, 200, "the first-cycle access to complete");
  h.env.axil.set_max_delay(3);
  h.expect_eq(done.issue_cycle, h.env.reset_release_cycle(), "valid of the first-cycle access rose with the reset release");
  if (write) h.model.reg_write(offset, value);
  return done;
}

}  // namespace

SNR_TEST(reg_reset_values, kGroupSmall | kGroupLarge, 200000) {
  check_reset_values(h, "after the first reset");
  h.expect(h.stat(SNR_STAT_CYCLES) > 0, "cycle counter runs after reset");

  // Dirty every writable register, then reset again.
  for (const auto& reg : listed_registers()) {
    if (reg.access != kRW || reg.offset == SNR_REG_RING_TAIL(0) || reg.offset == SNR_REG_RING_TAIL(1)) continue;
    const uint32_t value = reg.offset == SNR_REG_RING_SIZE(0) || reg.offset == SNR_REG_RING_SIZE(1) ? 5u : 0xA5A5A5C0u;
    h.reg_write(reg.offset, value);
  }
  h.reset();
  check_reset_values(h, "after the second reset");
}

SNR_TEST(reg_access, kGroupSmall, 400000) {
  const auto regs = listed_registers();
  std::set<uint32_t> listed;
  for (const auto& reg : regs) listed.insert(reg.offset);

  // READ-WRITE REGISTERS
  for (int round = 0; round < 3; ++round) {
    for (const auto& reg : regs) {
      if (reg.access != kRW || reg.offset == SNR_REG_RING_TAIL(0) || reg.offset == SNR_REG_RING_TAIL(1)) continue;
      uint32_t value = static_cast<uint32_t>(h.rng());
      if (reg.offset == SNR_REG_RING_SIZE(0) || reg.offset == SNR_REG_RING_SIZE(1)) value = h.rng() % (SNR_RING_SIZE_MAX + 1);
      h.reg_write(reg.offset, value);
      const uint32_t got = h.reg_read(reg.offset);
      h.expect_eq(got, h.model.reg_read(reg.offset).data, std::string(reg.name) + " read back against the model");
      if (reg.mask) h.expect_eq(got, value & reg.mask, std::string(reg.name) + " read back");
    }
  }

  h.reg_write(SNR_REG_STATS_FREEZE, 0);

  // PARTIAL STROBES
  h.reg_write(SNR_REG_CFG_LR, 0x11223344);
  h.reg_write(SNR_REG_CFG_LR, 0xAABBCCDD, 0x5);
  h.expect_eq(h.reg_read(SNR_REG_CFG_LR), 0x11BB33DD, "CFG_LR after a write with WSTRB 0101");
  h.reg_write(SNR_REG_CFG_MU, 0x00000000);
  h.reg_write(SNR_REG_CFG_MU, 0xFFFFFFFF, 0x8);
  h.expect_eq(h.reg_read(SNR_REG_CFG_MU), 0xFF000000, "CFG_MU after a write with WSTRB 1000");

  // READ-ONLY REGISTERS KEEP THEIR VALUE
  for (const auto& reg : regs) {
    if (reg.access != kRO || reg.offset >= SNR_REG_STAT_LO(0)) continue;
    const uint32_t before = h.reg_read(reg.offset);
    h.reg_write(reg.offset, ~before);
    h.expect_eq(h.reg_read(reg.offset), before, std::string(reg.name) + " changed by a write");
  }

  // UNLISTED OFFSETS
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (listed.count(offset)) continue;
    const AxilAccess read = h.env.access(false, offset);
    if (read.resp != kRespSlvErr || read.data != 0) {
      h.expect(false, "read of unlisted " + hex32(offset) + " answered RRESP " + std::to_string(read.resp) + " data " +
                          hex32(read.data));
    }
    const AxilAccess write = h.env.access(true, offset, 0xFFFFFFFF);
    if (write.resp != kRespSlvErr) h.expect(false, "write of unlisted " + hex32(offset) + " answered BRESP " + std::to_string(write.resp));
  }
  // The unlisted writes changed nothing.
  h.expect_eq(h.reg_read(SNR_REG_CFG_LR), 0x11BB33DD, "CFG_LR after the unlisted writes");
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), 0, "IRQ_STATUS after the unlisted writes");

  // STATISTICS CLEAR AND FREEZE
  const uint64_t cycles = h.stat(SNR_STAT_CYCLES);
  h.expect(cycles > 1000, "cycle counter counts");
  h.reg_write(SNR_REG_STATS_CLEAR, 1);
  h.expect(h.stat(SNR_STAT_CYCLES) < 100, "STATS_CLEAR restarts the cycle counter");
  h.reg_write(SNR_REG_STATS_FREEZE, SNR_STATS_FREEZE_HOLD);
  const uint64_t frozen = h.stat(SNR_STAT_CYCLES);
  h.env.step(50);
  h.expect_eq(h.stat(SNR_STAT_CYCLES), frozen, "STATS_FREEZE holds the cycle counter");
  h.reg_write(SNR_REG_STATS_CLEAR, 1);
  h.expect_eq(h.stat(SNR_STAT_CYCLES), 0, "STATS_CLEAR clears while frozen");
  h.reg_write(SNR_REG_STATS_FREEZE, 0);
  h.expect(h.stat(SNR_STAT_CYCLES) > 0, "counting resumes after the freeze");

  h.compare_registers();
}

SNR_TEST(reg_w1c, kGroupSmall, 600000) {
  const Layout layout = common_setup(h, false);

  // inference done, then an inference error
  Program good;
  good.end();
  const uint64_t done = run_program(h, SNR_CLASS_INFER, good, layout.infer_prog, kInferImage, 100000);
  h.expect_status(done, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "END-only job");
  Program bad;
  bad.end();
  bad.op(0)[0] = 0x7F;
  const uint64_t failed = run_program(h, SNR_CLASS_INFER, bad, layout.infer_prog, kInferImage, 100000);
  h.expect_status(failed, SNR_OUTCOME_ERROR, SNR_ERR_BAD_OP, 0, "unknown opcode");
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), SNR_IRQ_INFER_DONE | SNR_IRQ_ERROR, "both causes set");
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), SNR_ERR_BAD_OP | SNR_ERR_INFO_CLASS_BIT, "ERR_INFO of the unknown opcode");
  h.expect(h.env.irq(), "irq with two causes enabled");

  // W1C clears only the bits written as 1
  h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_INFER_DONE);
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), SNR_IRQ_ERROR, "IRQ_STATUS after clearing bit 0");
  h.reg_write(SNR_REG_IRQ_ENABLE, SNR_IRQ_INFER_DONE);
  h.env.step(4);
  h.expect(!h.env.irq(), "irq with the remaining cause masked");
  h.reg_write(SNR_REG_IRQ_ENABLE, SNR_IRQ_MASK);
  h.env.step(4);
  h.expect(h.env.irq(), "irq with the remaining cause unmasked");
  h.reg_write(SNR_REG_IRQ_STATUS, 0);
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), SNR_IRQ_ERROR, "writing 0 clears nothing");
  h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_ERROR);
  h.env.step(4);
  h.expect(!h.env.irq(), "irq low after every cause is cleared");

  // ERR_INFO: any write clears it
  h.reg_write(SNR_REG_ERR_INFO, 0x1234);
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), 0, "ERR_INFO after a write");

  // A job without the interrupt flag sets no done cause.
  h.mem_load(kInferImage, good.image());
  h.submit(SNR_CLASS_INFER, descriptor(layout.infer_prog, 1, kInferImage, false));
  h.wait_jobs(100000);
  h.model.run_all();
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), 0, "no cause from a job without the flag");
  h.finish();
}

SNR_TEST(reg_first_cycle, kGroupSmall | kGroupLarge, 400000) {
  // READ AND WRITE IN THE FIRST CYCLE
  const AxilAccess id = first_cycle_access(h, false, SNR_REG_ID, 0);
  h.expect_eq(id.resp, kRespOkay, "first-cycle read response");
  h.expect_eq(id.data, SNR_ID_VALUE, "first-cycle read of ID");
  const AxilAccess enable = first_cycle_access(h, true, SNR_REG_IRQ_ENABLE, SNR_IRQ_MASK);
  h.expect_eq(enable.resp, kRespOkay, "first-cycle write response");
  h.expect_eq(h.reg_read(SNR_REG_IRQ_ENABLE), SNR_IRQ_MASK, "IRQ_ENABLE written in the first cycle");

  // DOORBELL IN THE FIRST CYCLE
  // After reset the inference ring sits at address 0 with one slot and the
  // inference window is empty, so the descriptor found there must end with
  // ERR_PRELOAD, its status written back and the head advanced.
  const snr_desc_t desc = descriptor(64, 1, kInferImage, true);
  h.mem_load(0, &desc, sizeof desc);
  first_cycle_access(h, true, SNR_REG_INFER_RING_TAIL, 1);
  h.env.wait_until([&] { return h.env.mem.read32(SNR_DESC_STATUS_OFFSET) != 0; }, 100000, "the status write of the first-cycle job");
  h.env.step(200);
  h.model.run_all();
  h.expect_outcome(0, SNR_OUTCOME_ERROR, SNR_ERR_PRELOAD, "job rung in the first cycle");
  h.expect_eq(h.reg_read(SNR_REG_INFER_RING_HEAD), 1, "inference head after the first-cycle doorbell");
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), SNR_IRQ_INFER_DONE | SNR_IRQ_ERROR, "causes of the first-cycle job");
  bool fetched = false;
  for (const auto& ar : h.env.mem.ar_log()) fetched = fetched || (ar.cycle >= h.env.reset_release_cycle() && ar.addr == 0);
  h.expect(fetched, "descriptor fetched from address 0");
  h.finish();
}

// A job whose program lies outside its class window and is not preloaded.
SNR_TEST(job_fetch_outside_window, kGroupSmall, 400000) {
  const Layout layout = common_setup(h, false);
  Program program;
  program.end();
  run_program(h, SNR_CLASS_INFER, program, layout.infer_prog, kInferImage, 100000);
  h.reg_write(SNR_REG_INF_WIN_BASE, layout.infer_base + 1);
  const uint64_t slot = h.submit(SNR_CLASS_INFER, descriptor(layout.infer_prog, 0, 0, true));
  h.wait_jobs(100000);
  h.model.run_all();
  h.note("status word of the job: " + hex32(h.status_word(slot)));
  h.finish();
}

SNR_TEST(reg_reset_traffic, kGroupSmall | kGroupLarge, 3000000) {
  const uint32_t chunk = 0x4000;
  for (unsigned i = 0; i < 4; ++i) h.mem_load(kScratch0 + chunk * i, random_bytes(h.rng, chunk));

  // Nothing survives a reset: registers are back at reset and the bus stays quiet.
  auto reset_under = [&](const std::function<bool()>& busy, const std::string& what) {
    h.env.wait_until(busy, 200000, what);
    h.env.step(h.rng() % 16);
    h.note("reset with " + std::to_string(h.env.mem.reads_outstanding()) + " read and " +
           std::to_string(h.env.mem.writes_outstanding()) + " write bursts open (" + what + ")");
    const uint64_t dropped = h.env.mem.dropped_at_reset();
    h.reset(10);
    h.expect(h.env.mem.dropped_at_reset() > dropped, what + ": the memory model dropped bursts at reset");
    h.env.mem.config() = AxiMemConfig{};
    h.expect_eq(h.reg_read(SNR_REG_STATE), 0, what + ": STATE after reset");
    h.expect_eq(h.reg_read(SNR_REG_TRAIN_RING_HEAD), 0, what + ": training head after reset");
    h.expect_eq(h.reg_read(SNR_REG_INFER_RING_TAIL), 0, what + ": inference tail after reset");
    h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), 0, what + ": IRQ_STATUS after reset");
    const size_t ars = h.env.mem.ar_log().size(), aws = h.env.mem.aw_log().size();
    h.env.step(2000);
    h.expect(h.env.mem.ar_log().size() == ars && h.env.mem.aw_log().size() == aws, what + ": bus traffic after reset");
  };
  auto stores = [](const Layout& layout) {
    Program p;
    p.load(0, kEntryIn, 0, 1024, 1024, chunk / 1024, layout.train_data, 16);
    for (unsigned round = 0; round < 16; ++round)
      p.store(kWaitDma, kEntryOut, chunk * round, 1024, 1024, chunk / 1024, layout.train_data, 16);
    p.end();
    return p;
  };

  // WRITES OPEN
  Layout layout = common_setup(h);
  h.env.mem.config().b_lat_min = 300;
  h.env.mem.config().b_lat_max = 600;
  submit_program(h, SNR_CLASS_TRAIN, stores(layout), layout.train_prog, kTrainImage);
  reset_under([&] { return h.env.mem.writes_outstanding() >= 8; }, "write bursts in flight");

  // READS OPEN
  layout = common_setup(h);
  Program loads;
  for (unsigned i = 0; i < 4; ++i) loads.load(0, kEntryIn, chunk * i, 1024, 1024, chunk / 1024, layout.train_data + 256 * i, 16);
  loads.end();
  h.env.mem.config().r_lat_min = 200;
  h.env.mem.config().r_lat_max = 400;
  submit_program(h, SNR_CLASS_TRAIN, loads, layout.train_prog, kTrainImage);
  reset_under([&] { return h.env.mem.reads_outstanding() >= 8; }, "read bursts in flight");

  // BOTH OPEN: an inference job starts while training writes wait for B
  layout = common_setup(h);
  Program infer;
  for (unsigned i = 0; i < 4; ++i) infer.load(0, kEntryIn, chunk * i, 1024, 1024, chunk / 1024, layout.infer_data, 16);
  infer.end();
  h.env.mem.config().r_lat_min = 100;
  h.env.mem.config().r_lat_max = 300;
  h.env.mem.config().b_lat_min = 300;
  h.env.mem.config().b_lat_max = 600;
  submit_program(h, SNR_CLASS_TRAIN, stores(layout), layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.env.mem.writes_outstanding() >= 4; }, 200000, "training writes in flight");
  submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  reset_under([&] { return h.env.mem.reads_outstanding() >= 1 && h.env.mem.writes_outstanding() >= 1; },
              "reads and writes in flight");

  // The memory the interrupted job left is where both start from.
  for (uint64_t page : h.env.mem.pages()) {
    std::vector<uint8_t> bytes(kPageBytes);
    h.env.mem.read(page, bytes.data(), bytes.size());
    h.model.mem.write(page, bytes.data(), bytes.size());
  }

  // A fresh job runs normally.
  const Layout again = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const Program reader = build_infer(h, again, options);
  const uint64_t slot = run_program(h, SNR_CLASS_INFER, reader, again.infer_prog, kInferImage, 400000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "job after the reset");
  h.finish();
}

}  // namespace tb

#include <algorithm>
#include <cstdio>

#include "stats_probe.h"
#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

constexpr unsigned kCounters = SNR_NUM_STATS;
constexpr uint64_t kTrainData = 0x10000;  // offsets in the input and output entries
constexpr uint64_t kSlowData = 0x38000;
constexpr uint64_t kDiscardData = 0x40000;
constexpr uint64_t kAbortData = 0x50000;
constexpr uint64_t kInferData = 0x60000;  // inference job j at kInferData + 0x1000 * j
constexpr uint64_t kInferSlot = 0x1000;
constexpr uint64_t kBusyData = 0x68000;

const char* const kCounterNames[kCounters] = {
    "CYCLES",        "MAC_ACTIVE",    "TILES",        "PREEMPTIONS",   "COMMITS",      "DISCARDS",
    "JOBS_TRAIN",    "JOBS_INFER",    "BYTES_LOADED", "BYTES_STORED",  "AXI_RD_WAIT",  "AXI_WR_WAIT",
    "SPAD_WAIT_GEMM", "SPAD_WAIT_VEC", "SPAD_WAIT_OPT", "SPAD_WAIT_DMA", "SPAD_WAIT_CP", "BUSY_0_0",
    "BUSY_0_1",      "BUSY_0_2",      "BUSY_0_3",     "BUSY_0_4",      "BUSY_1_0",     "BUSY_1_1",
    "BUSY_1_2",      "BUSY_1_3",      "BUSY_1_4"};

struct Access {
  uint32_t data;
  unsigned resp;
  uint64_t cycle;  // read or write cycle, the cycle before the response valid rises
};

// One access at a time, so the read cycle follows the AR handshake and the
// write cycle the later of the AW and W handshakes.
Access read_reg(Harness& h, uint32_t offset) {
  const AxilAccess done = h.env.access(false, offset);
  h.expect_eq(done.response_cycle, done.accept_cycle + 2, "RVALID rise of a read of " + hex32(offset));
  return {done.data, done.resp, done.response_cycle - 1};
}

Access write_reg(Harness& h, uint32_t offset, uint32_t value) {
  const AxilAccess done = h.env.access(true, offset, value);
  const snr::RegResp want = h.model.reg_write(offset, value);
  h.expect_eq(done.resp, want.slverr ? kRespSlvErr : kRespOkay, "BRESP of a write to " + hex32(offset));
  h.expect_eq(done.response_cycle, std::max(done.accept_cycle, done.data_cycle) + 2,
              "BVALID rise of a write to " + hex32(offset));
  return {0, done.resp, done.response_cycle - 1};
}

// Which cycles the counters count, from the clears and freezes written.
class Counting {
 public:
  void clear(uint64_t write_cycle) { clear_ = write_cycle; }
  void freeze(uint64_t write_cycle, bool on) { toggles_.push_back({write_cycle, on}); }
  bool counted(uint64_t cycle) const { return cycle >= clear_ && !frozen(cycle); }

  // Value read in read cycle R: the counted events of cycles up to R - 2.
  uint64_t expect(const StatsProbe& probe, unsigned index, uint64_t read_cycle) const {
    if (read_cycle < clear_ + 2) return 0;
    const uint64_t last = read_cycle - 2;
    uint64_t total = 0;
    for (uint64_t start = clear_; start <= last;) {
      uint64_t end = last;
      for (const auto& toggle : toggles_)
        if (toggle.first > start && toggle.first - 1 < end) end = toggle.first - 1;
      if (!frozen(start)) total += probe.count(index, start, end);
      start = end + 1;
    }
    return total;
  }

 private:
  bool frozen(uint64_t cycle) const {
    bool on = false;
    for (const auto& toggle : toggles_)
      if (toggle.first <= cycle) on = toggle.second;
    return on;
  }

  uint64_t clear_ = 0;
  std::vector<std::pair<uint64_t, bool>> toggles_;
};

// One inference job for the latency register: eligible in cycle E, first
// data burst in cycle D (0 for none).
struct LatencyJob {
  std::string name;
  uint64_t eligible = 0, first_data = 0;
};

uint64_t latency_max(const std::vector<LatencyJob>& jobs, const Counting& counting) {
  uint64_t worst = 0;
  for (const auto& job : jobs)
    if (job.first_data && counting.counted(job.first_data)) worst = std::max(worst, job.first_data - job.eligible);
  return worst;
}

struct Gemm {
  unsigned m, n, k;
};

class StatsTest {
 public:
  explicit StatsTest(Harness& h) : h_(h), layout_(common_setup(h)), probe_(h.env) {
    probe_.control_range(kTrainRing, kTrainRing + (SNR_DESC_BYTES << kRingLog2));
    probe_.control_range(kInferRing, kInferRing + (SNR_DESC_BYTES << kRingLog2));
    probe_.control_range(kTrainImage, kTables);
  }

  void run();
  void run_fetch_errors();

 private:
  // JOBS
  Program infer_copy(uint64_t slot_offset, bool slow);
  Program infer_no_burst();
  Program train_loop_gemm();
  Program train_discard();
  Program train_all_units();
  Program train_abort();
  uint64_t submit(unsigned cls, const Program& program, const std::array<uint32_t, 8>& args = {});
  uint64_t infer_job(const std::string& name, unsigned slot, bool slow);
  void wait_all(uint64_t cycles) { h_.wait_jobs(cycles); }

  // CHECKS
  void check_counters(const std::string& when, bool frozen, bool verbose = false);
  void check_context(const std::string& when);
  void check_offsets();
  uint64_t model_value(unsigned index) const { return h_.model.stats[index]; }

  Harness& h_;
  Layout layout_;
  StatsProbe probe_;
  Counting counting_;
  std::vector<LatencyJob> latency_;
  std::vector<Gemm> gemms_;  // every GEMM run since the last clear
  std::array<uint64_t, kCounters> frozen_values_{};
  bool have_frozen_ = false;
};

// JOBS

uint64_t StatsTest::submit(unsigned cls, const Program& program, const std::array<uint32_t, 8>& args) {
  const uint32_t line = cls == SNR_CLASS_TRAIN ? layout_.train_prog : layout_.infer_prog;
  const uint64_t image = cls == SNR_CLASS_TRAIN ? kTrainImage : kInferImage;
  return submit_program(h_, cls, program, line, image, args);
}

// Loads eight rows of 128 INT16 elements from the job's slot, halves them
// and stores them to the same slot of the output entry.
Program StatsTest::infer_copy(uint64_t slot_offset, bool slow) {
  const uint32_t in = layout_.infer_data, out = in + 32;
  h_.mem_load(kScratch0 + kInferData + slot_offset, random_elems(h_.rng, 8 * 128, SNR_FMT_INT16, -3000, 3000));
  if (slow) h_.env.mem.add_delay(kScratch0 + kInferData + slot_offset, kScratch0 + kInferData + slot_offset + kInferSlot, 1500, 0);

  Program p;
  DmaArgs load;
  load.entry = kEntryIn;
  load.add_arg = true;
  load.mem_offset = kInferData;
  load.mem_pitch = 256;
  load.row_bytes = 256;
  load.rows = 8;
  load.spad_line = in;
  load.spad_pitch = 4;
  p.dma(0, load);
  VecArgs scale;
  scale.fn = SNR_VEC_SCALE;
  scale.rows = 8;
  scale.cols = 128;
  scale.r[0] = ref(in, 4, SNR_FMT_INT16);
  scale.r[3] = ref(out, 4, SNR_FMT_INT16);
  scale.c0 = static_cast<int32_t>(q16(0.5));
  p.vec(kWaitDma, scale);
  DmaArgs store = load;
  store.store = true;
  store.entry = kEntryOut;
  store.spad_line = out;
  p.dma(kWaitVec, store);
  p.end();
  return p;
}

// A GEMM of K = 2048 over lines an earlier job wrote, then a LOOP into a
// load outside the window: a long job that ends in error with no data
// burst and loop counter 1 busy.
Program StatsTest::infer_no_burst() {
  const unsigned a = h_.build.array;
  Program p;
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = static_cast<uint16_t>(a);
  g.n = static_cast<uint16_t>(a);
  g.k = 2048;
  g.m0 = 1;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = 20;
  g.a = ref(layout_.infer_data, 0, SNR_FMT_INT16);
  g.b = ref(layout_.infer_data, 0, SNR_FMT_INT16);
  g.c = ref(layout_.infer_data + 64, 1, SNR_FMT_INT16);
  p.gemm(0, g);
  p.loop(1, 2, 3);
  p.load(kWaitGemm, kEntryIn, kInferData, 64, 64, 1, layout_.train_data, 1);
  p.end();
  gemms_.push_back({g.m, g.n, g.k});
  return p;
}

// Loads A and B, runs A B^T three times through LOOP counter 0 with a
// slow load beside each pass, and stores the result.
Program StatsTest::train_loop_gemm() {
  const unsigned a = h_.build.array;
  const uint16_t m = static_cast<uint16_t>(a), n = static_cast<uint16_t>(4 * a), k = 512;
  const uint16_t k_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT16));
  const uint16_t out_lines = static_cast<uint16_t>(row_lines(n, SNR_FMT_INT16));
  const uint64_t a_bytes = uint64_t{m} * k * 2, b_bytes = uint64_t{n} * k * 2;
  h_.mem_load(kScratch0 + kTrainData, random_elems(h_.rng, (a_bytes + b_bytes) / 2, SNR_FMT_INT16, -100, 100));

  const uint32_t la = layout_.train_data + 256, lb = la + m * k_lines, lc = lb + n * k_lines;
  const uint32_t lx = lc + m * out_lines;
  h_.mem_load(kScratch0 + kSlowData, random_bytes(h_.rng, 8 * 1024));
  h_.env.mem.add_delay(kScratch0 + kSlowData, kScratch0 + kSlowData + 8 * 1024, 600, 0);
  Program p;
  p.load(0, kEntryIn, kTrainData, k * 2, k * 2, m, la, k_lines);
  p.load(0, kEntryIn, kTrainData + a_bytes, k * 2, k * 2, n, lb, k_lines);
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = m;
  g.n = n;
  g.k = k;
  g.m0 = 3;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = 12;
  g.a = ref(la, k_lines, SNR_FMT_INT16);
  g.b = ref(lb, k_lines, SNR_FMT_INT16);
  g.c = ref(lc, out_lines, SNR_FMT_INT16);
  p.gemm(kWaitDma, g);
  p.load(0, kEntryIn, kSlowData, 1024, 1024, 8, lx, 16);
  p.loop(0, 2, 3);
  p.store(kWaitGemm, kEntryOut, kTrainData, n * 2, n * 2, m, lc, out_lines);
  p.end();
  for (unsigned pass = 0; pass < 3; ++pass) gemms_.push_back({m, n, k});
  return p;
}

// GEMM, vector, optimizer, a load and a store at once on independent lines. The
// GEMM rereads one row of each operand (pitch 0) for four long tiles, a
// loop of small vector ops keeps the op fetch reading meanwhile, and a
// vector add of wide rows follows.
Program StatsTest::train_all_units() {
  const unsigned a = h_.build.array;
  const uint16_t m = static_cast<uint16_t>(2 * a), n = static_cast<uint16_t>(2 * a), k = 1024;
  const uint16_t k_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT16));
  const uint16_t out_lines = static_cast<uint16_t>(row_lines(n, SNR_FMT_INT16));
  const uint16_t rows = 16, cols = 512, vec_lines = 16, count = 2048;
  const uint64_t vec_bytes = uint64_t{rows} * cols * 2;
  const uint64_t src = kBusyData, vec_src = src + 4 * k, opt_src = vec_src + 2 * vec_bytes;
  const uint64_t extra_src = opt_src + 2 * count * 4u;
  h_.mem_load(kScratch0 + src, random_elems(h_.rng, 2 * k, SNR_FMT_INT16, -100, 100));
  h_.mem_load(kScratch0 + vec_src, random_elems(h_.rng, vec_bytes, SNR_FMT_INT16, -5000, 5000));
  h_.mem_load(kScratch0 + opt_src, random_elems(h_.rng, 2 * count, SNR_FMT_INT32, -100000, 100000));
  h_.mem_load(kScratch0 + extra_src, random_bytes(h_.rng, 64 * 256));

  uint32_t next = layout_.train_data;
  auto alloc = [&](uint32_t lines) {
    const uint32_t line = next;
    next += lines;
    return line;
  };
  const uint32_t la = alloc(k_lines), lb = alloc(k_lines), lc = alloc(m * out_lines);
  const uint32_t x = alloc(rows * vec_lines), y = alloc(rows * vec_lines), sum = alloc(rows * vec_lines);
  const uint32_t grad = alloc(count * 4 / SNR_LINE_BYTES), accum = alloc(count * 4 / SNR_LINE_BYTES);
  const uint32_t extra = alloc(64 * 4), small_sum = alloc(1);

  Program p;
  p.load(0, kEntryIn, src, 2 * k * 2, 2 * k * 2, 1, la, 2 * k_lines);
  p.load(0, kEntryIn, vec_src, cols * 2, cols * 2, 2 * rows, x, vec_lines);
  p.load(0, kEntryIn, opt_src, 64, 64, 2 * count * 4 / 64, grad, 1);
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = m;
  g.n = n;
  g.k = k;
  g.m0 = 3;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = 16;
  g.a = ref(la, 0, SNR_FMT_INT16);
  g.b = ref(lb, 0, SNR_FMT_INT16);
  g.c = ref(lc, out_lines, SNR_FMT_INT16);
  p.gemm(kWaitDma, g);
  OptArgs acc;
  acc.fn = SNR_OPT_ACC;
  acc.count = count;
  acc.r[0] = ref(grad, 1, SNR_FMT_INT32, 16);
  acc.r[1] = ref(accum, 1, SNR_FMT_INT32, 16);
  p.opt(kWaitDma, acc);
  // The store of x and y waits only for the loads, so the load behind it
  // runs on the other engine at the same time.
  p.store(kWaitLoad, kEntryOut, kBusyData + 0x8000, cols * 2, cols * 2, 2 * rows, x, vec_lines);
  p.load(0, kEntryIn, extra_src, 256, 256, 64, extra, 4);
  p.store(kWaitLoad, kEntryOut, kBusyData + 0x4000, 256, 256, 64, extra, 4);
  VecArgs add;
  add.fn = SNR_VEC_ADD;
  add.rows = 1;
  add.cols = 32;
  add.r[0] = ref(x, vec_lines, SNR_FMT_INT16);
  add.r[1] = ref(y, vec_lines, SNR_FMT_INT16);
  add.r[3] = ref(small_sum, 1, SNR_FMT_INT16);
  const unsigned body = p.vec(kWaitDma, add);
  p.loop(1, static_cast<uint16_t>(body), 120);
  add.rows = rows;
  add.cols = cols;
  add.r[3] = ref(sum, vec_lines, SNR_FMT_INT16);
  p.vec(kWaitVec, add);
  p.store(kWaitVec, kEntryOut, kBusyData, cols * 2, cols * 2, rows, sum, vec_lines);
  p.end();
  gemms_.push_back({m, n, k});
  return p;
}

// A GRAD scale that saturates, so the COMMIT discards the step. The COMMIT
// is reached through a LOOP, so the job ends with loop counter 1 busy.
Program StatsTest::train_discard() {
  const uint32_t in = layout_.train_data, out = in + 64;
  h_.mem_load(kScratch0 + kDiscardData, random_elems(h_.rng, 16 * 32, SNR_FMT_INT16, 20000, 30000));
  Program p;
  p.load(0, kEntryIn, kDiscardData, 64, 64, 16, in, 1);
  VecArgs scale;
  scale.fn = SNR_VEC_SCALE;
  scale.rows = 16;
  scale.cols = 32;
  scale.r[0] = ref(in, 1, SNR_FMT_INT16);
  scale.r[3] = ref(out, 1, SNR_FMT_INT16);
  scale.c0 = static_cast<int32_t>(q16(4.0));
  p.vec(kWaitDma, scale, SNR_OPF_GRAD);
  p.store(kWaitVec, kEntryOut, kDiscardData, 64, 64, 16, out, 1);
  p.loop(1, 4, 3);
  p.commit();
  return p;
}

// One store burst whose response the test holds, then a GEMM that waits on
// the store, so an abort finds op 2 next to issue.
Program StatsTest::train_abort() {
  const uint32_t line = layout_.train_data;
  h_.mem_load(kScratch0 + kAbortData, random_bytes(h_.rng, 256));
  Program p;
  p.load(0, kEntryIn, kAbortData, 256, 256, 1, line, 4);
  p.store(kWaitDma, kEntryOut, kAbortData, 256, 256, 1, line, 4);
  GemmArgs g;
  g.m = 1;
  g.n = 1;
  g.k = 1;
  g.a = ref(line, 1, SNR_FMT_INT16);
  g.b = ref(line, 1, SNR_FMT_INT16);
  g.c = ref(line + 8, 1, SNR_FMT_INT16);
  p.gemm(kWaitDma, g);
  p.commit();
  return p;
}

// An inference job rung on an idle class, with its latency entry.
uint64_t StatsTest::infer_job(const std::string& name, unsigned slot, bool slow) {
  const Program p = infer_copy(kInferSlot * slot, slow);
  const uint64_t desc = submit(SNR_CLASS_INFER, p, {static_cast<uint32_t>(kInferSlot * slot)});
  latency_.push_back({name, h_.last_write_response(), 0});
  return desc;
}

// CHECKS

void StatsTest::check_context(const std::string& when) {
  static const uint32_t regs[] = {SNR_REG_TRAIN_CTX, SNR_REG_TRAIN_LOOP, SNR_REG_INFER_CTX, SNR_REG_INFER_LOOP};
  static const char* const names[] = {"TRAIN_CTX", "TRAIN_LOOP", "INFER_CTX", "INFER_LOOP"};
  for (unsigned i = 0; i < 4; ++i)
    h_.expect_eq(h_.reg_read(regs[i]), h_.model.reg_read(regs[i]).data, when + ": " + names[i] + " against the model");
}

// Reads every counter, low word then high word, and compares it with the
// model or the probe. Frozen counters must also equal the first frozen read.
void StatsTest::check_counters(const std::string& when, bool frozen, bool verbose) {
  const unsigned array = h_.build.array;
  for (unsigned n = 0; n < kCounters; ++n) {
    const Access lo = read_reg(h_, SNR_REG_STAT_LO(n));
    const Access hi = read_reg(h_, SNR_REG_STAT_HI(n));
    const uint64_t got = uint64_t{hi.data} << 32 | lo.data;
    const std::string name = when + ": " + kCounterNames[n];
    h_.expect(lo.resp == kRespOkay && hi.resp == kRespOkay, name + " answered an error");

    if (n == SNR_STAT_MAC_ACTIVE) {
      // Each K-step streams at most ARRAY rows, and at least the tile's own rows.
      uint64_t low = 0, high = 0;
      for (const Gemm& g : gemms_) {
        const uint64_t steps = (g.k + array - 1) / array, col_tiles = (g.n + array - 1) / array;
        for (unsigned row = 0; row < g.m; row += array) {
          low += col_tiles * steps * std::min(array, g.m - row);
          high += col_tiles * steps * array;
        }
      }
      h_.expect(got >= low && got <= high, name + " is " + std::to_string(got) + ", outside [" + std::to_string(low) +
                                               ", " + std::to_string(high) + "] from the GEMM shapes");
    } else {
      uint64_t want = 0;
      const bool from_probe = n == SNR_STAT_CYCLES || n >= SNR_STAT_AXI_RD_WAIT || n == SNR_STAT_BYTES_LOADED ||
                              n == SNR_STAT_BYTES_STORED;
      if (from_probe) want = counting_.expect(probe_, n, lo.cycle);
      if (!from_probe || n == SNR_STAT_BYTES_LOADED || n == SNR_STAT_BYTES_STORED) {
        const uint64_t model = model_value(n);
        if (from_probe) h_.expect_eq(model, want, name + ": model against the bus beats");
        want = model;
      }
      if (n == SNR_STAT_BUSY(SNR_CLASS_INFER, SNR_UNIT_OPT)) h_.expect_eq(want, 0, name + ": monitor count");
      h_.expect_eq(got, want, name);
    }
    if (frozen && !have_frozen_ && verbose) std::printf("  %-16s %llu\n", kCounterNames[n], static_cast<unsigned long long>(got));
    if (frozen && have_frozen_) h_.expect_eq(got, frozen_values_[n], name + " against the first frozen read");
    frozen_values_[n] = got;
  }
  have_frozen_ = frozen;

  const Access latency = read_reg(h_, SNR_REG_INFER_LATENCY_MAX);
  h_.expect_eq(latency.data, latency_max(latency_, counting_), when + ": INFER_LATENCY_MAX");
}

void StatsTest::check_offsets() {
  for (uint32_t offset = SNR_REG_STAT_LO(0); offset <= SNR_REG_STATS_CLEAR; offset += 4) {
    const bool listed = offset < SNR_REG_STAT_LO(0) + 8 * kCounters || offset == SNR_REG_INFER_LATENCY_MAX ||
                        offset == SNR_REG_STATS_FREEZE || offset == SNR_REG_STATS_CLEAR;
    const AxilAccess got = h_.env.access(false, offset);
    h_.expect_eq(got.resp, listed ? kRespOkay : kRespSlvErr, "RRESP of " + hex32(offset));
    if (!listed) {
      h_.expect_eq(got.data, 0, "read data of unlisted " + hex32(offset));
      write_reg(h_, offset, 0xFFFFFFFF);
    }
  }
  for (uint32_t offset : {SNR_REG_VERSION, SNR_REG_TRAIN_CTX, SNR_REG_TRAIN_LOOP, SNR_REG_INFER_CTX, SNR_REG_INFER_LOOP})
    h_.expect_eq(h_.env.access(false, offset).resp, kRespOkay, "RRESP of " + hex32(offset));
  h_.expect_eq(h_.reg_read(SNR_REG_VERSION), 0x00000100u, "VERSION");
  h_.expect_eq(h_.model.reg_read(SNR_REG_VERSION).data, 0x00000100u, "model VERSION");
}

// SEQUENCE

void StatsTest::run() {
  Counting& c = counting_;

  // HIGH WORDS AFTER A CLEAR, BEFORE ANY LOW READ
  c.clear(write_reg(h_, SNR_REG_STATS_CLEAR, 1).cycle);
  h_.env.step(50);
  for (unsigned n = 0; n < kCounters; ++n)
    h_.expect_eq(h_.reg_read(SNR_REG_STAT_HI(n)), 0, std::string("high word of ") + kCounterNames[n] + " after a clear");
  check_context("after reset");

  // INFERENCE ALONE, THEN A TRAINING STEP THAT COMMITS
  StepOptions options;
  load_step_data(h_, options);
  const uint64_t i0 = infer_job("first inference job", 0, false);
  wait_all(400000);
  h_.model.run_all();
  h_.expect_status(i0, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "first inference job");
  check_context("after the first inference job");

  const StepPlan step = build_step(h_, layout_, options);
  const uint64_t t1 = submit(SNR_CLASS_TRAIN, step.program);
  wait_all(3000000);
  h_.model.run_all();
  h_.expect_status(t1, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training step");
  gemms_.push_back({options.t, options.d, options.d});
  gemms_.push_back({options.d, options.d, options.t});
  check_context("after the committed step");

  // PREEMPTION OF A LOOPING GEMM BY A SLOW INFERENCE JOB
  const Program looping = train_loop_gemm();
  const uint64_t t2 = submit(SNR_CLASS_TRAIN, looping);
  const unsigned gemm_train = SNR_STAT_BUSY(SNR_CLASS_TRAIN, SNR_UNIT_GEMM);
  const uint64_t watch = h_.env.cycle();
  const uint64_t slow = kScratch0 + kSlowData;
  h_.env.wait_until([&] { return probe_.count(gemm_train, watch, h_.env.cycle() - 1) > 64 && probe_.first_burst(watch, slow, slow + 8 * 1024); },
                    2000000, "the first pass of the training GEMM and the slow load beside it");
  const uint64_t i1 = infer_job("inference job preempting a GEMM", 1, true);
  const uint64_t slot1 = kScratch0 + kInferData + kInferSlot;
  h_.env.wait_until([&] { return probe_.first_burst(latency_.back().eligible, slot1, slot1 + kInferSlot) != 0; },
                    200000, "the first load of the preempting job");
  h_.env.step(100);
  const uint32_t state = h_.reg_read(SNR_REG_STATE);
  h_.expect((state & SNR_STATE_TRAIN_PREEMPTED) != 0, "training preempted while the slow load runs");
  // The GEMM, the slow load and the LOOP behind them issued, so op 2 is
  // next with counter 0 at 1.
  h_.expect_eq(h_.reg_read(SNR_REG_TRAIN_CTX), 2u | 1u << 16, "TRAIN_CTX while preempted");
  h_.expect_eq(h_.reg_read(SNR_REG_TRAIN_LOOP), 1, "TRAIN_LOOP while preempted");
  h_.expect_eq(h_.reg_read(SNR_REG_INFER_CTX), 1, "INFER_CTX while the first load of the job runs");
  h_.expect_eq(h_.reg_read(SNR_REG_INFER_LOOP), 0, "INFER_LOOP while the first load of the job runs");
  h_.wait_head(SNR_CLASS_INFER, h_.tail(SNR_CLASS_INFER), 200000);
  h_.env.mem.clear_delays();
  h_.expect((h_.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_ACTIVE) != 0, "training still active after the first preemption");
  const uint64_t i1b = infer_job("second inference job preempting the GEMM", 2, false);
  wait_all(3000000);
  h_.model.start_job(snr::CLS_TRAIN);
  h_.model.start_job(snr::CLS_INFER);
  h_.model.run_job(snr::CLS_INFER);
  h_.model.start_job(snr::CLS_INFER);
  h_.model.run_job(snr::CLS_INFER);
  h_.model.run_job(snr::CLS_TRAIN);
  h_.expect_status(i1, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "preempting inference job");
  h_.expect_status(i1b, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "second preempting inference job");
  h_.expect_status(t2, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "looping training job");
  check_context("after the preempted job");

  // EVERY UNIT AT ONCE
  const uint64_t all_start = h_.env.cycle();
  const uint64_t t5 = submit(SNR_CLASS_TRAIN, train_all_units());
  wait_all(1000000);
  h_.model.run_all();
  h_.expect_status(t5, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "job with every unit busy");
  const uint64_t engines_together = probe_.together(SNR_STAT_BUSY(SNR_CLASS_TRAIN, SNR_UNIT_LOAD),
                                                    SNR_STAT_BUSY(SNR_CLASS_TRAIN, SNR_UNIT_STORE), all_start,
                                                    h_.env.cycle() - 1);
  h_.expect(engines_together > 0, "the monitor saw no cycle with a training load and a training store both held");
  check_context("after the job with every unit busy");

  // A DISCARDED STEP AND AN ABORTED ONE
  const uint64_t t3 = submit(SNR_CLASS_TRAIN, train_discard());
  wait_all(400000);
  h_.model.run_all();
  h_.expect_outcome(t3, SNR_OUTCOME_DISCARDED, SNR_ERR_NONE, "saturating step");
  check_context("after the discarded step");
  h_.expect_eq(h_.reg_read(SNR_REG_TRAIN_CTX), 4u | SNR_CTX_LOOP_BUSY(1), "TRAIN_CTX after a COMMIT inside a loop");

  const uint64_t held = kScratch1 + kAbortData;
  h_.env.mem.hold_b(held, held + 256);
  h_.env.mem.add_delay(kTrainImage, kTrainImage + 64 * SNR_LINE_BYTES, 800, 0);
  const uint64_t t4 = submit(SNR_CLASS_TRAIN, train_abort());
  const uint64_t rung = h_.env.cycle();
  h_.env.wait_until(
      [&] {
        for (const auto& ar : h_.env.mem.ar_log())
          if (ar.cycle >= rung && ar.addr >= kTrainImage && ar.addr < kTrainImage + 64 * SNR_LINE_BYTES) return true;
        return false;
      },
      20000, "the slow preload");
  h_.env.step(20);
  h_.expect_eq(h_.reg_read(SNR_REG_TRAIN_CTX), SNR_CTX_OP_NONE, "TRAIN_CTX during the preload");
  h_.expect_eq(h_.reg_read(SNR_REG_TRAIN_LOOP), 0, "TRAIN_LOOP during the preload");
  h_.env.mem.clear_delays();
  h_.env.wait_until([&] { return h_.env.mem.b_held(); }, 400000, "the held store response");
  h_.env.step(200);
  h_.reg_write(SNR_REG_ABORT, 1);
  h_.env.wait_until([&] { return (h_.reg_read(SNR_REG_STATE) & SNR_STATE_ABORT_PENDING) != 0; }, 1000, "abort pending");
  h_.env.mem.release_b();
  wait_all(400000);
  h_.model.start_job(snr::CLS_TRAIN);
  h_.model.request_abort(snr::AbortTiming::kBeforeFlip, 2);
  h_.model.run_job(snr::CLS_TRAIN);
  h_.expect_outcome(t4, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, "aborted step");
  check_context("after the abort");

  // A LONG INFERENCE JOB WITH NO DATA BURST
  const uint64_t i2 = submit(SNR_CLASS_INFER, infer_no_burst());
  latency_.push_back({"inference job with no data burst", h_.last_write_response(), 0});
  wait_all(400000);
  h_.model.run_all();
  h_.expect_status(i2, SNR_OUTCOME_ERROR, SNR_ERR_WINDOW, 2, "inference job failing after its GEMM");
  check_context("after the failed inference job");
  h_.expect_eq(h_.reg_read(SNR_REG_INFER_CTX), 2u | 1u << 17, "INFER_CTX after an error in a loop body");

  // A DESCRIPTOR FETCH ERROR
  const uint64_t bad = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, 0, 0, true));
  h_.env.mem.add_error(bad, bad + SNR_DESC_BYTES, true, false);
  h_.model.inject_error(bad, SNR_DESC_BYTES, snr::Dir::kRead);
  h_.doorbell(SNR_CLASS_INFER);
  latency_.push_back({"inference job with a failed descriptor fetch", h_.last_write_response(), 0});
  wait_all(400000);
  h_.env.mem.clear_errors();
  h_.model.run_all();
  h_.model.clear_injected_errors();
  h_.expect_status(bad, SNR_OUTCOME_ERROR, SNR_ERR_DESC, SNR_STATUS_OP_NONE, "inference job with a failed fetch");
  check_context("after a failed descriptor fetch");

  // LATENCIES FROM THE BUS
  for (unsigned j = 0; j < latency_.size(); ++j) {
    if (latency_[j].name.find("no data") != std::string::npos || latency_[j].name.find("failed") != std::string::npos) continue;
    const uint64_t lo = kScratch0 + kInferData + kInferSlot * j;
    latency_[j].first_data = probe_.first_burst(latency_[j].eligible, lo, lo + kInferSlot);
    h_.expect(latency_[j].first_data != 0, latency_[j].name + ": no data burst seen");
    std::printf("  %s: first data burst %llu cycles after it became eligible\n", latency_[j].name.c_str(),
                static_cast<unsigned long long>(latency_[j].first_data - latency_[j].eligible));
  }

  // FREEZE, THEN EVERY COUNTER TWICE
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 1).cycle, true);
  h_.expect_eq(h_.reg_read(SNR_REG_STATS_FREEZE), 1, "STATS_FREEZE read back");
  check_counters("frozen", true, true);
  h_.env.step(500);
  check_counters("frozen, 500 cycles later", true);
  h_.compare_registers();

  // CLEAR WHILE FROZEN, THEN RESUME
  c.clear(write_reg(h_, SNR_REG_STATS_CLEAR, 0).cycle);
  gemms_.clear();
  latency_.clear();
  h_.env.step(20);
  for (unsigned n = 0; n < kCounters; ++n) {
    h_.expect_eq(h_.reg_read(SNR_REG_STAT_HI(n)), 0, std::string("high word after a clear: ") + kCounterNames[n]);
    h_.expect_eq(h_.reg_read(SNR_REG_STAT_LO(n)), 0, std::string("cleared while frozen: ") + kCounterNames[n]);
  }
  h_.expect_eq(h_.reg_read(SNR_REG_INFER_LATENCY_MAX), 0, "INFER_LATENCY_MAX cleared while frozen");
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 0).cycle, false);
  const Access first = read_reg(h_, SNR_REG_STAT_LO(SNR_STAT_CYCLES));
  h_.env.step(h_.rng() % 300);
  const Access second = read_reg(h_, SNR_REG_STAT_LO(SNR_STAT_CYCLES));
  h_.expect_eq(first.data, c.expect(probe_, SNR_STAT_CYCLES, first.cycle), "CYCLES after the freeze ends");
  h_.expect_eq(second.data - first.data, second.cycle - first.cycle, "CYCLES between two reads");

  // ONE MORE INFERENCE JOB FOR THE LATENCY REGISTER
  const uint64_t i3 = infer_job("inference job after the clear", 3, false);
  wait_all(400000);
  h_.model.run_all();
  h_.expect_status(i3, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job after the clear");
  const uint64_t lo = kScratch0 + kInferData + kInferSlot * 3;
  latency_.back().first_data = probe_.first_burst(latency_.back().eligible, lo, lo + kInferSlot);
  h_.expect(latency_.back().first_data != 0, "no data burst of the inference job after the clear");

  // CLEAR AND FREEZE BETWEEN A JOB'S ELIGIBLE CYCLE AND ITS FIRST DATA BURST
  // The preload is slowed down so that the three writes land first.
  h_.env.mem.add_delay(kInferImage, kInferImage + 64 * SNR_LINE_BYTES, 400, 0);
  const uint64_t i4 = infer_job("inference job cleared before its first data burst", 4, false);
  c.clear(write_reg(h_, SNR_REG_STATS_CLEAR, 1).cycle);
  gemms_.clear();
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 1).cycle, true);
  const uint64_t resumed = write_reg(h_, SNR_REG_STATS_FREEZE, 0).cycle;
  c.freeze(resumed, false);
  wait_all(400000);
  h_.env.mem.clear_delays();
  h_.model.run_all();
  h_.expect_status(i4, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job cleared before its first burst");
  const uint64_t lo4 = kScratch0 + kInferData + kInferSlot * 4;
  latency_.back().first_data = probe_.first_burst(latency_.back().eligible, lo4, lo4 + kInferSlot);
  h_.expect(latency_.back().first_data > resumed, "clear and freeze did not land before the first data burst");
  std::printf("  %s: first data burst %llu cycles after it became eligible\n", latency_.back().name.c_str(),
              static_cast<unsigned long long>(latency_.back().first_data - latency_.back().eligible));
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 1).cycle, true);
  have_frozen_ = false;
  check_counters("frozen after the last job", true);
  check_context("after the last job");

  // TWO QUEUED JOBS ON ONE DOORBELL
  // The second becomes eligible in the cycle after the first job's head
  // advance, two cycles after the B handshake of its status write, as its
  // last op is a store and leaves no scratchpad write waiting.
  c.clear(write_reg(h_, SNR_REG_STATS_CLEAR, 1).cycle);
  latency_.clear();
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 0).cycle, false);
  const Program queued = infer_copy(kInferSlot * 5, false);
  infer_copy(kInferSlot * 6, false);
  const uint64_t second_image = kInferImage + 0x2000;
  h_.mem_load(kInferImage, queued.image());
  h_.mem_load(second_image, queued.image());
  h_.env.mem.add_delay(second_image, second_image + 64 * SNR_LINE_BYTES, 300, 0);
  const uint16_t ops = static_cast<uint16_t>(queued.size());
  const uint64_t i5 = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, ops, kInferImage, true, {0x5000}));
  const uint64_t i6 = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, ops, second_image, true, {0x6000}));
  h_.doorbell(SNR_CLASS_INFER);
  latency_.push_back({"first of two queued jobs", h_.last_write_response(), 0});
  wait_all(400000);
  h_.env.mem.clear_delays();
  h_.model.run_all();
  h_.expect_status(i5, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "first queued job");
  h_.expect_status(i6, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "second queued job");
  uint64_t status_b = 0;
  for (const auto& b : h_.env.mem.b_log())
    if (b.addr <= i5 + SNR_DESC_STATUS_OFFSET && i5 + SNR_DESC_STATUS_OFFSET < b.addr + kBeatBytes * b.beats) status_b = b.response_cycle;
  h_.expect(status_b != 0, "no status write of the first queued job");
  latency_.push_back({"second of two queued jobs", status_b + 3, 0});
  for (unsigned j = 0; j < 2; ++j) {
    const uint64_t lo = kScratch0 + kInferData + kInferSlot * (5 + j);
    latency_[j].first_data = probe_.first_burst(latency_[j].eligible, lo, lo + kInferSlot);
    h_.expect(latency_[j].first_data != 0, latency_[j].name + ": no data burst seen");
    std::printf("  %s: first data burst %llu cycles after it became eligible\n", latency_[j].name.c_str(),
                static_cast<unsigned long long>(latency_[j].first_data - latency_[j].eligible));
  }

  // A TRAINING JOB THAT STARTS UNDER AN INFERENCE JOB IS NO PREEMPTION
  const uint64_t i7 = infer_job("inference job with a training job behind it", 7, true);
  const uint64_t slot7 = kScratch0 + kInferData + kInferSlot * 7;
  h_.env.wait_until([&] { return probe_.first_burst(latency_.back().eligible, slot7, slot7 + kInferSlot) != 0; }, 200000,
                    "the slow inference load");
  Program late;
  late.load(0, kEntryIn, kAbortData, 256, 256, 1, layout_.train_data, 4);
  late.end();
  const uint64_t t6 = submit(SNR_CLASS_TRAIN, late);
  const uint32_t both = SNR_STATE_TRAIN_ACTIVE | SNR_STATE_INFER_ACTIVE;
  h_.env.wait_until([&] { return (h_.reg_read(SNR_REG_STATE) & both) == both; }, 4000, "both jobs active");
  wait_all(400000);
  h_.env.mem.clear_delays();
  h_.model.start_job(snr::CLS_INFER);
  h_.model.start_job(snr::CLS_TRAIN);
  h_.model.run_job(snr::CLS_INFER);
  h_.model.run_job(snr::CLS_TRAIN);
  h_.expect_status(i7, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job ahead of a training job");
  h_.expect_status(t6, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training job started under inference");
  latency_.back().first_data = probe_.first_burst(latency_.back().eligible, slot7, slot7 + kInferSlot);
  h_.expect_eq(model_value(SNR_STAT_PREEMPTIONS), 0, "model preemptions since the last clear");

  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 1).cycle, true);
  have_frozen_ = false;
  check_counters("frozen after two queued jobs and a training job under inference", true);
  check_context("at the end");

  // OFFSETS, THEN COUNTING AGAIN
  check_offsets();
  write_reg(h_, SNR_REG_STAT_LO(SNR_STAT_TILES), 0x1234);
  write_reg(h_, SNR_REG_STAT_HI(SNR_STAT_CYCLES), 0x1234);
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 0).cycle, false);
  check_counters("counting again", false);
}

// Two inference descriptor fetches fail while a training job is active,
// the first while it runs and the second queued behind an inference job
// that preempted it. Neither is a preemption.
void StatsTest::run_fetch_errors() {
  Counting& c = counting_;
  c.clear(write_reg(h_, SNR_REG_STATS_CLEAR, 1).cycle);

  // TRAINING RUNNING
  const uint64_t t0 = submit(SNR_CLASS_TRAIN, train_loop_gemm());
  const unsigned gemm_train = SNR_STAT_BUSY(SNR_CLASS_TRAIN, SNR_UNIT_GEMM);
  const uint64_t watch = h_.env.cycle();
  const uint64_t slow = kScratch0 + kSlowData;
  h_.env.wait_until([&] { return probe_.count(gemm_train, watch, h_.env.cycle() - 1) > 64 && probe_.first_burst(watch, slow, slow + 8 * 1024); },
                    2000000, "the first pass of the training GEMM and the slow load beside it");
  h_.expect((h_.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_ACTIVE) != 0, "training active before the first failed fetch");

  // A FAILED FETCH WHILE TRAINING RUNS
  const uint64_t bad0 = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, 0, 0, true));
  h_.env.mem.add_error(bad0, bad0 + SNR_DESC_BYTES, true, false);
  h_.model.inject_error(bad0, SNR_DESC_BYTES, snr::Dir::kRead);
  h_.doorbell(SNR_CLASS_INFER);
  h_.wait_head(SNR_CLASS_INFER, h_.tail(SNR_CLASS_INFER), 200000);

  // A FAILED FETCH BEHIND A PREEMPTING JOB
  const Program good = infer_copy(kInferSlot, true);
  h_.mem_load(kInferImage, good.image());
  const uint16_t ops = static_cast<uint16_t>(good.size());
  const uint64_t i1 = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, ops, kInferImage, true,
                                                          {static_cast<uint32_t>(kInferSlot)}));
  const uint64_t bad1 = h_.post(SNR_CLASS_INFER, descriptor(layout_.infer_prog, 0, 0, true));
  h_.env.mem.add_error(bad1, bad1 + SNR_DESC_BYTES, true, false);
  h_.model.inject_error(bad1, SNR_DESC_BYTES, snr::Dir::kRead);
  h_.doorbell(SNR_CLASS_INFER);
  latency_.push_back({"inference job preempting the GEMM", h_.last_write_response(), 0});
  h_.wait_head(SNR_CLASS_INFER, h_.tail(SNR_CLASS_INFER), 200000);
  h_.env.mem.clear_delays();

  // ONE MORE PREEMPTION, THEN THE TRAINING JOB ENDS
  const uint64_t i2 = infer_job("inference job after the failed fetches", 2, false);
  wait_all(3000000);
  h_.env.mem.clear_errors();
  h_.model.start_job(snr::CLS_TRAIN);
  for (unsigned job = 0; job < 4; ++job) {
    h_.model.start_job(snr::CLS_INFER);
    h_.model.run_job(snr::CLS_INFER);
  }
  h_.model.run_job(snr::CLS_TRAIN);
  h_.model.clear_injected_errors();
  h_.expect_status(bad0, SNR_OUTCOME_ERROR, SNR_ERR_DESC, SNR_STATUS_OP_NONE, "failed fetch while training runs");
  h_.expect_status(i1, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job preempting the GEMM");
  h_.expect_status(bad1, SNR_OUTCOME_ERROR, SNR_ERR_DESC, SNR_STATUS_OP_NONE, "failed fetch while training is preempted");
  h_.expect_status(i2, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job after the failed fetches");
  h_.expect_status(t0, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "looping training job");
  check_context("after the failed fetches");

  // TRAINING ACTIVE UNDER EVERY INFERENCE JOB
  // A job is active until its head advance, after its status write, so a
  // training status write answered after the last inference one shows that
  // every inference job of the test started under the training job.
  auto status_answer = [&](uint64_t slot) {
    uint64_t cycle = 0;
    for (const auto& b : h_.env.mem.b_log())
      if (b.addr <= slot + SNR_DESC_STATUS_OFFSET && slot + SNR_DESC_STATUS_OFFSET < b.addr + kBeatBytes * b.beats)
        cycle = b.response_cycle;
    return cycle;
  };
  const uint64_t last_infer = status_answer(i2);
  h_.expect(last_infer != 0 && status_answer(t0) > last_infer, "the training job ended before the last inference job");

  // LATENCIES FROM THE BUS
  for (unsigned j = 0; j < latency_.size(); ++j) {
    const uint64_t lo = kScratch0 + kInferData + kInferSlot * (j + 1);
    latency_[j].first_data = probe_.first_burst(latency_[j].eligible, lo, lo + kInferSlot);
    h_.expect(latency_[j].first_data != 0, latency_[j].name + ": no data burst seen");
  }

  // EVERY COUNTER AGAINST THE MODEL
  h_.expect_eq(model_value(SNR_STAT_PREEMPTIONS), 2, "model preemptions, the two inference jobs whose fetch succeeded");
  c.freeze(write_reg(h_, SNR_REG_STATS_FREEZE, 1).cycle, true);
  check_counters("frozen after the failed fetches", true, true);
  h_.env.step(200);
  check_counters("frozen, 200 cycles later", true);
}

}  // namespace

SNR_TEST(stats_counters, kGroupSmall, 8000000) {
  StatsTest test(h);
  test.run();
  h.finish();
}

SNR_TEST(stats_preempt_fetch_error, kGroupSmall, 4000000) {
  StatsTest test(h);
  test.run_fetch_errors();
  h.finish();
}

// Reset with a GEMM running, the counters frozen and an abort pending, then a
// read of CYCLES whose valid rises with the reset release. Cycle 0 is the
// cycle before the ready signals first rise, which is the cycle before the
// read's AR handshake, so the read returns the cycles from there to its read
// cycle less two.
SNR_TEST(stats_reset, kGroupSmall, 2000000) {
  const Layout layout = common_setup(h);
  StatsProbe probe(h.env);
  Program p;
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = static_cast<uint16_t>(h.build.array);
  g.n = static_cast<uint16_t>(h.build.array);
  g.k = 2048;
  g.a = ref(layout.train_data, 0, SNR_FMT_INT16);
  g.b = ref(layout.train_data, 0, SNR_FMT_INT16);
  g.c = ref(layout.train_data + 64, 1, SNR_FMT_INT16);
  p.gemm(0, g);
  p.loop(0, 0, 3);
  p.end();
  submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
  const unsigned gemm_train = SNR_STAT_BUSY(SNR_CLASS_TRAIN, SNR_UNIT_GEMM);
  const uint64_t watch = h.env.cycle();
  h.env.wait_until([&] { return probe.count(gemm_train, watch, h.env.cycle() - 1) > 500; }, 200000, "the GEMM");
  h.reg_write(SNR_REG_STATS_FREEZE, 1);
  h.reg_write(SNR_REG_ABORT, 1);
  h.expect(h.reg_read(SNR_REG_STAT_LO(SNR_STAT_CYCLES)) > 0, "CYCLES before the reset");
  h.expect(h.reg_read(SNR_REG_TRAIN_CTX) != SNR_CTX_OP_NONE, "TRAIN_CTX of the running job");

  // RESET AND A READ IN THE FIRST CYCLE
  h.env.set_reset(true);
  h.env.step(6);
  h.model.reset();
  h.env.axil.set_max_delay(0);
  AxilAccess request;
  request.addr = SNR_REG_STAT_LO(SNR_STAT_CYCLES);
  h.env.axil.push(request);
  h.env.set_reset(false);
  AxilAccess done;
  h.env.wait_until([&] { return h.env.axil.pop_done(done); }, 200, "the first read after reset");
  h.env.axil.set_max_delay(3);
  h.expect_eq(done.issue_cycle, h.env.reset_release_cycle(), "valid of the first read rose with the reset release");
  h.expect_eq(done.data, done.response_cycle - 1 - done.accept_cycle, "CYCLES read in the first cycle after reset");

  // EVERYTHING ELSE IS BACK AT ITS RESET VALUE
  for (unsigned n = 0; n < SNR_NUM_STATS; ++n) {
    if (n == SNR_STAT_CYCLES) continue;
    h.expect_eq(h.reg_read(SNR_REG_STAT_LO(n)), 0, "low word after reset of counter " + std::to_string(n));
    h.expect_eq(h.reg_read(SNR_REG_STAT_HI(n)), 0, "high word after reset of counter " + std::to_string(n));
  }
  for (uint32_t offset : {SNR_REG_INFER_LATENCY_MAX, SNR_REG_STATS_FREEZE, SNR_REG_TRAIN_LOOP, SNR_REG_INFER_LOOP})
    h.expect_eq(h.reg_read(offset), 0, "reset value of " + hex32(offset));
  for (uint32_t offset : {SNR_REG_TRAIN_CTX, SNR_REG_INFER_CTX})
    h.expect_eq(h.reg_read(offset), SNR_CTX_OP_NONE, "reset value of " + hex32(offset));
  h.expect_eq(h.reg_read(SNR_REG_VERSION), SNR_VERSION_VALUE, "VERSION after reset");
  const AxilAccess first = h.env.access(false, SNR_REG_STAT_LO(SNR_STAT_CYCLES));
  h.env.step(h.rng() % 100);
  const AxilAccess second = h.env.access(false, SNR_REG_STAT_LO(SNR_STAT_CYCLES));
  h.expect_eq(second.data - first.data, second.response_cycle - first.response_cycle, "CYCLES counts after reset");
  h.finish();
}

}  // namespace tb

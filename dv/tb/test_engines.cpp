#include <algorithm>
#include <cstdio>
#include <map>

#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kSlowResponse = 2500;

// Bus hooks set by a test are put back when it returns, so no callback
// outlives the locals it captured.
struct HookGuard {
  explicit HookGuard(Env& env) : env_(env), address_(env.mem.on_address), cycle_(env.on_cycle), axi_(env.on_axi) {}
  ~HookGuard() {
    env_.mem.on_address = address_;
    env_.on_cycle = cycle_;
    env_.on_axi = axi_;
  }
  Env& env_;
  std::function<void(const BurstRecord&)> address_;
  std::function<void()> cycle_;
  std::function<void(const AxiReq&, const AxiRsp&, bool)> axi_;
};

// Cycles of the last W beat of every write burst and the last R beat of
// every read burst. Both come in address order, so entry i belongs to
// entry i of the AW or AR log since the last clear.
struct BurstEnds {
  explicit BurstEnds(Env& env) : env_(env), chained_(env.on_axi) {
    env.on_axi = [this](const AxiReq& req, const AxiRsp& rsp, bool rst_n) {
      if (chained_) chained_(req, rsp, rst_n);
      if (!rst_n) return;
      if (req.wvalid && rsp.wready && req.wlast) w_last.push_back(env_.cycle());
      if (rsp.rvalid && req.rready && rsp.rlast) r_last.push_back(env_.cycle());
    };
  }
  void clear() {
    w_last.clear();
    r_last.clear();
    env_.mem.clear_logs();
  }
  Env& env_;
  std::function<void(const AxiReq&, const AxiRsp&, bool)> chained_;
  std::vector<uint64_t> w_last, r_last;
};

bool touches(const BurstRecord& burst, uint64_t lo, uint64_t hi) {
  return burst.addr < hi && burst.addr + uint64_t{kBeatBytes} * burst.beats > lo;
}

// Positions in the log of the bursts that touch [lo, hi).
std::vector<size_t> bursts_in(const std::vector<BurstRecord>& log, uint64_t lo, uint64_t hi) {
  std::vector<size_t> found;
  for (size_t i = 0; i < log.size(); ++i) {
    if (touches(log[i], lo, hi)) found.push_back(i);
  }
  return found;
}

// Cycle of the first address into [lo, hi) at or after from, or 0.
uint64_t first_address(const std::vector<BurstRecord>& log, uint64_t lo, uint64_t hi, uint64_t from = 0) {
  for (const auto& burst : log) {
    if (burst.cycle >= from && touches(burst, lo, hi)) return burst.cycle;
  }
  return 0;
}

// Cycle of the last B response to a write into [lo, hi), or 0.
uint64_t last_response(const Env& env, uint64_t lo, uint64_t hi) {
  uint64_t last = 0;
  for (const auto& b : env.mem.b_log()) {
    if (b.addr < hi && b.addr + uint64_t{kBeatBytes} * b.beats > lo) last = std::max(last, b.response_cycle);
  }
  return last;
}

// Every ready high and a fixed latency, so a run repeats cycle for cycle
// after a reset with the same seeds.
void steady_bus(Harness& h, unsigned latency) {
  AxiMemConfig& c = h.env.mem.config();
  c.ar_ready_pct = c.aw_ready_pct = c.w_ready_pct = 100;
  c.r_valid_pct = c.b_valid_pct = 100;
  c.r_lat_min = c.r_lat_max = latency;
  c.b_lat_min = c.b_lat_max = latency;
}

// Stores lines [first, first + count) of one class window to the output
// entry at offset, on the block and the model, so that a memory compare
// also covers the scratchpad.
void dump_lines(Harness& h, const Layout& layout, unsigned cls, uint32_t first, uint32_t count, uint64_t offset) {
  Program p;
  p.store(0, kEntryOut, offset, count * SNR_LINE_BYTES, count * SNR_LINE_BYTES, 1, first, 1);
  p.end();
  const bool train = cls == SNR_CLASS_TRAIN;
  const uint64_t image = train ? kTrainImage + 0x6000 : kInferImage + 0x6000;
  h.mem_load(image, p.image());
  const uint64_t slot =
      h.submit(cls, descriptor(train ? layout.train_prog + 32 : layout.infer_prog + 32, static_cast<uint16_t>(p.size()),
                               image, true));
  h.wait_jobs(400000);
  h.model.run_all();
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "scratchpad dump job");
}

void load_versioned(Harness& h) {
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry) {
    h.mem_load(versioned_base(entry, 0), random_bytes(h.rng, kVersionedSize));
    h.mem_load(versioned_base(entry, 1), random_bytes(h.rng, kVersionedSize));
  }
}

// HELD OP AHEAD OF AN INFERENCE OP
enum class Held { kStore, kLoad, kAbort };

void held_op(Harness& h, Held variant) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  BurstEnds ends(h.env);
  ends.clear();
  steady_bus(h, 30);
  load_versioned(h);
  h.mem_load(kScratch0 + 0x60000, random_bytes(h.rng, 0x8000));
  h.mem_load(kScratch0 + 0x70000, random_bytes(h.rng, 0x2000));

  // Training program. The held op is the short store (two bursts into the
  // working-copy shadow) or the short load (two bursts). Behind the held
  // store, the long load is issuing when the doorbell rings.
  const bool load_held = variant == Held::kLoad;
  const uint32_t la = layout.train_data, lb = la + 64, lc = lb + 128;
  const uint64_t shadow = versioned_base(kEntryWork, 1);
  const uint64_t held_lo = load_held ? kScratch0 + 0x67000 : shadow;
  const uint64_t held_hi = held_lo + 512;
  const uint64_t out = 0x60000;
  Program t;
  t.load(0, kEntryIn, 0x60000, 256, 256, 8, la, 4);
  if (load_held) {
    t.load(0, kEntryIn, 0x67000, 256, 256, 2, lc, 4);
    t.store(kWaitLoad, kEntryWork, 0, 256, 256, 2, lc, 4);
  } else {
    t.store(kWaitLoad, kEntryWork, 0, 256, 256, 2, la, 4);
  }
  t.load(0, kEntryIn, 0x62000, 256, 256, 32, lb, 4);
  t.store(kWaitLoad, kEntryOut, out, 256, 256, 32, lb, 4);
  t.store(0, kEntryOut, out + 0x2000, 256, 256, 8, la, 4);
  t.commit();
  if (load_held) {
    h.env.mem.add_delay(held_lo, held_hi, kSlowResponse, 0);
  } else {
    h.env.mem.add_delay(held_lo, held_hi, 0, kSlowResponse);
  }

  // Inference program: a load and the store of its output.
  const uint32_t li = layout.infer_data;
  Program inf;
  inf.load(0, kEntryIn, 0x70000, 256, 256, 4, li, 4);
  inf.store(kWaitLoad, kEntryOut, 0x70000, 256, 256, 4, li, 4);
  inf.end();

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, t, layout.train_prog, kTrainImage);
  h.model.start_job(snr::CLS_TRAIN);

  // The doorbell rings once the held op has sent its last beat or address.
  auto held_sent = [&] {
    if (load_held) return bursts_in(h.env.mem.ar_log(), held_lo, held_hi).size() == 2;
    const auto found = bursts_in(h.env.mem.aw_log(), held_lo, held_hi);
    return found.size() == 2 && ends.w_last.size() > found.back();
  };
  h.env.wait_until(held_sent, 200000, "the held op's last burst");
  const uint64_t sent_cycle = h.env.cycle();
  h.env.axil.set_max_delay(0);
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, inf, layout.infer_prog, kInferImage);
  const uint64_t doorbell = h.last_write_cycle();
  h.env.axil.set_max_delay(3);

  const unsigned abort_after = 2;  // the first load and the held store complete
  if (variant == Held::kAbort) {
    h.env.wait_until([&] { return first_address(h.env.mem.ar_log(), kScratch0 + 0x70000, kScratch0 + 0x71000) != 0; },
                     200000, "the inference load");
    h.model.request_abort(snr::AbortTiming::kBeforeFlip, abort_after);
    h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  }
  h.wait_jobs(2000000);

  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);

  // The case is reached only if the inference op was taken while the held
  // training op still waited for its responses.
  uint64_t held_done = last_response(h.env, held_lo, held_hi);
  if (load_held) {
    const auto found = bursts_in(h.env.mem.ar_log(), held_lo, held_hi);
    held_done = !found.empty() && found.back() < ends.r_last.size() ? ends.r_last[found.back()] : 0;
  }
  const uint64_t infer_store = first_address(h.env.mem.aw_log(), kScratch1 + 0x70000, kScratch1 + 0x71000);
  const uint64_t infer_load = first_address(h.env.mem.ar_log(), kScratch0 + 0x70000, kScratch0 + 0x72000);
  char text[240];
  std::snprintf(text, sizeof text,
                "held op's last burst sent at %llu, doorbell at %llu, inference load at %llu, inference store at %llu, "
                "held op's last response at %llu",
                static_cast<unsigned long long>(sent_cycle), static_cast<unsigned long long>(doorbell),
                static_cast<unsigned long long>(infer_load), static_cast<unsigned long long>(infer_store),
                static_cast<unsigned long long>(held_done));
  h.note(text);
  std::printf("  %s\n", text);
  h.expect(held_done > doorbell, "the held op's last response came after the doorbell");
  switch (variant) {
    case Held::kStore:
    case Held::kAbort:
      h.expect(infer_store != 0 && infer_store < held_done, "the inference store was sent while the training store was held");
      break;
    case Held::kLoad:
      // Reads return in order, so the inference load follows the held
      // load's data and can meet only its last lines on their way to the
      // scratchpad.
      h.expect(infer_load != 0, "the inference load was sent");
      break;
  }

  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  if (variant == Held::kAbort) {
    h.expect_status(step, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted training job");
    h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the abort");
    h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the abort");
    // The long load may have moved part of its rows before its stop, and
    // its lines are left unspecified.
    const uint64_t loaded = h.stat(SNR_STAT_BYTES_LOADED);
    const uint64_t model_loaded = h.model.stats[snr::STAT_BYTES_LOADED];
    h.expect(loaded >= model_loaded && loaded <= model_loaded + 32 * 256,
             "BYTES_LOADED " + std::to_string(loaded) + " outside [" + std::to_string(model_loaded) + ", " +
                 std::to_string(model_loaded + 32 * 256) + "]");
    h.expect_eq(h.stat(SNR_STAT_BYTES_STORED), h.model.stats[snr::STAT_BYTES_STORED], "BYTES_STORED");
    dump_lines(h, layout, SNR_CLASS_TRAIN, la, 32, 0x40000);
    dump_lines(h, layout, SNR_CLASS_INFER, li, 16, 0x48000);
    h.finish(false);
    return;
  }
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training job");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 1u << kEntryWork, "committed bits after the step");
  // Only lines that the jobs wrote, because the scratchpad starts unknown.
  dump_lines(h, layout, SNR_CLASS_TRAIN, la, 32, 0x40000);
  dump_lines(h, layout, SNR_CLASS_TRAIN, lb, 128, 0x42000);
  if (load_held) dump_lines(h, layout, SNR_CLASS_TRAIN, lc, 8, 0x44000);
  dump_lines(h, layout, SNR_CLASS_INFER, li, 16, 0x48000);
  h.finish();
}

// DOORBELL SWEEPS
// Training: a long load L0 of 64 bursts, a second load L1 of 8 bursts
// behind it on the same engine, and the stores of both. Inference: a short
// load and its store. Job A rings when L0 has sent `first_at` bursts. Job B
// rings so that its tail write is taken at cycle mark + offset, where the
// mark is an event that a run without job B finds on the bus. Every run
// starts from reset with the same seeds and makes no register access
// between the two doorbells, so each run repeats the first cycle for cycle
// up to job B.
constexpr uint64_t kL0 = 0x20000, kL1 = 0x28000, kInf = 0x2C000;
constexpr uint32_t kL0Bytes = 64 * 256, kL1Bytes = 8 * 256;

using MarkFinder = std::function<uint64_t(const Harness&)>;

struct Sweep {
  uint64_t bus_seed = 0;
  bool loaded = false;
  uint64_t write_delay = 0;  // tail write start to its address handshake
  uint64_t mark = 0;  // from the run's first cycle after reset
  uint64_t status_answer = 0;  // B handshake of job A's status write, likewise
};

struct SweepRun {
  uint64_t doorbell = 0;  // address handshake of job B's tail write
  uint64_t reissued = 0;  // first L0 burst sent after job A's status write
  // Both count from the run's first cycle after reset.
  bool ok = true;
};

uint64_t status_write(const Harness& h, uint64_t from = 0) {
  return first_address(h.env.mem.aw_log(), kInferRing, kInferRing + (SNR_DESC_BYTES << kRingLog2), from);
}

SweepRun sweep_run(Harness& h, Sweep& sweep, unsigned first_at, const MarkFinder& find_mark, bool second, int64_t offset) {
  SweepRun run;
  h.reset();
  h.env.mem.reseed(sweep.bus_seed);
  h.env.axil.reseed(sweep.bus_seed + 1);
  h.env.mem.clear_logs();
  h.env.axil.set_max_delay(0);
  const uint64_t origin = h.env.cycle();
  const Layout layout = common_setup(h);
  steady_bus(h, 24);
  if (!sweep.loaded) {
    h.mem_load(kScratch0 + kL0, random_bytes(h.rng, kL0Bytes));
    h.mem_load(kScratch0 + kL1, random_bytes(h.rng, kL1Bytes));
    h.mem_load(kScratch0 + kInf, random_bytes(h.rng, 512));
    sweep.loaded = true;
  }
  const uint32_t l0 = layout.train_data, l1 = l0 + 256, li = layout.infer_data;
  Program t;
  t.load(0, kEntryIn, kL0, 256, 256, 64, l0, 4);
  t.load(0, kEntryIn, kL1, 256, 256, 8, l1, 4);
  t.store(kWaitLoad, kEntryOut, kL0, 256, 256, 64, l0, 4);
  t.store(0, kEntryOut, kL1, 256, 256, 8, l1, 4);
  t.end();
  Program inf;
  inf.load(0, kEntryIn, kInf, 256, 256, 2, li, 4);
  inf.store(kWaitLoad, kEntryOut, kInf, 256, 256, 2, li, 4);
  inf.end();
  h.mem_load(kInferImage, inf.image());
  h.note_program("inference program", inf);
  const snr_desc_t desc = descriptor(layout.infer_prog, static_cast<uint16_t>(inf.size()), kInferImage, false);

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, t, layout.train_prog, kTrainImage);
  h.model.start_job(snr::CLS_TRAIN);
  const uint64_t l0_lo = kScratch0 + kL0, l0_hi = l0_lo + kL0Bytes;
  h.env.wait_until([&] { return bursts_in(h.env.mem.ar_log(), l0_lo, l0_hi).size() >= first_at; }, 400000,
                   "the training load's first bursts");
  const uint64_t before = h.env.cycle();
  const uint64_t job_a = h.submit(SNR_CLASS_INFER, desc);

  uint64_t job_b = 0;
  if (!second) {
    sweep.write_delay = h.last_write_cycle() - before;
    h.env.wait_until([&] { return find_mark(h) != 0; }, 400000, "the event the sweep counts from");
    sweep.mark = find_mark(h) - origin;
  } else {
    const int64_t start =
        static_cast<int64_t>(origin + sweep.mark) + offset - static_cast<int64_t>(sweep.write_delay);
    if (start > static_cast<int64_t>(h.env.cycle())) h.env.step(static_cast<uint64_t>(start) - h.env.cycle());
    job_b = h.submit(SNR_CLASS_INFER, desc);
    run.doorbell = h.last_write_cycle() - origin;
  }
  h.wait_jobs(2000000);
  h.env.axil.set_max_delay(3);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  if (second) {
    h.model.start_job(snr::CLS_INFER);
    h.model.run_job(snr::CLS_INFER);
  }
  h.model.run_job(snr::CLS_TRAIN);
  const uint64_t status_a = status_write(h);
  const uint64_t reissued = status_a ? first_address(h.env.mem.ar_log(), l0_lo, l0_hi, status_a) : 0;
  run.reissued = reissued ? reissued - origin : 0;
  if (!second) sweep.status_answer = last_response(h.env, kInferRing, kInferRing + (SNR_DESC_BYTES << kRingLog2)) - origin;

  const std::string name = second ? "job B taken at mark " + std::to_string(offset) : "run without job B";
  const unsigned failures = h.failures();
  h.expect_status(step, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": training job");
  h.expect_status(job_a, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": inference job A");
  if (job_b) h.expect_status(job_b, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": inference job B");
  if (second && run.doorbell != sweep.mark + offset)
    h.note(name + ": tail write taken at " + std::to_string(run.doorbell) + ", not at " + std::to_string(sweep.mark + offset));

  // No burst of a training load is sent twice, and each load reads its
  // rows exactly once in all.
  const std::pair<uint64_t, uint64_t> loads[] = {{l0_lo, l0_hi}, {kScratch0 + kL1, kScratch0 + kL1 + kL1Bytes}};
  for (const auto& range : loads) {
    std::map<uint64_t, unsigned> seen;
    uint64_t bytes = 0;
    for (size_t i : bursts_in(h.env.mem.ar_log(), range.first, range.second)) {
      const BurstRecord& burst = h.env.mem.ar_log()[i];
      ++seen[burst.addr];
      bytes += uint64_t{kBeatBytes} * burst.beats;
    }
    for (const auto& entry : seen) {
      if (entry.second > 1)
        h.expect(false, name + ": read burst " + hex32(entry.first) + " sent " + std::to_string(entry.second) + " times");
    }
    h.expect_eq(bytes, range.second - range.first, name + ": bytes read by the training load at " + hex32(range.first));
  }
  // Ops of one engine, resent or not, send their bursts in program order.
  const auto l0_bursts = bursts_in(h.env.mem.ar_log(), l0_lo, l0_hi);
  const auto l1_bursts = bursts_in(h.env.mem.ar_log(), kScratch0 + kL1, kScratch0 + kL1 + kL1Bytes);
  h.expect(!l0_bursts.empty() && !l1_bursts.empty() && l1_bursts.front() > l0_bursts.back(),
           name + ": a burst of L1 was sent before the last burst of L0");
  h.expect_eq(h.stat(SNR_STAT_BYTES_LOADED), h.model.stats[snr::STAT_BYTES_LOADED], name + ": BYTES_LOADED");
  h.compare_memory(name);
  h.compare_registers(true);
  run.ok = h.failures() == failures;

  // A failing run leaves its own differences behind it, not in later runs.
  for (uint64_t page : h.env.mem.pages()) {
    std::vector<uint8_t> bytes(kPageBytes);
    h.env.mem.read(page, bytes.data(), bytes.size());
    h.model.mem.write(page, bytes.data(), bytes.size());
  }
  return run;
}

void sweep(Harness& h, unsigned first_at, const MarkFinder& find_mark, int64_t from, int64_t to, const char* what) {
  Sweep s;
  s.bus_seed = h.rng();
  const SweepRun base = sweep_run(h, s, first_at, find_mark, false, 0);
  h.expect(base.ok, "the run without job B matches the model");
  std::printf("  %s: mark at cycle %llu, job A's status write answered at %llu, L0 sent again at %llu\n", what,
              static_cast<unsigned long long>(s.mark), static_cast<unsigned long long>(s.status_answer),
              static_cast<unsigned long long>(base.reissued));
  unsigned failed = 0;
  for (int64_t offset = from; offset <= to; ++offset) {
    SweepRun run;
    const uint64_t start = h.env.cycle();
    try {
      run = sweep_run(h, s, first_at, find_mark, true, offset);
    } catch (const TestFailure&) {
      // An assertion ends the test, so the run that fired it is named here.
      h.note("the run with job B taken at mark " + std::to_string(offset) + " (cycle " + std::to_string(s.mark + offset) +
             " of the run, mark at " + std::to_string(s.mark) + ") stopped at absolute cycle " +
             std::to_string(h.env.cycle()) + ", the run began at " + std::to_string(start));
      throw;
    }
    failed += !run.ok;
    const bool before_b = run.reissued != 0 && run.reissued < run.doorbell;
    char text[200];
    std::snprintf(text, sizeof text, "offset %+lld: tail write at %llu, L0 resent %s job B's tail write, %s",
                  static_cast<long long>(offset), static_cast<unsigned long long>(run.doorbell),
                  before_b ? "before" : "after", run.ok ? "matches" : "FAILS");
    std::printf("  %s\n", text);
    if (!run.ok) h.note(text);
  }
  h.note(std::to_string(failed) + " of " + std::to_string(to - from + 1) + " doorbell offsets failed");
}

}  // namespace

// Row 13: an inference op taken behind a training op that has sent every
// burst and waits for slow responses must not be stopped.
SNR_TEST(engines_held_store, kGroupSmall, 4000000) { held_op(h, Held::kStore); }
SNR_TEST(engines_held_load, kGroupSmall, 4000000) { held_op(h, Held::kLoad); }
SNR_TEST(engines_held_abort, kGroupSmall, 4000000) { held_op(h, Held::kAbort); }

// Training resumes while one of its stores still waits for write responses.
// Write responses return in order, so an inference job, whose status write
// follows the held store's bursts, cannot end while they are out. The held
// store is therefore the resent one: job A stops S1 at its eighth burst,
// and after the resume the last two bursts of S1 are answered 2,500 cycles
// late. S2 is taken behind the held S1 and must send its bursts, and job B
// then stops S2 while S1 is still held.
SNR_TEST(engines_held_resume, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  BurstEnds ends(h.env);
  ends.clear();
  steady_bus(h, 30);
  load_versioned(h);
  h.mem_load(kScratch0 + 0x60000, random_bytes(h.rng, 0x2000));
  h.mem_load(kScratch0 + 0x70000, random_bytes(h.rng, 0x1000));

  const uint32_t la = layout.train_data, li = layout.infer_data;
  const uint64_t s1 = kScratch1 + 0x60000, s2 = kScratch1 + 0x64000;
  Program t;
  t.load(0, kEntryIn, 0x60000, 256, 256, 32, la, 4);
  t.store(kWaitLoad, kEntryOut, 0x60000, 256, 256, 32, la, 4);
  t.store(0, kEntryOut, 0x64000, 256, 256, 32, la, 4);
  t.store(0, kEntryWork, 0, 256, 256, 2, la, 4);
  t.commit();
  Program inf;
  inf.load(0, kEntryIn, 0x70000, 256, 256, 4, li, 4);
  inf.store(kWaitLoad, kEntryOut, 0x70000, 256, 256, 4, li, 4);
  inf.end();
  h.mem_load(kInferImage, inf.image());
  h.note_program("inference program", inf);
  const snr_desc_t desc = descriptor(layout.infer_prog, static_cast<uint16_t>(inf.size()), kInferImage, true);
  h.env.mem.add_delay(s1 + 0x1E00, s1 + 0x2000, 0, kSlowResponse);

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, t, layout.train_prog, kTrainImage);
  h.model.start_job(snr::CLS_TRAIN);
  h.env.wait_until([&] { return bursts_in(h.env.mem.aw_log(), s1, s1 + 0x2000).size() >= 8; }, 200000, "S1's eighth burst");
  const uint64_t job_a = h.submit(SNR_CLASS_INFER, desc);
  const uint64_t doorbell_a = h.last_write_cycle();
  h.wait_head(SNR_CLASS_INFER, h.tail(SNR_CLASS_INFER), 200000);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);

  // S2 has sent four bursts behind the held S1.
  h.env.wait_until([&] { return bursts_in(h.env.mem.aw_log(), s2, s2 + 0x2000).size() >= 4; }, 200000, "S2's fourth burst");
  const uint64_t job_b = h.submit(SNR_CLASS_INFER, desc);
  const uint64_t doorbell_b = h.last_write_cycle();
  h.wait_jobs(2000000);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);

  const uint64_t s1_done = last_response(h.env, s1, s1 + 0x2000);
  const uint64_t s1_last = h.env.mem.aw_log()[bursts_in(h.env.mem.aw_log(), s1, s1 + 0x2000).back()].cycle;
  const uint64_t s2_first = first_address(h.env.mem.aw_log(), s2, s2 + 0x2000);
  const uint64_t status_a = first_address(h.env.mem.aw_log(), kInferRing, kInferRing + 0x100);
  char text[240];
  std::snprintf(text, sizeof text,
                "job A rang at %llu and wrote its status at %llu, S1's last burst at %llu, S2's first at %llu, "
                "job B rang at %llu, S1's last response at %llu",
                static_cast<unsigned long long>(doorbell_a), static_cast<unsigned long long>(status_a),
                static_cast<unsigned long long>(s1_last), static_cast<unsigned long long>(s2_first),
                static_cast<unsigned long long>(doorbell_b), static_cast<unsigned long long>(s1_done));
  h.note(text);
  std::printf("  %s\n", text);
  h.expect(status_a != 0 && status_a < s1_last, "S1 was resent after job A ended");
  h.expect(s2_first > s1_last && s2_first < s1_done, "S2 was sent while the resent S1 waited for its responses");
  h.expect(doorbell_b < s1_done, "job B rang while S1 was held");

  h.expect_status(job_a, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job A");
  h.expect_status(job_b, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job B");
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training job");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 1u << kEntryWork, "committed bits after the step");
  dump_lines(h, layout, SNR_CLASS_TRAIN, la, 128, 0x40000);
  dump_lines(h, layout, SNR_CLASS_INFER, li, 16, 0x48000);
  h.finish();
}

// Row 14: L0 is stopped at burst 24 by job A and sent again when job A
// ends. Job B rings in each cycle around the resend, so some runs stop L0
// again before its first burst; it must then keep its start index. The
// edge run rings job B in the cycle of job A's head advance, 13 cycles
// ahead of the resend, where the record order once went wrong.
namespace {

uint64_t l0_resent(const Harness& h) {
  const uint64_t status = status_write(h);
  return status ? first_address(h.env.mem.ar_log(), kScratch0 + kL0, kScratch0 + kL0 + kL0Bytes, status) : 0;
}

}  // namespace

SNR_TEST(engines_restop_sweep, kGroupSmall, 40000000) { sweep(h, 24, l0_resent, -30, 1, "L0 resent after job A"); }
SNR_TEST(engines_restop_edge_s1, kGroupSmall, 40000000) { sweep(h, 24, l0_resent, -13, -13, "L0 resent after job A"); }

// Two stopped ops on one engine. Job A stops L0 at burst 24 while L1 waits
// behind it, and job B rings in each cycle around the end of the resent
// L0's bursts, where the engine takes L1.
SNR_TEST(engines_two_stopped_sweep, kGroupSmall, 40000000) {
  const MarkFinder last_l0 = [](const Harness& hh) {
    const uint64_t status = status_write(hh);
    if (!status) return uint64_t{0};
    uint64_t bytes = 0;
    for (const auto& burst : hh.env.mem.ar_log()) {
      if (!touches(burst, kScratch0 + kL0, kScratch0 + kL0 + kL0Bytes)) continue;
      bytes += uint64_t{kBeatBytes} * burst.beats;
      if (bytes == kL0Bytes) return burst.cycle >= status ? burst.cycle : uint64_t{0};
    }
    return uint64_t{0};
  };
  sweep(h, 24, last_l0, -20, 12, "last L0 burst after job A");
}

namespace {

// ORDER OF A LOAD AND A STORE
// Lines a to c and memory x, y, z, w of the output entry, all met by a
// load and a store on different engines:
//   load a <- in; store x <- a      store reads the line a load wrote
//   load b <- x                     load reads the bytes a store wrote
//   load c <- y; store y <- b       store overwrites bytes a load read
//   store z <- c; load c <- in2     load overwrites a line a store read
//   store w <- c
// With `ordered` each later op carries the wait bit of the earlier op's
// engine, or follows an op that does.
Program order_program(uint32_t base, uint64_t in, uint64_t out, bool ordered) {
  const uint32_t a = base, b = base + 8, c = base + 16;
  const uint8_t after_load = ordered ? kWaitLoad : 0, after_store = ordered ? kWaitStore : 0;
  Program p;
  p.load(0, kEntryIn, in, 64, 64, 8, a, 1);
  p.store(after_load, kEntryOut, out, 64, 64, 8, a, 1);
  p.load(after_store, kEntryOut, out, 64, 64, 8, b, 1);
  p.load(0, kEntryOut, out + 0x400, 64, 64, 8, c, 1);
  p.store(after_load, kEntryOut, out + 0x400, 64, 64, 8, b, 1);
  p.store(0, kEntryOut, out + 0x800, 64, 64, 8, c, 1);
  p.load(after_store, kEntryIn, in + 0x400, 64, 64, 8, c, 1);
  p.store(after_load, kEntryOut, out + 0xC00, 64, 64, 8, c, 1);
  p.end();
  return p;
}

}  // namespace

// The program with its wait bits, in both classes, with write responses
// and read data of the shared bytes slow enough that an op run out of
// order would read or leave the wrong bytes.
SNR_TEST(engines_order_wait, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  for (unsigned cls = SNR_CLASS_TRAIN; cls <= SNR_CLASS_INFER; ++cls) {
    const bool train = cls == SNR_CLASS_TRAIN;
    const std::string name = train ? "training" : "inference";
    const uint64_t in = 0x58000 + 0x1000ull * cls, out = 0x50000 + 0x1000ull * cls;
    const uint32_t base = train ? layout.train_data : layout.infer_data;
    h.mem_load(kScratch0 + in, random_bytes(h.rng, 0x800));
    h.mem_load(kScratch1 + out, random_bytes(h.rng, 0x1000));
    h.env.mem.add_delay(kScratch1 + out, kScratch1 + out + 0x1000, 300, 600);
    const Program p = order_program(base, in, out, true);
    const uint64_t slot = run_program(h, cls, p, train ? layout.train_prog : layout.infer_prog,
                                      train ? kTrainImage : kInferImage, 400000);
    h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + " job");
    h.env.mem.clear_delays();
    dump_lines(h, layout, cls, base, 24, 0x40000 + 0x1000ull * cls);
  }
  h.finish();
}

namespace {

// A model of its own, set up like common_setup, for programs that are only
// checked and never run on the block.
struct ModelOnly {
  explicit ModelOnly(const BuildParams& build) : model(snr::Build{build.array, build.spad_bytes, build.vec_lanes}) {
    const uint32_t lines = build.lines();
    write(SNR_REG_RING_BASE_LO(SNR_CLASS_TRAIN), static_cast<uint32_t>(kTrainRing));
    write(SNR_REG_RING_SIZE(SNR_CLASS_TRAIN), kRingLog2);
    write(SNR_REG_RING_BASE_LO(SNR_CLASS_INFER), static_cast<uint32_t>(kInferRing));
    write(SNR_REG_RING_SIZE(SNR_CLASS_INFER), kRingLog2);
    write(SNR_REG_CFG_TWIN_BASE, 0);
    write(SNR_REG_CFG_TWIN_LIMIT, lines / 4 * 3);
    write(SNR_REG_INF_WIN_BASE, lines / 4 * 3);
    write(SNR_REG_INF_WIN_LIMIT, lines);
    model.tt_program(kEntryIn, SNR_TT_KIND_SCRATCH, kScratch0, 0, kScratchSize);
    model.tt_program(kEntryOut, SNR_TT_KIND_SCRATCH, kScratch1, 0, kScratchSize);
    model.hazard_log = &hazards;
  }
  void write(uint32_t offset, uint32_t value) { model.reg_write(offset, value); }

  // Runs one training job of the program and returns its hazards.
  std::vector<snr::Hazard> check(const Program& program) {
    hazards.clear();
    const auto image = program.image();
    std::copy(image.begin(), image.end(), model.spad.begin());
    const snr::Ring& ring = model.ring[snr::CLS_TRAIN];
    const snr_desc_t desc = descriptor(0, 0, 0, false);
    model.mem.write(ring.slot_addr(ring.tail), &desc, sizeof desc);
    write(SNR_REG_RING_TAIL(SNR_CLASS_TRAIN), (ring.tail + 1) & ring.ptr_mask());
    model.run_all();
    return hazards;
  }

  snr::Model model;
  std::vector<snr::Hazard> hazards;
};

}  // namespace

// Each pair of the ordering program without its wait bit is a hazard that
// the model reports, on the line or byte they share, and the same pair
// with the bit, or ordered through an op between them, is not.
SNR_TEST(engines_order_hazard, kGroupSmall, 100000) {
  ModelOnly m(h.build);
  const uint32_t a = 128, b = 136, c = 144, g = 160;
  const uint64_t in = 0x58000, out = 0x50000;
  struct Pair {
    const char* name;
    bool memory;
    uint64_t where;
    std::function<void(Program&, uint8_t)> ops;  // the wait bit of the later op
  };
  const Pair pairs[] = {
      {"store reads the line a load wrote", false, a,
       [&](Program& p, uint8_t bit) {
         p.load(0, kEntryIn, in, 64, 64, 8, a, 1);
         p.store(bit ? kWaitLoad : 0, kEntryOut, out, 64, 64, 8, a, 1);
       }},
      {"load reads the bytes a store wrote", true, kScratch1 + out,
       [&](Program& p, uint8_t bit) {
         p.store(0, kEntryOut, out, 64, 64, 8, a, 1);
         p.load(bit ? kWaitStore : 0, kEntryOut, out, 64, 64, 8, b, 1);
       }},
      {"store overwrites the bytes a load read", true, kScratch1 + out + 0x400,
       [&](Program& p, uint8_t bit) {
         p.load(0, kEntryOut, out + 0x400, 64, 64, 8, c, 1);
         p.store(bit ? kWaitLoad : 0, kEntryOut, out + 0x400, 64, 64, 8, b, 1);
       }},
      {"load overwrites the line a store read", false, c,
       [&](Program& p, uint8_t bit) {
         p.store(0, kEntryOut, out + 0x800, 64, 64, 8, c, 1);
         p.load(bit ? kWaitStore : 0, kEntryIn, in + 0x400, 64, 64, 8, c, 1);
       }},
  };
  for (const Pair& pair : pairs) {
    for (const bool bit : {false, true}) {
      Program p;
      pair.ops(p, bit);
      p.end();
      const auto found = m.check(p);
      const std::string name = std::string(pair.name) + (bit ? ", with the wait bit" : ", without the wait bit");
      if (bit) {
        h.expect(found.empty(), name + ": " + (found.empty() ? "" : found.front().message()));
        continue;
      }
      h.expect(found.size() == 1, name + ": " + std::to_string(found.size()) + " hazards reported, expected 1");
      if (found.empty()) continue;
      const snr::Hazard& hazard = found.front();
      h.expect(hazard.memory == pair.memory, name + ": reported on the wrong side: " + hazard.message());
      h.expect_eq(hazard.where, pair.where, name + ": line or byte of the hazard");
      h.expect(hazard.op[0] == 0 && hazard.op[1] == 1, name + ": ops of the hazard: " + hazard.message());
      std::printf("  %s: %s\n", name.c_str(), hazard.message().c_str());
    }
  }

  // The whole ordering program, with and without its bits.
  const auto ordered = m.check(order_program(a, in, out, true));
  h.expect(ordered.empty(), "ordering program with its wait bits: " + (ordered.empty() ? "" : ordered.front().message()));
  const auto unordered = m.check(order_program(a, in, out, false));
  h.expect(unordered.size() >= 4, "ordering program without its wait bits: " + std::to_string(unordered.size()) +
                                      " hazards, expected at least 4");

  // Ordered through an op between them, or by their own engine.
  GemmArgs gemm;
  gemm.m = gemm.n = gemm.k = 8;
  gemm.m0 = 1;
  gemm.out_fmt = SNR_FMT_INT16;
  gemm.a = ref(g, 1, SNR_FMT_INT16);
  gemm.b = ref(g + 8, 1, SNR_FMT_INT16);
  gemm.c = ref(g + 16, 1, SNR_FMT_INT16);
  Program through;
  through.store(0, kEntryOut, out, 64, 64, 8, a, 1);
  through.gemm(kWaitStore, gemm);
  through.load(kWaitGemm, kEntryOut, out, 64, 64, 8, b, 1);
  through.end();
  const auto via_gemm = m.check(through);
  h.expect(via_gemm.empty(), "store, GEMM waiting on the store engine, load waiting on the GEMM: " +
                                 (via_gemm.empty() ? "" : via_gemm.front().message()));
  Program same;
  same.load(0, kEntryIn, in, 64, 64, 8, a, 1);
  same.load(0, kEntryIn, in + 0x400, 64, 64, 8, a, 1);
  same.store(0, kEntryOut, out, 64, 64, 8, b, 1);
  same.store(0, kEntryOut, out, 64, 64, 8, c, 1);
  same.end();
  const auto same_engine = m.check(same);
  h.expect(same_engine.empty(), "two loads into one line, two stores to one range: " +
                                    (same_engine.empty() ? "" : same_engine.front().message()));
  // Without the log the model stops the job at the hazard, which fails a test.
  m.model.hazard_log = nullptr;
  bool thrown = false;
  try {
    Program p;
    pairs[1].ops(p, 0);
    p.end();
    m.check(p);
  } catch (const snr::ProgramHazard&) {
    thrown = true;
  }
  h.expect(thrown, "a hazard without the log throws ProgramHazard");
}

}  // namespace tb

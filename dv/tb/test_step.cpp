#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>

#include "step_case.h"
#include "step_program.h"
#include "tests.h"

namespace tb {

namespace {

// MEMORY MAP BESIDE THE STEP
// The step image brings its own training ring, program image and tensor
// entries. The inference ring, its program images and its output entry are
// placed where the step leaves room.
constexpr uint64_t kStepInferRing = 0x0002'0000;
constexpr uint64_t kStepInferImages = 0x0003'0000;  // one 4 KiB page per job
constexpr unsigned kStepInferRingLog2 = 2;
constexpr unsigned kEntryInferOut = 60;
constexpr unsigned kMaxInferJobs = 32;

// Adapters the inference jobs read, as factor pairs of one projection.
constexpr const char* kAdapters[][2] = {{"q_a", "q_b"}, {"k_a", "k_b"}, {"v_a", "v_b"}, {"o_a", "o_b"}};

uint64_t round_up(uint64_t value, uint64_t to) { return (value + to - 1) / to * to; }

// The case folder is found from the working folder upwards, so the binary
// runs from the repository root as well as from dv/tb.
std::string case_dir(const std::string& name) {
  if (const char* dir = std::getenv("SNR_STEP_CASES")) return std::string(dir) + "/" + name;
  std::string up;
  for (unsigned level = 0; level < 6; ++level) {
    const std::string dir = up + "dv/tests/cases/step/" + name;
    if (std::ifstream(dir + "/case.txt")) return dir;
    up += "../";
  }
  throw TestFailure("step case '" + name + "' not found above the working folder");
}

snr_desc_t to_desc(const snr::Descriptor& d) {
  const auto bytes = snr::encode(d);
  snr_desc_t desc{};
  std::memcpy(&desc, bytes.data(), sizeof desc);
  return desc;
}

int64_t element(const uint8_t* bytes, unsigned size) {
  uint64_t raw = 0;
  for (unsigned b = 0; b < size; ++b) raw |= uint64_t{bytes[b]} << (8 * b);
  const unsigned shift = 64 - 8 * size;
  return static_cast<int64_t>(raw << shift) >> shift;
}

struct InferJob {
  uint64_t slot = 0;
  unsigned adapter = 0;
  uint64_t out_offset = 0;
  uint64_t out_bytes = 0;
  unsigned out_cols = 0;
  uint64_t doorbell_cycle = 0;
  uint64_t first_data_read = 0;  // cycles from the doorbell to the first AR of its first load
};

// STEP BENCH
// Applies the step image through the harness exactly as a host driver
// would, and keeps what the per-step checks need.
class StepBench {
 public:
  StepBench(Harness& harness, const std::string& case_name)
      : h(harness),
        c(step::load_case(case_dir(case_name))),
        im(step::build_step(c, step::default_plan(model_build(), c.shape, 2), step::default_hyper())) {}

  Harness& h;
  const step::Case c;
  const step::StepImage im;
  uint64_t infer_out = 0;
  std::vector<InferJob> jobs;

  void setup();
  uint64_t post_step(unsigned index);
  InferJob run_infer(unsigned adapter, uint64_t max_cycles);
  void run_model(const std::vector<InferJob>& step_jobs);
  void check_step(unsigned index, uint64_t slot, const std::vector<InferJob>& step_jobs);
  std::string log_line(unsigned index, uint64_t slot);

 private:
  static snr::Build model_build() {
    const BuildParams p = build_params();
    return snr::Build{p.array, p.spad_bytes, p.vec_lanes};
  }
  const step::ParamSlot& param(const std::string& name) const;
  const step::EntrySetup& entry(unsigned index) const;
  Program infer_program(unsigned adapter) const;
  void compare_elements(uint64_t addr, uint64_t count, unsigned size, unsigned cols, const std::string& what);
};

const step::ParamSlot& StepBench::param(const std::string& name) const {
  for (const auto& p : im.params)
    if (p.name == name) return p;
  throw TestFailure("step image has no tensor " + name);
}

const step::EntrySetup& StepBench::entry(unsigned index) const {
  for (const auto& e : im.entries)
    if (e.index == index) return e;
  throw TestFailure("step image has no entry " + std::to_string(index));
}

void StepBench::setup() {
  const step::Plan& plan = im.plan;
  h.reg_write(SNR_REG_IRQ_ENABLE, SNR_IRQ_MASK);
  h.ring_setup(SNR_CLASS_TRAIN, im.ring_base, im.ring_log2);
  h.ring_setup(SNR_CLASS_INFER, kStepInferRing, kStepInferRingLog2);
  h.windows(plan.win_base, plan.win_limit, plan.inf_base, plan.inf_limit);
  h.config(im.hyper.lr, im.hyper.mu, im.hyper.gscale);

  for (const auto& segment : im.memory) h.mem_load(segment.addr, segment.bytes);
  // Stale contents in every shadow region expose a read of the wrong version.
  uint64_t top = kStepInferImages + kMaxInferJobs * 0x1000;
  for (const auto& e : im.entries) {
    top = std::max(top, e.base0 + e.size);
    if (e.kind == SNR_TT_KIND_VERSIONED) {
      top = std::max(top, e.base1 + e.size);
      h.mem_load(e.base1, random_bytes(h.rng, e.size));
    }
  }

  for (const auto& e : im.entries) {
    h.expect_eq(h.tt_program(e.index, e.kind, e.base0, e.base1, e.size), SNR_TT_OK,
                "tensor entry " + std::to_string(e.index) + " programming");
    h.watch(e.base0, e.base0 + e.size, "entry " + std::to_string(e.index) + " region 0");
    if (e.kind == SNR_TT_KIND_VERSIONED) h.watch(e.base1, e.base1 + e.size, "entry " + std::to_string(e.index) + " region 1");
  }
  infer_out = round_up(top, 0x10'0000);
  const uint32_t out_size = static_cast<uint32_t>(kMaxInferJobs * round_up(2ull * c.shape.d * c.shape.d, 4096));
  h.expect_eq(h.tt_program(kEntryInferOut, SNR_TT_KIND_SCRATCH, infer_out, 0, out_size), SNR_TT_OK,
              "inference output entry programming");
  h.watch(infer_out, infer_out + out_size, "inference output entry");
  h.watch(im.ring_base, im.ring_base + (SNR_DESC_BYTES << im.ring_log2), "training ring");
  h.watch(kStepInferRing, kStepInferRing + (SNR_DESC_BYTES << kStepInferRingLog2), "inference ring");
}

uint64_t StepBench::post_step(unsigned index) {
  h.mem_load(im.input_addr, step::step_inputs(c, im, index));
  const uint64_t slot = h.post(SNR_CLASS_TRAIN, to_desc(im.descriptor));
  h.doorbell(SNR_CLASS_TRAIN);
  return slot;
}

// C = a b^T of one adapter, from the working copies the job has pinned, to
// the inference output entry at the offset in argument register 0.
Program StepBench::infer_program(unsigned adapter) const {
  const step::ParamSlot& a = param(kAdapters[adapter][0]);
  const step::ParamSlot& b = param(kAdapters[adapter][1]);
  const uint32_t a_line = im.plan.inf_base + 8;
  const uint32_t b_line = a_line + a.rows;
  const uint32_t c_line = b_line + b.rows;
  const uint16_t c_pitch = static_cast<uint16_t>(row_lines(b.rows, SNR_FMT_INT16));
  if (c_line + a.rows * c_pitch > im.plan.inf_limit) throw TestFailure("inference job does not fit its window");

  Program p;
  const uint32_t factor_row = a.cols * 2;
  p.load(0, static_cast<uint8_t>(a.working_entry), 0, factor_row, factor_row, static_cast<uint16_t>(a.rows), a_line, 1);
  p.load(0, static_cast<uint8_t>(b.working_entry), 0, factor_row, factor_row, static_cast<uint16_t>(b.rows), b_line, 1);
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = static_cast<uint16_t>(a.rows);
  g.n = static_cast<uint16_t>(b.rows);
  g.k = static_cast<uint16_t>(a.cols);
  g.m0 = 1;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = static_cast<uint8_t>(a.wc_frac + b.wc_frac - 16);
  g.a = ref(a_line, 1, SNR_FMT_INT16);
  g.b = ref(b_line, 1, SNR_FMT_INT16);
  g.c = ref(c_line, c_pitch, SNR_FMT_INT16);
  p.gemm(SNR_WAIT_LOAD, g);
  DmaArgs out;
  out.store = true;
  out.entry = kEntryInferOut;
  out.add_arg = true;
  out.arg = 0;
  out.mem_pitch = b.rows * 2;
  out.row_bytes = b.rows * 2;
  out.rows = static_cast<uint16_t>(a.rows);
  out.spad_line = c_line;
  out.spad_pitch = c_pitch;
  p.dma(SNR_WAIT_GEMM, out);
  p.end();
  return p;
}

// Rings the inference doorbell during the step and waits for the job to
// end. The step must still be running and uncommitted then, so the job has
// pinned the versions committed before the step.
InferJob StepBench::run_infer(unsigned adapter, uint64_t max_cycles) {
  if (jobs.size() >= kMaxInferJobs) throw TestFailure("too many inference jobs for the output entry");
  InferJob job;
  job.adapter = adapter;
  const step::ParamSlot& a = param(kAdapters[adapter][0]);
  const step::ParamSlot& b = param(kAdapters[adapter][1]);
  job.out_cols = b.rows;
  job.out_bytes = 2ull * a.rows * b.rows;
  job.out_offset = jobs.size() * round_up(2ull * c.shape.d * c.shape.d, 4096);

  const Program p = infer_program(adapter);
  const uint64_t image = kStepInferImages + 0x1000 * jobs.size();
  h.mem_load(image, p.image());
  h.note_program("inference program", p);
  std::array<uint32_t, 8> args{};
  args[0] = static_cast<uint32_t>(job.out_offset);
  job.slot = h.post(SNR_CLASS_INFER, descriptor(im.plan.inf_base, static_cast<uint16_t>(p.size()), image, true, args));

  const uint32_t train_head = h.head(SNR_CLASS_TRAIN);
  const size_t reads_before = h.env.mem.ar_log().size();
  h.doorbell(SNR_CLASS_INFER);
  job.doorbell_cycle = h.last_write_cycle();
  h.wait_head(SNR_CLASS_INFER, h.tail(SNR_CLASS_INFER), max_cycles);
  const uint32_t state = h.reg_read(SNR_REG_STATE);
  h.expect((state & SNR_STATE_TRAIN_ACTIVE) && h.head(SNR_CLASS_TRAIN) == train_head,
           "inference job " + std::to_string(jobs.size()) + " ended inside the training step");

  const step::EntrySetup& first = entry(a.working_entry);
  const auto& reads = h.env.mem.ar_log();
  for (size_t i = reads_before; i < reads.size(); ++i) {
    const bool hit = (reads[i].addr >= first.base0 && reads[i].addr < first.base0 + first.size) ||
                     (reads[i].addr >= first.base1 && reads[i].addr < first.base1 + first.size);
    if (hit && reads[i].cycle >= job.doorbell_cycle) {
      job.first_data_read = reads[i].cycle - job.doorbell_cycle;
      break;
    }
  }
  jobs.push_back(job);
  return job;
}

// The inference jobs started after the step and before its commit, so the
// model starts the step first and finishes it last.
void StepBench::run_model(const std::vector<InferJob>& step_jobs) {
  h.expect(h.model.start_job(snr::CLS_TRAIN), "model started the training job");
  for (size_t i = 0; i < step_jobs.size(); ++i) {
    h.expect(h.model.start_job(snr::CLS_INFER), "model started inference job " + std::to_string(i));
    h.model.run_job(snr::CLS_INFER);
  }
  h.model.run_job(snr::CLS_TRAIN);
}

void StepBench::compare_elements(uint64_t addr, uint64_t count, unsigned size, unsigned cols, const std::string& what) {
  uint64_t differ = 0, first = 0;
  int64_t got_first = 0, want_first = 0;
  for (uint64_t i = 0; i < count; ++i) {
    uint8_t got[4], want[4];
    h.env.mem.read(addr + i * size, got, size);
    h.model.mem.read(addr + i * size, want, size);
    if (std::memcmp(got, want, size) == 0) continue;
    if (differ++ == 0) {
      first = i;
      got_first = element(got, size);
      want_first = element(want, size);
    }
  }
  if (differ) {
    h.expect(false, what + ": " + std::to_string(differ) + " of " + std::to_string(count) + " elements differ, first [" +
                        std::to_string(first / cols) + "][" + std::to_string(first % cols) + "] block " +
                        std::to_string(got_first) + ", model " + std::to_string(want_first));
  }
}

void StepBench::check_step(unsigned index, uint64_t slot, const std::vector<InferJob>& step_jobs) {
  const std::string tag = "step " + std::to_string(index);
  const uint32_t want_status = h.model.mem.read32(slot + SNR_DESC_STATUS_OFFSET);
  h.expect_eq(h.status_word(slot), want_status, tag + " status word");
  h.expect_eq(want_status & SNR_STATUS_OUTCOME_MASK, SNR_OUTCOME_COMMITTED, tag + " model outcome");
  struct Named {
    uint32_t offset;
    const char* name;
  };
  static const Named registers[] = {{SNR_REG_LOSS_LO, "LOSS_LO"},        {SNR_REG_LOSS_HI, "LOSS_HI"},
                                    {SNR_REG_NORM_LO, "NORM_LO"},        {SNR_REG_NORM_HI, "NORM_HI"},
                                    {SNR_REG_STEP_FLAGS, "STEP_FLAGS"},  {SNR_REG_TT_COMMITTED_LO, "TT_COMMITTED_LO"},
                                    {SNR_REG_TT_COMMITTED_HI, "TT_COMMITTED_HI"}, {SNR_REG_TT_DIRTY_LO, "TT_DIRTY_LO"},
                                    {SNR_REG_TT_DIRTY_HI, "TT_DIRTY_HI"}};
  for (const auto& r : registers) h.expect_eq(h.reg_read(r.offset), h.model.reg_read(r.offset).data, tag + " " + r.name);

  // every parameter, both versions
  for (const auto& p : im.params) {
    const unsigned entries[3] = {p.master_entry, p.momentum_entry, p.working_entry};
    const char* kinds[3] = {"master", "momentum", "working copy"};
    for (unsigned k = 0; k < 3; ++k) {
      const step::EntrySetup& e = entry(entries[k]);
      for (unsigned version = 0; version < 2; ++version) {
        compare_elements(version ? e.base1 : e.base0, p.count(), k == 2 ? 2 : 4, p.cols,
                         tag + " " + p.name + " " + kinds[k] + " (entry " + std::to_string(e.index) + " region " +
                             std::to_string(version) + ")");
      }
    }
  }

  for (const auto& job : step_jobs) {
    const std::string name = tag + " inference job on " + kAdapters[job.adapter][0] + " " + kAdapters[job.adapter][1];
    const uint32_t want = h.model.mem.read32(job.slot + SNR_DESC_STATUS_OFFSET);
    h.expect_eq(h.status_word(job.slot), want, name + " status word");
    h.expect_eq(want & SNR_STATUS_OUTCOME_MASK, SNR_OUTCOME_DONE, name + " model outcome");
    compare_elements(infer_out + job.out_offset, job.out_bytes / 2, 2, job.out_cols, name + " result");
  }
  h.compare_memory(tag + " memory");
}

// One line in the format of the model's train.log, read from the block.
std::string StepBench::log_line(unsigned index, uint64_t slot) {
  const uint64_t loss = h.reg_read64(SNR_REG_LOSS_LO);
  const uint64_t norm = h.reg_read64(SNR_REG_NORM_LO);
  const uint64_t committed = h.reg_read64(SNR_REG_TT_COMMITTED_LO);
  std::string line = std::to_string(index) + " " + std::to_string(h.status_word(slot) & SNR_STATUS_OUTCOME_MASK) + " " +
                     std::to_string(loss) + " " + std::to_string(norm);
  for (const auto& p : im.params) {
    const unsigned entries[3] = {p.master_entry, p.momentum_entry, p.working_entry};
    char text[96];
    uint64_t sums[3];
    for (unsigned k = 0; k < 3; ++k) {
      std::vector<uint8_t> bytes(p.count() * (k == 2 ? 2 : 4));
      h.env.mem.read(step::committed_base(im, entries[k], committed), bytes.data(), bytes.size());
      sums[k] = step::checksum(bytes.data(), bytes.size());
    }
    std::snprintf(text, sizeof text, " %s %016llx %016llx %016llx", p.name.c_str(), static_cast<unsigned long long>(sums[0]),
                  static_cast<unsigned long long>(sums[1]), static_cast<unsigned long long>(sums[2]));
    line += text;
  }
  return line;
}

// STEP PROFILE
// The statistics counters are sampled every few hundred cycles while a step
// runs. A sample gives only the busy cycles of each unit in its interval, so
// the time one unit overlaps the others is known only within bounds: at
// least what the two busiest cannot fit side by side, at most what the
// others could cover.
class StepProfile {
 public:
  static constexpr unsigned kUnits = SNR_NUM_STAT_UNITS;  // load, GEMM, vector, optimizer, store
  static constexpr uint64_t kInterval = 32;

  explicit StepProfile(Harness& harness) : h(harness) {
    loaded_ = h.stat(SNR_STAT_BYTES_LOADED);
    stored_ = h.stat(SNR_STAT_BYTES_STORED);
    last_ = sample_counters();
  }

  void sample() {
    const Counters now = sample_counters();
    const uint64_t window = uint32_t(now[0] - last_[0]);
    std::array<uint64_t, kUnits> busy{};
    for (unsigned u = 0; u < kUnits; ++u) busy[u] = std::min<uint64_t>(uint32_t(now[u + 1] - last_[u + 1]), window);
    const uint64_t mac = uint32_t(now[kUnits + 1] - last_[kUnits + 1]);
    cycles_ += window;
    samples_++;
    mac_ += mac;
    uint64_t sum = 0, most = 0;
    for (unsigned u = 0; u < kUnits; ++u) {
      busy_[u] += busy[u];
      sum += busy[u];
      most = std::max(most, busy[u]);
    }
    for (unsigned u = 0; u < kUnits; ++u) {
      uint64_t others_sum = 0, others_most = 0;
      for (unsigned v = 0; v < kUnits; ++v) {
        if (v == u) continue;
        others_sum += busy[v];
        others_most = std::max(others_most, busy[v]);
      }
      overlap_lo_[u] += busy[u] + others_most > window ? busy[u] + others_most - window : 0;
      overlap_hi_[u] += std::min({busy[u], others_sum, window});
    }
    idle_lo_ += window > sum ? window - sum : 0;
    idle_hi_ += window - most;
    last_ = now;
  }

  // The counter reads take cycles of their own, so the end is taken from
  // the clock and not from the steps.
  void advance(uint64_t cycles) {
    const uint64_t end = h.env.cycle() + cycles;
    while (h.env.cycle() < end) {
      h.env.step(std::min(end - h.env.cycle(), kInterval));
      sample();
    }
  }

  // Env::wait_until with sampling, the condition checked once an interval.
  void until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
    const uint64_t start = h.env.cycle();
    while (!done()) {
      if (h.env.cycle() - start >= max_cycles)
        h.fatal("timed out after " + std::to_string(max_cycles) + " cycles waiting for " + what);
      advance(kInterval);
    }
  }

  // Harness::wait_jobs with sampling.
  void wait_jobs(uint64_t max_cycles) {
    const uint64_t start = h.env.cycle();
    while (true) {
      const uint32_t state = h.reg_read(SNR_REG_STATE);
      if ((state & (SNR_STATE_TRAIN_ACTIVE | SNR_STATE_INFER_ACTIVE)) == 0 &&
          h.head(SNR_CLASS_TRAIN) == h.tail(SNR_CLASS_TRAIN) && h.head(SNR_CLASS_INFER) == h.tail(SNR_CLASS_INFER))
        break;
      if (h.env.cycle() - start > max_cycles)
        h.fatal("jobs still running after " + std::to_string(max_cycles) + " cycles");
      advance(kInterval);
    }
    sample();
    loaded_ = h.stat(SNR_STAT_BYTES_LOADED) - loaded_;
    stored_ = h.stat(SNR_STAT_BYTES_STORED) - stored_;
  }

  uint64_t cycles() const { return cycles_; }
  uint64_t busy(unsigned unit) const { return busy_[unit]; }
  uint64_t mac() const { return mac_; }
  uint64_t dma_bytes() const { return loaded_ + stored_; }

  std::string report() const {
    static const char* const names[kUnits] = {"load", "GEMM", "vector", "optimizer", "store"};
    auto pct = [&](uint64_t part, uint64_t whole) { return whole ? 100.0 * double(part) / double(whole) : 0.0; };
    char text[160];
    std::string out;
    std::snprintf(text, sizeof text, "%llu cycles, busy", static_cast<unsigned long long>(cycles_));
    out += text;
    for (unsigned u = 0; u < kUnits; ++u) {
      std::snprintf(text, sizeof text, "%s %s %.1f%%", u ? "," : "", names[u], pct(busy_[u], cycles_));
      out += text;
    }
    std::snprintf(text, sizeof text, ", MAC active %.1f%%\n", pct(mac_, cycles_));
    out += text;
    std::snprintf(text, sizeof text,
                  "          loaded %llu bytes, %.2f per load busy cycle; stored %llu bytes, %.2f per store busy cycle\n",
                  static_cast<unsigned long long>(loaded_), per_cycle(loaded_, busy_[SNR_UNIT_LOAD]),
                  static_cast<unsigned long long>(stored_), per_cycle(stored_, busy_[SNR_UNIT_STORE]));
    out += text;
    out += "          busy time overlapping another unit:";
    for (unsigned u = 0; u < kUnits; ++u) {
      std::snprintf(text, sizeof text, "%s %s %.0f-%.0f%%", u ? "," : "", names[u], pct(overlap_lo_[u], busy_[u]),
                    pct(overlap_hi_[u], busy_[u]));
      out += text;
    }
    std::snprintf(text, sizeof text, "; no unit busy %.1f-%.1f%% of the step; %llu samples", pct(idle_lo_, cycles_),
                  pct(idle_hi_, cycles_), static_cast<unsigned long long>(samples_));
    out += text;
    return out;
  }

 private:
  using Counters = std::array<uint32_t, kUnits + 2>;  // cycles, every unit, MAC active

  static double per_cycle(uint64_t bytes, uint64_t cycles) { return cycles ? double(bytes) / double(cycles) : 0.0; }

  Counters sample_counters() {
    Counters c{};
    c[0] = h.reg_read(SNR_REG_STAT_LO(SNR_STAT_CYCLES));
    for (unsigned u = 0; u < kUnits; ++u) {
      c[1 + u] = h.reg_read(SNR_REG_STAT_LO(SNR_STAT_BUSY(SNR_CLASS_TRAIN, u))) +
                 h.reg_read(SNR_REG_STAT_LO(SNR_STAT_BUSY(SNR_CLASS_INFER, u)));
    }
    c[kUnits + 1] = h.reg_read(SNR_REG_STAT_LO(SNR_STAT_MAC_ACTIVE));
    return c;
  }

  Harness& h;
  Counters last_{};
  uint64_t cycles_ = 0, samples_ = 0, mac_ = 0, loaded_ = 0, stored_ = 0, idle_lo_ = 0, idle_hi_ = 0;
  std::array<uint64_t, kUnits> busy_{}, overlap_lo_{}, overlap_hi_{};
};

// Waits until the harness sees a write burst into a shadow master region,
// so the optimizer write-back of the step has begun.
void wait_shadow_write(Harness& h, StepProfile& profile, const step::StepImage& im, uint64_t committed,
                       uint64_t max_cycles) {
  size_t seen = h.env.mem.aw_log().size();
  bool found = false;
  profile.until(
      [&] {
        const auto& writes = h.env.mem.aw_log();
        for (; seen < writes.size() && !found; ++seen) {
          for (const auto& p : im.params) {
            for (const auto& e : im.entries) {
              if (e.index != p.master_entry) continue;
              const uint64_t shadow = (committed >> e.index) & 1 ? e.base0 : e.base1;
              found = found || (writes[seen].addr >= shadow && writes[seen].addr < shadow + e.size);
            }
          }
        }
        return found;
      },
      max_cycles, "the first write-back of a master");
}

}  // namespace

// One training step of the mini case, with one inference job in the forward
// pass and one during the write-back of the shadows.
SNR_TEST(step_mini, kGroupSmall | kGroupLarge, 6000000) {
  StepBench bench(h, "mini");
  bench.setup();
  const auto start = std::chrono::steady_clock::now();
  const uint64_t first_cycle = h.env.cycle();
  StepProfile profile(h);
  const uint64_t slot = bench.post_step(0);

  profile.until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 0; }, 1000000, "the first training GEMM");
  std::vector<InferJob> step_jobs;
  step_jobs.push_back(bench.run_infer(0, 400000));
  wait_shadow_write(h, profile, bench.im, 0, 4000000);
  step_jobs.push_back(bench.run_infer(2, 400000));
  profile.wait_jobs(5000000);
  const uint64_t cycles = h.env.cycle() - first_cycle;

  bench.run_model(step_jobs);
  bench.check_step(0, slot, step_jobs);
  h.expect(h.reg_read64(SNR_REG_LOSS_LO) != 0, "loss register is not zero");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0xFFFFFF00u, "entries 8 to 31 committed to region 1");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_HI), 0x00FFFFFFu, "entries 32 to 55 committed to region 1");

  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  step_mini: %u ops, step and two inference jobs in %llu cycles, %.0f cycles/s\n",
              bench.im.dynamic_ops, static_cast<unsigned long long>(cycles), cycles / seconds);
  std::printf("  profile: %s\n", profile.report().c_str());
  for (size_t i = 0; i < step_jobs.size(); ++i) {
    std::printf("  inference job %zu: first load burst %llu cycles after its doorbell\n", i,
                static_cast<unsigned long long>(step_jobs[i].first_data_read));
  }
  h.finish();
}

// Twenty steps of the reference case on the large build, compared with the
// model after every step, each step with one inference job at a random
// point. Run by make train20; SNR_TRAIN_STEPS shortens it.
SNR_TEST(step_train20, 0, 200000000) {
  if (!h.build.large()) h.fatal("step_train20 runs on the large build");
  unsigned steps = 20;
  if (const char* text = std::getenv("SNR_TRAIN_STEPS")) steps = static_cast<unsigned>(std::strtoul(text, nullptr, 0));
  StepBench bench(h, "reference");
  bench.setup();
  std::printf("  program: %zu op lines, %u ops per step\n", bench.im.program.size(), bench.im.dynamic_ops);
  std::fflush(stdout);

  uint64_t step0_cycles = 0;
  double loss_head = 0, loss_tail = 0;
  for (unsigned s = 0; s < steps; ++s) {
    const auto start = std::chrono::steady_clock::now();
    const uint64_t first_cycle = h.env.cycle();
    h.env.mem.clear_logs();
    StepProfile profile(h);
    const uint64_t slot = bench.post_step(s);

    // The first step places its job in the first GEMM; later steps at a
    // random point between 5% and 90% of the first step.
    if (s == 0) {
      profile.until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 0; }, 2000000, "the first training GEMM");
    } else {
      const uint64_t at = step0_cycles * (5 + h.rng() % 86) / 100;
      profile.advance(at > 0 ? at : 1);
    }
    std::vector<InferJob> step_jobs{bench.run_infer(s % 4, 2000000)};
    profile.wait_jobs(25000000);
    const uint64_t cycles = h.env.cycle() - first_cycle;
    if (s == 0) step0_cycles = cycles;

    bench.run_model(step_jobs);
    const unsigned failures_before = h.failures();
    bench.check_step(s, slot, step_jobs);
    const double loss = static_cast<double>(h.reg_read64(SNR_REG_LOSS_LO)) / 4294967296.0;
    if (s < 2) loss_head += loss;
    if (s + 2 >= steps) loss_tail += loss;
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("  step %2u %s loss %12.3f cycles %9llu (%.0f cycles/s) inference at %llu, first load %llu cycles after doorbell\n",
                s, h.failures() == failures_before ? "matches" : "DIFFERS", loss, static_cast<unsigned long long>(cycles),
                cycles / seconds, static_cast<unsigned long long>(step_jobs[0].doorbell_cycle - first_cycle),
                static_cast<unsigned long long>(step_jobs[0].first_data_read));
    std::printf("          %s\n", profile.report().c_str());
    for (unsigned i = failures_before; i < h.failures() && i < failures_before + 8; ++i)
      std::printf("          %s\n", h.failure_list()[i].c_str());
    std::printf("log %s\n", bench.log_line(s, slot).c_str());
    std::fflush(stdout);
    h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_MASK);
  }
  if (steps >= 4) {
    std::printf("  loss of steps 0-1 %.3f, of the last two steps %.3f\n", loss_head, loss_tail);
    h.expect(loss_tail < loss_head, "loss of the last two steps below that of the first two");
  }
  h.finish();
}

}  // namespace tb

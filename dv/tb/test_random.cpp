#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>

#include "rand_program.h"
#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

struct ScenarioOptions {
  unsigned train_jobs = 4;
  unsigned infer_jobs = 4;
  unsigned body_ops = 16;
  bool aborts = false;
  bool errors = false;
  bool config_writes = false;
  bool reset = false;
  bool small_infer_ring = false;
  bool slow_shadows = false;  // shadow write responses held, so commits drain for a while
  unsigned infer_gap = 4000;  // mean cycles between inference doorbells
};

struct Tracked {
  RandJob job;
  uint64_t slot = 0;  // descriptor address
  uint64_t doorbell_cycle = 0;
  uint64_t fetch_cycle = 0;
  bool fetched = false;
  bool model_done = false;  // run in the model ahead of its end, behind an inference pin
  uint32_t model_status = 0;
  bool read_error = false, write_error = false;
  uint64_t error_addr = 0;
  std::vector<snr::Config> configs;  // active sets the block may have taken, training only
};

// Runs random programs of both classes as jobs on the block and the model.
// The model runs jobs whole, so it is told the order the block chose: a
// training job starts in the model at its descriptor fetch, and ends, like
// an inference job, when its status word is in memory. Where the block's
// order is not visible at the ports (an inference job that starts during a
// commit), both legal orders are tried on copies of the model and the one
// that gives the job's own results is kept.
class Scenario {
 public:
  Scenario(Harness& h, const ScenarioOptions& options) : h_(h), options_(options), gen_(h.rng, h.build) {}
  void run();

 private:
  void setup();
  void post(unsigned cls);
  void process();
  void fetched(unsigned cls, Tracked& job);
  void ended(unsigned cls, Tracked& job);
  void run_model_job(snr::Model& model, unsigned cls, const Tracked& job, snr::JobRecord* record);
  void run_training(Tracked& job, snr::JobRecord* record);
  bool model_matches(const snr::Model& model, const Tracked& job, uint32_t status);
  void compare_status(const Tracked& job, uint32_t block, uint32_t model, const std::string& what);
  void sync_from_block(uint64_t lo, uint64_t hi);
  void sync_shadows();
  void abort();
  void config_write();
  void mid_reset();
  void refresh_errors();
  void finish();
  void hit(const std::string& bin) { ++cover_[bin]; }
  uint32_t busy_units();
  bool wait_for(unsigned target, uint64_t max_cycles);
  bool idle() const;

  Harness& h_;
  ScenarioOptions options_;
  RandProgramGen gen_;
  RandTableSet tables_;
  std::array<std::deque<Tracked>, 2> open_;  // posted and not ended, in ring order
  std::array<unsigned, 2> posted_{}, fetches_{};
  std::array<unsigned, 2> ring_log2_{};
  std::array<unsigned, 2> ring_jobs_{};  // jobs since the last ring setup
  std::vector<uint64_t> fetch_log_[2];
  uint64_t next_infer_ = 0;
  uint64_t abort_cycle_ = 0;
  bool aborted_any_ = false;
  uint64_t config_cycle_ = 0;
  snr::Config config_before_{};
  bool reset_done_ = false;
  uint64_t reset_at_ = 0;
  bool stats_exact_ = true, err_info_exact_ = true;
  std::array<bool, 2> tables_exact_{{true, true}};
  bool step_exact_ = true;
  bool act_exact_ = true;
  std::map<std::string, unsigned> cover_;
  uint32_t train_base_ = 0, train_limit_ = 0, infer_base_ = 0, infer_limit_ = 0;
};

uint64_t ring_base(unsigned cls) { return cls == SNR_CLASS_TRAIN ? kRandTrainRing : kRandInferRing; }

// SETUP

void Scenario::setup() {
  const uint32_t lines = h_.build.lines();
  train_base_ = 0;
  train_limit_ = lines / 4 * 3;
  infer_base_ = train_limit_;
  infer_limit_ = lines;
  h_.reg_write(SNR_REG_IRQ_ENABLE, SNR_IRQ_MASK);
  for (unsigned cls = 0; cls < 2; ++cls) {
    ring_log2_[cls] = cls == SNR_CLASS_INFER && options_.small_infer_ring ? 1 : static_cast<unsigned>(1 + h_.rng() % 3);
    h_.ring_setup(cls, ring_base(cls), ring_log2_[cls]);
    ring_jobs_[cls] = 0;
    fetches_[cls] = 0;
  }
  h_.windows(train_base_, train_limit_, infer_base_, infer_limit_);
  h_.config(q16(0.125), q16(0.875), q16(1.0));
  h_.expect_eq(h_.tt_program(kRandEntryIn, SNR_TT_KIND_SCRATCH, kRandInput, 0, kRandScratchSize), SNR_TT_OK, "input entry");
  h_.expect_eq(h_.tt_program(kRandEntryOut, SNR_TT_KIND_SCRATCH, kRandOutput, 0, kRandScratchSize), SNR_TT_OK, "output entry");
  for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
    h_.expect_eq(h_.tt_program(entry, SNR_TT_KIND_VERSIONED, rand_versioned_base(entry, 0), rand_versioned_base(entry, 1),
                               kRandVersionedSize),
                 SNR_TT_OK, "versioned entry");
  }
}

// JOBS

void Scenario::post(unsigned cls) {
  RandJobConfig config;
  config.cls = cls;
  config.index = posted_[cls];
  config.win_base = cls == SNR_CLASS_TRAIN ? train_base_ : infer_base_;
  config.win_limit = cls == SNR_CLASS_TRAIN ? train_limit_ : infer_limit_;
  config.commit = cls == SNR_CLASS_TRAIN && h_.rng() % 4 != 0;
  config.body_ops = options_.body_ops;
  config.scale = cls == SNR_CLASS_TRAIN ? 2 : 1;
  config.tables = &tables_;
  Tracked job;
  job.job = gen_.generate(config);
  for (const auto& input : job.job.inputs) h_.mem_load(input.first, input.second);
  h_.mem_load(job.job.image_addr, job.job.program.image());
  h_.note_program(cls == SNR_CLASS_TRAIN ? "training program" : "inference program", job.job.program);
  for (unsigned k = 0; k < job.job.kinds.size(); ++k) hit(std::string("op ") + rand_kind_name(job.job.kinds[k]));
  cover_["ops free to overlap an earlier op of another unit"] += job.job.concurrent_pairs;

  // injected bus errors, at most one per job
  if (options_.errors && h_.rng() % 100 < 20) {
    if (h_.rng() % 2 == 0 && !job.job.input_loads.empty()) {
      job.read_error = true;
      job.error_addr = job.job.input_loads[h_.rng() % job.job.input_loads.size()].second & ~uint64_t{15};
    } else if (!job.job.output_stores.empty()) {
      job.write_error = true;
      job.error_addr = job.job.output_stores[h_.rng() % job.job.output_stores.size()].second & ~uint64_t{15};
    }
  }

  const bool irq = h_.rng() % 4 != 0;
  job.slot = h_.post(cls, descriptor(job.job.prog_line, static_cast<uint16_t>(job.job.program.size()), job.job.image_addr,
                                     irq, job.job.args));
  open_[cls].push_back(job);
  refresh_errors();
  ++posted_[cls];
  ++ring_jobs_[cls];
  h_.doorbell(cls);
  open_[cls].back().doorbell_cycle = h_.last_write_cycle();
  std::string text = "cycle " + std::to_string(h_.last_write_cycle()) + ": doorbell of " +
                     (cls == SNR_CLASS_TRAIN ? "training" : "inference") + " job " + std::to_string(posted_[cls] - 1) +
                     ", " + std::to_string(job.job.program.size()) + " ops";
  if (job.read_error || job.write_error)
    text += std::string(", ") + (job.read_error ? "read" : "write") + " error at " + hex32(job.error_addr);
  h_.note(text);
  if (ring_jobs_[cls] > (1u << ring_log2_[cls])) hit(cls == SNR_CLASS_INFER ? "ring wrap inference" : "ring wrap training");
}

void Scenario::refresh_errors() {
  h_.env.mem.clear_errors();
  for (unsigned cls = 0; cls < 2; ++cls) {
    for (const auto& job : open_[cls]) {
      if (job.read_error) h_.env.mem.add_error(job.error_addr, job.error_addr + 16, true, false);
      if (job.write_error) h_.env.mem.add_error(job.error_addr, job.error_addr + 16, false, true);
    }
  }
}

void Scenario::run_model_job(snr::Model& model, unsigned cls, const Tracked& job, snr::JobRecord* record) {
  model.clear_injected_errors();
  if (job.read_error) model.inject_error(job.error_addr, 16, snr::Dir::kRead);
  if (job.write_error) model.inject_error(job.error_addr, 16, snr::Dir::kWrite);
  model.run_job(static_cast<snr::Class>(cls), record);
  model.clear_injected_errors();
}

// The job's status word and output slice, in the model against the block.
bool Scenario::model_matches(const snr::Model& model, const Tracked& job, uint32_t status) {
  if (h_.status_word(job.slot) != status) return false;
  for (uint64_t addr = job.job.out_lo; addr < job.job.out_hi; ++addr) {
    if (h_.env.mem.byte(addr) != model.mem.read8(addr)) return false;
  }
  // A training job's update may reach memory only through the shadows it
  // committed.
  if (job.job.cls == SNR_CLASS_TRAIN) {
    for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
      const uint64_t base = rand_versioned_base(entry, model.tt[entry].committed ? 1 : 0);
      for (uint64_t addr = base; addr < base + kRandVersionedSize; ++addr) {
        if (h_.env.mem.byte(addr) != model.mem.read8(addr)) return false;
      }
    }
  }
  return true;
}

void Scenario::compare_status(const Tracked& job, uint32_t block, uint32_t model, const std::string& what) {
  const bool write_error = job.write_error && (block & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT == SNR_ERR_WR_RESP;
  if (write_error) {
    // A late write error ends the job at its store or at the END or COMMIT
    // it reaches after the store has answered.
    const unsigned op = (block & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
    const bool store = std::find_if(job.job.output_stores.begin(), job.job.output_stores.end(),
                                     [&](const std::pair<unsigned, uint64_t>& s) { return s.first == op; }) !=
                       job.job.output_stores.end();
    h_.expect(op == job.job.last_op || store || block == model,
              what + ": write error reported at op " + std::to_string(op) + ", neither a store nor the last op");
    h_.expect((block & SNR_STATUS_OUTCOME_MASK) == SNR_OUTCOME_ERROR, what + ": write error outcome");
    hit("write error at " + std::string(op == job.job.last_op ? "the last op" : "the store"));
    return;
  }
  h_.expect_eq(block, model, what + ": status word");
}

void Scenario::sync_from_block(uint64_t lo, uint64_t hi) {
  std::vector<uint8_t> bytes(hi - lo);
  h_.env.mem.read(lo, bytes.data(), bytes.size());
  h_.model.mem.write(lo, bytes.data(), bytes.size());
}

// Shadow regions that an aborted or failed step may have written part way.
void Scenario::sync_shadows() {
  for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
    const unsigned shadow = h_.model.tt[entry].committed ? 0 : 1;
    const uint64_t base = rand_versioned_base(entry, shadow);
    sync_from_block(base, base + kRandVersionedSize);
  }
}

void Scenario::fetched(unsigned cls, Tracked& job) {
  job.fetched = true;
  if (cls != SNR_CLASS_TRAIN) return;
  h_.model.start_job(snr::CLS_TRAIN);

  // A shadow write accepted before the descriptor fetch must be seen. One
  // accepted after it may be seen or not, so both sets stay candidates and
  // the job's results pick one.
  job.configs = {h_.model.active};
  if (config_cycle_ >= job.fetch_cycle) {
    snr::Config before = h_.model.active;
    before.lr = config_before_.lr;
    before.mu = config_before_.mu;
    before.gscale = config_before_.gscale;
    job.configs.push_back(before);
  }
}

void Scenario::run_training(Tracked& job, snr::JobRecord* record) {
  size_t chosen = 0;
  if (job.configs.size() > 1) {
    const uint32_t block = h_.status_word(job.slot);
    for (size_t k = 0; k < job.configs.size(); ++k) {
      snr::Model copy(h_.model);
      copy.active = job.configs[k];
      snr::JobRecord trial;
      run_model_job(copy, SNR_CLASS_TRAIN, job, &trial);
      if (block != 0 && model_matches(copy, job, trial.status)) {
        chosen = k;
        break;
      }
    }
    hit(std::string("config write near a training start, ") + (chosen == 0 ? "taken" : "not taken"));
    act_exact_ = false;
  } else {
    act_exact_ = true;
  }
  if (!job.configs.empty()) h_.model.active = job.configs[chosen];
  run_model_job(h_.model, SNR_CLASS_TRAIN, job, record);
}

void Scenario::ended(unsigned cls, Tracked& job) {
  const uint32_t block = h_.status_word(job.slot);
  const std::string what = std::string(cls == SNR_CLASS_TRAIN ? "training" : "inference") + " job " +
                           std::to_string(job.job.index);
  h_.note("cycle " + std::to_string(h_.env.cycle()) + ": " + what + " ended, status " + hex32(block));
  const unsigned outcome = block & SNR_STATUS_OUTCOME_MASK;
  static const char* const kOutcomes[] = {"none", "done", "committed", "discarded", "aborted", "error"};
  hit(std::string(cls == SNR_CLASS_TRAIN ? "training" : "inference") + " " + kOutcomes[outcome < 6 ? outcome : 0]);
  if (block & SNR_STATUS_STEP_INVALID) hit("training step invalid");
  if (block & SNR_STATUS_LOSS_SAT) hit("training loss saturated");
  snr::JobRecord record;

  if (cls == SNR_CLASS_INFER) {
    // Both orders against a training step that the model has not run yet.
    const bool training_open = h_.model.job[snr::CLS_TRAIN].active && !open_[SNR_CLASS_TRAIN].empty() &&
                               !open_[SNR_CLASS_TRAIN].front().model_done;
    bool train_first = false;
    if (training_open) {
      snr::Model before(h_.model);
      before.start_job(snr::CLS_INFER);
      run_model_job(before, cls, job, &record);
      if (!model_matches(before, job, record.status) && !job.write_error) {
        snr::Model after(h_.model);
        snr::JobRecord train_record;
        const Tracked& step = open_[SNR_CLASS_TRAIN].front();
        if (!step.configs.empty()) after.active = step.configs[0];
        run_model_job(after, SNR_CLASS_TRAIN, step, &train_record);
        after.start_job(snr::CLS_INFER);
        run_model_job(after, cls, job, &record);
        if (model_matches(after, job, record.status)) train_first = true;
      }
    }
    if (train_first) {
      Tracked& step = open_[SNR_CLASS_TRAIN].front();
      if (!step.configs.empty()) h_.model.active = step.configs[0];
      run_model_job(h_.model, SNR_CLASS_TRAIN, step, &record);
      step.model_done = true;
      step.model_status = record.status;
      hit("inference pinned a step that committed while it waited");
    }
    h_.model.start_job(snr::CLS_INFER);
    run_model_job(h_.model, cls, job, &record);
    compare_status(job, block, record.status, what);
    if (job.write_error || job.read_error) {
      err_info_exact_ = err_info_exact_ && !job.write_error;
      tables_exact_[cls] = false;
      stats_exact_ = false;
    }
    // An error stops the ops in flight part way, like an abort, so what the
    // job stored is left to timing.
    if (outcome == SNR_OUTCOME_ERROR) sync_from_block(job.job.out_lo, job.job.out_hi);
    if (job.write_error) sync_from_block(job.slot + SNR_DESC_STATUS_OFFSET, job.slot + SNR_DESC_STATUS_OFFSET + 4);
    h_.compare_region({job.job.out_lo, job.job.out_hi, what + " output"});
    return;
  }

  // training
  if (job.model_done) {
    h_.expect_eq(block, job.model_status, what + ": status word against the model run ahead of an inference job");
  } else if (outcome == SNR_OUTCOME_ABORTED) {
    h_.expect(aborted_any_ && abort_cycle_ >= job.doorbell_cycle, what + " ended aborted with no abort written while it ran");
    h_.model.request_abort(snr::AbortTiming::kBeforeFlip, 0);
    run_training(job, &record);
    h_.expect_eq(block & (SNR_STATUS_OUTCOME_MASK | SNR_STATUS_CODE_MASK | SNR_STATUS_OP_MASK),
                 record.status & (SNR_STATUS_OUTCOME_MASK | SNR_STATUS_CODE_MASK | SNR_STATUS_OP_MASK),
                 what + ": aborted status word");
  } else {
    run_training(job, &record);
    compare_status(job, block, record.status, what);
  }
  const bool clean = outcome == SNR_OUTCOME_COMMITTED || outcome == SNR_OUTCOME_DONE || outcome == SNR_OUTCOME_DISCARDED;
  if (!clean || job.write_error || job.read_error) {
    step_exact_ = false;
    stats_exact_ = false;
    tables_exact_[cls] = false;
    err_info_exact_ = err_info_exact_ && !job.write_error;
  } else {
    step_exact_ = true;
  }
  if (outcome == SNR_OUTCOME_ABORTED || outcome == SNR_OUTCOME_ERROR) {
    sync_from_block(job.job.out_lo, job.job.out_hi);
    sync_shadows();
  }
  if (outcome == SNR_OUTCOME_ABORTED || job.write_error)
    sync_from_block(job.slot + SNR_DESC_STATUS_OFFSET, job.slot + SNR_DESC_STATUS_OFFSET + 4);
  h_.compare_region({job.job.out_lo, job.job.out_hi, what + " output"});
  // The next training job may already be writing the shadows, so only the
  // committed regions are compared here. A shadow is compared when a later
  // commit makes it the committed region, and at the end.
  for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
    const unsigned version = h_.model.tt[entry].committed ? 1 : 0;
    const uint64_t base = rand_versioned_base(entry, version);
    h_.compare_region({base, base + kRandVersionedSize,
                       what + ": committed region " + std::to_string(version) + " of entry " + std::to_string(entry)});
  }
}

void Scenario::process() {
  // Ends, each once its status word is in memory. A training job's end
  // comes before the next descriptor fetch of its ring on the bus.
  auto ends = [&](unsigned cls) {
    while (!open_[cls].empty() && h_.status_word(open_[cls].front().slot) != 0) {
      Tracked& job = open_[cls].front();
      if (!job.fetched) fetched(cls, job);
      ended(cls, job);
      open_[cls].pop_front();
      refresh_errors();
    }
  };
  ends(SNR_CLASS_TRAIN);
  for (unsigned cls = 0; cls < 2; ++cls) {
    while (fetches_[cls] < fetch_log_[cls].size()) {
      const uint64_t cycle = fetch_log_[cls][fetches_[cls]];
      ++fetches_[cls];
      for (auto& job : open_[cls]) {
        if (!job.fetched) {
          job.fetch_cycle = cycle;
          fetched(cls, job);
          break;
        }
      }
    }
  }
  ends(SNR_CLASS_INFER);
  ends(SNR_CLASS_TRAIN);
}

// HOST ACTIONS

uint32_t Scenario::busy_units() {
  static const unsigned stats[] = {SNR_STAT_DMA_BUSY, SNR_STAT_GEMM_BUSY, SNR_STAT_VEC_BUSY, SNR_STAT_OPT_BUSY};
  uint32_t before[4], units = 0;
  for (unsigned u = 0; u < 4; ++u) before[u] = h_.reg_read(SNR_REG_STAT_LO(stats[u]));
  for (unsigned u = 0; u < 4; ++u) {
    if (h_.reg_read(SNR_REG_STAT_LO(stats[u])) != before[u]) units |= 1u << u;
  }
  return units;
}

const char* const kUnitNames[] = {"dma", "gemm", "vector", "optimizer"};

// Polls until training shows the target state: a unit busy (0 to 3) or a
// commit in progress (4). Returns false when it does not come in time.
bool Scenario::wait_for(unsigned target, uint64_t max_cycles) {
  const uint64_t end = h_.env.cycle() + max_cycles;
  while (h_.env.cycle() < end) {
    process();
    const uint32_t state = h_.reg_read(SNR_REG_STATE);
    const bool running = (state & SNR_STATE_TRAIN_ACTIVE) && !(state & SNR_STATE_INFER_ACTIVE);
    if (target == 4 && (state & SNR_STATE_COMMIT_BUSY)) return true;
    if (target < 4 && running && (busy_units() >> target & 1)) return true;
    if (!(state & SNR_STATE_TRAIN_ACTIVE) && open_[0].empty()) return false;
  }
  return false;
}

void Scenario::abort() {
  // A third of the aborts aim at the commit drain and flip.
  if (h_.rng() % 3 == 0) wait_for(4, 6000);
  const uint32_t state = h_.reg_read(SNR_REG_STATE);
  std::string phase = !(state & SNR_STATE_TRAIN_ACTIVE) ? "no training job"
                      : state & SNR_STATE_COMMIT_BUSY  ? "commit"
                      : state & SNR_STATE_TRAIN_PREEMPTED ? "preempted"
                                                          : "running";
  if (phase == "running") {
    const uint32_t units = busy_units();
    for (unsigned u = 0; u < 4; ++u)
      if (units >> u & 1) hit(std::string("abort running, ") + kUnitNames[u] + " busy");
  }
  hit("abort " + phase);
  // The model hears of the abort only from the status word it causes.
  const AxilAccess done = h_.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
  abort_cycle_ = done.accept_cycle;
  h_.note("cycle " + std::to_string(abort_cycle_) + ": abort, " + phase + ", " +
          std::to_string(h_.env.mem.reads_outstanding()) + " read and " + std::to_string(h_.env.mem.writes_outstanding()) +
          " write bursts open");
  aborted_any_ = true;
}

void Scenario::config_write() {
  config_before_ = h_.model.shadow;
  const uint32_t offsets[] = {SNR_REG_CFG_LR, SNR_REG_CFG_MU, SNR_REG_CFG_GSCALE};
  const uint32_t values[] = {q16(0.0625 * (1 + h_.rng() % 4)), q16(0.5 + 0.125 * (h_.rng() % 4)), q16(0.5 * (1 + h_.rng() % 3))};
  const unsigned which = static_cast<unsigned>(h_.rng() % 3);
  h_.reg_write(offsets[which], values[which]);
  config_cycle_ = h_.last_write_cycle();
  hit("config write");
  h_.note("cycle " + std::to_string(config_cycle_) + ": configuration write " + hex32(offsets[which]) + " = " +
          hex32(values[which]));
  // The start actions follow the descriptor data, which can trail the
  // fetch address by a few hundred cycles under random read latency.
  if (!open_[0].empty() && open_[0].front().fetched && config_cycle_ < open_[0].front().fetch_cycle + 400) {
    open_[0].front().configs.push_back(h_.model.shadow);
  }
}

bool Scenario::idle() const { return open_[0].empty() && open_[1].empty(); }

// Reset with traffic open. Jobs that ended are checked first; what jobs in
// flight wrote is left to timing, so the model takes those bytes from the
// block. An access rises in the first cycle after reset.
void Scenario::mid_reset() {
  process();
  for (unsigned cls = 0; cls < 2; ++cls) {
    for (const auto& job : open_[cls]) {
      h_.exclude(job.job.out_lo, job.job.out_hi);
      if (cls == SNR_CLASS_TRAIN) {
        for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
          const uint64_t base = rand_versioned_base(entry, h_.model.tt[entry].committed ? 0 : 1);
          h_.exclude(base, base + kRandVersionedSize);
        }
      }
    }
  }
  hit(std::string("reset with ") + std::to_string(h_.env.mem.reads_outstanding()) + " reads open");
  h_.compare_memory("memory before the reset");
  h_.clear_exclusions();
  for (uint64_t page : h_.env.mem.pages()) sync_from_block(page, page + kPageBytes);

  h_.note("cycle " + std::to_string(h_.env.cycle()) + ": reset");
  h_.env.set_reset(true);
  h_.env.step(2 + h_.rng() % 8);
  h_.model.reset();
  h_.env.axil.set_max_delay(0);
  AxilAccess first;
  first.write = false;
  first.addr = SNR_REG_ID;
  h_.env.axil.push(first);
  h_.env.set_reset(false);
  AxilAccess done;
  h_.env.wait_until([&] { return h_.env.axil.pop_done(done); }, 200, "the access in the first cycle after reset");
  h_.env.axil.set_max_delay(3);
  h_.expect_eq(done.issue_cycle, h_.env.reset_release_cycle(), "access valid in the first cycle after reset");
  h_.expect_eq(done.data, SNR_ID_VALUE, "ID read in the first cycle after reset");

  for (unsigned cls = 0; cls < 2; ++cls) {
    open_[cls].clear();
    fetch_log_[cls].clear();
  }
  refresh_errors();
  stats_exact_ = false;
  err_info_exact_ = false;
  tables_exact_ = {{false, false}};
  step_exact_ = false;
  aborted_any_ = false;
  config_before_ = snr::Config{};
  setup();
  config_before_ = h_.model.shadow;
  reset_done_ = true;
}

// COMPARISON AT THE END

void Scenario::finish() {
  h_.compare_memory("memory at the end");
  struct Named {
    uint32_t offset;
    const char* name;
    bool check;
  };
  const Named registers[] = {
      {SNR_REG_IRQ_STATUS, "IRQ_STATUS", true},
      {SNR_REG_STATE, "STATE", true},
      {SNR_REG_ERR_INFO, "ERR_INFO", err_info_exact_},
      {SNR_REG_TRAIN_RING_HEAD, "TRAIN_RING_HEAD", true},
      {SNR_REG_INFER_RING_HEAD, "INFER_RING_HEAD", true},
      {SNR_REG_ACT_LR, "ACT_LR", act_exact_},
      {SNR_REG_ACT_MU, "ACT_MU", act_exact_},
      {SNR_REG_ACT_GSCALE, "ACT_GSCALE", act_exact_},
      {SNR_REG_ACT_TWIN_BASE, "ACT_TWIN_BASE", true},
      {SNR_REG_ACT_TWIN_LIMIT, "ACT_TWIN_LIMIT", true},
      {SNR_REG_TT_COMMITTED_LO, "TT_COMMITTED_LO", true},
      {SNR_REG_TT_COMMITTED_HI, "TT_COMMITTED_HI", true},
      {SNR_REG_TT_DIRTY_LO, "TT_DIRTY_LO", true},
      {SNR_REG_TT_DIRTY_HI, "TT_DIRTY_HI", true},
      {SNR_REG_LOSS_LO, "LOSS_LO", step_exact_},
      {SNR_REG_LOSS_HI, "LOSS_HI", step_exact_},
      {SNR_REG_NORM_LO, "NORM_LO", step_exact_},
      {SNR_REG_NORM_HI, "NORM_HI", step_exact_},
      {SNR_REG_STEP_FLAGS, "STEP_FLAGS", step_exact_ && tables_exact_[SNR_CLASS_INFER]},
  };
  for (const auto& r : registers) {
    if (!r.check) {
      hit(std::string("register not compared: ") + r.name);
      continue;
    }
    h_.expect_eq(h_.reg_read(r.offset), h_.model.reg_read(r.offset).data, r.name);
  }
  // TABLE_STATUS, class by class
  const uint32_t tables_block = h_.reg_read(SNR_REG_TABLE_STATUS), tables_model = h_.model.reg_read(SNR_REG_TABLE_STATUS).data;
  for (unsigned cls = 0; cls < 2; ++cls) {
    const uint32_t mask = 0xFFFu << (12 * cls);
    if (tables_exact_[cls]) h_.expect_eq(tables_block & mask, tables_model & mask, "TABLE_STATUS of class " + std::to_string(cls));
  }
  if (stats_exact_) {
    for (unsigned index = 0; index < SNR_NUM_STATS; ++index) {
      if (snr::stat_is_timing(index)) continue;
      const uint64_t want = uint64_t{h_.model.reg_read(SNR_REG_STAT_HI(index)).data} << 32 |
                            h_.model.reg_read(SNR_REG_STAT_LO(index)).data;
      h_.expect_eq(h_.stat(index), want, "statistics counter " + std::to_string(index));
    }
  }
  h_.env.step(4);
  h_.expect(h_.env.irq() == h_.model.irq(), "irq against the model");
  h_.expect(h_.env.mem.idle(), "AXI4 traffic still open at the end");
  for (const auto& bin : cover_) std::printf("cover %s: %u\n", bin.first.c_str(), bin.second);
}

void Scenario::run() {
  // memory images shared by every job
  tables_ = rand_table_images(h_);
  for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
    for (unsigned version = 0; version < 2; ++version) {
      const unsigned fmt = entry == kRandEntryWork ? SNR_FMT_INT16 : SNR_FMT_INT32;
      const int64_t span = entry == kRandEntryWork ? 32767 : (int64_t{1} << 20);
      h_.mem_load(rand_versioned_base(entry, version),
                  random_elems(h_.rng, kRandVersionedSize / fmt_bytes(fmt), fmt, -span, span));
    }
  }
  const auto trace = h_.env.mem.on_address;
  h_.env.mem.on_address = [this, trace](const BurstRecord& burst) {
    if (trace) trace(burst);
    for (unsigned cls = 0; cls < 2; ++cls) {
      const uint64_t base = ring_base(cls);
      if (!burst.write && burst.addr >= base && burst.addr < base + (uint64_t{SNR_DESC_BYTES} << ring_log2_[cls]) &&
          (burst.addr - base) % SNR_DESC_BYTES == 0)
        fetch_log_[cls].push_back(burst.cycle);
    }
  };
  if (options_.slow_shadows) {
    const unsigned extra = 200 + static_cast<unsigned>(h_.rng() % 1300);
    h_.env.mem.add_delay(kRandVersioned, rand_versioned_base(kRandEntryWork, 1) + kRandVersionedSize, 0, extra);
    h_.note("shadow write responses held " + std::to_string(extra) + " cycles");
  }
  setup();
  config_before_ = h_.model.shadow;
  next_infer_ = h_.env.cycle() + h_.rng() % options_.infer_gap;
  if (options_.reset) reset_at_ = h_.env.cycle() + 3000 + h_.rng() % 40000;

  while (true) {
    process();
    const bool all_posted = posted_[0] >= options_.train_jobs && posted_[1] >= options_.infer_jobs;
    if (all_posted && idle()) break;
    if (h_.env.watchdog_left() < 2000) h_.fatal("the random jobs did not finish");

    // training jobs keep their ring busy, one or two per doorbell
    if (posted_[0] < options_.train_jobs && open_[0].size() < (1u << ring_log2_[0]) && h_.rng() % 8 == 0) post(SNR_CLASS_TRAIN);

    // inference doorbells at random times, so they land in every unit state
    if (posted_[1] < options_.infer_jobs && open_[1].size() < (1u << ring_log2_[1]) && h_.env.cycle() >= next_infer_) {
      // Half of the doorbells wait for a chosen unit to be busy with
      // training work, or for a commit, so every unit state gets preempted.
      if (h_.rng() % 2 == 0) wait_for(static_cast<unsigned>(h_.rng() % 5), 4000);
      const uint32_t state = h_.reg_read(SNR_REG_STATE);
      if ((state & SNR_STATE_TRAIN_ACTIVE) && !(state & SNR_STATE_INFER_ACTIVE)) {
        if (state & SNR_STATE_COMMIT_BUSY) hit("doorbell during commit");
        const uint32_t units = busy_units();
        for (unsigned u = 0; u < 4; ++u)
          if (units >> u & 1) hit(std::string("preempt with ") + kUnitNames[u] + " busy");
        if (!units) hit("preempt with no unit busy");
      }
      if (state & SNR_STATE_TRAIN_PREEMPTED) {
        hit("doorbell while training preempted");
        if (ring_jobs_[1] >= (1u << ring_log2_[1])) hit("ring wrap inference while training preempted");
      }
      post(SNR_CLASS_INFER);
      next_infer_ = h_.env.cycle() + h_.rng() % (2 * options_.infer_gap);
    }

    if (options_.aborts && h_.rng() % 400 == 0 && !open_[0].empty()) abort();
    if (options_.config_writes && h_.rng() % 150 == 0) config_write();
    if (options_.reset && !reset_done_ && h_.env.cycle() >= reset_at_) mid_reset();

    h_.env.step(h_.rng() % 4 == 0 ? 1 + h_.rng() % 4 : 8 + h_.rng() % 56);
  }
  h_.wait_jobs(200000);
  process();
  finish();
}

ScenarioOptions programs_options() {
  ScenarioOptions options;
  options.train_jobs = 16;
  options.infer_jobs = 20;
  options.body_ops = 24;
  return options;
}

ScenarioOptions faults_options(bool aborts) {
  ScenarioOptions options = programs_options();
  options.aborts = aborts;
  options.errors = true;
  options.config_writes = true;
  options.reset = true;
  options.small_infer_ring = true;
  options.slow_shadows = true;
  options.infer_gap = 2500;
  return options;
}

// Each variant mixes its own constant into the seed, so CI runs several
// fixed seeds of one generator at the one seed it passes.
void run_scenario(Harness& h, const ScenarioOptions& options, uint64_t salt) {
  if (salt) h.rng.seed(h.rng() ^ salt);
  Scenario(h, options).run();
}

}  // namespace

// Random programs of both classes, queued on their rings, with inference
// doorbells at random times and nothing else injected, so every register
// and counter is compared.
SNR_TEST(rand_programs, kGroupSmall, 40000000) { run_scenario(h, programs_options(), 0); }
SNR_TEST(rand_programs_b, kGroupSmall, 40000000) { run_scenario(h, programs_options(), 0xB); }
SNR_TEST(rand_programs_c, kGroupSmall, 40000000) { run_scenario(h, programs_options(), 0xC); }

// The same with bus errors, configuration writes, a two-slot inference
// ring, a reset in mid-traffic and aborts, including aborts of a preempted
// training job.
SNR_TEST(rand_scenario, kGroupSmall, 40000000) { run_scenario(h, faults_options(true), 0); }
SNR_TEST(rand_aborts, kGroupSmall, 40000000) { run_scenario(h, faults_options(true), 0xA); }

// Seed 2 of rand_scenario tripped the drain assertion before the DMA counted
// queued scratchpad lines per class.
SNR_TEST(rand_scenario_s2, kGroupSmall, 40000000) { run_scenario(h, faults_options(true), 0); }
SNR_TEST(rand_faults, kGroupSmall, 40000000) { run_scenario(h, faults_options(false), 0); }
SNR_TEST(rand_faults_b, kGroupSmall, 40000000) { run_scenario(h, faults_options(false), 0xB); }

}  // namespace tb

namespace tb {

namespace {

// Abort written as soon as STATE shows training preempted, while the
// training unit may still be finishing its work unit. With dma_training the
// stopped unit is a slow training load rather than a long GEMM.
void abort_while_stopping(Harness& h, bool dma_training) {
  const Layout layout = common_setup(h);
  StepOptions options;
  options.long_gemm_k = dma_training ? 0 : 1024;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  Program train;
  if (dma_training) {
    const uint64_t slow = kScratch0 + 0x60000;
    h.mem_load(slow, random_bytes(h.rng, 0x8000));
    h.env.mem.add_delay(slow, slow + 0x8000, 200, 0);
    train.load(0, kEntryIn, 0x60000, 1024, 1024, 32, layout.train_data, 16);
    train.store(SNR_WAIT_DMA, kEntryWork, 0, 1024, 1024, 32, layout.train_data, 16);
    train.commit();
  } else {
    train = plan.program;
  }

  const uint64_t slow = kScratch0 + 0x70000;
  h.mem_load(slow, random_bytes(h.rng, 0x4000));
  h.env.mem.add_delay(slow, slow + 0x4000, 1500, 0);
  Program infer;
  infer.load(0, kEntryIn, 0x70000, 1024, 1024, 16, layout.infer_data, 16);
  infer.store(SNR_WAIT_DMA, kEntryOut, 0x30000, 1024, 1024, 16, layout.infer_data, 16);
  infer.end();

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
  if (dma_training) {
    h.env.wait_until([&] { return h.env.mem.reads_outstanding() >= 8; }, 200000, "the slow training load");
  } else {
    h.env.wait_until([&] { return h.stat(SNR_STAT_GEMM_BUSY) > 1500; }, 3000000, "the long GEMM");
  }
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.env.wait_until([&] { return (h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_PREEMPTED) != 0; }, 200000,
                   "training preempted by the inference job");
  h.note(std::to_string(h.env.mem.reads_outstanding()) + " read bursts open when the abort is written");
  h.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
  h.wait_jobs(2000000);

  h.model.start_job(snr::CLS_TRAIN);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  // Ops ahead of the long GEMM ran before the abort; none after it issues.
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, dma_training ? 0 : plan.long_gemm_op);
  h.model.run_job(snr::CLS_TRAIN);
  h.expect_status(step, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted training job");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the abort");
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry)
    h.exclude(versioned_base(entry, 1), versioned_base(entry, 1) + kVersionedSize);
  h.exclude(kScratch1, kScratch1 + 0x20000);
  h.finish(false);
}

}  // namespace

// CFG_LR is written at one cycle offset from the training doorbell per run.
// Every run restarts from reset with the bus models reseeded, so runs
// differ only in when the write lands, and the offsets run from before the
// descriptor fetch to past the job's start. Each job must take the old or
// the new value, the runs that take it must all come before those that do
// not, and each job's update must match the model run in that order. The
// last offset taken is the cycle in which the job starts.
SNR_TEST(config_at_start_sweep, kGroupSmall, 20000000) {
  const uint64_t bus_seed = h.rng();
  const unsigned count = 32;
  const uint32_t lr_new = q16(0.25);
  std::vector<uint8_t> data;
  for (unsigned k = 0; k < 3; ++k) {
    const auto part = random_elems(h.rng, count, SNR_FMT_INT32, -(1 << 20), 1 << 20);
    data.insert(data.end(), part.begin(), part.end());
  }
  int64_t last_taken = -1, first_missed = -1;
  bool ordered = true;
  unsigned runs = 0;
  for (int64_t offset = 0; offset < 160; ++offset) {
    h.reset();
    h.env.mem.reseed(bus_seed);
    h.env.axil.reseed(bus_seed + 1);
    const Layout layout = common_setup(h);
    h.mem_load(kScratch0, data);
    const uint32_t g = layout.train_data, w = g + 2, m = w + 2, w2 = m + 2, m2 = w2 + 2, c = m2 + 2;
    Program p;
    p.load(0, kEntryIn, 0x000, 128, 128, 1, g, 2);
    p.load(0, kEntryIn, 0x080, 128, 128, 1, w, 2);
    p.load(0, kEntryIn, 0x100, 128, 128, 1, m, 2);
    OptArgs o;
    o.fn = SNR_OPT_UPDATE;
    o.count = count;
    o.r[0] = ref(g, 1, SNR_FMT_INT32, 16);
    o.r[1] = ref(w, 1, SNR_FMT_INT32, 16);
    o.r[2] = ref(m, 1, SNR_FMT_INT32, 16);
    o.r[3] = ref(w2, 1, SNR_FMT_INT32, 16);
    o.r[4] = ref(m2, 1, SNR_FMT_INT32, 16);
    o.r[5] = ref(c, 1, SNR_FMT_INT16, 8);
    p.opt(SNR_WAIT_DMA, o);
    p.store(SNR_WAIT_OPT, kEntryOut, 0x000, 128, 128, 1, w2, 2);
    p.store(0, kEntryOut, 0x080, 128, 128, 1, m2, 2);
    p.end();

    h.env.axil.set_max_delay(0);
    const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
    const uint64_t doorbell = h.last_write_cycle();
    while (h.env.cycle() < doorbell + static_cast<uint64_t>(offset)) h.env.step();
    const AxilAccess write = h.env.access(true, SNR_REG_CFG_LR, lr_new);
    h.env.axil.set_max_delay(3);
    h.wait_jobs(200000);
    const int64_t landed = static_cast<int64_t>(write.accept_cycle - doorbell);
    const uint32_t act = h.reg_read(SNR_REG_ACT_LR);
    const bool taken = act == lr_new;
    h.expect(taken || act == q16(0.125), "ACT_LR " + hex32(act) + " is neither the old nor the new value");

    // the model takes the write on the side the block chose
    if (taken) {
      h.model.reg_write(SNR_REG_CFG_LR, lr_new);
      h.model.run_all();
    } else {
      h.model.start_job(snr::CLS_TRAIN);
      h.model.reg_write(SNR_REG_CFG_LR, lr_new);
      h.model.run_job(snr::CLS_TRAIN);
    }
    const std::string what = "write landing " + std::to_string(landed) + " cycles after the doorbell";
    h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, what);
    h.compare_region({kScratch1, kScratch1 + 0x100, what + ": update results"});
    h.expect_eq(act, h.model.reg_read(SNR_REG_ACT_LR).data, what + ": ACT_LR");
    ++runs;
    if (taken) {
      if (first_missed >= 0) ordered = false;
      last_taken = landed;
    } else if (first_missed < 0) {
      first_missed = landed;
    }
    if (first_missed >= 0 && landed > first_missed + 20) break;
  }
  h.note(std::to_string(runs) + " runs, last write taken at +" + std::to_string(last_taken) + ", first missed at +" +
         std::to_string(first_missed));
  std::printf("  config write taken up to +%lld cycles after the doorbell, missed from +%lld\n",
              static_cast<long long>(last_taken), static_cast<long long>(first_missed));
  h.expect(ordered, "a write was taken after an earlier one was missed");
  h.expect(last_taken >= 0 && first_missed > last_taken, "the sweep holds both sides of the job start");
  h.expect(first_missed == last_taken + 1, "no cycle between the last write taken and the first missed");
}

// A training job that starts while an inference job runs is preempted
// before its first op issues; the abort lands while its preload and the
// inference reads are open.
SNR_TEST(abort_preempted_at_start, kGroupSmall, 8000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const uint64_t slow = kScratch0 + 0x70000;
  h.mem_load(slow, random_bytes(h.rng, 0x4000));
  h.env.mem.add_delay(slow, slow + 0x4000, 1500, 0);
  h.env.mem.add_delay(kTrainImage, kTrainImage + 0x8000, 400, 0);
  Program infer;
  infer.load(0, kEntryIn, 0x70000, 1024, 1024, 16, layout.infer_data, 16);
  infer.store(SNR_WAIT_DMA, kEntryOut, 0x30000, 1024, 1024, 16, layout.infer_data, 16);
  infer.end();

  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.env.wait_until([&] { return h.env.mem.reads_outstanding() >= 8; }, 200000, "the slow inference load");
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return (h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_PREEMPTED) != 0; }, 200000,
                   "training preempted at its start");
  h.note(std::to_string(h.env.mem.reads_outstanding()) + " read bursts open when the abort is written");
  h.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
  h.wait_jobs(2000000);

  h.model.start_job(snr::CLS_INFER);
  h.model.start_job(snr::CLS_TRAIN);
  h.model.run_job(snr::CLS_INFER);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, 0);
  h.model.run_job(snr::CLS_TRAIN);
  h.expect_status(step, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted training job");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the abort");
  h.finish(false);
}

SNR_TEST(abort_stopping_gemm, kGroupSmall, 8000000) { abort_while_stopping(h, false); }
SNR_TEST(abort_stopping_dma, kGroupSmall, 8000000) { abort_while_stopping(h, true); }

}  // namespace tb

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>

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
  unsigned in_place_pct = 15;  // vector ops that write r3 over r0
  bool hold_write_errors = true;  // half of the failing training write responses come late
  bool step_end_reads = true;  // step registers read at each step's end
  unsigned aim_pct = 0;  // committing steps whose last write response is held for an aimed abort or doorbell
  bool aim_aborts = false;  // half of the aims are aborts, else all are doorbells
  bool require_windows = false;  // fail unless aimed aborts and doorbells land on both sides of the flip
};

enum AimKind : unsigned { kAimNone, kAimAbort, kAimDoorbell };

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
  unsigned error_hold = 0;  // extra cycles before the failing write response
  uint64_t drop_lo = 0, drop_hi = 0;  // a failing burst that the job ran past
  bool error_sent = false;  // the failing burst is out and its response is held
  std::vector<snr::Config> configs;  // active sets the block may have taken, training only
  size_t span = 0;  // index of an inference job's doorbell-to-end span
  unsigned aim = kAimNone;  // training: what lands after its last write response
  bool aim_armed = false;  // its last write response is held
  uint64_t aim_cycle = 0;  // the aimed abort or doorbell was accepted
  int64_t aim_target = 0, aim_lead = 0;  // offset aimed at, and the correction used for it
  unsigned aim_infer = 0;  // index of the aimed inference job
};

// What a job stopped by an abort or an error may have done: a run from its
// start without the abort or the injected error, and a run with the error.
struct Bounds {
  uint32_t flags = 0;  // status bits 7 to 4 that either run sets
  uint64_t loss = 0, norm = 0;
  bool norm_sat = false;
  std::vector<snr::TableEvent> tables;  // loads of the run without the error, in order
  std::array<uint64_t, snr::STAT_COUNT> stats{};
  std::unordered_map<uint64_t, std::vector<uint8_t>> writes;  // values either run writes
};

struct ErrorWindow {
  uint32_t info;  // ERR_INFO of the error
  uint64_t first, last;  // its error response on the bus, and its status word seen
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
  Scenario(Harness& h, const ScenarioOptions& options) : h_(h), options_(options), gen_(h.rng, h.build) {
    std::mt19937_64 copy = h.rng;
    aim_rng_.seed(copy() ^ 0xC0113171);
  }
  void run();

 private:
  void setup();
  void post(unsigned cls, bool probe = false);
  void process();
  void fetched(unsigned cls, Tracked& job);
  void ended(unsigned cls, Tracked& job);
  void run_model_job(snr::Model& model, unsigned cls, const Tracked& job, snr::JobRecord* record);
  void choose_config(Tracked& job);
  bool model_matches(const snr::Model& model, const Tracked& job, uint32_t status);
  void compare_status(const Tracked& job, uint32_t block, uint32_t model, const std::string& what);
  Bounds bounds(const snr::Model& start, unsigned cls, const Tracked& job);
  void check_stopped(Tracked& job, const snr::Model& before, const snr::JobRecord& record, uint32_t block,
                     size_t tables_run, const std::string& what);
  bool check_written(const snr::Model& before, const Bounds& b, uint64_t lo, uint64_t hi, const std::string& what);
  bool write_error_late_ok(const Tracked& job);
  void apply_tables(unsigned cls, const std::vector<snr::TableEvent>& events, size_t from, size_t to);
  std::vector<snr::TableEvent> take_tables(unsigned cls);
  void aim_at_commit();
  void aim_at_write_error();
  void classify_aim(const Tracked& job, unsigned outcome);
  void compare_step_registers(bool at_end, const std::string& when);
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
  // Allowed outcomes where the specification leaves a register to timing.
  std::array<std::set<uint32_t>, 2> table_sets_;  // TABLE_STATUS bits of each class
  std::array<int64_t, snr::STAT_COUNT> stat_lo_{}, stat_hi_{};  // offsets from the model's counters
  std::vector<ErrorWindow> error_windows_;  // since the last reset
  bool step_exact_ = true;  // the last training job ended without an abort or error
  uint64_t loss_max_ = 0, norm_max_ = 0;
  bool norm_sat_allowed_ = false;
  std::vector<snr::Config> act_allowed_;  // empty when the model's active set is exact
  std::vector<std::pair<uint64_t, uint64_t>> infer_spans_;  // doorbell to status word of every inference job

  // aim at the commit
  int64_t flip_aborted_ = 0, flip_committed_ = 40;  // offsets that gave each outcome, closest to the flip
  int64_t status_offset_ = 12;  // last write response to the status write, as last seen
  int64_t pin_new_from_ = 0;  // doorbell offsets below this pinned the old step
  int64_t aim_lead_ = 0;  // acceptance less response latency of an aimed write
  std::mt19937_64 aim_rng_;  // aims draw apart from the main stream
  unsigned shadow_hold_ = 0;  // extra cycles of every shadow write response
  size_t aw_seen_ = 0;  // write addresses looked at for a held failing burst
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
  for (unsigned cls = 0; cls < 2; ++cls) table_sets_[cls] = {h_.model.tables[cls].status_bits()};
  stat_lo_.fill(0);
  stat_hi_.fill(0);
  error_windows_.clear();
  act_allowed_.clear();
  step_exact_ = true;
}

// JOBS

void Scenario::post(unsigned cls, bool probe) {
  RandJobConfig config;
  config.cls = cls;
  config.index = posted_[cls];
  config.win_base = cls == SNR_CLASS_TRAIN ? train_base_ : infer_base_;
  config.win_limit = cls == SNR_CLASS_TRAIN ? train_limit_ : infer_limit_;
  config.commit = cls == SNR_CLASS_TRAIN && h_.rng() % 4 != 0;
  config.body_ops = options_.body_ops;
  config.scale = cls == SNR_CLASS_TRAIN ? 2 : 1;
  config.tables = &tables_;
  config.pin_probe = probe;
  config.in_place_pct = options_.in_place_pct;
  const bool aim = config.commit && options_.aim_pct && aim_rng_() % 100 < options_.aim_pct;
  config.dirty = aim;
  Tracked job;
  job.job = gen_.generate(config);
  if (aim && job.job.tail_store_op != UINT32_MAX) job.aim = kAimDoorbell;
  for (const auto& input : job.job.inputs) h_.mem_load(input.first, input.second);
  h_.mem_load(job.job.image_addr, job.job.program.image());
  h_.note_program(cls == SNR_CLASS_TRAIN ? "training program" : "inference program", job.job.program);
  for (unsigned k = 0; k < job.job.kinds.size(); ++k) hit(std::string("op ") + rand_kind_name(job.job.kinds[k]));
  cover_["ops free to overlap an earlier op of another unit"] += job.job.concurrent_pairs;
  cover_["vector op in place"] += job.job.in_place_ops;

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

  // A late response leaves time for a preemption to stop the store first.
  if (job.write_error && cls == SNR_CLASS_TRAIN && options_.hold_write_errors && aim_rng_() % 2 == 0)
    job.error_hold = 300 + static_cast<unsigned>(aim_rng_() % 1500);
  if (job.error_hold) hit("training write error response held");

  const bool irq = h_.rng() % 4 != 0;
  job.slot = h_.post(cls, descriptor(job.job.prog_line, static_cast<uint16_t>(job.job.program.size()), job.job.image_addr,
                                     irq, job.job.args));
  open_[cls].push_back(job);
  refresh_errors();
  ++posted_[cls];
  ++ring_jobs_[cls];
  h_.doorbell(cls);
  open_[cls].back().doorbell_cycle = h_.last_write_cycle();
  if (cls == SNR_CLASS_INFER) {
    open_[cls].back().span = infer_spans_.size();
    infer_spans_.push_back({h_.last_write_cycle(), UINT64_MAX});
  }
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
  h_.env.mem.clear_delays();
  if (shadow_hold_) h_.env.mem.add_delay(kRandVersioned, rand_versioned_base(kRandEntryWork, 1) + kRandVersionedSize, 0, shadow_hold_);
  for (unsigned cls = 0; cls < 2; ++cls) {
    for (const auto& job : open_[cls]) {
      if (job.read_error) h_.env.mem.add_error(job.error_addr, job.error_addr + 16, true, false);
      if (job.write_error) h_.env.mem.add_error(job.error_addr, job.error_addr + 16, false, true);
      if (job.error_hold) h_.env.mem.add_delay(job.error_addr, job.error_addr + 16, 0, job.error_hold);
    }
  }
}

void Scenario::run_model_job(snr::Model& model, unsigned cls, const Tracked& job, snr::JobRecord* record) {
  model.clear_injected_errors();
  if (job.read_error) model.inject_error(job.error_addr, 16, snr::Dir::kRead);
  if (job.write_error && !job.drop_hi) model.inject_error(job.error_addr, 16, snr::Dir::kWrite);
  if (job.drop_hi) model.drop_writes(job.drop_lo, job.drop_hi - job.drop_lo);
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

// A late write error is reported at the END or COMMIT only when its store
// was stopped by preemption between the burst and its response, so training
// must have been held by an inference job in that time.
bool Scenario::write_error_late_ok(const Tracked& job) {
  if (job.job.cls != SNR_CLASS_TRAIN) return false;
  for (const auto& error : h_.env.mem.error_log()) {
    if (!error.write || error.issue_cycle < job.doorbell_cycle) continue;
    const uint64_t end = (error.addr & ~uint64_t{15}) + 16 * error.beats;
    if (error.addr >= job.error_addr + 16 || end <= job.error_addr) continue;
    for (const auto& span : infer_spans_)
      if (span.first <= error.response_cycle && error.issue_cycle <= span.second) return true;
  }
  return false;
}

void Scenario::compare_status(const Tracked& job, uint32_t block, uint32_t model, const std::string& what) {
  const unsigned code = (block & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;
  const unsigned op = (block & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  const unsigned model_op = (model & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  const uint32_t head = SNR_STATUS_OUTCOME_MASK | SNR_STATUS_CODE_MASK;
  if (job.write_error && code == SNR_ERR_WR_RESP && op != model_op) {
    h_.expect(op == job.job.last_op && write_error_late_ok(job),
              what + ": write error reported at op " + std::to_string(op) + ", not at its store (op " +
                  std::to_string(model_op) + "), and its store was not stopped by a preemption");
    h_.expect_eq(block & head, model & head, what + ": outcome and code of a late write error");
    hit("write error at the last op");
    return;
  }
  if (code == SNR_ERR_WR_RESP) hit("write error at the store");
  h_.expect_eq(block & (head | SNR_STATUS_OP_MASK), model & (head | SNR_STATUS_OP_MASK),
               what + ": outcome, code and op index of the status word");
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
  if (job.aim != kAimNone) {
    h_.env.mem.hold_b(job.job.tail_lo, job.job.tail_hi);
    job.aim_armed = true;
  }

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

// Picks the active set that gives the job's own results. Where several do,
// or none (a stopped job), each of them stays allowed for ACT_*.
void Scenario::choose_config(Tracked& job) {
  act_allowed_.clear();
  if (job.configs.size() > 1) {
    const uint32_t block = h_.status_word(job.slot);
    std::vector<snr::Config> matched;
    for (const auto& config : job.configs) {
      snr::Model copy(h_.model);
      copy.active = config;
      snr::JobRecord trial;
      run_model_job(copy, SNR_CLASS_TRAIN, job, &trial);
      if (block != 0 && model_matches(copy, job, trial.status)) matched.push_back(config);
    }
    act_allowed_ = matched.empty() ? job.configs : matched;
    hit(std::string("config write near a training start, ") +
        (matched.size() == 1 ? (matched[0].lr == job.configs[0].lr && matched[0].mu == job.configs[0].mu &&
                                        matched[0].gscale == job.configs[0].gscale
                                    ? "taken"
                                    : "not taken")
                             : "either"));
    if (act_allowed_.size() == 1) act_allowed_.clear();
    h_.model.active = matched.empty() ? job.configs[0] : matched[0];
  } else if (!job.configs.empty()) {
    h_.model.active = job.configs[0];
  }
}

std::vector<snr::TableEvent> Scenario::take_tables(unsigned cls) {
  std::vector<snr::TableEvent> events;
  for (const auto& event : h_.model.table_log)
    if (event.cls == cls) events.push_back(event);
  h_.model.table_log.clear();
  return events;
}

// Every candidate of TABLE_STATUS goes through loads [from, to) of a job.
void Scenario::apply_tables(unsigned cls, const std::vector<snr::TableEvent>& events, size_t from, size_t to) {
  std::set<uint32_t> next;
  for (uint32_t bits : table_sets_[cls]) {
    if (from == 0) next.insert(bits);
    for (size_t k = 0; k < to; ++k) {
      const unsigned shift = 3 * events[k].table;
      uint32_t field = bits >> shift & 7;
      const unsigned active = field >> 2 & 1;
      if (events[k].ok) {
        field = (field | 1u << (active ^ 1)) ^ 4u;
      } else {
        field &= ~(1u << (active ^ 1));
      }
      bits = (bits & ~(7u << shift)) | field << shift;
      if (k + 1 >= from) next.insert(bits);
    }
  }
  table_sets_[cls] = next;
}

Bounds Scenario::bounds(const snr::Model& start, unsigned cls, const Tracked& job) {
  Bounds b;
  std::vector<std::pair<uint64_t, uint8_t>> trace;
  // A step that may have taken either configuration set is run with each.
  std::vector<snr::Config> configs = {start.active};
  if (cls == SNR_CLASS_TRAIN && job.configs.size() > 1) configs = job.configs;
  for (size_t k = 0; k < configs.size(); ++k) {
    for (unsigned pass = 0; pass < 2; ++pass) {
      if (pass == 1 && !job.read_error && !job.write_error) break;
      snr::Model copy(start);
      copy.active = configs[k];
      copy.write_trace = &trace;
      copy.table_log.clear();
      snr::JobRecord record;
      if (pass == 0) {
        copy.clear_injected_errors();
        copy.run_job(static_cast<snr::Class>(cls), &record);
      } else {
        run_model_job(copy, cls, job, &record);
      }
      copy.write_trace = nullptr;
      b.flags |= record.status & (SNR_STATUS_STEP_INVALID | SNR_STATUS_WR_ERR | SNR_STATUS_RD_ERR | SNR_STATUS_LOSS_SAT);
      if (pass == 0) {
        b.loss = std::max(b.loss, copy.step.loss);
        b.norm = std::max(b.norm, copy.step.norm);
        b.norm_sat = b.norm_sat || copy.step.norm_sat;
        if (k == 0) {
          for (const auto& event : copy.table_log)
            if (event.cls == cls) b.tables.push_back(event);
        }
        for (unsigned index = 0; index < snr::STAT_COUNT; ++index) b.stats[index] = std::max(b.stats[index], copy.stats[index]);
      }
    }
  }
  for (const auto& write : trace) b.writes[write.first].push_back(write.second);
  return b;
}

// A stopped job leaves every byte it may write with its old value or with a
// value that the job writes there in a run without the abort or the error.
bool Scenario::check_written(const snr::Model& before, const Bounds& b, uint64_t lo, uint64_t hi, const std::string& what) {
  uint64_t bad = 0, first = 0;
  std::string detail;
  for (uint64_t addr = lo; addr < hi; ++addr) {
    const uint8_t got = h_.env.mem.byte(addr);
    if (got == before.mem.read8(addr)) continue;
    const auto it = b.writes.find(addr);
    if (it != b.writes.end() && std::find(it->second.begin(), it->second.end(), got) != it->second.end()) continue;
    if (bad++ == 0) first = addr;
    if (bad <= 8) {
      char text[96];
      std::snprintf(text, sizeof text, "\n    %s: block %02x, before %02x, written", hex32(addr).c_str(), got,
                    before.mem.read8(addr));
      detail += text;
      if (it != b.writes.end())
        for (uint8_t value : it->second) std::snprintf(text, sizeof text, " %02x", value), detail += text;
    }
  }
  h_.expect(bad == 0, what + ": " + std::to_string(bad) + " bytes hold neither their old value nor one the job writes, first at " +
                          hex32(first) + detail);
  sync_from_block(lo, hi);
  return bad == 0;
}

// Status word, memory, registers and counters of a job that an abort or an
// error stopped, against the bounds of the specification. The model then
// takes the block's outcome, so later jobs are compared exactly.
void Scenario::check_stopped(Tracked& job, const snr::Model& before, const snr::JobRecord& record, uint32_t block,
                             size_t tables_run, const std::string& what) {
  const unsigned cls = job.job.cls;
  const Bounds b = bounds(before, cls, job);
  const uint32_t flags = SNR_STATUS_STEP_INVALID | SNR_STATUS_WR_ERR | SNR_STATUS_RD_ERR | SNR_STATUS_LOSS_SAT;
  const unsigned outcome = block & SNR_STATUS_OUTCOME_MASK;
  const unsigned code = (block & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;

  // status word
  if (outcome == SNR_OUTCOME_ABORTED) {
    h_.expect_eq(block & ~flags, record.status & ~flags, what + ": aborted status word");
  } else {
    compare_status(job, block, record.status, what);
  }
  h_.expect((block & flags & ~b.flags) == 0, what + ": status flags " + hex32(block & flags) +
                                                  " beyond those of a run without the stop, " + hex32(b.flags));
  if (outcome == SNR_OUTCOME_ERROR && code == SNR_ERR_RD_RESP)
    h_.expect((block & SNR_STATUS_RD_ERR) != 0, what + ": read error without its flag");
  if (outcome == SNR_OUTCOME_ERROR && code == SNR_ERR_WR_RESP)
    h_.expect((block & SNR_STATUS_WR_ERR) != 0, what + ": write error without its flag");
  sync_from_block(job.slot + SNR_DESC_STATUS_OFFSET, job.slot + SNR_DESC_STATUS_OFFSET + 4);

  // memory the job may have written
  check_written(before, b, job.job.out_lo, job.job.out_hi, what + " output");
  if (cls == SNR_CLASS_TRAIN) {
    // The next step writes the same shadows once it has started.
    const bool next_started = open_[0].size() > 1 && open_[0][1].fetched;
    for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
      const uint64_t base = rand_versioned_base(entry, h_.model.tt[entry].committed ? 0 : 1);
      if (next_started) {
        sync_from_block(base, base + kRandVersionedSize);
      } else {
        check_written(before, b, base, base + kRandVersionedSize, what + ": shadow of entry " + std::to_string(entry));
      }
    }
    hit(next_started ? "stopped step, shadows left to the next step" : "stopped step, shadows checked");
  }

  // class flags as the status word reports them
  snr::StepState& step = h_.model.step;
  step.wr_err[cls] = (block & SNR_STATUS_WR_ERR) != 0;
  step.rd_err[cls] = (block & SNR_STATUS_RD_ERR) != 0;
  if (cls == SNR_CLASS_TRAIN) {
    step.step_invalid = (block & SNR_STATUS_STEP_INVALID) != 0;
    step.loss_sat = (block & SNR_STATUS_LOSS_SAT) != 0;
    step_exact_ = false;
    loss_max_ = b.loss;
    norm_max_ = b.norm;
    norm_sat_allowed_ = b.norm_sat;
  }

  // tiles and bytes lie between none and what the run without the stop counts
  for (unsigned index : {snr::STAT_TILES, snr::STAT_BYTES_LOADED, snr::STAT_BYTES_STORED}) {
    const int64_t model_part = static_cast<int64_t>(h_.model.stats[index] - before.stats[index]);
    const int64_t full = static_cast<int64_t>(b.stats[index] - before.stats[index]);
    stat_lo_[index] -= model_part;
    stat_hi_[index] += std::max<int64_t>(full - model_part, 0);
  }

  // Table loads are not stopped: every load ahead of the failing op ran,
  // and those behind it may have.
  apply_tables(cls, b.tables, outcome == SNR_OUTCOME_ABORTED ? 0 : tables_run, b.tables.size());

  if (outcome == SNR_OUTCOME_ERROR) {
    uint64_t first = job.doorbell_cycle;
    for (const auto& error : h_.env.mem.error_log()) {
      const uint64_t end = (error.addr & ~uint64_t{15}) + 16 * error.beats;
      if (error.issue_cycle >= job.doorbell_cycle && error.addr < job.error_addr + 16 && job.error_addr < end) {
        first = error.response_cycle;
        break;
      }
    }
    const uint32_t info = code | cls << 8 | (block & SNR_STATUS_OP_MASK);
    error_windows_.push_back({info, first, h_.env.cycle()});
  }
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
  const bool stopped = outcome == SNR_OUTCOME_ABORTED || outcome == SNR_OUTCOME_ERROR;

  if (cls == SNR_CLASS_INFER) {
    infer_spans_[job.span].second = h_.env.cycle();
    // Both orders against a training step that the model has not run yet.
    const bool training_open = h_.model.job[snr::CLS_TRAIN].active && !open_[SNR_CLASS_TRAIN].empty() &&
                               !open_[SNR_CLASS_TRAIN].front().model_done;
    bool train_first = false;
    if (training_open) {
      snr::Model before(h_.model);
      before.start_job(snr::CLS_INFER);
      run_model_job(before, cls, job, &record);
      if (!model_matches(before, job, record.status) && !job.write_error && !stopped) {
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
      const auto events = take_tables(SNR_CLASS_TRAIN);
      apply_tables(SNR_CLASS_TRAIN, events, events.size(), events.size());
      hit("inference pinned a step that committed while it waited");
    }
    h_.model.start_job(snr::CLS_INFER);
    const snr::Model before(h_.model);
    run_model_job(h_.model, cls, job, &record);
    const auto events = take_tables(cls);
    if (stopped) {
      check_stopped(job, before, record, block, events.size(), what);
    } else {
      compare_status(job, block, record.status, what);
      h_.expect_eq(block & ~(SNR_STATUS_OP_MASK | SNR_STATUS_CODE_MASK | SNR_STATUS_OUTCOME_MASK),
                   record.status & ~(SNR_STATUS_OP_MASK | SNR_STATUS_CODE_MASK | SNR_STATUS_OUTCOME_MASK),
                   what + ": status flags");
      apply_tables(cls, events, events.size(), events.size());
      h_.compare_region({job.job.out_lo, job.job.out_hi, what + " output"});
    }
    return;
  }

  // training
  if (job.aim_armed) h_.env.mem.release_b();
  if (job.aim != kAimNone) classify_aim(job, outcome);
  // A write error at the END or COMMIT: the job ran every op to its end, and
  // only the failing burst's bytes are missing, for stores and read-backs
  // alike, so the model runs it the same way and is compared exactly.
  const unsigned code = (block & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;
  const unsigned op = (block & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  bool late = false;
  if (job.write_error && outcome == SNR_OUTCOME_ERROR && code == SNR_ERR_WR_RESP && op == job.job.last_op &&
      !job.model_done) {
    h_.expect(write_error_late_ok(job), what + ": write error reported at op " + std::to_string(op) +
                                            ", and its store was not stopped by a preemption");
    for (const auto& error : h_.env.mem.error_log()) {
      const uint64_t end = (error.addr & ~uint64_t{15}) + 16 * error.beats;
      if (error.write && error.issue_cycle >= job.doorbell_cycle && error.addr < job.error_addr + 16 && job.error_addr < end) {
        job.drop_lo = error.addr;
        job.drop_hi = end;
      }
    }
    late = job.drop_hi != 0;
    hit("write error at the last op");
  }
  if (job.model_done) {
    h_.expect_eq(block, job.model_status, what + ": status word against the model run ahead of an inference job");
    step_exact_ = true;
  } else if (late) {
    choose_config(job);
    run_model_job(h_.model, SNR_CLASS_TRAIN, job, &record);
    const auto events = take_tables(cls);
    h_.expect_eq(block, record.status, what + ": status word of a job run past its failing write");
    apply_tables(cls, events, events.size(), events.size());
    step_exact_ = true;
    h_.compare_region({job.job.out_lo, job.job.out_hi, what + " output"});
    uint64_t first = job.doorbell_cycle;
    for (const auto& error : h_.env.mem.error_log())
      if (error.write && error.addr == job.drop_lo && error.issue_cycle >= job.doorbell_cycle) first = error.response_cycle;
    error_windows_.push_back({code | cls << 8 | (block & SNR_STATUS_OP_MASK), first, h_.env.cycle()});
  } else {
    if (outcome == SNR_OUTCOME_ABORTED)
      h_.expect(aborted_any_ && abort_cycle_ >= job.doorbell_cycle, what + " ended aborted with no abort written while it ran");
    choose_config(job);
    const snr::Model before(h_.model);
    if (outcome == SNR_OUTCOME_ABORTED) h_.model.request_abort(snr::AbortTiming::kBeforeFlip, 0);
    run_model_job(h_.model, SNR_CLASS_TRAIN, job, &record);
    const auto events = take_tables(cls);
    if (stopped) {
      check_stopped(job, before, record, block, events.size(), what);
    } else {
      h_.expect_eq(block, record.status, what + ": status word");
      apply_tables(cls, events, events.size(), events.size());
      step_exact_ = true;
      h_.compare_region({job.job.out_lo, job.job.out_hi, what + " output"});
    }
  }
  // Until the next step is fetched, the step registers are this step's.
  if (options_.step_end_reads && fetches_[0] == fetch_log_[0].size() && !(open_[0].size() > 1 && open_[0][1].fetched))
    compare_step_registers(false, what + ", at its end: ");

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

// Fetches and ends in the order they happened on the bus. A job ends when
// its status write is answered, and only then is its status word in memory.
void Scenario::process() {
  auto status_time = [&](const Tracked& job) {
    const uint64_t addr = (job.slot + SNR_DESC_STATUS_OFFSET) & ~uint64_t{15};
    const auto& log = h_.env.mem.b_log();
    for (auto it = log.rbegin(); it != log.rend() && it->issue_cycle >= job.doorbell_cycle; ++it)
      if (it->addr == addr) return it->response_cycle;
    return h_.env.cycle();
  };
  while (true) {
    uint64_t best = UINT64_MAX;
    int kind = -1;
    unsigned which = 0;
    for (unsigned cls = 0; cls < 2; ++cls) {
      if (!open_[cls].empty() && h_.status_word(open_[cls].front().slot) != 0) {
        const uint64_t at = status_time(open_[cls].front());
        if (at < best) best = at, kind = 1, which = cls;
      }
    }
    for (unsigned cls = 0; cls < 2; ++cls) {
      if (fetches_[cls] < fetch_log_[cls].size() && fetch_log_[cls][fetches_[cls]] < best)
        best = fetch_log_[cls][fetches_[cls]], kind = 0, which = cls;
    }
    if (kind < 0) break;
    if (kind == 0) {
      ++fetches_[which];
      for (auto& job : open_[which]) {
        if (!job.fetched) {
          job.fetch_cycle = best;
          fetched(which, job);
          break;
        }
      }
      continue;
    }
    Tracked& job = open_[which].front();
    if (!job.fetched) fetched(which, job);
    ended(which, job);
    open_[which].pop_front();
    refresh_errors();
  }
}

// HOST ACTIONS

uint32_t Scenario::busy_units() {
  std::array<uint32_t, kNumUnits> before{};
  uint32_t units = 0;
  for (unsigned u = 0; u < kNumUnits; ++u) before[u] = h_.reg_read(SNR_REG_STAT_LO(SNR_STAT_BUSY(SNR_CLASS_TRAIN, u)));
  for (unsigned u = 0; u < kNumUnits; ++u) {
    if (h_.reg_read(SNR_REG_STAT_LO(SNR_STAT_BUSY(SNR_CLASS_TRAIN, u))) != before[u]) units |= 1u << u;
  }
  return units;
}

const char* const kUnitNames[kNumUnits] = {"load", "gemm", "vector", "optimizer", "store"};
constexpr unsigned kTargetCommit = kNumUnits;

// Polls until training shows the target state: a unit busy (a unit number)
// or a commit in progress (kTargetCommit). Returns false when it does not
// come in time.
bool Scenario::wait_for(unsigned target, uint64_t max_cycles) {
  const uint64_t end = h_.env.cycle() + max_cycles;
  while (h_.env.cycle() < end) {
    process();
    aim_at_commit();
    const uint32_t state = h_.reg_read(SNR_REG_STATE);
    const bool running = (state & SNR_STATE_TRAIN_ACTIVE) && !(state & SNR_STATE_INFER_ACTIVE);
    if (target == kTargetCommit && (state & SNR_STATE_COMMIT_BUSY)) return true;
    if (target < kTargetCommit && running && (busy_units() >> target & 1)) return true;
    if (!(state & SNR_STATE_TRAIN_ACTIVE) && open_[0].empty()) return false;
  }
  return false;
}

void Scenario::abort() {
  // A third of the aborts aim at the commit drain and flip.
  if (h_.rng() % 3 == 0) wait_for(kTargetCommit, 6000);
  const uint32_t state = h_.reg_read(SNR_REG_STATE);
  std::string phase = !(state & SNR_STATE_TRAIN_ACTIVE) ? "no training job"
                      : state & SNR_STATE_COMMIT_BUSY  ? "commit"
                      : state & SNR_STATE_TRAIN_PREEMPTED ? "preempted"
                                                          : "running";
  if (phase == "running") {
    const uint32_t units = busy_units();
    for (unsigned u = 0; u < kNumUnits; ++u)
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

// A committing step's last write response is held. Once it is ready, it is
// released and an abort or an inference doorbell is written a chosen number
// of cycles later, so that it lands between that response and the step's
// status write. Aborts close in on the flip from both sides.
void Scenario::aim_at_commit() {
  if (open_[0].empty()) return;
  Tracked& step = open_[0].front();
  if (!step.aim_armed || !h_.env.mem.b_held()) return;
  step.aim_armed = false;

  // The commit follows the response at once only with no unit but the
  // store engine busy and no inference job open.
  const uint32_t state = h_.reg_read(SNR_REG_STATE);
  const bool quiet = (state & SNR_STATE_TRAIN_ACTIVE) && !(state & SNR_STATE_INFER_ACTIVE) && open_[1].empty() &&
                     (busy_units() & ~(1u << SNR_UNIT_STORE)) == 0;
  // Aborts and doorbells take turns at random, but a window not yet hit
  // goes first.
  if (options_.aim_aborts) {
    const unsigned doorbells = cover_["doorbell in the commit, new step pinned"];
    const unsigned aborts = std::min(cover_["abort in the commit drain, step aborted"],
                                     cover_["abort at the commit flip, step committed"]);
    step.aim = doorbells == 0 && aborts > 0   ? kAimDoorbell
               : aborts == 0 && doorbells > 0 ? kAimAbort
               : aim_rng_() % 2 == 0          ? kAimAbort
                                              : kAimDoorbell;
  }
  if (!quiet || (step.aim == kAimDoorbell && posted_[1] >= options_.infer_jobs)) {
    h_.env.mem.release_b();
    hit("aim at the commit skipped, other work open");
    step.aim = kAimNone;
    return;
  }

  const int64_t lo = step.aim == kAimAbort ? flip_aborted_ : pin_new_from_;
  const int64_t last = std::max<int64_t>(status_offset_ - 1, 0);
  const int64_t hi = std::max(step.aim == kAimAbort ? std::min(flip_committed_, last) : last, lo);
  step.aim_target = lo + static_cast<int64_t>(aim_rng_() % static_cast<uint64_t>(hi - lo + 1));
  step.aim_lead = aim_lead_;
  h_.env.axil.set_max_delay(0);
  h_.env.mem.release_b();
  const uint64_t released = h_.env.cycle();
  while (static_cast<int64_t>(h_.env.cycle() - released) < step.aim_target - step.aim_lead) h_.env.step();
  if (step.aim == kAimAbort) {
    const AxilAccess done = h_.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
    abort_cycle_ = done.accept_cycle;
    aborted_any_ = true;
    step.aim_cycle = done.accept_cycle;
  } else {
    post(SNR_CLASS_INFER, true);
    step.aim_cycle = h_.last_write_cycle();
    step.aim_infer = posted_[1] - 1;
  }
  h_.env.axil.set_max_delay(3);
  h_.note("cycle " + std::to_string(step.aim_cycle) + ": " + (step.aim == kAimAbort ? "abort" : "inference doorbell") +
          " aimed " + std::to_string(step.aim_target) + " cycles after the step's last write response");
}

// Once the failing burst of a training store with a late response is sent,
// an inference doorbell stops the store, which may then answer before that
// response, so the error is reported at the END or COMMIT.
void Scenario::aim_at_write_error() {
  const auto& log = h_.env.mem.aw_log();
  for (; aw_seen_ < log.size(); ++aw_seen_) {
    if (open_[0].empty() || !open_[0].front().error_hold) continue;
    Tracked& step = open_[0].front();
    const uint64_t end = (log[aw_seen_].addr & ~uint64_t{15}) + 16 * log[aw_seen_].beats;
    if (log[aw_seen_].addr < step.error_addr + 16 && step.error_addr < end && step.fetched &&
        log[aw_seen_].cycle >= step.fetch_cycle)
      step.error_sent = true;
  }
  if (open_[0].empty() || !open_[0].front().error_sent) return;
  Tracked& step = open_[0].front();
  for (const auto& error : h_.env.mem.error_log()) {
    if (error.write && error.issue_cycle >= step.fetch_cycle && error.addr < step.error_addr + 16 &&
        step.error_addr < (error.addr & ~uint64_t{15}) + 16 * error.beats) {
      step.error_sent = false;
      return;
    }
  }
  // This doorbell may come on top of the scenario's inference jobs.
  if (open_[1].size() >= (1u << ring_log2_[1])) return;
  step.error_sent = false;
  hit("doorbell while a failing write response is held");
  post(SNR_CLASS_INFER);
}

// Where the aimed abort or doorbell landed, from the bus: after the step's
// last write response and before its status write is inside the commit.
void Scenario::classify_aim(const Tracked& step, unsigned outcome) {
  if (step.aim_cycle == 0) return;
  uint64_t response = 0, status = UINT64_MAX;
  for (const auto& record : h_.env.mem.b_log()) {
    const uint64_t end = (record.addr & ~uint64_t{15}) + 16 * record.beats;
    if (record.issue_cycle >= step.fetch_cycle && record.addr < step.job.tail_hi && step.job.tail_lo < end)
      response = record.response_cycle;
  }
  for (const auto& record : h_.env.mem.aw_log()) {
    if (record.cycle >= step.fetch_cycle && record.addr == ((step.slot + SNR_DESC_STATUS_OFFSET) & ~uint64_t{15})) {
      status = record.cycle;
      break;
    }
  }
  if (response == 0) {
    hit("aim at the commit, response not seen");
    return;
  }
  const int64_t offset = static_cast<int64_t>(step.aim_cycle) - static_cast<int64_t>(response);
  aim_lead_ = offset - step.aim_target + step.aim_lead;
  const bool inside = step.aim_cycle >= response && step.aim_cycle < status;
  h_.note("aimed " + std::string(step.aim == kAimAbort ? "abort" : "doorbell") + " landed " + std::to_string(offset) +
          " cycles after the last write response, status write at " +
          (status == UINT64_MAX ? std::string("none") : std::to_string(status - response)));
  if (status != UINT64_MAX && status - response < 64) status_offset_ = static_cast<int64_t>(status - response);
  if (step.aim == kAimAbort && outcome == SNR_OUTCOME_ABORTED) flip_aborted_ = std::max(flip_aborted_, offset + 1);
  if (step.aim == kAimAbort && outcome == SNR_OUTCOME_COMMITTED) flip_committed_ = std::min(flip_committed_, offset);
  if (!inside) {
    hit("aim at the commit, landed outside");
    return;
  }
  if (step.aim == kAimAbort) {
    if (outcome == SNR_OUTCOME_ABORTED) hit("abort in the commit drain, step aborted");
    if (outcome == SNR_OUTCOME_COMMITTED) hit("abort at the commit flip, step committed");
    return;
  }
  bool open = false;
  for (const auto& job : open_[1]) open = open || job.job.index == step.aim_infer;
  if (!open) pin_new_from_ = std::max(pin_new_from_, offset + 1);
  hit(open ? "doorbell in the commit, new step pinned" : "doorbell ahead of the commit, old step pinned");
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
  for (auto& span : infer_spans_) span.second = std::min(span.second, h_.env.cycle());
  refresh_errors();
  aborted_any_ = false;
  config_before_ = snr::Config{};
  setup();
  config_before_ = h_.model.shadow;
  reset_done_ = true;
}

// COMPARISON AT THE END

// ACT_*, LOSS, NORM, STEP_FLAGS and TABLE_STATUS against the model, or
// against the set or range that a stopped job allows. Between jobs only the
// training fields are compared, because inference jobs keep running.
void Scenario::compare_step_registers(bool at_end, const std::string& when) {
  const size_t fetches = fetch_log_[0].size();
  const uint32_t act[3] = {h_.reg_read(SNR_REG_ACT_LR), h_.reg_read(SNR_REG_ACT_MU), h_.reg_read(SNR_REG_ACT_GSCALE)};
  const uint64_t loss = h_.reg_read64(SNR_REG_LOSS_LO), norm = h_.reg_read64(SNR_REG_NORM_LO);
  const uint32_t step_flags = h_.reg_read(SNR_REG_STEP_FLAGS);
  const uint32_t tables = h_.reg_read(SNR_REG_TABLE_STATUS);
  if (fetch_log_[0].size() != fetches) {
    hit("step registers not compared, next step fetched");
    return;
  }

  // ACT_*: the set the last step took
  if (act_allowed_.empty()) {
    h_.expect_eq(act[0], h_.model.active.lr, when + "ACT_LR");
    h_.expect_eq(act[1], h_.model.active.mu, when + "ACT_MU");
    h_.expect_eq(act[2], h_.model.active.gscale, when + "ACT_GSCALE");
  } else {
    bool found = false;
    for (const auto& config : act_allowed_)
      found = found || (config.lr == act[0] && config.mu == act[1] && config.gscale == act[2]);
    h_.expect(found, when + "ACT_LR, ACT_MU, ACT_GSCALE " + hex32(act[0]) + " " + hex32(act[1]) + " " + hex32(act[2]) +
                         " are neither configuration set the last step may have taken");
    hit("ACT_* one of two sets");
  }

  // LOSS, NORM and STEP_FLAGS: exact after a clean step, else bounded by the
  // run of the last step without its stop. The flags other than the norm
  // saturation are those of the last status word of each class.
  const uint32_t mask = at_end ? 0x7Fu : 0x1Fu;
  const uint32_t model_flags = h_.model.step.flags_word() & mask;
  if (step_exact_) {
    h_.expect_eq(loss, h_.model.step.loss, when + "LOSS");
    h_.expect_eq(norm, h_.model.step.norm, when + "NORM");
    h_.expect_eq(step_flags & mask, model_flags, when + "STEP_FLAGS");
  } else {
    h_.expect(loss <= loss_max_, when + "LOSS " + std::to_string(loss) + " above a run of the stopped step, " +
                                     std::to_string(loss_max_));
    h_.expect(norm <= norm_max_, when + "NORM " + std::to_string(norm) + " above a run of the stopped step, " +
                                     std::to_string(norm_max_));
    h_.expect_eq(step_flags & mask & ~SNR_STEP_NORM_SAT, model_flags & ~SNR_STEP_NORM_SAT,
                 when + "STEP_FLAGS but the norm saturation");
    h_.expect(!(step_flags & SNR_STEP_NORM_SAT) || norm_sat_allowed_,
              when + "STEP_FLAGS norm saturation that no run of the step sets");
    hit("LOSS, NORM and STEP_FLAGS bounded by a stopped step");
  }

  // TABLE_STATUS, class by class
  for (unsigned cls = 0; cls < (at_end ? 2u : 1u); ++cls) {
    const uint32_t bits = tables >> (12 * cls) & 0xFFF;
    h_.expect(table_sets_[cls].count(bits) != 0,
              when + "TABLE_STATUS of class " + std::to_string(cls) + " " + hex32(bits) + " is none of the " +
                  std::to_string(table_sets_[cls].size()) + " outcomes the loads allow");
    if (table_sets_[cls].size() > 1) hit("TABLE_STATUS one of several");
  }
  if (!at_end) hit("step registers compared at a step's end");
}

void Scenario::finish() {
  h_.compare_memory("memory at the end");
  auto exact = [&](uint32_t offset, const char* name) {
    h_.expect_eq(h_.reg_read(offset), h_.model.reg_read(offset).data, name);
  };
  exact(SNR_REG_IRQ_STATUS, "IRQ_STATUS");
  exact(SNR_REG_STATE, "STATE");
  exact(SNR_REG_TRAIN_RING_HEAD, "TRAIN_RING_HEAD");
  exact(SNR_REG_INFER_RING_HEAD, "INFER_RING_HEAD");
  exact(SNR_REG_ACT_TWIN_BASE, "ACT_TWIN_BASE");
  exact(SNR_REG_ACT_TWIN_LIMIT, "ACT_TWIN_LIMIT");
  exact(SNR_REG_TT_COMMITTED_LO, "TT_COMMITTED_LO");
  exact(SNR_REG_TT_COMMITTED_HI, "TT_COMMITTED_HI");
  exact(SNR_REG_TT_DIRTY_LO, "TT_DIRTY_LO");
  exact(SNR_REG_TT_DIRTY_HI, "TT_DIRTY_HI");

  // ERR_INFO: the last error taken. An error is taken between its response
  // on the bus and its status word, so any error whose window reaches past
  // the start of every other window may be the last.
  const uint32_t err_info = h_.reg_read(SNR_REG_ERR_INFO);
  if (error_windows_.empty()) {
    exact(SNR_REG_ERR_INFO, "ERR_INFO");
  } else {
    uint64_t latest = 0;
    for (const auto& window : error_windows_) latest = std::max(latest, window.first);
    std::string allowed;
    bool found = false;
    for (const auto& window : error_windows_) {
      if (window.last < latest) continue;
      allowed += " " + hex32(window.info);
      found = found || window.info == err_info;
    }
    h_.expect(found, "ERR_INFO " + hex32(err_info) + " is none of the errors that may be the last:" + allowed);
    hit(allowed.find(' ', 1) == std::string::npos ? "ERR_INFO exact" : "ERR_INFO one of several");
  }

  compare_step_registers(true, "");

  // statistics that do not depend on timing, within what stopped jobs may have done
  for (unsigned index = 0; index < SNR_NUM_STATS; ++index) {
    if (snr::stat_is_timing(index)) continue;
    const int64_t want = static_cast<int64_t>(h_.model.stats[index]);
    const int64_t got = static_cast<int64_t>(h_.stat(index));
    const std::string name = "statistics counter " + std::to_string(index);
    if (stat_lo_[index] == 0 && stat_hi_[index] == 0) {
      h_.expect_eq(static_cast<uint64_t>(got), static_cast<uint64_t>(want), name);
    } else {
      h_.expect(got >= want + stat_lo_[index] && got <= want + stat_hi_[index],
                name + " " + std::to_string(got) + " outside [" + std::to_string(want + stat_lo_[index]) + ", " +
                    std::to_string(want + stat_hi_[index]) + "]");
      hit("statistics bounded by stopped jobs");
    }
  }
  h_.env.step(4);
  h_.expect(h_.env.irq() == h_.model.irq(), "irq against the model");
  h_.expect(h_.env.mem.idle(), "AXI4 traffic still open at the end");
  if (options_.require_windows) {
    for (const char* bin : {"abort in the commit drain, step aborted", "abort at the commit flip, step committed",
                            "doorbell in the commit, new step pinned"})
      h_.expect(cover_[bin] > 0, std::string("no aimed run landed as: ") + bin);
  }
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
    shadow_hold_ = 200 + static_cast<unsigned>(h_.rng() % 1300);
    refresh_errors();
    h_.note("shadow write responses held " + std::to_string(shadow_hold_) + " cycles");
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
    // rand_commit keeps inference away from a step whose response is held.
    const bool armed = options_.require_windows && !open_[0].empty() && open_[0].front().aim_armed;
    if (!armed && posted_[1] < options_.infer_jobs && open_[1].size() < (1u << ring_log2_[1]) &&
        h_.env.cycle() >= next_infer_) {
      // Half of the doorbells wait for a chosen unit to be busy with
      // training work, or for a commit, so every unit state gets preempted.
      if (h_.rng() % 2 == 0) wait_for(static_cast<unsigned>(h_.rng() % (kTargetCommit + 1)), 4000);
      const uint32_t state = h_.reg_read(SNR_REG_STATE);
      if ((state & SNR_STATE_TRAIN_ACTIVE) && !(state & SNR_STATE_INFER_ACTIVE)) {
        if (state & SNR_STATE_COMMIT_BUSY) hit("doorbell during commit");
        const uint32_t units = busy_units();
        for (unsigned u = 0; u < kNumUnits; ++u)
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

    aim_at_commit();
    aim_at_write_error();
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
  options.aim_pct = 30;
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
  options.aim_aborts = aborts;
  return options;
}

// Every committing step is aimed at, half with an abort and half with an
// inference doorbell, and each window must be hit.
ScenarioOptions commit_options() {
  ScenarioOptions options = programs_options();
  options.train_jobs = 24;
  options.infer_jobs = 16;
  options.infer_gap = 12000;
  options.aim_pct = 100;
  options.aim_aborts = true;
  options.require_windows = true;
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
// queued scratchpad lines per class. It keeps the programs and bus timing of
// that run, so it goes without the in-place ops and aims added since.
SNR_TEST(rand_scenario_s2, kGroupSmall, 40000000) {
  ScenarioOptions options = faults_options(true);
  options.in_place_pct = 0;
  options.aim_pct = 0;
  options.hold_write_errors = false;
  options.step_end_reads = false;
  run_scenario(h, options, 0);
}
SNR_TEST(rand_faults, kGroupSmall, 40000000) { run_scenario(h, faults_options(false), 0); }
SNR_TEST(rand_faults_b, kGroupSmall, 40000000) { run_scenario(h, faults_options(false), 0xB); }

// Aborts and inference doorbells written from the last write response of a
// committing step up to its status write.
SNR_TEST(rand_commit, kGroupSmall, 40000000) { run_scenario(h, commit_options(), 0xD); }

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
    train.store(kWaitDma, kEntryWork, 0, 1024, 1024, 32, layout.train_data, 16);
    train.commit();
  } else {
    train = plan.program;
  }

  const uint64_t slow = kScratch0 + 0x70000;
  h.mem_load(slow, random_bytes(h.rng, 0x4000));
  h.env.mem.add_delay(slow, slow + 0x4000, 1500, 0);
  Program infer;
  infer.load(0, kEntryIn, 0x70000, 1024, 1024, 16, layout.infer_data, 16);
  infer.store(kWaitDma, kEntryOut, 0x30000, 1024, 1024, 16, layout.infer_data, 16);
  infer.end();

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
  if (dma_training) {
    h.env.wait_until([&] { return h.env.mem.reads_outstanding() >= 8; }, 200000, "the slow training load");
  } else {
    h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 1500; }, 3000000, "the long GEMM");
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
  int64_t last_taken_after_r = -1, first_missed_after_r = -1;  // write cycle less the descriptor's last R beat
  bool ordered = true;
  unsigned runs = 0;
  std::vector<uint64_t> read_ends;
  const auto chained = h.env.on_axi;
  h.env.on_axi = [&](const AxiReq& req, const AxiRsp& rsp, bool rst_n) {
    if (chained) chained(req, rsp, rst_n);
    if (rst_n && rsp.rvalid && req.rready && rsp.rlast) read_ends.push_back(h.env.cycle());
  };
  for (int64_t offset = 0; offset < 160; ++offset) {
    h.reset();
    h.env.mem.reseed(bus_seed);
    h.env.axil.reseed(bus_seed + 1);
    const Layout layout = common_setup(h);
    h.mem_load(kScratch0, data);
    h.env.mem.clear_logs();
    read_ends.clear();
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
    p.opt(kWaitDma, o);
    p.store(kWaitOpt, kEntryOut, 0x000, 128, 128, 1, w2, 2);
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

    // Reads of one ID return in order, so R burst i answers AR burst i.
    int64_t after_r = INT64_MIN;
    const auto& reads = h.env.mem.ar_log();
    for (size_t i = 0; i < reads.size() && i < read_ends.size(); ++i)
      if (reads[i].addr == slot) {
        after_r = static_cast<int64_t>(write.response_cycle - 1) - static_cast<int64_t>(read_ends[i]);
        break;
      }
    h.expect(after_r != INT64_MIN, "no descriptor read seen");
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
      last_taken_after_r = after_r;
    } else if (first_missed < 0) {
      first_missed = landed;
      first_missed_after_r = after_r;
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
  h.env.on_axi = chained;

  // With no scratchpad write waiting, the job starts in the third cycle
  // after the R handshake of the descriptor's last beat, and a write in
  // that cycle is taken.
  std::printf("  last write taken %lld cycles after the descriptor's last R beat, first missed %lld\n",
              static_cast<long long>(last_taken_after_r), static_cast<long long>(first_missed_after_r));
  h.expect(last_taken_after_r == 3 && first_missed_after_r == 4,
           "job start " + std::to_string(last_taken_after_r) + " cycles after the descriptor's last R beat, not 3");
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
  infer.store(kWaitDma, kEntryOut, 0x30000, 1024, 1024, 16, layout.infer_data, 16);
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

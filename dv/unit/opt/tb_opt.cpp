// Optimizer unit testbench: accumulate and update ops against the reference
// model, with scratchpad backpressure, stops, errors and resets.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_opt_top.h"
#include "snr_model.h"
#include "verilated.h"

namespace {

using snr::OpLine;
using snr::OptOp;

constexpr int kReadLatency = 4;  // cycles from the read handshake to its data
constexpr uint32_t kLines = snr::kSmallBuild.spad_bytes / snr::kLineBytes;
constexpr int kDone = 0;
constexpr int kStopped = 1;
constexpr int kError = 2;

struct Response {
  int status = -1;
  uint32_t next = 0;
  int err = 0;
  bool sat = false;
  uint64_t cycles = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vtb_opt_top{context}), model_(snr::kSmallBuild), rng_(seed) {
    mem_.resize(snr::kSmallBuild.spad_bytes);
    for (auto& byte : mem_) byte = static_cast<uint8_t>(rng_());
    model_.spad = mem_;
    top_->op_valid = 0;
    top_->stop = 0;
    top_->train_start = 0;
    top_->r_rsp_valid = 0;
    top_->rst_n = 1;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t next() { return rng_(); }
  snr::Model& model() { return model_; }
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  double read_rate = 1.0;
  double write_rate = 1.0;
  int read_latency = kReadLatency;

  void error(const std::string& what) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    errors_++;
  }

  // CLOCK
  void tick() {
    top_->r_ready = uniform() < read_rate;
    top_->w_ready = uniform() < write_rate;
    bool respond = !reads_.empty() && reads_.front().due == cycle_;
    top_->r_rsp_valid = respond;
    if (respond) set_words(top_->r_rsp_data, reads_.front().data.data());
    top_->clk = 0;
    top_->eval();

    if (top_->r_valid && top_->r_ready) {
      if (top_->r_write) error("write on the read port");
      Read r;
      r.due = cycle_ + read_latency;
      std::memcpy(r.data.data(), &mem_[size_t(top_->r_line) * 64], 64);
      reads_.push_back(r);
    }
    if (top_->w_valid && top_->w_ready) {
      if (!top_->w_write) error("read on the write port");
      uint64_t mask = top_->w_mask;
      for (int i = 0; i < 64; i++) {
        if (mask >> i & 1) mem_[size_t(top_->w_line) * 64 + i] = byte_of(top_->w_data, i);
      }
    }
    if (top_->op_valid && top_->op_ready) accepted_ = true;
    if (top_->rsp_valid) {
      rsp_seen_ = true;
      rsp_.status = top_->rsp_status;
      rsp_.next = top_->rsp_next;
      rsp_.err = top_->rsp_err;
      rsp_.sat = top_->rsp_sat;
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    if (respond) reads_.pop_front();
  }

  // RESET
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->eval();
    reads_.clear();
    for (int i = 0; i < cycles; i++) {
      tick();
      if (top_->op_ready) error("op port ready in reset");
      if (top_->r_valid || top_->w_valid) error("scratchpad request in reset");
    }
    top_->rst_n = 1;
    top_->eval();
    model_.spad = mem_;
    model_.step.norm = 0;
    model_.step.norm_sat = false;
  }

  void train_start() {
    top_->train_start = 1;
    tick();
    top_->train_start = 0;
    model_.step.norm = 0;
    model_.step.norm_sat = false;
  }

  void config(uint32_t lr, uint32_t mu, uint32_t scale) {
    top_->lr = lr;
    top_->mu = mu;
    top_->scale = scale;
    model_.active.lr = lr;
    model_.active.mu = mu;
    model_.active.gscale = scale;
  }

  // Presents an op, raises stop stop_at cycles after the accept (never if
  // negative) and waits for the response. abort_at resets the unit instead.
  Response run(const OpLine& line, uint32_t start, uint32_t win_base, uint32_t win_limit, int stop_at,
               uint64_t limit, int abort_at = -1) {
    set_words(top_->op_line, line.data());
    top_->op_start = start;
    top_->win_base = win_base;
    top_->win_limit = win_limit;
    top_->op_valid = 1;
    top_->stop = 0;
    accepted_ = false;
    rsp_seen_ = false;
    uint64_t waited = 0;
    while (!accepted_) {
      tick();
      if (++waited > 100) {
        error("op not accepted");
        top_->op_valid = 0;
        return {};
      }
    }
    top_->op_valid = 0;
    uint64_t begin = cycle_;
    while (!rsp_seen_) {
      int64_t age = int64_t(cycle_ - begin);
      if (stop_at >= 0 && age >= stop_at) top_->stop = 1;
      if (abort_at >= 0 && age >= abort_at) {
        reset(2);
        return {};
      }
      tick();
      if (cycle_ - begin > limit) {
        error("watchdog: no response");
        reset(2);
        return {};
      }
    }
    top_->stop = 0;
    rsp_.cycles = cycle_ - begin;
    return rsp_;
  }

  // Runs the same groups in the model and compares everything.
  void compare(const OpLine& line, uint32_t start, uint32_t win_base, uint32_t win_limit, const Response& rsp,
               const char* what) {
    snr::OpOptions options;
    options.first_unit = start;
    if (rsp.status == kStopped) options.max_units = rsp.next - start;
    snr::OpResult want = model_.exec_op(line, snr::CLS_TRAIN, win_base, win_limit, options);
    std::string tag = std::string(what) + ": ";
    if (!want.ok()) {
      if (rsp.status != kError || rsp.err != want.err) {
        error(tag + "expected error " + std::to_string(want.err) + ", got status " + std::to_string(rsp.status) +
              " error " + std::to_string(rsp.err));
      }
    } else {
      if (rsp.status == kError) error(tag + "unexpected error " + std::to_string(rsp.err));
      if (rsp.status == kDone && want.next != want.units) error(tag + "done before the last group");
      if (rsp.next != want.next) {
        error(tag + "next " + std::to_string(rsp.next) + ", expected " + std::to_string(want.next));
      }
      if (rsp.sat != want.sat) error(tag + "sat " + std::to_string(rsp.sat) + ", expected " + std::to_string(want.sat));
    }
    if (top_->norm != model_.step.norm) {
      char text[96];
      std::snprintf(text, sizeof text, "norm 0x%016llx, expected 0x%016llx",
                    static_cast<unsigned long long>(top_->norm), static_cast<unsigned long long>(model_.step.norm));
      error(tag + text);
    }
    if (bool(top_->norm_sat) != model_.step.norm_sat) error(tag + "norm saturation flag");
    for (size_t i = 0; i < mem_.size(); i++) {
      if (mem_[i] != model_.spad[i]) {
        char text[96];
        std::snprintf(text, sizeof text, "line %zu byte %zu: 0x%02x, expected 0x%02x", i / 64, i % 64, mem_[i],
                      model_.spad[i]);
        error(tag + text);
        model_.spad = mem_;
        break;
      }
    }
  }

  void fill(uint32_t line, uint32_t lines, int style) {
    for (uint32_t i = 0; i < lines * 16; i++) {
      int32_t value = random_value(style);
      std::memcpy(&mem_[size_t(line) * 64 + i * 4], &value, 4);
      std::memcpy(&model_.spad[size_t(line) * 64 + i * 4], &value, 4);
    }
  }

  void put(uint32_t line, uint32_t index, int32_t value) {
    std::memcpy(&mem_[size_t(line) * 64 + index * 4], &value, 4);
    std::memcpy(&model_.spad[size_t(line) * 64 + index * 4], &value, 4);
  }

  int32_t random_value(int style) {
    double pick = uniform();
    static const int32_t kEdges[] = {INT32_MAX, INT32_MIN, 0, -1, 1, 1 << 16, -(1 << 16)};
    if (style == 0) {
      if (pick < 0.5) return int32_t(rng_() % 8193) - 4096;
      if (pick < 0.8) return int32_t(rng_() % 2097153) - 1048576;
      return kEdges[rng_() % 7];
    }
    if (pick < 0.3) return int32_t(rng_() % 8193) - 4096;
    if (pick < 0.5) return int32_t(rng_() % 2097153) - 1048576;
    if (pick < 0.85) return int32_t(rng_());
    return kEdges[rng_() % 7];
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

 private:
  struct Read {
    uint64_t due;
    std::array<uint8_t, 64> data;
  };

  template <typename W>
  static void set_words(W& wide, const uint8_t* bytes) {
    for (int w = 0; w < 16; w++) {
      uint32_t word;
      std::memcpy(&word, bytes + 4 * w, 4);
      wide[w] = word;
    }
  }

  template <typename W>
  static uint8_t byte_of(const W& wide, int i) {
    return static_cast<uint8_t>(wide[i / 4] >> (8 * (i % 4)));
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_opt_top> top_;
  snr::Model model_;
  std::mt19937_64 rng_;
  std::vector<uint8_t> mem_;
  std::deque<Read> reads_;
  bool accepted_ = false;
  bool rsp_seen_ = false;
  Response rsp_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

// OP GENERATION
struct Placed {
  OpLine line;
  uint32_t groups;
  uint32_t win_base;
  uint32_t win_limit;
};

uint32_t lines_for(uint32_t count, unsigned bytes) { return (count * bytes + 63) / 64; }

Placed make_op(Bench& bench, bool update, uint32_t count, int style, bool in_place) {
  auto& rng = bench.rng();
  OptOp op;
  op.hdr.subop = update ? snr::OPT_UPD : snr::OPT_ACC;
  op.hdr.flags = (!update && rng() % 3 == 0) ? snr::FLAG_FIRST : 0;
  op.count = count;
  uint32_t n32 = lines_for(count, 4);
  uint32_t n16 = lines_for(count, 2);
  uint32_t next = 8 + static_cast<uint32_t>(rng() % (kLines - 6 * n32 - 64));
  uint32_t low = next;
  unsigned used = update ? 6 : 2;
  for (unsigned i = 0; i < used; i++) {
    op.r[i].line = next;
    op.r[i].fmt = (i == 5) ? 1 : 2;
    next += (i == 5 ? n16 : n32) + static_cast<uint32_t>(rng() % 3);
  }
  if (update && in_place) {
    op.r[3].line = op.r[1].line;
    op.r[4].line = op.r[2].line;
  }
  for (unsigned i = 0; i < used; i++) bench.fill(op.r[i].line, i == 5 ? n16 : n32, i == 0 ? style : 0);
  op.r[0].frac = static_cast<uint8_t>(rng() % 10 == 0 ? 32 + rng() % 224 : rng() % 32);
  op.r[5].frac = static_cast<uint8_t>(rng() % 17);
  Placed p;
  p.line = snr::encode(op);
  p.groups = (count + 31) / 32;
  p.win_base = low - static_cast<uint32_t>(rng() % 4);
  p.win_limit = std::min<uint32_t>(kLines, next + static_cast<uint32_t>(rng() % 4));
  return p;
}

void random_config(Bench& bench) {
  auto& rng = bench.rng();
  auto pick = [&](uint32_t typical) {
    switch (rng() % 4) {
      case 0:
        return static_cast<uint32_t>(rng());
      case 1:
        return typical;
      default:
        return static_cast<uint32_t>(rng() % (2 * typical + 1));
    }
  };
  bench.config(pick(655), pick(58982), pick(65536));
}

uint64_t limit_for(uint32_t groups) { return 400 + 60ull * groups; }

// PHASES
void directed_counts(Bench& bench) {
  const uint32_t counts[] = {1, 2, 15, 16, 17, 31, 32, 33, 47, 48, 49, 63, 64, 65, 100, 255, 256};
  for (int update = 0; update < 2; update++) {
    for (uint32_t count : counts) {
      random_config(bench);
      Placed p = make_op(bench, update, count, 0, false);
      Response r = bench.run(p.line, 0, p.win_base, p.win_limit, -1, limit_for(p.groups));
      bench.compare(p.line, 0, p.win_base, p.win_limit, r, update ? "update" : "accumulate");
    }
  }
}

void random_ops(Bench& bench, int ops) {
  for (int i = 0; i < ops; i++) {
    if (i % 20 == 0) {
      bench.read_latency = 1 + static_cast<int>(bench.next() % 8);
      bench.read_rate = 0.3 + 0.7 * bench.uniform();
      bench.write_rate = 0.3 + 0.7 * bench.uniform();
      random_config(bench);
    }
    if (i % 50 == 25) bench.train_start();
    bool update = bench.next() % 3 != 0;
    uint32_t count = 1 + static_cast<uint32_t>(bench.next() % 400);
    Placed p = make_op(bench, update, count, static_cast<int>(bench.next() % 2), bench.next() % 3 == 0);
    uint32_t start = (bench.next() % 8 == 0) ? static_cast<uint32_t>(bench.next() % (p.groups + 2)) : 0;
    Response r = bench.run(p.line, start, p.win_base, p.win_limit, -1, limit_for(p.groups));
    bench.compare(p.line, start, p.win_base, p.win_limit, r, update ? "update" : "accumulate");
  }
}

// Stops at random times, each followed by the resumed op.
void stops(Bench& bench, int ops) {
  bench.read_latency = kReadLatency;
  bench.read_rate = 0.8;
  bench.write_rate = 0.8;
  for (int i = 0; i < ops; i++) {
    random_config(bench);
    bool update = bench.next() % 2;
    uint32_t count = 32 + static_cast<uint32_t>(bench.next() % 600);
    Placed p = make_op(bench, update, count, 0, bench.next() % 2);
    uint32_t start = 0;
    int rounds = 0;
    while (start < p.groups && rounds++ < 40) {
      int stop_at = static_cast<int>(bench.next() % (8 * p.groups + 10));
      Response r = bench.run(p.line, start, p.win_base, p.win_limit, stop_at, limit_for(p.groups));
      bench.compare(p.line, start, p.win_base, p.win_limit, r, "stopped");
      if (r.status == kError || r.status < 0) break;
      if (r.status == kStopped && r.next < start) {
        bench.error("stop went backwards");
        break;
      }
      start = r.next;
    }
  }
}

void errors(Bench& bench) {
  random_config(bench);
  for (int i = 0; i < 24; i++) {
    bool update = i % 2;
    Placed p = make_op(bench, update, 40 + static_cast<uint32_t>(bench.next() % 100), 0, false);
    OptOp op = snr::decode_opt(p.line.data());
    switch (i / 2 % 6) {
      case 0:
        op.hdr.subop = static_cast<uint8_t>(2 + bench.next() % 200);
        break;
      case 1:
        op.count = 0;
        break;
      case 2:
        op.r[5].frac = static_cast<uint8_t>(17 + bench.next() % 200);
        break;
      case 3:
        p.win_base = op.r[bench.next() % (update ? 6 : 2)].line + 1;
        break;
      case 4:
        p.win_limit = op.r[update ? 5 : 1].line + 1;
        break;
      default:
        p.win_base = 0;
        p.win_limit = kLines;
        break;
    }
    p.line = snr::encode(op);
    Response r = bench.run(p.line, 0, p.win_base, p.win_limit, -1, limit_for(p.groups));
    bench.compare(p.line, 0, p.win_base, p.win_limit, r, "error case");
  }
}

// A reset in the middle of an op, then an op in the first cycle after it.
void resets(Bench& bench, int rounds) {
  for (int i = 0; i < rounds; i++) {
    random_config(bench);
    Placed p = make_op(bench, true, 200 + static_cast<uint32_t>(bench.next() % 200), 0, false);
    bench.run(p.line, 0, p.win_base, p.win_limit, -1, limit_for(p.groups), static_cast<int>(bench.next() % 60));
    Placed q = make_op(bench, bench.next() % 2, 1 + static_cast<uint32_t>(bench.next() % 100), 0, false);
    Response r = bench.run(q.line, 0, q.win_base, q.win_limit, -1, limit_for(q.groups));
    bench.compare(q.line, 0, q.win_base, q.win_limit, r, "after reset");
  }
}

// Each case saturates in exactly one place, so a lost flag is seen.
void saturation_sources(Bench& bench) {
  struct Case {
    const char* name;
    bool update;
    uint32_t count;
    int32_t g, w, v;
    uint32_t lr, mu, scale;
    uint8_t gfrac, wfrac;
  };
  const int32_t kMax = INT32_MAX;
  const int32_t kMin = INT32_MIN;
  const Case cases[] = {
      {"gs", true, 1, 1 << 30, 0, -kMax, 0, 65536, 4 << 16, 0, 0},
      {"mu x v", true, 1, -1000, 0, kMax, 0, 0x7FFFFFFF, 65536, 0, 0},
      {"new momentum", true, 1, 1000, 0, kMax, 0, 65536, 65536, 0, 0},
      {"lr x v'", true, 1, 0, 0, 1 << 30, 0x7FFFFFFF, 65536, 65536, 0, 0},
      {"new master", true, 1, 0, kMin, 1000, 65536, 65536, 65536, 0, 0},
      {"working copy", true, 1, 0, kMax, 0, 0, 0, 65536, 0, 16},
      {"norm", true, 5, kMax, 0, 0, 0, 0, 65536, 16, 0},
      {"accumulate", false, 1, 1, kMax, 0, 0, 0, 0, 0, 0},
  };
  bench.read_rate = 1.0;
  bench.write_rate = 1.0;
  for (const Case& c : cases) {
    bench.train_start();
    bench.config(c.lr, c.mu, c.scale);
    Placed p = make_op(bench, c.update, c.count, 0, false);
    OptOp op = snr::decode_opt(p.line.data());
    op.hdr.flags = 0;
    op.r[0].frac = c.gfrac;
    op.r[5].frac = c.wfrac;
    p.line = snr::encode(op);
    for (uint32_t i = 0; i < c.count; i++) {
      bench.put(op.r[0].line, i, c.g);
      bench.put(op.r[1].line, i, c.w);
      if (c.update) bench.put(op.r[2].line, i, c.v);
    }
    Response r = bench.run(p.line, 0, p.win_base, p.win_limit, -1, limit_for(p.groups));
    if (!r.sat) bench.error(std::string("no saturation reported from ") + c.name);
    bench.compare(p.line, 0, p.win_base, p.win_limit, r, c.name);
  }
}

// Cycles per group of each op kind with no backpressure. The difference
// between a long and a short op removes the fixed start and drain, and it
// must not exceed the eight cycles that four lanes need for 32 elements.
void rate(Bench& bench) {
  constexpr uint32_t kShort = 64;
  constexpr uint32_t kLong = 128;
  constexpr double kLaneCycles = 32.0 / 4.0;
  struct Kind {
    const char* name;
    bool update;
    bool first;
  };
  const Kind kinds[] = {{"accumulate, first", false, true}, {"accumulate", false, false}, {"update", true, false}};
  bench.read_rate = 1.0;
  bench.write_rate = 1.0;
  bench.config(655, 58982, 65536);
  for (int latency : {kReadLatency, kReadLatency + 2}) {
    bench.read_latency = latency;
    for (const Kind& kind : kinds) {
      uint64_t cycles[2] = {0, 0};
      for (int size = 0; size < 2; size++) {
        uint32_t groups = size ? kLong : kShort;
        Placed p = make_op(bench, kind.update, 32 * groups, 0, false);
        OptOp op = snr::decode_opt(p.line.data());
        op.hdr.flags = kind.first ? snr::FLAG_FIRST : 0;
        p.line = snr::encode(op);
        Response r = bench.run(p.line, 0, p.win_base, p.win_limit, -1, limit_for(p.groups));
        bench.compare(p.line, 0, p.win_base, p.win_limit, r, kind.name);
        cycles[size] = r.cycles;
      }
      double steady = double(cycles[1] - cycles[0]) / (kLong - kShort);
      std::printf("rate %-18s latency %d: %llu cycles for %u groups (%.2f a group), %.2f a group in steady state\n",
                  kind.name, latency, static_cast<unsigned long long>(cycles[1]), kLong, double(cycles[1]) / kLong,
                  steady);
      if (steady > kLaneCycles) bench.error(std::string("rate of ") + kind.name + " below the lane rate");
    }
  }
  bench.read_latency = kReadLatency;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);

  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  std::printf("optimizer testbench, seed %llu\n", static_cast<unsigned long long>(seed));

  Bench bench(context.get(), seed);
  bench.reset(3);
  bench.train_start();

  struct Phase {
    const char* name;
    void (*run)(Bench&);
  };
  const Phase phases[] = {
      {"directed counts", [](Bench& b) { directed_counts(b); }},
      {"saturation", [](Bench& b) { saturation_sources(b); }},
      {"random ops", [](Bench& b) { random_ops(b, 300); }},
      {"stops", [](Bench& b) { stops(b, 40); }},
      {"errors", [](Bench& b) { errors(b); }},
      {"resets", [](Bench& b) { resets(b, 10); }},
      {"rate", [](Bench& b) { rate(b); }},
  };
  for (const auto& phase : phases) {
    int before = bench.errors();
    phase.run(bench);
    std::printf("%-16s %s at cycle %llu\n", phase.name, bench.errors() == before ? "ok" : "FAILED",
                static_cast<unsigned long long>(bench.cycle()));
  }
  std::printf("%s: %d errors in %llu cycles\n", bench.errors() ? "FAIL" : "PASS", bench.errors(),
              static_cast<unsigned long long>(bench.cycle()));
  return bench.errors() ? 1 : 0;
}

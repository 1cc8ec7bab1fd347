// Scratchpad unit testbench: random and directed traffic on all ten ports
// against a line memory model and a model of the request slices and the
// per-bank round-robin.

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_spad_top.h"
#include "verilated.h"

namespace {

constexpr int kPorts = 10;
constexpr int kBanks = 16;
constexpr int kLineBytes = 64;
constexpr int kBankLatency = 4;  // grant to read data
constexpr int kSliceDepth = 2;
constexpr int kReqBits = 16 + 1 + 64 + 512;
constexpr uint32_t kLines = TB_SPAD_BYTES / kLineBytes;
constexpr uint64_t kFullMask = ~0ull;
constexpr int kMaxWait = 64;

enum Port { STG_A, STG_B, ARR_W, VEC_R, VEC_W, OPT_R, OPT_W, DMA_R, DMA_W, CP_R };
constexpr bool kReadPort[kPorts] = {true, true, false, true, false, true, false, true, false, true};
const char* const kPortName[kPorts] = {"STG_A", "STG_B", "ARR_W", "VEC_R", "VEC_W",
                                       "OPT_R", "OPT_W", "DMA_R", "DMA_W", "CP_R"};

using Line = std::array<uint8_t, kLineBytes>;

int addr_bits() {
  int bits = 0;
  while ((1u << bits) < kLines) bits++;
  return bits;
}

// BANK MAP
int bank_of(uint32_t line) {
  int bank = 0;
  for (int shift = 0; shift < addr_bits(); shift += 4) bank ^= (line >> shift) & 0xF;
  return bank;
}

uint32_t line_in_bank(int bank, uint32_t row) {
  uint32_t high = row << 4;
  return high | static_cast<uint32_t>(bank ^ bank_of(high));
}

struct Request {
  uint32_t line = 0;
  bool write = false;
  uint64_t mask = 0;
  Line data{};
};

struct Expected {
  uint64_t due;
  uint32_t line;
  Line data;
  uint64_t known;
};

struct PortState {
  bool active = false;
  Request req;
  int wait = 0;
  uint64_t granted = 0;  // requests taken at the port
  std::deque<Expected> expected;
  std::deque<Request> slice;  // taken and not yet granted by a bank
  bool ready = false;         // registered ready of the slice
  int head_wait = 0;
};

struct WriteRecord {
  uint64_t cycle;
  uint32_t line;
  uint64_t mask;
  bool partial;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_spad_top{context}) {
    memory_.resize(kLines);
    known_.assign(kLines, 0);
  }

  ~Bench() { top_->final(); }

  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  PortState& port(int p) { return ports_[p]; }

  void error(const std::string& what) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    errors_++;
  }

  // RESET
  void reset_assert() {
    top_->rst_n = 0;
    top_->eval();
    in_reset_ = true;
    for (int b = 0; b < kBanks; b++) {
      last_[b] = kPorts - 1;
      lock_[b] = false;
    }
    for (auto& ps : ports_) {
      ps.expected.clear();
      ps.slice.clear();
      ps.ready = false;
      ps.head_wait = 0;
    }
    // A full write lands at the end of the cycle after its grant and a
    // partial write one cycle later, so those still in flight may be lost.
    for (const auto& w : writes_) {
      if (w.cycle + (w.partial ? 3 : 2) > cycle_) known_[w.line] &= ~w.mask;
    }
    writes_.clear();
  }

  void reset_release() {
    top_->rst_n = 1;
    top_->eval();
    in_reset_ = false;
  }

  void clear_requests() {
    for (auto& ps : ports_) {
      ps.active = false;
      ps.wait = 0;
    }
  }

  // One clock cycle. New requests come from gen for idle ports.
  void step(const std::function<bool(int, Request&)>& gen) {
    for (int p = 0; p < kPorts; p++) {
      PortState& ps = ports_[p];
      if (!ps.active && gen(p, ps.req)) {
        ps.active = true;
        ps.wait = 0;
        pack(p, ps.req);
      }
    }
    uint16_t valid = 0;
    for (int p = 0; p < kPorts; p++) valid |= ports_[p].active ? (1u << p) : 0;
    top_->req_valid = valid;
    top_->clk = 0;
    top_->eval();

    // PORT READY
    // Ready is the slice's registered flag, whatever the banks do.
    uint16_t want_ready = 0;
    for (int p = 0; p < kPorts; p++) want_ready |= ports_[p].ready ? (1u << p) : 0;
    if (top_->req_ready != want_ready) {
      char text[96];
      std::snprintf(text, sizeof text, "ready 0x%03x, expected 0x%03x (valid 0x%03x)", top_->req_ready, want_ready, valid);
      error(text);
    }
    uint16_t want_idle = 0;
    for (int p = 0; p < kPorts; p++) want_idle |= ports_[p].slice.empty() ? (1u << p) : 0;
    if ((top_->req_idle & 0x3FF) != want_idle) error("slice idle flags differ from the model");

    // ARBITRATION MODEL
    // Banks grant among slice heads. A port's own requests leave its slice
    // in order, so its reads are answered in order.
    uint16_t take = 0;
    bool next_lock[kBanks] = {};
    if (!in_reset_) {
      for (int b = 0; b < kBanks; b++) {
        if (lock_[b]) continue;
        for (int i = 1; i <= kPorts; i++) {
          int p = (last_[b] + i) % kPorts;
          const auto& slice = ports_[p].slice;
          if (!slice.empty() && bank_of(slice.front().line) == b) {
            take |= 1u << p;
            last_[b] = p;
            next_lock[b] = slice.front().write && slice.front().mask != kFullMask;
            break;
          }
        }
      }
    }
    for (int b = 0; b < kBanks; b++) lock_[b] = next_lock[b];

    check_responses();

    // BANK ACCESS
    // Reads see memory before this cycle's writes. Both can not name one
    // line in one cycle, because a bank serves one request a cycle.
    std::vector<Request> writes;
    for (int p = 0; p < kPorts; p++) {
      PortState& ps = ports_[p];
      if (!(take & (1u << p))) {
        if (!ps.slice.empty() && ++ps.head_wait > kMaxWait) {
          error(std::string("watchdog: ") + kPortName[p] + " slice head waited too long");
          ps.head_wait = 0;
        }
        continue;
      }
      ps.head_wait = 0;
      Request r = ps.slice.front();
      ps.slice.pop_front();
      if (r.write) {
        writes.push_back(r);
      } else {
        ps.expected.push_back({cycle_ + kBankLatency, r.line, memory_[r.line], known_[r.line]});
      }
    }
    for (const Request& r : writes) {
      for (int i = 0; i < kLineBytes; i++) {
        if (r.mask >> i & 1) memory_[r.line][i] = r.data[i];
      }
      known_[r.line] |= r.mask;
      writes_.push_back({cycle_, r.line, r.mask, r.mask != kFullMask});
    }
    while (!writes_.empty() && writes_.front().cycle + 4 < cycle_) writes_.pop_front();

    // PORT HANDSHAKES
    for (int p = 0; p < kPorts; p++) {
      PortState& ps = ports_[p];
      if (!ps.active) continue;
      if (!ps.ready) {
        if (++ps.wait > kMaxWait) {
          error(std::string("watchdog: ") + kPortName[p] + " waited too long");
          ps.wait = 0;
        }
        continue;
      }
      ps.active = false;
      ps.granted++;
      ps.slice.push_back(ps.req);
      if (ps.slice.size() > static_cast<size_t>(kSliceDepth)) error(std::string("slice overflow in the model on ") + kPortName[p]);
    }
    for (auto& ps : ports_) ps.ready = !in_reset_ && ps.slice.size() < static_cast<size_t>(kSliceDepth);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step([](int, Request&) { return false; });
  }

  bool drained() const {
    for (const auto& ps : ports_) {
      if (ps.active || !ps.expected.empty() || !ps.slice.empty()) return false;
    }
    return true;
  }

 private:
  void set_bit(int bit, bool value) {
    uint32_t& word = top_->req_flat[bit / 32];
    uint32_t m = 1u << (bit % 32);
    word = value ? (word | m) : (word & ~m);
  }

  void pack(int p, const Request& r) {
    int base = p * kReqBits;
    for (int i = 0; i < kLineBytes; i++) {
      for (int k = 0; k < 8; k++) set_bit(base + i * 8 + k, r.data[i] >> k & 1);
    }
    for (int i = 0; i < 64; i++) set_bit(base + 512 + i, r.mask >> i & 1);
    set_bit(base + 576, r.write);
    for (int i = 0; i < 16; i++) set_bit(base + 577 + i, r.line >> i & 1);
  }

  void check_responses() {
    for (int p = 0; p < kPorts; p++) {
      PortState& ps = ports_[p];
      bool got = top_->rsp_valid >> p & 1;
      bool want = !ps.expected.empty() && ps.expected.front().due == cycle_;
      if (got != want) {
        error(std::string("response valid mismatch on ") + kPortName[p] + (want ? ", missing" : ", unexpected"));
        if (want) ps.expected.pop_front();
        continue;
      }
      if (!want) continue;
      const Expected& e = ps.expected.front();
      for (int i = 0; i < kLineBytes; i++) {
        if (!(e.known >> i & 1)) continue;
        uint8_t byte = top_->rsp_flat[p * 16 + i / 4] >> (8 * (i % 4)) & 0xFF;
        if (byte != e.data[i]) {
          char text[128];
          std::snprintf(text, sizeof text, "%s line %u byte %d: read 0x%02x, expected 0x%02x", kPortName[p], e.line, i,
                        byte, e.data[i]);
          error(text);
          break;
        }
      }
      ps.expected.pop_front();
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_spad_top> top_;
  std::array<PortState, kPorts> ports_;
  std::vector<Line> memory_;
  std::vector<uint64_t> known_;
  std::deque<WriteRecord> writes_;
  int last_[kBanks] = {};
  bool lock_[kBanks] = {};
  bool in_reset_ = false;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

// TRAFFIC
struct Traffic {
  std::mt19937_64 rng;
  std::vector<double> rate;  // chance that an idle port issues, per port
  std::function<uint32_t(int)> address;

  explicit Traffic(uint64_t seed) : rng(seed), rate(kPorts, 0.0) {}

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  uint64_t random_mask() {
    double pick = uniform();
    if (pick < 0.5) return kFullMask;
    if (pick < 0.55) return 0;
    if (pick < 0.65) return 1ull << (rng() % 64);
    if (pick < 0.75) return kFullMask >> (rng() % 64);
    return rng();
  }

  bool operator()(int p, Request& r) {
    if (uniform() >= rate[p]) return false;
    r.line = address(p);
    r.write = !kReadPort[p];
    r.mask = r.write ? random_mask() : 0;
    for (auto& byte : r.data) byte = static_cast<uint8_t>(rng());
    return true;
  }
};

void drain(Bench& bench) {
  for (int i = 0; i < 200 && !bench.drained(); i++) bench.idle(1);
  if (!bench.drained()) bench.error("traffic did not drain");
}

// PHASES
void fill(Bench& bench, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const int writers[4] = {ARR_W, VEC_W, OPT_W, DMA_W};
  uint32_t next = 0;
  while (next < kLines) {
    bench.step([&](int p, Request& r) {
      bool writer = false;
      for (int w : writers) writer |= (w == p);
      if (!writer || next >= kLines) return false;
      r.line = next++;
      r.write = true;
      r.mask = kFullMask;
      for (auto& byte : r.data) byte = static_cast<uint8_t>(rng());
      return true;
    });
  }
  drain(bench);
}

void random_traffic(Bench& bench, uint64_t seed, int cycles) {
  Traffic traffic(seed);
  std::vector<uint32_t> hot;
  for (int i = 0; i < 24; i++) hot.push_back(static_cast<uint32_t>(traffic.rng() % kLines));
  for (int p = 0; p < kPorts; p++) traffic.rate[p] = 0.2 + 0.8 * traffic.uniform();
  traffic.address = [&](int) {
    return traffic.uniform() < 0.5 ? hot[traffic.rng() % hot.size()] : static_cast<uint32_t>(traffic.rng() % kLines);
  };
  for (int i = 0; i < cycles; i++) {
    if (i % 1000 == 0) {
      for (int p = 0; p < kPorts; p++) traffic.rate[p] = traffic.uniform();
    }
    bench.step(std::ref(traffic));
  }
  drain(bench);
}

// Every port on two banks, with partial and full writes to a few lines.
void bank_conflicts(Bench& bench, uint64_t seed, int cycles) {
  Traffic traffic(seed);
  std::vector<uint32_t> lines;
  for (uint32_t row = 0; row < 4; row++) {
    lines.push_back(line_in_bank(3, row * 5));
    lines.push_back(line_in_bank(11, row * 7));
  }
  for (int p = 0; p < kPorts; p++) traffic.rate[p] = 0.9;
  traffic.address = [&](int) { return lines[traffic.rng() % lines.size()]; };
  for (int i = 0; i < cycles; i++) bench.step(std::ref(traffic));
  drain(bench);

  // Partial and full writes to one line in one bank, with reads behind them.
  traffic.address = [&](int) { return lines[0]; };
  for (int i = 0; i < cycles / 4; i++) bench.step(std::ref(traffic));
  drain(bench);
}

// Two stager read streams, the array write stream, DMA writes and vector
// reads on disjoint banks must each move one line every cycle.
void throughput(Bench& bench, uint64_t seed, int cycles) {
  std::mt19937_64 rng(seed);
  struct Stream {
    int port;
    int first_bank;
    int banks;
  };
  const Stream streams[] = {{STG_A, 0, 4}, {STG_B, 4, 4}, {ARR_W, 8, 4}, {DMA_W, 12, 2}, {VEC_R, 14, 2}};
  uint32_t count[kPorts] = {};
  uint64_t start[kPorts];
  for (int p = 0; p < kPorts; p++) start[p] = bench.port(p).granted;

  for (int i = 0; i < cycles; i++) {
    bench.step([&](int p, Request& r) {
      for (const auto& s : streams) {
        if (s.port != p) continue;
        uint32_t n = count[p]++;
        r.line = line_in_bank(s.first_bank + static_cast<int>(n % s.banks), (n / s.banks) % (kLines / kBanks));
        r.write = !kReadPort[p];
        r.mask = kFullMask;
        for (auto& byte : r.data) byte = static_cast<uint8_t>(rng());
        return true;
      }
      return false;
    });
  }
  drain(bench);
  for (const auto& s : streams) {
    uint64_t moved = bench.port(s.port).granted - start[s.port];
    std::printf("throughput %-5s %llu lines in %d cycles\n", kPortName[s.port], static_cast<unsigned long long>(moved),
                cycles);
    if (moved != static_cast<uint64_t>(cycles)) bench.error(std::string("throughput below one line a cycle on ") + kPortName[s.port]);
  }
}

// Reset in mid-traffic, requests held through reset, and requests in the
// first cycle after it.
void resets(Bench& bench, uint64_t seed, int rounds) {
  Traffic traffic(seed);
  for (int p = 0; p < kPorts; p++) traffic.rate[p] = 0.7;
  std::vector<uint32_t> hot;
  for (int i = 0; i < 16; i++) hot.push_back(static_cast<uint32_t>(traffic.rng() % kLines));
  traffic.address = [&](int) { return hot[traffic.rng() % hot.size()]; };
  for (int round = 0; round < rounds; round++) {
    int run = 20 + static_cast<int>(traffic.rng() % 200);
    for (int i = 0; i < run; i++) bench.step(std::ref(traffic));
    bench.reset_assert();
    if (round % 2) bench.clear_requests();
    int hold = 1 + static_cast<int>(traffic.rng() % 4);
    for (int i = 0; i < hold; i++) bench.step(std::ref(traffic));
    bench.reset_release();
    // Every idle port issues in the first cycle after reset.
    std::vector<double> rates = traffic.rate;
    for (auto& r : traffic.rate) r = 1.0;
    bench.step(std::ref(traffic));
    traffic.rate = rates;
  }
  drain(bench);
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
  std::printf("scratchpad testbench, %u lines, seed %llu\n", kLines, static_cast<unsigned long long>(seed));

  Bench bench(context.get());

  // Start high so that the first reset is a falling edge.
  bench.reset_release();
  bench.reset_assert();
  bench.idle(3);
  bench.reset_release();

  struct Phase {
    const char* name;
    std::function<void()> run;
  };
  const Phase phases[] = {
      {"fill", [&] { fill(bench, seed * 100 + 1); }},
      {"random", [&] { random_traffic(bench, seed * 100 + 2, 40000); }},
      {"bank conflicts", [&] { bank_conflicts(bench, seed * 100 + 3, 6000); }},
      {"throughput", [&] { throughput(bench, seed * 100 + 4, 2000); }},
      {"reset", [&] { resets(bench, seed * 100 + 5, 40); }},
      {"random after reset", [&] { random_traffic(bench, seed * 100 + 6, 10000); }},
  };
  for (const auto& phase : phases) {
    int before = bench.errors();
    phase.run();
    std::printf("%-20s %s at cycle %llu\n", phase.name, bench.errors() == before ? "ok" : "FAILED",
                static_cast<unsigned long long>(bench.cycle()));
  }

  std::printf("%s: %d errors in %llu cycles\n", bench.errors() ? "FAIL" : "PASS", bench.errors(),
              static_cast<unsigned long long>(bench.cycle()));
  return bench.errors() ? 1 : 0;
}

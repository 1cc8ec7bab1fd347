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
constexpr int kMacros = TB_SPAD_BYTES / 1024 / 256 * 2;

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

// RAM PROBES
// One pin group of the probed bank. A macro group holds unit_bits per macro,
// macro 2r + c being the one in tile row r and column c.
struct PinField {
  const char* name;
  int unit_bits;
  std::vector<uint32_t> words;
};
using RamPins = std::vector<PinField>;
enum { kPinCe, kPinWe, kPinAddr, kPinWdata, kPinMacroCe, kPinMacroWe };

template <typename T>
std::vector<uint32_t> words_of(const T& value) {
  uint64_t bits = value;
  return {static_cast<uint32_t>(bits), static_cast<uint32_t>(bits >> 32)};
}

template <std::size_t N>
std::vector<uint32_t> words_of(const VlWide<N>& value) {
  return std::vector<uint32_t>(value.m_storage, value.m_storage + N);
}

bool bit_of(const std::vector<uint32_t>& words, int bit) { return words[bit / 32] >> (bit % 32) & 1; }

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
  uint64_t known(uint32_t line) const { return known_[line]; }
  uint64_t grants(int bank) const { return grants_[bank]; }
  uint64_t grant_cycle(int bank) const { return grant_cycle_[bank]; }

  void probe(int bank) {
    top_->probe_bank = bank;
    top_->eval();
  }

  RamPins ram_pins() const {
    RamPins pins = {
        {"RAM ce", 0, words_of(top_->probe_ram_ce)},
        {"RAM we", 0, words_of(top_->probe_ram_we)},
        {"RAM addr", 0, words_of(top_->probe_ram_addr)},
        {"RAM wdata", 0, words_of(top_->probe_ram_wdata)},
    };
#ifdef TB_SPAD_ASAP7
    pins.push_back({"ce_in", 1, words_of(top_->probe_macro_ce)});
    pins.push_back({"we_in", 1, words_of(top_->probe_macro_we)});
    pins.push_back({"addr_in", 8, words_of(top_->probe_macro_addr)});
    pins.push_back({"wd_in", 256, words_of(top_->probe_macro_wd)});
#endif
    return pins;
  }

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
    fall(gen);
    rise();
  }

  // The low half of a cycle, up to the checks of the outputs.
  void fall(const std::function<bool(int, Request&)>& gen) {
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

    check_responses();
  }

  void fall() {
    fall([](int, Request&) { return false; });
  }

  // The rest of the cycle, through the rising edge that ends it.
  void rise() {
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
            grants_[b]++;
            grant_cycle_[b] = cycle_;
            next_lock[b] = slice.front().write && slice.front().mask != kFullMask;
            break;
          }
        }
      }
    }
    for (int b = 0; b < kBanks; b++) lock_[b] = next_lock[b];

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
  uint64_t grants_[kBanks] = {};
  uint64_t grant_cycle_[kBanks] = {};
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

void send(Bench& bench, int port, const Request& request) {
  bool sent = false;
  bench.step([&](int p, Request& r) {
    if (p != port || sent) return false;
    r = request;
    sent = true;
    return true;
  });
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

// Reset falling between two clock edges while a bank's RAM is in its
// access cycle. The macros sample their pins at the next rising edge, and a
// pin that moves with rst_n can break their setup time. The pins are compared
// because zero-delay simulation cannot show the row that this corrupts.
void reset_cuts(Bench& bench, uint64_t seed) {
  std::mt19937_64 rng(seed);
  struct Cut {
    const char* name;
    bool write;
    bool partial;
    int stage;  // grant to the wanted RAM cycle
    bool we;
  };
  const Cut cuts[] = {
      {"read", false, false, 1, false},
      {"partial write, read cycle", true, true, 1, false},
      {"partial write, merge cycle", true, true, 2, true},
      {"full write", true, false, 1, true},
  };
  const int banks[] = {0, 6, 9, 15};
  const int readers[] = {VEC_R, OPT_R, DMA_R, CP_R, STG_A, STG_B};
  const int writers[] = {ARR_W, VEC_W, OPT_W, DMA_W};
  constexpr uint32_t kRows = kLines / kBanks;
  std::vector<Request> touched;
  int total = 0;
  int held = 0;

  for (int bank : banks) {
    bench.probe(bank);
    int slot = 0;
    for (const Cut& cut : cuts) {
      for (bool low : {false, true}) {
        char label[96];
        std::snprintf(label, sizeof label, "bank %d %s, reset with clock %s", bank, cut.name, low ? "low" : "high");
        uint32_t row = static_cast<uint32_t>(rng() % (kRows / 8)) * 8 + static_cast<uint32_t>(slot);  // own row per cut
        slot++;
        total++;

        // KNOWN CONTENTS
        Request request;
        request.line = line_in_bank(bank, row);
        request.write = true;
        request.mask = kFullMask;
        for (auto& byte : request.data) byte = static_cast<uint8_t>(rng());
        send(bench, DMA_W, request);
        drain(bench);
        bench.idle(4);

        // ACCESS TO CUT
        request.write = cut.write;
        request.mask = !cut.write ? 0 : cut.partial ? (rng() | 1) & ~(1ull << 63) : kFullMask;
        for (auto& byte : request.data) byte = static_cast<uint8_t>(rng());
        int port = cut.write ? writers[total % 4] : readers[total % 6];
        uint64_t grants = bench.grants(bank);
        send(bench, port, request);
        for (int i = 0; i < 4 && bench.grants(bank) == grants; i++) bench.idle(1);
        if (bench.grants(bank) == grants) {
          bench.error(std::string(label) + ": the model never granted the access");
          drain(bench);
          continue;
        }
        uint64_t access = bench.grant_cycle(bank) + cut.stage;
        while (bench.cycle() < access) bench.idle(1);
        if (low) bench.fall();

        // WANTED STATE
        RamPins before = bench.ram_pins();
        bool ce = bit_of(before[kPinCe].words, 0);
        bool we = bit_of(before[kPinWe].words, 0);
        uint32_t addr = before[kPinAddr].words[0];
        if (!ce || we != cut.we || addr != row) {
          char text[160];
          std::snprintf(text, sizeof text, "%s: RAM ce %d we %d addr 0x%x, wanted ce 1 we %d addr 0x%x", label, ce, we,
                        addr, cut.we, row);
          bench.error(text);
        }
#ifdef TB_SPAD_ASAP7
        int enabled = 0;
        for (int m = 0; m < kMacros; m++) {
          if (!bit_of(before[kPinMacroCe].words, m)) continue;
          enabled++;
          if (bit_of(before[kPinMacroWe].words, m) != cut.we) {
            bench.error(std::string(label) + ": macro we_in differs from RAM we");
          }
        }
        if (enabled == 0) bench.error(std::string(label) + ": no macro has ce_in high");
#endif

        // RESET BETWEEN EDGES
        bench.reset_assert();
        RamPins after = bench.ram_pins();
        std::string changed;
        for (size_t f = 0; f < before.size(); f++) {
          int bits = static_cast<int>(before[f].words.size()) * 32;
          for (int bit = 0; bit < bits; bit++) {
            if (bit_of(before[f].words, bit) == bit_of(after[f].words, bit)) continue;
            char text[64];
            if (before[f].unit_bits) {
              int macro = bit / before[f].unit_bits;
              std::snprintf(text, sizeof text, "%s of macro row %d col %d", before[f].name, macro / 2, macro % 2);
            } else {
              std::snprintf(text, sizeof text, "%s", before[f].name);
            }
            changed += changed.empty() ? text : std::string(", ") + text;
            break;
          }
        }
        if (changed.empty()) {
          held++;
        } else {
          bench.error(std::string(label) + ": falling rst_n changed " + changed);
        }

        if (low) bench.rise();
        bench.idle(2);
        bench.reset_release();
        bench.idle(1);
        touched.push_back(request);
      }
    }
  }
  std::printf("reset cuts: %d of %d held the RAM pins\n", held, total);

  // READ-BACK
  // A cut write may or may not land, but the bytes outside the mask of a
  // cut partial write are covered by no allowance and must still be known.
  for (const Request& r : touched) {
    if (r.write && (bench.known(r.line) | r.mask) != kFullMask) {
      bench.error("line " + std::to_string(r.line) + ": the model lost bytes outside the mask of a cut write");
    }
  }
  size_t next = 0;
  while (next < touched.size()) {
    bench.step([&](int p, Request& r) {
      if (!kReadPort[p] || next >= touched.size()) return false;
      r = Request{};
      r.line = touched[next++].line;
      return true;
    });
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
      {"reset cuts", [&] { reset_cuts(bench, seed * 100 + 7); }},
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

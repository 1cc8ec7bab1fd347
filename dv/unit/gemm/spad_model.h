#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace spad {

constexpr int kBanks = 16;
constexpr int kLineBytes = 64;
constexpr int kReadLatency = 4;  // grant to data, as SPAD_RD_LAT
constexpr int kRmwBusy = 1;      // extra bank cycles of a partial write

inline int bank_of(uint32_t line) {
  int bank = 0;
  for (uint32_t l = line; l != 0; l >>= 4) bank ^= l & 0xf;
  return bank;
}

struct Request {
  bool valid = false;
  uint32_t line = 0;
  bool write = false;
  uint64_t mask = 0;
  const uint32_t* data = nullptr;  // 16 words, writes only
};

struct Response {
  uint64_t cycle;
  std::array<uint32_t, 16> data;
};

// Banks with the XOR-folded map, round-robin grants and a fixed read
// latency. Requesters 0 and 1 are the operand reads, 2 the output writes,
// and the rest are competitors that read random lines at a set rate.
class Model {
 public:
  static constexpr int kPortA = 0, kPortB = 1, kPortW = 2;

  Model(int lines, int competitors, uint64_t seed)
      : lines_(lines), mem(size_t(lines) * kLineBytes, 0), rng_(seed),
        comp_(competitors), rr_{}, busy_until_{} {}

  void set_traffic(double competitor_rate, double deny_rate) {
    comp_rate_ = competitor_rate;
    deny_rate_ = deny_rate;
  }

  // Grants for this cycle given the DUT requests. Returns a ready bit per
  // DUT port; writes land and reads are scheduled.
  std::array<bool, 3> arbitrate(uint64_t cycle, const std::array<Request, 3>& dut) {
    std::uniform_real_distribution<double> u(0, 1);
    for (auto& c : comp_)
      if (!c.valid && u(rng_) < comp_rate_) {
        c.valid = true;
        c.line = std::uniform_int_distribution<uint32_t>(0, lines_ - 1)(rng_);
      }
    const int ports = 3 + int(comp_.size());
    std::vector<int> want(ports, -1);
    for (int p = 0; p < 3; p++)
      if (dut[p].valid && dut[p].line < uint32_t(lines_)) want[p] = bank_of(dut[p].line);
    for (size_t c = 0; c < comp_.size(); c++)
      if (comp_[c].valid) want[3 + c] = bank_of(comp_[c].line);

    std::array<bool, 3> ready{};
    for (int bank = 0; bank < kBanks; bank++) {
      if (cycle < busy_until_[bank]) continue;
      if (deny_rate_ > 0 && u(rng_) < deny_rate_) continue;
      int winner = -1;
      for (int i = 0; i < ports; i++) {
        const int p = (rr_[bank] + i) % ports;
        if (want[p] == bank) {
          winner = p;
          break;
        }
      }
      if (winner < 0) continue;
      rr_[bank] = (winner + 1) % ports;
      bank_grants[bank]++;
      if (winner >= 3) {
        comp_[winner - 3].valid = false;
        continue;
      }
      ready[winner] = true;
      const Request& r = dut[winner];
      if (r.write) {
        write(r.line, r.mask, r.data);
        if (r.mask != ~uint64_t(0)) busy_until_[bank] = cycle + 1 + kRmwBusy;
      } else {
        Response rsp;
        rsp.cycle = cycle + kReadLatency;
        read(r.line, rsp.data);
        rsp_[winner].push_back(rsp);
      }
    }
    return ready;
  }

  // Read data due in this cycle, if any.
  bool response(int port, uint64_t cycle, std::array<uint32_t, 16>& data) {
    auto& q = rsp_[port];
    if (q.empty() || q.front().cycle != cycle) return false;
    data = q.front().data;
    q.pop_front();
    return true;
  }

  // Reset drops every read in flight, as the block's reset does.
  void reset() {
    rsp_[0].clear();
    rsp_[1].clear();
    for (auto& c : comp_) c.valid = false;
    busy_until_.fill(0);
  }

  std::vector<uint8_t> mem;
  std::array<uint64_t, kBanks> bank_grants{};

 private:
  struct Competitor {
    bool valid = false;
    uint32_t line = 0;
  };

  void read(uint32_t line, std::array<uint32_t, 16>& data) const {
    for (int w = 0; w < 16; w++) {
      uint32_t v = 0;
      for (int i = 0; i < 4; i++) v |= uint32_t(mem.at(size_t(line) * kLineBytes + 4 * w + i)) << (8 * i);
      data[w] = v;
    }
  }

  void write(uint32_t line, uint64_t mask, const uint32_t* data) {
    for (int byte = 0; byte < kLineBytes; byte++)
      if ((mask >> byte) & 1)
        mem.at(size_t(line) * kLineBytes + byte) = (data[byte / 4] >> (8 * (byte % 4))) & 0xff;
  }

  int lines_;
  std::mt19937_64 rng_;
  std::vector<Competitor> comp_;
  std::array<int, kBanks> rr_;
  std::array<uint64_t, kBanks> busy_until_;
  std::array<std::deque<Response>, 2> rsp_;
  double comp_rate_ = 0;
  double deny_rate_ = 0;
};

}  // namespace spad

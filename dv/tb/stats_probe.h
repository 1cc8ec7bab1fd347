#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "env.h"

namespace tb {

// Independent count of the cycle-level statistics. Unit occupancy and
// scratchpad waits come from the bound monitor snr_stats_mon, bus events
// from the AXI4 pins. One record is kept per cycle from the cycle the probe
// is created, so any window of cycles can be counted afterwards.
class StatsProbe {
 public:
  explicit StatsProbe(Env& env);
  ~StatsProbe();
  StatsProbe(const StatsProbe&) = delete;
  StatsProbe& operator=(const StatsProbe&) = delete;

  // Bursts that touch [lo, hi) are control bursts (descriptor, preload,
  // status), every other burst is a data burst.
  void control_range(uint64_t lo, uint64_t hi) { control_.push_back({lo, hi}); }

  // Events of counter index (snr::Stat numbering) in cycles [first, last].
  uint64_t count(unsigned index, uint64_t first, uint64_t last) const;
  // Cycles in [first, last] in which both busy counters count.
  uint64_t together(unsigned busy_a, unsigned busy_b, uint64_t first, uint64_t last) const;
  bool recorded(uint64_t first, uint64_t last) const;
  uint64_t first_cycle() const { return base_; }

  // Address handshakes of data bursts, in order.
  struct Burst {
    uint64_t cycle;
    uint64_t addr;
    bool write;
  };
  const std::vector<Burst>& data_bursts() const { return bursts_; }
  // Cycle of the first data burst from cycle on that touches [lo, hi), or 0.
  uint64_t first_burst(uint64_t cycle, uint64_t lo, uint64_t hi) const;

  // Called by the monitor through DPI once a cycle.
  void unit_sample(uint32_t events);

 private:
  enum : uint8_t { kRdWait = 1, kWrWait = 2, kReadBeat = 4, kWriteBeat = 8 };

  void axi_sample(const AxiReq& req, const AxiRsp& rsp, bool rst_n);
  bool is_data(uint64_t addr, unsigned beats) const;

  Env& env_;
  std::function<void(const AxiReq&, const AxiRsp&, bool)> chained_;
  uint64_t base_;
  std::vector<uint32_t> units_;  // monitor event word per cycle
  std::vector<uint8_t> axi_;  // bus event bits per cycle
  std::vector<uint32_t> write_beat_burst_;  // per cycle with a W handshake, its burst number
  std::vector<uint64_t> write_beat_cycle_;
  std::vector<bool> aw_data_;  // per write burst in AW order
  std::deque<bool> reads_;  // data flag of every read burst without its last beat
  uint64_t reads_open_ = 0, writes_open_ = 0;  // after last R, after last W
  uint32_t write_bursts_seen_ = 0;  // W bursts whose last beat was taken
  std::vector<std::pair<uint64_t, uint64_t>> control_;
  std::vector<Burst> bursts_;
};

}  // namespace tb

#include "stats_probe.h"

#include "snr_model.h"

namespace {

tb::StatsProbe* g_probe = nullptr;

}  // namespace

// Import of snr_stats_mon. Builds without the monitor never call it.
extern "C" void snr_stats_mon_sample(int events) {
  if (g_probe) g_probe->unit_sample(static_cast<uint32_t>(events));
}

namespace tb {

StatsProbe::StatsProbe(Env& env) : env_(env), chained_(env.on_axi), base_(env.cycle()) {
  if (g_probe) throw TestFailure("a second statistics probe");
  g_probe = this;
  env_.on_axi = [this](const AxiReq& req, const AxiRsp& rsp, bool rst_n) {
    axi_sample(req, rsp, rst_n);
    if (chained_) chained_(req, rsp, rst_n);
  };
}

StatsProbe::~StatsProbe() {
  env_.on_axi = chained_;
  g_probe = nullptr;
}

void StatsProbe::unit_sample(uint32_t events) { units_.push_back(events); }

bool StatsProbe::is_data(uint64_t addr, unsigned beats) const {
  const uint64_t end = addr + uint64_t{beats} * kBeatBytes;
  for (const auto& range : control_)
    if (addr < range.second && range.first < end) return false;
  return true;
}

// SAMPLING
// A read burst is open from the cycle after its AR handshake to the cycle
// of its last R handshake, a write burst from the cycle after its last W
// handshake to the cycle of its B handshake.
void StatsProbe::axi_sample(const AxiReq& req, const AxiRsp& rsp, bool rst_n) {
  if (!rst_n) {
    reads_.clear();
    reads_open_ = writes_open_ = 0;
    write_bursts_seen_ = static_cast<uint32_t>(aw_data_.size());
    axi_.push_back(0);
    return;
  }

  uint8_t bits = 0;
  if (reads_open_ > 0 && !rsp.rvalid) bits |= kRdWait;
  if (writes_open_ > 0 && !rsp.bvalid) bits |= kWrWait;

  // handshakes of this cycle
  const uint64_t cycle = base_ + axi_.size();
  if (req.arvalid && rsp.arready) {
    const bool data = is_data(req.araddr, req.arlen + 1);
    reads_.push_back(data);
    ++reads_open_;
    if (data) bursts_.push_back({cycle, req.araddr, false});
  }
  if (rsp.rvalid && req.rready && !reads_.empty()) {
    if (reads_.front()) bits |= kReadBeat;
    if (rsp.rlast) {
      reads_.pop_front();
      --reads_open_;
    }
  }
  if (req.awvalid && rsp.awready) {
    const bool data = is_data(req.awaddr, req.awlen + 1);
    aw_data_.push_back(data);
    if (data) bursts_.push_back({cycle, req.awaddr, true});
  }
  if (req.wvalid && rsp.wready) {
    bits |= kWriteBeat;
    write_beat_cycle_.push_back(cycle);
    write_beat_burst_.push_back(write_bursts_seen_);
    if (req.wlast) {
      ++write_bursts_seen_;
      ++writes_open_;
    }
  }
  if (rsp.bvalid && req.bready && writes_open_ > 0) --writes_open_;
  axi_.push_back(bits);
}

// COUNTS

bool StatsProbe::recorded(uint64_t first, uint64_t last) const {
  return first >= base_ && last < base_ + axi_.size() && units_.size() == axi_.size();
}

uint64_t StatsProbe::count(unsigned index, uint64_t first, uint64_t last) const {
  if (last < first) return 0;
  if (!recorded(first, last))
    throw TestFailure("statistics probe has no record of cycles " + std::to_string(first) + " to " +
                      std::to_string(last) + " (monitor samples " + std::to_string(units_.size()) + ", bus samples " +
                      std::to_string(axi_.size()) + ")");
  const uint64_t lo = first - base_, hi = last - base_;

  auto axi_bits = [&](uint8_t mask) {
    uint64_t n = 0;
    for (uint64_t i = lo; i <= hi; ++i) n += (axi_[i] & mask) != 0;
    return n;
  };
  auto unit_bit = [&](unsigned bit) {
    uint64_t n = 0;
    for (uint64_t i = lo; i <= hi; ++i) n += (units_[i] >> bit) & 1;
    return n;
  };

  if (index == snr::STAT_CYCLES) return last - first + 1;
  if (index == snr::STAT_BYTES_LOADED) return kBeatBytes * axi_bits(kReadBeat);
  if (index == snr::STAT_AXI_RD_WAIT) return axi_bits(kRdWait);
  if (index == snr::STAT_AXI_WR_WAIT) return axi_bits(kWrWait);
  if (index == snr::STAT_BYTES_STORED) {
    uint64_t beats = 0;
    for (size_t i = 0; i < write_beat_cycle_.size(); ++i) {
      const uint64_t cycle = write_beat_cycle_[i];
      if (cycle < first || cycle > last) continue;
      const uint32_t burst = write_beat_burst_[i];
      if (burst >= aw_data_.size()) throw TestFailure("statistics probe: W beat without its AW");
      beats += aw_data_[burst];
    }
    return kBeatBytes * beats;
  }
  if (index >= snr::STAT_BUSY && index < snr::STAT_COUNT) return unit_bit(index - snr::STAT_BUSY);
  if (index >= snr::STAT_SPAD_WAIT && index < snr::STAT_BUSY)
    return unit_bit(2 * snr::kNumUnits + (index - snr::STAT_SPAD_WAIT));
  throw TestFailure("statistics probe does not count counter " + std::to_string(index));
}

uint64_t StatsProbe::together(unsigned busy_a, unsigned busy_b, uint64_t first, uint64_t last) const {
  const bool busy = busy_a >= snr::STAT_BUSY && busy_a < snr::STAT_COUNT && busy_b >= snr::STAT_BUSY &&
                    busy_b < snr::STAT_COUNT;
  if (!busy) throw TestFailure("statistics probe: together() takes two busy counters");
  if (last < first) return 0;
  if (!recorded(first, last)) throw TestFailure("statistics probe has no record of cycles " + std::to_string(first) +
                                                " to " + std::to_string(last));
  const uint32_t both = (1u << (busy_a - snr::STAT_BUSY)) | (1u << (busy_b - snr::STAT_BUSY));
  uint64_t n = 0;
  for (uint64_t i = first - base_; i <= last - base_; ++i) n += (units_[i] & both) == both;
  return n;
}

uint64_t StatsProbe::first_burst(uint64_t cycle, uint64_t lo, uint64_t hi) const {
  for (const Burst& burst : bursts_)
    if (burst.cycle >= cycle && burst.addr < hi && burst.addr >= lo) return burst.cycle;
  return 0;
}

}  // namespace tb

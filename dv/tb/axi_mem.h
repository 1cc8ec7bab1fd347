#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace tb {

constexpr unsigned kBeatBytes = 16;
constexpr unsigned kMaxBeats = 16;
constexpr unsigned kMaxOutstanding = 16;
constexpr uint64_t kPageBytes = 4096;

enum : unsigned { kRespOkay = 0, kRespExOkay = 1, kRespSlvErr = 2, kRespDecErr = 3 };

// Manager-side signals as the subordinate samples them.
struct AxiReq {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0, awqos = 0;
  bool wvalid = false;
  std::array<uint8_t, kBeatBytes> wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0, arqos = 0;
  bool rready = false;
};

// Subordinate-side signals.
struct AxiRsp {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  std::array<uint8_t, kBeatBytes> rdata{};
  uint32_t rresp = 0;
  bool rlast = false;
};

struct AxiMemConfig {
  unsigned ar_ready_pct = 70;  // chance that a ready is high in a cycle
  unsigned aw_ready_pct = 70;
  unsigned w_ready_pct = 75;
  unsigned r_valid_pct = 80;  // chance that an available beat is presented
  unsigned b_valid_pct = 80;
  unsigned r_lat_min = 4;  // AR accept to first beat available
  unsigned r_lat_max = 40;
  unsigned b_lat_min = 2;  // burst complete to B available
  unsigned b_lat_max = 60;
};

// One accepted address, kept for monitors and tests.
struct BurstRecord {
  uint64_t cycle;
  uint64_t addr;
  unsigned beats;
  bool write;
};

// One finished burst: its address handshake and its B response or last R beat.
struct ResponseRecord {
  uint64_t issue_cycle;
  uint64_t response_cycle;
  uint64_t addr;
  unsigned beats;
  bool write;
  bool error;
};

class AxiMem {
 public:
  explicit AxiMem(uint64_t seed = 1);

  // PINS
  void drive(AxiRsp& rsp);
  void clock(const AxiReq& req, bool rst_n);

  // BACKDOOR
  void write(uint64_t addr, const void* data, size_t len);
  void read(uint64_t addr, void* data, size_t len) const;
  uint8_t byte(uint64_t addr) const;
  uint32_t read32(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  std::vector<uint64_t> pages() const;  // base addresses of every page ever written

  // CONTROL
  AxiMemConfig& config() { return config_; }
  void reseed(uint64_t seed) { rng_.seed(seed); }
  void add_error(uint64_t lo, uint64_t hi, bool on_read, bool on_write);
  void add_delay(uint64_t lo, uint64_t hi, unsigned extra_r, unsigned extra_b);
  void clear_errors() { errors_.clear(); }
  void clear_delays() { delays_.clear(); }
  void set_frozen(bool frozen) { frozen_ = frozen; }  // hold every ready and valid low
  // The B response of a write burst that touches [lo, hi) waits until release_b.
  void hold_b(uint64_t lo, uint64_t hi) { hold_lo_ = lo, hold_hi_ = hi; }
  void release_b();
  bool b_held() const { return b_held_; }  // a held B response is ready to go

  // MONITORS
  uint64_t cycle() const { return cycle_; }
  const std::vector<std::string>& violations() const { return violations_; }
  const std::vector<BurstRecord>& ar_log() const { return ar_log_; }
  const std::vector<BurstRecord>& aw_log() const { return aw_log_; }
  const std::vector<ResponseRecord>& b_log() const { return b_log_; }
  const std::vector<ResponseRecord>& error_log() const { return error_log_; }  // error responses, both directions
  void clear_logs() { ar_log_.clear(); aw_log_.clear(); b_log_.clear(); error_log_.clear(); }
  unsigned reads_outstanding() const { return reads_open_; }
  unsigned writes_outstanding() const { return writes_open_; }
  unsigned max_reads_outstanding() const { return max_reads_open_; }
  unsigned max_writes_outstanding() const { return max_writes_open_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t dropped_at_reset() const { return dropped_at_reset_; }
  uint64_t error_responses() const { return error_responses_; }
  bool idle() const;
  std::function<void(const BurstRecord&)> on_address;  // called for every accepted AR and AW

 private:
  struct ReadBurst {
    uint64_t addr;
    unsigned beats;
    unsigned next = 0;
    uint64_t ready_cycle;
    uint32_t id;
    bool error;
    uint64_t issue_cycle;
  };
  struct WriteAddr {
    uint64_t addr;
    unsigned beats;
    uint32_t id;
    uint64_t cycle;
  };
  struct WriteBeat {
    std::array<uint8_t, kBeatBytes> data;
    uint32_t strb;
    bool last;
  };
  struct WriteBurst {
    uint64_t addr;
    std::vector<WriteBeat> beats;
    uint64_t ready_cycle;
    uint32_t id;
    bool error;
    uint64_t issue_cycle;
  };
  struct Range {
    uint64_t lo, hi;  // [lo, hi)
    bool on_read, on_write;
    unsigned extra_r, extra_b;
  };

  void violation(const std::string& what);
  void check_address(const char* channel, uint64_t addr, uint32_t len, uint32_t size,
                     uint32_t burst, uint32_t id, uint32_t lock, uint32_t cache,
                     uint32_t prot, uint32_t qos);
  void check_stable(const AxiReq& req);
  void assemble_writes();
  void reset_state();
  bool hits(uint64_t lo, uint64_t hi, bool write) const;
  unsigned extra_latency(uint64_t lo, uint64_t hi, bool write) const;
  unsigned pick(unsigned lo, unsigned hi);
  bool chance(unsigned pct);
  uint8_t* page(uint64_t addr);
  static uint64_t beat_addr(uint64_t addr, unsigned beat);

  AxiMemConfig config_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, kPageBytes>>> mem_;
  std::vector<Range> errors_, delays_;
  bool frozen_ = false;
  uint64_t hold_lo_ = 0, hold_hi_ = 0;
  bool b_held_ = false;
  bool b_released_ = false;  // present the released B in the next cycle

  // state
  uint64_t cycle_ = 0;
  AxiRsp out_;
  AxiReq prev_req_;
  AxiRsp prev_rsp_;
  bool prev_valid_ = false;
  std::deque<ReadBurst> reads_;
  std::deque<WriteAddr> write_addrs_;
  std::deque<WriteBeat> write_beats_;
  std::deque<WriteBurst> writes_;
  bool r_presenting_ = false;
  bool b_presenting_ = false;
  unsigned reads_open_ = 0, writes_open_ = 0;
  unsigned max_reads_open_ = 0, max_writes_open_ = 0;
  uint64_t read_bursts_ = 0, write_bursts_ = 0, dropped_at_reset_ = 0, error_responses_ = 0;

  std::vector<std::string> violations_;
  std::vector<BurstRecord> ar_log_, aw_log_;
  std::vector<ResponseRecord> b_log_, error_log_;
};

}  // namespace tb

#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace tb {

struct AxilReq {
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint32_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool rready = false;
};

struct AxilRsp {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint32_t rresp = 0;
};

struct AxilAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;  // write data, or read data once done
  uint32_t strb = 0xF;
  uint32_t resp = 0;
  uint64_t issue_cycle = 0;  // first cycle with a valid high
  uint64_t accept_cycle = 0;  // cycle of the address (and data) handshake
  uint64_t data_cycle = 0;  // cycle of the W handshake of a write
  uint64_t response_cycle = 0;  // first cycle with BVALID or RVALID high
  uint64_t done_cycle = 0;
};

class AxilDriver {
 public:
  explicit AxilDriver(uint64_t seed = 2) : rng_(seed) {}

  // PINS
  void drive(AxilReq& req) const { req = out_; }
  void clock(const AxilRsp& rsp, bool rst_n);
  void reset_released();  // lets a queued access start in the first cycle after reset

  // ACCESSES
  void push(const AxilAccess& access) { queue_.push_back(access); }
  bool busy() const { return active_ || !queue_.empty(); }
  bool pop_done(AxilAccess& access);
  void set_max_delay(unsigned cycles) { max_delay_ = cycles; }
  void reseed(uint64_t seed) { rng_.seed(seed); }
  const std::vector<std::string>& violations() const { return violations_; }
  uint64_t cycle() const { return cycle_; }

 private:
  void violation(const std::string& what);
  void start_next();
  void next_outputs();
  unsigned delay();

  std::mt19937_64 rng_;
  unsigned max_delay_ = 3;
  std::deque<AxilAccess> queue_;
  std::deque<AxilAccess> done_;
  AxilAccess current_;
  bool active_ = false;
  bool addr_done_ = false, data_done_ = false;
  unsigned addr_wait_ = 0, data_wait_ = 0, resp_wait_ = 0;
  AxilReq out_;
  AxilReq prev_req_;
  AxilRsp prev_rsp_;
  bool prev_valid_ = false;
  uint64_t cycle_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace tb

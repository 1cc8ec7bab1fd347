#include "axil_driver.h"

#include <cstdio>

namespace tb {

void AxilDriver::violation(const std::string& what) {
  char prefix[48];
  std::snprintf(prefix, sizeof prefix, "cycle %llu: ", static_cast<unsigned long long>(cycle_));
  violations_.push_back(prefix + what);
}

unsigned AxilDriver::delay() {
  if (max_delay_ == 0) return 0;
  return static_cast<unsigned>(rng_() % (max_delay_ + 1));
}

bool AxilDriver::pop_done(AxilAccess& access) {
  if (done_.empty()) return false;
  access = done_.front();
  done_.pop_front();
  return true;
}

void AxilDriver::start_next() {
  if (active_ || queue_.empty()) return;
  current_ = queue_.front();
  queue_.pop_front();
  active_ = true;
  addr_done_ = false;
  data_done_ = false;
  current_.issue_cycle = 0;
  current_.response_cycle = 0;
  addr_wait_ = delay();
  data_wait_ = delay();
  resp_wait_ = delay();
}

void AxilDriver::reset_released() { next_outputs(); }

void AxilDriver::next_outputs() {
  start_next();
  out_ = AxilReq{};
  if (!active_) return;
  const bool write = current_.write;
  if (!addr_done_ && addr_wait_ > 0) --addr_wait_;
  if (write && !data_done_ && data_wait_ > 0) --data_wait_;
  const bool request_done = addr_done_ && (!write || data_done_);
  if (request_done && resp_wait_ > 0) --resp_wait_;

  if (write) {
    out_.awvalid = !addr_done_ && addr_wait_ == 0;
    out_.awaddr = current_.addr;
    out_.wvalid = !data_done_ && data_wait_ == 0;
    out_.wdata = current_.data;
    out_.wstrb = current_.strb;
    out_.bready = request_done && resp_wait_ == 0;
  } else {
    out_.arvalid = !addr_done_ && addr_wait_ == 0;
    out_.araddr = current_.addr;
    out_.rready = request_done && resp_wait_ == 0;
  }
  if (current_.issue_cycle == 0 && (out_.awvalid || out_.wvalid || out_.arvalid)) current_.issue_cycle = cycle_;
}

void AxilDriver::clock(const AxilRsp& rsp, bool rst_n) {
  if (!rst_n) {
    if (rsp.awready || rsp.wready || rsp.arready) violation("AXI4-Lite ready high during reset");
    if (rsp.bvalid || rsp.rvalid) violation("AXI4-Lite response valid during reset");
    if (active_) {
      current_.resp = 0xFF;  // dropped by reset
      done_.push_back(current_);
      active_ = false;
    }
    out_ = AxilReq{};
    prev_valid_ = false;
    ++cycle_;
    return;
  }

  // SUBORDINATE RULES
  if (prev_valid_) {
    if (prev_rsp_.rvalid && !prev_req_.rready &&
        (!rsp.rvalid || rsp.rdata != prev_rsp_.rdata || rsp.rresp != prev_rsp_.rresp))
      violation("RVALID dropped or R payload changed before RREADY");
    if (prev_rsp_.bvalid && !prev_req_.bready && (!rsp.bvalid || rsp.bresp != prev_rsp_.bresp))
      violation("BVALID dropped or BRESP changed before BREADY");
  }
  const bool read_open = active_ && !current_.write && addr_done_;
  const bool write_open = active_ && current_.write && addr_done_ && data_done_;
  if (rsp.rvalid && !read_open) violation("RVALID without an accepted read");
  if (rsp.bvalid && !write_open) violation("BVALID without an accepted write address and data");

  // HANDSHAKES
  if (active_ && current_.response_cycle == 0 && ((rsp.bvalid && write_open) || (rsp.rvalid && read_open)))
    current_.response_cycle = cycle_;
  if (active_) {
    if (current_.write) {
      if (out_.awvalid && rsp.awready) {
        addr_done_ = true;
        current_.accept_cycle = cycle_;
      }
      if (out_.wvalid && rsp.wready) {
        data_done_ = true;
        current_.data_cycle = cycle_;
      }
      if (out_.bready && rsp.bvalid && write_open) {
        current_.resp = rsp.bresp;
        current_.done_cycle = cycle_;
        done_.push_back(current_);
        active_ = false;
      }
    } else {
      if (out_.arvalid && rsp.arready) {
        addr_done_ = true;
        current_.accept_cycle = cycle_;
      }
      if (out_.rready && rsp.rvalid && read_open) {
        current_.data = rsp.rdata;
        current_.resp = rsp.rresp;
        current_.done_cycle = cycle_;
        done_.push_back(current_);
        active_ = false;
      }
    }
  }

  prev_req_ = out_;
  prev_rsp_ = rsp;
  prev_valid_ = true;
  ++cycle_;
  next_outputs();
}

}  // namespace tb

#include "axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

AxiMem::AxiMem(uint64_t seed) : rng_(seed) {}

// BACKDOOR

uint8_t* AxiMem::page(uint64_t addr) {
  auto& slot = mem_[addr / kPageBytes];
  if (!slot) {
    slot = std::make_unique<std::array<uint8_t, kPageBytes>>();
    slot->fill(0);
  }
  return slot->data();
}

void AxiMem::write(uint64_t addr, const void* data, size_t len) {
  const auto* bytes = static_cast<const uint8_t*>(data);
  for (size_t i = 0; i < len; ++i) page(addr + i)[(addr + i) % kPageBytes] = bytes[i];
}

uint8_t AxiMem::byte(uint64_t addr) const {
  auto it = mem_.find(addr / kPageBytes);
  return it == mem_.end() ? 0 : (*it->second)[addr % kPageBytes];
}

void AxiMem::read(uint64_t addr, void* data, size_t len) const {
  auto* bytes = static_cast<uint8_t*>(data);
  for (size_t i = 0; i < len; ++i) bytes[i] = byte(addr + i);
}

uint32_t AxiMem::read32(uint64_t addr) const {
  uint32_t value = 0;
  for (unsigned i = 0; i < 4; ++i) value |= static_cast<uint32_t>(byte(addr + i)) << (8 * i);
  return value;
}

void AxiMem::write32(uint64_t addr, uint32_t value) {
  uint8_t bytes[4];
  for (unsigned i = 0; i < 4; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  write(addr, bytes, 4);
}

std::vector<uint64_t> AxiMem::pages() const {
  std::vector<uint64_t> list;
  list.reserve(mem_.size());
  for (const auto& entry : mem_) list.push_back(entry.first * kPageBytes);
  std::sort(list.begin(), list.end());
  return list;
}

// CONTROL

void AxiMem::add_error(uint64_t lo, uint64_t hi, bool on_read, bool on_write) {
  errors_.push_back({lo, hi, on_read, on_write, 0, 0});
}

void AxiMem::add_delay(uint64_t lo, uint64_t hi, unsigned extra_r, unsigned extra_b) {
  delays_.push_back({lo, hi, true, true, extra_r, extra_b});
}

void AxiMem::release_b() {
  hold_lo_ = hold_hi_ = 0;
  b_released_ = b_held_;
  b_held_ = false;
}

bool AxiMem::hits(uint64_t lo, uint64_t hi, bool write) const {
  for (const auto& range : errors_) {
    if (lo < range.hi && range.lo < hi && (write ? range.on_write : range.on_read)) return true;
  }
  return false;
}

unsigned AxiMem::extra_latency(uint64_t lo, uint64_t hi, bool write) const {
  unsigned extra = 0;
  for (const auto& range : delays_) {
    if (lo < range.hi && range.lo < hi) extra = std::max(extra, write ? range.extra_b : range.extra_r);
  }
  return extra;
}

unsigned AxiMem::pick(unsigned lo, unsigned hi) {
  if (hi <= lo) return lo;
  return lo + static_cast<unsigned>(rng_() % (hi - lo + 1));
}

bool AxiMem::chance(unsigned pct) { return pct >= 100 || (rng_() % 100) < pct; }

bool AxiMem::idle() const {
  return reads_.empty() && write_addrs_.empty() && write_beats_.empty() && writes_.empty();
}

uint64_t AxiMem::beat_addr(uint64_t addr, unsigned beat) {
  return beat == 0 ? addr : (addr & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beat;
}

// CHECKS

void AxiMem::violation(const std::string& what) {
  violations_.push_back("cycle " + std::to_string(cycle_) + ": " + what);
}

void AxiMem::check_address(const char* channel, uint64_t addr, uint32_t len, uint32_t size,
                           uint32_t burst, uint32_t id, uint32_t lock, uint32_t cache,
                           uint32_t prot, uint32_t qos) {
  const std::string where = std::string(channel) + " " + hex(addr) + " len " + std::to_string(len);
  if (burst != 1) violation(where + ": burst type " + std::to_string(burst) + ", not INCR");
  if (size != 4) violation(where + ": size " + std::to_string(size) + ", not 16 bytes");
  if (len > kMaxBeats - 1) violation(where + ": more than 16 beats");
  if (id != 0) violation(where + ": ID " + std::to_string(id) + ", not 0");
  if (lock != 0 || cache != 3 || prot != 0 || qos != 0) {
    violation(where + ": lock/cache/prot/qos " + std::to_string(lock) + "/" +
              std::to_string(cache) + "/" + std::to_string(prot) + "/" + std::to_string(qos));
  }
  if (addr >> 40) violation(where + ": address above 40 bits");
  const uint64_t last = (addr & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * (len + 1) - 1;
  if (last / kPageBytes != addr / kPageBytes) violation(where + ": crosses a 4 KB boundary");
}

// A valid that was not taken must stay high with the same payload.
void AxiMem::check_stable(const AxiReq& req) {
  if (!prev_valid_) return;
  const AxiReq& p = prev_req_;
  if (p.arvalid && !prev_rsp_.arready) {
    if (!req.arvalid) violation("ARVALID dropped before ARREADY");
    else if (req.araddr != p.araddr || req.arlen != p.arlen || req.arsize != p.arsize ||
             req.arburst != p.arburst || req.arid != p.arid)
      violation("AR payload changed while waiting for ARREADY");
  }
  if (p.awvalid && !prev_rsp_.awready) {
    if (!req.awvalid) violation("AWVALID dropped before AWREADY");
    else if (req.awaddr != p.awaddr || req.awlen != p.awlen || req.awsize != p.awsize ||
             req.awburst != p.awburst || req.awid != p.awid)
      violation("AW payload changed while waiting for AWREADY");
  }
  if (p.wvalid && !prev_rsp_.wready) {
    if (!req.wvalid) violation("WVALID dropped before WREADY");
    else if (req.wdata != p.wdata || req.wstrb != p.wstrb || req.wlast != p.wlast)
      violation("W payload changed while waiting for WREADY");
  }
}

// Pair write addresses with their beats in order; W may run ahead of AW.
void AxiMem::assemble_writes() {
  while (!write_addrs_.empty() && !write_beats_.empty()) {
    const WriteAddr& front = write_addrs_.front();
    size_t take = 0;
    bool early_last = false;
    while (take < write_beats_.size() && take < front.beats) {
      ++take;
      if (write_beats_[take - 1].last && take < front.beats) {
        early_last = true;
        break;
      }
    }
    if (!early_last && take < front.beats) return;

    WriteBurst burst;
    burst.addr = front.addr;
    burst.id = front.id;
    burst.issue_cycle = front.cycle;
    burst.beats.assign(write_beats_.begin(), write_beats_.begin() + static_cast<long>(take));
    write_beats_.erase(write_beats_.begin(), write_beats_.begin() + static_cast<long>(take));
    const std::string where = "write burst " + hex(front.addr) + " of " + std::to_string(front.beats) + " beats";
    if (early_last) violation(where + ": WLAST on beat " + std::to_string(take - 1));
    else if (!burst.beats.back().last) violation(where + ": no WLAST on the last beat");

    // first-beat strobes below an unaligned start address
    const unsigned offset = static_cast<unsigned>(front.addr % kBeatBytes);
    if (burst.beats[0].strb & ((1u << offset) - 1)) violation(where + ": WSTRB below the start address");

    const uint64_t end = (front.addr & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * front.beats;
    burst.error = hits(front.addr, end, true);
    burst.ready_cycle = cycle_ + pick(config_.b_lat_min, config_.b_lat_max) + extra_latency(front.addr, end, true);
    writes_.push_back(std::move(burst));
    write_addrs_.pop_front();
  }
}

void AxiMem::reset_state() {
  dropped_at_reset_ += reads_.size() + write_addrs_.size() + writes_.size();
  reads_.clear();
  write_addrs_.clear();
  write_beats_.clear();
  writes_.clear();
  r_presenting_ = false;
  b_presenting_ = false;
  reads_open_ = 0;
  writes_open_ = 0;
  hold_lo_ = hold_hi_ = 0;
  b_held_ = false;
  b_released_ = false;
}

// CLOCK

void AxiMem::drive(AxiRsp& rsp) { rsp = out_; }

void AxiMem::clock(const AxiReq& req, bool rst_n) {
  if (!rst_n) {
    if (req.arvalid || req.awvalid || req.wvalid) violation("manager valid high during reset");
    reset_state();
    out_ = AxiRsp{};
    prev_valid_ = false;
    ++cycle_;
    return;
  }

  check_stable(req);

  // ADDRESS AND DATA HANDSHAKES
  if (req.arvalid && out_.arready) {
    check_address("AR", req.araddr, req.arlen, req.arsize, req.arburst, req.arid, req.arlock,
                  req.arcache, req.arprot, req.arqos);
    const unsigned beats = (req.arlen & 0xFF) + 1;
    const uint64_t end = (req.araddr & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * beats;
    ReadBurst burst{req.araddr, beats, 0, 0, req.arid, hits(req.araddr, end, false), cycle_};
    burst.ready_cycle = cycle_ + pick(config_.r_lat_min, config_.r_lat_max) + extra_latency(req.araddr, end, false);
    reads_.push_back(burst);
    ++read_bursts_;
    if (++reads_open_ > kMaxOutstanding) violation("more than 16 read bursts outstanding");
    max_reads_open_ = std::max(max_reads_open_, reads_open_);
    BurstRecord record{cycle_, req.araddr, beats, false};
    ar_log_.push_back(record);
    if (on_address) on_address(record);
  }
  if (req.awvalid && out_.awready) {
    check_address("AW", req.awaddr, req.awlen, req.awsize, req.awburst, req.awid, req.awlock,
                  req.awcache, req.awprot, req.awqos);
    const unsigned beats = (req.awlen & 0xFF) + 1;
    write_addrs_.push_back({req.awaddr, beats, req.awid, cycle_});
    ++write_bursts_;
    if (++writes_open_ > kMaxOutstanding) violation("more than 16 write bursts outstanding");
    max_writes_open_ = std::max(max_writes_open_, writes_open_);
    BurstRecord record{cycle_, req.awaddr, beats, true};
    aw_log_.push_back(record);
    if (on_address) on_address(record);
  }
  if (req.wvalid && out_.wready) write_beats_.push_back({req.wdata, req.wstrb & 0xFFFF, req.wlast});

  // RESPONSE HANDSHAKES
  if (out_.rvalid && req.rready) {
    ReadBurst& front = reads_.front();
    if (++front.next == front.beats) {
      if (front.error) error_log_.push_back({front.issue_cycle, cycle_, front.addr, front.beats, false, true});
      reads_.pop_front();
      --reads_open_;
    }
    r_presenting_ = false;
  }
  if (out_.bvalid && req.bready) {
    // The write lands in memory only now, so a read that overtakes it sees old data.
    const WriteBurst& front = writes_.front();
    const ResponseRecord record{front.issue_cycle, cycle_, front.addr, static_cast<unsigned>(front.beats.size()), true,
                                front.error};
    b_log_.push_back(record);
    if (front.error) error_log_.push_back(record);
    if (!front.error) {
      for (unsigned beat = 0; beat < front.beats.size(); ++beat) {
        const uint64_t base = beat_addr(front.addr, beat) & ~uint64_t{kBeatBytes - 1};
        for (unsigned lane = 0; lane < kBeatBytes; ++lane) {
          if (front.beats[beat].strb >> lane & 1) page(base + lane)[(base + lane) % kPageBytes] = front.beats[beat].data[lane];
        }
      }
    }
    writes_.pop_front();
    --writes_open_;
    b_presenting_ = false;
  }

  assemble_writes();

  prev_req_ = req;
  prev_rsp_ = out_;
  prev_valid_ = true;

  // NEXT OUTPUTS
  out_.arready = !frozen_ && chance(config_.ar_ready_pct);
  out_.awready = !frozen_ && chance(config_.aw_ready_pct);
  out_.wready = !frozen_ && chance(config_.w_ready_pct);

  if (!r_presenting_) {
    out_.rvalid = false;
    if (!frozen_ && !reads_.empty() && reads_.front().ready_cycle <= cycle_ && chance(config_.r_valid_pct)) {
      const ReadBurst& front = reads_.front();
      const uint64_t base = beat_addr(front.addr, front.next) & ~uint64_t{kBeatBytes - 1};
      for (unsigned lane = 0; lane < kBeatBytes; ++lane) out_.rdata[lane] = byte(base + lane);
      out_.rvalid = true;
      out_.rid = front.id;
      out_.rresp = front.error ? kRespSlvErr : kRespOkay;
      out_.rlast = front.next + 1 == front.beats;
      if (front.error && front.next == 0) ++error_responses_;
      r_presenting_ = true;
    }
  }
  if (!b_presenting_) {
    out_.bvalid = false;
    bool held = false;
    b_held_ = false;
    if (!writes_.empty() && hold_hi_ > hold_lo_) {
      const WriteBurst& front = writes_.front();
      const uint64_t end = (front.addr & ~uint64_t{kBeatBytes - 1}) + uint64_t{kBeatBytes} * front.beats.size();
      held = front.addr < hold_hi_ && hold_lo_ < end;
      b_held_ = held && front.ready_cycle <= cycle_;
    }
    if (!frozen_ && !held && !writes_.empty() && writes_.front().ready_cycle <= cycle_ &&
        (b_released_ || chance(config_.b_valid_pct))) {
      b_released_ = false;
      out_.bvalid = true;
      out_.bid = writes_.front().id;
      out_.bresp = writes_.front().error ? kRespSlvErr : kRespOkay;
      if (writes_.front().error) ++error_responses_;
      b_presenting_ = true;
    }
  }
  ++cycle_;
}

}  // namespace tb

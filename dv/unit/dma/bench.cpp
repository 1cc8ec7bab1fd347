#include "bench.h"

#include <cstdio>
#include <cstring>

#include "verilated.h"

namespace dmatb {

std::string strf(const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

namespace {

template <typename Wide>
void put_bytes(Wide& wide, const uint8_t* src, size_t bytes) {
  for (size_t w = 0; w < bytes / 4; ++w) {
    wide[w] = uint32_t{src[4 * w]} | uint32_t{src[4 * w + 1]} << 8 | uint32_t{src[4 * w + 2]} << 16 |
              uint32_t{src[4 * w + 3]} << 24;
  }
}

template <typename Wide>
void get_bytes(const Wide& wide, uint8_t* dst, size_t bytes) {
  for (size_t b = 0; b < bytes; ++b) dst[b] = static_cast<uint8_t>(wide[b / 4] >> (8 * (b % 4)));
}

bool chance(std::mt19937_64& rng, unsigned pct) { return pct >= 100 || rng() % 100 < pct; }

}  // namespace

// SCRATCHPAD MODEL

void Spad::drive(Vtb_dma_top& top, uint64_t cycle, std::mt19937_64& rng) {
  latency_ = top.spad_rd_lat + extra_latency;
  top.spad_r_ready = chance(rng, read_ready_pct);
  top.spad_w_ready = chance(rng, write_ready_pct);
  top.spad_r_rsp_valid = 0;
  if (!reads_.empty() && reads_.front().cycle == cycle) {
    top.spad_r_rsp_valid = 1;
    put_bytes(top.spad_r_rsp_data, reads_.front().data.data(), kLineBytes);
    reads_.pop_front();
  }
}

Spad::Sample Spad::sample(const Vtb_dma_top& top) {
  Sample s;
  s.read = top.spad_r_valid && top.spad_r_ready;
  s.read_line = top.spad_r_line;
  s.write = top.spad_w_valid && top.spad_w_ready;
  s.write_line = top.spad_w_line;
  s.write_mask = top.spad_w_mask;
  get_bytes(top.spad_w_data, s.write_data.data(), kLineBytes);
  return s;
}

void Spad::clock(const Sample& s, uint64_t cycle, bool rst_n) {
  if (!rst_n) {
    reads_.clear();
    return;
  }
  if (s.read) {
    Pending pending;
    pending.cycle = cycle + latency_;
    std::memcpy(pending.data.data(), &bytes[size_t{s.read_line} * kLineBytes], kLineBytes);
    reads_.push_back(pending);
  }
  if (s.write) {
    for (unsigned b = 0; b < kLineBytes; ++b) {
      if (s.write_mask >> b & 1) bytes[size_t{s.write_line} * kLineBytes + b] = s.write_data[b];
    }
  }
}

// BENCH

Bench::Bench(uint64_t seed) : top(new Vtb_dma_top), mem(seed * 7 + 3), rng(seed) {
  // Reset is asserted asynchronously before the first clock edge.
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
}

Bench::~Bench() { top->final(); }

bool Bench::ctl_read_addr(uint64_t addr) const {
  if (!ctl_open_ || ctl_.kind == CTL_STATUS) return false;
  const uint64_t lo = ctl_.addr & ~uint64_t{63};
  const uint64_t hi = lo + (ctl_.kind == CTL_DESC ? 64 : uint64_t{ctl_.lines} * 64);
  return addr >= lo && addr < hi;
}

bool Bench::ctl_write_addr(uint64_t addr, unsigned len) const {
  return ctl_open_ && ctl_.kind == CTL_STATUS && addr == (ctl_.addr & ~uint64_t{15}) && len == 0;
}

void Bench::sample_monitors() {
  Vtb_dma_top& t = *top;
  if (!rst_n_) return;

  // Statistics outputs expected from this cycle's handshakes
  bool want_ld_beat = false, want_st_beat = false;
  unsigned want_data_burst = 0;

  // AR, attributed by address to the open control request or the op
  const bool ar_new = t.m_axi_arvalid && !ar_held_;
  if (ar_new) ar_cls_ = port_[0].run_cls;
  if (ar_new && !first_ar_seen_ && !ctl_read_addr(t.m_axi_araddr) && op_accept_cycle_ != 0) {
    first_ar_seen_ = true;
    first_ar_latency = cycle - op_accept_cycle_;
  }
  if (ar_new && ctl_accepted_ && !ctl_ar_seen && !ctl_read_addr(t.m_axi_araddr)) ++data_ar_after_ctl;
  if (t.m_axi_arvalid && t.m_axi_arready) {
    const unsigned beats = (t.m_axi_arlen & 0xFF) + 1;
    const bool is_ctl = ctl_read_addr(t.m_axi_araddr);
    if (is_ctl) {
      if (!ctl_ar_seen) {
        ctl_ar_seen = true;
        ctl_ar_cycle = cycle;
        max_queued_at_ctl = std::max(max_queued_at_ctl, data_r_beats_open);
      }
    } else {
      data_ar.push_back({t.m_axi_araddr, beats});
      data_r_beats_open += beats;
      ++data_bursts_since_op;
      want_data_burst |= 1u << ar_cls_;
    }
    ar_order_.push_back({!is_ctl, beats, is_ctl ? ctl_.cls : ar_cls_});
  }
  ar_held_ = t.m_axi_arvalid && !t.m_axi_arready;

  if (t.m_axi_rvalid && t.m_axi_rready) {
    EXPECT(!ar_order_.empty(), "R beat with no read outstanding");
    if (ar_order_.front().data) {
      ++data_beats_;
      --data_r_beats_open;
      want_ld_beat = true;
    }
    if (t.m_axi_rlast) ar_order_.pop_front();
  }

  // AW, attributed at presentation, which comes before its owner answers
  const bool aw_new = t.m_axi_awvalid && !aw_held_;
  int new_cls = -1;
  if (aw_new) {
    const bool status = ctl_write_addr(t.m_axi_awaddr, t.m_axi_awlen & 0xFF);
    new_cls = status ? ctl_.cls : port_[1].run_cls;
    aw_order_.push_back({!status, (t.m_axi_awlen & 0xFFu) + 1, static_cast<uint8_t>(new_cls)});
    if (!status) data_aw.push_back({t.m_axi_awaddr, (t.m_axi_awlen & 0xFFu) + 1});
    if (!status && ctl_accepted_ && !ctl_aw_seen) ++data_aw_after_ctl;
    if (status) ctl_aw_seen = true;
    aw_run_cls_ = port_[1].run_cls;
  }
  if (t.m_axi_awvalid && t.m_axi_awready && !ctl_write_addr(t.m_axi_awaddr, t.m_axi_awlen & 0xFF)) {
    ++data_bursts_since_op;
    want_data_burst |= 1u << aw_run_cls_;
  }
  aw_held_ = t.m_axi_awvalid && !t.m_axi_awready;

  // Pending flags follow the presented and unanswered write bursts of each class.
  for (unsigned c = 0; c < 2; ++c) {
    const unsigned expect = wr_open_[c] + (new_cls == static_cast<int>(c) ? 1u : 0u) > 0 ? 1u : 0u;
    EXPECT(((t.wr_pending >> c) & 1u) == expect, "wr_pending[%u] is %u, expected %u at cycle %llu", c,
           (t.wr_pending >> c) & 1u, expect, static_cast<unsigned long long>(cycle));
  }
  if (new_cls >= 0) ++wr_open_[new_cls];

  // W beats fill bursts in AW presentation order, and B answers them in order.
  if (t.m_axi_wvalid && t.m_axi_wready) {
    bool placed = false;
    for (auto& burst : aw_order_) {
      if (burst.beats > 0) {
        if (burst.data) ++data_beats_;
        want_st_beat = burst.data;
        --burst.beats;
        placed = true;
        break;
      }
    }
    EXPECT(placed, "W beat with no burst presented");
  }
  if (t.m_axi_bvalid && t.m_axi_bready) {
    EXPECT(!aw_order_.empty(), "B with no write outstanding");
    EXPECT(aw_order_.front().beats == 0, "B before the last W beat of its burst");
    --wr_open_[aw_order_.front().cls];
    aw_order_.pop_front();
  }

  EXPECT(t.ld_beat == want_ld_beat, "load beat pulse %u, expected %u at cycle %llu", unsigned{t.ld_beat},
         unsigned{want_ld_beat}, static_cast<unsigned long long>(cycle));
  EXPECT(t.st_beat == want_st_beat, "store beat pulse %u, expected %u at cycle %llu", unsigned{t.st_beat},
         unsigned{want_st_beat}, static_cast<unsigned long long>(cycle));
  EXPECT(t.data_burst == want_data_burst, "data burst pulses %u, expected %u at cycle %llu", unsigned{t.data_burst},
         want_data_burst, static_cast<unsigned long long>(cycle));
  if (t.ld_beat) ++beat_pulses_;
  if (t.st_beat) ++beat_pulses_;

  // A new op sends nothing in the cycle it is taken, and the op before it
  // on its engine has presented every burst by then.
  if (t.ld_op_valid && t.ld_op_ready) port_[0].run_cls = t.ld_op_cls;
  if (t.st_op_valid && t.st_op_ready) port_[1].run_cls = t.st_op_cls;
}

void Bench::tick(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    Vtb_dma_top& t = *top;

    // MODEL OUTPUTS
    tb::AxiRsp axi;
    mem.drive(axi);
    t.m_axi_awready = axi.awready;
    t.m_axi_wready = axi.wready;
    t.m_axi_bvalid = axi.bvalid;
    t.m_axi_bid = axi.bid;
    t.m_axi_bresp = axi.bresp;
    t.m_axi_arready = axi.arready;
    t.m_axi_rvalid = axi.rvalid;
    t.m_axi_rid = axi.rid;
    put_bytes(t.m_axi_rdata, axi.rdata.data(), kBeatBytes);
    t.m_axi_rresp = axi.rresp;
    t.m_axi_rlast = axi.rlast;
    spad.drive(t, cycle, rng);
    t.rst_n = rst_n_;
    t.flag_clear |= hold_clear;

    // STOP PLANS
    for (unsigned e = 0; e < 2; ++e) {
      Port& port = port_[e];
      if (!port.plan_live || port.plan.mode == StopPlan::kNever || port.plan_accept == 0) continue;
      const bool due = port.plan.mode == StopPlan::kAfterBursts ? data_bursts_since_op >= port.plan.count
                                                                : cycle - port.plan_accept >= port.plan.count;
      if (due) (e == 0 ? t.ld_stop : t.st_stop) |= 1u << port.plan_cls;
    }

    t.clk = 0;
    t.eval();

    // SAMPLE
    tb::AxiReq req;
    req.awvalid = t.m_axi_awvalid;
    req.awid = t.m_axi_awid;
    req.awaddr = t.m_axi_awaddr;
    req.awlen = t.m_axi_awlen;
    req.awsize = t.m_axi_awsize;
    req.awburst = t.m_axi_awburst;
    req.awlock = t.m_axi_awlock;
    req.awcache = t.m_axi_awcache;
    req.awprot = t.m_axi_awprot;
    req.awqos = t.m_axi_awqos;
    req.wvalid = t.m_axi_wvalid;
    get_bytes(t.m_axi_wdata, req.wdata.data(), kBeatBytes);
    req.wstrb = t.m_axi_wstrb;
    req.wlast = t.m_axi_wlast;
    req.bready = t.m_axi_bready;
    req.arvalid = t.m_axi_arvalid;
    req.arid = t.m_axi_arid;
    req.araddr = t.m_axi_araddr;
    req.arlen = t.m_axi_arlen;
    req.arsize = t.m_axi_arsize;
    req.arburst = t.m_axi_arburst;
    req.arlock = t.m_axi_arlock;
    req.arcache = t.m_axi_arcache;
    req.arprot = t.m_axi_arprot;
    req.arqos = t.m_axi_arqos;
    req.rready = t.m_axi_rready;

    sample_monitors();
    const Spad::Sample spad_sample = Spad::sample(t);

    const bool op_take[2] = {t.ld_op_valid && t.ld_op_ready && rst_n_, t.st_op_valid && t.st_op_ready && rst_n_};
    const bool ctl_take = t.ctl_valid && t.ctl_ready && rst_n_;
    for (unsigned e = 0; e < 2; ++e) {
      const bool valid = e == 0 ? t.ld_rsp_valid : t.st_rsp_valid;
      if (!rst_n_ || !valid) continue;
      Port& port = port_[e];
      EXPECT(!port.held.empty(), "engine %u answered with no op held", e);
      Rsp rsp;
      rsp.status = e == 0 ? t.ld_rsp_status : t.st_rsp_status;
      rsp.err = e == 0 ? t.ld_rsp_err : t.st_rsp_err;
      rsp.next = e == 0 ? t.ld_rsp_next : t.st_rsp_next;
      answers_.push_back({e, rsp});
      port.held.pop_front();
      port.answer_cycle = cycle;
      if (port.plan_live) {
        if (port.plan_ahead == 0) {
          port.plan_live = false;
        } else {
          --port.plan_ahead;
        }
      }
    }
    if (rst_n_ && t.ctl_rsp_valid) {
      EXPECT(ctl_open_, "control response with no request open");
      ctl_ready_ = true;
      ctl_accepted_ = false;
      get_bytes(t.ctl_rsp_data, ctl_rsp_.data.data(), kLineBytes);
      ctl_rsp_.error = t.ctl_rsp_error;
      ctl_open_ = false;
    }
    if (rst_n_ && t.prog_done) {
      EXPECT(prog_open_, "program done with no request open");
      prog_open_ = false;
      prog_status_ = t.prog_status;
    }

    // EDGE
    t.clk = 1;
    t.eval();
    mem.clock(req, rst_n_);
    spad.clock(spad_sample, cycle, rst_n_);
    peak_reads = std::max(peak_reads, mem.reads_outstanding());
    peak_writes = std::max(peak_writes, mem.writes_outstanding());
    ++cycle;

    // DRIVERS
    for (unsigned e = 0; e < 2; ++e) {
      if (!op_take[e]) continue;
      Port& port = port_[e];
      (e == 0 ? t.ld_op_valid : t.st_op_valid) = 0;
      port.presenting = false;
      port.held.push_back(port.presented_cls);
      port.accept_cycle = cycle - 1;
      if (port.plan_live && port.plan_ahead == port.held.size() - 1 && port.plan_accept == 0) {
        port.plan_accept = cycle - 1;
      }
      op_accept_cycle_ = cycle - 1;
    }
    if (ctl_take) {
      t.ctl_valid = 0;
      ctl_accept_cycle = cycle - 1;
      ctl_accepted_ = true;
    }
    if (!manual_stop_) {
      for (unsigned e = 0; e < 2; ++e) {
        const Port& port = port_[e];
        if (port.held.empty() && !port.presenting) (e == 0 ? t.ld_stop : t.st_stop) = 0;
      }
    }
    t.prog_valid = 0;
    t.pin = 0;
    t.commit = 0;
    t.discard = 0;
    t.flag_clear = 0;

    for (const auto& v : mem.violations()) throw TestFailure("AXI memory: " + v);
    if (Verilated::gotFinish()) throw TestFailure("simulation finished early (assertion)");
  }
}

void Bench::reset(unsigned cycles) {
  Vtb_dma_top& t = *top;
  t.ld_op_valid = 0;
  t.st_op_valid = 0;
  t.ctl_valid = 0;
  t.ld_stop = 0;
  t.st_stop = 0;
  manual_stop_ = false;
  t.prog_valid = 0;
  t.pin = 0;
  t.commit = 0;
  t.discard = 0;
  t.flag_clear = 0;
  rst_n_ = false;
  for (unsigned i = 0; i < cycles; ++i) {
    tick();
    EXPECT(!t.ld_op_ready && !t.st_op_ready && !t.ctl_ready && !t.m_axi_arvalid && !t.m_axi_awvalid &&
               !t.m_axi_wvalid && !t.ld_rsp_valid && !t.st_rsp_valid && !t.ctl_rsp_valid &&
               !t.spad_r_valid && !t.spad_w_valid && !t.prog_done && t.wr_pending == 0 && t.rd_pending == 0 && t.wr_err == 0 &&
               t.rd_err == 0 && t.committed == 0 && t.dirty == 0,
           "an output is active during reset");
  }
  rst_n_ = true;
  port_ = {};
  answers_.clear();
  ctl_open_ = false;
  ctl_ready_ = false;
  prog_open_ = false;
  ctl_ar_seen = true;
  ctl_aw_seen = true;
  ctl_accepted_ = false;
  ar_order_.clear();
  aw_order_.clear();
  ar_held_ = false;
  aw_held_ = false;
  wr_open_ = {0, 0};
  data_beats_ = 0;
  beat_pulses_ = 0;
  data_r_beats_open = 0;
  ref.reset_table();
}

// OP PORTS

void Bench::drive_op(unsigned engine, const DmaOp& op) {
  Vtb_dma_top& t = *top;
#define SNR_DRIVE(e)                       \
  do {                                     \
    t.e##_op_valid = 1;                    \
    t.e##_op_subop = op.subop;             \
    t.e##_op_mflags = op.mflags;           \
    t.e##_op_entry = op.entry;             \
    t.e##_op_mem_offset = op.offset;       \
    t.e##_op_mem_pitch = op.mem_pitch;     \
    t.e##_op_row_bytes = op.row_bytes;     \
    t.e##_op_rows = op.rows;               \
    t.e##_op_spad_pitch = op.spad_pitch;   \
    t.e##_op_spad_line = op.spad_line;     \
    t.e##_op_cls = op.cls;                 \
    t.e##_op_start = op.start;             \
    t.e##_op_win_base = op.win_base;       \
    t.e##_op_win_limit = op.win_limit;     \
  } while (0)
  if (engine == 0) {
    SNR_DRIVE(ld);
  } else {
    SNR_DRIVE(st);
  }
#undef SNR_DRIVE
}

void Bench::issue_op(const DmaOp& op, const StopPlan& plan) {
  const unsigned e = engine_of(op);
  Port& port = port_[e];
  EXPECT(!port.presenting, "op issued to engine %u while another is presented", e);
  drive_op(e, op);
  port.presenting = true;
  port.presented_cls = op.cls;
  port.last_cls = op.cls;
  if (plan.mode != StopPlan::kNever) {
    EXPECT(!port.plan_live, "two stop plans on engine %u", e);
    port.plan = plan;
    port.plan_live = true;
    port.plan_ahead = static_cast<unsigned>(port.held.size());
    port.plan_cls = op.cls;
    port.plan_accept = 0;
  }
  data_bursts_since_op = 0;
  first_ar_seen_ = false;
  op_accept_cycle_ = 0;
}

void Bench::issue_op_behind(const DmaOp& op) {
  const unsigned e = engine_of(op);
  wait_for([&] { return !port_[e].presenting; }, "op ahead taken");
  issue_op(op);
}

bool Bench::op_answered(unsigned engine) const {
  for (const auto& a : answers_) {
    if (a.first == engine) return true;
  }
  return false;
}

Rsp Bench::take_rsp() {
  EXPECT(!answers_.empty(), "no op response to take");
  const Rsp rsp = answers_.front().second;
  answers_.pop_front();
  return rsp;
}

Rsp Bench::take_rsp(unsigned engine) {
  for (auto it = answers_.begin(); it != answers_.end(); ++it) {
    if (it->first == engine) {
      const Rsp rsp = it->second;
      answers_.erase(it);
      return rsp;
    }
  }
  throw TestFailure(strf("no op response of engine %u to take", engine));
}

Rsp Bench::run_op(const DmaOp& op, const StopPlan& plan) {
  const unsigned e = engine_of(op);
  EXPECT(port_[e].held.empty() && !op_answered(e), "run_op on engine %u with an op open", e);
  issue_op(op, plan);
  wait_for([&] { return op_answered(e); }, "op response");
  return take_rsp(e);
}

void Bench::raise_stop() {
  unsigned e = 0;
  if (port_[1].presenting || !port_[1].held.empty()) e = 1;
  if (port_[0].presenting || !port_[0].held.empty()) e = 0;
  (e == 0 ? top->ld_stop : top->st_stop) |= 1u << port_[e].last_cls;
}

void Bench::set_stop(unsigned engine, unsigned classes) {
  manual_stop_ = true;
  (engine == 0 ? top->ld_stop : top->st_stop) = classes;
}

// CONTROL PORT

void Bench::issue_ctl(const CtlReq& req) {
  EXPECT(!ctl_open_ && !ctl_ready_, "control request issued while another is open");
  Vtb_dma_top& t = *top;
  t.ctl_valid = 1;
  t.ctl_kind = req.kind;
  t.ctl_cls = req.cls;
  t.ctl_addr = req.addr;
  t.ctl_line = req.line;
  t.ctl_lines = req.lines;
  t.ctl_data = req.data;
  ctl_open_ = true;
  ctl_ = req;
  ctl_ar_seen = req.kind == CTL_STATUS || (req.kind == CTL_PRELOAD && req.lines == 0);
  ctl_aw_seen = req.kind != CTL_STATUS;
  ctl_accepted_ = false;
  data_ar_after_ctl = 0;
  data_aw_after_ctl = 0;
}

CtlRsp Bench::take_ctl() {
  EXPECT(ctl_ready_, "no control response to take");
  ctl_ready_ = false;
  return ctl_rsp_;
}

CtlRsp Bench::run_ctl(const CtlReq& req) {
  issue_ctl(req);
  wait_for([&] { return ctl_ready_; }, "control response");
  return take_ctl();
}

// TABLE

uint8_t Bench::program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size) {
  Vtb_dma_top& t = *top;
  t.prog_valid = 1;
  t.prog_index = index;
  t.prog_kind = kind;
  t.prog_base0 = base0;
  t.prog_base1 = base1;
  t.prog_size = size;
  prog_open_ = true;
  const uint64_t start = cycle;
  wait_for([&] { return !prog_open_; }, "table program done", 200);
  last_prog_cycles = cycle - start;
  return prog_status_;
}

void Bench::set_rings(uint64_t base0, uint64_t bytes0, uint64_t base1, uint64_t bytes1) {
  top->ring_base0 = base0;
  top->ring_bytes0 = bytes0;
  top->ring_base1 = base1;
  top->ring_bytes1 = bytes1;
  ref.ring_base = {base0, base1};
  ref.ring_bytes = {bytes0, bytes1};
}

void Bench::pin() {
  top->pin = 1;
  ref.pin();
  tick();
}

void Bench::commit() {
  top->commit = 1;
  ref.commit();
  tick();
}

void Bench::discard() {
  top->discard = 1;
  ref.discard();
  tick();
}

void Bench::clear_flags(unsigned mask) {
  top->flag_clear = mask;
  tick();
}

// STATE AND CHECKS

void Bench::fill_mem(uint64_t addr, uint64_t len) {
  std::vector<uint8_t> data(len);
  for (auto& b : data) b = static_cast<uint8_t>(rng());
  mem.write(addr, data.data(), len);
  for (uint64_t i = 0; i < len; ++i) ref.mem.set(addr + i, data[i]);
}

void Bench::fill_spad(uint32_t line, uint32_t lines) {
  for (uint64_t b = uint64_t{line} * kLineBytes; b < uint64_t{line + lines} * kLineBytes; ++b) {
    const uint8_t value = static_cast<uint8_t>(rng());
    spad.bytes[b] = value;
    ref.spad[b] = value;
  }
}

void Bench::settle() {
  wait_for([&] { return mem.idle() && !busy() && aw_order_.empty(); }, "memory idle", 200000);
  tick(4);
}

void Bench::compare_spad(const std::vector<uint32_t>& lines, const char* what) {
  for (uint32_t line : lines) {
    for (unsigned b = 0; b < kLineBytes; ++b) {
      const size_t at = size_t{line} * kLineBytes + b;
      EXPECT(spad.bytes[at] == ref.spad[at], "%s: scratchpad line %u byte %u is %02x, expected %02x", what,
             line, b, spad.bytes[at], ref.spad[at]);
    }
  }
}

void Bench::compare_spad_all(const char* what) {
  if (spad.bytes == ref.spad) return;
  for (size_t at = 0; at < spad.bytes.size(); ++at) {
    EXPECT(spad.bytes[at] == ref.spad[at], "%s: scratchpad line %zu byte %zu is %02x, expected %02x", what,
           at / kLineBytes, at % kLineBytes, spad.bytes[at], ref.spad[at]);
  }
}

void Bench::compare_mem_range(uint64_t lo, uint64_t hi, const char* what) {
  for (uint64_t a = lo; a < hi; ++a) {
    EXPECT(mem.byte(a) == ref.mem.get(a), "%s: memory 0x%llx is %02x, expected %02x", what,
           static_cast<unsigned long long>(a), mem.byte(a), ref.mem.get(a));
  }
}

void Bench::compare_mem_all(const char* what) {
  std::vector<uint64_t> pages = mem.pages();
  const std::vector<uint64_t> more = ref.mem.pages();
  pages.insert(pages.end(), more.begin(), more.end());
  std::sort(pages.begin(), pages.end());
  pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
  for (uint64_t page : pages) compare_mem_range(page, page + kPage, what);
}

void Bench::sync_spad(const std::vector<uint32_t>& lines) {
  for (uint32_t line : lines) {
    std::memcpy(&ref.spad[size_t{line} * kLineBytes], &spad.bytes[size_t{line} * kLineBytes], kLineBytes);
  }
}

void Bench::sync_mem(uint64_t lo, uint64_t hi) {
  for (uint64_t a = lo; a < hi; ++a) ref.mem.set(a, mem.byte(a));
}

void Bench::check_beats(const char* what) {
  tick(2);
  EXPECT(beat_pulses_ == data_beats_, "%s: %llu beat pulses for %llu data beats", what,
         static_cast<unsigned long long>(beat_pulses_), static_cast<unsigned long long>(data_beats_));
}

}  // namespace dmatb

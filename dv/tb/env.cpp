#include "env.h"

#include <cstdio>
#include <cstring>

#include "Vsnr_npu_top.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr uint64_t kPowerOnQuiet = 2;

template <typename Wide>
void to_bytes(const Wide& wide, std::array<uint8_t, kBeatBytes>& bytes) {
  for (unsigned i = 0; i < kBeatBytes; ++i) bytes[i] = static_cast<uint8_t>(wide[i / 4] >> (8 * (i % 4)));
}

template <typename Wide>
void from_bytes(const std::array<uint8_t, kBeatBytes>& bytes, Wide& wide) {
  for (unsigned word = 0; word < kBeatBytes / 4; ++word) {
    uint32_t value = 0;
    for (unsigned i = 0; i < 4; ++i) value |= static_cast<uint32_t>(bytes[4 * word + i]) << (8 * i);
    wide[word] = value;
  }
}

}  // namespace

Env::Env(uint64_t seed, const std::vector<std::string>& plusargs)
    : mem(seed * 7919 + 1), axil(seed * 104729 + 2), context_(new VerilatedContext) {
  std::vector<const char*> argv{"snr_tb"};
  for (const auto& arg : plusargs) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->fatalOnError(false);
  top_.reset(new Vsnr_npu_top(context_.get(), "top"));
  // Power-on reset: rst_n falls before the first clock edge. Flops whose
  // reset net starts low at random only reset on the first edge, so the
  // checkers are held off for the first two cycles of power-on reset.
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
}

Env::~Env() {
  if (top_) top_->final();
}

void Env::fail(const std::string& what) {
  throw TestFailure("cycle " + std::to_string(cycle_) + ": " + what);
}

void Env::eval_half() {
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("RTL assertion or $error fired (see the message above)");
}

void Env::set_reset(bool asserted) {
  const bool was_low = !rst_n_;
  rst_n_ = !asserted;
  if (was_low && rst_n_) {
    release_cycle_ = cycle_;
    axil.reset_released();
  }
}

void Env::reset(unsigned cycles) {
  set_reset(true);
  step(cycles);
  set_reset(false);
}

void Env::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    // DRIVE
    AxilReq lreq;
    axil.drive(lreq);
    AxiRsp mrsp;
    mem.drive(mrsp);
    top_->rst_n = rst_n_;
    top_->s_axil_awvalid = lreq.awvalid;
    top_->s_axil_awaddr = lreq.awaddr;
    top_->s_axil_awprot = 0;
    top_->s_axil_wvalid = lreq.wvalid;
    top_->s_axil_wdata = lreq.wdata;
    top_->s_axil_wstrb = lreq.wstrb;
    top_->s_axil_bready = lreq.bready;
    top_->s_axil_arvalid = lreq.arvalid;
    top_->s_axil_araddr = lreq.araddr;
    top_->s_axil_arprot = 0;
    top_->s_axil_rready = lreq.rready;
    top_->m_axi_awready = mrsp.awready;
    top_->m_axi_wready = mrsp.wready;
    top_->m_axi_bvalid = mrsp.bvalid;
    top_->m_axi_bid = mrsp.bid;
    top_->m_axi_bresp = mrsp.bresp;
    top_->m_axi_arready = mrsp.arready;
    top_->m_axi_rvalid = mrsp.rvalid;
    top_->m_axi_rid = mrsp.rid;
    from_bytes(mrsp.rdata, top_->m_axi_rdata);
    top_->m_axi_rresp = mrsp.rresp;
    top_->m_axi_rlast = mrsp.rlast;
    top_->clk = 0;
    eval_half();

    // SAMPLE
    AxilRsp lrsp;
    lrsp.awready = top_->s_axil_awready;
    lrsp.wready = top_->s_axil_wready;
    lrsp.bvalid = top_->s_axil_bvalid;
    lrsp.bresp = top_->s_axil_bresp;
    lrsp.arready = top_->s_axil_arready;
    lrsp.rvalid = top_->s_axil_rvalid;
    lrsp.rdata = top_->s_axil_rdata;
    lrsp.rresp = top_->s_axil_rresp;
    AxiReq mreq;
    mreq.awvalid = top_->m_axi_awvalid;
    mreq.awid = top_->m_axi_awid;
    mreq.awaddr = top_->m_axi_awaddr;
    mreq.awlen = top_->m_axi_awlen;
    mreq.awsize = top_->m_axi_awsize;
    mreq.awburst = top_->m_axi_awburst;
    mreq.awlock = top_->m_axi_awlock;
    mreq.awcache = top_->m_axi_awcache;
    mreq.awprot = top_->m_axi_awprot;
    mreq.awqos = top_->m_axi_awqos;
    mreq.wvalid = top_->m_axi_wvalid;
    to_bytes(top_->m_axi_wdata, mreq.wdata);
    mreq.wstrb = top_->m_axi_wstrb;
    mreq.wlast = top_->m_axi_wlast;
    mreq.bready = top_->m_axi_bready;
    mreq.arvalid = top_->m_axi_arvalid;
    mreq.arid = top_->m_axi_arid;
    mreq.araddr = top_->m_axi_araddr;
    mreq.arlen = top_->m_axi_arlen;
    mreq.arsize = top_->m_axi_arsize;
    mreq.arburst = top_->m_axi_arburst;
    mreq.arlock = top_->m_axi_arlock;
    mreq.arcache = top_->m_axi_arcache;
    mreq.arprot = top_->m_axi_arprot;
    mreq.arqos = top_->m_axi_arqos;
    mreq.rready = top_->m_axi_rready;
    const bool irq_now = top_->irq;

    // EDGE
    top_->clk = 1;
    eval_half();
    axil.clock(lrsp, rst_n_);
    mem.clock(mreq, rst_n_);
    if (on_axi) on_axi(mreq, mrsp, rst_n_);

    // IRQ MONITOR
    const bool power_on = cycle_ < kPowerOnQuiet;
    if (!rst_n_ && irq_now && !power_on) fail("irq high during reset");
    if (irq_now != irq_) irq_log_.push_back({cycle_, irq_now});
    irq_ = irq_now;

    ++cycle_;
    if (cycle_ == kPowerOnQuiet) context_->assertOn(true);
    if (power_on) {
      mem_violations_seen_ = mem.violations().size();
      axil_violations_seen_ = axil.violations().size();
    }
    if (mem.violations().size() > mem_violations_seen_) {
      mem_violations_seen_ = mem.violations().size();
      fail("AXI4 rule broken: " + mem.violations().back());
    }
    if (axil.violations().size() > axil_violations_seen_) {
      axil_violations_seen_ = axil.violations().size();
      fail("AXI4-Lite rule broken: " + axil.violations().back());
    }
    if (cycle_ > deadline_) fail("watchdog expired");
    if (on_cycle) on_cycle();
  }
}

AxilAccess Env::access(bool write, uint32_t offset, uint32_t data, uint32_t strb, uint64_t limit) {
  AxilAccess request;
  request.write = write;
  request.addr = offset;
  request.data = data;
  request.strb = strb;
  axil.push(request);
  AxilAccess done;
  const uint64_t end = cycle_ + limit;
  while (!axil.pop_done(done)) {
    if (cycle_ >= end) {
      char text[96];
      std::snprintf(text, sizeof text, "register %s of 0x%03x got no response", write ? "write" : "read", offset);
      fail(text);
    }
    step();
  }
  return done;
}

uint32_t Env::read(uint32_t offset) {
  const AxilAccess done = access(false, offset);
  if (done.resp != kRespOkay) {
    char text[96];
    std::snprintf(text, sizeof text, "read of 0x%03x answered RRESP %u", offset, done.resp);
    fail(text);
  }
  return done.data;
}

void Env::write(uint32_t offset, uint32_t data, uint32_t strb) {
  const AxilAccess done = access(true, offset, data, strb);
  if (done.resp != kRespOkay) {
    char text[96];
    std::snprintf(text, sizeof text, "write of 0x%03x answered BRESP %u", offset, done.resp);
    fail(text);
  }
}

uint64_t Env::wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= max_cycles) fail("timed out after " + std::to_string(max_cycles) + " cycles waiting for " + what);
    step();
  }
  return cycle_ - start;
}

}  // namespace tb

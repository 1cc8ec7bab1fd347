#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "axil_driver.h"
#include "program.h"

using namespace tb;

namespace {

int g_failed = 0;  // checks
int g_passed = 0;  // cases
int g_failed_cases = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    std::printf("  check failed: %s\n", what.c_str());
    ++g_failed;
  }
}

void run(const char* name, const std::function<void()>& body) {
  const int before = g_failed;
  body();
  if (g_failed == before) {
    ++g_passed;
    std::printf("PASS %s\n", name);
  } else {
    ++g_failed_cases;
    std::printf("FAIL %s\n", name);
  }
}

// MANAGER MODEL
// A small AXI4 manager that drives the subordinate cycle by cycle.
struct Burst {
  uint64_t addr;
  unsigned beats;
  std::vector<std::array<uint8_t, 16>> data;
  std::vector<uint32_t> strb;
};

struct Manager {
  AxiMem& mem;
  std::mt19937_64 rng{5};
  std::deque<Burst> reads, writes;  // to issue
  std::deque<Burst> read_open, write_data;  // issued
  unsigned read_beat = 0, write_beat = 0;
  unsigned reads_out = 0, writes_out = 0;
  unsigned max_open = 16;
  bool hold_bready = false;
  std::vector<std::pair<uint64_t, std::array<uint8_t, 16>>> received;  // beat address, data
  std::vector<unsigned> rresp, bresp;
  AxiReq req;
  AxiRsp rsp;

  explicit Manager(AxiMem& m) : mem(m) {}

  void cycle(bool rst_n = true) {
    mem.drive(rsp);
    if (!req.arvalid && !reads.empty() && reads_out < max_open && rng() % 3) {
      req.arvalid = true;
      req.araddr = reads.front().addr;
      req.arlen = reads.front().beats - 1;
      req.arsize = 4;
      req.arburst = 1;
      req.arcache = 3;
    }
    if (!req.awvalid && !writes.empty() && writes_out < max_open && rng() % 3) {
      req.awvalid = true;
      req.awaddr = writes.front().addr;
      req.awlen = writes.front().beats - 1;
      req.awsize = 4;
      req.awburst = 1;
      req.awcache = 3;
    }
    if (!req.wvalid && !write_data.empty() && rng() % 4) {
      const Burst& b = write_data.front();
      req.wvalid = true;
      req.wdata = b.data[write_beat];
      req.wstrb = b.strb[write_beat];
      req.wlast = write_beat + 1 == b.beats;
    }
    req.rready = rng() % 4 != 0;
    req.bready = !hold_bready && rng() % 4 != 0;

    const AxiReq sampled = req;
    mem.clock(sampled, rst_n);

    if (sampled.arvalid && rsp.arready) {
      read_open.push_back(reads.front());
      reads.pop_front();
      ++reads_out;
      req.arvalid = false;
    }
    if (sampled.awvalid && rsp.awready) {
      write_data.push_back(writes.front());
      writes.pop_front();
      ++writes_out;
      req.awvalid = false;
    }
    if (sampled.wvalid && rsp.wready) {
      req.wvalid = false;
      if (++write_beat == write_data.front().beats) {
        write_beat = 0;
        write_data.pop_front();
      }
    }
    if (rsp.rvalid && sampled.rready) {
      const Burst& b = read_open.front();
      const uint64_t base = (b.addr & ~15ull) + 16ull * read_beat;
      received.push_back({base, rsp.rdata});
      rresp.push_back(rsp.rresp);
      if (rsp.rlast != (read_beat + 1 == b.beats)) check(false, "RLAST on the wrong beat");
      if (++read_beat == b.beats) {
        read_beat = 0;
        read_open.pop_front();
        --reads_out;
      }
    }
    if (rsp.bvalid && sampled.bready) {
      bresp.push_back(rsp.bresp);
      --writes_out;
    }
  }

  bool done() const {
    return reads.empty() && writes.empty() && read_open.empty() && write_data.empty() && reads_out == 0 &&
           writes_out == 0;
  }
};

Burst make_burst(std::mt19937_64& rng, uint64_t lo, uint64_t span, bool random_strb) {
  Burst b;
  const unsigned beats = 1 + rng() % 16;
  uint64_t addr;
  do {
    addr = lo + (rng() % (span / 16)) * 16;
  } while ((addr % 4096) + 16ull * beats > 4096);
  b.addr = addr;
  b.beats = beats;
  for (unsigned i = 0; i < beats; ++i) {
    std::array<uint8_t, 16> data;
    for (auto& byte : data) byte = static_cast<uint8_t>(rng());
    b.data.push_back(data);
    b.strb.push_back(random_strb ? static_cast<uint32_t>(rng() & 0xFFFF) : 0xFFFF);
  }
  return b;
}

uint8_t pattern(uint64_t addr) { return static_cast<uint8_t>((addr * 0x9E3779B1u) >> 13); }

// Runs one manager request against a fresh subordinate and reports whether it was flagged.
bool flagged(const std::function<void(AxiMem&, AxiReq&, int)>& drive, int cycles, bool rst_n = true) {
  AxiMem mem(3);
  mem.config().ar_ready_pct = 100;
  mem.config().aw_ready_pct = 100;
  mem.config().w_ready_pct = 100;
  AxiRsp rsp;
  for (int c = 0; c < cycles; ++c) {
    mem.drive(rsp);
    AxiReq req;
    req.arsize = req.awsize = 4;
    req.arburst = req.awburst = 1;
    req.arcache = req.awcache = 3;
    drive(mem, req, c);
    mem.clock(req, rst_n);
  }
  return !mem.violations().empty();
}

// Lookup of the specification on an image, in exact integers.
struct Looked {
  int64_t value, deriv;
};

int64_t rnd(int64_t x, unsigned s) { return s == 0 ? x : (x + (int64_t{1} << (s - 1))) >> s; }
int64_t sat32(int64_t x) { return std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, x)); }

Looked lookup(const std::vector<uint8_t>& image, int32_t x) {
  snr_table_hdr_t hdr;
  std::memcpy(&hdr, image.data(), sizeof hdr);
  const bool gelu = hdr.id == SNR_TABLE_GELU;
  const int64_t u = int64_t{x} - hdr.x0;
  const int64_t i = u >= 0 ? (u >> hdr.shift) : -(((-u) + (int64_t{1} << hdr.shift) - 1) >> hdr.shift);
  const int64_t f = u - i * (int64_t{1} << hdr.shift);
  auto entry = [&](int64_t k, unsigned field) {
    int32_t v;
    std::memcpy(&v, image.data() + 64 + k * (gelu ? 16 : 8) + 4 * field, 4);
    return int64_t{v};
  };
  if (i >= 0 && i < hdr.entries) {
    return {sat32(entry(i, 0) + rnd(entry(i, 1) * f, hdr.shift)),
            gelu ? sat32(entry(i, 2) + rnd(entry(i, 3) * f, hdr.shift)) : 0};
  }
  const unsigned policy = i < 0 ? hdr.below : hdr.above;
  if (policy == SNR_TPOL_ZERO) return {0, 0};
  if (policy == SNR_TPOL_IDENT) return {x, 65536};
  if (i < 0) return {entry(0, 0), gelu ? entry(0, 2) : 0};
  const int64_t last = hdr.entries - 1;
  return {sat32(entry(last, 0) + entry(last, 1)), gelu ? sat32(entry(last, 2) + entry(last, 3)) : 0};
}

template <typename T>
T field(const Line& line, unsigned offset) {
  T value;
  std::memcpy(&value, line.data() + offset, sizeof value);
  return value;
}

}  // namespace

int main() {
  // MEMORY SUBORDINATE
  run("mem_random_traffic", [] {
    AxiMem mem(11);
    for (uint64_t a = 0x10000; a < 0x30000; a += 1) {
      const uint8_t v = pattern(a);
      mem.write(a, &v, 1);
    }
    Manager m(mem);
    std::mt19937_64 rng(7);
    std::vector<uint8_t> expect(0x10000);
    for (uint64_t a = 0; a < expect.size(); ++a) expect[a] = pattern(0x20000 + a);
    for (int i = 0; i < 400; ++i) m.reads.push_back(make_burst(rng, 0x10000, 0x10000, false));
    // Writes go to one range in order; the expected image follows B order, which is issue order.
    for (int i = 0; i < 400; ++i) {
      Burst b = make_burst(rng, 0x20000, 0x10000, true);
      for (unsigned beat = 0; beat < b.beats; ++beat) {
        for (unsigned lane = 0; lane < 16; ++lane) {
          if (b.strb[beat] >> lane & 1) expect[b.addr - 0x20000 + 16 * beat + lane] = b.data[beat][lane];
        }
      }
      m.writes.push_back(b);
    }
    int cycles = 0;
    while (!m.done() && cycles < 400000) {
      m.cycle();
      ++cycles;
    }
    check(m.done(), "traffic finished");
    check(mem.violations().empty(), "legal traffic flagged: " + (mem.violations().empty() ? "" : mem.violations()[0]));
    bool data_ok = true;
    for (const auto& beat : m.received) {
      for (unsigned lane = 0; lane < 16; ++lane) data_ok = data_ok && beat.second[lane] == pattern(beat.first + lane);
    }
    check(data_ok, "read data matches memory");
    bool mem_ok = true;
    for (uint64_t a = 0; a < expect.size(); ++a) mem_ok = mem_ok && mem.byte(0x20000 + a) == expect[a];
    check(mem_ok, "memory after the writes");
    check(mem.max_reads_outstanding() > 4 && mem.max_reads_outstanding() <= 16, "read bursts overlapped");
    check(mem.max_writes_outstanding() > 4 && mem.max_writes_outstanding() <= 16, "write bursts overlapped");
    check(mem.idle(), "subordinate idle at the end");
  });

  run("mem_write_lands_at_b", [] {
    AxiMem mem(12);
    const uint8_t old_value = 0x5A;
    for (unsigned i = 0; i < 16; ++i) mem.write(0x4000 + i, &old_value, 1);
    Manager m(mem);
    Burst b;
    b.addr = 0x4000;
    b.beats = 1;
    b.data.push_back({});
    b.data[0].fill(0xC3);
    b.strb.push_back(0xFFFF);
    m.writes.push_back(b);
    m.hold_bready = true;
    for (int c = 0; c < 300; ++c) m.cycle();
    check(mem.byte(0x4000) == old_value, "data not in memory before the B handshake");
    m.reads.push_back({0x4000, 1, {}, {}});
    for (int c = 0; c < 300; ++c) m.cycle();
    check(!m.received.empty() && m.received.back().second[0] == old_value, "overtaking read sees old data");
    m.hold_bready = false;
    for (int c = 0; c < 300; ++c) m.cycle();
    check(mem.byte(0x4000) == 0xC3, "data in memory after the B handshake");
  });

  run("mem_error_ranges", [] {
    AxiMem mem(13);
    mem.add_error(0x8000, 0x8010, true, true);
    Manager m(mem);
    m.reads.push_back({0x7FF0, 2, {}, {}});
    m.reads.push_back({0x9000, 1, {}, {}});
    Burst w;
    w.addr = 0x8000;
    w.beats = 1;
    w.data.push_back({});
    w.data[0].fill(0x11);
    w.strb.push_back(0xFFFF);
    m.writes.push_back(w);
    for (int c = 0; c < 1000 && !m.done(); ++c) m.cycle();
    check(m.rresp.size() == 3 && m.rresp[0] == kRespSlvErr && m.rresp[1] == kRespSlvErr && m.rresp[2] == kRespOkay,
          "SLVERR on every beat of the read burst in range only");
    check(m.bresp.size() == 1 && m.bresp[0] == kRespSlvErr, "SLVERR on the write in range");
    check(mem.byte(0x8000) == 0, "failed write not applied");
  });

  run("mem_reset_drops_traffic", [] {
    AxiMem mem(14);
    Manager m(mem);
    Burst w;
    w.addr = 0x6000;
    w.beats = 4;
    for (int i = 0; i < 4; ++i) {
      w.data.push_back({});
      w.data.back().fill(0x77);
      w.strb.push_back(0xFFFF);
    }
    m.writes.push_back(w);
    m.hold_bready = true;
    for (int c = 0; c < 200; ++c) m.cycle();
    check(!mem.idle(), "write held open");
    AxiRsp rsp;
    mem.drive(rsp);
    mem.clock(AxiReq{}, false);
    check(mem.idle() && mem.dropped_at_reset() == 1, "reset dropped the open write");
    check(mem.byte(0x6000) == 0, "dropped write not applied");
  });

  run("mem_flags_rule_breaks", [] {
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.arvalid = true;
              r.araddr = 0x0FF0;
              r.arlen = 1;
            }
          }, 4), "4 KB crossing");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.arvalid = true;
              r.araddr = 0x0;
              r.arlen = 16;
            }
          }, 4), "17 beats");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.arvalid = true;
              r.arsize = 3;
            }
          }, 4), "8-byte beats");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.awvalid = true;
              r.awburst = 0;
            }
          }, 4), "FIXED burst");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.arvalid = true;
              r.arid = 2;
            }
          }, 4), "nonzero ID");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.arvalid = true;
              r.arcache = 0;
            }
          }, 4), "AxCACHE other than 0011");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.awvalid = true;
              r.awlen = 2;
            }
            if (c >= 1 && c <= 2) {
              r.wvalid = true;
              r.wlast = c == 2;
            }
          }, 6), "early WLAST");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) {
              r.awvalid = true;
              r.awlen = 1;
            }
            if (c >= 1 && c <= 2) r.wvalid = true;
          }, 6), "missing WLAST");
    check(flagged([](AxiMem&, AxiReq& r, int c) {
            if (c == 1) r.arvalid = true;
          }, 3, false), "valid during reset");
    check(flagged([](AxiMem& m, AxiReq& r, int c) {
            m.config().ar_ready_pct = 0;
            if (c >= 1) {
              r.arvalid = true;
              r.araddr = c == 3 ? 0x40 : 0x0;
            }
          }, 5), "AR payload changed before ARREADY");
    check(flagged([](AxiMem& m, AxiReq& r, int c) {
            m.config().w_ready_pct = 0;
            r.wvalid = c == 1;
          }, 4), "WVALID dropped before WREADY");
    check(flagged([](AxiMem& m, AxiReq& r, int c) {
            m.config().r_lat_min = m.config().r_lat_max = 1000;
            if (c >= 1 && c <= 17) {
              r.arvalid = true;
              r.araddr = 0x100u * c;
            }
          }, 20), "17 read bursts outstanding");
    check(!flagged([](AxiMem& m, AxiReq& r, int c) {
            m.config().r_lat_min = m.config().r_lat_max = 1000;
            if (c >= 1 && c <= 16) {
              r.arvalid = true;
              r.araddr = 0x100u * c;
            }
          }, 20), "16 read bursts outstanding is legal");
  });

  // REGISTER DRIVER
  run("axil_driver_against_register_file", [] {
    AxilDriver driver(21);
    std::mt19937_64 rng(22);
    uint32_t regs[16] = {};
    AxilRsp rsp;
    bool read_pending = false, write_addr = false, write_data = false, b_pending = false;
    uint32_t read_addr = 0, waddr = 0, wdata = 0, wstrb = 0;
    std::vector<uint32_t> expect_reads;
    // pairs of a write and a read of the same register, some with partial strobes
    uint32_t shadow[16] = {};
    for (unsigned j = 0; j < 20; ++j) {
      AxilAccess write;
      write.write = true;
      write.addr = 4 * (j % 7);
      write.data = 0x01010101u * (j + 1) ^ 0xA5000000u;
      write.strb = j % 3 == 0 ? 0x5 : 0xF;
      uint32_t& reg = shadow[j % 7];
      for (unsigned b = 0; b < 4; ++b) {
        if (write.strb >> b & 1) reg = (reg & ~(0xFFu << 8 * b)) | (write.data & (0xFFu << 8 * b));
      }
      expect_reads.push_back(reg);
      AxilAccess read;
      read.addr = write.addr;
      driver.push(write);
      driver.push(read);
    }
    driver.reset_released();
    std::vector<AxilAccess> done;
    for (int c = 0; c < 4000 && (driver.busy() || done.size() < 40); ++c) {
      AxilReq req;
      driver.drive(req);
      AxilRsp now = rsp;
      driver.clock(now, true);
      // subordinate side, registered
      if (req.arvalid && now.arready) {
        read_pending = true;
        read_addr = req.araddr;
      }
      if (req.awvalid && now.awready) {
        write_addr = true;
        waddr = req.awaddr;
      }
      if (req.wvalid && now.wready) {
        write_data = true;
        wdata = req.wdata;
        wstrb = req.wstrb;
      }
      if (now.rvalid && req.rready) rsp.rvalid = false;
      if (now.bvalid && req.bready) rsp.bvalid = false;
      if (write_addr && write_data && !b_pending) {
        uint32_t& reg = regs[(waddr / 4) % 16];
        for (unsigned b = 0; b < 4; ++b) {
          if (wstrb >> b & 1) reg = (reg & ~(0xFFu << 8 * b)) | (wdata & (0xFFu << 8 * b));
        }
        write_addr = write_data = false;
        b_pending = true;
      }
      if (b_pending && !rsp.bvalid && rng() % 2) {
        rsp.bvalid = true;
        rsp.bresp = 0;
        b_pending = false;
      }
      if (read_pending && !rsp.rvalid && rng() % 2) {
        rsp.rvalid = true;
        rsp.rdata = regs[(read_addr / 4) % 16];
        rsp.rresp = 0;
        read_pending = false;
      }
      rsp.arready = !read_pending && !rsp.rvalid && rng() % 2;
      rsp.awready = !write_addr && !b_pending && !rsp.bvalid && rng() % 2;
      rsp.wready = !write_data && !b_pending && !rsp.bvalid && rng() % 2;
      AxilAccess finished;
      while (driver.pop_done(finished)) done.push_back(finished);
    }
    check(done.size() == 40, "every access completed");
    bool ok = done.size() == 40;
    for (unsigned j = 0; ok && j < 20; ++j) ok = !done[2 * j + 1].write && done[2 * j + 1].data == expect_reads[j];
    check(ok, "read data follows the written bytes");
    check(driver.violations().empty(), "no rule flagged against a correct subordinate");
  });

  run("axil_driver_flags_stray_response", [] {
    AxilDriver driver(23);
    AxilRsp rsp;
    rsp.rvalid = true;
    driver.clock(rsp, true);
    check(!driver.violations().empty(), "RVALID without a read is flagged");
    AxilDriver driver2(24);
    AxilRsp ready;
    ready.awready = true;
    driver2.clock(ready, false);
    check(!driver2.violations().empty(), "ready during reset is flagged");
  });

  // PROGRAM BUILDER
  run("builder_op_layouts", [] {
    Program p;
    DmaArgs d;
    d.store = true;
    d.add_arg = true;
    d.entry = 5;
    d.arg = 2;
    d.mem_offset = 0x1122334455667780ull;
    d.mem_pitch = 0x100;
    d.row_bytes = 0x44;
    d.rows = 3;
    d.spad_pitch = 2;
    d.spad_line = 0x1234;
    p.dma(kWaitGemm, d);
    const Line& l = p.op(0);
    check(l[0] == 0x10 && l[1] == 2 && l[3] == 1 && l[4] == 3 && l[5] == 5 && l[6] == 2, "DMA header and flags");
    check(field<uint64_t>(l, 8) == 0x1122334455667780ull, "DMA mem_offset at byte 8");
    check(field<uint32_t>(l, 16) == 0x100 && field<uint32_t>(l, 20) == 0x44, "DMA pitch and row bytes");
    check(field<uint16_t>(l, 24) == 3 && field<uint16_t>(l, 26) == 2 && field<uint32_t>(l, 28) == 0x1234,
          "DMA rows, scratchpad pitch and line");

    GemmArgs g;
    g.mode = SNR_GEMM_ABT;
    g.m = 17;
    g.n = 9;
    g.k = 33;
    g.m0 = -3;
    g.out_fmt = SNR_FMT_INT32;
    g.out_shift = 40;
    g.a = ref(100, 2, SNR_FMT_INT8, 5);
    g.b = ref(200, 3, SNR_FMT_INT16, 0);
    g.c = ref(300, 4, SNR_FMT_INT32, 0);
    p.gemm(kWaitDma, g, SNR_OPF_GRAD);
    const Line& m = p.op(1);
    check(m[0] == 0x20 && m[1] == 1 && m[2] == 1 && m[3] == 2, "GEMM header");
    check(field<uint16_t>(m, 4) == 17 && field<uint16_t>(m, 6) == 9 && field<uint16_t>(m, 8) == 33, "GEMM shape");
    check(field<int16_t>(m, 10) == -3 && m[12] == 2 && m[13] == 40, "GEMM requantization fields");
    check(field<uint32_t>(m, 16) == 100 && field<uint16_t>(m, 20) == 2 && m[22] == 0 && m[23] == 5, "GEMM ref a");
    check(field<uint32_t>(m, 24) == 200 && field<uint32_t>(m, 32) == 300 && m[38] == 2, "GEMM refs b and c");

    VecArgs v;
    v.fn = SNR_VEC_LN_FWD;
    v.rows = 5;
    v.cols = 77;
    v.r[5] = ref(9, 1, SNR_FMT_INT32, 16);
    v.c0 = -7;
    v.c1 = 0x12345678;
    p.vec(0, v, SNR_OPF_CAUSAL);
    const Line& w = p.op(2);
    check(w[0] == 0x30 && w[2] == 8 && w[3] == 7 && field<uint16_t>(w, 4) == 5 && field<uint16_t>(w, 6) == 77, "VEC header");
    check(field<uint32_t>(w, 48) == 9 && w[55] == 16, "VEC ref r5 at byte 48");
    check(field<int32_t>(w, 56) == -7 && field<int32_t>(w, 60) == 0x12345678, "VEC constants");

    OptArgs o;
    o.fn = SNR_OPT_UPDATE;
    o.count = 1000;
    o.r[0] = ref(40, 0, SNR_FMT_INT32, 12);
    p.opt(kWaitOpt, o, SNR_OPF_FIRST);
    const Line& q = p.op(3);
    check(q[0] == 0x40 && q[2] == 16 && q[3] == 1 && field<uint32_t>(q, 4) == 1000 && field<uint32_t>(q, 8) == 40 &&
              q[15] == 12, "OPT layout");

    std::array<int32_t, 8> step{};
    step[7] = -64;
    p.loop(1, 4, 9, step);
    const Line& r = p.op(4);
    check(r[0] == 0x02 && r[3] == 1 && field<uint16_t>(r, 4) == 4 && field<uint16_t>(r, 6) == 9 &&
              field<int32_t>(r, 16 + 28) == -64, "LOOP layout");
    p.commit();
    p.end();
    check(p.op(5)[0] == 0x03 && p.op(6)[0] == 0x01 && p.image().size() == 7 * 64, "COMMIT, END and image size");

    std::array<uint32_t, 8> args{};
    args[3] = 0xDEADBEEF;
    const snr_desc_t desc = descriptor(0x321, 12, 0xAB'CDEF'0040ull, true, args);
    uint8_t bytes[64];
    std::memcpy(bytes, &desc, 64);
    uint32_t word;
    uint64_t wide;
    std::memcpy(&word, bytes, 4);
    check(word == 0x321, "descriptor prog_line");
    check(bytes[4] == 12 && bytes[5] == 0 && bytes[6] == 1 && bytes[7] == 0, "descriptor preload_ops and flags");
    std::memcpy(&wide, bytes + 8, 8);
    check(wide == 0xAB'CDEF'0040ull, "descriptor preload_addr");
    std::memcpy(&word, bytes + 16 + 12, 4);
    check(word == 0xDEADBEEF, "descriptor argument 3");
  });

  run("table_images", [] {
    for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) {
      const auto image = table_image(id);
      const TableSpec spec = table_spec(id);
      check(image.size() == table_lines(id) * 64u, "image size");
      check(image[0] == 0x53 && image[1] == 0x4C && image[2] == 0x42 && image[3] == 0x54, "magic bytes");
      check(image[4] == id && image[5] == 64 && image[6] == spec.shift && image[7] == spec.below && image[8] == spec.above,
            "header fields");
      int32_t x0;
      std::memcpy(&x0, image.data() + 12, 4);
      check(x0 == static_cast<int32_t>(std::llround(spec.lo * 65536)), "x0");

      // accuracy of the interpolation over the covered range
      const double bound[] = {0.008, 0.0001, 0.0005, 0.002};
      double worst = 0, worst_deriv = 0;
      const double covered_hi = id == SNR_TABLE_RSQRT ? 4.0 : spec.hi;
      for (double x = spec.lo; x < covered_hi; x += 1.0 / 1024) {
        const int32_t q = static_cast<int32_t>(std::llround(x * 65536));
        const Looked got = lookup(image, q);
        worst = std::max(worst, std::fabs(got.value / 65536.0 - table_function(id, q / 65536.0)));
        if (id == SNR_TABLE_GELU)
          worst_deriv = std::max(worst_deriv, std::fabs(got.deriv / 65536.0 - table_derivative(id, q / 65536.0)));
      }
      char text[96];
      std::snprintf(text, sizeof text, "table %u interpolation error %.6f", id, worst);
      check(worst < bound[id], text);
      if (id == SNR_TABLE_GELU) check(worst_deriv < 0.003, "GELU derivative interpolation error");
    }
    // outside the range
    const auto exp_image = table_image(SNR_TABLE_EXP);
    check(lookup(exp_image, 0).value == 65536, "exp(0) through the upper clamp");
    check(lookup(exp_image, -20 * 65536).value == 0, "exp below the range is zero");
    const auto gelu_image = table_image(SNR_TABLE_GELU);
    const Looked above = lookup(gelu_image, 5 * 65536);
    check(above.value == 5 * 65536 && above.deriv == 65536, "GELU above the range is the identity");
    check(lookup(gelu_image, -5 * 65536).value == 0, "GELU below the range is zero");
  });

  std::printf("%d passed, %d failed\n", g_passed, g_failed_cases);
  return g_failed ? 1 : 0;
}

#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "verilated.h"

namespace dmatb {
namespace {

// LAYOUT
// Table regions sit high in the 40-bit space at random 64-byte offsets, so
// rows cross 4 KB boundaries at every alignment.
constexpr uint64_t kRing0 = 0x0000001000;
constexpr uint64_t kRing1 = 0x0000004000;
constexpr uint64_t kRingBytes0 = 4096;
constexpr uint64_t kRingBytes1 = 1024;
constexpr uint64_t kAbsBase = 0x0500000000;
constexpr uint64_t kAbsBytes = 0x40000;

struct Region {
  unsigned entry;
  uint8_t kind;
  uint64_t base0;
  uint64_t base1;
  uint32_t size;
};

struct Layout {
  std::vector<Region> regions;
};

uint64_t pick(std::mt19937_64& rng, uint64_t lo, uint64_t hi) {
  return hi <= lo ? lo : lo + rng() % (hi - lo + 1);
}

uint8_t program_both(Bench& b, unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size) {
  const uint8_t got = b.program(index, kind, base0, base1, size);
  const uint8_t want = b.ref.program(index, kind, base0, base1, size);
  EXPECT(got == want, "program entry %u kind %u base0 0x%llx base1 0x%llx size 0x%x: status %u, expected %u", index,
         kind, static_cast<unsigned long long>(base0), static_cast<unsigned long long>(base1), size, got, want);
  EXPECT(b.committed() == b.ref.committed_bits() && b.dirty() == b.ref.dirty_bits(),
         "committed or dirty bits differ after programming entry %u", index);
  return got;
}

Layout make_layout(Bench& b, unsigned versioned, unsigned scratch, uint32_t max_size = 0x8000,
                   uint32_t min_size = 0x1000) {
  Layout layout;
  b.set_rings(kRing0, kRingBytes0, kRing1, kRingBytes1);
  uint64_t cursor = 0x3A00000000 + pick(b.rng, 0, 63) * 64;
  auto next_base = [&](uint32_t size) {
    const uint64_t base = cursor;
    cursor += size + pick(b.rng, 0, 96) * 64;
    return base;
  };
  for (unsigned i = 0; i < versioned + scratch; ++i) {
    Region r;
    r.entry = i;
    r.kind = i < versioned ? KIND_VERSIONED : KIND_SCRATCH;
    r.size = static_cast<uint32_t>(pick(b.rng, min_size / 64, max_size / 64) * 64);
    r.base0 = next_base(r.size);
    r.base1 = r.kind == KIND_VERSIONED ? next_base(r.size) : 0;
    EXPECT(program_both(b, r.entry, r.kind, r.base0, r.base1, r.size) == PROG_OK, "layout entry %u rejected", i);
    b.fill_mem(r.base0, r.size);
    if (r.kind == KIND_VERSIONED) b.fill_mem(r.base1, r.size);
    layout.regions.push_back(r);
  }
  b.fill_mem(kAbsBase, kAbsBytes);
  return layout;
}

// A random shape that fits `room` bytes of memory.
void random_shape(Bench& b, DmaOp& op, uint64_t room, unsigned max_rows, unsigned max_row_bytes) {
  auto& rng = b.rng;
  switch (rng() % 5) {
    case 0: op.row_bytes = static_cast<uint32_t>(pick(rng, 1, 48)); break;
    case 1: op.row_bytes = static_cast<uint32_t>(pick(rng, 1, max_row_bytes / 16) * 16); break;
    case 2: op.row_bytes = static_cast<uint32_t>(pick(rng, 1, max_row_bytes / 64) * 64); break;
    default: op.row_bytes = static_cast<uint32_t>(pick(rng, 1, max_row_bytes)); break;
  }
  op.rows = static_cast<uint16_t>(pick(rng, 1, max_rows));
  const uint32_t span = (op.row_bytes + 15) / 16 * 16;
  op.mem_pitch = rng() % 20 == 0 ? static_cast<uint32_t>(pick(rng, 0, span / 16) * 16)
                                 : span + static_cast<uint32_t>(pick(rng, 0, 8) * 16);
  while (op.rows > 1 && uint64_t{op.rows - 1u} * op.mem_pitch + op.row_bytes > room) --op.rows;
  if (op.row_bytes > room) op.row_bytes = static_cast<uint32_t>(room);
  const uint64_t foot = uint64_t{op.rows - 1u} * op.mem_pitch + op.row_bytes;
  op.offset = pick(rng, 0, (room - foot) / 16) * 16;
  op.spad_pitch = static_cast<uint16_t>(op.lines_per_row() + (rng() % 10 == 0 ? 0 : pick(rng, 0, 3)));
  if (rng() % 20 == 0) op.spad_pitch = static_cast<uint16_t>(pick(rng, 0, op.lines_per_row()));
  const uint32_t lines = (op.rows - 1u) * op.spad_pitch + op.lines_per_row();
  op.spad_line = static_cast<uint32_t>(pick(rng, 0, 65000 - lines));
  op.win_base = static_cast<uint16_t>(op.spad_line - pick(rng, 0, std::min<uint32_t>(op.spad_line, 100)));
  op.win_limit = static_cast<uint16_t>(op.spad_line + lines + pick(rng, 0, 100));
}

DmaOp random_op(Bench& b, const Layout& layout, unsigned max_rows, unsigned max_row_bytes) {
  auto& rng = b.rng;
  DmaOp op;
  op.cls = rng() % 3 == 0 ? INFER : TRAIN;
  if (rng() % 5 == 0) {
    op.mflags = 0;
    op.subop = 0;
    random_shape(b, op, kAbsBytes, max_rows, max_row_bytes);
    op.offset += kAbsBase;
    return op;
  }
  const Region& r = layout.regions[rng() % layout.regions.size()];
  op.entry = static_cast<uint8_t>(r.entry);
  op.subop = rng() % 5 < 2 ? 1 : 0;
  if (op.cls == INFER && r.kind == KIND_VERSIONED) op.subop = 0;
  random_shape(b, op, r.size, max_rows, max_row_bytes);
  return op;
}

// Compares what an op wrote, memory rows or scratchpad lines, with the reference.
void compare_destination(Bench& b, const DmaOp& op, uint64_t addr, const char* what) {
  if (op.store()) {
    for (const auto& range : RefDma::mem_ranges(op, addr)) b.compare_mem_range(range.first, range.second, what);
  } else {
    b.compare_spad(RefDma::spad_lines(op), what);
  }
}

// Runs one op to its end and checks the answer, the bursts and the data.
void run_checked(Bench& b, const DmaOp& op, const char* what, bool check_bursts = true) {
  const Resolution res = b.ref.check(op);
  b.data_ar.clear();
  b.data_aw.clear();
  const Rsp rsp = b.run_op(op);
  if (res.err != ERR_NONE) {
    EXPECT(rsp.status == RSP_ERROR && rsp.err == res.err, "%s: answer %u err 0x%02x, expected error 0x%02x", what,
           rsp.status, rsp.err, res.err);
    EXPECT(b.data_ar.empty() && b.data_aw.empty(), "%s: bursts issued by an op that failed its checks", what);
    EXPECT(rsp.next == 0, "%s: error answer with next 0x%08x", what, rsp.next);
    return;
  }
  EXPECT(rsp.status == RSP_DONE, "%s: answer %u err 0x%02x, expected done", what, rsp.status, rsp.err);
  EXPECT(rsp.next == 0, "%s: done answer with next 0x%08x", what, rsp.next);
  b.ref.move(op, res.addr, op.start);
  if (check_bursts && op.start == 0) {
    const std::vector<Burst> want = RefDma::bursts(op, res.addr);
    const std::vector<Burst>& got = op.store() ? b.data_aw : b.data_ar;
    EXPECT(got.size() == want.size(), "%s: %zu bursts, expected %zu", what, got.size(), want.size());
    for (size_t i = 0; i < want.size(); ++i) {
      EXPECT(got[i] == want[i], "%s: burst %zu at 0x%llx of %u beats, expected 0x%llx of %u", what, i,
             static_cast<unsigned long long>(got[i].addr), got[i].beats,
             static_cast<unsigned long long>(want[i].addr), want[i].beats);
    }
  }
  compare_destination(b, op, res.addr, what);
}

void randomize_memory(Bench& b) {
  auto& cfg = b.mem.config();
  cfg.ar_ready_pct = static_cast<unsigned>(pick(b.rng, 30, 100));
  cfg.aw_ready_pct = static_cast<unsigned>(pick(b.rng, 30, 100));
  cfg.w_ready_pct = static_cast<unsigned>(pick(b.rng, 30, 100));
  cfg.r_valid_pct = static_cast<unsigned>(pick(b.rng, 30, 100));
  cfg.b_valid_pct = static_cast<unsigned>(pick(b.rng, 30, 100));
  cfg.r_lat_min = static_cast<unsigned>(pick(b.rng, 1, 10));
  cfg.r_lat_max = cfg.r_lat_min + static_cast<unsigned>(pick(b.rng, 0, 60));
  cfg.b_lat_min = static_cast<unsigned>(pick(b.rng, 1, 10));
  cfg.b_lat_max = cfg.b_lat_min + static_cast<unsigned>(pick(b.rng, 0, 80));
  b.spad.read_ready_pct = static_cast<unsigned>(pick(b.rng, 40, 100));
  b.spad.write_ready_pct = static_cast<unsigned>(pick(b.rng, 40, 100));
}

void default_memory(Bench& b) {
  b.mem.config() = tb::AxiMemConfig{};
  b.mem.clear_errors();
  b.mem.clear_delays();
  b.spad.read_ready_pct = 80;
  b.spad.write_ready_pct = 80;
  b.spad.extra_latency = 0;
}

// TESTS

void test_table_program(Bench& b) {
  b.set_rings(kRing0, kRingBytes0, kRing1, kRingBytes1);
  const uint64_t a = 0x1200000000;
  // shape checks
  program_both(b, 1, KIND_SCRATCH, a + 32, 0, 4096);
  program_both(b, 1, KIND_SCRATCH, a, 0, 0);
  program_both(b, 1, KIND_SCRATCH, a, 0, 4000);
  program_both(b, 1, KIND_VERSIONED, a, a + 0x10010, 4096);
  program_both(b, 1, 3, a, a + 0x10000, 4096);
  program_both(b, 1, KIND_SCRATCH, kAddrSpace - 4096, 0, 4096);
  program_both(b, 2, KIND_SCRATCH, kAddrSpace - 4096, 0, 8192);
  program_both(b, 3, KIND_SCRATCH, a, a + 17, 4096);  // base1 of a scratch entry is ignored
  // rings
  program_both(b, 4, KIND_SCRATCH, kRing0 + kRingBytes0 - 64, 0, 128);
  program_both(b, 4, KIND_VERSIONED, 0x100000, kRing1, 64);
  program_both(b, 4, KIND_SCRATCH, kRing0 + kRingBytes0, 0, 64);
  // regions of one entry and of other entries
  program_both(b, 5, KIND_VERSIONED, a + 0x20000, a + 0x20000 + 4032, 4096);
  program_both(b, 5, KIND_VERSIONED, a + 0x20000, a + 0x21000, 4096);
  program_both(b, 6, KIND_SCRATCH, a + 0x21FC0, 0, 64);
  program_both(b, 6, KIND_SCRATCH, a + 0x22000, 0, 64);
  program_both(b, 7, KIND_VERSIONED, a + 0x30000, a + 0x20FC0, 4096);
  program_both(b, 5, KIND_VERSIONED, a + 0x20040, a + 0x21040, 4032);  // may overlap its own old regions
  program_both(b, 5, KIND_INVALID, 0, 0, 0);
  program_both(b, 7, KIND_VERSIONED, a + 0x30000, a + 0x20FC0, 4096);
  program_both(b, 63, KIND_SCRATCH, a, 0, 4096);

  // random commands in a small window, so that most of them overlap
  for (unsigned i = 0; i < 400; ++i) {
    const unsigned index = static_cast<unsigned>(b.rng() % kEntries);
    const unsigned kind = static_cast<unsigned>(b.rng() % 10 == 0 ? 3 : b.rng() % 3);
    const uint64_t base0 = a + pick(b.rng, 0, 4096) * 64 + (b.rng() % 40 == 0 ? 16 : 0);
    const uint64_t base1 = a + pick(b.rng, 0, 4096) * 64;
    const uint32_t size = static_cast<uint32_t>(pick(b.rng, 0, 40) * 64 + (b.rng() % 40 == 0 ? 8 : 0));
    program_both(b, index, kind, base0, base1, size);
  }
  // the rings move while no job is active
  b.set_rings(a + 0x8000, 0x400, a + 0x10000, 0);
  for (unsigned i = 0; i < 100; ++i) {
    const unsigned index = static_cast<unsigned>(b.rng() % kEntries);
    const uint64_t base0 = a + pick(b.rng, 0, 4096) * 64;
    program_both(b, index, KIND_SCRATCH, base0, 0, static_cast<uint32_t>(pick(b.rng, 1, 8) * 64));
  }
}

void test_moves_random(Bench& b) {
  const Layout layout = make_layout(b, 10, 10);
  for (unsigned i = 0; i < 400; ++i) {
    if (i % 40 == 0) randomize_memory(b);
    switch (b.rng() % 12) {
      case 0: b.pin(); break;
      case 1: b.commit(); break;
      case 2: b.discard(); break;
      default: break;
    }
    const unsigned big = b.rng() % 10 == 0;
    const DmaOp op = random_op(b, layout, big ? 40 : 6, big ? 4096 : 700);
    run_checked(b, op, strf("random op %u", i).c_str());
    EXPECT(b.committed() == b.ref.committed_bits() && b.dirty() == b.ref.dirty_bits(),
           "random op %u: committed or dirty bits differ", i);
  }
  b.settle();
  b.compare_spad_all("random moves");
  b.compare_mem_all("random moves");
  b.check_beats("random moves");
}

void test_versions(Bench& b) {
  b.set_rings(kRing0, kRingBytes0, kRing1, kRingBytes1);
  const uint64_t r0 = 0x2200000FC0;  // rows cross 4 KB at once
  const uint64_t r1 = 0x2300000040;
  const uint64_t s0 = 0x2400000000;
  program_both(b, 5, KIND_VERSIONED, r0, r1, 0x2000);
  program_both(b, 9, KIND_SCRATCH, s0, 0, 0x2000);
  b.fill_mem(r0, 0x2000);
  b.fill_mem(r1, 0x2000);
  b.fill_spad(100, 400);

  DmaOp op;
  op.entry = 5;
  op.rows = 4;
  op.row_bytes = 200;
  op.mem_pitch = 208;
  op.spad_pitch = 4;
  op.spad_line = 100;

  // training reads the committed region and writes the shadow
  run_checked(b, op, "training load of version 0");
  op.subop = 1;
  op.spad_line = 200;
  run_checked(b, op, "training store to the shadow");
  EXPECT(b.dirty() == (uint64_t{1} << 5), "store did not mark entry 5 dirty");
  b.compare_mem_range(r0, r0 + 0x2000, "committed region untouched");

  // inference keeps the version pinned before the commit
  b.pin();
  b.commit();
  EXPECT(b.committed() == (uint64_t{1} << 5) && b.dirty() == 0, "commit did not flip entry 5");
  op.subop = 0;
  op.cls = INFER;
  op.spad_line = 300;
  run_checked(b, op, "inference load through the old pin");
  b.pin();
  op.spad_line = 320;
  run_checked(b, op, "inference load through the new pin");
  op.subop = 1;
  run_checked(b, op, "inference store to a versioned entry");

  // discard keeps the committed version
  op.cls = TRAIN;
  op.spad_line = 200;
  run_checked(b, op, "second training store");
  b.discard();
  EXPECT(b.committed() == (uint64_t{1} << 5) && b.dirty() == 0, "discard changed the committed bit");
  op.subop = 0;
  op.spad_line = 340;
  run_checked(b, op, "training load after discard");

  // inference outputs go to scratch entries
  op.cls = INFER;
  op.subop = 1;
  op.entry = 9;
  run_checked(b, op, "inference store to a scratch entry");
  program_both(b, 5, KIND_VERSIONED, r0, r1, 0x2000);
  EXPECT(b.committed() == 0, "programming left a committed bit");
  b.settle();
  b.compare_mem_all("versions");
  b.check_beats("versions");
}

void test_check_errors(Bench& b) {
  const Layout layout = make_layout(b, 2, 2);
  const Region& ver = layout.regions[0];
  const Region& scr = layout.regions[2];
  b.fill_spad(0, 4096);
  DmaOp base;
  base.entry = static_cast<uint8_t>(scr.entry);
  base.rows = 3;
  base.row_bytes = 100;
  base.mem_pitch = 128;
  base.spad_pitch = 2;
  base.spad_line = 1000;
  base.win_base = 1000;
  base.win_limit = 1006;

  std::vector<std::pair<const char*, std::function<void(DmaOp&)>>> cases = {
      {"fits", [](DmaOp&) {}},
      {"subop 2", [](DmaOp& o) { o.subop = 2; }},
      {"rows 0", [](DmaOp& o) { o.rows = 0; }},
      {"row bytes 0", [](DmaOp& o) { o.row_bytes = 0; }},
      {"row bytes 65536", [](DmaOp& o) { o.row_bytes = 65536; }},
      {"offset not 16-aligned", [](DmaOp& o) { o.offset = 8; }},
      {"pitch not 16-aligned", [](DmaOp& o) { o.mem_pitch = 120; }},
      {"store without entry", [](DmaOp& o) { o.subop = 1; o.mflags = 0; o.offset = kAbsBase; }},
      {"entry 64", [](DmaOp& o) { o.entry = 64; }},
      {"start row past rows", [](DmaOp& o) { o.start = 3u << 16; }},
      {"start inside a line", [](DmaOp& o) { o.start = 16; }},
      {"start past the row", [](DmaOp& o) { o.start = 128; }},
      {"start at a line", [](DmaOp& o) { o.start = (1u << 16) | 64; }},
      {"absolute past 2^40", [](DmaOp& o) { o.mflags = 0; o.offset = kAddrSpace - 256; }},
      {"absolute to 2^40", [](DmaOp& o) { o.mflags = 0; o.offset = kAddrSpace - 96; o.rows = 1; o.row_bytes = 96; }},
      {"absolute a byte past 2^40", [](DmaOp& o) { o.mflags = 0; o.offset = kAddrSpace - 96; o.rows = 1; o.row_bytes = 97; }},
      {"line below the window", [](DmaOp& o) { o.win_base = 1001; }},
      {"line past the window", [](DmaOp& o) { o.win_limit = 1005; }},
      {"bad op before window", [](DmaOp& o) { o.win_limit = 1005; o.rows = 0; }},
      {"invalid entry", [](DmaOp& o) { o.entry = 40; }},
      {"window before entry", [](DmaOp& o) { o.entry = 40; o.win_base = 1001; }},
      {"to the entry size", [&](DmaOp& o) { o.offset = scr.size - 96; o.rows = 1; o.row_bytes = 96; }},
      {"a byte past the entry size", [&](DmaOp& o) { o.offset = scr.size - 96; o.rows = 1; o.row_bytes = 97; }},
      {"rows past the entry size", [&](DmaOp& o) { o.offset = scr.size - 352; }},
      {"offset past 2^40", [](DmaOp& o) { o.offset = uint64_t{1} << 41; }},
      {"offset past 2^64 wrap", [](DmaOp& o) { o.offset = ~uint64_t{15}; }},
      {"inference store to versioned", [&](DmaOp& o) { o.cls = INFER; o.subop = 1; o.entry = static_cast<uint8_t>(ver.entry); }},
      {"version write before bounds", [&](DmaOp& o) { o.cls = INFER; o.subop = 1; o.entry = static_cast<uint8_t>(ver.entry); o.offset = ver.size; }},
      {"absolute over region 1", [&](DmaOp& o) { o.mflags = 0; o.offset = ver.base1 + ver.size - 64; }},
      {"absolute over region 0", [&](DmaOp& o) { o.mflags = 0; o.offset = ver.base0 - 256; }},
      {"absolute next to region 1", [&](DmaOp& o) { o.mflags = 0; o.offset = ver.base1 + ver.size; }},
      {"absolute next to region 0", [&](DmaOp& o) { o.mflags = 0; o.offset = ver.base0 - 96; o.rows = 1; o.row_bytes = 96; }},
      {"absolute a byte into region 0", [&](DmaOp& o) { o.mflags = 0; o.offset = ver.base0 - 96; o.rows = 1; o.row_bytes = 97; }},
      {"absolute over scratch", [&](DmaOp& o) { o.mflags = 0; o.offset = scr.base0; }},
  };
  for (auto& c : cases) {
    for (uint8_t cls = 0; cls < 2; ++cls) {
      DmaOp op = base;
      op.cls = cls;
      c.second(op);
      if (op.cls == INFER && op.store() && !op.absolute() && op.entry == ver.entry && cls == TRAIN) continue;
      run_checked(b, op, c.first);
    }
  }
  EXPECT(b.top->rd_err == 0 && b.top->wr_err == 0, "check errors set a response flag");
  b.settle();
  b.compare_spad_all("check errors");
  b.compare_mem_all("check errors");
  b.check_beats("check errors");
}

void test_response_errors(Bench& b) {
  const Layout layout = make_layout(b, 1, 2);
  const Region& scr = layout.regions[1];
  const Region& scr2 = layout.regions[2];
  b.fill_spad(0, 2048);

  // read error in the middle of a load
  DmaOp load;
  load.entry = static_cast<uint8_t>(scr.entry);
  load.rows = 6;
  load.row_bytes = 300;
  load.mem_pitch = 512;
  load.spad_pitch = 5;
  load.spad_line = 100;
  const Resolution res = b.ref.check(load);
  b.mem.add_error(res.addr + 2 * 512 + 64, res.addr + 2 * 512 + 80, true, false);
  Rsp rsp = b.run_op(load);
  EXPECT(rsp.status == RSP_ERROR && rsp.err == ERR_RD_RESP, "read error: answer %u err 0x%02x", rsp.status, rsp.err);
  EXPECT(b.mem.reads_outstanding() == 0, "read error answered with reads outstanding");
  EXPECT(b.top->rd_err == 1 && b.top->wr_err == 0, "read error: flags rd %u wr %u", b.top->rd_err, b.top->wr_err);
  b.sync_spad(RefDma::spad_lines(load));
  b.clear_flags(1);
  EXPECT(b.top->rd_err == 0, "read error flag not cleared");
  b.mem.clear_errors();

  // write error of an inference store, found before the op completes
  DmaOp store = load;
  store.subop = 1;
  store.cls = INFER;
  store.entry = static_cast<uint8_t>(scr2.entry);
  const Resolution wres = b.ref.check(store);
  b.mem.add_error(wres.addr + 5 * 512, wres.addr + 5 * 512 + 16, false, true);
  rsp = b.run_op(store);
  EXPECT(rsp.status == RSP_ERROR && rsp.err == ERR_WR_RESP, "write error: answer %u err 0x%02x", rsp.status, rsp.err);
  b.settle();
  EXPECT(b.top->wr_err == 2 && b.top->rd_err == 0, "write error: flags rd %u wr %u", b.top->rd_err, b.top->wr_err);
  b.sync_mem(wres.addr, wres.addr + 6 * 512);
  b.clear_flags(2);
  b.mem.clear_errors();

  // a late write error of a stopped training store lands on the training
  // flag while an inference load runs, and fails neither op
  store.cls = TRAIN;
  store.entry = static_cast<uint8_t>(scr.entry);
  store.rows = 8;
  store.row_bytes = 256;
  store.mem_pitch = 256;
  store.spad_pitch = 4;
  const Resolution sres = b.ref.check(store);
  b.mem.add_error(sres.addr + 256, sres.addr + 272, false, true);
  b.mem.add_delay(sres.addr, sres.addr + 8 * 256, 0, 3000);
  const Rsp stopped = b.run_op(store, {StopPlan::kAfterBursts, 3});
  EXPECT(stopped.status == RSP_STOPPED, "late error: store answer %u err 0x%02x", stopped.status, stopped.err);
  EXPECT(b.top->wr_pending == 1, "late error: training writes not pending after the stop");
  DmaOp infer = load;
  infer.cls = INFER;
  infer.entry = static_cast<uint8_t>(scr2.entry);
  infer.spad_line = 1500;
  const Resolution ires = b.ref.check(infer);
  b.mem.add_delay(ires.addr, ires.addr + 6 * 512, 4000, 0);
  rsp = b.run_op(infer);
  EXPECT(rsp.status == RSP_DONE, "late error: inference load answer %u err 0x%02x", rsp.status, rsp.err);
  EXPECT(b.top->wr_err == 1, "late error: flags wr %u, expected training only", b.top->wr_err);
  b.ref.move(infer, ires.addr, 0);
  b.compare_spad(RefDma::spad_lines(infer), "inference load beside a late error");
  DmaOp rest = store;
  rest.start = stopped.next;
  rsp = b.run_op(rest);
  EXPECT(rsp.status == RSP_DONE, "late error: resumed store answer %u err 0x%02x", rsp.status, rsp.err);
  b.settle();
  b.sync_mem(sres.addr, sres.addr + 8 * 256);
  b.clear_flags(1);

  // the same, with the resumed store running while the late error lands:
  // the error belongs to the earlier issue, so the resumed op ends done
  b.fill_spad(store.spad_line, 40);
  const Rsp stopped_again = b.run_op(store, {StopPlan::kAfterBursts, 3});
  EXPECT(stopped_again.status == RSP_STOPPED, "late error: second store answer %u", stopped_again.status);
  rest.start = stopped_again.next;
  const uint64_t errors_before_resume = b.mem.error_responses();
  rsp = b.run_op(rest);
  EXPECT(b.mem.error_responses() > errors_before_resume, "late error: no error landed under the resumed op");
  EXPECT(rsp.status == RSP_DONE, "late error: resumed store under a late error answered %u err 0x%02x", rsp.status,
         rsp.err);
  EXPECT(b.top->wr_err == 1, "late error under the resumed op: flags wr %u", b.top->wr_err);
  b.settle();
  b.ref.move(store, sres.addr, 0);
  // the burst that answered with an error was not written by the memory
  for (const Burst& burst : RefDma::bursts(store, sres.addr)) {
    if (burst.addr <= sres.addr + 256 && sres.addr + 256 < burst.addr + 16 * burst.beats) {
      for (uint64_t a = burst.addr; a < burst.addr + 16 * burst.beats; ++a) b.ref.mem.set(a, b.mem.byte(a));
    }
  }
  b.compare_mem_range(sres.addr, sres.addr + 8 * 256, "store around a late error");
  b.mem.clear_delays();
  b.mem.clear_errors();
  b.clear_flags(3);

  // a clear held high never hides an error: the flag is high for one cycle per error
  b.mem.add_error(sres.addr, sres.addr + 8 * 256, false, true);
  b.hold_clear = 1;
  store.start = 0;
  unsigned flag_cycles = 0;
  const uint64_t errors_before = b.mem.error_responses();
  b.issue_op(store);
  bool answered = false;
  const uint64_t limit = b.cycle + 100000;
  while (!answered || !b.mem.idle()) {
    EXPECT(b.cycle < limit, "watchdog: store with errors under clear");
    b.tick();
    flag_cycles += b.top->wr_err & 1;
    if (b.op_answered()) {
      rsp = b.take_rsp();
      answered = true;
    }
  }
  EXPECT(rsp.status == RSP_ERROR && rsp.err == ERR_WR_RESP, "errors under clear: answer %u err 0x%02x", rsp.status,
         rsp.err);
  b.tick(2);
  b.hold_clear = 0;
  const uint64_t errors = b.mem.error_responses() - errors_before;
  EXPECT(errors > 1 && flag_cycles == errors, "errors under clear: flag high for %u cycles, expected %llu",
         flag_cycles, static_cast<unsigned long long>(errors));
  b.mem.clear_errors();
  b.sync_mem(sres.addr, sres.addr + 8 * 256);
  b.check_beats("response errors");
}

// Control requests that meet a stop: a preload or fetch beside a load, a
// status write beside a store.
constexpr uint64_t kCtlArea = 0x0700000F80;
CtlReq last_ctl;

CtlReq control_for(Bench& b, bool store, unsigned serial) {
  CtlReq req;
  req.cls = INFER;
  if (store) {
    req.kind = CTL_STATUS;
    req.addr = kRing0 + 64 * (serial % 64) + 56;
    req.data = static_cast<uint32_t>(b.rng());
  } else if (serial % 3 == 0) {
    req.kind = CTL_DESC;
    req.addr = kRing0 + 64 * (serial % 64);
  } else {
    req.kind = CTL_PRELOAD;
    req.addr = kCtlArea + 64 * (serial % 8);
    req.line = 6000;
    req.lines = static_cast<uint16_t>(4 + serial % 12);
  }
  last_ctl = req;
  return req;
}

void finish_control(Bench& b) {
  b.wait_for([&] { return b.ctl_answered(); }, "control response");
  const CtlRsp rsp = b.take_ctl();
  const CtlReq& req = last_ctl;
  EXPECT(!rsp.error, "control request beside a stop reports an error");
  if (req.kind == CTL_DESC) {
    for (unsigned i = 0; i < 64; ++i) EXPECT(rsp.data[i] == b.ref.mem.get(req.addr + i), "fetch byte %u", i);
  } else if (req.kind == CTL_STATUS) {
    for (unsigned i = 0; i < 4; ++i) b.ref.mem.set(req.addr + i, static_cast<uint8_t>(req.data >> (8 * i)));
    EXPECT(b.mem.read32(req.addr) == req.data, "status write beside a stop");
  } else {
    for (unsigned i = 0; i < req.lines * 64u; ++i) b.ref.spad[size_t{req.line} * 64 + i] = b.ref.mem.get(req.addr + i);
    std::vector<uint32_t> lines;
    for (uint32_t l = 0; l < req.lines; ++l) lines.push_back(req.line + l);
    b.compare_spad(lines, "preload beside a stop");
  }
}

void test_stop_resume(Bench& b) {
  const Layout layout = make_layout(b, 2, 4, 0x4000, 0x2000);
  b.fill_spad(0, 8192);
  b.fill_mem(kRing0, kRingBytes0);
  b.fill_mem(kCtlArea, 0x1000);
  unsigned runs = 0;
  unsigned stops = 0;
  unsigned ctl_serial = 0;
  for (unsigned n = 0; n < 12; ++n) {
    randomize_memory(b);
    if (n >= 8) {
      // fast memory lets an op go quiet as soon as its bursts are answered
      auto& cfg = b.mem.config();
      cfg.ar_ready_pct = cfg.aw_ready_pct = cfg.w_ready_pct = cfg.r_valid_pct = cfg.b_valid_pct = 100;
      cfg.r_lat_min = cfg.r_lat_max = 1;
      cfg.b_lat_min = cfg.b_lat_max = 1;
    }
    const Region& region = layout.regions[2 + n % 4];
    DmaOp op;
    op.entry = static_cast<uint8_t>(region.entry);
    op.subop = n % 2;
    op.rows = static_cast<uint16_t>(pick(b.rng, 2, 5));
    op.row_bytes = n < 4 ? static_cast<uint32_t>(pick(b.rng, 40, 75) * 16) : static_cast<uint32_t>(pick(b.rng, 500, 1300));
    op.mem_pitch = (op.row_bytes + 15) / 16 * 16 + static_cast<uint32_t>(pick(b.rng, 0, 20) * 16);
    const uint64_t foot = uint64_t{op.rows - 1u} * op.mem_pitch + op.row_bytes;
    op.offset = (pick(b.rng, 0, (region.size - foot) / 16) * 16);
    op.spad_pitch = static_cast<uint16_t>(op.lines_per_row() + pick(b.rng, 0, 2));
    op.spad_line = 200;
    const Resolution res = b.ref.check(op);
    EXPECT(res.err == ERR_NONE, "stop op %u fails its checks", n);

    // start state and the result of one unstopped run
    const std::vector<uint32_t> lines = RefDma::spad_lines(op);
    const auto ranges = RefDma::mem_ranges(op, res.addr);
    const uint64_t lo = ranges.front().first;
    const uint64_t hi = ranges.back().second;
    const std::vector<uint8_t> spad0(b.spad.bytes.begin() + 200 * 64, b.spad.bytes.begin() + 200 * 64 + 64 * 64 * 5);
    std::vector<uint8_t> mem0(hi - lo);
    b.mem.read(lo, mem0.data(), mem0.size());
    RefDma want = b.ref;
    want.move(op, res.addr, 0);
    const size_t bursts = RefDma::bursts(op, res.addr).size();

    for (size_t k = 0; k <= bursts; ++k) {
      // restore
      std::copy(spad0.begin(), spad0.end(), b.spad.bytes.begin() + 200 * 64);
      std::copy(spad0.begin(), spad0.end(), b.ref.spad.begin() + 200 * 64);
      b.mem.write(lo, mem0.data(), mem0.size());
      for (uint64_t a = lo; a < hi; ++a) b.ref.mem.set(a, mem0[a - lo]);

      DmaOp part = op;
      StopPlan plan{StopPlan::kAfterBursts, static_cast<unsigned>(k)};
      for (unsigned segment = 0;; ++segment) {
        EXPECT(segment < 200, "op %u stop %zu: no progress", n, k);
        const Resolution again = b.ref.check(part);
        EXPECT(again.err == ERR_NONE && again.addr == res.addr, "op %u: resumed op fails its checks", n);
        // Half the stops meet a control request, whose bursts go first and
        // can leave the op quiet while its next burst waits.
        b.issue_op(part, plan);
        bool with_ctl = false;
        if (segment == 0 && b.rng() % 2 == 0) {
          b.wait_for([&] { return b.data_bursts_since_op >= k || b.op_answered(); }, "stop point");
          with_ctl = true;
          b.raise_stop();
          b.issue_ctl(control_for(b, op.store(), ctl_serial++));
        }
        b.wait_for([&] { return b.op_answered(); }, "op response");
        const Rsp rsp = b.take_rsp();
        if (with_ctl) finish_control(b);
        ++runs;
        if (rsp.status == RSP_DONE) break;
        EXPECT(rsp.status == RSP_STOPPED, "op %u stop %zu: answer %u err 0x%02x", n, k, rsp.status, rsp.err);
        ++stops;
        const uint32_t row = rsp.next >> 16;
        const uint32_t off = rsp.next & 0xFFFF;
        EXPECT(row < op.rows && off < op.row_bytes && off % 64 == 0 && rsp.next >= part.start,
               "op %u stop %zu: next 0x%08x after start 0x%08x", n, k, rsp.next, part.start);

        // finished units are complete, unfinished ones untouched
        if (op.store()) b.settle();
        for (uint32_t r = 0; r < op.rows; ++r) {
          for (uint32_t byte = 0; byte < op.row_bytes; ++byte) {
            const bool done = r < row || (r == row && byte < off);
            if (op.store()) {
              const uint64_t a = res.addr + uint64_t{r} * op.mem_pitch + byte;
              const uint8_t expect = done ? want.mem.get(a) : mem0[a - lo];
              EXPECT(b.mem.byte(a) == expect, "op %u stop %zu next 0x%08x: memory row %u byte %u is %02x, expected %02x",
                     n, k, rsp.next, r, byte, b.mem.byte(a), expect);
            } else {
              const size_t at = (size_t{op.spad_line} + size_t{r} * op.spad_pitch) * 64 + byte;
              const uint8_t expect = done ? want.spad[at] : spad0[at - 200 * 64];
              EXPECT(b.spad.bytes[at] == expect, "op %u stop %zu next 0x%08x: spad row %u byte %u is %02x, expected %02x",
                     n, k, rsp.next, r, byte, b.spad.bytes[at], expect);
            }
          }
        }

        // another class runs between the stop and the resume
        if (b.rng() % 2 == 0) {
          DmaOp other;
          other.cls = INFER;
          other.entry = static_cast<uint8_t>(layout.regions[2 + (n + 1) % 4].entry);
          other.rows = 2;
          other.row_bytes = static_cast<uint32_t>(pick(b.rng, 1, 400));
          other.mem_pitch = 512;
          other.spad_pitch = 8;
          other.spad_line = 3000;
          run_checked(b, other, "op between stop and resume");
        }
        part.start = rsp.next;
        plan = b.rng() % 3 == 0 ? StopPlan{} : StopPlan{StopPlan::kAfterBursts, static_cast<unsigned>(pick(b.rng, 0, 6))};
      }
      if (op.store()) b.settle();
      b.ref.move(op, res.addr, 0);
      if (op.store()) {
        b.compare_mem_range(lo, hi, "stopped and resumed store");
      } else {
        b.compare_spad(lines, "stopped and resumed load");
      }
    }
  }
  std::printf("  stop and resume: %u runs, %u stops\n", runs, stops);
  b.settle();
  b.check_beats("stop and resume");
}

// A stop that finds the op mid-line after a 4 KB split, while control
// bursts hold the AR channel and the op's own reads have all returned.
void test_stop_midline(Bench& b) {
  const Layout layout = make_layout(b, 0, 1, 0x8000, 0x8000);
  const Region& region = layout.regions[0];
  b.fill_mem(kCtlArea, 0x1000);
  b.fill_spad(0, 1024);
  auto& cfg = b.mem.config();
  cfg.ar_ready_pct = cfg.r_valid_pct = 100;
  cfg.r_lat_min = cfg.r_lat_max = 1;
  for (unsigned mis = 16; mis < 64; mis += 16) {
    DmaOp op;
    op.entry = static_cast<uint8_t>(region.entry);
    op.rows = 3;
    op.row_bytes = 300;
    op.mem_pitch = 4096;
    op.spad_pitch = 5;
    op.spad_line = 100;
    op.offset = (2 * kPage - mis - region.base0 % kPage) % kPage;
    const Resolution res = b.ref.check(op);
    EXPECT(res.err == ERR_NONE && (res.addr + mis) % kPage == 0, "mid-line op placed wrong");

    b.mem.set_frozen(true);
    b.issue_op(op);
    b.wait_for([&] { return b.top->m_axi_arvalid != 0; }, "first read presented");
    CtlReq preload{CTL_PRELOAD, INFER, kCtlArea, 600, 40, 0};
    b.issue_ctl(preload);
    last_ctl = preload;
    b.raise_stop();
    b.tick(3);
    b.mem.set_frozen(false);
    b.wait_for([&] { return b.op_answered(); }, "mid-line stop");
    const Rsp rsp = b.take_rsp();
    finish_control(b);
    EXPECT(rsp.status == RSP_STOPPED && rsp.next == 64, "mid-line %u: answer %u next 0x%08x, expected stop at 64",
           mis, rsp.status, rsp.next);
    DmaOp rest = op;
    rest.start = rsp.next;
    const Rsp done = b.run_op(rest);
    EXPECT(done.status == RSP_DONE, "resume after a mid-line stop answered %u", done.status);
    b.ref.move(op, res.addr, 0);
    b.compare_spad(RefDma::spad_lines(op), "mid-line stop and resume");
  }

  // An inference op taken behind a stopped training op while the training
  // stop is still high must run to its end.
  DmaOp first;
  first.entry = static_cast<uint8_t>(region.entry);
  first.rows = 16;
  first.row_bytes = 512;
  first.mem_pitch = 512;
  first.spad_pitch = 8;
  first.spad_line = 300;
  DmaOp second = first;
  second.cls = INFER;
  second.rows = 4;
  second.spad_line = 500;
  const Resolution first_res = b.ref.check(first);
  const Resolution second_res = b.ref.check(second);
  b.issue_op(first, {StopPlan::kAfterBursts, 4});
  b.wait_for([&] { return b.stop_up(); }, "stop raised");
  b.issue_op_behind(second);
  b.wait_for([&] { return b.op_answered(); }, "stopped op answer");
  const Rsp stopped = b.take_rsp();
  EXPECT(stopped.status == RSP_STOPPED, "op ahead of the hand-off answered %u", stopped.status);
  b.wait_for([&] { return b.op_answered(); }, "op taken behind the stopped op");
  const Rsp handed = b.take_rsp();
  EXPECT(handed.status == RSP_DONE, "op taken behind the stopped op answered %u next 0x%08x", handed.status,
         handed.next);
  b.ref.move(second, second_res.addr, 0);
  b.compare_spad(RefDma::spad_lines(second), "op taken behind the stopped op");
  first.start = stopped.next;
  EXPECT(b.run_op(first).status == RSP_DONE, "resume after the hand-off");
  b.ref.move(first, first_res.addr, 0);
  b.compare_spad(RefDma::spad_lines(first), "resume after the hand-off");
  b.settle();
  b.check_beats("mid-line stop");
}

void test_control(Bench& b) {
  b.set_rings(kRing0, kRingBytes0, kRing1, kRingBytes1);
  b.fill_mem(kRing0, kRingBytes0);
  b.fill_mem(kRing1, kRingBytes1);
  b.fill_mem(0x0700000F00, 0x3000);
  b.fill_spad(0, 1024);

  // descriptor fetch
  for (unsigned slot = 0; slot < 8; ++slot) {
    CtlReq req;
    req.kind = CTL_DESC;
    req.cls = slot % 2;
    req.addr = (slot % 2 ? kRing1 : kRing0) + slot * 64;
    const CtlRsp rsp = b.run_ctl(req);
    EXPECT(!rsp.error, "descriptor fetch %u reports an error", slot);
    for (unsigned i = 0; i < 64; ++i) {
      EXPECT(rsp.data[i] == b.ref.mem.get(req.addr + i), "descriptor fetch %u byte %u", slot, i);
    }
  }
  b.mem.add_error(kRing0 + 128, kRing0 + 144, true, false);
  CtlReq fetch{CTL_DESC, INFER, kRing0 + 128, 0, 0, 0};
  EXPECT(b.run_ctl(fetch).error, "descriptor fetch error not reported");
  EXPECT(b.top->rd_err == 2, "descriptor fetch error flag %u", b.top->rd_err);
  b.clear_flags(3);
  b.mem.clear_errors();

  // status write of one word in each lane
  for (unsigned lane = 0; lane < 8; ++lane) {
    CtlReq req;
    req.kind = CTL_STATUS;
    req.cls = lane % 2;
    req.addr = kRing0 + 56 + 64 * lane + (lane >= 4 ? 4 : 0);
    req.data = static_cast<uint32_t>(b.rng());
    const CtlRsp rsp = b.run_ctl(req);
    EXPECT(!rsp.error, "status write %u reports an error", lane);
    EXPECT(b.mem.read32(req.addr) == req.data, "status write %u not in memory at its answer", lane);
    for (unsigned i = 0; i < 4; ++i) b.ref.mem.set(req.addr + i, static_cast<uint8_t>(req.data >> (8 * i)));
  }
  b.compare_mem_range(kRing0, kRing0 + kRingBytes0, "status writes");
  b.mem.add_error(kRing1, kRing1 + 64, false, true);
  CtlReq status{CTL_STATUS, INFER, kRing1 + 56, 0, 0, 0x12345678};
  EXPECT(b.run_ctl(status).error, "status write error not reported");
  EXPECT(b.top->wr_err == 2, "status write error flag %u", b.top->wr_err);
  b.clear_flags(3);
  b.mem.clear_errors();

  // preload, across 4 KB boundaries
  const unsigned counts[] = {0, 1, 3, 4, 5, 70};
  uint32_t line = 10;
  for (unsigned count : counts) {
    CtlReq req;
    req.kind = CTL_PRELOAD;
    req.cls = TRAIN;
    req.addr = 0x0700000F00 + 64 * (count % 3);
    req.line = line;
    req.lines = static_cast<uint16_t>(count);
    const CtlRsp rsp = b.run_ctl(req);
    EXPECT(!rsp.error, "preload of %u lines reports an error", count);
    for (unsigned i = 0; i < count * 64; ++i) b.ref.spad[size_t{line} * 64 + i] = b.ref.mem.get(req.addr + i);
    line += count + 1;
  }
  b.compare_spad_all("preload");
  b.mem.add_error(0x0700001000, 0x0700001040, true, false);
  CtlReq bad{CTL_PRELOAD, INFER, 0x0700000F00, 500, 8, 0};
  EXPECT(b.run_ctl(bad).error, "preload error not reported");
  EXPECT(b.top->rd_err == 2, "preload error flag %u", b.top->rd_err);
  b.sync_spad({500, 501, 502, 503, 504, 505, 506, 507});
  b.mem.clear_errors();
  b.settle();
  b.check_beats("control");
}

void test_overtake(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x10000, 0x4000);
  b.fill_mem(kRing0, kRingBytes0);
  b.fill_mem(0x0700000000, 0x1000);
  b.fill_spad(0, 4096);
  auto& cfg = b.mem.config();

  // A descriptor fetch behind 16 open data reads goes next.
  cfg = tb::AxiMemConfig{};
  cfg.ar_ready_pct = 100;
  cfg.r_lat_min = 300;
  cfg.r_lat_max = 300;
  DmaOp load;
  load.entry = static_cast<uint8_t>(layout.regions[0].entry);
  load.rows = 48;
  load.row_bytes = 256;
  load.mem_pitch = 256;
  load.spad_pitch = 4;
  load.spad_line = 1000;
  const Resolution res = b.ref.check(load);
  b.data_ar.clear();
  b.issue_op(load);
  b.wait_for([&] { return b.mem.reads_outstanding() == 16; }, "16 reads open");
  b.tick(5);
  const uint64_t fetch_start = b.cycle;
  b.max_queued_at_ctl = 0;
  CtlReq fetch{CTL_DESC, INFER, kRing0 + 192, 0, 0, 0};
  const CtlRsp rsp = b.run_ctl(fetch);
  const uint64_t fetch_cycles = b.cycle - fetch_start;
  EXPECT(!rsp.error, "overtaking fetch reports an error");
  for (unsigned i = 0; i < 64; ++i) EXPECT(rsp.data[i] == b.ref.mem.get(kRing0 + 192 + i), "overtaking fetch byte %u", i);
  EXPECT(b.data_ar_after_ctl <= 1, "%u data reads were issued ahead of the fetch", b.data_ar_after_ctl);
  EXPECT(b.max_queued_at_ctl * 16 <= 4096, "%llu bytes of data reads queued ahead of the fetch",
         static_cast<unsigned long long>(b.max_queued_at_ctl * 16));
  b.wait_for([&] { return b.op_answered(); }, "load behind the fetch");
  Rsp done = b.take_rsp();
  EXPECT(done.status == RSP_DONE, "load behind the fetch answered %u", done.status);
  b.ref.move(load, res.addr, 0);
  b.compare_spad(RefDma::spad_lines(load), "load behind the fetch");
  std::printf("  descriptor fetch behind 16 open reads: %llu cycles, %llu data bytes ahead of it\n",
              static_cast<unsigned long long>(fetch_cycles),
              static_cast<unsigned long long>(b.max_queued_at_ctl * 16));

  // A status write goes ahead of data writes waiting for response slots.
  cfg = tb::AxiMemConfig{};
  cfg.aw_ready_pct = 100;
  cfg.b_lat_min = 200;
  cfg.b_lat_max = 200;
  DmaOp store = load;
  store.subop = 1;
  store.entry = static_cast<uint8_t>(layout.regions[1].entry);
  const Resolution sres = b.ref.check(store);
  b.issue_op(store);
  b.wait_for([&] { return b.mem.writes_outstanding() == 16; }, "16 writes open");
  b.tick(5);
  CtlReq status{CTL_STATUS, INFER, kRing0 + 56, 0, 0, 0xCAFEF00D};
  const CtlRsp srsp = b.run_ctl(status);
  EXPECT(!srsp.error && b.mem.read32(kRing0 + 56) == 0xCAFEF00D, "overtaking status write");
  for (unsigned i = 0; i < 4; ++i) b.ref.mem.set(kRing0 + 56 + i, static_cast<uint8_t>(0xCAFEF00Du >> (8 * i)));
  EXPECT(b.data_aw_after_ctl <= 1, "%u data writes were issued ahead of the status write", b.data_aw_after_ctl);
  b.wait_for([&] { return b.op_answered(); }, "store behind the status write");
  done = b.take_rsp();
  EXPECT(done.status == RSP_DONE, "store behind the status write answered %u", done.status);
  b.ref.move(store, sres.addr, 0);

  // A preload shares the scratchpad write port with a running load.
  b.mem.config() = tb::AxiMemConfig{};
  load.spad_line = 2000;
  const Resolution lres = b.ref.check(load);
  b.issue_op(load);
  b.tick(30);
  CtlReq preload{CTL_PRELOAD, INFER, 0x0700000000, 3500, 40, 0};
  EXPECT(!b.run_ctl(preload).error, "preload beside a load reports an error");
  for (unsigned i = 0; i < 40 * 64; ++i) b.ref.spad[3500 * 64 + i] = b.ref.mem.get(0x0700000000 + i);
  b.wait_for([&] { return b.op_answered(); }, "load beside the preload");
  EXPECT(b.take_rsp().status == RSP_DONE, "load beside the preload");
  b.ref.move(load, lres.addr, 0);
  b.settle();
  b.compare_spad_all("overtaking");
  b.compare_mem_all("overtaking");
  b.check_beats("overtaking");
}

// With a memory that is always ready, 16 open bursts cover the latency, so
// a long move runs at one beat a cycle less the op's own start and drain.
void test_throughput(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x10000, 0x10000);
  b.fill_spad(0, 4096);
  auto& cfg = b.mem.config();
  cfg.ar_ready_pct = cfg.aw_ready_pct = cfg.w_ready_pct = cfg.r_valid_pct = cfg.b_valid_pct = 100;
  cfg.r_lat_min = cfg.r_lat_max = 40;
  cfg.b_lat_min = cfg.b_lat_max = 40;
  b.spad.read_ready_pct = 100;
  b.spad.write_ready_pct = 100;
  struct Shape {
    const char* name;
    uint16_t rows;
    uint32_t row_bytes;
    double target;  // beats a cycle, 0 where none is set
  };
  // start latency through an entry and through the absolute-read scan
  DmaOp probe;
  probe.entry = static_cast<uint8_t>(layout.regions[0].entry);
  probe.rows = 1;
  probe.row_bytes = 64;
  probe.spad_line = 100;
  run_checked(b, probe, "latency probe");
  const uint64_t entry_latency = b.first_ar_latency;
  probe.mflags = 0;
  probe.offset = kAbsBase;
  run_checked(b, probe, "absolute latency probe");
  std::printf("  accept to first AR: %llu cycles through an entry, %llu for an absolute read\n",
              static_cast<unsigned long long>(entry_latency),
              static_cast<unsigned long long>(b.first_ar_latency));
  program_both(b, 40, KIND_SCRATCH, 0x6600000000, 0, 4096);
  std::printf("  table programming: %llu cycles from request to done\n",
              static_cast<unsigned long long>(b.last_prog_cycles));

  const Shape shapes[] = {{"64 KB in 1 KB rows", 64, 1024, 0.9}, {"16-byte rows", 256, 16, 0.0},
                          {"100-byte rows", 128, 100, 0.0}};
  for (const Shape& shape : shapes) {
    for (uint8_t subop = 0; subop < 2; ++subop) {
      DmaOp op;
      op.subop = subop;
      op.entry = static_cast<uint8_t>(layout.regions[subop].entry);
      op.rows = shape.rows;
      op.row_bytes = shape.row_bytes;
      op.mem_pitch = (shape.row_bytes + 15) / 16 * 16;
      op.spad_pitch = static_cast<uint16_t>(op.lines_per_row());
      op.spad_line = 200;
      const uint64_t start = b.cycle;
      const uint64_t beats_before = b.data_beats();
      run_checked(b, op, shape.name);
      const double rate = double(b.data_beats() - beats_before) / double(b.cycle - start);
      std::printf("  %s %s: %.3f beats a cycle\n", subop ? "store" : "load", shape.name, rate);
      EXPECT(shape.target == 0.0 || rate >= shape.target, "%s %s: %.3f beats a cycle, target %.2f",
             subop ? "store" : "load", shape.name, rate, shape.target);
    }
  }
  b.settle();
  b.check_beats("throughput");
}

void test_reset_traffic(Bench& b) {
  const Layout layout = make_layout(b, 1, 2, 0x10000, 0x4000);
  b.fill_spad(0, 4096);
  b.mem.config() = tb::AxiMemConfig{};

  // a stopped store leaves 16 writes open and a load opens 16 reads
  DmaOp store;
  store.subop = 1;
  store.entry = static_cast<uint8_t>(layout.regions[1].entry);
  store.rows = 40;
  store.row_bytes = 256;
  store.mem_pitch = 256;
  store.spad_pitch = 4;
  store.spad_line = 100;
  const Resolution sres = b.ref.check(store);
  b.mem.add_delay(sres.addr, sres.addr + 40 * 256, 0, 100000);
  b.issue_op(store);
  b.wait_for([&] { return b.mem.writes_outstanding() == 16; }, "16 writes open");
  b.raise_stop();
  b.wait_for([&] { return b.op_answered(); }, "stopped store");
  EXPECT(b.take_rsp().status == RSP_STOPPED, "store before reset not stopped");

  DmaOp load = store;
  load.subop = 0;
  load.cls = INFER;
  load.entry = static_cast<uint8_t>(layout.regions[2].entry);
  load.spad_line = 1000;
  const Resolution lres = b.ref.check(load);
  b.mem.add_delay(lres.addr, lres.addr + 40 * 256, 100000, 0);
  b.issue_op(load);
  b.wait_for([&] { return b.mem.reads_outstanding() == 16 || b.op_answered(); }, "16 reads open");
  if (b.op_answered()) {
    const Rsp early = b.take_rsp();
    EXPECT(false, "load before reset answered %u err 0x%02x", early.status, early.err);
  }
  CtlReq fetch{CTL_DESC, TRAIN, kRing0, 0, 0, 0};
  b.issue_ctl(fetch);
  b.tick(10);
  EXPECT(b.mem.writes_outstanding() == 16 && b.mem.reads_outstanding() == 16, "bursts not open at reset");
  EXPECT(b.top->wr_pending == 1, "training writes not pending before reset");

  // reset with everything open; the memory side resets with the block
  b.reset(3);
  b.mem.clear_delays();
  b.sync_mem(sres.addr, sres.addr + 40 * 256);
  b.sync_spad(RefDma::spad_lines(load));

  // the table is empty after reset, and an op in the first cycle is served
  DmaOp first = load;
  first.cls = TRAIN;
  first.rows = 3;
  Rsp rsp = b.run_op(first);
  EXPECT(rsp.status == RSP_ERROR && rsp.err == ERR_ENTRY, "op after reset: answer %u err 0x%02x", rsp.status, rsp.err);
  EXPECT(b.top->wr_pending == 0 && b.top->wr_err == 0 && b.top->rd_err == 0, "class state survived reset");
  const Region& r = layout.regions[2];
  program_both(b, r.entry, r.kind, r.base0, r.base1, r.size);
  run_checked(b, first, "op after reset");
  const CtlRsp crsp = b.run_ctl(fetch);
  EXPECT(!crsp.error, "fetch after reset");
  for (unsigned i = 0; i < 64; ++i) EXPECT(crsp.data[i] == b.ref.mem.get(kRing0 + i), "fetch after reset byte %u", i);

  // a move right after reset ends is served normally
  b.set_reset(true);
  b.tick(2);
  b.reset(1);
  program_both(b, r.entry, r.kind, r.base0, r.base1, r.size);
  run_checked(b, first, "op right after a second reset");
  b.settle();
  b.compare_spad_all("reset");
  b.compare_mem_all("reset");
}

// STREAMING
// A memory that never stalls and answers every burst a fixed number of
// cycles after its address (reads) or its last W beat (writes).
void fast_memory(Bench& b, unsigned latency) {
  auto& cfg = b.mem.config();
  cfg.ar_ready_pct = cfg.aw_ready_pct = cfg.w_ready_pct = cfg.r_valid_pct = cfg.b_valid_pct = 100;
  cfg.r_lat_min = cfg.r_lat_max = latency;
  cfg.b_lat_min = cfg.b_lat_max = latency;
  b.spad.read_ready_pct = 100;
  b.spad.write_ready_pct = 100;
}

// Cycles that an ideal manager with 16 bursts in flight needs for these
// bursts: one burst a cycle on AR or AW, one beat a cycle on R or W, and a
// burst's slot free again only after its last R beat or its B response.
uint64_t ideal_cycles(const std::vector<Burst>& bursts, unsigned latency, bool store) {
  std::vector<uint64_t> done(bursts.size());
  uint64_t issue = 0;
  uint64_t data_end = 0;
  for (size_t i = 0; i < bursts.size(); ++i) {
    if (i > 0) issue = std::max(issue + 1, i >= 16 ? done[i - 16] : 0);
    if (store) {
      data_end = std::max(data_end, issue) + bursts[i].beats;
      done[i] = std::max(data_end + latency, i > 0 ? done[i - 1] : 0);
    } else {
      data_end = std::max(data_end, issue + latency) + bursts[i].beats;
      done[i] = data_end;
    }
  }
  return bursts.empty() ? 0 : done.back();
}

// A 2-D move of about 24 KB whose rows start 16 bytes further into a line
// each time, so rows cross 4 KB inside a line at every alignment.
DmaOp streamed_op(const Region& region, uint8_t subop, uint32_t row_bytes) {
  DmaOp op;
  op.subop = subop;
  op.entry = static_cast<uint8_t>(region.entry);
  op.row_bytes = row_bytes;
  op.rows = static_cast<uint16_t>(std::clamp<uint32_t>(24576 / row_bytes, 4, 2048));
  op.mem_pitch = (row_bytes + 15) / 16 * 16 + 16;
  op.spad_pitch = static_cast<uint16_t>(op.lines_per_row());
  op.spad_line = 100;
  return op;
}

// Back-to-back rows of odd byte counts and 4 KB splits under full
// pipelining, at two memory latencies and with a scratchpad slower than the
// design's own. Each move must keep 16 bursts open and finish within 10% of
// the ideal manager, plus the op setup.
void test_streaming(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  b.fill_spad(0, 8192);
  struct Pass {
    unsigned latency;
    unsigned spad_extra;
  };
  const Pass passes[] = {{50, 0}, {200, 0}, {50, 8}};
  const uint32_t row_sizes[] = {17, 100, 255, 1000, 4100};
  for (const Pass& pass : passes) {
    fast_memory(b, pass.latency);
    b.spad.extra_latency = pass.spad_extra;
    for (const uint32_t row_bytes : row_sizes) {
      for (uint8_t subop = 0; subop < 2; ++subop) {
        const DmaOp op = streamed_op(layout.regions[subop], subop, row_bytes);
        const Resolution res = b.ref.check(op);
        const std::vector<Burst> bursts = RefDma::bursts(op, res.addr);
        char name[96];
        std::snprintf(name, sizeof name, "%s of %u rows of %u bytes, latency %u, scratchpad +%u", subop ? "store" : "load",
                      op.rows, row_bytes, pass.latency, pass.spad_extra);
        b.peak_reads = 0;
        b.peak_writes = 0;
        const uint64_t start = b.cycle;
        run_checked(b, op, name);
        const uint64_t cycles = b.cycle - start;
        const uint64_t ideal = ideal_cycles(bursts, pass.latency, op.store());
        uint64_t beats = 0;
        for (const Burst& burst : bursts) beats += burst.beats;
        std::printf("  %s: %.3f beats a cycle, ideal %.3f\n", name, double(beats) / double(cycles),
                    double(beats) / double(ideal));
        EXPECT(cycles <= ideal + ideal / 10 + 40, "%s: %llu cycles, ideal %llu", name,
               static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(ideal));
        EXPECT((op.store() ? b.peak_writes : b.peak_reads) == 16, "%s: at most %u bursts open", name,
               op.store() ? b.peak_writes : b.peak_reads);
        if (op.store()) b.settle();
      }
    }
  }
  b.spad.extra_latency = 0;
  b.settle();
  b.check_beats("streaming");
}

// Bytes before `next` hold the result of a whole run and bytes after it
// their start state. spad0 starts at line 0 and mem0 at lo.
void check_stopped(Bench& b, const DmaOp& op, uint64_t addr, uint32_t next, const RefDma& want,
                   const std::vector<uint8_t>& mem0, uint64_t lo, const std::vector<uint8_t>& spad0) {
  const uint32_t row = next >> 16;
  const uint32_t off = next & 0xFFFF;
  for (uint32_t r = 0; r < op.rows; ++r) {
    for (uint32_t byte = 0; byte < op.row_bytes; ++byte) {
      const bool done = r < row || (r == row && byte < off);
      if (op.store()) {
        const uint64_t a = addr + uint64_t{r} * op.mem_pitch + byte;
        const uint8_t expect = done ? want.mem.get(a) : mem0[a - lo];
        EXPECT(b.mem.byte(a) == expect, "%u-byte rows next 0x%08x: memory row %u byte %u is %02x, expected %02x",
               op.row_bytes, next, r, byte, b.mem.byte(a), expect);
      } else {
        const size_t at = (size_t{op.spad_line} + size_t{r} * op.spad_pitch) * 64 + byte;
        const uint8_t expect = done ? want.spad[at] : spad0[at];
        EXPECT(b.spad.bytes[at] == expect, "%u-byte rows next 0x%08x: spad row %u byte %u is %02x, expected %02x",
               op.row_bytes, next, r, byte, b.spad.bytes[at], expect);
      }
    }
  }
}

// A stop while 16 bursts of a streamed 2-D move are open. A load answers
// only when every open burst has returned, a store when every W beat has
// been sent. Units before `next` are complete, those after it untouched, and
// a run from `next` completes the move.
void test_streamed_stop(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  fast_memory(b, 200);
  const uint32_t row_sizes[] = {100, 1000, 4100};
  for (const uint32_t row_bytes : row_sizes) {
    for (uint8_t subop = 0; subop < 2; ++subop) {
      b.fill_spad(0, 4096);
      const DmaOp op = streamed_op(layout.regions[subop], subop, row_bytes);
      const Resolution res = b.ref.check(op);
      const auto ranges = RefDma::mem_ranges(op, res.addr);
      const uint64_t lo = ranges.front().first;
      const uint64_t hi = ranges.back().second;
      const std::vector<uint8_t> spad0(b.spad.bytes.begin(), b.spad.bytes.begin() + 4096 * 64);
      std::vector<uint8_t> mem0(hi - lo);
      b.mem.read(lo, mem0.data(), mem0.size());
      RefDma want = b.ref;
      want.move(op, res.addr, 0);

      b.issue_op(op);
      b.wait_for([&] { return (op.store() ? b.mem.writes_outstanding() : b.mem.reads_outstanding()) == 16; },
                 "16 bursts open");
      b.wait_for([&] { return b.data_bursts_since_op >= 40 || b.op_answered(); }, "40 bursts issued");
      b.raise_stop();
      b.wait_for([&] { return b.op_answered(); }, "stopped op");
      const Rsp rsp = b.take_rsp();
      EXPECT(rsp.status == RSP_STOPPED, "%u-byte rows, subop %u: answer %u err 0x%02x", row_bytes, subop, rsp.status,
             rsp.err);
      if (!op.store()) EXPECT(b.mem.reads_outstanding() == 0, "load answered with reads open");
      const uint32_t row = rsp.next >> 16;
      const uint32_t off = rsp.next & 0xFFFF;
      EXPECT(row < op.rows && off < op.row_bytes && off % 64 == 0, "%u-byte rows: next 0x%08x", row_bytes, rsp.next);
      if (op.store()) b.settle();
      check_stopped(b, op, res.addr, rsp.next, want, mem0, lo, spad0);

      DmaOp rest = op;
      rest.start = rsp.next;
      const Rsp end = b.run_op(rest);
      EXPECT(end.status == RSP_DONE, "%u-byte rows: resumed run answers %u", row_bytes, end.status);
      if (op.store()) b.settle();
      b.ref.move(op, res.addr, 0);
      if (op.store()) {
        b.compare_mem_range(lo, hi, "stopped and resumed streamed store");
      } else {
        b.compare_spad(RefDma::spad_lines(op), "stopped and resumed streamed load");
      }
    }
  }
  b.settle();
  b.check_beats("streamed stop");
}

// A stop while store bursts wait for an AW slot behind 16 open writes whose
// B responses are slow. The op stops at the first unsent burst that starts
// on a line. With rows on a page that is the 17th, and the answer needs no B
// response. With rows 16 bytes into a page the 16th burst ends inside a line
// at the 4 KB boundary, so the queued 17th is sent whole once a B response
// frees a slot, and the op stops at the 18th. A store after the stopped one
// must not take the scratchpad lines read for the dropped bursts.
void test_stop_queued(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  const Region& region = layout.regions[0];
  fast_memory(b, 10);
  b.mem.config().b_lat_min = b.mem.config().b_lat_max = 400;
  for (const unsigned skew : {0u, 16u}) {
    b.fill_spad(0, 4096);
    DmaOp op;
    op.subop = 1;
    op.entry = static_cast<uint8_t>(region.entry);
    op.rows = 2;
    op.row_bytes = 8192;
    op.mem_pitch = 8192;
    op.spad_pitch = 128;
    op.spad_line = 100;
    op.offset = (2 * kPage + skew - region.base0 % kPage) % kPage;
    const Resolution res = b.ref.check(op);
    EXPECT(res.err == ERR_NONE && res.addr % kPage == skew, "queued stop op placed wrong");
    const uint64_t lo = res.addr;
    const uint64_t hi = res.addr + op.mem_pitch + op.row_bytes;
    const std::vector<uint8_t> spad0(b.spad.bytes.begin(), b.spad.bytes.begin() + 4096 * 64);
    std::vector<uint8_t> mem0(hi - lo);
    b.mem.read(lo, mem0.data(), mem0.size());
    RefDma want = b.ref;
    want.move(op, res.addr, 0);

    b.data_aw.clear();
    b.issue_op(op);
    // the W beats of the open bursts are all sent before the first B
    b.wait_for([&] { return b.mem.writes_outstanding() == 16; }, "16 writes open");
    b.tick(300);
    EXPECT(b.mem.writes_outstanding() == 16, "a B response came back before the stop");
    const uint64_t stop_cycle = b.cycle;
    b.raise_stop();
    b.wait_for([&] { return b.op_answered(); }, "stopped store");
    const uint64_t answer_cycle = b.cycle;
    const Rsp rsp = b.take_rsp();
    const std::vector<Burst> bursts = RefDma::bursts(op, res.addr);
    size_t first_unsent = 16;
    while ((bursts[first_unsent].addr - res.addr) % 64 != 0) ++first_unsent;
    const uint32_t stop_at = static_cast<uint32_t>(bursts[first_unsent].addr - res.addr);
    EXPECT(rsp.status == RSP_STOPPED && rsp.next == stop_at, "skew %u: answer %u next 0x%08x, expected stopped at 0x%x",
           skew, rsp.status, rsp.next, stop_at);
    EXPECT(b.data_aw.size() == first_unsent, "skew %u: %zu bursts sent, expected %zu", skew, b.data_aw.size(),
           first_unsent);
    if (skew == 0) {
      EXPECT(answer_cycle - stop_cycle < 40, "skew 0: stop answered %llu cycles after it was raised",
             static_cast<unsigned long long>(answer_cycle - stop_cycle));
    }
    b.settle();
    check_stopped(b, op, res.addr, rsp.next, want, mem0, lo, spad0);

    DmaOp rest = op;
    rest.start = rsp.next;
    EXPECT(b.run_op(rest).status == RSP_DONE, "skew %u: resumed store not done", skew);
    b.settle();
    b.ref.move(op, res.addr, 0);
    b.compare_mem_range(lo, hi, "queued stop and resume");

    DmaOp after = op;
    after.entry = static_cast<uint8_t>(layout.regions[1].entry);
    after.offset = 0;
    after.rows = 1;
    after.row_bytes = 1000;
    after.spad_line = 2000;
    run_checked(b, after, "store after a queued stop");
    b.settle();
  }
  b.check_beats("queued stop");
}

// TWO ENGINES
// Bytes a cycle that a move of `beats` beats must reach at this memory
// latency: one beat a cycle, less one latency and 64 cycles of op start and
// scratchpad delay over the whole move.
double near_full_rate(uint64_t beats, unsigned latency) {
  return 16.0 * double(beats) / double(beats + latency + 64);
}

// Runs every op of `ops` on its engine, presenting the next op while the
// engine holds fewer than two, and returns the answers in order per engine.
std::array<std::vector<Rsp>, 2> run_queued(Bench& b, const std::vector<DmaOp>& ops, uint64_t first_accept[2]) {
  std::array<std::vector<Rsp>, 2> answers;
  std::array<size_t, 2> want{};
  std::array<std::vector<const DmaOp*>, 2> queue;
  for (const DmaOp& op : ops) {
    queue[Bench::engine_of(op)].push_back(&op);
    ++want[Bench::engine_of(op)];
  }
  std::array<size_t, 2> issued{};
  first_accept[0] = first_accept[1] = 0;
  const uint64_t limit = b.cycle + 400000;
  while (answers[0].size() < want[0] || answers[1].size() < want[1]) {
    EXPECT(b.cycle < limit, "watchdog: queued ops not answered");
    for (unsigned e = 0; e < 2; ++e) {
      if (issued[e] < want[e] && !b.presenting(e) && b.held(e) < 2) {
        b.issue_op(*queue[e][issued[e]]);
        ++issued[e];
      }
    }
    b.tick();
    for (unsigned e = 0; e < 2; ++e) {
      if (first_accept[e] == 0 && b.held(e) > 0) first_accept[e] = b.last_accept_cycle(e);
      while (b.op_answered(e)) answers[e].push_back(b.take_rsp(e));
    }
  }
  return answers;
}

// A long load and a long store at once run full duplex, each near 16 bytes
// a cycle, and a descriptor fetch and a status write issued during them go
// ahead of the data bursts.
void test_duplex(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  b.fill_spad(0, 4096);
  for (const unsigned latency : {50u, 200u}) {
    fast_memory(b, latency);
    DmaOp load;
    load.entry = static_cast<uint8_t>(layout.regions[0].entry);
    load.rows = 2;
    load.row_bytes = 32768;
    load.mem_pitch = 32768;
    load.spad_pitch = 512;
    load.spad_line = 0;
    DmaOp store = load;
    store.subop = 1;
    store.entry = static_cast<uint8_t>(layout.regions[1].entry);
    store.spad_line = 2048;
    const Resolution load_res = b.ref.check(load);
    const Resolution store_res = b.ref.check(store);
    EXPECT(load_res.err == ERR_NONE && store_res.err == ERR_NONE, "duplex ops rejected");

    b.issue_op(load);
    b.issue_op(store);
    b.tick(1000);
    b.issue_ctl({CTL_DESC, INFER, kRing0 + 64 * (latency / 50), 0, 0, 0});
    b.wait_for([&] { return b.ctl_answered(); }, "fetch during duplex moves");
    EXPECT(!b.take_ctl().error, "fetch during duplex moves failed");
    EXPECT(b.data_ar_after_ctl <= 1, "fetch during duplex moves: %u data reads presented ahead of it",
           b.data_ar_after_ctl);
    b.issue_ctl({CTL_STATUS, INFER, kRing0 + 64 * (latency / 50) + 56, 0, 0, 0x5a5a0000u + latency});
    b.wait_for([&] { return b.ctl_answered(); }, "status write during duplex moves");
    EXPECT(!b.take_ctl().error, "status write during duplex moves failed");
    EXPECT(b.data_aw_after_ctl <= 1, "status write during duplex moves: %u data writes presented ahead of it",
           b.data_aw_after_ctl);
    b.wait_for([&] { return b.op_answered(0) && b.op_answered(1); }, "duplex answers");
    const Rsp load_rsp = b.take_rsp(0);
    const Rsp store_rsp = b.take_rsp(1);
    EXPECT(load_rsp.status == RSP_DONE && store_rsp.status == RSP_DONE, "duplex answers %u and %u",
           load_rsp.status, store_rsp.status);
    const uint64_t bytes = uint64_t{load.rows} * load.row_bytes;
    const double load_rate = double(bytes) / double(b.last_answer_cycle(0) - b.last_accept_cycle(0));
    const double store_rate = double(bytes) / double(b.last_answer_cycle(1) - b.last_accept_cycle(1));
    const double bound = near_full_rate(bytes / 16, latency);
    std::printf("  load and store of 64 KB at once, latency %u: load %.2f, store %.2f bytes a cycle, bound %.2f\n",
                latency, load_rate, store_rate, bound);
    EXPECT(load_rate >= bound && store_rate >= bound, "duplex at latency %u: %.2f and %.2f bytes a cycle, bound %.2f",
           latency, load_rate, store_rate, bound);
    b.settle();
    b.ref.move(load, load_res.addr, 0);
    b.ref.move(store, store_res.addr, 0);
    compare_destination(b, load, load_res.addr, "duplex load");
    compare_destination(b, store, store_res.addr, "duplex store");
    b.sync_mem(kRing0, kRing0 + kRingBytes0);
  }
  b.check_beats("duplex");
}

// Sixteen ops of 4 KB one after another on each engine, alone and both at
// once. The next op follows the last burst of the one before it, so the
// memory latency is paid once per sequence.
void test_back_to_back(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  b.fill_spad(0, 4096);
  for (const unsigned latency : {50u, 200u}) {
    fast_memory(b, latency);
    for (const unsigned mask : {1u, 2u, 3u}) {
      std::vector<DmaOp> ops;
      for (unsigned e = 0; e < 2; ++e) {
        if (!(mask >> e & 1)) continue;
        for (unsigned i = 0; i < 16; ++i) {
          DmaOp op;
          op.subop = static_cast<uint8_t>(e);
          op.entry = static_cast<uint8_t>(layout.regions[e].entry);
          op.cls = i % 3 == 2 ? INFER : TRAIN;
          op.rows = 1;
          op.row_bytes = 4096;
          op.offset = 4096 * i;
          op.spad_line = 2048 * e + 64 * i;
          ops.push_back(op);
        }
      }
      std::vector<Resolution> res;
      for (const DmaOp& op : ops) res.push_back(b.ref.check(op));
      uint64_t first_accept[2];
      const auto answers = run_queued(b, ops, first_accept);
      for (unsigned e = 0; e < 2; ++e) {
        if (!(mask >> e & 1)) continue;
        for (const Rsp& rsp : answers[e]) EXPECT(rsp.status == RSP_DONE, "back-to-back op answered %u", rsp.status);
        const double rate = 16.0 * 4096 / double(b.last_answer_cycle(e) - first_accept[e]);
        const double bound = near_full_rate(16 * 256, latency);
        std::printf("  16 %ss of 4 KB%s, latency %u: %.2f bytes a cycle, bound %.2f\n", e ? "store" : "load",
                    mask == 3 ? " beside the other engine" : "", latency, rate, bound);
        EXPECT(rate >= bound, "16 %ss of 4 KB at latency %u: %.2f bytes a cycle, bound %.2f", e ? "store" : "load",
               latency, rate, bound);
      }
      b.settle();
      for (size_t i = 0; i < ops.size(); ++i) {
        b.ref.move(ops[i], res[i].addr, 0);
        compare_destination(b, ops[i], res[i].addr, ops[i].store() ? "back-to-back store" : "back-to-back load");
      }
    }
  }
  b.check_beats("back to back");
}

// A training op that has sent every burst waits 2,500 cycles for its B
// responses or read data while the training stop is up. It answers done,
// the inference op taken behind it is never stopped, and a training op
// taken after them stops at its own start.
void test_stop_class(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x10000, 0x10000);
  b.fill_spad(0, 4096);
  for (unsigned e = 0; e < 2; ++e) {
    fast_memory(b, 10);
    if (e == 1) {
      b.mem.config().b_lat_min = b.mem.config().b_lat_max = 2500;
    } else {
      b.mem.config().r_lat_min = b.mem.config().r_lat_max = 2500;
    }
    DmaOp train;
    train.subop = static_cast<uint8_t>(e);
    train.entry = static_cast<uint8_t>(layout.regions[e].entry);
    train.rows = 1;
    train.row_bytes = 2048;
    train.spad_line = 100;
    DmaOp infer = train;
    infer.cls = INFER;
    infer.offset = 0x4000;
    infer.spad_line = 200;
    DmaOp late = train;
    late.rows = 4;
    late.mem_pitch = 2048;
    late.spad_pitch = 32;
    late.offset = 0x8000;
    late.spad_line = 300;
    late.start = (2u << 16) | 128;
    const Resolution train_res = b.ref.check(train);
    const Resolution infer_res = b.ref.check(infer);
    const Resolution late_res = b.ref.check(late);
    const size_t train_bursts = RefDma::bursts(train, train_res.addr).size();
    const char* what = e ? "store" : "load";

    b.data_ar.clear();
    b.data_aw.clear();
    const std::vector<Burst>& sent = e ? b.data_aw : b.data_ar;
    b.issue_op(train);
    b.wait_for([&] { return sent.size() == train_bursts; }, "training op fully issued");
    b.tick(20);
    b.set_stop(e, 1u << TRAIN);
    b.issue_op(infer);
    const uint64_t presented = b.cycle;
    b.wait_for([&] { return !b.presenting(e); }, "inference op taken");
    EXPECT(b.cycle - presented < 20, "%s: inference op taken %llu cycles after it was presented", what,
           static_cast<unsigned long long>(b.cycle - presented));
    EXPECT(!b.op_answered(e), "%s: training op answered before the inference op was taken", what);
    b.issue_op(late);
    b.wait_for([&] { return b.op_answered(e); }, "training answer");
    const Rsp train_rsp = b.take_rsp(e);
    b.wait_for([&] { return b.op_answered(e); }, "inference answer");
    const Rsp infer_rsp = b.take_rsp(e);
    b.wait_for([&] { return b.op_answered(e); }, "late training answer");
    const Rsp late_rsp = b.take_rsp(e);
    EXPECT(train_rsp.status == RSP_DONE, "%s: fully issued training op answered %u", what, train_rsp.status);
    EXPECT(infer_rsp.status == RSP_DONE, "%s: inference op behind it answered %u", what, infer_rsp.status);
    EXPECT(late_rsp.status == RSP_STOPPED && late_rsp.next == late.start,
           "%s: training op taken under the stop answered %u next 0x%08x, expected stopped at 0x%08x", what,
           late_rsp.status, late_rsp.next, late.start);
    EXPECT(sent.size() == train_bursts + RefDma::bursts(infer, infer_res.addr).size(),
           "%s: %zu data bursts, expected those of the training and inference ops", what, sent.size());
    b.set_stop(e, 0);
    b.release_stop();
    EXPECT(b.run_op(late).status == RSP_DONE, "%s: resumed training op not done", what);
    b.settle();
    b.ref.move(train, train_res.addr, 0);
    b.ref.move(infer, infer_res.addr, 0);
    b.ref.move(late, late_res.addr, late.start);
    for (const DmaOp* op : {&train, &infer, &late}) {
      const uint64_t addr = op == &train ? train_res.addr : op == &infer ? infer_res.addr : late_res.addr;
      compare_destination(b, *op, addr, what);
    }
  }
  b.check_beats("stop per class");
}

// A stop seen before the first burst answers stopped at the op's own start,
// also for a reissued op that starts inside the move, with no burst sent.
void test_stop_at_start(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x10000, 0x10000);
  b.fill_spad(0, 4096);
  fast_memory(b, 20);
  for (unsigned e = 0; e < 2; ++e) {
    for (const uint32_t start : {0u, (1u << 16) | 64u, (2u << 16) | 192u}) {
      DmaOp op;
      op.subop = static_cast<uint8_t>(e);
      op.entry = static_cast<uint8_t>(layout.regions[e].entry);
      op.cls = start == 0 ? INFER : TRAIN;
      op.rows = 3;
      op.row_bytes = 300;
      op.mem_pitch = 512;
      op.spad_pitch = 5;
      op.spad_line = 400 + 100 * e;
      op.start = start;
      const Resolution res = b.ref.check(op);
      b.set_stop(e, 1u << op.cls);
      b.tick(2);
      b.data_ar.clear();
      b.data_aw.clear();
      const Rsp stopped = b.run_op(op);
      EXPECT(stopped.status == RSP_STOPPED && stopped.next == start,
             "engine %u start 0x%08x: answer %u next 0x%08x under a stop", e, start, stopped.status, stopped.next);
      EXPECT(b.data_ar.empty() && b.data_aw.empty(), "engine %u: a burst was sent under a stop before the first", e);
      // the stop of the other class does not reach it
      b.set_stop(e, 1u << (op.cls ^ 1));
      const Rsp done = b.run_op(op);
      EXPECT(done.status == RSP_DONE, "engine %u start 0x%08x: answer %u under the other class's stop", e, start,
             done.status);
      b.set_stop(e, 0);
      b.release_stop();
      b.settle();
      b.ref.move(op, res.addr, start);
      compare_destination(b, op, res.addr, "stop at start");
    }
  }
  b.check_beats("stop at start");
}

// A read error fails its load, stops a load of the same class taken behind
// it and leaves one of the other class alone.
void test_error_behind(Bench& b) {
  const Layout layout = make_layout(b, 0, 1, 0x20000, 0x20000);
  const Region& region = layout.regions[0];
  b.fill_spad(0, 4096);
  for (const uint8_t cls : {uint8_t{TRAIN}, uint8_t{INFER}}) {
    fast_memory(b, 300);
    DmaOp first;
    first.entry = static_cast<uint8_t>(region.entry);
    first.rows = 1;
    first.row_bytes = 2048;
    first.spad_line = 100;
    DmaOp second = first;
    second.cls = cls;
    second.rows = 16;
    second.row_bytes = 4096;
    second.mem_pitch = 4096;
    second.spad_pitch = 64;
    second.offset = 0x4000;
    second.spad_line = 1000;
    const Resolution first_res = b.ref.check(first);
    const Resolution second_res = b.ref.check(second);
    b.mem.add_error(first_res.addr + 1024, first_res.addr + 1040, true, false);
    b.issue_op(first);
    b.issue_op_behind(second);
    b.wait_for([&] { return b.op_answered(0); }, "failed load");
    const Rsp failed = b.take_rsp(0);
    b.wait_for([&] { return b.op_answered(0); }, "load behind the failed one");
    const Rsp behind = b.take_rsp(0);
    b.mem.clear_errors();
    EXPECT(failed.status == RSP_ERROR && failed.err == ERR_RD_RESP, "failed load answered %u err 0x%02x",
           failed.status, failed.err);
    if (cls == TRAIN) {
      EXPECT(behind.status == RSP_STOPPED, "training load behind a failed training load answered %u",
             behind.status);
      DmaOp rest = second;
      rest.start = behind.next;
      EXPECT(b.run_op(rest).status == RSP_DONE, "resume after a stop by a failed op");
    } else {
      EXPECT(behind.status == RSP_DONE, "inference load behind a failed training load answered %u", behind.status);
    }
    b.settle();
    b.ref.move(second, second_res.addr, 0);
    b.compare_spad(RefDma::spad_lines(second), "load behind a failed load");
    b.sync_spad(RefDma::spad_lines(first));
    EXPECT(b.top->rd_err == 1u, "read error flags 0x%x, expected the training flag", b.top->rd_err);
    b.clear_flags(3);
  }
  b.check_beats("error behind");
}

// An op that fails its checks at once still answers after the long op
// taken ahead of it.
void test_answer_order(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x20000, 0x20000);
  b.fill_spad(0, 4096);
  fast_memory(b, 100);
  for (unsigned e = 0; e < 2; ++e) {
    DmaOp first;
    first.subop = static_cast<uint8_t>(e);
    first.entry = static_cast<uint8_t>(layout.regions[e].entry);
    first.rows = 8;
    first.row_bytes = 4096;
    first.mem_pitch = 4096;
    first.spad_pitch = 64;
    first.spad_line = 100;
    DmaOp second = first;
    second.cls = INFER;
    second.rows = 1;
    second.win_base = 101;
    const Resolution first_res = b.ref.check(first);
    EXPECT(b.ref.check(second).err == ERR_WINDOW, "window op not rejected by the model");
    b.issue_op(first);
    b.issue_op_behind(second);
    b.wait_for([&] { return b.held(e) == 2; }, "two ops held");
    b.wait_for([&] { return b.op_answered(e); }, "first answer");
    const Rsp a = b.take_rsp(e);
    b.wait_for([&] { return b.op_answered(e); }, "second answer");
    const Rsp c = b.take_rsp(e);
    EXPECT(a.status == RSP_DONE && c.status == RSP_ERROR && c.err == ERR_WINDOW,
           "engine %u: answers %u then %u err 0x%02x, expected done then the window error", e, a.status, c.status,
           c.err);
    b.settle();
    b.ref.move(first, first_res.addr, 0);
    compare_destination(b, first, first_res.addr, "answer order");
  }
  b.check_beats("answer order");
}

// Random loads and stores on both engines at once, two held per engine,
// with random memory and scratchpad backpressure and stop pulses of either
// class on either engine. Stopped ops are reissued from `next` ahead of the
// rest, as the command processor does. Every op has its own destination, so
// the final contents equal those of every op run whole.
void test_engines_random(Bench& b) {
  const Layout layout = make_layout(b, 0, 2, 0x80000, 0x80000);
  const Region& source = layout.regions[0];
  const Region& sink = layout.regions[1];
  randomize_memory(b);
  b.fill_spad(8192, 4200);
  struct Pending {
    DmaOp op;
    uint64_t addr;
  };
  std::array<std::deque<Pending>, 2> todo;
  std::array<std::deque<Pending>, 2> open;
  std::vector<Pending> all;
  for (unsigned i = 0; i < 240; ++i) {
    DmaOp op;
    op.cls = b.rng() % 3 == 0 ? INFER : TRAIN;
    op.entry = static_cast<uint8_t>(source.entry);
    if (i % 2 == 0) {
      random_shape(b, op, source.size, 4, 600);
      op.spad_line = 64 * (i / 2);
    } else {
      op.subop = 1;
      op.entry = static_cast<uint8_t>(sink.entry);
      random_shape(b, op, 4096, 4, 600);
      op.offset += 4096 * (i / 2);
      op.spad_line = static_cast<uint32_t>(8192 + pick(b.rng, 0, 4000));
    }
    op.win_base = 0;
    op.win_limit = 0xFFFF;
    const Resolution res = b.ref.check(op);
    EXPECT(res.err == ERR_NONE, "random op %u rejected by the model with 0x%02x", i, res.err);
    todo[op.subop].push_back({op, res.addr});
    all.push_back({op, res.addr});
  }

  std::array<uint64_t, 2> stop_until{};
  unsigned stops = 0;
  unsigned reissues = 0;
  const uint64_t limit = b.cycle + 2000000;
  while (!todo[0].empty() || !todo[1].empty() || !open[0].empty() || !open[1].empty()) {
    EXPECT(b.cycle < limit, "watchdog: random ops on both engines");
    for (unsigned e = 0; e < 2; ++e) {
      if (!todo[e].empty() && !b.presenting(e) && b.held(e) < 2) {
        b.issue_op(todo[e].front().op);
        open[e].push_back(todo[e].front());
        todo[e].pop_front();
      }
      if (stop_until[e] != 0 && b.cycle >= stop_until[e]) {
        b.set_stop(e, 0);
        stop_until[e] = 0;
      } else if (stop_until[e] == 0 && b.rng() % 400 == 0) {
        b.set_stop(e, 1u + b.rng() % 3);
        stop_until[e] = b.cycle + pick(b.rng, 5, 150);
        ++stops;
      }
    }
    b.tick();
    for (unsigned e = 0; e < 2; ++e) {
      while (b.op_answered(e)) {
        const Rsp rsp = b.take_rsp(e);
        EXPECT(!open[e].empty(), "engine %u answered with no op open", e);
        Pending p = open[e].front();
        open[e].pop_front();
        EXPECT(rsp.status == RSP_DONE || rsp.status == RSP_STOPPED, "engine %u: random op answered %u err 0x%02x", e,
               rsp.status, rsp.err);
        if (rsp.status == RSP_STOPPED) {
          const uint32_t row = rsp.next >> 16;
          const uint32_t offset = rsp.next & 0xFFFF;
          EXPECT(rsp.next >= p.op.start && row < p.op.rows && offset < p.op.row_bytes && offset % 64 == 0,
                 "engine %u: stopped at 0x%08x from start 0x%08x", e, rsp.next, p.op.start);
          p.op.start = rsp.next;
          todo[e].push_front(p);
          ++reissues;
        }
      }
    }
  }
  b.set_stop(0, 0);
  b.set_stop(1, 0);
  b.release_stop();
  b.settle();
  std::printf("  %zu ops, %u stop pulses, %u reissues\n", all.size(), stops, reissues);
  for (const Pending& p : all) b.ref.move(p.op, p.addr, 0);
  std::vector<uint32_t> lines(8192);
  for (uint32_t l = 0; l < 8192; ++l) lines[l] = l;
  b.compare_spad(lines, "random ops on both engines");
  b.compare_mem_range(sink.base0, sink.base0 + sink.size, "random ops on both engines");
  b.check_beats("random ops on both engines");
}

}  // namespace
}  // namespace dmatb

int main(int argc, char** argv) {
  using namespace dmatb;
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+test=", 6) == 0) only = argv[i] + 6;
  }

  const std::vector<std::pair<const char*, void (*)(Bench&)>> tests = {
      {"table_program", test_table_program},
      {"versions", test_versions},
      {"check_errors", test_check_errors},
      {"moves_random", test_moves_random},
      {"stop_resume", test_stop_resume},
      {"stop_midline", test_stop_midline},
      {"response_errors", test_response_errors},
      {"control", test_control},
      {"overtake", test_overtake},
      {"throughput", test_throughput},
      {"reset_traffic", test_reset_traffic},
      {"streaming", test_streaming},
      {"streamed_stop", test_streamed_stop},
      {"stop_queued", test_stop_queued},
      {"duplex", test_duplex},
      {"back_to_back", test_back_to_back},
      {"stop_class", test_stop_class},
      {"stop_at_start", test_stop_at_start},
      {"error_behind", test_error_behind},
      {"answer_order", test_answer_order},
      {"engines_random", test_engines_random},
  };

  Bench bench(seed);
  unsigned passed = 0;
  unsigned failed = 0;
  for (size_t i = 0; i < tests.size(); ++i) {
    if (!only.empty() && only != tests[i].first) continue;
    bench.rng.seed(seed * 1000 + i);
    bench.mem.reseed(seed * 1000 + i + 500);
    const uint64_t start = bench.cycle;
    try {
      default_memory(bench);
      bench.reset();
      tests[i].second(bench);
      std::printf("PASS %s (%llu cycles)\n", tests[i].first, static_cast<unsigned long long>(bench.cycle - start));
      ++passed;
    } catch (const TestFailure& failure) {
      std::printf("FAIL %s at cycle %llu: %s\n", tests[i].first, static_cast<unsigned long long>(bench.cycle),
                  failure.what());
      ++failed;
    }
    std::fflush(stdout);
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}

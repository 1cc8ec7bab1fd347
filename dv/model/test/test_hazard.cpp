#include <cstring>
#include <string>

#include "check.h"
#include "snr_model.h"

using namespace snr;

namespace {

constexpr uint64_t kTrainRing = 0x1000;
constexpr uint64_t kInferRing = 0x2000;
constexpr uint64_t kData = 0x100000;  // entry 0, scratch
constexpr uint64_t kWeight0 = 0x200000;  // entry 1, versioned
constexpr uint64_t kWeight1 = 0x210000;
constexpr uint32_t kTrainProgLine = 1000;
constexpr uint32_t kInferProgLine = 3000;

struct Bench {
  Model m{kSmallBuild};
  std::vector<Hazard> hazards;

  void write(uint32_t offset, uint32_t value) { CHECK(!m.reg_write(offset, value).slverr); }

  Bench() {
    write(reg::TRAIN_RING + reg::RING_BASE_LO, uint32_t(kTrainRing));
    write(reg::TRAIN_RING + reg::RING_SIZE, 2);
    write(reg::INFER_RING + reg::RING_BASE_LO, uint32_t(kInferRing));
    write(reg::INFER_RING + reg::RING_SIZE, 1);
    write(reg::CFG_TWIN_BASE, 0);
    write(reg::CFG_TWIN_LIMIT, 2048);
    write(reg::INF_WIN_BASE, 2048);
    write(reg::INF_WIN_LIMIT, 4096);
    CHECK_EQ(m.tt_program(0, TT_KIND_SCRATCH, kData, 0, 0x10000), TT_OK);
    CHECK_EQ(m.tt_program(1, TT_KIND_VERSIONED, kWeight0, kWeight1, 4096), TT_OK);
    m.hazard_log = &hazards;
  }

  // program placed in scratchpad, one job run to its end
  StatusWord run(const std::vector<OpLine>& ops, Class cls = CLS_TRAIN, std::array<uint32_t, 8> args = {}) {
    hazards.clear();
    uint32_t prog_line = cls == CLS_TRAIN ? kTrainProgLine : kInferProgLine;
    for (size_t i = 0; i < ops.size(); i++) std::memcpy(&m.spad[(prog_line + i) * kLineBytes], ops[i].data(), 64);
    const Ring& rg = m.ring[cls];
    uint64_t slot = rg.slot_addr(rg.tail);
    Descriptor d;
    d.prog_line = prog_line;
    d.args = args;
    auto bytes = encode(d);
    m.mem.write(slot, bytes.data(), 64);
    write((cls == CLS_TRAIN ? reg::TRAIN_RING : reg::INFER_RING) + reg::RING_TAIL, (rg.tail + 1) & rg.ptr_mask());
    m.run_all();
    return StatusWord::unpack(m.mem.read32(slot + 56));
  }
};

DmaOp dma(uint8_t subop, uint64_t offset, uint32_t line, uint8_t wait = 0, uint16_t rows = 1,
          uint32_t row_bytes = 64, uint16_t spad_pitch = 1, uint32_t mem_pitch = 64) {
  DmaOp op;
  op.hdr.subop = subop;
  op.hdr.wait_mask = wait;
  op.mflags = DMA_MF_ENTRY;
  op.entry = 0;
  op.mem_offset = offset;
  op.mem_pitch = mem_pitch;
  op.row_bytes = row_bytes;
  op.rows = rows;
  op.spad_pitch = spad_pitch;
  op.spad_line = line;
  return op;
}

// 4 x 4 x 4 in INT16, one line per row
GemmOp gemm(uint32_t a_line, uint32_t b_line, uint32_t c_line, uint8_t wait = 0) {
  GemmOp op;
  op.hdr.wait_mask = wait;
  op.m = op.n = op.k = 4;
  op.m0 = 1;
  op.out_fmt = FMT_INT32;
  op.a = Ref{a_line, 1, FMT_INT16, 0};
  op.b = Ref{b_line, 1, FMT_INT16, 0};
  op.c = Ref{c_line, 1, FMT_INT32, 0};
  return op;
}

VecOp scale(uint32_t in_line, uint32_t out_line, uint8_t wait = 0) {
  VecOp op;
  op.hdr.subop = VEC_SCALE;
  op.hdr.wait_mask = wait;
  op.rows = 1;
  op.cols = 16;
  op.r[0] = Ref{in_line, 1, FMT_INT32, 16};
  op.r[3] = Ref{out_line, 1, FMT_INT32, 16};
  op.c0 = 1 << 16;
  return op;
}

const OpLine kEnd = encode(OpHeader{OPC_END});

bool same(const Hazard& h, uint32_t first, uint32_t second, unsigned first_unit, unsigned second_unit, bool memory,
          uint64_t where) {
  return h.op[0] == first && h.op[1] == second && h.unit[0] == first_unit && h.unit[1] == second_unit &&
         h.memory == memory && h.where == where;
}

void test_subop_dispatch() {
  for (unsigned subop : {0u, 1u, 2u, 3u, 0x80u, 0xFFu}) {
    OpLine line = encode(dma(uint8_t(subop), 0, 200));
    CHECK_EQ(op_unit(line.data()), subop == DMA_STORE ? UNIT_STORE : UNIT_LOAD);
  }
  CHECK_EQ(op_unit(encode(gemm(0, 0, 0)).data()), UNIT_GEMM);
  CHECK_EQ(op_unit(encode(scale(0, 0)).data()), UNIT_VEC);
  CHECK_EQ(op_unit(encode(OptOp{}).data()), UNIT_OPT);
  CHECK_EQ(op_unit(kEnd.data()), kNumUnits);
  CHECK_EQ(op_unit(encode(OpHeader{OPC_COMMIT}).data()), kNumUnits);
  CHECK_EQ(op_unit(encode(LoopOp{}).data()), kNumUnits);
  CHECK(std::string(unit_name(UNIT_LOAD)) == "DMA load");
  CHECK(std::string(unit_name(UNIT_STORE)) == "DMA store");

  // the load engine fails any subop other than 0, at the op's index
  Bench b;
  StatusWord s = b.run({encode(dma(DMA_STORE, 0x100, 300)), encode(dma(2, 0, 300)), kEnd});
  CHECK_EQ(s.outcome, OUT_ERROR);
  CHECK_EQ(s.err, ERR_BAD_OP);
  CHECK_EQ(s.op_index, 1);
  CHECK(b.hazards.empty());

  // store and load of one job both run
  for (unsigned i = 0; i < 16; i++) b.m.mem.write32(kData + 4 * i, 0x1000 + i);
  s = b.run({encode(dma(DMA_LOAD, 0, 300)), encode(dma(DMA_STORE, 0x400, 300, WAIT_LOAD)), kEnd});
  CHECK_EQ(s.outcome, OUT_DONE);
  CHECK_EQ(b.m.mem.read32(kData + 0x400 + 60), 0x100F);
  CHECK(b.hazards.empty());
}

void test_memory_races() {
  Bench b;

  // a store racing an earlier load on one memory range
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 0, 300)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    const Hazard& h = b.hazards[0];
    CHECK(same(h, 0, 1, UNIT_LOAD, UNIT_STORE, true, kData));
    CHECK(!h.writes[0]);
    CHECK(h.writes[1]);
    CHECK_EQ(h.seq[0], 0);
    CHECK_EQ(h.seq[1], 1);
    CHECK_EQ(h.cls, CLS_TRAIN);
  }
  for (uint8_t wait : {uint8_t(WAIT_LOAD), uint8_t(WAIT_DMA)}) {
    b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 0, 300, wait)), kEnd});
    CHECK(b.hazards.empty());
  }
  for (uint8_t wait : {uint8_t(WAIT_STORE), uint8_t(WAIT_GEMM | WAIT_VEC | WAIT_OPT), uint8_t(0xE0)}) {
    b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 0, 300, wait)), kEnd});
    CHECK_EQ(b.hazards.size(), 1);
  }

  // a load reading back an earlier store
  b.run({encode(dma(DMA_STORE, 0x40, 300)), encode(dma(DMA_LOAD, 0x40, 200)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    CHECK(same(b.hazards[0], 0, 1, UNIT_STORE, UNIT_LOAD, true, kData + 0x40));
    CHECK(b.hazards[0].writes[0]);
    CHECK(!b.hazards[0].writes[1]);
  }
  b.run({encode(dma(DMA_STORE, 0x40, 300)), encode(dma(DMA_LOAD, 0x40, 200, WAIT_STORE)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_STORE, 0x40, 300)), encode(dma(DMA_LOAD, 0x40, 200, WAIT_LOAD)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);

  // the first common byte, and ranges that only touch
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 48, 300, 0, 1, 32)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) CHECK_EQ(b.hazards[0].where, kData + 48);
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 64, 300)), kEnd});
  CHECK(b.hazards.empty());

  // strided rows: 3 rows of 32 bytes every 128 bytes against a store between them
  b.run({encode(dma(DMA_LOAD, 0, 200, 0, 3, 32, 1, 128)), encode(dma(DMA_STORE, 32, 300, 0, 1, 96)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_LOAD, 0, 200, 0, 3, 32, 1, 128)), encode(dma(DMA_STORE, 240, 300, 0, 1, 32)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) CHECK_EQ(b.hazards[0].where, kData + 256);

  // two reads never conflict, and a versioned entry's load and store use different regions
  DmaOp read_weight = dma(DMA_LOAD, 0, 200);
  read_weight.entry = 1;
  DmaOp write_weight = dma(DMA_STORE, 0, 300);
  write_weight.entry = 1;
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_LOAD, 0, 201)), encode(read_weight), encode(write_weight),
         kEnd});
  CHECK(b.hazards.empty());
}

void test_scratchpad_races() {
  Bench b;

  // a load writing a line that an earlier store reads, and the other order
  b.run({encode(dma(DMA_STORE, 0x100, 200)), encode(dma(DMA_LOAD, 0x200, 200)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    CHECK(same(b.hazards[0], 0, 1, UNIT_STORE, UNIT_LOAD, false, 200));
    CHECK(!b.hazards[0].writes[0]);
    CHECK(b.hazards[0].writes[1]);
  }
  b.run({encode(dma(DMA_STORE, 0x100, 200)), encode(dma(DMA_LOAD, 0x200, 200, WAIT_STORE)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_LOAD, 0x200, 200)), encode(dma(DMA_STORE, 0x100, 200)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) CHECK(same(b.hazards[0], 0, 1, UNIT_LOAD, UNIT_STORE, false, 200));

  // store rows at lines 200, 203, 206 and 209
  b.run({encode(dma(DMA_STORE, 0x100, 200, 0, 4, 64, 3)), encode(dma(DMA_LOAD, 0x400, 207, 0, 1, 128)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_STORE, 0x100, 200, 0, 4, 64, 3)), encode(dma(DMA_LOAD, 0x400, 208, 0, 1, 128)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) CHECK_EQ(b.hazards[0].where, 209);

  // a GEMM reading lines 202 to 205 while a load writes lines 200 to 203
  std::vector<OpLine> prog = {encode(dma(DMA_LOAD, 0, 200, 0, 4)), encode(gemm(202, 210, 220)), kEnd};
  b.run(prog);
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    CHECK(same(b.hazards[0], 0, 1, UNIT_LOAD, UNIT_GEMM, false, 202));
    CHECK(b.hazards[0].writes[0]);
    CHECK(!b.hazards[0].writes[1]);
  }
  b.run({encode(dma(DMA_LOAD, 0, 200, 0, 4)), encode(gemm(202, 210, 220, WAIT_LOAD)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_LOAD, 0, 200, 0, 4)), encode(gemm(202, 210, 220, WAIT_STORE)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);

  // a store of the GEMM output without the GEMM bit
  b.run({encode(gemm(202, 210, 220)), encode(dma(DMA_STORE, 0, 221)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) CHECK(same(b.hazards[0], 0, 1, UNIT_GEMM, UNIT_STORE, false, 221));
  b.run({encode(gemm(202, 210, 220)), encode(dma(DMA_STORE, 0, 221, WAIT_GEMM)), kEnd});
  CHECK(b.hazards.empty());
}

void test_ordering() {
  Bench b;

  // through a middle op's wait bit, of another unit
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(scale(230, 231, WAIT_LOAD)), encode(gemm(200, 210, 220)), kEnd});
  CHECK(b.hazards.empty());
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(scale(230, 231, WAIT_STORE)), encode(gemm(200, 210, 220)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    CHECK(same(b.hazards[0], 0, 2, UNIT_LOAD, UNIT_GEMM, false, 200));
    CHECK_EQ(b.hazards[0].seq[1], 2);
  }

  // through a middle op of the later op's own unit
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(gemm(240, 250, 260, WAIT_LOAD)), encode(gemm(200, 210, 220)), kEnd});
  CHECK(b.hazards.empty());

  // a LOOP waits on no unit, so its mask orders nothing
  LoopOp once;
  once.hdr.wait_mask = WAIT_LOAD;
  once.target = 0;
  once.count = 1;
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(once), encode(gemm(200, 210, 220)), kEnd});
  CHECK_EQ(b.hazards.size(), 1);

  // ops of one unit are never flagged
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_LOAD, 0x100, 200)), encode(dma(DMA_STORE, 0x200, 200,
                                                                                       WAIT_LOAD)),
         encode(dma(DMA_STORE, 0x200, 201)), encode(gemm(300, 310, 320)), encode(gemm(320, 310, 300)),
         encode(scale(400, 401)), encode(scale(401, 400)), kEnd});
  CHECK(b.hazards.empty());

  // loops unrolled: the second load of line 200 races the first store of it
  DmaOp load = dma(DMA_LOAD, 0, 200);
  load.mflags |= DMA_MF_ARG;
  DmaOp store = dma(DMA_STORE, 0x1000, 200, WAIT_LOAD);
  store.mflags |= DMA_MF_ARG;
  LoopOp loop;
  loop.target = 0;
  loop.count = 2;
  loop.step[0] = 64;
  b.run({encode(load), encode(store), encode(loop), kEnd});
  CHECK_EQ(b.hazards.size(), 1);
  if (!b.hazards.empty()) {
    CHECK(same(b.hazards[0], 1, 0, UNIT_STORE, UNIT_LOAD, false, 200));
    CHECK_EQ(b.hazards[0].seq[0], 1);
    CHECK_EQ(b.hazards[0].seq[1], 3);
  }
  load.hdr.wait_mask = WAIT_STORE;
  b.run({encode(load), encode(store), encode(loop), kEnd});
  CHECK(b.hazards.empty());

  // an op that fails its checks touches nothing and is not flagged
  StatusWord s = b.run({encode(dma(DMA_LOAD, 0, 200)), encode(dma(DMA_STORE, 0, 5000)), kEnd});
  CHECK_EQ(s.err, ERR_WINDOW);
  CHECK(b.hazards.empty());
}

void test_barriers() {
  Footprint write_lines, read_lines;
  write_lines.spad_write.push_back({200, 204});
  read_lines.spad_read.push_back({203, 205});
  Hazard h;

  HazardCheck open;
  CHECK(open.add(0, 0, UNIT_LOAD, 0, write_lines, &h));
  CHECK(!open.add(1, 1, UNIT_VEC, 0, read_lines, &h));
  CHECK(same(h, 0, 1, UNIT_LOAD, UNIT_VEC, false, 203));

  // COMMIT and END order every earlier op
  HazardCheck ordered;
  CHECK(ordered.add(0, 0, UNIT_LOAD, 0, write_lines, &h));
  CHECK(ordered.add(1, 1, UNIT_STORE, 0, Footprint{}, &h));
  ordered.barrier();
  CHECK_EQ(ordered.segments(), 0);
  CHECK(ordered.add(3, 2, UNIT_VEC, 0, read_lines, &h));

  // a COMMIT in a program ends the job with no hazard
  Bench b;
  b.run({encode(dma(DMA_LOAD, 0, 200)), encode(OpHeader{OPC_COMMIT})});
  CHECK(b.hazards.empty());

  // a wait bit closes only its own unit
  HazardCheck masked;
  CHECK(masked.add(0, 0, UNIT_LOAD, 0, write_lines, &h));
  CHECK(masked.add(1, 1, UNIT_GEMM, 0, write_lines, &h) == false);
  CHECK(!masked.add(2, 2, UNIT_VEC, WAIT_LOAD, read_lines, &h));
  CHECK(same(h, 1, 2, UNIT_GEMM, UNIT_VEC, false, 203));
  CHECK(masked.add(3, 3, UNIT_OPT, WAIT_GEMM | WAIT_VEC, read_lines, &h));
}

void test_report() {
  Bench b;
  b.m.hazard_log = nullptr;

  // an inference job, reported by an exception naming both ops
  std::string message;
  DmaOp load = dma(DMA_LOAD, 0x40, 3100);
  DmaOp store = dma(DMA_STORE, 0x40, 3200);
  try {
    b.run({encode(load), encode(store), kEnd}, CLS_INFER);
  } catch (const ProgramHazard& e) {
    message = e.what();
    CHECK_EQ(e.hazard.cls, CLS_INFER);
  }
  CHECK(message.find("inference") != std::string::npos);
  CHECK(message.find("op 0 (DMA load") != std::string::npos);
  CHECK(message.find("op 1 (DMA store") != std::string::npos);
  CHECK(message.find("memory byte 0x100040") != std::string::npos);

  Hazard h;
  h.op = {4, 9};
  h.unit = {UNIT_LOAD, UNIT_GEMM};
  h.writes = {true, false};
  h.where = 77;
  CHECK(h.message().find("scratchpad line 77") != std::string::npos);
  CHECK(h.message().find("training") != std::string::npos);
}

void test_footprints() {
  Model m(kSmallBuild);
  CHECK_EQ(m.tt_program(0, TT_KIND_SCRATCH, kData, 0, 0x10000), TT_OK);
  CHECK_EQ(m.tt_program(1, TT_KIND_VERSIONED, kWeight0, kWeight1, 4096), TT_OK);
  auto one = [](const std::vector<Span>& spans, uint64_t lo, uint64_t hi) {
    return spans.size() == 1 && spans[0].lo == lo && spans[0].hi == hi;
  };

  // two rows of 100 bytes, 128 bytes and 2 lines apart
  Footprint f = m.op_footprint(encode(dma(DMA_LOAD, 16, 10, 0, 2, 100, 2, 128)).data(), CLS_TRAIN);
  CHECK(one(f.spad_write, 10, 14));
  CHECK_EQ(f.mem_read.size(), 2);
  if (f.mem_read.size() == 2) {
    CHECK_EQ(f.mem_read[0].lo, kData + 16);
    CHECK_EQ(f.mem_read[1].hi, kData + 16 + 128 + 100);
  }
  CHECK(f.spad_read.empty() && f.mem_write.empty());

  // a pitch of 0 is one row, rows apart are one span each
  f = m.op_footprint(encode(dma(DMA_STORE, 0, 10, 0, 3, 64, 0)).data(), CLS_TRAIN);
  CHECK(one(f.spad_read, 10, 11));
  f = m.op_footprint(encode(dma(DMA_STORE, 0, 10, 0, 3, 64, 4)).data(), CLS_TRAIN);
  CHECK_EQ(f.spad_read.size(), 3);

  // versioned entry: training store to the shadow, loads from the committed or pinned region
  DmaOp op = dma(DMA_STORE, 64, 10);
  op.entry = 1;
  CHECK(one(m.op_footprint(encode(op).data(), CLS_TRAIN).mem_write, kWeight1 + 64, kWeight1 + 128));
  op.hdr.subop = DMA_LOAD;
  CHECK(one(m.op_footprint(encode(op).data(), CLS_TRAIN).mem_read, kWeight0 + 64, kWeight0 + 128));
  m.pin = 2;
  CHECK(one(m.op_footprint(encode(op).data(), CLS_INFER).mem_read, kWeight1 + 64, kWeight1 + 128));
  op.entry = 5;
  CHECK(m.op_footprint(encode(op).data(), CLS_TRAIN).mem_read.empty());

  // GEMM A^T x B with m 40, k 3: A' is 3 rows of 40 INT16 elements, two lines each
  GemmOp g = gemm(100, 200, 300);
  g.hdr.subop = GEMM_ATB;
  g.m = 40;
  g.k = 3;
  g.a.pitch = 2;
  f = m.op_footprint(encode(g).data(), CLS_TRAIN);
  CHECK_EQ(f.spad_read.size(), 2);
  if (f.spad_read.size() == 2) {
    CHECK(f.spad_read[0].lo == 100 && f.spad_read[0].hi == 106);
    CHECK(f.spad_read[1].lo == 200 && f.spad_read[1].hi == 203);
  }
  CHECK(one(f.spad_write, 300, 340));

  // LayerNorm backward reads its rstd ref, broadcast gamma is one row
  VecOp ln;
  ln.hdr.subop = VEC_LN_BWD;
  ln.rows = 4;
  ln.cols = 32;
  ln.r[0] = Ref{10, 2, FMT_INT32, 16};
  ln.r[1] = Ref{20, 1, FMT_INT32, 16};
  ln.r[2] = Ref{30, 2, FMT_INT32, 16};
  ln.r[3] = Ref{40, 2, FMT_INT32, 16};
  ln.r[4] = Ref{50, 1, FMT_INT32, 16};
  f = m.op_footprint(encode(ln).data(), CLS_TRAIN);
  CHECK_EQ(f.spad_read.size(), 4);
  if (f.spad_read.size() == 4) {
    CHECK(f.spad_read[0].lo == 10 && f.spad_read[0].hi == 18);
    CHECK(f.spad_read[1].lo == 20 && f.spad_read[1].hi == 22);
    CHECK(f.spad_read[2].lo == 30 && f.spad_read[2].hi == 38);
    CHECK(f.spad_read[3].lo == 50 && f.spad_read[3].hi == 54);
  }
  CHECK(one(f.spad_write, 40, 48));

  // a table image of 9 exp entries is a header and two entry lines
  VecOp tload;
  tload.hdr.subop = VEC_TLOAD;
  tload.r[0] = Ref{60, 0, 0, 0};
  tload.c0 = TBL_EXP;
  m.spad[60 * kLineBytes + 5] = 9;
  CHECK(one(m.op_footprint(encode(tload).data(), CLS_TRAIN).spad_read, 60, 63));

  // optimizer update of 40 elements
  OptOp upd;
  upd.hdr.subop = OPT_UPD;
  upd.count = 40;
  for (unsigned i = 0; i < 6; i++) upd.r[i].line = 100 + 10 * i;
  f = m.op_footprint(encode(upd).data(), CLS_TRAIN);
  CHECK_EQ(f.spad_read.size(), 3);
  CHECK_EQ(f.spad_write.size(), 3);
  if (f.spad_write.size() == 3) {
    CHECK(f.spad_write[0].lo == 130 && f.spad_write[0].hi == 133);
    CHECK(f.spad_write[2].lo == 150 && f.spad_write[2].hi == 152);
  }
  upd.hdr.subop = OPT_ACC;
  f = m.op_footprint(encode(upd).data(), CLS_TRAIN);
  CHECK_EQ(f.spad_read.size(), 2);
  CHECK(one(f.spad_write, 110, 113));
}

}  // namespace

void test_hazard() {
  test_subop_dispatch();
  test_memory_races();
  test_scratchpad_races();
  test_ordering();
  test_barriers();
  test_report();
  test_footprints();
}

#include <cstring>

#include "check.h"
#include "snr_model.h"

using namespace snr;

namespace {

// MEMORY MAP OF THE TESTS
constexpr uint64_t kTrainRing = 0x1000;
constexpr uint64_t kInferRing = 0x2000;
constexpr uint64_t kData = 0x100000;      // entry 0, scratch
constexpr uint64_t kWeight0 = 0x200000;   // entry 1, versioned
constexpr uint64_t kWeight1 = 0x210000;
constexpr uint64_t kTrainProg = 0x300000;
constexpr uint64_t kInferProg = 0x310000;
constexpr uint32_t kTrainLine = 100;
constexpr uint32_t kInferLine = 3000;
constexpr uint32_t kCols = 16;

struct Bench {
  Model m{kSmallBuild};

  void write(uint32_t offset, uint32_t value) { CHECK(!m.reg_write(offset, value).slverr); }
  uint32_t read(uint32_t offset) { return m.reg_read(offset).data; }

  Bench() {
    write(reg::TRAIN_RING + reg::RING_BASE_LO, uint32_t(kTrainRing));
    write(reg::TRAIN_RING + reg::RING_SIZE, 2);
    write(reg::INFER_RING + reg::RING_BASE_LO, uint32_t(kInferRing));
    write(reg::INFER_RING + reg::RING_SIZE, 1);
    write(reg::CFG_TWIN_BASE, 0);
    write(reg::CFG_TWIN_LIMIT, 2048);
    write(reg::INF_WIN_BASE, 2048);
    write(reg::INF_WIN_LIMIT, 4096);
    write(reg::IRQ_ENABLE, 0xF);
    program_entry(0, TT_KIND_SCRATCH, kData, 0, 0x10000);
    program_entry(1, TT_KIND_VERSIONED, kWeight0, kWeight1, 4096);

    // x = 1000 i in the data entry and committed weights of 5
    for (uint32_t i = 0; i < kCols; i++) {
      m.mem.write32(kData + 4 * i, 1000 * i);
      m.mem.write32(kWeight0 + 4 * i, 5);
    }
    set_train_program(training_step());
    set_infer_program(inference_read());
  }

  uint32_t program_entry(uint32_t index, uint32_t kind, uint64_t base0, uint64_t base1, uint32_t size) {
    write(reg::TT_INDEX, index);
    write(reg::TT_BASE0_LO, uint32_t(base0));
    write(reg::TT_BASE0_HI, uint32_t(base0 >> 32));
    write(reg::TT_BASE1_LO, uint32_t(base1));
    write(reg::TT_BASE1_HI, uint32_t(base1 >> 32));
    write(reg::TT_SIZE, size);
    write(reg::TT_CMD, kind);
    return read(reg::TT_STATUS);
  }

  static DmaOp dma(uint8_t subop, uint8_t entry, uint64_t offset, uint32_t line, uint8_t wait = 0) {
    DmaOp op;
    op.hdr.subop = subop;
    op.hdr.wait_mask = wait;
    op.mflags = DMA_MF_ENTRY;
    op.entry = entry;
    op.mem_offset = offset;
    op.row_bytes = 4 * kCols;
    op.rows = 1;
    op.spad_line = line;
    return op;
  }

  // w' = x + w into the shadow of entry 1, then commit
  static std::vector<OpLine> training_step() {
    VecOp add;
    add.hdr.subop = VEC_ADD;
    add.hdr.wait_mask = WAIT_DMA;
    add.rows = 1;
    add.cols = kCols;
    add.r[0] = Ref{200, 1, FMT_INT32, 16};
    add.r[1] = Ref{201, 1, FMT_INT32, 16};
    add.r[3] = Ref{202, 1, FMT_INT32, 16};
    return {encode(dma(DMA_LOAD, 0, 0, 200)), encode(dma(DMA_LOAD, 1, 0, 201)), encode(add),
            encode(dma(DMA_STORE, 1, 0, 202, WAIT_VEC)), encode(OpHeader{OPC_COMMIT})};
  }

  // copies the pinned weights to offset 0x1000 of the data entry
  static std::vector<OpLine> inference_read() {
    return {encode(dma(DMA_LOAD, 1, 0, 3100)), encode(dma(DMA_STORE, 0, 0x1000, 3100, WAIT_DMA)),
            encode(OpHeader{OPC_END})};
  }

  void set_program(uint64_t addr, const std::vector<OpLine>& ops) {
    for (size_t i = 0; i < ops.size(); i++) m.mem.write(addr + 64 * i, ops[i].data(), 64);
  }
  void set_train_program(const std::vector<OpLine>& ops) {
    set_program(kTrainProg, ops);
    train_ops = uint16_t(ops.size());
  }
  void set_infer_program(const std::vector<OpLine>& ops) {
    set_program(kInferProg, ops);
    infer_ops = uint16_t(ops.size());
  }

  // writes the descriptor at the tail slot and rings the doorbell
  uint64_t submit(Class cls, uint16_t flags = 1, std::array<uint32_t, 8> args = {}) {
    const Ring& rg = m.ring[cls];
    uint64_t slot = rg.slot_addr(rg.tail);
    Descriptor d;
    d.prog_line = cls == CLS_TRAIN ? kTrainLine : kInferLine;
    d.preload_ops = cls == CLS_TRAIN ? train_ops : infer_ops;
    d.preload_addr = cls == CLS_TRAIN ? kTrainProg : kInferProg;
    d.flags = flags;
    d.args = args;
    d.status = 0xDEADBEEF;
    auto bytes = encode(d);
    m.mem.write(slot, bytes.data(), 64);
    uint32_t base = cls == CLS_TRAIN ? reg::TRAIN_RING : reg::INFER_RING;
    write(base + reg::RING_TAIL, (rg.tail + 1) & rg.ptr_mask());
    return slot;
  }

  uint32_t status_at(uint64_t slot) { return m.mem.read32(slot + 56); }
  uint32_t weight(uint64_t base, uint32_t i) { return m.mem.read32(base + 4 * i); }

  uint16_t train_ops = 0;
  uint16_t infer_ops = 0;
};

constexpr uint32_t kNone = 0xFFFF0000;

void test_registers() {
  Bench b;
  Model& m = b.m;
  CHECK_EQ(b.read(reg::ID), 0x534E5231);
  CHECK_EQ(b.read(reg::BUILD), 0x000C0408);
  CHECK_EQ(Model(kLargeBuild).reg_read(reg::BUILD).data, 0x000F1020);

  // unlisted offsets
  CHECK(m.reg_read(0x00C).slverr);
  CHECK_EQ(m.reg_read(0x00C).data, 0);
  CHECK(m.reg_write(0x00C, 1).slverr);
  CHECK(m.reg_read(0x2D8).slverr);
  CHECK(m.reg_read(0x2E4).slverr);
  CHECK(m.reg_read(0x118).slverr);
  CHECK(m.reg_read(0x130).slverr);
  CHECK(m.reg_read(0x074).slverr);
  CHECK(!m.reg_read(0x2D4).slverr);
  CHECK(!m.reg_read(reg::INFER_LATENCY_MAX).slverr);
  CHECK_EQ(b.read(reg::VERSION), 0x100);
  CHECK_EQ(b.read(reg::TRAIN_CTX), 0xFFFF);
  CHECK_EQ(b.read(reg::TRAIN_CTX + 8), 0xFFFF);
  b.write(reg::STATS_FREEZE, 3);
  CHECK_EQ(b.read(reg::STATS_FREEZE), 1);
  b.write(reg::STATS_FREEZE, 0);
  CHECK(!m.reg_read(reg::STATS_CLEAR).slverr);
  CHECK(!m.reg_write(reg::ID, 5).slverr);
  CHECK_EQ(b.read(reg::ID), 0x534E5231);

  // partial strobes and the read-only low bits of a ring base
  b.write(reg::CFG_LR, 0x11223344);
  CHECK(!m.reg_write(reg::CFG_LR, 0xAABBCCDD, 0x4).slverr);
  CHECK_EQ(b.read(reg::CFG_LR), 0x11BB3344);
  CHECK_EQ(b.read(reg::TRAIN_RING + reg::RING_BASE_LO), kTrainRing);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_SIZE), 1);
  b.write(reg::INFER_RING + reg::RING_BASE_LO, 0x303F);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_BASE_LO), 0x3000);
  b.write(reg::INFER_RING + reg::RING_BASE_LO, uint32_t(kInferRing));
  b.write(reg::INFER_RING + reg::RING_SIZE, 13);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_SIZE), 1);

  // a ring holds at most 2^s jobs, and base writes wait for an empty ring
  b.write(reg::INFER_RING + reg::RING_TAIL, 3);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_TAIL), 0);
  b.write(reg::INFER_RING + reg::RING_TAIL, 2);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_TAIL), 2);
  b.write(reg::INFER_RING + reg::RING_BASE_LO, 0x8000);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_BASE_LO), kInferRing);
  b.write(reg::INFER_RING + reg::RING_TAIL, 0);
  b.write(reg::INFER_RING + reg::RING_SIZE, 3);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_SIZE), 3);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_HEAD), 0);

  // nothing to start on empty rings
  CHECK(!m.start_job(CLS_TRAIN));
  CHECK(!m.start_job(CLS_INFER));
  CHECK(!m.run_job(CLS_TRAIN));

  // the high word of a counter is latched by the low word read
  m.stats[STAT_BYTES_LOADED] = 0x100000005ull;
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED), 5);
  m.stats[STAT_BYTES_LOADED] = 0x200000000ull;
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED + 4), 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED), 0);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED + 4), 2);
  b.write(reg::STATS_CLEAR, 1);

  // tensor table programming results
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, 0x400010, 0, 64), TT_BAD);
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, 0x400000, 0, 0), TT_BAD);
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, 0x400000, 0, 100), TT_BAD);
  CHECK_EQ(b.program_entry(2, TT_KIND_VERSIONED, 0x400000, 0x400020, 64), TT_BAD);
  CHECK_EQ(b.program_entry(2, 3, 0x400000, 0, 64), TT_BAD);
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, kTrainRing + 192, 0, 64), TT_OVERLAP);
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, kTrainRing + 256, 0, 64), TT_OK);
  CHECK_EQ(b.program_entry(2, TT_KIND_SCRATCH, kWeight1 + 4032, 0, 64), TT_OVERLAP);
  CHECK_EQ(b.program_entry(2, TT_KIND_VERSIONED, 0x400000, 0x400040, 128), TT_OVERLAP);
  CHECK_EQ(b.program_entry(2, TT_KIND_VERSIONED, 0x400000, 0x400080, 128), TT_OK);
  CHECK_EQ(b.program_entry(1, TT_KIND_VERSIONED, kWeight0, kWeight1, 8192), TT_OK);  // itself
  CHECK_EQ(b.program_entry(2, TT_KIND_INVALID, 0x10, 0, 0), TT_OK);
  CHECK_EQ(m.tt[2].kind, TT_KIND_INVALID);

  // ERR_INFO clears on any write, IRQ_STATUS is write-one-to-clear
  m.reg_write(reg::ERR_INFO, 0, 0);
  CHECK_EQ(b.read(reg::ERR_INFO), 0);
  CHECK(!m.irq());
}

void test_commit_and_pin() {
  Bench b;
  Model& m = b.m;
  b.write(reg::CFG_LR, 0x1234);
  uint64_t t0 = b.submit(CLS_TRAIN);
  uint64_t i0 = b.submit(CLS_INFER);

  // the inference job starts before the training commit, so it pins version 0
  CHECK(m.start_job(CLS_TRAIN));
  CHECK_EQ(b.read(reg::ACT_LR), 0x1234);
  b.write(reg::CFG_LR, 0x9999);
  CHECK(m.start_job(CLS_INFER));
  CHECK_EQ(b.read(reg::STATE), 0x7);
  CHECK_EQ(b.program_entry(5, TT_KIND_SCRATCH, 0x500000, 0, 64), TT_BUSY);
  CHECK(m.run_job(CLS_TRAIN));
  CHECK_EQ(b.read(reg::ACT_LR), 0x1234);
  CHECK_EQ(b.status_at(t0), kNone | OUT_COMMITTED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);
  CHECK_EQ(b.read(reg::TT_DIRTY_LO), 0);
  CHECK_EQ(b.weight(kWeight1, 3), 3005);
  CHECK_EQ(b.weight(kWeight0, 3), 5);
  CHECK(m.run_job(CLS_INFER));
  CHECK_EQ(b.status_at(i0), kNone | OUT_DONE);
  CHECK_EQ(b.weight(kData + 0x1000, 3), 5);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_INFER_DONE | IRQ_TRAIN_COMMITTED);
  CHECK(m.irq());
  b.write(reg::IRQ_STATUS, IRQ_INFER_DONE);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_TRAIN_COMMITTED);
  CHECK_EQ(b.read(reg::TRAIN_RING + reg::RING_HEAD), 1);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_HEAD), 1);
  CHECK_EQ(b.read(reg::STATE), 0);

  // second step reads version 1 and writes version 0, an inference after it sees the new set
  uint64_t t1 = b.submit(CLS_TRAIN);
  uint64_t i1 = b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.read(reg::ACT_LR), 0x9999);
  CHECK_EQ(b.status_at(t1), kNone | OUT_COMMITTED);
  CHECK_EQ(b.status_at(i1), kNone | OUT_DONE);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 0);
  CHECK_EQ(b.weight(kWeight0, 3), 6005);
  CHECK_EQ(b.weight(kData + 0x1000, 3), 6005);
  CHECK_EQ(b.read(reg::INFER_RING + reg::RING_HEAD), 2);  // index 0, wrap bit set
  CHECK_EQ(m.completed.size(), 4);

  // statistics: two commits, 64 bytes on each of 6 loads and 4 stores
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_COMMITS), 2);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_DISCARDS), 0);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_TRAIN), 2);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 2);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED), 6 * 64);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED + 4), 0);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_STORED), 4 * 64);
  b.write(reg::STATS_CLEAR, 0);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_COMMITS), 0);

  // doorbell order: two inference jobs queued behind a training job
  uint64_t t2 = b.submit(CLS_TRAIN);
  uint64_t i2 = b.submit(CLS_INFER);
  uint64_t i3 = b.submit(CLS_INFER);
  m.run_all();
  CHECK_EQ(b.status_at(t2), kNone | OUT_COMMITTED);
  CHECK_EQ(b.status_at(i2), kNone | OUT_DONE);
  CHECK_EQ(b.status_at(i3), kNone | OUT_DONE);
  CHECK_EQ(b.weight(kData + 0x1000, 3), 9005);
  CHECK(m.completed[4].cls == CLS_TRAIN);
  CHECK(m.completed[6].cls == CLS_INFER);

  // the committed bit returns to 0 and a new pin must follow it
  uint64_t t3 = b.submit(CLS_TRAIN);
  uint64_t i4 = b.submit(CLS_INFER);
  m.run_all();
  CHECK_EQ(b.status_at(t3), kNone | OUT_COMMITTED);
  CHECK_EQ(b.status_at(i4), kNone | OUT_DONE);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 0);
  CHECK_EQ(b.weight(kData + 0x1000, 3), 12005);
}

void test_abort() {
  Bench b;
  Model& m = b.m;

  // abort seen before the flip: committed bits and regions unchanged
  uint64_t t0 = b.submit(CLS_TRAIN);
  CHECK(m.start_job(CLS_TRAIN));
  b.write(reg::ABORT, 1);
  CHECK_EQ(b.read(reg::STATE), 0x11);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(t0), kNone | OUT_ABORTED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 0);
  CHECK_EQ(b.weight(kWeight0, 3), 5);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_TRAIN_UNCOMMITTED);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_DISCARDS), 1);
  CHECK_EQ(b.read(reg::STATE), 0);

  // abort after all ops but the commit, still before the flip
  uint64_t t1 = b.submit(CLS_TRAIN);
  m.start_job(CLS_TRAIN);
  m.request_abort(AbortTiming::kBeforeFlip, 4);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(t1), kNone | OUT_ABORTED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 0);
  CHECK_EQ(b.read(reg::TT_DIRTY_LO), 0);

  // abort in or after the flip has no effect
  uint64_t t2 = b.submit(CLS_TRAIN);
  m.start_job(CLS_TRAIN);
  m.request_abort(AbortTiming::kAfterFlip);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(t2), kNone | OUT_COMMITTED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);

  // an abort with no training job is ignored
  b.write(reg::ABORT, 1);
  CHECK(!m.abort_pending());

  // a preempted training job aborts without resuming
  uint64_t t3 = b.submit(CLS_TRAIN);
  uint64_t i3 = b.submit(CLS_INFER);
  m.start_job(CLS_TRAIN);
  m.start_job(CLS_INFER);
  b.write(reg::ABORT, 1);
  m.run_job(CLS_INFER);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(i3), kNone | OUT_DONE);
  CHECK_EQ(b.status_at(t3), kNone | OUT_ABORTED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);
  CHECK_EQ(b.weight(kData + 0x1000, 3), 3005);
}

OpLine bad_op() { return encode(OpHeader{0x55}); }

void test_errors() {
  Bench b;
  Model& m = b.m;

  // unknown opcode at op 2 of a training job
  auto prog = Bench::training_step();
  prog[2] = bad_op();
  b.set_train_program(prog);
  uint64_t t0 = b.submit(CLS_TRAIN, 0);
  m.run_all();
  CHECK_EQ(b.status_at(t0), 0x00020000u | (ERR_BAD_OP << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::ERR_INFO), 0x00020000u | ERR_BAD_OP);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_ERROR);
  CHECK_EQ(b.read(reg::TT_DIRTY_LO), 0);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_DISCARDS), 1);
  b.write(reg::ERR_INFO, 0);
  b.write(reg::IRQ_STATUS, 0xF);

  // COMMIT in an inference program, class 1 in ERR_INFO
  b.set_infer_program({encode(OpHeader{OPC_COMMIT})});
  uint64_t i0 = b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.status_at(i0), (ERR_CLASS << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::ERR_INFO), 0x100u | ERR_CLASS);

  // a read error in an inference job leaves training untouched
  b.set_train_program(Bench::training_step());
  b.set_infer_program(Bench::inference_read());
  uint64_t t1 = b.submit(CLS_TRAIN);
  uint64_t i1 = b.submit(CLS_INFER);
  m.start_job(CLS_TRAIN);
  m.start_job(CLS_INFER);
  m.inject_error(kWeight0, 16, Dir::kRead);
  m.run_job(CLS_INFER);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(i1), (1u << 6) | (ERR_RD_RESP << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::STEP_FLAGS), SF_INFER_RD_ERR);
  CHECK_EQ(b.status_at(t1), kNone | OUT_COMMITTED);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_ERROR | IRQ_INFER_DONE | IRQ_TRAIN_COMMITTED);

  // a late write error on the shadow store discards the step
  uint64_t t2 = b.submit(CLS_TRAIN);
  m.inject_error(kWeight0, 64, Dir::kWrite);
  m.run_all();
  CHECK_EQ(b.status_at(t2), 0x00030000u | (1u << 5) | (ERR_WR_RESP << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);
  CHECK_EQ(b.read(reg::STEP_FLAGS), SF_TRAIN_WR_ERR | SF_INFER_RD_ERR);

  // a saturating GRAD op makes the commit discard
  prog = Bench::training_step();
  VecOp scale;
  scale.hdr.subop = VEC_SCALE;
  scale.hdr.flags = FLAG_GRAD;
  scale.rows = 1;
  scale.cols = kCols;
  scale.r[0] = Ref{202, 1, FMT_INT32, 16};
  scale.r[3] = Ref{203, 1, FMT_INT16, 16};
  scale.c0 = 2 * 65536;  // 2 (2000 i + 5) passes 32767 from i = 9
  prog.insert(prog.begin() + 3, encode(scale));
  b.set_train_program(prog);
  uint64_t t3 = b.submit(CLS_TRAIN);
  m.run_all();
  CHECK_EQ(b.status_at(t3), kNone | (1u << 4) | OUT_DISCARDED);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);
  CHECK_EQ(b.read(reg::STEP_FLAGS), SF_STEP_INVALID | SF_INFER_RD_ERR);

  // END in a training job drops the dirty entries
  prog = Bench::training_step();
  prog[4] = encode(OpHeader{OPC_END});
  b.set_train_program(prog);
  b.write(reg::IRQ_STATUS, 0xF);
  uint64_t t4 = b.submit(CLS_TRAIN);
  m.run_all();
  CHECK_EQ(b.status_at(t4), kNone | OUT_DONE);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 2);
  CHECK_EQ(b.read(reg::TT_DIRTY_LO), 0);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_TRAIN_UNCOMMITTED);

  // preload outside the window writes nothing
  b.set_train_program(Bench::training_step());
  std::memset(&m.spad[kTrainLine * 64], 0x00, 64);
  b.write(reg::CFG_TWIN_LIMIT, kTrainLine + 4);
  uint64_t t5 = b.submit(CLS_TRAIN);
  m.run_all();
  CHECK_EQ(b.status_at(t5), (ERR_PRELOAD << 8) | OUT_ERROR | 0xFFFF0000u);
  CHECK_EQ(m.spad[kTrainLine * 64], 0);
  b.write(reg::CFG_TWIN_LIMIT, 2048);

  // descriptor fetch error
  uint64_t t6 = b.submit(CLS_TRAIN);
  m.inject_error(t6, 64, Dir::kRead);
  b.write(reg::IRQ_STATUS, 0xF);
  m.run_all();
  CHECK_EQ(b.status_at(t6), 0xFFFF0000u | (1u << 6) | (ERR_DESC << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::IRQ_STATUS), IRQ_ERROR);

  // status write error: the head still moves and ERR_INFO shows ERR_DESC
  uint64_t t7 = b.submit(CLS_TRAIN, 0);
  m.inject_error(t7 + 56, 4, Dir::kWrite);
  uint32_t head = b.read(reg::TRAIN_RING + reg::RING_HEAD);
  m.run_all();
  CHECK_EQ(b.status_at(t7), 0xDEADBEEF);
  CHECK_EQ(b.read(reg::TRAIN_RING + reg::RING_HEAD), (head + 1) & 7);
  CHECK_EQ(b.read(reg::ERR_INFO), 0xFFFF0000u | ERR_DESC);
  CHECK_EQ(b.read(reg::TT_COMMITTED_LO), 0);
}

void test_loops() {
  Bench b;
  Model& m = b.m;

  // body at op 1 stores line 3100 at data offset 0x2000 + arg 0
  DmaOp store = Bench::dma(DMA_STORE, 0, 0x2000, 3100, WAIT_LOAD);
  store.mflags |= DMA_MF_ARG;
  LoopOp inner;
  inner.hdr.subop = 0;
  inner.target = 1;
  inner.count = 2;
  inner.step[0] = 64;
  LoopOp outer = inner;
  outer.hdr.subop = 1;
  b.set_infer_program({encode(Bench::dma(DMA_LOAD, 0, 0, 3100)), encode(store), encode(inner),
                       encode(outer), encode(OpHeader{OPC_END})});
  for (uint32_t i = 0; i < 8; i++) m.mem.write32(kData + 0x2000 + 64 * i, 0xCAFE);
  uint64_t i0 = b.submit(CLS_INFER, 0, {0, 0, 0, 0, 0, 0, 0, 0});
  m.run_all();
  CHECK_EQ(b.status_at(i0), kNone | OUT_DONE);

  // stores with arg 0 = 0, 64, 192 and 256
  CHECK_EQ(m.mem.read32(kData + 0x2000 + 4), 1000);
  CHECK_EQ(m.mem.read32(kData + 0x2040 + 4), 1000);
  CHECK_EQ(m.mem.read32(kData + 0x2080), 0xCAFE);
  CHECK_EQ(m.mem.read32(kData + 0x20C0 + 4), 1000);
  CHECK_EQ(m.mem.read32(kData + 0x2100 + 4), 1000);
  CHECK_EQ(m.mem.read32(kData + 0x2140), 0xCAFE);
  CHECK_EQ(m.completed.back().ops, 1 + 4 + 4 + 2 + 1);

  // a negative argument from the descriptor, and a count of zero
  b.set_infer_program({encode(Bench::dma(DMA_LOAD, 0, 0, 3100)), encode(store),
                       encode(OpHeader{OPC_END})});
  uint64_t i1 = b.submit(CLS_INFER, 0, {uint32_t(-0x1000), 0, 0, 0, 0, 0, 0, 0});
  m.mem.write32(kData + 0x1000, 0);
  m.run_all();
  CHECK_EQ(b.status_at(i1), kNone | OUT_DONE);
  CHECK_EQ(m.mem.read32(kData + 0x1004), 1000);
  inner.count = 0;
  b.set_infer_program({encode(inner)});
  uint64_t i2 = b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.status_at(i2), (ERR_BAD_OP << 8) | OUT_ERROR);
}

void test_statistics() {
  Bench b;
  Model& m = b.m;

  // reset values and the unlisted offsets of the statistics range
  CHECK_EQ(b.read(reg::VERSION), 0x100);
  CHECK_EQ(b.read(reg::TRAIN_CTX), kNoOpIndex);
  CHECK_EQ(b.read(reg::INFER_CTX), kNoOpIndex);
  CHECK_EQ(b.read(reg::TRAIN_LOOP), 0);
  CHECK_EQ(b.read(reg::STATS_FREEZE), 0);
  for (uint32_t off = reg::STATS + 8 * STAT_COUNT; off < reg::STATS_CLEAR + 4; off += 4) {
    const bool listed = off == reg::INFER_LATENCY_MAX || off == reg::STATS_FREEZE || off == reg::STATS_CLEAR;
    CHECK_EQ(m.reg_read(off).slverr, !listed);
    CHECK_EQ(m.reg_write(off, 0).slverr, !listed);
  }
  CHECK(!m.reg_read(reg::STATS + 8 * STAT_COUNT - 4).slverr);

  // a preemption, jobs of both classes
  uint64_t t0 = b.submit(CLS_TRAIN);
  uint64_t i0 = b.submit(CLS_INFER);
  CHECK(m.start_job(CLS_TRAIN));
  CHECK_EQ(b.read(reg::TRAIN_CTX), 0);
  CHECK(m.start_job(CLS_INFER));
  m.run_job(CLS_INFER);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(t0), kNone | OUT_COMMITTED);
  CHECK_EQ(b.status_at(i0), kNone | OUT_DONE);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_PREEMPTIONS), 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_TRAIN), 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 1);
  CHECK_EQ(b.read(reg::TRAIN_CTX), 4);  // the COMMIT
  CHECK_EQ(b.read(reg::INFER_CTX), 2);  // the END

  // an error inside a loop body leaves the counter busy
  LoopOp loop;
  loop.hdr.subop = 0;
  loop.target = 2;
  loop.count = 3;
  b.set_infer_program({encode(loop), encode(OpHeader{OPC_END}), bad_op()});
  uint64_t i1 = b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.status_at(i1), 0x00020000u | (ERR_BAD_OP << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::INFER_CTX), 0x10002u);
  CHECK_EQ(b.read(reg::INFER_LOOP), 1);
  CHECK_EQ(b.read(reg::TRAIN_CTX), 4);

  // frozen counters hold, a clear still clears
  b.write(reg::STATS_FREEZE, 1);
  CHECK_EQ(b.read(reg::STATS_FREEZE), 1);
  b.set_infer_program(Bench::inference_read());
  b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 2);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_STORED), 2 * 64);
  b.write(reg::STATS_CLEAR, 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 0);
  b.write(reg::STATS_FREEZE, 0);
  b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_LOADED), 64);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_BYTES_STORED), 64);

  // a failed preload leaves no op index
  b.write(reg::INF_WIN_LIMIT, kInferLine + 1);
  uint64_t i2 = b.submit(CLS_INFER, 0);
  m.run_all();
  CHECK_EQ(b.status_at(i2), 0xFFFF0000u | (ERR_PRELOAD << 8) | OUT_ERROR);
  CHECK_EQ(b.read(reg::INFER_CTX), kNoOpIndex);
  CHECK_EQ(b.read(reg::INFER_LOOP), 0);

  // under a training job a failed preload is a preemption, a failed fetch is not
  b.write(reg::STATS_CLEAR, 1);
  uint64_t t1 = b.submit(CLS_TRAIN);
  uint64_t i3 = b.submit(CLS_INFER, 0);
  uint64_t i4 = b.submit(CLS_INFER, 0);
  m.inject_error(i4, 64, Dir::kRead);
  CHECK(m.start_job(CLS_TRAIN));
  CHECK(m.start_job(CLS_INFER));
  m.run_job(CLS_INFER);
  CHECK(m.start_job(CLS_INFER));
  m.run_job(CLS_INFER);
  m.run_job(CLS_TRAIN);
  CHECK_EQ(b.status_at(i3), 0xFFFF0000u | (ERR_PRELOAD << 8) | OUT_ERROR);
  CHECK_EQ(b.status_at(i4), 0xFFFF0000u | (1u << 6) | (ERR_DESC << 8) | OUT_ERROR);
  CHECK_EQ(b.status_at(t1), kNone | OUT_COMMITTED);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_PREEMPTIONS), 1);
  CHECK_EQ(b.read(reg::STATS + 8 * STAT_JOBS_INFER), 2);
}

}  // namespace

void test_top() {
  test_registers();
  test_commit_and_pin();
  test_abort();
  test_errors();
  test_loops();
  test_statistics();
}

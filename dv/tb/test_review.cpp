#include <cstdio>

#include "tests.h"

namespace tb {

namespace {

uint32_t entry_bit(unsigned entry) { return 1u << entry; }

// Cycle of the first write address into [lo, hi) at or after from_cycle, or 0.
uint64_t first_write(const Harness& h, uint64_t lo, uint64_t hi, uint64_t from_cycle = 0) {
  for (const auto& aw : h.env.mem.aw_log()) {
    if (aw.cycle >= from_cycle && aw.addr < hi && aw.addr + 16ull * aw.beats > lo) return aw.cycle;
  }
  return 0;
}

// Bus hooks set by a test are put back when it returns, so no callback
// outlives the locals it captured.
struct HookGuard {
  explicit HookGuard(Env& env) : env_(env), address_(env.mem.on_address), cycle_(env.on_cycle) {}
  ~HookGuard() {
    env_.mem.on_address = address_;
    env_.on_cycle = cycle_;
  }
  Env& env_;
  std::function<void(const BurstRecord&)> address_;
  std::function<void()> cycle_;
};

uint64_t spad_byte_count(unsigned rows, unsigned row_bytes) { return uint64_t{rows} * row_bytes; }

}  // namespace

// DMA RELOAD BEHIND A HELD STORE
// Each class stores a chunk to a scratch entry, reloads it with the DMA wait
// bit while the write responses are held for 3,000 cycles, adds a second
// chunk and stores the sum. The memory applies a write only at its B
// response, so a reload that overtakes the store reads the stale bytes.
SNR_TEST(review_dma_reload, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  const uint16_t rows = 16, row = 64;
  uint64_t spill_lo = 0, spill_hi = 0;
  unsigned reloads = 0;
  uint64_t reload_addr = 0;
  bool reload_now = false;
  std::vector<std::string> overtakes;
  const auto previous = h.env.mem.on_address;
  h.env.mem.on_address = [&](const BurstRecord& burst) {
    if (previous) previous(burst);
    if (burst.write || burst.addr >= spill_hi || burst.addr + 16ull * burst.beats <= spill_lo) return;
    ++reloads;
    reload_now = true;
    reload_addr = burst.addr;
  };
  // Checked after the edge, so a B taken in the same cycle as the AR counts as answered.
  h.env.on_cycle = [&] {
    if (!reload_now) return;
    reload_now = false;
    if (h.env.mem.writes_outstanding() > 0 && overtakes.size() < 4) {
      overtakes.push_back("reload burst " + hex32(reload_addr) + " at cycle " + std::to_string(h.env.cycle()) + " with " +
                          std::to_string(h.env.mem.writes_outstanding()) + " write bursts unanswered");
    }
  };

  for (unsigned cls = SNR_CLASS_TRAIN; cls <= SNR_CLASS_INFER; ++cls) {
    const std::string name = cls == SNR_CLASS_TRAIN ? "training" : "inference";
    const uint32_t base = cls == SNR_CLASS_TRAIN ? layout.train_data : layout.infer_data;
    const uint32_t l0 = base, l1 = base + rows, l2 = base + 2 * rows, l3 = base + 3 * rows;
    const uint64_t x = 0x30000 + 0x4000ull * cls, y = x + 0x1000;
    const uint64_t spill = 0x30000 + 0x4000ull * cls, result = spill + 0x2000;
    h.mem_load(kScratch0 + x, matrix(h.rng, rows, 32, SNR_FMT_INT16, -1000, 1000, row));
    h.mem_load(kScratch0 + y, matrix(h.rng, rows, 32, SNR_FMT_INT16, -1000, 1000, row));
    h.mem_load(kScratch1 + spill, random_bytes(h.rng, spad_byte_count(rows, row)));
    spill_lo = kScratch1 + spill;
    spill_hi = spill_lo + spad_byte_count(rows, row);
    h.env.mem.add_delay(spill_lo, spill_hi, 0, 3000);

    Program p;
    p.load(0, kEntryIn, x, row, row, rows, l0, 1);
    p.load(0, kEntryIn, y, row, row, rows, l1, 1);
    p.store(kWaitDma, kEntryOut, spill, row, row, rows, l0, 1);
    p.load(kWaitDma, kEntryOut, spill, row, row, rows, l2, 1);
    VecArgs add;
    add.fn = SNR_VEC_ADD;
    add.rows = rows;
    add.cols = 32;
    add.r[0] = ref(l2, 1, SNR_FMT_INT16, 8);
    add.r[1] = ref(l1, 1, SNR_FMT_INT16, 8);
    add.r[3] = ref(l3, 1, SNR_FMT_INT16, 8);
    p.vec(kWaitDma, add);
    p.store(kWaitVec, kEntryOut, result, row, row, rows, l3, 1);
    p.end();

    reloads = 0;
    const uint64_t slot = run_program(h, cls, p, cls == SNR_CLASS_TRAIN ? layout.train_prog : layout.infer_prog,
                                      cls == SNR_CLASS_TRAIN ? kTrainImage : kInferImage, 400000);
    h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + " reload job");
    h.expect(reloads > 0, name + ": the reload issued no read burst");
    h.compare_region({kScratch1 + result, kScratch1 + result + spad_byte_count(rows, row), name + " sum of the reloaded chunk"});
    h.env.mem.clear_delays();
  }
  for (const auto& text : overtakes) h.expect(false, "read overtook the earlier store: " + text);
  h.finish();
}

// ABORT DURING A LONG TRAINING GEMM
// The GEMM (M = N = 8, K = 4,096, one tile of about 4,096 cycles) has just
// started when the abort lands. The queued step loads new data into the
// lines the aborted GEMM writes and must match the model.
SNR_TEST(review_abort_long_gemm, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  const uint16_t k = 4096, a_lines = 128, b_lines = 64;
  const uint32_t la = layout.train_data, lb = la + 8 * a_lines, lc = lb + 8 * b_lines;
  h.mem_load(kScratch0 + 0x10000, random_elems(h.rng, 8 * k, SNR_FMT_INT16, -200, 200));
  h.mem_load(kScratch0 + 0x20000, random_elems(h.rng, 8 * k, SNR_FMT_INT8, -128, 127));
  h.mem_load(kScratch0 + 0x28000, matrix(h.rng, 8, 32, SNR_FMT_INT16, -200, 200, 64));
  h.mem_load(kScratch0 + 0x29000, matrix(h.rng, 32, 8, SNR_FMT_INT16, -200, 200, 16));
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry) {
    h.mem_load(versioned_base(entry, 0), random_bytes(h.rng, kVersionedSize));
    h.mem_load(versioned_base(entry, 1), random_bytes(h.rng, kVersionedSize));
  }

  Program first;
  first.load(0, kEntryIn, 0x10000, k * 2, k * 2, 8, la, a_lines);
  first.load(0, kEntryIn, 0x20000, k, k, 8, lb, b_lines);
  first.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 1, la, 1);
  GemmArgs big;
  big.mode = SNR_GEMM_ABT;
  big.m = 8;
  big.n = 8;
  big.k = k;
  big.m0 = 1;
  big.out_fmt = SNR_FMT_INT16;
  big.out_shift = 14;
  big.a = ref(la, a_lines, SNR_FMT_INT16);
  big.b = ref(lb, b_lines, SNR_FMT_INT8, 2);
  big.c = ref(lc, 1, SNR_FMT_INT16);
  const unsigned gemm_op = first.gemm(kWaitDma, big);
  first.store(kWaitGemm, kEntryWork, 0, 16, 16, 8, lc, 1);
  first.commit();

  // The next step loads its activations into the aborted GEMM's output lines.
  Program second;
  second.load(0, kEntryIn, 0x28000, 64, 64, 8, lc, 1);
  second.load(0, kEntryIn, 0x29000, 16, 16, 32, la, 1);
  GemmArgs small;
  small.mode = SNR_GEMM_AB;
  small.m = 8;
  small.n = 8;
  small.k = 32;
  small.m0 = 1;
  small.out_fmt = SNR_FMT_INT16;
  small.out_shift = 8;
  small.a = ref(lc, 1, SNR_FMT_INT16);
  small.b = ref(la, 1, SNR_FMT_INT16);
  small.c = ref(lb, 1, SNR_FMT_INT16);
  second.gemm(kWaitDma, small);
  second.store(kWaitGemm, kEntryOut, 0x28000, 16, 16, 8, lb, 1);
  second.store(0, kEntryOut, 0x29000, 64, 64, 8, lc, 1);
  second.store(0, kEntryWork, 0, 16, 16, 8, lb, 1);
  second.commit();

  h.mem_load(kTrainImage, first.image());
  h.mem_load(kTrainImage + 0x4000, second.image());
  h.note_program("training program", first);
  h.note_program("queued training program", second);
  const uint64_t slot1 = h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(first.size()), kTrainImage, true));
  const uint64_t slot2 =
      h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(second.size()), kTrainImage + 0x4000, true));
  h.doorbell(SNR_CLASS_TRAIN);

  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) >= 64; }, 2000000, "the K = 4096 GEMM to start");
  const uint64_t busy_at_abort = h.unit_busy(SNR_UNIT_GEMM);
  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, gemm_op);
  h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  const uint64_t abort_cycle = h.last_write_cycle();
  h.wait_head(SNR_CLASS_TRAIN, 1, 2000000);
  h.model.run_job(snr::CLS_TRAIN);
  h.wait_jobs(2000000);
  h.model.run_all();

  h.note("GEMM busy " + std::to_string(busy_at_abort) + " cycles when the abort was written");
  h.expect(busy_at_abort < 2048, "the abort landed in the first half of the tile");
  h.expect_status(slot1, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted step");
  h.expect_status(slot2, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step queued behind the abort");
  const uint64_t status1 = first_write(h, slot1 + SNR_DESC_STATUS_OFFSET, slot1 + SNR_DESC_STATUS_OFFSET + 4, abort_cycle);
  h.expect(status1 != 0, "status write of the aborted step seen");
  const uint64_t work_store = first_write(h, versioned_base(kEntryWork, 1), versioned_base(kEntryWork, 1) + 128, abort_cycle);
  h.expect(work_store == 0 || work_store > status1, "no working-copy store of the aborted step");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), entry_bit(kEntryWork), "committed bits: only the queued step's tensor");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits");
  // The aborted GEMM still writes the tile it was running, which the model,
  // running the abort before the GEMM, does not count.
  h.expect_eq(h.stat(SNR_STAT_TILES), 2, "tiles written: the aborted tile and the queued step's tile");
  h.finish(false);
}

// ABORT OF A SHADOW STORE BETWEEN BURSTS
// Write responses of the master shadow are held, so the store has 16 bursts
// open and waits for a slot when the abort lands. No dirty bit may survive
// the abort, and a later COMMIT flips only what its own step wrote.
SNR_TEST(review_abort_store, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  const uint32_t line = layout.train_data;
  const uint64_t shadow = versioned_base(kEntryMaster, 1);
  h.mem_load(kScratch0 + 0x30000, random_bytes(h.rng, 0x4000));
  h.mem_load(kScratch0 + 0x34000, random_bytes(h.rng, 0x400));
  h.mem_load(kScratch0 + 0x38000, random_bytes(h.rng, 0x4000));
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry) {
    h.mem_load(versioned_base(entry, 0), random_bytes(h.rng, kVersionedSize));
    h.mem_load(versioned_base(entry, 1), random_bytes(h.rng, kVersionedSize));
  }

  Program aborted;
  aborted.load(0, kEntryIn, 0x30000, 1024, 1024, 16, line, 16);
  const unsigned store_op = aborted.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 16, line, 16);
  aborted.commit();
  Program other;
  other.load(0, kEntryIn, 0x34000, 1024, 1024, 1, line + 512, 16);
  other.store(kWaitDma, kEntryWork, 0, 1024, 1024, 1, line + 512, 16);
  other.commit();
  Program rewrite;
  rewrite.load(0, kEntryIn, 0x38000, 1024, 1024, 16, line, 16);
  rewrite.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 16, line, 16);
  rewrite.commit();

  h.mem_load(kTrainImage, aborted.image());
  h.mem_load(kTrainImage + 0x4000, other.image());
  h.note_program("training program", aborted);
  const uint64_t slot1 = h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(aborted.size()), kTrainImage, true));
  const uint64_t slot2 =
      h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(other.size()), kTrainImage + 0x4000, true));
  h.env.mem.add_delay(shadow, shadow + 0x4000, 0, 1500);
  h.doorbell(SNR_CLASS_TRAIN);

  auto shadow_bursts = [&] {
    unsigned count = 0;
    for (const auto& aw : h.env.mem.aw_log()) count += aw.addr >= shadow && aw.addr < shadow + 0x4000;
    return count;
  };
  h.env.wait_until([&] { return shadow_bursts() >= 4; }, 1000000, "the shadow store to start");
  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, store_op);
  h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  const unsigned at_abort = shadow_bursts();
  h.wait_head(SNR_CLASS_TRAIN, 1, 2000000);
  const uint32_t dirty_after = h.reg_read(SNR_REG_TT_DIRTY_LO);
  h.model.run_job(snr::CLS_TRAIN);
  h.env.mem.clear_delays();
  h.wait_jobs(2000000);
  h.model.run_all();

  h.note(std::to_string(at_abort) + " of 64 shadow bursts sent when the abort was written, " +
         std::to_string(shadow_bursts()) + " in all");
  h.expect(at_abort < 64, "the abort landed inside the store");
  h.expect_status(slot1, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted store step");
  h.expect_status(slot2, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "following step");
  h.expect((dirty_after & entry_bit(kEntryMaster)) == 0, "master dirty bit after the abort, read " + hex32(dirty_after));
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), entry_bit(kEntryWork), "committed bits after a step that wrote only the working copy");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the following step");
  h.compare_region({versioned_base(kEntryMaster, 0), versioned_base(kEntryMaster, 0) + kVersionedSize, "committed master"});

  // A step that writes the master does flip it, over the partly written shadow.
  const uint64_t slot3 = run_program(h, SNR_CLASS_TRAIN, rewrite, layout.train_prog, kTrainImage, 2000000);
  h.expect_status(slot3, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step that rewrites the master");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), entry_bit(kEntryWork) | entry_bit(kEntryMaster), "committed bits at the end");
  // The bytes the aborted store moved are not in the model's DMA byte count.
  h.finish(false);
}

// READ ERROR ON A PREEMPTED TRAINING LOAD
// The ninth burst of a 128-burst training load answers SLVERR 1,500 cycles
// late, and the inference doorbell is written as soon as that burst is sent.
// The error therefore lands after the inference job has started and the
// load has been stopped, and ahead of the inference descriptor, because
// reads return in order.
SNR_TEST(review_preempted_read_error, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  const uint64_t src = kScratch0 + 0x40000, bad = src + 0x800;
  const uint32_t line = layout.train_data;
  h.mem_load(src, random_bytes(h.rng, 0x8000));
  h.mem_load(kScratch0 + 0x50000, random_bytes(h.rng, 0x100));
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry)
    h.mem_load(versioned_base(entry, 0), random_bytes(h.rng, kVersionedSize));
  h.env.mem.add_error(bad, bad + 16, true, false);
  h.env.mem.add_delay(bad, bad + 16, 1500, 0);
  h.model.inject_error(bad, 16, snr::Dir::kRead);

  Program train;
  const unsigned load_op = train.load(0, kEntryIn, 0x40000, 1024, 1024, 32, line, 16);
  train.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 1, line, 16);
  const unsigned commit_op = train.commit();
  Program infer;
  infer.load(0, kEntryIn, 0x50000, 64, 64, 4, layout.infer_data, 1);
  infer.store(kWaitDma, kEntryOut, 0x50000, 64, 64, 4, layout.infer_data, 1);
  infer.end();

  uint64_t error_cycle = 0;
  h.env.on_cycle = [&] {
    if (!error_cycle && h.env.mem.error_responses() > 0) error_cycle = h.env.cycle();
  };
  auto sent = [&](uint64_t lo, uint64_t hi) {
    for (const auto& ar : h.env.mem.ar_log()) {
      if (ar.addr >= lo && ar.addr < hi) return ar.cycle;
    }
    return uint64_t{0};
  };

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return sent(bad, bad + 16) != 0; }, 200000, "the burst that answers SLVERR");
  h.env.axil.set_max_delay(0);
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.env.axil.set_max_delay(3);
  const uint64_t doorbell = h.last_write_cycle();
  h.wait_jobs(2000000);

  h.model.start_job(snr::CLS_TRAIN);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);

  const uint64_t fetch = sent(kInferRing, kInferRing + (SNR_DESC_BYTES << kRingLog2));
  const uint64_t infer_status = first_write(h, job + SNR_DESC_STATUS_OFFSET, job + SNR_DESC_STATUS_OFFSET + 4);
  const uint64_t shadow_store = first_write(h, versioned_base(kEntryMaster, 1), versioned_base(kEntryMaster, 1) + 1024);
  h.note("SLVERR burst sent at cycle " + std::to_string(sent(bad, bad + 16)) + ", doorbell at " + std::to_string(doorbell) +
         ", descriptor fetch at " + std::to_string(fetch) + ", error response at " + std::to_string(error_cycle) +
         ", inference status at " + std::to_string(infer_status) + ", training shadow store at " + std::to_string(shadow_store));
  h.expect(fetch != 0 && fetch < error_cycle, "inference descriptor fetch sent before the error response");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job during the training read error");
  h.expect((h.status_word(job) & (SNR_STATUS_RD_ERR | SNR_STATUS_WR_ERR)) == 0, "inference status carries no error flag");
  h.expect((h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_INFER_RD_ERR) == 0, "STEP_FLAGS inference read error clear");

  // Whether the load has answered its stop when the error lands is not seen
  // at the ports. If it has, the step resumes and ends in error at COMMIT; if
  // not, the error fails the load and the step ends at once without resuming.
  // The model runs the step at once and fails the load, so the status word
  // and ERR_INFO are checked here and then left out.
  const uint32_t word = h.status_word(step);
  const unsigned op = (word & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  const bool resumed = shadow_store > infer_status;
  h.expect_eq(word & SNR_STATUS_OUTCOME_MASK, SNR_OUTCOME_ERROR, "training step outcome");
  h.expect_eq((word & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT, SNR_ERR_RD_RESP, "training step error code");
  h.expect(word & SNR_STATUS_RD_ERR, "read error flag in the training status word");
  h.expect((op == commit_op && resumed) || (op == load_op && shadow_store == 0),
           "training step ends at COMMIT after resuming or at the load without resuming, status " + hex32(word) +
               (resumed ? ", resumed" : ", not resumed"));
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), SNR_ERR_RD_RESP | op << SNR_ERR_INFO_OP_SHIFT, "ERR_INFO of the training step, class 0");
  std::printf("  training step ended at op %u (%s)\n", op, resumed ? "resumed, COMMIT" : "not resumed, the load");
  h.reg_write(SNR_REG_ERR_INFO, 0);
  h.exclude(step + SNR_DESC_STATUS_OFFSET, step + SNR_DESC_STATUS_OFFSET + 4);
  h.exclude(versioned_base(kEntryMaster, 1), versioned_base(kEntryMaster, 1) + kVersionedSize);
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the failed step");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the failed step");
  h.finish(false);
}

// GRADIENT SATURATION AHEAD OF THE OPTIMIZER
// A weight-gradient GEMM, or a vector op feeding it, saturates. With GRAD
// set the step must be discarded; without it the same step commits. The
// gradient scale is 2^-16, so the optimizer itself never saturates.
namespace {

enum class Saturating { kGemm, kVector };

struct GradStep {
  Program program;
  uint64_t grad_out;  // where the saturated values are stored, in the output entry
  unsigned grad_bytes;
  unsigned elem_bytes;
};

GradStep grad_step(const Layout& layout, Saturating where, bool grad) {
  GradStep s;
  Program& p = s.program;
  const uint16_t t = 16, d = 32, row = 64;
  const uint32_t count = d * d;
  const uint32_t lx = layout.train_data, ly = lx + t, lg = ly + t;
  const uint32_t lc = lg + t, lacc = lc + 2 * d, lm = lacc + 2 * d, lv = lm + 64, lw = lv + 64;
  const uint8_t flag = grad ? SNR_OPF_GRAD : 0;

  p.load(0, kEntryIn, 0x0000, row, row, t, lx, 1);
  p.load(0, kEntryIn, 0x2000, row, row, t, ly, 1);
  p.load(0, kEntryMaster, 0, count * 4, count * 4, 1, lm, 1);
  p.load(0, kEntryMomentum, 0, count * 4, count * 4, 1, lv, 1);

  GemmArgs g;
  g.mode = SNR_GEMM_ATB;
  g.m = d;
  g.n = d;
  g.k = t;
  g.out_fmt = SNR_FMT_INT32;
  g.a = ref(lx, 1, SNR_FMT_INT16);
  g.c = ref(lc, 2, SNR_FMT_INT32);
  if (where == Saturating::kGemm) {
    g.m0 = 16384;
    g.out_shift = 0;
    g.b = ref(ly, 1, SNR_FMT_INT16);
    p.gemm(kWaitDma, g, flag);
    s.grad_out = 0x10000;
    s.grad_bytes = d * 128;
    s.elem_bytes = 4;
    p.store(kWaitGemm, kEntryOut, s.grad_out, 128, 128, d, lc, 2);
  } else {
    VecArgs add;
    add.fn = SNR_VEC_ADD;
    add.rows = t;
    add.cols = d;
    add.r[0] = ref(lx, 1, SNR_FMT_INT16);
    add.r[1] = ref(ly, 1, SNR_FMT_INT16);
    add.r[3] = ref(lg, 1, SNR_FMT_INT16);
    p.vec(kWaitDma, add, flag);
    s.grad_out = 0x10000;
    s.grad_bytes = t * row;
    s.elem_bytes = 2;
    p.store(kWaitVec, kEntryOut, s.grad_out, row, row, t, lg, 1);
    // a GRAD GEMM that stays in range must not invalidate the step
    g.m0 = 1;
    g.out_shift = 8;
    g.b = ref(lg, 1, SNR_FMT_INT16);
    p.gemm(kWaitVec, g, SNR_OPF_GRAD);
  }

  OptArgs acc;
  acc.fn = SNR_OPT_ACC;
  acc.count = count;
  acc.r[0] = ref(lc, 0, SNR_FMT_INT32, 16);
  acc.r[1] = ref(lacc, 0, SNR_FMT_INT32, 16);
  p.opt(kWaitGemm, acc, SNR_OPF_FIRST);
  OptArgs update;
  update.fn = SNR_OPT_UPDATE;
  update.count = count;
  update.r[0] = ref(lacc, 0, SNR_FMT_INT32, 16);
  update.r[1] = update.r[3] = ref(lm, 0, SNR_FMT_INT32, 16);
  update.r[2] = update.r[4] = ref(lv, 0, SNR_FMT_INT32, 16);
  update.r[5] = ref(lw, 0, SNR_FMT_INT16, 12);
  p.opt(kWaitOpt, update);
  p.store(kWaitOpt, kEntryMaster, 0, count * 4, count * 4, 1, lm, 1);
  p.store(0, kEntryMomentum, 0, count * 4, count * 4, 1, lv, 1);
  p.store(0, kEntryWork, 0, count * 2, count * 2, 1, lw, 1);
  p.commit();
  return s;
}

// Counts stored elements at the positive or negative limit of their format.
unsigned at_limit(const Harness& h, uint64_t addr, unsigned bytes, unsigned elem_bytes) {
  unsigned count = 0;
  for (unsigned i = 0; i < bytes; i += elem_bytes) {
    uint32_t raw = 0;
    for (unsigned b = 0; b < elem_bytes; ++b) raw |= uint32_t{h.env.mem.byte(addr + i + b)} << (8 * b);
    const uint32_t max = elem_bytes == 4 ? 0x7FFFFFFFu : 0x7FFFu, min = elem_bytes == 4 ? 0x80000000u : 0x8000u;
    count += raw == max || raw == min;
  }
  return count;
}

}  // namespace

SNR_TEST(review_grad_saturation, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  h.config(q16(0.125), q16(0.875), 1);
  h.mem_load(kScratch0 + 0x0000, matrix(h.rng, 16, 32, SNR_FMT_INT16, -30000, 30000, 64));
  h.mem_load(kScratch0 + 0x2000, matrix(h.rng, 16, 32, SNR_FMT_INT16, -30000, 30000, 64));
  h.mem_load(versioned_base(kEntryMaster, 0), random_elems(h.rng, 1024, SNR_FMT_INT32, -16384, 16384));
  h.mem_load(versioned_base(kEntryMomentum, 0), random_elems(h.rng, 1024, SNR_FMT_INT32, -655, 655));

  struct Case {
    const char* name;
    Saturating where;
    bool grad;
  };
  const Case cases[] = {
      {"saturating GRAD GEMM", Saturating::kGemm, true},
      {"saturating GRAD vector add", Saturating::kVector, true},
      {"saturating GEMM without GRAD", Saturating::kGemm, false},
      {"saturating vector add without GRAD", Saturating::kVector, false},
  };
  uint32_t committed = 0;
  for (const auto& c : cases) {
    const GradStep s = grad_step(layout, c.where, c.grad);
    const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, s.program, layout.train_prog, kTrainImage, 2000000);
    const std::string name = c.name;
    h.expect(at_limit(h, kScratch1 + s.grad_out, s.grad_bytes, s.elem_bytes) > 0, name + ": the gradient saturated");
    const uint32_t word = h.status_word(slot);
    const uint32_t flags = h.reg_read(SNR_REG_STEP_FLAGS);
    h.expect((flags & SNR_STEP_NORM_SAT) == 0, name + ": the optimizer norm did not saturate");
    if (c.grad) {
      h.expect_status(slot, SNR_OUTCOME_DISCARDED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name);
      h.expect(word & SNR_STATUS_STEP_INVALID, name + ": step-invalid bit in the status word");
      h.expect(flags & SNR_STEP_INVALID, name + ": STEP_FLAGS step invalid");
      h.expect(h.reg_read(SNR_REG_IRQ_STATUS) & SNR_IRQ_TRAIN_UNCOMMITTED, name + ": uncommitted cause");
    } else {
      committed ^= entry_bit(kEntryMaster) | entry_bit(kEntryMomentum) | entry_bit(kEntryWork);
      h.expect_status(slot, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name);
      h.expect((word & SNR_STATUS_STEP_INVALID) == 0, name + ": no step-invalid bit in the status word");
      h.expect((flags & SNR_STEP_INVALID) == 0, name + ": STEP_FLAGS step valid");
    }
    h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), committed, name + ": committed bits");
    h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, name + ": dirty bits");
    h.compare_memory(name);
    h.compare_registers(false);
    h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_MASK);
  }
  h.finish();
}

// STATUS WORD BEFORE THE HEAD
// Status writes to both rings are answered 2,000 cycles late. While a job
// runs the host polls its ring head, and once the head has passed the slot,
// or irq is high, the status word must already be in memory.
SNR_TEST(review_status_before_head, kGroupSmall, 8000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  h.mem_load(kScratch0, random_bytes(h.rng, 0x1000));
  h.mem_load(kScratch0 + 0x10000, random_elems(h.rng, 8 * 1024, SNR_FMT_INT16, -100, 100));
  h.mem_load(kScratch0 + 0x20000, random_elems(h.rng, 32 * 1024, SNR_FMT_INT16, -100, 100));
  for (unsigned cls = 0; cls < 2; ++cls) {
    const uint64_t ring = cls == SNR_CLASS_TRAIN ? kTrainRing : kInferRing;
    h.env.mem.add_delay(ring, ring + (SNR_DESC_BYTES << kRingLog2), 0, 2000);
  }

  uint64_t watched = 0;
  std::vector<std::string> problems;
  h.env.on_cycle = [&] {
    if (watched && h.env.irq() && h.env.mem.read32(watched + SNR_DESC_STATUS_OFFSET) == 0 && problems.size() < 4)
      problems.push_back("irq high at cycle " + std::to_string(h.env.cycle()) + " before the status of slot " +
                         hex32(watched) + " was written");
  };

  const uint32_t line = layout.train_data;
  struct Job {
    const char* name;
    unsigned cls;
    Program program;
    unsigned outcome;
    bool abort;
  };
  std::vector<Job> jobs;
  {
    Program p;
    p.load(0, kEntryIn, 0, 64, 64, 16, line, 1);
    p.store(kWaitDma, kEntryWork, 0, 64, 64, 16, line, 1);
    p.commit();
    jobs.push_back({"committed step", SNR_CLASS_TRAIN, p, SNR_OUTCOME_COMMITTED, false});
  }
  {
    Program p;
    p.load(0, kEntryIn, 0, 64, 64, 16, line, 1);
    p.store(kWaitDma, kEntryMaster, 0, 64, 64, 16, line, 1);
    p.load(kWaitDma, kEntryIn, 0, 64, 64, 4, layout.infer_base, 1);
    p.commit();
    jobs.push_back({"step ending in error", SNR_CLASS_TRAIN, p, SNR_OUTCOME_ERROR, false});
  }
  {
    Program p;
    p.load(0, kEntryIn, 0x10000, 2048, 2048, 8, line, 32);
    p.load(0, kEntryIn, 0x20000, 2048, 2048, 32, line + 256, 32);
    p.store(kWaitDma, kEntryMaster, 0, 64, 64, 16, line, 1);
    GemmArgs g;
    g.mode = SNR_GEMM_ABT;
    g.m = 8;
    g.n = 32;
    g.k = 1024;
    g.m0 = 1;
    g.out_fmt = SNR_FMT_INT16;
    g.out_shift = 10;
    g.a = ref(line, 32, SNR_FMT_INT16);
    g.b = ref(line + 256, 32, SNR_FMT_INT16);
    g.c = ref(line + 1280, 1, SNR_FMT_INT16);
    p.gemm(kWaitDma, g);
    p.store(kWaitGemm, kEntryMaster, 0, 64, 64, 8, line + 1280, 1);
    p.commit();
    jobs.push_back({"aborted step", SNR_CLASS_TRAIN, p, SNR_OUTCOME_ABORTED, true});
  }
  {
    Program p;
    p.load(0, kEntryWork, 0, 64, 64, 16, layout.infer_data, 1);
    p.store(kWaitDma, kEntryOut, 0x1000, 64, 64, 16, layout.infer_data, 1);
    p.end();
    jobs.push_back({"inference job", SNR_CLASS_INFER, p, SNR_OUTCOME_DONE, false});
  }
  {
    Program p;
    p.load(0, kEntryIn, 0, 64, 64, 4, layout.train_data, 1);
    p.end();
    jobs.push_back({"inference job ending in error", SNR_CLASS_INFER, p, SNR_OUTCOME_ERROR, false});
  }
  {
    Program p;
    p.load(0, kEntryIn, 0, 64, 64, 16, line, 1);
    p.store(kWaitDma, kEntryOut, 0x2000, 64, 64, 16, line, 1);
    p.end();
    jobs.push_back({"step ending at END", SNR_CLASS_TRAIN, p, SNR_OUTCOME_DONE, false});
  }

  for (const auto& job : jobs) {
    const bool train = job.cls == SNR_CLASS_TRAIN;
    const uint64_t slot = submit_program(h, job.cls, job.program, train ? layout.train_prog : layout.infer_prog,
                                         train ? kTrainImage : kInferImage);
    watched = slot;
    const uint32_t want_head = h.tail(job.cls);
    if (job.abort) {
      h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 300; }, 1000000, "the GEMM of the step to abort");
      h.model.start_job(snr::CLS_TRAIN);
      h.model.request_abort(snr::AbortTiming::kBeforeFlip, 3);
      h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
    }

    // poll the head, checking the status word every time it is read
    uint32_t seen_word = 0;
    bool passed = false;
    const uint64_t start = h.env.cycle();
    while (!passed) {
      const uint32_t head = h.head(job.cls);
      const uint32_t word = h.env.mem.read32(slot + SNR_DESC_STATUS_OFFSET);
      passed = head == want_head;
      if (passed) {
        seen_word = word;
        h.expect(word != 0, std::string(job.name) + ": head passed the slot at cycle " + std::to_string(h.env.cycle()) +
                                " before its status word was written");
      }
      if (h.env.cycle() - start > 1000000) h.fatal(std::string(job.name) + ": head did not pass the slot");
    }
    h.wait_jobs(1000000);
    if (job.abort) {
      h.model.run_job(snr::CLS_TRAIN);
    } else {
      h.model.run_all();
    }
    h.expect_eq(h.status_word(slot) & SNR_STATUS_OUTCOME_MASK, job.outcome, std::string(job.name) + ": outcome");
    h.expect_eq(seen_word, h.status_word(slot), std::string(job.name) + ": status word when the head passed, against the final one");
    h.compare_region({slot, slot + SNR_DESC_BYTES, std::string(job.name) + ": descriptor slot"});
    watched = 0;
    h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_MASK);
  }
  for (const auto& text : problems) h.expect(false, text);
  h.finish(false);
}

}  // namespace tb

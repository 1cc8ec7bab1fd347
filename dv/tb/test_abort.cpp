#include <cstdio>

#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

constexpr uint32_t kCommittedStep = 1u << kEntryMaster | 1u << kEntryMomentum | 1u << kEntryWork;

bool any_write_into(const Harness& h, uint64_t lo, uint64_t hi) {
  for (const auto& aw : h.env.mem.aw_log()) {
    if (aw.addr < hi && aw.addr + 16ull * aw.beats > lo) return true;
  }
  return false;
}

}  // namespace

SNR_TEST(abort_before_commit, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  options.long_gemm_k = 1024;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);

  // The long GEMM is running; nothing after it has issued.
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 1500; }, 3000000, "the long GEMM");
  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, plan.long_gemm_op);
  h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  h.expect(h.reg_read(SNR_REG_STATE) & (SNR_STATE_ABORT_PENDING | SNR_STATE_TRAIN_ACTIVE), "STATE while the abort drains");
  h.wait_jobs(2000000);
  h.model.run_job(snr::CLS_TRAIN);

  h.expect_status(slot, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted step");
  h.expect(h.reg_read(SNR_REG_IRQ_STATUS) & SNR_IRQ_TRAIN_UNCOMMITTED, "uncommitted cause after the abort");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the abort");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the abort");
  h.expect_eq(h.reg_read(SNR_REG_STATE), 0, "STATE after the abort");
  h.expect(!any_write_into(h, versioned_base(kEntryMaster, 1), versioned_base(kEntryWork, 1) + kVersionedSize),
           "no shadow write after the abort");
  h.finish(false);
}

// The abort register is written at one cycle offset from the doorbell per
// run. A search over that offset finds the last run that ends aborted and
// the first that ends committed, one cycle apart, so both sides of the flip
// are covered. Every run restarts from reset with the bus models reseeded,
// so the runs differ only in when the abort lands.
SNR_TEST(abort_commit_sweep, kGroupSmall, 60000000) {
  StepOptions options;
  const uint64_t bus_seed = h.rng();
  bool loaded = false;
  Layout layout{};
  StepPlan plan;

  auto run = [&](int64_t offset) {
    h.reset();
    h.env.mem.reseed(bus_seed);
    h.env.axil.reseed(bus_seed + 1);
    layout = common_setup(h);
    if (!loaded) {
      load_step_data(h, options);
      loaded = true;
    }
    plan = build_step(h, layout, options);
    const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
    const uint64_t start = h.env.cycle();
    if (offset >= 0) {
      h.env.step(static_cast<uint64_t>(offset));
      h.env.axil.set_max_delay(0);
      h.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
      h.env.axil.set_max_delay(3);
    }
    h.wait_jobs(3000000);
    const unsigned outcome = h.status_word(slot) & SNR_STATUS_OUTCOME_MASK;
    const uint64_t end = h.env.cycle() - start;

    // the model follows the outcome the block chose
    if (outcome == SNR_OUTCOME_ABORTED) {
      h.model.start_job(snr::CLS_TRAIN);
      h.model.request_abort(snr::AbortTiming::kBeforeFlip, plan.commit_op);
      h.model.run_job(snr::CLS_TRAIN);
    } else {
      h.model.run_all();
    }
    const std::string what = "abort at offset " + std::to_string(offset);
    h.expect(outcome == SNR_OUTCOME_ABORTED || outcome == SNR_OUTCOME_COMMITTED, what + ": outcome " + std::to_string(outcome));
    h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), outcome == SNR_OUTCOME_COMMITTED ? kCommittedStep : 0,
                what + ": committed bits");
    // An abort can stop the write-back part way, so an aborted run is
    // compared everywhere except the shadows and the step's scratch outputs.
    if (outcome == SNR_OUTCOME_ABORTED) {
      for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry)
        h.exclude(versioned_base(entry, 1), versioned_base(entry, 1) + kVersionedSize);
      h.exclude(kScratch1 + 0x8000, kScratch1 + 0xC000);
    }
    h.compare_memory(what);
    // Loss and norm of an aborted run depend on how far it got.
    if (outcome == SNR_OUTCOME_COMMITTED) h.compare_registers(false);
    h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, what + ": dirty bits");
    h.clear_exclusions();
    // the next run starts from the block's memory
    for (uint64_t page : h.env.mem.pages()) {
      std::vector<uint8_t> bytes(kPageBytes);
      h.env.mem.read(page, bytes.data(), bytes.size());
      h.model.mem.write(page, bytes.data(), bytes.size());
    }
    return std::make_pair(outcome, end);
  };

  // calibration run without an abort
  const auto clean = run(-1);
  h.expect_eq(clean.first, SNR_OUTCOME_COMMITTED, "step without an abort");
  const int64_t span = static_cast<int64_t>(clean.second);

  int64_t lo = span / 2, hi = span + 200;
  h.expect_eq(run(lo).first, SNR_OUTCOME_ABORTED, "abort half way through the step");
  h.expect_eq(run(hi).first, SNR_OUTCOME_COMMITTED, "abort after the step ended");
  while (hi - lo > 1 && h.failures() == 0) {
    const int64_t mid = (lo + hi) / 2;
    if (run(mid).first == SNR_OUTCOME_ABORTED) lo = mid;
    else hi = mid;
  }
  h.note("abort flips from aborted to committed between doorbell offsets " + std::to_string(lo) + " and " +
         std::to_string(hi) + " of a " + std::to_string(span) + "-cycle step");
  std::printf("  abort boundary: aborted at offset %lld, committed at %lld, step %lld cycles\n",
              static_cast<long long>(lo), static_cast<long long>(hi), static_cast<long long>(span));
  h.expect(hi - lo == 1, "the sweep reached adjacent offsets");
}

SNR_TEST(abort_preempted, kGroupSmall, 8000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  options.long_gemm_k = 1024;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);

  // a slow inference job: every read burst of its input waits 1,500 cycles
  const uint64_t slow = kScratch0 + 0x70000;
  h.mem_load(slow, random_bytes(h.rng, 0x4000));
  h.env.mem.add_delay(slow, slow + 0x4000, 3000, 0);
  Program infer;
  infer.load(0, kEntryIn, 0x70000, 1024, 1024, 16, layout.infer_data, 16);
  infer.store(kWaitDma, kEntryOut, 0x30000, 1024, 1024, 16, layout.infer_data, 16);
  infer.end();

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 1500; }, 3000000, "the long GEMM");
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.env.wait_until(
      [&] {
        const uint32_t state = h.reg_read(SNR_REG_STATE);
        return (state & SNR_STATE_TRAIN_PREEMPTED) && (state & SNR_STATE_INFER_ACTIVE);
      },
      200000, "training preempted by the inference job");
  // The GEMM finishes the tile in flight before it stops; wait for that.
  uint64_t gemm_busy = h.unit_busy(SNR_UNIT_GEMM);
  h.env.wait_until(
      [&] {
        h.env.step(1200);
        const uint64_t now = h.unit_busy(SNR_UNIT_GEMM);
        const bool settled = now == gemm_busy;
        gemm_busy = now;
        return settled;
      },
      20000, "the training GEMM to stop at a tile boundary");
  h.expect(h.reg_read(SNR_REG_STATE) & SNR_STATE_INFER_ACTIVE, "inference job still running when the abort is written");
  h.env.access(true, SNR_REG_ABORT, SNR_ABORT_REQUEST);
  h.wait_jobs(2000000);

  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, plan.long_gemm_op);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);

  h.expect_status(step, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "aborted preempted step");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job that preempted it");
  h.expect_eq(h.unit_busy(SNR_UNIT_GEMM), gemm_busy, "GEMM busy cycles after the abort (training resumed)");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the abort");
  h.expect(!any_write_into(h, versioned_base(kEntryMaster, 1), versioned_base(kEntryWork, 1) + kVersionedSize),
           "no shadow write from the aborted step");
  h.finish(false);
}

}  // namespace tb

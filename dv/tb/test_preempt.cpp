#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

unsigned tiles(const Harness& h, unsigned m, unsigned n) {
  const unsigned a = h.build.array;
  return ((m + a - 1) / a) * ((n + a - 1) / a);
}

// Waits until the inference ring is empty and no inference job runs; says
// whether training was seen preempted on the way.
bool wait_inference(Harness& h, uint64_t max_cycles) {
  bool preempted = false;
  h.env.wait_until(
      [&] {
        const uint32_t state = h.reg_read(SNR_REG_STATE);
        preempted = preempted || (state & SNR_STATE_TRAIN_PREEMPTED);
        return (state & SNR_STATE_INFER_ACTIVE) == 0 && h.head(SNR_CLASS_INFER) == h.tail(SNR_CLASS_INFER);
      },
      max_cycles, "the inference ring to drain");
  return preempted;
}

}  // namespace

// The inference job arrives while a training DMA load runs under a training
// GEMM, and its own GEMM waits on its own DMA.
SNR_TEST(preempt_dma_gemm, kGroupSmall | kGroupLarge, 12000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const unsigned a = h.build.array;
  const uint16_t k = 512, n = static_cast<uint16_t>(4 * a);
  const uint16_t k_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT16));
  const uint16_t out_lines = static_cast<uint16_t>(row_lines(n, SNR_FMT_INT16));
  const uint64_t a_bytes = uint64_t{a} * k * 2, b_bytes = uint64_t{n} * k * 2;
  const uint64_t src1 = 0x10000, src2 = src1 + a_bytes + b_bytes;
  h.mem_load(kScratch0 + src1, random_elems(h.rng, (a_bytes + b_bytes) / 2, SNR_FMT_INT16, -100, 100));
  h.mem_load(kScratch0 + src2, random_elems(h.rng, (a_bytes + b_bytes) / 2, SNR_FMT_INT16, -100, 100));

  Program p;
  const uint32_t a1 = layout.train_data, b1 = a1 + a * k_lines, a2 = b1 + n * k_lines, b2 = a2 + a * k_lines;
  const uint32_t c1 = b2 + n * k_lines, c2 = c1 + a * out_lines;
  auto gemm = [&](uint32_t la, uint32_t lb, uint32_t lc, uint8_t wait) {
    GemmArgs g;
    g.mode = SNR_GEMM_ABT;
    g.m = static_cast<uint16_t>(a);
    g.n = n;
    g.k = k;
    g.m0 = 5;
    g.out_fmt = SNR_FMT_INT16;
    g.out_shift = 12;
    g.a = ref(la, k_lines, SNR_FMT_INT16);
    g.b = ref(lb, k_lines, SNR_FMT_INT16);
    g.c = ref(lc, out_lines, SNR_FMT_INT16);
    return p.gemm(wait, g);
  };
  p.load(0, kEntryIn, src1, k * 2, k * 2, static_cast<uint16_t>(a), a1, k_lines);
  p.load(0, kEntryIn, src1 + a_bytes, k * 2, k * 2, n, b1, k_lines);
  gemm(a1, b1, c1, kWaitDma);
  p.load(0, kEntryIn, src2, k * 2, k * 2, static_cast<uint16_t>(a), a2, k_lines);
  p.load(0, kEntryIn, src2 + a_bytes, k * 2, k * 2, n, b2, k_lines);
  gemm(a2, b2, c2, kWaitDma | kWaitGemm);
  p.store(kWaitGemm, kEntryOut, 0x10000, n * 2, n * 2, static_cast<uint16_t>(a), c1, out_lines);
  p.store(0, kEntryOut, 0x18000, n * 2, n * 2, static_cast<uint16_t>(a), c2, out_lines);
  // the first result becomes the next working copy, so commit flips entry 4
  p.store(0, kEntryWork, 0, n * 2, n * 2, static_cast<uint16_t>(a), c1, out_lines);
  p.commit();

  const Program infer = build_infer(h, layout, options);
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
  bool under_gemm = false;
  h.env.wait_until(
      [&] {
        for (const auto& ar : h.env.mem.ar_log()) {
          if (ar.addr >= kScratch0 + src2 && ar.addr < kScratch0 + src2 + a_bytes + b_bytes) under_gemm = true;
        }
        return under_gemm;
      },
      3000000, "the second training load");
  const uint64_t gemm_busy = h.unit_busy(SNR_UNIT_GEMM);
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.expect(gemm_busy > 0, "the first training GEMM was running when the inference doorbell rang");
  h.expect(wait_inference(h, 3000000), "training seen preempted");
  h.wait_jobs(6000000);

  // inference started before the commit, so it pinned the old working copy
  h.model.start_job(snr::CLS_TRAIN);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training job");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.expect_eq(h.stat(SNR_STAT_TILES), 2 * tiles(h, a, n) + tiles(h, options.t, options.d), "tiles written, none redone");
  h.expect(h.stat(SNR_STAT_PREEMPTIONS) >= 1, "preemption counted");
  h.finish();
}

// Rows at a 16-byte pitch that cross 4 KB boundaries, loaded slowly while a
// stream of inference jobs stops the load again and again.
SNR_TEST(preempt_dma_rows, kGroupSmall | kGroupLarge, 12000000) {
  const Layout layout = common_setup(h);
  const unsigned rows = 48, row_bytes = 1000, pitch = 1008;
  const uint64_t src = 0xF80;
  h.mem_load(kScratch0, random_bytes(h.rng, src + rows * pitch + 64));
  const uint16_t spad_pitch = 16;

  Program p;
  p.load(0, kEntryIn, src, pitch, row_bytes, rows, layout.train_data, spad_pitch);
  p.store(kWaitDma, kEntryOut, 0, spad_pitch * 64, spad_pitch * 64, rows, layout.train_data, spad_pitch);
  p.end();
  Program small;
  small.load(0, kEntryIn, 0x40000, 64, 64, 2, layout.infer_data, 1);
  small.store(kWaitDma, kEntryOut, 0x40000, 64, 64, 2, layout.infer_data, 1);
  small.end();
  h.mem_load(kScratch0 + 0x40000, random_bytes(h.rng, 128));
  h.mem_load(kInferImage, small.image());

  h.env.mem.config().r_lat_min = 150;
  h.env.mem.config().r_lat_max = 400;
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.env.mem.ar_log().size() > 3; }, 100000, "the training load");
  unsigned jobs = 0;
  while (jobs < 12 && (h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_ACTIVE)) {
    h.submit(SNR_CLASS_INFER, descriptor(layout.infer_prog, static_cast<uint16_t>(small.size()), kInferImage, false));
    ++jobs;
    wait_inference(h, 400000);
    h.model.start_job(snr::CLS_INFER);
    h.model.run_job(snr::CLS_INFER);
    h.env.step(h.rng() % 400);
  }
  h.wait_jobs(4000000);
  h.model.run_all();
  h.note(std::to_string(jobs) + " inference jobs ran during the training load");
  h.expect(jobs >= 4, "at least four inference jobs landed during the training load");
  h.expect_status(step, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training load job");
  h.finish();
}

// The inference ring has two slots and wraps while training stays preempted.
SNR_TEST(preempt_ring_wrap, kGroupSmall, 12000000) {
  Layout layout = common_setup(h);
  h.ring_setup(SNR_CLASS_INFER, kInferRing, 1);
  StepOptions options;
  options.long_gemm_k = 1024;
  options.long_gemm_tiles = 8;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const Program infer = build_infer(h, layout, options);
  h.mem_load(kInferImage, infer.image());

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 1500; }, 3000000, "the long GEMM");
  h.model.start_job(snr::CLS_TRAIN);

  const unsigned total = 7;
  std::vector<uint64_t> slots;
  unsigned posted = 0, finished = 0;
  bool preempted = false;
  auto post = [&] {
    std::array<uint32_t, 8> args{};
    args[0] = 0x400 * posted;
    slots.push_back(h.post(SNR_CLASS_INFER, descriptor(layout.infer_prog, static_cast<uint16_t>(infer.size()), kInferImage, true, args)));
    ++posted;
  };
  post();
  post();
  h.doorbell(SNR_CLASS_INFER);
  while (finished < total) {
    const uint32_t head = h.head(SNR_CLASS_INFER);
    const uint32_t done = (head - (finished & 3)) & 3;
    // Each finished job is checked before its slot is reused.
    for (unsigned i = 0; i < done; ++i) {
      h.model.start_job(snr::CLS_INFER);
      h.model.run_job(snr::CLS_INFER);
      h.expect_status(slots[finished], SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE,
                      "inference job " + std::to_string(finished));
      h.compare_region({slots[finished], slots[finished] + SNR_DESC_BYTES, "descriptor slot of job " + std::to_string(finished)});
      ++finished;
    }
    if (done && posted < total) {
      while (posted < total && posted - finished < 2) post();
      h.doorbell(SNR_CLASS_INFER);
    }
    preempted = preempted || (h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_PREEMPTED);
    h.env.step(50);
    if (h.env.watchdog_left() < 100) h.fatal("inference jobs did not finish");
  }
  h.wait_jobs(6000000);
  h.model.run_job(snr::CLS_TRAIN);

  h.expect(preempted, "training seen preempted");
  h.expect_eq(h.reg_read(SNR_REG_INFER_RING_HEAD), total & 3, "inference head with its wrap bit");
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "preempted training step");
  h.expect_eq(h.stat(SNR_STAT_TILES), plan.tiles + total * tiles(h, options.t, options.d), "tiles written, none redone");
  h.finish();
}

}  // namespace tb

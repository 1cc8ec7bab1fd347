#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kGrad = 0x0'0000;  // input offsets in the scratch entry
constexpr uint64_t kMore = 0x0'8000;
constexpr uint64_t kGemmA = 0x1'0000;
constexpr uint64_t kGemmB = 0x1'2000;
constexpr uint64_t kVecIn = 0x1'4000;
constexpr uint64_t kInferIn = 0x2'0000;

constexpr uint64_t kOutAcc = 0x0'0000;  // output offsets in the output entry
constexpr uint64_t kOutGemm = 0x0'8000;
constexpr uint64_t kOutVec = 0x0'A000;
constexpr uint64_t kOutInfer = 0x2'0000;
constexpr uint64_t kOutInferVec = 0x3'0000;

constexpr uint32_t kGradCount = 8192;  // INT32 elements, 512 lines
constexpr uint16_t kDim = 64;  // GEMM M, N and K
constexpr unsigned kVecOps = 400;
constexpr unsigned kInferVecOps = 300;
constexpr uint16_t kPasses = 3;  // runs of the training program's loop body

}  // namespace

// Ports that whole programs seldom bring to one bank in one cycle. The
// training program runs the optimizer beside a GEMM and a DMA load while a
// long run of one-row vector ops keeps the op fetch busy. Its preload lands
// while an inference job stores a long tensor and fetches its own run of
// vector ops, so the DMA writes program lines while it reads store data and
// while the op fetch reads.
SNR_TEST(spad_port_contention, kGroupSmall | kGroupLarge, 20000000) {
  const Layout layout = common_setup(h);

  // INPUTS
  const uint32_t grad_bytes = kGradCount * 4;
  const uint32_t gemm_bytes = uint32_t{kDim} * kDim * 2;
  h.mem_load(kScratch0 + kGrad, random_elems(h.rng, kGradCount, SNR_FMT_INT32, -(1 << 20), 1 << 20));
  h.mem_load(kScratch0 + kMore, random_bytes(h.rng, grad_bytes));
  h.mem_load(kScratch0 + kGemmA, random_elems(h.rng, gemm_bytes / 2, SNR_FMT_INT16, -100, 100));
  h.mem_load(kScratch0 + kGemmB, random_elems(h.rng, gemm_bytes / 2, SNR_FMT_INT16, -100, 100));
  h.mem_load(kScratch0 + kVecIn, random_elems(h.rng, 64, SNR_FMT_INT16, -1000, 1000));

  // TRAINING PROGRAM
  const uint16_t grad_lines = static_cast<uint16_t>(grad_bytes / SNR_LINE_BYTES);
  const uint16_t gemm_pitch = static_cast<uint16_t>(row_lines(kDim, SNR_FMT_INT16));
  // The second load spreads its rows three lines apart, so its writes do
  // not walk the banks in step with the op fetch.
  const uint16_t more_rows = 256, more_pitch = 3;
  const uint32_t grad = layout.train_data, acc = grad + grad_lines, more = acc + grad_lines;
  const uint32_t ga = more + more_rows * more_pitch, gb = ga + kDim * gemm_pitch, gc = gb + kDim * gemm_pitch;
  const uint32_t va = gc + kDim * gemm_pitch, vb = va + 1, vout = vb + 1;
  const uint32_t prog = vout + 64;  // the program is longer than the usual 64 lines

  Program p;
  p.load(0, kEntryIn, kGrad, SNR_LINE_BYTES, SNR_LINE_BYTES, grad_lines, grad, 1);
  p.load(0, kEntryIn, kGemmA, kDim * 2, kDim * 2, kDim, ga, gemm_pitch);
  p.load(0, kEntryIn, kGemmB, kDim * 2, kDim * 2, kDim, gb, gemm_pitch);
  p.load(0, kEntryIn, kVecIn, SNR_LINE_BYTES, SNR_LINE_BYTES, 2, va, 1);

  OptArgs o;
  o.fn = SNR_OPT_ACC;
  o.count = kGradCount;
  o.r[0] = ref(grad, 1, SNR_FMT_INT32, 16);
  o.r[1] = ref(acc, 1, SNR_FMT_INT32, 16);
  p.opt(kWaitDma, o, SNR_OPF_FIRST);

  GemmArgs g;
  g.mode = SNR_GEMM_AB;
  g.m = g.n = g.k = kDim;
  g.m0 = 1;
  g.out_shift = 6;
  g.a = ref(ga, gemm_pitch, SNR_FMT_INT16);
  g.b = ref(gb, gemm_pitch, SNR_FMT_INT16);
  g.c = ref(gc, gemm_pitch, SNR_FMT_INT16);
  p.gemm(0, g);

  // The load runs beside the optimizer and the GEMM. Both the load and the
  // accumulate run again at each quarter of the vector ops, which read only
  // lines the first loads wrote, and the whole run repeats, so the op fetch
  // meets each of them often.
  auto load_more = [&] {
    return p.load(0, kEntryIn, kMore, SNR_LINE_BYTES, SNR_LINE_BYTES, more_rows, more, more_pitch);
  };
  const unsigned body = load_more();
  for (unsigned i = 0; i < kVecOps; ++i) {
    if (i > 0 && i % (kVecOps / 4) == 0) {
      load_more();
      p.opt(0, o, SNR_OPF_FIRST);
    }
    VecArgs v;
    v.fn = SNR_VEC_ADD;
    v.rows = 1;
    v.cols = 32;
    v.r[0] = ref(va, 1, SNR_FMT_INT16, 8);
    v.r[1] = ref(vb, 1, SNR_FMT_INT16, 8);
    v.r[3] = ref(vout + i % 64, 1, SNR_FMT_INT16, 8);
    p.vec(0, v);
  }
  p.loop(0, static_cast<uint16_t>(body), kPasses);

  const uint8_t all = kWaitDma | kWaitGemm | kWaitVec | kWaitOpt;
  p.store(all, kEntryOut, kOutAcc, SNR_LINE_BYTES, SNR_LINE_BYTES, grad_lines, acc, 1);
  p.store(0, kEntryOut, kOutGemm, kDim * 2, kDim * 2, kDim, gc, gemm_pitch);
  p.store(0, kEntryOut, kOutVec, SNR_LINE_BYTES, SNR_LINE_BYTES, 64, vout, 1);
  p.end();

  // INFERENCE PROGRAM
  // Rows of 4 KB make the store read four lines back to back per burst,
  // while the training preload writes one line every four beats, so the
  // two walk the banks at different rates and meet. The one-row vector ops
  // behind the store keep the op fetch busy during that preload.
  const uint16_t infer_rows = 8, row_lines_4k = 4096 / SNR_LINE_BYTES;
  const uint32_t idata = layout.infer_base, iva = idata + infer_rows * row_lines_4k, ivb = iva + 1;
  const uint32_t ivout = ivb + 1, iprog = ivout + 64;
  Program infer;
  infer.load(0, kEntryIn, kVecIn, SNR_LINE_BYTES, SNR_LINE_BYTES, 2, iva, 1);
  infer.load(0, kEntryIn, kInferIn, 4096, 4096, infer_rows, idata, row_lines_4k);
  infer.store(kWaitDma, kEntryOut, kOutInfer, 4096, 4096, infer_rows, idata, row_lines_4k);
  for (unsigned i = 0; i < kInferVecOps; ++i) {
    VecArgs v;
    v.fn = SNR_VEC_ADD;
    v.rows = 1;
    v.cols = 32;
    v.r[0] = ref(iva, 1, SNR_FMT_INT16, 8);
    v.r[1] = ref(ivb, 1, SNR_FMT_INT16, 8);
    v.r[3] = ref(ivout + i % 64, 1, SNR_FMT_INT16, 8);
    infer.vec(0, v);
  }
  infer.store(kWaitDma | kWaitVec, kEntryOut, kOutInferVec, SNR_LINE_BYTES, SNR_LINE_BYTES, 64, ivout, 1);
  infer.end();
  h.mem_load(kScratch0 + kInferIn, random_bytes(h.rng, uint64_t{infer_rows} * 4096));

  // RUN
  // The training doorbell rings once the inference store has started.
  const uint64_t infer_slot = submit_program(h, SNR_CLASS_INFER, infer, iprog, kInferImage);
  h.env.wait_until(
      [&] {
        for (const auto& aw : h.env.mem.aw_log()) {
          if (aw.addr >= kScratch1 + kOutInfer) return true;
        }
        return false;
      },
      200000, "the inference store to start");
  const uint64_t train_slot = submit_program(h, SNR_CLASS_TRAIN, p, prog, kTrainImage);
  h.wait_jobs(4000000);
  h.model.run_all();

  h.expect_status(infer_slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.expect_status(train_slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training job");
  h.finish();
}

}  // namespace tb

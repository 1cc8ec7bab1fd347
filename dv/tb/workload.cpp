#include "workload.h"

#include <algorithm>
#include <cstring>

namespace tb {

namespace {

// Offsets in the input entry.
constexpr uint64_t kOffX = 0x0000;
constexpr uint64_t kOffTarget = 0x2000;
constexpr uint64_t kOffGamma = 0x4000;
constexpr uint64_t kOffBeta = 0x4800;
constexpr uint64_t kOffX2 = 0x6000;
constexpr uint64_t kOffLongA = 0x10000;

// Offsets in the output entry.
constexpr uint64_t kOffNorm = 0x8000;
constexpr uint64_t kOffGrad = 0xA000;

uint64_t long_b_offset(const StepOptions& o, unsigned array) {
  const uint64_t a_bytes = uint64_t{array} * o.long_gemm_k * 2;
  return kOffLongA + ((a_bytes + 63) & ~uint64_t{63});
}

}  // namespace

void load_step_data(Harness& h, const StepOptions& o) {
  const unsigned row = o.d * 2;
  h.mem_load(kScratch0 + kOffX, matrix(h.rng, o.t, o.d, SNR_FMT_INT16, -256, 256, row));
  h.mem_load(kScratch0 + kOffTarget, matrix(h.rng, o.t, o.d, SNR_FMT_INT16, -256, 256, row));
  h.mem_load(kScratch0 + kOffGamma, random_elems(h.rng, o.d, SNR_FMT_INT16, 192, 320));
  h.mem_load(kScratch0 + kOffBeta, random_elems(h.rng, o.d, SNR_FMT_INT16, -64, 64));
  h.mem_load(kScratch0 + kOffX2, matrix(h.rng, o.t, o.d, SNR_FMT_INT16, -256, 256, row));

  // master, momentum and a working copy rounded from the master
  const unsigned count = o.d * o.d;
  std::vector<uint8_t> master = random_elems(h.rng, count, SNR_FMT_INT32, -16384, 16384);
  std::vector<uint8_t> work(count * 2);
  for (unsigned i = 0; i < count; ++i) {
    int32_t w;
    std::memcpy(&w, &master[4 * i], 4);
    const auto wc = static_cast<int16_t>(std::clamp<int64_t>(rnd_shift(w, 4), -32768, 32767));
    std::memcpy(&work[2 * i], &wc, 2);
  }
  h.mem_load(versioned_base(kEntryMaster, 0), master);
  h.mem_load(versioned_base(kEntryMomentum, 0), random_elems(h.rng, count, SNR_FMT_INT32, -655, 655));
  h.mem_load(versioned_base(kEntryWork, 0), work);
  // Stale contents in the shadows expose a read of the wrong version.
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry) {
    h.mem_load(versioned_base(entry, 1), random_bytes(h.rng, count * 4));
  }

  if (o.long_gemm_k) {
    const unsigned array = h.build.array;
    h.mem_load(kScratch0 + kOffLongA, random_elems(h.rng, size_t{array} * o.long_gemm_k, SNR_FMT_INT16, -64, 64));
    h.mem_load(kScratch0 + long_b_offset(o, array),
               random_elems(h.rng, size_t{array} * o.long_gemm_tiles * o.long_gemm_k, SNR_FMT_INT16, -64, 64));
  }
}

StepPlan build_step(const Harness& h, const Layout& layout, const StepOptions& o) {
  StepPlan plan;
  Program& p = plan.program;
  const unsigned array = h.build.array;
  uint32_t next = layout.train_data;
  auto alloc = [&](uint32_t lines) {
    const uint32_t line = next;
    next += lines;
    return line;
  };
  const uint16_t t = static_cast<uint16_t>(o.t), d = static_cast<uint16_t>(o.d);
  const uint16_t row = static_cast<uint16_t>(d * 2);
  const uint16_t lines16 = static_cast<uint16_t>(row_lines(d, SNR_FMT_INT16));
  const uint16_t lines32 = static_cast<uint16_t>(row_lines(d, SNR_FMT_INT32));
  const uint32_t count = uint32_t{d} * d;
  auto tiles = [&](unsigned m, unsigned n) { return ((m + array - 1) / array) * ((n + array - 1) / array); };

  const uint32_t x = alloc(t * lines16), target = alloc(t * lines16);
  const uint32_t gamma = alloc(lines16), beta = alloc(lines16);
  const uint32_t work = alloc(d * lines16);
  const uint32_t master = alloc(count * 4 / SNR_LINE_BYTES), momentum = alloc(count * 4 / SNR_LINE_BYTES);
  const uint32_t y = alloc(t * lines16), norm = alloc(t * lines16), xhat = alloc(t * lines16), rstd = alloc(t);
  const uint32_t grad_y = alloc(t * lines16);
  const uint32_t grad_w = alloc(d * lines32), accum = alloc(d * lines32);
  const uint32_t work_new = alloc(d * lines16);

  // TABLES AND INPUTS
  load_tables_op(p, layout, layout.table_lines[0]);
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) p.table_load(id == 0 ? kWaitDma : 0, layout.table_lines[id], id);
  p.load(0, kEntryIn, kOffX, row, row, t, x, lines16);
  p.load(0, kEntryIn, kOffTarget, row, row, t, target, lines16);
  p.load(0, kEntryIn, kOffGamma, row, row, 1, gamma, lines16);
  p.load(0, kEntryIn, kOffBeta, row, row, 1, beta, lines16);
  p.load(0, kEntryWork, 0, row, row, d, work, lines16);
  p.load(0, kEntryMaster, 0, count * 4, count * 4, 1, master, 1);
  p.load(0, kEntryMomentum, 0, count * 4, count * 4, 1, momentum, 1);

  // FORWARD
  GemmArgs fwd;
  fwd.mode = SNR_GEMM_AB;
  fwd.m = t;
  fwd.n = d;
  fwd.k = d;
  fwd.m0 = 1;
  fwd.out_fmt = SNR_FMT_INT16;
  fwd.out_shift = 12;
  fwd.a = ref(x, lines16, SNR_FMT_INT16);
  fwd.b = ref(work, lines16, SNR_FMT_INT16);
  fwd.c = ref(y, lines16, SNR_FMT_INT16);
  p.gemm(kWaitDma, fwd, SNR_OPF_GRAD);
  plan.tiles += tiles(t, d);

  VecArgs ln;
  ln.fn = SNR_VEC_LN_FWD;
  ln.rows = t;
  ln.cols = d;
  ln.r[0] = ref(y, lines16, SNR_FMT_INT16, 8);
  ln.r[1] = ref(gamma, lines16, SNR_FMT_INT16, 8);
  ln.r[2] = ref(beta, lines16, SNR_FMT_INT16, 8);
  ln.r[3] = ref(norm, lines16, SNR_FMT_INT16, 8);
  ln.r[4] = ref(xhat, lines16, SNR_FMT_INT16, 12);
  ln.r[5] = ref(rstd, 1, SNR_FMT_INT32, 16);
  ln.c0 = 66;
  ln.c1 = static_cast<int32_t>((uint64_t{1} << 31) / d);
  p.vec(kWaitGemm | kWaitVec, ln, SNR_OPF_GRAD);

  VecArgs mse;
  mse.fn = SNR_VEC_MSE;
  mse.rows = t;
  mse.cols = d;
  mse.r[0] = ref(norm, lines16, SNR_FMT_INT16, 8);
  mse.r[1] = ref(target, lines16, SNR_FMT_INT16, 8);
  mse.r[3] = ref(grad_y, lines16, SNR_FMT_INT16, 16);
  mse.c0 = static_cast<int32_t>(q16(2.0 / (o.t * o.d)));
  p.vec(kWaitVec, mse, SNR_OPF_GRAD);

  // WEIGHT GRADIENT
  GemmArgs wgrad;
  wgrad.mode = SNR_GEMM_ATB;
  wgrad.m = d;
  wgrad.n = d;
  wgrad.k = t;
  wgrad.m0 = 1;
  wgrad.out_fmt = SNR_FMT_INT32;
  wgrad.out_shift = 8;
  wgrad.a = ref(x, lines16, SNR_FMT_INT16);
  wgrad.b = ref(grad_y, lines16, SNR_FMT_INT16);
  wgrad.c = ref(grad_w, lines32, SNR_FMT_INT32);
  p.gemm(kWaitVec, wgrad, SNR_OPF_GRAD);
  plan.tiles += tiles(d, d);

  // LONG GEMM, a preemption and abort target
  if (o.long_gemm_k) {
    const uint16_t k = static_cast<uint16_t>(o.long_gemm_k);
    const uint16_t k_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT16));
    const uint32_t la = alloc(array * k_lines);
    const uint32_t lb = alloc(array * o.long_gemm_tiles * k_lines);
    const uint16_t n = static_cast<uint16_t>(array * o.long_gemm_tiles);
    const uint16_t out_lines = static_cast<uint16_t>(row_lines(n, SNR_FMT_INT16));
    const uint32_t lc = alloc(array * out_lines);
    p.load(0, kEntryIn, kOffLongA, k * 2, k * 2, static_cast<uint16_t>(array), la, k_lines);
    p.load(0, kEntryIn, long_b_offset(o, array), k * 2, k * 2, n, lb, k_lines);
    GemmArgs big;
    big.mode = SNR_GEMM_ABT;
    big.m = static_cast<uint16_t>(array);
    big.n = n;
    big.k = k;
    big.m0 = 3;
    big.out_fmt = SNR_FMT_INT16;
    big.out_shift = 10;
    big.a = ref(la, k_lines, SNR_FMT_INT16);
    big.b = ref(lb, k_lines, SNR_FMT_INT16);
    big.c = ref(lc, out_lines, SNR_FMT_INT16);
    plan.long_gemm_op = p.gemm(kWaitDma, big);
    plan.long_gemm_tiles = o.long_gemm_tiles;
    plan.tiles += o.long_gemm_tiles;
    p.store(kWaitGemm, kEntryOut, 0x20000, n * 2, n * 2, static_cast<uint16_t>(array), lc, out_lines);
  }

  // OPTIMIZER
  OptArgs acc;
  acc.fn = SNR_OPT_ACC;
  acc.count = count;
  acc.r[0] = ref(grad_w, 0, SNR_FMT_INT32, 16);
  acc.r[1] = ref(accum, 0, SNR_FMT_INT32, 16);
  p.opt(kWaitGemm, acc, SNR_OPF_FIRST);

  OptArgs update;
  update.fn = SNR_OPT_UPDATE;
  update.count = count;
  update.r[0] = ref(accum, 0, SNR_FMT_INT32, 16);
  update.r[1] = ref(master, 0, SNR_FMT_INT32, 16);
  update.r[2] = ref(momentum, 0, SNR_FMT_INT32, 16);
  update.r[3] = ref(master, 0, SNR_FMT_INT32, 16);
  update.r[4] = ref(momentum, 0, SNR_FMT_INT32, 16);
  update.r[5] = ref(work_new, 0, SNR_FMT_INT16, 12);
  p.opt(kWaitOpt, update);

  // WRITE-BACK AND COMMIT
  p.store(kWaitOpt, kEntryMaster, 0, count * 4, count * 4, 1, master, 1);
  p.store(0, kEntryMomentum, 0, count * 4, count * 4, 1, momentum, 1);
  p.store(0, kEntryWork, 0, row, row, d, work_new, lines16);
  p.store(0, kEntryOut, kOffNorm, row, row, t, norm, lines16);
  p.store(0, kEntryOut, kOffGrad, row, row, t, grad_y, lines16);
  plan.commit_op = o.commit ? p.commit() : p.end();
  plan.end_line = next;
  return plan;
}

Program build_infer(const Harness&, const Layout& layout, const StepOptions& o) {
  Program p;
  const uint16_t t = static_cast<uint16_t>(o.t), d = static_cast<uint16_t>(o.d);
  const uint16_t row = static_cast<uint16_t>(d * 2);
  const uint16_t lines16 = static_cast<uint16_t>(row_lines(d, SNR_FMT_INT16));
  const uint32_t work = layout.infer_data;
  const uint32_t x = work + d * lines16;
  const uint32_t y = x + t * lines16;

  p.load(0, kEntryWork, 0, row, row, d, work, lines16);
  p.load(0, kEntryIn, kOffX2, row, row, t, x, lines16);
  GemmArgs g;
  g.mode = SNR_GEMM_AB;
  g.m = t;
  g.n = d;
  g.k = d;
  g.m0 = 1;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = 12;
  g.a = ref(x, lines16, SNR_FMT_INT16);
  g.b = ref(work, lines16, SNR_FMT_INT16);
  g.c = ref(y, lines16, SNR_FMT_INT16);
  p.gemm(kWaitDma, g);
  DmaArgs out;
  out.store = true;
  out.entry = kEntryOut;
  out.add_arg = true;
  out.arg = 0;
  out.mem_offset = kInferOutOffset;
  out.mem_pitch = row;
  out.row_bytes = row;
  out.rows = t;
  out.spad_line = y;
  out.spad_pitch = lines16;
  p.dma(kWaitGemm, out);
  p.end();
  return p;
}

}  // namespace tb

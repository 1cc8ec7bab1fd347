#include "tests.h"
#include "vec_job.h"

namespace tb {

namespace {

VecArgs vec_args(unsigned fn, unsigned rows, unsigned cols) {
  VecArgs args;
  args.fn = static_cast<uint8_t>(fn);
  args.rows = static_cast<uint16_t>(rows);
  args.cols = static_cast<uint16_t>(cols);
  return args;
}

int32_t inverse_cols(unsigned cols) {
  return static_cast<int32_t>(static_cast<uint32_t>(((uint64_t{1} << 32) / cols + 1) / 2));
}

// A softmax of every row of s, written as INT16 with 15 fraction bits.
snr_ref_t softmax(VecJob& job, const snr_ref_t& s, unsigned rows, unsigned cols, bool causal, int32_t offset) {
  VecArgs args = vec_args(SNR_VEC_SMAX_FWD, rows, cols);
  args.r[0] = s;
  args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 15);
  args.c1 = offset;
  job.op(args, causal ? SNR_OPF_CAUSAL : 0);
  return args.r[3];
}

}  // namespace

SNR_TEST(vec_elementwise, kGroupSmall | kGroupLarge, 2000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_INFER);
  const unsigned rows = 5, cols = 37;

  const snr_ref_t x16 = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
  const snr_ref_t y16 = job.input(rows, cols, SNR_FMT_INT16, 10, -32768, 32767);
  const snr_ref_t x32 = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  const snr_ref_t y32 = job.input(rows, cols, SNR_FMT_INT32, 20, -(int64_t{1} << 28), int64_t{1} << 28);
  const snr_ref_t x8 = job.input(rows, cols, SNR_FMT_INT8, 3, -128, 127);
  const snr_ref_t row16 = job.input(1, cols, SNR_FMT_INT16, 8, -1000, 1000);

  struct Case {
    unsigned fn;
    snr_ref_t a, b;
    uint8_t flags;
    unsigned out_fmt, out_frac;
    int32_t c0;
  };
  const Case cases[] = {
      {SNR_VEC_ADD, x16, y16, 0, SNR_FMT_INT16, 8, 0},
      {SNR_VEC_ADD, x32, y32, 0, SNR_FMT_INT32, 16, 0},
      {SNR_VEC_ADD, x16, row16, SNR_OPF_BCAST1, SNR_FMT_INT16, 8, 0},
      {SNR_VEC_SUB, x32, x16, 0, SNR_FMT_INT32, 12, 0},
      {SNR_VEC_SUB, x8, y16, 0, SNR_FMT_INT8, 2, 0},
      {SNR_VEC_MUL, x16, y16, 0, SNR_FMT_INT16, 6, 0},
      {SNR_VEC_MUL, x32, row16, SNR_OPF_BCAST1, SNR_FMT_INT32, 16, 0},
      {SNR_VEC_SCALE, x16, {}, 0, SNR_FMT_INT16, 8, static_cast<int32_t>(q16(-1.75))},
      {SNR_VEC_SCALE, x32, {}, 0, SNR_FMT_INT32, 18, 0x7FFFFFFF},
      {SNR_VEC_CONVERT, x16, {}, 0, SNR_FMT_INT8, 4, 0},
      {SNR_VEC_CONVERT, x32, {}, 0, SNR_FMT_INT16, 24, 0},
      {SNR_VEC_CONVERT, x8, {}, 0, SNR_FMT_INT32, 16, 0},
  };
  for (const Case& c : cases) {
    VecArgs args = vec_args(c.fn, rows, cols);
    args.r[0] = c.a;
    args.r[1] = c.b;
    args.r[3] = job.output(rows, cols, c.out_fmt, c.out_frac);
    args.c0 = c.c0;
    job.op(args, c.flags);
  }
  const uint64_t slot = job.run(1000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "elementwise job");
  job.compare();
  h.finish();
}

SNR_TEST(vec_softmax, kGroupSmall | kGroupLarge, 3000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_INFER);
  job.tables();

  // causal rows: the first row of offset 0 has one valid element, and an
  // offset of -2 leaves the first two rows with none
  const unsigned n = 12;
  const snr_ref_t scores = job.input(n, n, SNR_FMT_INT16, 8, -2048, 2048);
  const snr_ref_t a = softmax(job, scores, n, n, true, 0);
  softmax(job, scores, n, n, true, 3);
  softmax(job, scores, n, n, true, -2);

  // full-scale inputs, a row wider than one line, no mask
  const snr_ref_t wide = job.input(4, 70, SNR_FMT_INT16, 0, -32768, 32767);
  softmax(job, wide, 4, 70, false, 0);
  const snr_ref_t wide32 = job.input(3, 40, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  softmax(job, wide32, 3, 40, false, 0);

  // backward with the same mask
  const snr_ref_t da = job.input(n, n, SNR_FMT_INT16, 12, -4096, 4096);
  VecArgs bwd = vec_args(SNR_VEC_SMAX_BWD, n, n);
  bwd.r[0] = a;
  bwd.r[1] = da;
  bwd.r[3] = job.output(n, n, SNR_FMT_INT16, 14);
  job.op(bwd, SNR_OPF_CAUSAL);
  const snr_ref_t big_da = job.input(n, n, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  bwd.r[1] = big_da;
  bwd.r[3] = job.output(n, n, SNR_FMT_INT32, 16);
  job.op(bwd, SNR_OPF_CAUSAL);

  const uint64_t slot = job.run(2000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "softmax job");
  job.compare();
  h.finish();
}

SNR_TEST(vec_layernorm, kGroupSmall | kGroupLarge, 3000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_TRAIN);
  job.tables();

  // row 0 has zero variance, row 1 is full scale, row 2 is full-range random
  const unsigned rows = 8, cols = 48;
  std::vector<int64_t> x(size_t{rows} * cols);
  for (unsigned c = 0; c < cols; ++c) {
    x[c] = 1234;
    x[cols + c] = c % 2 ? 32767 : -32768;
    x[2 * cols + c] = static_cast<int64_t>(h.rng() % 65536) - 32768;
    for (unsigned r = 3; r < rows; ++r) x[r * cols + c] = static_cast<int64_t>(h.rng() % 2001) - 1000;
  }
  const snr_ref_t in = job.input_data(rows, cols, SNR_FMT_INT16, 0, x);
  const snr_ref_t gamma = job.input(1, cols, SNR_FMT_INT16, 12, 2048, 6144);
  const snr_ref_t beta = job.input(1, cols, SNR_FMT_INT16, 12, -2048, 2048);

  VecArgs fwd = vec_args(SNR_VEC_LN_FWD, rows, cols);
  fwd.r[0] = in;
  fwd.r[1] = gamma;
  fwd.r[2] = beta;
  fwd.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
  fwd.r[4] = job.output(rows, cols, SNR_FMT_INT16, 13);
  fwd.r[5] = job.output(rows, 1, SNR_FMT_INT32, 16);
  fwd.c0 = 16;
  fwd.c1 = inverse_cols(cols);
  job.op(fwd);

  // Q16.16 inputs at full range as well
  const snr_ref_t in32 = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  VecArgs fwd32 = fwd;
  fwd32.r[0] = in32;
  fwd32.r[3] = job.output(rows, cols, SNR_FMT_INT32, 16);
  fwd32.r[4] = job.output(rows, cols, SNR_FMT_INT32, 16);
  fwd32.r[5] = job.output(rows, 1, SNR_FMT_INT32, 16);
  job.op(fwd32);

  VecArgs bwd = vec_args(SNR_VEC_LN_BWD, rows, cols);
  bwd.r[0] = job.input(rows, cols, SNR_FMT_INT16, 12, -8192, 8192);
  bwd.r[1] = gamma;
  bwd.r[2] = fwd.r[4];
  bwd.r[4] = fwd.r[5];
  bwd.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
  bwd.c1 = inverse_cols(cols);
  job.op(bwd);
  VecArgs bwd32 = bwd;
  bwd32.r[0] = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  bwd32.r[2] = fwd32.r[4];
  bwd32.r[4] = fwd32.r[5];
  bwd32.r[3] = job.output(rows, cols, SNR_FMT_INT32, 16);
  job.op(bwd32);

  const uint64_t slot = job.run(2000000);
  h.expect((h.status_word(slot) & SNR_STATUS_OUTCOME_MASK) == SNR_OUTCOME_DONE, "LayerNorm job ends done");
  job.compare();
  h.finish();
}

SNR_TEST(vec_gelu_mse, kGroupSmall | kGroupLarge, 3000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_TRAIN);
  job.tables();

  const unsigned rows = 6, cols = 41;
  VecArgs gelu = vec_args(SNR_VEC_GELU, rows, cols);
  gelu.r[0] = job.input(rows, cols, SNR_FMT_INT16, 12, -6 * 4096, 6 * 4096);
  gelu.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
  gelu.r[4] = job.output(rows, cols, SNR_FMT_INT16, 14);
  job.op(gelu);
  gelu.r[0] = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MAX);
  gelu.r[3] = job.output(rows, cols, SNR_FMT_INT32, 16);
  gelu.r[4] = job.output(rows, cols, SNR_FMT_INT32, 16);
  job.op(gelu);

  VecArgs mse = vec_args(SNR_VEC_MSE, rows, cols);
  mse.r[0] = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
  mse.r[1] = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
  mse.r[3] = job.output(rows, cols, SNR_FMT_INT16, 14);
  mse.c0 = static_cast<int32_t>(q16(2.0 / (rows * cols)));
  job.op(mse, SNR_OPF_GRAD);

  const uint64_t slot = job.run(2000000);
  h.expect((h.status_word(slot) & SNR_STATUS_OUTCOME_MASK) == SNR_OUTCOME_DONE, "GELU and MSE job ends done");
  h.expect(h.reg_read64(SNR_REG_LOSS_LO) != 0, "loss register after MSE");
  job.compare();
  h.finish();
}

SNR_TEST(vec_loss_saturates, kGroupSmall, 2000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_TRAIN);

  // Each difference clamps to 2^31 - 1, so eight squares pass 2^64.
  const unsigned rows = 2, cols = 8;
  VecArgs mse = vec_args(SNR_VEC_MSE, rows, cols);
  mse.r[0] = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MAX - 5, INT32_MAX);
  mse.r[1] = job.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MIN + 5);
  mse.r[3] = job.output(rows, cols, SNR_FMT_INT32, 16);
  mse.c0 = static_cast<int32_t>(q16(0.5));
  job.op(mse, SNR_OPF_GRAD);

  const uint64_t slot = job.run(1000000);
  h.expect(h.status_word(slot) & SNR_STATUS_LOSS_SAT, "status word shows the loss flag");
  h.expect_eq(h.reg_read64(SNR_REG_LOSS_LO), ~uint64_t{0}, "loss register saturated");
  h.expect(h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_LOSS_SAT, "STEP_FLAGS loss flag");
  job.compare();
  h.finish();
}

// The loss flag belongs to the training job, so an inference job that ends
// after a step with a saturated loss shows it clear in its status word.
SNR_TEST(vec_loss_flag_infer, kGroupSmall | kGroupLarge, 2000000) {
  const Layout layout = common_setup(h);
  VecJob step(h, layout, SNR_CLASS_TRAIN);
  const unsigned rows = 2, cols = 8;
  VecArgs mse = vec_args(SNR_VEC_MSE, rows, cols);
  mse.r[0] = step.input(rows, cols, SNR_FMT_INT32, 16, INT32_MAX - 5, INT32_MAX);
  mse.r[1] = step.input(rows, cols, SNR_FMT_INT32, 16, INT32_MIN, INT32_MIN + 5);
  mse.r[3] = step.output(rows, cols, SNR_FMT_INT32, 16);
  mse.c0 = static_cast<int32_t>(q16(0.5));
  step.op(mse, SNR_OPF_GRAD);
  const uint64_t train_slot = step.run(1000000);
  h.expect(h.status_word(train_slot) & SNR_STATUS_LOSS_SAT, "training status word shows the loss flag");

  VecJob infer(h, layout, SNR_CLASS_INFER);
  const snr_ref_t x = infer.input(rows, cols, SNR_FMT_INT16, 8, -100, 100);
  VecArgs scale = vec_args(SNR_VEC_SCALE, rows, cols);
  scale.r[0] = x;
  scale.r[3] = infer.output(rows, cols, SNR_FMT_INT16, 8);
  scale.c0 = static_cast<int32_t>(q16(0.5));
  infer.op(scale);
  const uint64_t infer_slot = infer.run(1000000);
  h.expect_status(infer_slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job after the step");
  h.expect((h.status_word(infer_slot) & SNR_STATUS_LOSS_SAT) == 0, "inference status word shows the loss flag");
  infer.compare();
  h.finish();
}

SNR_TEST(vec_table_reload, kGroupSmall | kGroupLarge, 4000000) {
  const Layout layout = common_setup(h);
  VecJob job(h, layout, SNR_CLASS_TRAIN);
  job.tables();
  TableSpec other = table_spec(SNR_TABLE_EXP);
  other.lo = -8.0;
  other.shift = 13;
  const uint32_t exp_b = job.image(table_image(other));
  const uint32_t exp_a = job.image(table_image(SNR_TABLE_EXP));

  // A long softmax, then loads with no wait bits: each softmax keeps the
  // bank that was active when it started.
  const unsigned rows = 48, cols = 64;
  const snr_ref_t s = job.input(rows, cols, SNR_FMT_INT16, 8, -4096, 4096);
  softmax(job, s, rows, cols, true, 0);
  job.table_load(exp_b, SNR_TABLE_EXP, 0);
  softmax(job, s, rows, cols, true, 0);
  job.table_load(exp_a, SNR_TABLE_EXP, 0);
  job.table_load(exp_b, SNR_TABLE_EXP, 0);
  softmax(job, s, rows, cols, false, 0);

  const uint64_t slot = job.run(3000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "table reload job");
  job.compare();
  h.finish();
}

SNR_TEST(vec_table_reload_preempt, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  VecJob train(h, layout, SNR_CLASS_TRAIN);
  train.tables();
  TableSpec other = table_spec(SNR_TABLE_EXP);
  other.lo = -8.0;
  other.shift = 13;
  const uint32_t exp_b = train.image(table_image(other));
  const unsigned rows = 96, cols = 96;
  const snr_ref_t s = train.input(rows, cols, SNR_FMT_INT16, 8, -4096, 4096);
  softmax(train, s, rows, cols, true, 0);
  train.table_load(exp_b, SNR_TABLE_EXP, 0);
  softmax(train, s, rows, cols, true, 0);

  // The inference job loads its own tables, from another image, while the
  // first training softmax is stopped part way.
  VecJob infer(h, layout, SNR_CLASS_INFER);
  TableSpec third = table_spec(SNR_TABLE_EXP);
  third.lo = -4.0;
  third.shift = 12;
  infer.table_load(infer.image(table_image(third)), SNR_TABLE_EXP);
  infer.table_load(infer.image(table_image(SNR_TABLE_RECIP)), SNR_TABLE_RECIP);
  const snr_ref_t si = infer.input(16, 16, SNR_FMT_INT16, 8, -4096, 4096);
  softmax(infer, si, 16, 16, true, 0);

  const uint64_t train_slot = train.submit();
  const uint64_t vec_start = h.unit_busy(SNR_UNIT_VEC);
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_VEC) > vec_start + 2000; }, 2000000, "the first training softmax");
  const uint64_t infer_slot = infer.submit();
  bool preempted = false;
  h.env.wait_until(
      [&] {
        const uint32_t state = h.reg_read(SNR_REG_STATE);
        preempted = preempted || (state & SNR_STATE_TRAIN_PREEMPTED);
        return (state & SNR_STATE_INFER_ACTIVE) == 0 && h.head(SNR_CLASS_INFER) == h.tail(SNR_CLASS_INFER);
      },
      1000000, "the inference job");
  h.expect(preempted, "training seen preempted while the inference job ran");
  h.wait_jobs(4000000);
  h.model.run_all();
  h.expect_status(train_slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training softmax job");
  h.expect_status(infer_slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference softmax job");
  train.compare();
  infer.compare();
  h.finish();
}

}  // namespace tb

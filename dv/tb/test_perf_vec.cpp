#include <cstdio>

#include "tests.h"
#include "vec_job.h"

namespace tb {

namespace {

struct VecShape {
  const char* name;
  unsigned fn;
  unsigned passes;
};

int32_t inverse_cols(unsigned cols) {
  return static_cast<int32_t>(static_cast<uint32_t>(((uint64_t{1} << 32) / cols + 1) / 2));
}

// One op of the given shape in a job of its own, with INT16 operands.
VecArgs shape_op(VecJob& job, unsigned fn, unsigned rows, unsigned cols, uint8_t& flags) {
  VecArgs args;
  args.fn = static_cast<uint8_t>(fn);
  args.rows = static_cast<uint16_t>(rows);
  args.cols = static_cast<uint16_t>(cols);
  flags = 0;
  switch (fn) {
    case SNR_VEC_SMAX_FWD:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 8, -2048, 2048);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 15);
      break;
    case SNR_VEC_SMAX_BWD:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 15, 0, 2048);
      args.r[1] = job.input(rows, cols, SNR_FMT_INT16, 12, -4096, 4096);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 14);
      break;
    case SNR_VEC_LN_FWD:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 8, -2048, 2048);
      args.r[1] = job.input(1, cols, SNR_FMT_INT16, 12, 2048, 6144);
      args.r[2] = job.input(1, cols, SNR_FMT_INT16, 12, -2048, 2048);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
      args.r[4] = job.output(rows, cols, SNR_FMT_INT16, 13);
      args.r[5] = job.output(rows, 1, SNR_FMT_INT32, 16);
      args.c0 = 16;
      args.c1 = inverse_cols(cols);
      break;
    case SNR_VEC_LN_BWD:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 12, -8192, 8192);
      args.r[1] = job.input(1, cols, SNR_FMT_INT16, 12, 2048, 6144);
      args.r[2] = job.input(rows, cols, SNR_FMT_INT16, 13, -16384, 16384);
      args.r[4] = job.input(rows, 1, SNR_FMT_INT32, 16, 1 << 15, 1 << 18);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
      args.c1 = inverse_cols(cols);
      break;
    case SNR_VEC_GELU:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 12, -6 * 4096, 6 * 4096);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 12);
      args.r[4] = job.output(rows, cols, SNR_FMT_INT16, 14);
      break;
    case SNR_VEC_MSE:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
      args.r[1] = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 14);
      args.c0 = static_cast<int32_t>(q16(2.0 / (rows * cols)));
      flags = SNR_OPF_GRAD;
      break;
    default:
      args.r[0] = job.input(rows, cols, SNR_FMT_INT16, 8, -32768, 32767);
      args.r[1] = job.input(rows, cols, SNR_FMT_INT16, 10, -32768, 32767);
      args.r[3] = job.output(rows, cols, SNR_FMT_INT16, 8);
      break;
  }
  return args;
}

}  // namespace

// Vector busy cycles per element of each function, checked against the
// model. Softmax, softmax backward and both LayerNorm passes must run within
// 10% of one chunk a cycle on rows of 64, 128 and 256 elements, in ops of 128
// rows (T of the reference layer) in the large build and 32 in the small one.
// The other functions are measured on rows of 64, 256 and 1,024 elements.
SNR_TEST(perf_vec, kGroupPerf, 40000000) {
  const Layout layout = common_setup(h);
  {
    VecJob tables(h, layout, SNR_CLASS_TRAIN);
    tables.tables();
    const uint64_t slot = tables.run(2000000);
    h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "table job");
  }

  constexpr double kMargin = 1.10;
  const VecShape shapes[] = {
      {"softmax fwd", SNR_VEC_SMAX_FWD, 3}, {"softmax bwd", SNR_VEC_SMAX_BWD, 2}, {"layernorm fwd", SNR_VEC_LN_FWD, 3},
      {"layernorm bwd", SNR_VEC_LN_BWD, 2}, {"gelu", SNR_VEC_GELU, 1},          {"mse", SNR_VEC_MSE, 1},
      {"add", SNR_VEC_ADD, 1},
  };
  const unsigned lanes = h.build.vec_lanes;
  for (const VecShape& s : shapes) {
    const bool bounded = s.passes > 1;
    const unsigned rows = bounded ? (h.build.large() ? 128 : 32) : (h.build.large() ? 16 : 4);
    const unsigned widths[3] = {64u, bounded ? 128u : 256u, bounded ? 256u : 1024u};
    for (unsigned cols : widths) {
      VecJob job(h, layout, SNR_CLASS_TRAIN);
      uint8_t flags = 0;
      job.op(shape_op(job, s.fn, rows, cols, flags), flags);
      const uint64_t before = h.unit_busy(SNR_UNIT_VEC);
      const uint64_t slot = job.run(4000000);
      const uint64_t busy = h.unit_busy(SNR_UNIT_VEC) - before;
      h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, std::string(s.name) + " job");
      job.compare();
      const double elements = double(rows) * cols;
      const double chunk = double(s.passes) / lanes;
      std::printf("  %-14s %3u x %-5u %7llu vector cycles, %.3f cycles per element (one chunk a cycle: %.3f)\n",
                  s.name, rows, cols, static_cast<unsigned long long>(busy), busy / elements, chunk);
      const std::string shape = std::string(s.name) + " " + std::to_string(rows) + " x " + std::to_string(cols);
      h.note(shape + ": " + std::to_string(busy) + " vector cycles");
      if (bounded) {
        h.expect(busy / elements <= kMargin * chunk, shape + ": within 10% of one chunk a cycle");
      }
    }
  }
  h.finish();
}

}  // namespace tb

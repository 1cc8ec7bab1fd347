#include <algorithm>
#include <cmath>

#include "tests.h"

namespace tb {

namespace {

struct GemmCase {
  unsigned mode, m, n, k;
  unsigned a_fmt, b_fmt, out_fmt;
};

unsigned round16(unsigned bytes) { return (bytes + 15) & ~15u; }

// Runs one GEMM as an inference job: operands and a random canvas under C
// come in by DMA, C goes out as whole lines so untouched bytes are seen.
void run_case(Harness& h, const Layout& layout, const GemmCase& c, uint64_t& out_offset) {
  const bool a_t = c.mode == SNR_GEMM_ATB, b_t = c.mode == SNR_GEMM_ABT;
  const unsigned a_rows = a_t ? c.k : c.m, a_cols = a_t ? c.m : c.k;
  const unsigned b_rows = b_t ? c.n : c.k, b_cols = b_t ? c.k : c.n;
  const unsigned a_frac = c.a_fmt == SNR_FMT_INT8 ? h.rng() % 9 : 0;
  const unsigned b_frac = c.b_fmt == SNR_FMT_INT8 ? h.rng() % 9 : 0;
  auto range = [&](unsigned fmt) -> int64_t { return fmt == SNR_FMT_INT8 ? 127 : (h.rng() % 4 == 0 ? 32767 : 2000); };
  const int64_t a_max = range(c.a_fmt), b_max = range(c.b_fmt);

  // operands in memory, rows at a 16-byte pitch with an occasional gap
  const unsigned a_row = a_cols * fmt_bytes(c.a_fmt), b_row = b_cols * fmt_bytes(c.b_fmt);
  const unsigned a_pitch = round16(a_row) + 16 * (h.rng() % 2), b_pitch = round16(b_row) + 16 * (h.rng() % 2);
  h.mem_load(kScratch0, matrix(h.rng, a_rows, a_cols, c.a_fmt, -a_max - (a_max == 127), a_max, a_pitch));
  h.mem_load(kScratch0 + 0x40000, matrix(h.rng, b_rows, b_cols, c.b_fmt, -b_max - (b_max == 127), b_max, b_pitch));
  const unsigned c_lines = row_lines(c.n, c.out_fmt);
  h.mem_load(kScratch0 + 0x60000, random_bytes(h.rng, size_t{c.m} * c_lines * SNR_LINE_BYTES));

  // scratchpad
  const unsigned a_lines = row_lines(a_cols, c.a_fmt), b_lines = row_lines(b_cols, c.b_fmt);
  const unsigned a_spitch = a_lines + h.rng() % 2, b_spitch = b_lines + h.rng() % 2;
  const uint32_t a_line = layout.infer_data;
  const uint32_t b_line = a_line + a_rows * a_spitch;
  const uint32_t c_line = b_line + b_rows * b_spitch;

  // requantization that keeps most outputs in range and saturates some
  const double a_mag = static_cast<double>(a_max << a_frac), b_mag = static_cast<double>(b_max << b_frac);
  const int16_t m0 = static_cast<int16_t>(static_cast<int>(h.rng() % 65536) - 32768);
  const double acc_bits = std::log2(a_mag * b_mag * std::sqrt(static_cast<double>(c.k)) + 1) + std::log2(std::abs(m0) + 1.0);
  const int out_bits = c.out_fmt == SNR_FMT_INT8 ? 8 : c.out_fmt == SNR_FMT_INT16 ? 16 : 32;
  const int shift = std::clamp(static_cast<int>(acc_bits) - out_bits + 2 + static_cast<int>(h.rng() % 4) - 1, 0, 63);

  Program p;
  p.load(0, kEntryIn, 0, a_pitch, a_row, static_cast<uint16_t>(a_rows), a_line, static_cast<uint16_t>(a_spitch));
  p.load(0, kEntryIn, 0x40000, b_pitch, b_row, static_cast<uint16_t>(b_rows), b_line, static_cast<uint16_t>(b_spitch));
  p.load(0, kEntryIn, 0x60000, c_lines * 64, c_lines * 64, static_cast<uint16_t>(c.m), c_line, static_cast<uint16_t>(c_lines));
  GemmArgs g;
  g.mode = static_cast<uint8_t>(c.mode);
  g.m = static_cast<uint16_t>(c.m);
  g.n = static_cast<uint16_t>(c.n);
  g.k = static_cast<uint16_t>(c.k);
  g.m0 = m0;
  g.out_fmt = static_cast<uint8_t>(c.out_fmt);
  g.out_shift = static_cast<uint8_t>(shift);
  g.a = ref(a_line, static_cast<uint16_t>(a_spitch), static_cast<uint8_t>(c.a_fmt), static_cast<uint8_t>(a_frac));
  g.b = ref(b_line, static_cast<uint16_t>(b_spitch), static_cast<uint8_t>(c.b_fmt), static_cast<uint8_t>(b_frac));
  g.c = ref(c_line, static_cast<uint16_t>(c_lines), static_cast<uint8_t>(c.out_fmt));
  const unsigned gemm_op = p.gemm(kWaitDma, g);
  const uint32_t c_bytes = c.m * c_lines * 64;
  if (out_offset + c_bytes > kScratchSize) out_offset = 0;
  p.store(kWaitGemm, kEntryOut, out_offset, c_lines * 64, c_lines * 64, static_cast<uint16_t>(c.m), c_line,
          static_cast<uint16_t>(c_lines));
  p.end();

  const uint64_t slot = run_program(h, SNR_CLASS_INFER, p, layout.infer_prog, kInferImage, 2000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "GEMM job");
  h.compare_region({kScratch1 + out_offset, kScratch1 + out_offset + c_bytes, "C of " + describe_op(p.op(gemm_op))});
  out_offset = (out_offset + c_bytes + 255) & ~uint64_t{255};
}

}  // namespace

SNR_TEST(gemm_modes, kGroupSmall | kGroupLarge, 20000000) {
  const Layout layout = common_setup(h);
  const unsigned a = h.build.array;
  const GemmCase shapes[] = {
      {0, 1, 1, 1, SNR_FMT_INT16, SNR_FMT_INT16, SNR_FMT_INT32},
      {0, a, a, 1, SNR_FMT_INT8, SNR_FMT_INT8, SNR_FMT_INT8},
      {0, a + 1, a - 1, a - 1, SNR_FMT_INT16, SNR_FMT_INT8, SNR_FMT_INT16},
      {0, a - 1, a + 1, a + 1, SNR_FMT_INT8, SNR_FMT_INT16, SNR_FMT_INT32},
      {0, 2 * a + 3, a + 5, 2 * a + 1, SNR_FMT_INT16, SNR_FMT_INT16, SNR_FMT_INT16},
      {0, 1, 1, a + 1, SNR_FMT_INT16, SNR_FMT_INT8, SNR_FMT_INT8},
      {0, a, 2 * a, 3 * a, SNR_FMT_INT16, SNR_FMT_INT8, SNR_FMT_INT32},
  };
  uint64_t out_offset = 0;
  for (unsigned mode = SNR_GEMM_AB; mode <= SNR_GEMM_ABT; ++mode) {
    for (GemmCase c : shapes) {
      c.mode = mode;
      run_case(h, layout, c, out_offset);
    }
  }
  h.finish();
}

}  // namespace tb

#include <cstring>

#include "check.h"
#include "snr_model.h"

using namespace snr;

namespace {

constexpr uint32_t kWinBase = 0;
constexpr uint32_t kWinLimit = 4096;

// scratchpad element access for a row-major tensor
void put(Model& m, const Ref& ref, uint32_t row, uint32_t col, int64_t value) {
  uint64_t byte = (uint64_t(ref.line) + uint64_t(row) * ref.pitch) * 64 + col * fmt_bytes(ref.fmt);
  for (unsigned i = 0; i < fmt_bytes(ref.fmt); i++) m.spad[byte + i] = uint8_t(uint64_t(value) >> (8 * i));
}

int64_t get(const Model& m, const Ref& ref, uint32_t row, uint32_t col) {
  uint64_t byte = (uint64_t(ref.line) + uint64_t(row) * ref.pitch) * 64 + col * fmt_bytes(ref.fmt);
  uint64_t v = 0;
  for (unsigned i = 0; i < fmt_bytes(ref.fmt); i++) v |= uint64_t(m.spad[byte + i]) << (8 * i);
  unsigned bits = 8 * fmt_bytes(ref.fmt);
  return int64_t(v << (64 - bits)) >> (64 - bits);
}

void put_matrix(Model& m, const Ref& ref, const std::vector<std::vector<int64_t>>& rows) {
  for (uint32_t r = 0; r < rows.size(); r++)
    for (uint32_t c = 0; c < rows[r].size(); c++) put(m, ref, r, c, rows[r][c]);
}

Ref ref(uint32_t line, uint16_t pitch, uint8_t fmt, uint8_t frac = 0) { return Ref{line, pitch, fmt, frac}; }

// GEMM
GemmOp gemm(uint8_t mode, uint16_t m, uint16_t n, uint16_t k, int16_t m0, uint8_t fmt, uint8_t shift,
            Ref a, Ref b, Ref c) {
  GemmOp op;
  op.hdr.subop = mode;
  op.m = m;
  op.n = n;
  op.k = k;
  op.m0 = m0;
  op.out_fmt = fmt;
  op.out_shift = shift;
  op.a = a;
  op.b = b;
  c.fmt = fmt;
  op.c = c;
  return op;
}

void check_c(const Model& m, const Ref& c, const std::vector<std::vector<int64_t>>& expect) {
  for (uint32_t r = 0; r < expect.size(); r++)
    for (uint32_t j = 0; j < expect[r].size(); j++) CHECK_EQ(get(m, c, r, j), expect[r][j]);
}

void test_gemm_modes() {
  Model m(kSmallBuild);
  Ref a = ref(10, 1, FMT_INT8), b = ref(20, 1, FMT_INT8), c = ref(30, 1, FMT_INT16);
  put_matrix(m, a, {{1, 2}, {3, 4}});
  put_matrix(m, b, {{5, 6}, {7, 8}});

  // A x B, bytes past column 1 keep their old value
  std::memset(&m.spad[30 * 64], 0xAA, 2 * 64);
  OpResult r = m.exec_op(encode(gemm(GEMM_AB, 2, 2, 2, 1, FMT_INT16, 0, a, b, c)), CLS_TRAIN,
                         kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);
  CHECK_EQ(r.units, 1);
  check_c(m, c, {{19, 22}, {43, 50}});
  CHECK_EQ(m.spad[30 * 64 + 4], 0xAA);
  CHECK_EQ(m.spad[31 * 64 + 63], 0xAA);

  // A^T x B with an INT8 shift of 1 on A
  Ref a1 = a;
  a1.frac = 1;
  m.exec_op(encode(gemm(GEMM_ATB, 2, 2, 2, 1, FMT_INT16, 0, a1, b, c)), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, c, {{52, 60}, {76, 88}});

  // A x B^T with an INT16 B
  Ref b16 = ref(40, 1, FMT_INT16);
  put_matrix(m, b16, {{5, 6}, {7, 8}});
  m.exec_op(encode(gemm(GEMM_ABT, 2, 2, 2, 1, FMT_INT16, 0, a, b16, c)), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, c, {{17, 23}, {39, 53}});

  // requantization, 22 * 3 / 4 = 16.5 rounds to 17
  Ref c8 = ref(50, 1, FMT_INT8);
  r = m.exec_op(encode(gemm(GEMM_AB, 2, 2, 2, 3, FMT_INT8, 2, a, b, c8)), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(!r.sat);
  check_c(m, c8, {{14, 17}, {32, 38}});

  // saturation to INT8, and the GRAD flag marks the step invalid
  GemmOp sat_op = gemm(GEMM_AB, 2, 2, 2, 100, FMT_INT8, 0, a, b, c8);
  r = m.exec_op(encode(sat_op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  CHECK(!m.step.step_invalid);
  check_c(m, c8, {{127, 127}, {127, 127}});
  sat_op.hdr.flags = FLAG_GRAD;
  r = m.exec_op(encode(sat_op), CLS_INFER, kWinBase, kWinLimit);
  CHECK(!m.step.step_invalid);
  r = m.exec_op(encode(sat_op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(m.step.step_invalid);

  // negative ties: -2 / 4 -> 0 and -6 / 4 -> -1, INT32 output
  Ref one_a = ref(60, 1, FMT_INT8), one_b = ref(61, 1, FMT_INT8), one_c = ref(62, 1, FMT_INT32);
  put(m, one_a, 0, 0, -1);
  put(m, one_b, 0, 0, 2);
  m.exec_op(encode(gemm(GEMM_AB, 1, 1, 1, 1, FMT_INT32, 2, one_a, one_b, one_c)), CLS_TRAIN, 0, 100);
  CHECK_EQ(get(m, one_c, 0, 0), 0);
  put(m, one_a, 0, 0, -3);
  m.exec_op(encode(gemm(GEMM_AB, 1, 1, 1, 1, FMT_INT32, 2, one_a, one_b, one_c)), CLS_TRAIN, 0, 100);
  CHECK_EQ(get(m, one_c, 0, 0), -1);
}

void test_gemm_tiles() {
  // 9 x 9 x 9 on 8 x 8 tiles: four tiles, the first one alone, then the rest
  Model m(kSmallBuild);
  Ref a = ref(100, 1, FMT_INT8), b = ref(200, 1, FMT_INT8), c = ref(300, 1, FMT_INT32);
  const int n = 9;
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      put(m, a, i, j, (i * 7 + j * 3) % 19 - 9);
      put(m, b, i, j, (i * 5 + j * 11) % 23 - 11);
    }
  std::memset(&m.spad[300 * 64], 0x5A, 9 * 64);

  GemmOp op = gemm(GEMM_AB, n, n, n, 1, FMT_INT32, 0, a, b, c);
  OpOptions first;
  first.max_units = 1;
  OpResult r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit, first);
  CHECK_EQ(r.units, 4);
  CHECK_EQ(r.next, 1);
  CHECK_EQ(m.spad[300 * 64 + 8 * 4], 0x5A);   // column 8 of row 0 is tile 1
  CHECK_EQ(m.spad[308 * 64], 0x5A);           // row 8 is tile 2
  CHECK_EQ(m.stats[STAT_TILES], 1);

  OpOptions rest;
  rest.first_unit = 1;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit, rest);
  CHECK_EQ(r.next, 4);
  CHECK_EQ(m.stats[STAT_TILES], 4);
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) {
      int64_t acc = 0;
      for (int k = 0; k < n; k++) acc += ((i * 7 + k * 3) % 19 - 9) * ((k * 5 + j * 11) % 23 - 11);
      CHECK_EQ(get(m, c, i, j), acc);
    }
  CHECK_EQ(m.spad[300 * 64 + 36], 0x5A);  // past column 8 of an INT32 row
}

void test_gemm_errors() {
  Model m(kSmallBuild);
  Ref a = ref(10, 1, FMT_INT8), b = ref(20, 1, FMT_INT8), c = ref(30, 1, FMT_INT16);
  GemmOp op = gemm(GEMM_AB, 2, 2, 2, 1, FMT_INT16, 0, a, b, c);

  GemmOp bad = op;
  bad.hdr.subop = 3;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);
  bad = op;
  bad.a.frac = 9;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);
  bad = op;
  bad.b.fmt = FMT_INT16;
  bad.b.frac = 1;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);
  bad = op;
  bad.c.fmt = FMT_INT32;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);
  bad = op;
  bad.k = 0;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);
  bad = op;
  bad.out_shift = 64;
  CHECK_EQ(m.exec_op(encode(bad), CLS_TRAIN, 0, 100).err, ERR_BAD_OP);

  // c rows end at line 31, so a limit of 31 fails and 32 passes
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, 10, 31).err, ERR_WINDOW);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, 11, 40).err, ERR_WINDOW);
  CHECK(m.exec_op(encode(op), CLS_TRAIN, 10, 32).ok());
}

}  // namespace

void test_gemm() {
  test_gemm_modes();
  test_gemm_tiles();
  test_gemm_errors();
}

// VECTOR
namespace {

VecOp vec(uint8_t fn, uint16_t rows, uint16_t cols) {
  VecOp op;
  op.hdr.subop = fn;
  op.rows = rows;
  op.cols = cols;
  return op;
}

TableImage exp_image() {
  // e^x at -4, -3, -2, -1, 0 in Q16.16, one segment per unit
  TableImage t;
  t.id = TBL_EXP;
  t.n = 5;
  t.seg = 16;
  t.below = TPOL_ZERO;
  t.above = TPOL_CLAMP;
  t.x0 = -262144;
  t.entry = {{1200, 2063, 0, 0}, {3263, 5606, 0, 0}, {8869, 15240, 0, 0},
             {24109, 41427, 0, 0}, {65536, 0, 0, 0}};
  return t;
}

TableImage recip_image() {
  // 1/x on [1, 2) as one linear segment
  TableImage t;
  t.id = TBL_RECIP;
  t.n = 1;
  t.seg = 16;
  t.x0 = 65536;
  t.entry = {{65536, -32768, 0, 0}};
  return t;
}

TableImage rsqrt_image() {
  // 1/sqrt(x) at 1 and 3, segments of 2
  TableImage t;
  t.id = TBL_RSQRT;
  t.n = 2;
  t.seg = 17;
  t.x0 = 65536;
  t.entry = {{65536, -27699, 0, 0}, {37837, -8528, 0, 0}};
  return t;
}

// Loads an image through a table load op, as a program would.
OpResult load_table(Model& m, Class cls, const TableImage& image, uint32_t line) {
  std::vector<uint8_t> bytes = encode_table_image(image);
  std::memcpy(&m.spad[uint64_t(line) * 64], bytes.data(), bytes.size());
  VecOp op = vec(VEC_TLOAD, 1, 1);
  op.r[0] = ref(line, 0, 0);
  op.c0 = image.id;
  return m.exec_op(encode(op), cls, kWinBase, kWinLimit);
}

void test_elementwise() {
  Model m(kSmallBuild);

  // add with a broadcast row, INT16 with 8 fraction bits
  Ref x = ref(10, 1, FMT_INT16, 8), y = ref(20, 1, FMT_INT16, 8), out = ref(30, 1, FMT_INT16, 8);
  put_matrix(m, x, {{256, 512}, {768, -256}});
  put_matrix(m, y, {{128, 64}});
  std::memset(&m.spad[30 * 64], 0xFF, 2 * 64);
  VecOp op = vec(VEC_ADD, 2, 2);
  op.hdr.flags = FLAG_BCAST1;
  op.r[0] = x;
  op.r[1] = y;
  op.r[3] = out;
  OpResult r = m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK_EQ(r.units, 2);
  check_c(m, out, {{384, 576}, {896, -192}});
  CHECK_EQ(m.spad[30 * 64 + 4], 0);   // rest of the line is zero
  CHECK_EQ(m.spad[31 * 64 + 63], 0);

  // sub
  op.hdr.subop = VEC_SUB;
  m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit);
  check_c(m, out, {{128, 448}, {640, -320}});

  // mul in Q16.16
  Ref q = ref(40, 1, FMT_INT32, 16), q2 = ref(41, 1, FMT_INT32, 16), qo = ref(42, 1, FMT_INT32, 16);
  put(m, q, 0, 0, 98304);
  put(m, q2, 0, 0, -163840);
  op = vec(VEC_MUL, 1, 1);
  op.r[0] = q;
  op.r[1] = q2;
  op.r[3] = qo;
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK_EQ(get(m, qo, 0, 0), -245760);

  // scale by 0.5 into INT8, ties toward plus infinity
  Ref i8 = ref(50, 1, FMT_INT8), o8 = ref(51, 1, FMT_INT8);
  put_matrix(m, i8, {{3, -3, 127}});
  op = vec(VEC_SCALE, 1, 3);
  op.r[0] = i8;
  op.r[3] = o8;
  op.c0 = 32768;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, o8, {{2, -1, 64}});
  CHECK(!r.sat);

  // convert with saturation
  put(m, q, 0, 0, 200 * 65536);
  op = vec(VEC_CONVERT, 1, 1);
  op.r[0] = q;
  op.r[3] = o8;
  op.hdr.flags = FLAG_GRAD;
  m.step.step_invalid = false;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  CHECK(m.step.step_invalid);
  CHECK_EQ(get(m, o8, 0, 0), 127);

  // bad fields and the window
  op = vec(VEC_ADD, 0, 2);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = vec(12, 1, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = vec(VEC_ADD, 1, 1);
  op.r[1].fmt = 3;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = vec(VEC_ADD, 2, 40);  // INT32 rows of 40 take 3 lines
  op.r[0] = ref(100, 3, FMT_INT32);
  op.r[1] = ref(200, 0, FMT_INT32);
  op.r[3] = ref(300, 3, FMT_INT32);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, 100, 305).err, ERR_WINDOW);
  CHECK(m.exec_op(encode(op), CLS_TRAIN, 100, 306).ok());
}

void test_tables() {
  Model m(kSmallBuild);

  // first load goes to bank 1, the second to bank 0
  CHECK(load_table(m, CLS_TRAIN, exp_image(), 500).ok());
  CHECK_EQ(m.tables[CLS_TRAIN].status_bits() & 7, 6);
  CHECK(load_table(m, CLS_TRAIN, exp_image(), 500).ok());
  CHECK_EQ(m.tables[CLS_TRAIN].status_bits() & 7, 3);
  CHECK_EQ(m.tables[CLS_INFER].status_bits(), 0);

  // a bad image leaves the shadow bank invalid and the active bank as it was
  TableImage bad = exp_image();
  bad.magic = 0x12345678;
  CHECK_EQ(load_table(m, CLS_TRAIN, bad, 500).err, ERR_BAD_TABLE);
  CHECK_EQ(m.tables[CLS_TRAIN].status_bits() & 7, 1);
  TableImage wrong_id = exp_image();
  wrong_id.id = TBL_RECIP;
  std::vector<uint8_t> bytes = encode_table_image(wrong_id);
  std::memcpy(&m.spad[500 * 64], bytes.data(), bytes.size());
  VecOp op = vec(VEC_TLOAD, 1, 1);
  op.r[0] = ref(500, 0, 0);
  op.c0 = TBL_EXP;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_TABLE);
  op.c0 = 4;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);

  // the entry lines must lie in the window too
  CHECK_EQ(load_table(m, CLS_INFER, exp_image(), 500).err, ERR_NONE);
  bytes = encode_table_image(exp_image());
  std::memcpy(&m.spad[500 * 64], bytes.data(), bytes.size());
  op.c0 = TBL_EXP;
  CHECK_EQ(m.exec_op(encode(op), CLS_INFER, 0, 501).err, ERR_WINDOW);
  CHECK(m.exec_op(encode(op), CLS_INFER, 0, 502).ok());

  // an op needing a table never loaded
  Model fresh(kSmallBuild);
  VecOp smax = vec(VEC_SMAX_FWD, 1, 4);
  smax.r[0] = ref(10, 1, FMT_INT16, 8);
  smax.r[3] = ref(20, 1, FMT_INT32, 16);
  CHECK_EQ(fresh.exec_op(encode(smax), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_NO_TABLE);
  load_table(fresh, CLS_TRAIN, exp_image(), 500);
  CHECK_EQ(fresh.exec_op(encode(smax), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_NO_TABLE);
  load_table(fresh, CLS_TRAIN, recip_image(), 510);
  CHECK(fresh.exec_op(encode(smax), CLS_TRAIN, kWinBase, kWinLimit).ok());
  CHECK_EQ(fresh.exec_op(encode(smax), CLS_INFER, kWinBase, kWinLimit).err, ERR_NO_TABLE);
}

void test_softmax() {
  Model m(kSmallBuild);
  load_table(m, CLS_TRAIN, exp_image(), 500);
  load_table(m, CLS_TRAIN, recip_image(), 510);

  // x - max = 0, -1, -2, -3, so e = 65536, 24109, 8869, 3263, S = 101777,
  // q = S, recip(q) = 65536 + rnd(-32768 * 36241, 16) = 47416
  Ref s = ref(10, 1, FMT_INT16, 8), a = ref(20, 1, FMT_INT32, 16);
  put_matrix(m, s, {{768, 512, 256, 0}, {768, 512, 256, 0}});
  VecOp op = vec(VEC_SMAX_FWD, 1, 4);
  op.r[0] = s;
  op.r[3] = a;
  OpResult r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);
  CHECK_EQ(r.bank[TBL_EXP], 1);
  check_c(m, a, {{47416, 17443, 6417, 2361}});

  // causal with offset 0: row 0 has one valid element, row 1 has two
  op = vec(VEC_SMAX_FWD, 2, 4);
  op.hdr.flags = FLAG_CAUSAL;
  op.r[0] = s;
  op.r[3] = a;
  std::memset(&m.spad[20 * 64], 0x77, 2 * 64);
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, a, {{65536, 0, 0, 0}, {53482, 19675, 0, 0}});

  // offset -1: row 0 has no valid element and is written as zeros
  op.c1 = -1;
  std::memset(&m.spad[20 * 64], 0x77, 2 * 64);
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, a, {{0, 0, 0, 0}, {65536, 0, 0, 0}});

  // a reload while a softmax is stopped: the resumed rows keep the latched bank
  TableImage flat = exp_image();
  for (auto& e : flat.entry) e = {65536, 0, 0, 0};
  op.c1 = 0;
  OpOptions part;
  part.max_units = 1;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit, part);
  CHECK_EQ(r.next, 1);
  load_table(m, CLS_TRAIN, flat, 520);
  OpOptions resume;
  resume.first_unit = 1;
  resume.bank = r.bank;
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit, resume);
  check_c(m, a, {{65536, 0, 0, 0}, {53482, 19675, 0, 0}});

  // two equal elements: S = 2^17, p = 17, q = 1.0 and a = 0.5 each
  op = vec(VEC_SMAX_FWD, 1, 2);
  op.r[0] = ref(70, 1, FMT_INT32, 16);
  op.r[3] = a;
  put_matrix(m, op.r[0], {{-5, -5}});
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, a, {{32768, 32768}});

  // an exp table with e^0 = 0.25: three elements give S = 0.75, p = 15,
  // q = 1.5, recip(q) = 0.75 and a = 0.375 each
  TableImage quarter = exp_image();
  quarter.entry[4] = {16384, 0, 0, 0};
  load_table(m, CLS_TRAIN, quarter, 530);
  op.cols = 3;
  put_matrix(m, op.r[0], {{0, 0, 0}});
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, a, {{24576, 24576, 24576}});

  // a row sum that is not positive writes zeros
  quarter.entry[4] = {-3, 0, 0, 0};
  load_table(m, CLS_TRAIN, quarter, 530);
  std::memset(&m.spad[20 * 64], 0x77, 64);
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, a, {{0, 0, 0}});

  // softmax backward: a = 0.5, 0.5 and da = 1, 3 give G = 2 and ds = -0.5, 0.5
  Ref pa = ref(40, 1, FMT_INT32, 16), pda = ref(50, 1, FMT_INT32, 16), ds = ref(60, 1, FMT_INT32, 16);
  put_matrix(m, pa, {{32768, 32768}});
  put_matrix(m, pda, {{65536, 196608}});
  op = vec(VEC_SMAX_BWD, 1, 2);
  op.r[0] = pa;
  op.r[1] = pda;
  op.r[3] = ds;
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, ds, {{-32768, 32768}});
  op.hdr.flags = FLAG_CAUSAL;
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, ds, {{16384, 0}});

  // G = sum a da saturates: a = da = 16384.0 gives ds = INT32_MIN
  op = vec(VEC_SMAX_BWD, 1, 1);
  op.r[0] = pa;
  op.r[1] = pda;
  op.r[3] = ds;
  put(m, pa, 0, 0, 1 << 30);
  put(m, pda, 0, 0, 1 << 30);
  OpResult big = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(big.sat);
  CHECK_EQ(get(m, ds, 0, 0), INT32_MIN);
}

void test_layernorm() {
  Model m(kSmallBuild);
  load_table(m, CLS_TRAIN, rsqrt_image(), 500);
  Ref x = ref(10, 1, FMT_INT32, 16), gamma = ref(20, 0, FMT_INT32, 16), beta = ref(21, 0, FMT_INT32, 16);
  Ref y = ref(30, 1, FMT_INT32, 16), xhat = ref(40, 1, FMT_INT32, 16), rstd = ref(50, 1, FMT_INT32, 16);

  VecOp op = vec(VEC_LN_FWD, 1, 4);
  op.r[0] = x;
  op.r[1] = gamma;
  op.r[2] = beta;
  op.r[3] = y;
  op.r[4] = xhat;
  op.r[5] = rstd;
  op.c1 = 1 << 29;

  // an all-equal row with eps = 1: rstd 1, xhat 0, y = beta
  put_matrix(m, x, {{131072, 131072, 131072, 131072}});
  put_matrix(m, gamma, {{65536, 65536, 65536, 65536}});
  put_matrix(m, beta, {{32768, -16384, 0, 65536}});
  std::memset(&m.spad[50 * 64], 0x33, 64);
  op.c0 = 65536;
  OpResult r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);
  check_c(m, y, {{32768, -16384, 0, 65536}});
  check_c(m, xhat, {{0, 0, 0, 0}});
  CHECK_EQ(get(m, rstd, 0, 0), 65536);
  CHECK_EQ(get(m, rstd, 0, 15), 0);

  // eps = 0.75 has an odd p of 15, so h = -1, q = 3 and rstd = 2 * rsqrt(3)
  op.c0 = 49152;
  CHECK(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).ok());
  CHECK_EQ(get(m, rstd, 0, 0), 75674);

  // the same row with eps = 0 has v = 0
  op.c0 = 0;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);

  // var 4 (h = 1) and var 0.25 (h = -1), two columns, gamma 2 and 0.5
  op.cols = 2;
  op.c1 = 1 << 30;
  op.rows = 2;
  put_matrix(m, x, {{65536, 327680}, {65536, 131072}});
  put_matrix(m, gamma, {{131072, 32768}});
  put_matrix(m, beta, {{0, 65536}});
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  check_c(m, xhat, {{-65536, 65536}, {-65536, 65536}});
  check_c(m, y, {{-131072, 98304}, {-131072, 98304}});
  CHECK_EQ(get(m, rstd, 0, 0), 32768);
  CHECK_EQ(get(m, rstd, 1, 0), 131072);

  // seven equal elements of 2^30: the formula would give a mean of 2^30 - 1
  // and xhat of 1, the all-equal rule gives x_0 and xhat of 0
  Ref x7 = ref(110, 1, FMT_INT32, 16), y7 = ref(111, 1, FMT_INT32, 16), xhat7 = ref(112, 1, FMT_INT32, 16);
  Ref gamma7 = ref(113, 0, FMT_INT32, 16), beta7 = ref(114, 0, FMT_INT32, 16);
  for (uint32_t j = 0; j < 7; j++) {
    put(m, x7, 0, j, 1 << 30);
    put(m, gamma7, 0, j, 65536);
    put(m, beta7, 0, j, 0);
  }
  VecOp seven = vec(VEC_LN_FWD, 1, 7);
  seven.r = {x7, gamma7, beta7, y7, xhat7, rstd};
  seven.c0 = 65536;
  seven.c1 = 306783378;  // round(2^31 / 7)
  r = m.exec_op(encode(seven), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  check_c(m, xhat7, {{0, 0, 0, 0, 0, 0, 0}});

  // full-scale elements with c1 = 1: V = 2^48 - 2^17 is clamped to 2^47 - 1,
  // so var = 1.0 and rstd = 1.0 rather than var = 2.0
  Ref x4 = ref(120, 1, FMT_INT32, 16), y4 = ref(121, 1, FMT_INT32, 16), xhat4 = ref(122, 1, FMT_INT32, 16);
  put_matrix(m, x4, {{INT32_MAX, INT32_MIN, INT32_MAX, INT32_MIN}});
  VecOp full = seven;
  full.cols = 4;
  full.r = {x4, gamma7, beta7, y4, xhat4, rstd};
  full.c0 = 0;
  full.c1 = 1;
  r = m.exec_op(encode(full), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(r.sat);
  CHECK_EQ(get(m, rstd, 0, 0), 65536);
  check_c(m, xhat4, {{INT32_MAX, INT32_MIN, INT32_MAX, INT32_MIN}});

  // backward: dx = rstd * (g - mean g - xhat * mean(g * xhat))
  Ref dy = ref(60, 1, FMT_INT32, 16), xh = ref(70, 1, FMT_INT32, 16), rs = ref(80, 1, FMT_INT32, 16);
  Ref g1 = ref(90, 0, FMT_INT32, 16), dx = ref(100, 1, FMT_INT32, 16);
  put_matrix(m, dy, {{65536, 0, 0, 0}});
  put_matrix(m, xh, {{-65536, -65536, 65536, 65536}});
  put_matrix(m, g1, {{65536, 65536, 65536, 65536}});
  put(m, rs, 0, 0, 32768);
  VecOp bwd = vec(VEC_LN_BWD, 1, 4);
  bwd.r[0] = dy;
  bwd.r[1] = g1;
  bwd.r[2] = xh;
  bwd.r[3] = dx;
  bwd.r[4] = rs;
  bwd.c1 = 1 << 29;
  r = m.exec_op(encode(bwd), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  check_c(m, dx, {{16384, -16384, 0, 0}});

  // B = 2^48 - 2^17 is clamped to 48 bits: with c1 = 1, m1 = 8 and m2 = 1.0
  Ref dy8 = ref(130, 1, FMT_INT32, 16), g8 = ref(131, 0, FMT_INT32, 16), xh8 = ref(132, 1, FMT_INT32, 16);
  Ref dx8 = ref(133, 1, FMT_INT32, 16);
  for (uint32_t j = 0; j < 8; j++) {
    put(m, dy8, 0, j, INT32_MAX);
    put(m, g8, 0, j, 65536);
    put(m, xh8, 0, j, 1 << 30);
  }
  put(m, rs, 0, 0, 65536);
  VecOp wide = vec(VEC_LN_BWD, 1, 8);
  wide.r = {dy8, g8, xh8, dx8, rs, Ref{}};
  wide.c1 = 1;
  r = m.exec_op(encode(wide), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  for (uint32_t j = 0; j < 8; j++) CHECK_EQ(get(m, dx8, 0, j), 1073741815);

  // rsqrt never loaded for inference
  CHECK_EQ(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).err, ERR_NO_TABLE);
}

void test_gelu_mse() {
  Model m(kSmallBuild);
  TableImage gelu;
  gelu.id = TBL_GELU;
  gelu.n = 2;
  gelu.seg = 16;
  gelu.x0 = 0;
  gelu.below = TPOL_ZERO;
  gelu.above = TPOL_IDENT;
  gelu.entry = {{0, 65536, 32768, 16384}, {65536, 0, 49152, 0}};
  CHECK(load_table(m, CLS_INFER, gelu, 500).ok());

  Ref x = ref(10, 1, FMT_INT32, 16), v = ref(20, 1, FMT_INT32, 16), d = ref(30, 1, FMT_INT16, 8);
  put_matrix(m, x, {{32768, 65536, -1, 200000}});
  VecOp op = vec(VEC_GELU, 1, 4);
  op.r[0] = x;
  op.r[3] = v;
  op.r[4] = d;
  CHECK(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).ok());
  check_c(m, v, {{32768, 65536, 0, 200000}});
  check_c(m, d, {{160, 192, 0, 256}});
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_NO_TABLE);

  // MSE: d = 2, 0 so dx = 1, 0 with k = 0.5, and the loss gains 2^34
  Ref mx = ref(40, 1, FMT_INT16, 8), mt = ref(50, 1, FMT_INT16, 8), mdx = ref(60, 1, FMT_INT16, 8);
  put_matrix(m, mx, {{768, 256}});
  put_matrix(m, mt, {{256, 256}});
  VecOp mse = vec(VEC_MSE, 1, 2);
  mse.r[0] = mx;
  mse.r[1] = mt;
  mse.r[3] = mdx;
  mse.c0 = 32768;
  CHECK_EQ(m.exec_op(encode(mse), CLS_INFER, kWinBase, kWinLimit).err, ERR_CLASS);
  CHECK_EQ(m.step.loss, 0);
  OpResult r = m.exec_op(encode(mse), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);
  check_c(m, mdx, {{256, 0}});
  CHECK_EQ(m.step.loss, uint64_t(1) << 34);
  CHECK(!m.step.loss_sat);

  m.step.loss = ~uint64_t(0) - 10;
  r = m.exec_op(encode(mse), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK_EQ(m.step.loss, ~uint64_t(0));
  CHECK(m.step.loss_sat);
}

}  // namespace

void test_vector() {
  test_elementwise();
  test_tables();
  test_softmax();
  test_layernorm();
  test_gelu_mse();
}

// OPTIMIZER
namespace {

OptOp opt(uint8_t subop, uint32_t count) {
  OptOp op;
  op.hdr.subop = subop;
  op.count = count;
  return op;
}

void test_accumulate() {
  Model m(kSmallBuild);
  Ref g = ref(10, 0, FMT_INT32), acc = ref(20, 0, FMT_INT32);
  put_matrix(m, g, {{5, -7, 1}});
  put_matrix(m, acc, {{10, INT32_MAX, INT32_MAX}});

  OptOp op = opt(OPT_ACC, 2);
  op.r[0] = g;
  op.r[1] = acc;
  CHECK_EQ(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).err, ERR_CLASS);
  OpResult r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);
  check_c(m, acc, {{15, 2147483640, INT32_MAX}});  // third element is past count

  op.count = 3;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  CHECK(m.step.step_invalid);
  check_c(m, acc, {{20, 2147483633, INT32_MAX}});

  op.hdr.flags = FLAG_FIRST;
  m.step.step_invalid = false;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(!r.sat);
  check_c(m, acc, {{5, -7, 1}});

  op.count = 0;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op.count = 40;  // 160 bytes, three lines from line 20
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, 0, 22).err, ERR_WINDOW);
  CHECK(m.exec_op(encode(op), CLS_TRAIN, 0, 23).ok());
}

void test_update() {
  Model m(kSmallBuild);
  m.active.lr = 32768;     // 0.5
  m.active.mu = 58982;     // 0.9
  m.active.gscale = 65536; // 1.0
  Ref g = ref(10, 0, FMT_INT32, 16), w = ref(20, 0, FMT_INT32), v = ref(30, 0, FMT_INT32);
  Ref w_out = ref(40, 0, FMT_INT32), v_out = ref(50, 0, FMT_INT32), wc = ref(60, 0, FMT_INT16, 8);
  put_matrix(m, g, {{65536, -98304}});
  put_matrix(m, w, {{131072, 0}});
  put_matrix(m, v, {{65536, 0}});
  std::memset(&m.spad[60 * 64], 0x44, 64);

  OptOp op = opt(OPT_UPD, 2);
  op.r = {g, w, v, w_out, v_out, wc};
  OpResult r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK(!r.sat);

  // gs = 1, v' = 0.9 + 1, w' = 2 - 0.5 * v' and the working copy at 8 bits
  check_c(m, v_out, {{124518, -98304}});
  check_c(m, w_out, {{68813, 49152}});
  check_c(m, wc, {{269, 192}});
  CHECK_EQ(m.spad[60 * 64 + 4], 0x44);
  CHECK_EQ(m.step.norm, 4294967296ull + 9663676416ull);
  CHECK(!m.step.step_invalid);

  // the working copy saturates at 16 bits with a binary point of 16
  op.r[5].frac = 16;
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  CHECK(m.step.step_invalid);
  check_c(m, ref(60, 0, FMT_INT16), {{32767, 32767}});
  op.r[5].frac = 8;
  m.step.step_invalid = false;

  // a master that saturates marks the step invalid
  put_matrix(m, w, {{INT32_MIN + 1, 0}});
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.sat);
  CHECK(m.step.step_invalid);
  CHECK_EQ(get(m, w_out, 0, 0), INT32_MIN);

  // the norm register saturates and sets its flag
  m.step = StepState{};
  m.step.norm = ~uint64_t(0) - 1;
  put_matrix(m, w, {{131072, 0}});
  r = m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(m.step.norm_sat);
  CHECK(m.step.step_invalid);
  CHECK_EQ(m.step.norm, ~uint64_t(0));

  // gradient binary point 0: g = 3 scaled by 1.0 is 3.0
  put_matrix(m, g, {{3, 0}});
  op.r[0].frac = 0;
  op.count = 1;
  put_matrix(m, v, {{0, 0}});
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  check_c(m, v_out, {{196608}});

  op.r[5].frac = 17;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op.r[5].frac = 8;
  op.hdr.subop = 2;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
}

}  // namespace

void test_optimizer() {
  test_accumulate();
  test_update();
}

// DMA
namespace {

DmaOp dma(uint8_t subop, uint8_t mflags, uint8_t entry, uint64_t offset, uint32_t pitch,
          uint32_t row_bytes, uint16_t rows, uint32_t spad_line, uint16_t spad_pitch) {
  DmaOp op;
  op.hdr.subop = subop;
  op.mflags = mflags;
  op.entry = entry;
  op.mem_offset = offset;
  op.mem_pitch = pitch;
  op.row_bytes = row_bytes;
  op.rows = rows;
  op.spad_line = spad_line;
  op.spad_pitch = spad_pitch;
  return op;
}

void test_dma_moves() {
  Model m(kSmallBuild);
  CHECK_EQ(m.tt_program(0, TT_KIND_SCRATCH, 0x10000, 0, 4096), TT_OK);
  for (unsigned i = 0; i < 512; i++) m.mem.write8(0x10000 + i, uint8_t(i * 7 + 1));
  std::memset(&m.spad[10 * 64], 0xEE, 8 * 64);

  // two rows of 100 bytes, 128 bytes apart, into lines 10 and 12
  DmaOp load = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 128, 100, 2, 10, 2);
  OpResult r = m.exec_op(encode(load), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK(r.ok());
  CHECK_EQ(r.units, 2);
  CHECK_EQ(m.spad[10 * 64], 1);
  CHECK_EQ(m.spad[11 * 64 + 35], uint8_t(99 * 7 + 1));
  CHECK_EQ(m.spad[11 * 64 + 36], 0);
  CHECK_EQ(m.spad[11 * 64 + 63], 0);
  CHECK_EQ(m.spad[12 * 64], uint8_t(128 * 7 + 1));
  CHECK_EQ(m.spad[14 * 64], 0xEE);
  CHECK_EQ(m.stats[STAT_BYTES_LOADED], 224);  // 7 beats of 16 bytes per 100-byte row

  // store both rows back at offset 1024, packed 112 bytes apart
  DmaOp store = dma(DMA_STORE, DMA_MF_ENTRY, 0, 1024, 112, 100, 2, 10, 2);
  m.mem.write8(0x10000 + 1024 + 100, 0xC3);
  CHECK(m.exec_op(encode(store), CLS_TRAIN, kWinBase, kWinLimit).ok());
  CHECK_EQ(m.mem.read8(0x10000 + 1024), 1);
  CHECK_EQ(m.mem.read8(0x10000 + 1024 + 99), uint8_t(99 * 7 + 1));
  CHECK_EQ(m.mem.read8(0x10000 + 1024 + 100), 0xC3);
  CHECK_EQ(m.mem.read8(0x10000 + 1024 + 112), uint8_t(128 * 7 + 1));

  // an absolute load
  DmaOp abs_load = dma(DMA_LOAD, 0, 0, 0x10000 + 16, 0, 16, 1, 20, 0);
  CHECK(m.exec_op(encode(abs_load), CLS_INFER, kWinBase, kWinLimit).ok());
  CHECK_EQ(m.spad[20 * 64], uint8_t(16 * 7 + 1));
  CHECK_EQ(m.spad[20 * 64 + 16], 0);
}

void test_dma_rules() {
  Model m(kSmallBuild);
  CHECK_EQ(m.tt_program(0, TT_KIND_SCRATCH, 0x10000, 0, 4096), TT_OK);
  CHECK_EQ(m.tt_program(1, TT_KIND_VERSIONED, 0x20000, 0x30000, 1024), TT_OK);
  for (unsigned i = 0; i < 64; i++) {
    m.mem.write8(0x20000 + i, 0xA0);
    m.mem.write8(0x30000 + i, 0xB0);
  }

  // field errors
  DmaOp op = dma(DMA_STORE, 0, 0, 0x40000, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 8, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 24, 64, 2, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 64, 0, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 0, 65536, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);
  op = dma(2, DMA_MF_ENTRY, 0, 0, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BAD_OP);

  // window, 65 bytes is two lines
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 0, 65, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, 10, 11).err, ERR_WINDOW);
  CHECK(m.exec_op(encode(op), CLS_TRAIN, 10, 12).ok());

  // bounds: 3 rows of 64 at pitch 1984 end at 4032, 4 rows at 6016
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 1984, 64, 3, 10, 1);
  CHECK(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).ok());
  op.mem_offset = 64;
  CHECK(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).ok());
  op.mem_offset = 80;
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_BOUNDS);

  // invalid entry, absolute read of a versioned region
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 5, 0, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_ENTRY);
  op = dma(DMA_LOAD, 0, 0, 0x30000 - 64, 0, 65, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).err, ERR_ABS_READ);
  op.row_bytes = 64;
  CHECK(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).ok());

  // version resolution: training reads committed (region 0), writes region 1
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 1, 0, 0, 16, 1, 10, 1);
  m.exec_op(encode(op), CLS_TRAIN, kWinBase, kWinLimit);
  CHECK_EQ(m.spad[10 * 64], 0xA0);
  std::memset(&m.spad[11 * 64], 0x5C, 64);
  DmaOp st = dma(DMA_STORE, DMA_MF_ENTRY, 1, 0, 0, 16, 1, 11, 1);
  CHECK(m.exec_op(encode(st), CLS_TRAIN, kWinBase, kWinLimit).ok());
  CHECK(m.tt[1].dirty);
  CHECK_EQ(m.mem.read8(0x30000), 0x5C);
  CHECK_EQ(m.mem.read8(0x20000), 0xA0);
  CHECK_EQ(m.exec_op(encode(st), CLS_INFER, kWinBase, kWinLimit).err, ERR_VER_WRITE);

  // inference reads through the pin
  m.pin = 2;
  m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit);
  CHECK_EQ(m.spad[10 * 64], 0x5C);

  // error injection: the read burst fails the op and sets the class flag
  m.inject_error(0x10000 + 200, 1, Dir::kRead);
  op = dma(DMA_LOAD, DMA_MF_ENTRY, 0, 0, 0, 512, 1, 10, 1);
  OpResult r = m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit);
  CHECK_EQ(r.err, ERR_RD_RESP);
  CHECK(m.step.rd_err[CLS_INFER]);
  CHECK(!m.step.rd_err[CLS_TRAIN]);
  CHECK(m.exec_op(encode(op), CLS_INFER, kWinBase, kWinLimit).ok());  // mark consumed

  m.inject_error(0x10000 + 4096 - 16, 16, Dir::kWrite);
  st = dma(DMA_STORE, DMA_MF_ENTRY, 0, 4096 - 64, 0, 64, 1, 10, 1);
  CHECK_EQ(m.exec_op(encode(st), CLS_TRAIN, kWinBase, kWinLimit).err, ERR_WR_RESP);
  CHECK(m.step.wr_err[CLS_TRAIN]);
}

}  // namespace

void test_dma() {
  test_dma_moves();
  test_dma_rules();
}

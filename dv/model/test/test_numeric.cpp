#include "check.h"
#include "snr_model.h"

using namespace snr;

namespace {

void test_rounding() {
  // ties go toward plus infinity
  CHECK_EQ(rnd(5, 1), 3);
  CHECK_EQ(rnd(-5, 1), -2);
  CHECK_EQ(rnd(6, 2), 2);
  CHECK_EQ(rnd(-6, 2), -1);
  CHECK_EQ(rnd(7, 2), 2);
  CHECK_EQ(rnd(-7, 2), -2);
  CHECK_EQ(rnd(-5, 2), -1);
  CHECK_EQ(rnd(1234, 0), 1234);
  CHECK_EQ(rnd(-1, 200), 0);
  CHECK_EQ(rnd(i128(1) << 70, 64), 64);
}

void test_saturation() {
  bool flag = false;
  CHECK_EQ(sat(127, 8, &flag), 127);
  CHECK(!flag);
  CHECK_EQ(sat(128, 8, &flag), 127);
  CHECK(flag);
  flag = false;
  CHECK_EQ(sat(-129, 8, &flag), -128);
  CHECK(flag);
  flag = false;
  CHECK_EQ(sat(-128, 8, &flag), -128);
  CHECK(!flag);
  CHECK_EQ(sat32(i128(2147483648LL), &flag), 2147483647);
  CHECK(flag);
  flag = false;
  CHECK_EQ(sat32(-2147483648LL, &flag), -2147483648LL);
  CHECK(!flag);
  CHECK_EQ(sat_fmt(40000, FMT_INT16, &flag), 32767);
  CHECK(flag);
  flag = false;
  CHECK_EQ(sat(i128(1) << 47, 48, &flag), (int64_t(1) << 47) - 1);
  CHECK(flag);

  flag = false;
  CHECK_EQ(add_sat_u64(~uint64_t(0) - 5, 5, &flag), ~uint64_t(0));
  CHECK(!flag);
  CHECK_EQ(add_sat_u64(~uint64_t(0) - 5, 6, &flag), ~uint64_t(0));
  CHECK(flag);
}

void test_mulq() {
  bool flag = false;
  CHECK_EQ(mulq(65536, 65536, &flag), 65536);
  CHECK_EQ(mulq(32768, 3, &flag), 2);   // 1.5 rounds up
  CHECK_EQ(mulq(-32768, 3, &flag), -1); // -1.5 rounds up
  CHECK_EQ(mulq(98304, -163840, &flag), -245760);
  CHECK(!flag);
  CHECK_EQ(mulq(INT32_MIN, INT32_MIN, &flag), INT32_MAX);
  CHECK(flag);
}

void test_conversion() {
  bool flag = false;

  // load to Q16.16
  CHECK_EQ(load_elem(-3, 4, &flag), -12288);
  CHECK_EQ(load_elem(100, 20, &flag), 6);
  CHECK_EQ(load_elem(-24, 20, &flag), -1);
  CHECK_EQ(load_elem(-40, 20, &flag), -2);
  CHECK_EQ(load_elem(77, 16, &flag), 77);
  CHECK(!flag);
  CHECK_EQ(load_elem(0x7FFFFFFF, 0, &flag), INT32_MAX);
  CHECK(flag);

  // store from Q16.16
  flag = false;
  CHECK_EQ(store_elem(229376, FMT_INT8, 0, &flag), 4);    // 3.5
  CHECK_EQ(store_elem(-229376, FMT_INT8, 0, &flag), -3);  // -3.5
  CHECK_EQ(store_elem(100, FMT_INT16, 20, &flag), 1600);
  CHECK_EQ(store_elem(-5, FMT_INT32, 16, &flag), -5);
  CHECK_EQ(store_elem(0, FMT_INT8, 200, &flag), 0);
  CHECK(!flag);
  CHECK_EQ(store_elem(524288, FMT_INT8, 4, &flag), 127);  // 8.0 with 4 fraction bits
  CHECK(flag);
  flag = false;
  CHECK_EQ(store_elem(-1, FMT_INT16, 255, &flag), -32768);
  CHECK(flag);

  // GEMM operand widening
  CHECK_EQ(widen_operand(-128, FMT_INT8, 8), -32768);
  CHECK_EQ(widen_operand(127, FMT_INT8, 8), 32512);
  CHECK_EQ(widen_operand(-32768, FMT_INT16, 0), -32768);

  CHECK_EQ(msb_index(1), 0);
  CHECK_EQ(msb_index(101777), 16);
}

Table two_entry_table(uint8_t below, uint8_t above) {
  Table t;
  t.valid = true;
  t.id = TBL_EXP;
  t.n = 2;
  t.seg = 16;
  t.below = below;
  t.above = above;
  t.x0 = -65536;
  t.entry[0] = {1000, 2000, 0, 0};
  t.entry[1] = {3000, -1000, 0, 0};
  return t;
}

void test_lookup() {
  bool flag = false;
  Table t = two_entry_table(TPOL_CLAMP, TPOL_CLAMP);

  // in range
  CHECK_EQ(table_lookup(t, -65536, &flag).value, 1000);
  CHECK_EQ(table_lookup(t, -32768, &flag).value, 2000);
  CHECK_EQ(table_lookup(t, 16384, &flag).value, 2750);
  CHECK_EQ(table_lookup(t, 65535, &flag).value, 2000);  // 3000 - 999.98
  CHECK(!flag);

  // below the range
  CHECK_EQ(table_lookup(two_entry_table(TPOL_CLAMP, 0), -65537).value, 1000);
  CHECK_EQ(table_lookup(two_entry_table(TPOL_ZERO, 0), -65537).value, 0);
  CHECK_EQ(table_lookup(two_entry_table(TPOL_IDENT, 0), -65537).value, -65537);

  // above the range
  CHECK_EQ(table_lookup(two_entry_table(0, TPOL_CLAMP), 65536).value, 2000);
  CHECK_EQ(table_lookup(two_entry_table(0, TPOL_ZERO), 65536).value, 0);
  CHECK_EQ(table_lookup(two_entry_table(0, TPOL_IDENT), 65536).value, 65536);

  // rounding of the slope term, a tie
  Table tie;
  tie.valid = true;
  tie.n = 1;
  tie.seg = 2;
  tie.entry[0] = {0, -2, 0, 0};
  CHECK_EQ(table_lookup(tie, 1).value, 0);   // rnd(-2 / 4) = rnd(-0.5) = 0
  CHECK_EQ(table_lookup(tie, 3).value, -1);  // rnd(-1.5) = -1
  tie.entry[0] = {0, 2, 0, 0};
  CHECK_EQ(table_lookup(tie, 1).value, 1);   // rnd(0.5) = 1

  // GELU value and derivative
  Table gelu;
  gelu.valid = true;
  gelu.id = TBL_GELU;
  gelu.n = 1;
  gelu.seg = 0;
  gelu.below = TPOL_ZERO;
  gelu.above = TPOL_CLAMP;
  gelu.entry[0] = {10, 20, 30, -40};
  Lookup l = table_lookup(gelu, 0);
  CHECK_EQ(l.value, 10);
  CHECK_EQ(l.deriv, 30);
  l = table_lookup(gelu, 5);
  CHECK_EQ(l.value, 30);
  CHECK_EQ(l.deriv, -10);
  l = table_lookup(gelu, -1);
  CHECK_EQ(l.value, 0);
  CHECK_EQ(l.deriv, 0);
  gelu.above = TPOL_IDENT;
  l = table_lookup(gelu, 7);
  CHECK_EQ(l.value, 7);
  CHECK_EQ(l.deriv, 65536);

  // a saturating entry sum
  Table big;
  big.valid = true;
  big.n = 1;
  big.entry[0] = {INT32_MAX, 1, 0, 0};
  flag = false;
  CHECK_EQ(table_lookup(big, 5, &flag).value, INT32_MAX);
  CHECK(flag);
}

void test_images() {
  TableImage image;
  image.id = TBL_GELU;
  image.n = 5;
  image.seg = 3;
  image.below = TPOL_ZERO;
  image.above = TPOL_IDENT;
  image.x0 = -8;
  for (int i = 0; i < 5; i++) image.entry.push_back({i, -i, 100 + i, -100 - i});
  std::vector<uint8_t> bytes = encode_table_image(image);

  // header fields and the fifth GELU entry on the second entry line
  CHECK_EQ(bytes.size(), 3 * 64);
  CHECK_EQ(bytes[0], 0x53);
  CHECK_EQ(bytes[3], 0x54);
  CHECK_EQ(bytes[5], 5);
  CHECK_EQ(bytes[12], 0xF8);
  CHECK_EQ(bytes[128 + 8], 104);

  Table t;
  CHECK_EQ(parse_table_image(bytes.data(), bytes.size(), TBL_GELU, &t), ERR_NONE);
  CHECK_EQ(t.entry[4][3], -104);
  CHECK_EQ(t.x0, -8);
  CHECK_EQ(parse_table_image(bytes.data(), bytes.size(), TBL_EXP, &t), ERR_BAD_TABLE);
  bytes[6] = 25;
  CHECK_EQ(check_table_header(bytes.data(), TBL_GELU), ERR_BAD_TABLE);
  bytes[6] = 24;
  bytes[8] = 3;
  CHECK_EQ(check_table_header(bytes.data(), TBL_GELU), ERR_BAD_TABLE);
  bytes[8] = 2;
  bytes[5] = 65;
  CHECK_EQ(check_table_header(bytes.data(), TBL_GELU), ERR_BAD_TABLE);
}

void test_encodings() {
  // op line byte positions
  GemmOp g;
  g.hdr.subop = GEMM_ABT;
  g.hdr.wait_mask = WAIT_LOAD;
  g.m = 0x0102;
  g.k = 0x0506;
  g.m0 = -2;
  g.out_shift = 9;
  g.b.line = 0x11223344;
  g.c.frac = 7;
  OpLine l = encode(g);
  CHECK_EQ(l[0], 0x20);
  CHECK_EQ(l[1], 1);
  CHECK_EQ(l[3], 2);
  CHECK_EQ(l[4], 0x02);
  CHECK_EQ(l[5], 0x01);
  CHECK_EQ(l[8], 0x06);
  CHECK_EQ(l[10], 0xFE);
  CHECK_EQ(l[11], 0xFF);
  CHECK_EQ(l[13], 9);
  CHECK_EQ(l[24], 0x44);
  CHECK_EQ(l[27], 0x11);
  CHECK_EQ(l[39], 7);

  DmaOp d;
  d.mem_offset = 0x0102030405060708ull;
  d.rows = 3;
  d.spad_line = 0x77;
  l = encode(d);
  CHECK_EQ(l[8], 0x08);
  CHECK_EQ(l[15], 0x01);
  CHECK_EQ(l[24], 3);
  CHECK_EQ(l[28], 0x77);

  VecOp v;
  v.c0 = -1;
  v.c1 = 0x01020304;
  v.r[5].pitch = 0x0A0B;
  l = encode(v);
  CHECK_EQ(l[52], 0x0B);
  CHECK_EQ(l[56], 0xFF);
  CHECK_EQ(l[60], 0x04);

  LoopOp lp;
  lp.target = 3;
  lp.count = 4;
  lp.step[7] = -16;
  l = encode(lp);
  CHECK_EQ(l[0], OPC_LOOP);
  CHECK_EQ(l[4], 3);
  CHECK_EQ(l[6], 4);
  CHECK_EQ(l[44], 0xF0);
  CHECK_EQ(l[47], 0xFF);

  // descriptor and status word
  Descriptor desc;
  desc.prog_line = 0x10;
  desc.preload_ops = 2;
  desc.flags = 1;
  desc.args[1] = 0xAABBCCDD;
  auto b = encode(desc);
  CHECK_EQ(b[4], 2);
  CHECK_EQ(b[6], 1);
  CHECK_EQ(b[20], 0xDD);
  StatusWord sw;
  sw.outcome = OUT_ERROR;
  sw.rd_err = true;
  sw.err = ERR_WINDOW;
  sw.op_index = 7;
  CHECK_EQ(sw.pack(), 0x00070245u);
}

}  // namespace

void test_numeric() {
  test_rounding();
  test_saturation();
  test_mulq();
  test_conversion();
  test_lookup();
  test_images();
  test_encodings();
}

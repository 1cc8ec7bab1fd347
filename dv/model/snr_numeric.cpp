#include <cstring>

#include "snr_model.h"

namespace snr {

// ROUNDING AND SATURATION
i128 rnd(i128 x, unsigned s) {
  if (s == 0) return x;

  // Every caller keeps |x| below 2^120, so a wider shift rounds to zero.
  if (s > 120) return 0;
  i128 half = i128(1) << (s - 1);
  return (x + half) >> s;  // arithmetic shift, so floor
}

int64_t sat(i128 x, unsigned width, bool* flag) {
  i128 hi = (i128(1) << (width - 1)) - 1;
  i128 lo = -(i128(1) << (width - 1));
  if (x > hi) {
    if (flag) *flag = true;
    return int64_t(hi);
  }
  if (x < lo) {
    if (flag) *flag = true;
    return int64_t(lo);
  }
  return int64_t(x);
}

int32_t sat32(i128 x, bool* flag) { return int32_t(sat(x, 32, flag)); }

unsigned fmt_bytes(unsigned fmt) { return fmt == FMT_INT8 ? 1 : fmt == FMT_INT16 ? 2 : 4; }

int64_t sat_fmt(i128 x, unsigned fmt, bool* flag) { return sat(x, 8 * fmt_bytes(fmt), flag); }

int32_t mulq(int32_t a, int32_t b, bool* flag) {
  return sat32(rnd(i128(int64_t(a) * int64_t(b)), 16), flag);
}

uint64_t add_sat_u64(uint64_t acc, uint64_t x, bool* flag) {
  uint64_t sum = acc + x;
  if (sum < acc) {
    if (flag) *flag = true;
    return ~uint64_t(0);
  }
  return sum;
}

unsigned msb_index(uint64_t x) { return 63 - unsigned(__builtin_clzll(x)); }

// ELEMENT CONVERSION
int32_t load_elem(int64_t e, unsigned frac, bool* flag) {
  if (frac <= 16) return sat32(i128(e) * (int64_t(1) << (16 - frac)), flag);
  return int32_t(rnd(e, frac - 16));
}

int64_t store_elem(int32_t x, unsigned fmt, unsigned frac, bool* flag) {
  if (frac >= 16) {
    // Past a shift of 40 any nonzero value saturates, so the shift is capped.
    unsigned shift = frac - 16 > 40 ? 40 : frac - 16;
    return sat_fmt(i128(x) * (int64_t(1) << shift), fmt, flag);
  }
  return sat_fmt(rnd(x, 16 - frac), fmt, flag);
}

int32_t widen_operand(int64_t e, unsigned fmt, unsigned shift) {
  if (fmt == FMT_INT8) return int32_t(e * (int64_t(1) << shift));
  return int32_t(e);
}

// TABLE LOOKUP
Lookup table_lookup(const Table& t, int32_t x, bool* flag) {
  Lookup out;
  int64_t u = int64_t(x) - int64_t(t.x0);
  int64_t i = u >> t.seg;  // floor division by 2^seg
  int64_t f = u - i * (int64_t(1) << t.seg);

  if (i >= 0 && i < t.n) {
    const auto& en = t.entry[size_t(i)];
    out.value = sat32(i128(en[0]) + rnd(i128(int64_t(en[1]) * f), t.seg), flag);
    out.deriv = sat32(i128(en[2]) + rnd(i128(int64_t(en[3]) * f), t.seg), flag);
    return out;
  }

  bool below = i < 0;
  uint8_t policy = below ? t.below : t.above;
  switch (policy) {
    case TPOL_CLAMP:
      if (below) {
        out.value = t.entry[0][0];
        out.deriv = t.entry[0][2];
      } else {
        const auto& en = t.entry[size_t(t.n - 1)];
        out.value = sat32(i128(en[0]) + en[1], flag);
        out.deriv = sat32(i128(en[2]) + en[3], flag);
      }
      break;
    case TPOL_ZERO:
      out.value = 0;
      out.deriv = 0;
      break;
    default:
      out.value = x;
      out.deriv = 65536;
      break;
  }
  return out;
}

uint32_t ClassTables::status_bits() const {
  uint32_t bits = 0;
  for (unsigned t = 0; t < kNumTables; t++) {
    const TableBanks& tb = table[t];
    uint32_t field = (tb.bank[0].valid ? 1u : 0u) | (tb.bank[1].valid ? 2u : 0u) |
                     (uint32_t(tb.active & 1) << 2);
    bits |= field << (3 * t);
  }
  return bits;
}

// BYTE PACKING
namespace {

void put(uint8_t* p, uint64_t value, unsigned bytes) {
  for (unsigned i = 0; i < bytes; i++) p[i] = uint8_t(value >> (8 * i));
}

uint64_t get(const uint8_t* p, unsigned bytes) {
  uint64_t v = 0;
  for (unsigned i = 0; i < bytes; i++) v |= uint64_t(p[i]) << (8 * i);
  return v;
}

void put_ref(uint8_t* p, const Ref& r) {
  put(p, r.line, 4);
  put(p + 4, r.pitch, 2);
  p[6] = r.fmt;
  p[7] = r.frac;
}

Ref get_ref(const uint8_t* p) {
  Ref r;
  r.line = uint32_t(get(p, 4));
  r.pitch = uint16_t(get(p + 4, 2));
  r.fmt = p[6];
  r.frac = p[7];
  return r;
}

}  // namespace

// TABLE IMAGES
unsigned table_entries_per_line(unsigned id) { return id == TBL_GELU ? 4 : 8; }

std::vector<uint8_t> encode_table_image(const TableImage& image) {
  unsigned per_line = table_entries_per_line(image.id);
  unsigned stride = kLineBytes / per_line;
  size_t lines = 1 + (image.entry.size() + per_line - 1) / per_line;
  std::vector<uint8_t> out(lines * kLineBytes, 0);

  put(&out[0], image.magic, 4);
  out[4] = image.id;
  out[5] = image.n;
  out[6] = image.seg;
  out[7] = image.below;
  out[8] = image.above;
  put(&out[12], uint32_t(image.x0), 4);

  for (size_t i = 0; i < image.entry.size(); i++) {
    uint8_t* p = &out[kLineBytes + i * stride];
    for (unsigned w = 0; w < stride / 4; w++) put(p + 4 * w, uint32_t(image.entry[i][w]), 4);
  }
  return out;
}

Err check_table_header(const uint8_t* header, unsigned expect_id) {
  if (uint32_t(get(header, 4)) != kTableMagic || header[4] != expect_id || header[5] == 0 ||
      header[5] > kTableMaxEntries || header[6] > 24 || header[7] > TPOL_IDENT ||
      header[8] > TPOL_IDENT)
    return ERR_BAD_TABLE;
  return ERR_NONE;
}

Err parse_table_image(const uint8_t* image, size_t bytes, unsigned expect_id, Table* out) {
  if (bytes < kLineBytes || check_table_header(image, expect_id) != ERR_NONE) return ERR_BAD_TABLE;
  uint8_t id = image[4];
  uint8_t n = image[5];

  unsigned per_line = table_entries_per_line(id);
  unsigned stride = kLineBytes / per_line;
  if (bytes < kLineBytes + size_t(n) * stride) return ERR_BAD_TABLE;

  Table t;
  t.valid = true;
  t.id = id;
  t.n = n;
  t.seg = image[6];
  t.below = image[7];
  t.above = image[8];
  t.x0 = int32_t(get(image + 12, 4));
  for (unsigned i = 0; i < n; i++) {
    const uint8_t* p = image + kLineBytes + i * stride;
    for (unsigned w = 0; w < stride / 4; w++) t.entry[i][w] = int32_t(get(p + 4 * w, 4));
  }
  *out = t;
  return ERR_NONE;
}

// OP LINE ENCODING
namespace {

void put_header(uint8_t* p, const OpHeader& h) {
  p[0] = h.opcode;
  p[1] = h.wait_mask;
  p[2] = h.flags;
  p[3] = h.subop;
}

}  // namespace

OpHeader decode_header(const uint8_t* line) { return OpHeader{line[0], line[1], line[2], line[3]}; }

OpLine encode(const OpHeader& hdr) {
  OpLine l{};
  put_header(l.data(), hdr);
  return l;
}

OpLine encode(const LoopOp& op) {
  OpLine l{};
  put_header(l.data(), op.hdr);
  put(&l[4], op.target, 2);
  put(&l[6], op.count, 2);
  for (unsigned i = 0; i < kNumArgs; i++) put(&l[16 + 4 * i], uint32_t(op.step[i]), 4);
  return l;
}

LoopOp decode_loop(const uint8_t* line) {
  LoopOp op;
  op.hdr = decode_header(line);
  op.target = uint16_t(get(line + 4, 2));
  op.count = uint16_t(get(line + 6, 2));
  for (unsigned i = 0; i < kNumArgs; i++) op.step[i] = int32_t(get(line + 16 + 4 * i, 4));
  return op;
}

OpLine encode(const DmaOp& op) {
  OpLine l{};
  put_header(l.data(), op.hdr);
  l[4] = op.mflags;
  l[5] = op.entry;
  l[6] = op.arg;
  put(&l[8], op.mem_offset, 8);
  put(&l[16], op.mem_pitch, 4);
  put(&l[20], op.row_bytes, 4);
  put(&l[24], op.rows, 2);
  put(&l[26], op.spad_pitch, 2);
  put(&l[28], op.spad_line, 4);
  return l;
}

DmaOp decode_dma(const uint8_t* line) {
  DmaOp op;
  op.hdr = decode_header(line);
  op.mflags = line[4];
  op.entry = line[5];
  op.arg = line[6];
  op.mem_offset = get(line + 8, 8);
  op.mem_pitch = uint32_t(get(line + 16, 4));
  op.row_bytes = uint32_t(get(line + 20, 4));
  op.rows = uint16_t(get(line + 24, 2));
  op.spad_pitch = uint16_t(get(line + 26, 2));
  op.spad_line = uint32_t(get(line + 28, 4));
  return op;
}

OpLine encode(const GemmOp& op) {
  OpLine l{};
  put_header(l.data(), op.hdr);
  put(&l[4], op.m, 2);
  put(&l[6], op.n, 2);
  put(&l[8], op.k, 2);
  put(&l[10], uint16_t(op.m0), 2);
  l[12] = op.out_fmt;
  l[13] = op.out_shift;
  put_ref(&l[16], op.a);
  put_ref(&l[24], op.b);
  put_ref(&l[32], op.c);
  return l;
}

GemmOp decode_gemm(const uint8_t* line) {
  GemmOp op;
  op.hdr = decode_header(line);
  op.m = uint16_t(get(line + 4, 2));
  op.n = uint16_t(get(line + 6, 2));
  op.k = uint16_t(get(line + 8, 2));
  op.m0 = int16_t(get(line + 10, 2));
  op.out_fmt = line[12];
  op.out_shift = line[13];
  op.a = get_ref(line + 16);
  op.b = get_ref(line + 24);
  op.c = get_ref(line + 32);
  return op;
}

OpLine encode(const VecOp& op) {
  OpLine l{};
  put_header(l.data(), op.hdr);
  put(&l[4], op.rows, 2);
  put(&l[6], op.cols, 2);
  for (unsigned i = 0; i < 6; i++) put_ref(&l[8 + 8 * i], op.r[i]);
  put(&l[56], uint32_t(op.c0), 4);
  put(&l[60], uint32_t(op.c1), 4);
  return l;
}

VecOp decode_vec(const uint8_t* line) {
  VecOp op;
  op.hdr = decode_header(line);
  op.rows = uint16_t(get(line + 4, 2));
  op.cols = uint16_t(get(line + 6, 2));
  for (unsigned i = 0; i < 6; i++) op.r[i] = get_ref(line + 8 + 8 * i);
  op.c0 = int32_t(get(line + 56, 4));
  op.c1 = int32_t(get(line + 60, 4));
  return op;
}

OpLine encode(const OptOp& op) {
  OpLine l{};
  put_header(l.data(), op.hdr);
  put(&l[4], op.count, 4);
  for (unsigned i = 0; i < 6; i++) put_ref(&l[8 + 8 * i], op.r[i]);
  return l;
}

OptOp decode_opt(const uint8_t* line) {
  OptOp op;
  op.hdr = decode_header(line);
  op.count = uint32_t(get(line + 4, 4));
  for (unsigned i = 0; i < 6; i++) op.r[i] = get_ref(line + 8 + 8 * i);
  return op;
}

// DESCRIPTORS AND STATUS
std::array<uint8_t, 64> encode(const Descriptor& d) {
  std::array<uint8_t, 64> b{};
  put(&b[0], d.prog_line, 4);
  put(&b[4], d.preload_ops, 2);
  put(&b[6], d.flags, 2);
  put(&b[8], d.preload_addr, 8);
  for (unsigned i = 0; i < kNumArgs; i++) put(&b[16 + 4 * i], d.args[i], 4);
  put(&b[48], d.user, 8);
  put(&b[56], d.status, 4);
  put(&b[60], d.reserved, 4);
  return b;
}

Descriptor decode_descriptor(const uint8_t* b) {
  Descriptor d;
  d.prog_line = uint32_t(get(b, 4));
  d.preload_ops = uint16_t(get(b + 4, 2));
  d.flags = uint16_t(get(b + 6, 2));
  d.preload_addr = get(b + 8, 8);
  for (unsigned i = 0; i < kNumArgs; i++) d.args[i] = uint32_t(get(b + 16 + 4 * i, 4));
  d.user = get(b + 48, 8);
  d.status = uint32_t(get(b + 56, 4));
  d.reserved = uint32_t(get(b + 60, 4));
  return d;
}

uint32_t StatusWord::pack() const {
  return uint32_t(outcome & 0xF) | (step_invalid ? 1u << 4 : 0) | (wr_err ? 1u << 5 : 0) |
         (rd_err ? 1u << 6 : 0) | (loss_sat ? 1u << 7 : 0) | (uint32_t(err) << 8) |
         (uint32_t(op_index) << 16);
}

StatusWord StatusWord::unpack(uint32_t w) {
  StatusWord s;
  s.outcome = uint8_t(w & 0xF);
  s.step_invalid = (w >> 4) & 1;
  s.wr_err = (w >> 5) & 1;
  s.rd_err = (w >> 6) & 1;
  s.loss_sat = (w >> 7) & 1;
  s.err = uint8_t(w >> 8);
  s.op_index = uint16_t(w >> 16);
  return s;
}

uint32_t StepState::flags_word() const {
  return (step_invalid ? SF_STEP_INVALID : 0) | (loss_sat ? SF_LOSS_SAT : 0) |
         (norm_sat ? SF_NORM_SAT : 0) | (wr_err[CLS_TRAIN] ? SF_TRAIN_WR_ERR : 0) |
         (rd_err[CLS_TRAIN] ? SF_TRAIN_RD_ERR : 0) | (wr_err[CLS_INFER] ? SF_INFER_WR_ERR : 0) |
         (rd_err[CLS_INFER] ? SF_INFER_RD_ERR : 0);
}

bool stat_is_timing(uint32_t index) {
  switch (index) {
    case STAT_TILES:
    case STAT_COMMITS:
    case STAT_DISCARDS:
    case STAT_JOBS_TRAIN:
    case STAT_JOBS_INFER:
    case STAT_BYTES_LOADED:
    case STAT_BYTES_STORED:
    case stat_busy(CLS_INFER, UNIT_OPT):
      return false;
    default:
      return true;
  }
}

}  // namespace snr

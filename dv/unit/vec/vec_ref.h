#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <vector>

// Expected results of vector ops, written from the interface specification
// (Vector op, Element formats and rounding, Function tables, Vector
// functions). An op runs over a byte image of the scratchpad.
namespace vecref {

typedef __int128 i128;

enum Fn { ADD, SUB, MUL, SCALE, CONVERT, SMAX_FWD, SMAX_BWD, LN_FWD, LN_BWD, GELU, MSE, TLOAD };
enum Err {
  ERR_NONE = 0x00,
  ERR_BAD_OP = 0x01,
  ERR_WINDOW = 0x02,
  ERR_NO_TABLE = 0x09,
  ERR_BAD_TABLE = 0x0A,
  ERR_CLASS = 0x0B
};
enum Status { RSP_DONE = 0, RSP_STOPPED = 1, RSP_ERROR = 2 };
enum { FLAG_BCAST1 = 1 << 1, FLAG_BCAST2 = 1 << 2, FLAG_CAUSAL = 1 << 3 };
enum { TBL_EXP, TBL_RECIP, TBL_RSQRT, TBL_GELU };

const uint32_t TABLE_MAGIC = 0x54424C53u;
const int LINE = 64;

struct Ref {
  uint32_t line = 0;
  uint16_t pitch = 0;
  uint8_t fmt = 0;
  uint8_t frac = 0;
};

struct VecOp {
  uint8_t fn = 0;
  uint8_t flags = 0;
  uint16_t rows = 1;
  uint16_t cols = 1;
  Ref r[6];
  int32_t c0 = 0;
  int32_t c1 = 0;

  // Op line, little-endian, as in the specification's op format.
  void pack(uint8_t *b) const {
    std::memset(b, 0, LINE);
    b[0] = 0x30;
    b[2] = flags;
    b[3] = fn;
    std::memcpy(b + 4, &rows, 2);
    std::memcpy(b + 6, &cols, 2);
    for (int k = 0; k < 6; k++) {
      uint8_t *p = b + 8 + 8 * k;
      std::memcpy(p, &r[k].line, 4);
      std::memcpy(p + 4, &r[k].pitch, 2);
      p[6] = r[k].fmt;
      p[7] = r[k].frac;
    }
    std::memcpy(b + 56, &c0, 4);
    std::memcpy(b + 60, &c1, 4);
  }
};

struct Image {
  int32_t x0 = 0;
  int s = 0, n = 0, below = 0, above = 0;
  int32_t v[64] = {}, d[64] = {}, w[64] = {}, e[64] = {};
};

struct TableState {
  bool valid[2] = {false, false};
  int active = 0;
  Image img[2];
};

struct State {
  TableState tables[2][4];  // class, table
  uint64_t loss = 0;
  bool loss_sat = false;

  uint32_t status() const {
    uint32_t st = 0;
    for (int c = 0; c < 2; c++)
      for (int t = 0; t < 4; t++) {
        const TableState &ts = tables[c][t];
        uint32_t f = (uint32_t(ts.active) << 2) | (uint32_t(ts.valid[1]) << 1) | uint32_t(ts.valid[0]);
        st |= f << (3 * (4 * c + t));
      }
    return st;
  }
  void reset() { *this = State(); }
};

struct Result {
  int status = RSP_DONE;
  int err = ERR_NONE;
  bool sat = false;
  uint8_t ctx = 0;
};

// ARITHMETIC
struct Num {
  bool sat = false;

  static i128 rnd(i128 x, int s) {
    if (s == 0) return x;
    return (x + (i128(1) << (s - 1))) >> s;
  }
  i128 clamp(i128 x, i128 lo, i128 hi) {
    if (x < lo || x > hi) {
      sat = true;
      return (x < lo) ? lo : hi;
    }
    return x;
  }
  int64_t sat_w(i128 x, int w) { return int64_t(clamp(x, -(i128(1) << (w - 1)), (i128(1) << (w - 1)) - 1)); }
  int32_t sat32(i128 x) { return int32_t(sat_w(x, 32)); }
  int32_t mulq(int64_t a, int64_t b) { return sat32(rnd(i128(a) * b, 16)); }

  static int size_of(int fmt) { return 1 << fmt; }

  int32_t load(int64_t e, int f) {
    if (f <= 16) return sat32(i128(e) << (16 - f));
    int s = f - 16;
    if (s > 60) return 0;
    return int32_t(rnd(e, s));
  }
  int64_t store(int32_t x, int fmt, int f) {
    int w = 8 << fmt;
    i128 v;
    if (f >= 16) {
      int k = f - 16;
      if (x == 0) return 0;
      if (k > 60) v = (x < 0) ? -(i128(1) << 100) : (i128(1) << 100);
      else v = i128(x) << k;
    } else {
      v = rnd(x, 16 - f);
    }
    return sat_w(v, w);
  }
};

// SCRATCHPAD VIEW
struct Spad {
  std::vector<uint8_t> &mem;
  explicit Spad(std::vector<uint8_t> &m) : mem(m) {}

  uint64_t row_line(const Ref &r, uint32_t row, bool one_row) const {
    return uint64_t(r.line) + (one_row ? 0 : uint64_t(row) * r.pitch);
  }
  int64_t elem(const Ref &r, uint64_t line, uint32_t c) const {
    int sz = 1 << r.fmt;
    size_t at = size_t(line) * LINE + size_t(c) * sz;
    uint32_t raw = 0;
    std::memcpy(&raw, &mem[at], sz);
    if (sz == 1) return int8_t(raw);
    if (sz == 2) return int16_t(raw);
    return int32_t(raw);
  }
  // A whole output row: elements, then zero to the end of the last line.
  void put_row(const Ref &r, uint64_t line, const std::vector<int64_t> &v) {
    int sz = 1 << r.fmt;
    size_t lines = (v.size() * sz + LINE - 1) / LINE;
    size_t at = size_t(line) * LINE;
    std::memset(&mem[at], 0, lines * LINE);
    for (size_t c = 0; c < v.size(); c++) {
      uint32_t raw = uint32_t(v[c]);
      std::memcpy(&mem[at + c * sz], &raw, sz);
    }
  }
};

// TABLE LOOKUP
inline int32_t lookup(Num &n, const Image &t, int32_t x, bool deriv) {
  int64_t u = int64_t(x) - int64_t(t.x0);
  int64_t i = u >> t.s;
  int64_t f = u - (i << t.s);
  if (i >= 0 && i < t.n) {
    if (deriv) return n.sat32(i128(t.w[i]) + Num::rnd(i128(t.e[i]) * f, t.s));
    return n.sat32(i128(t.v[i]) + Num::rnd(i128(t.d[i]) * f, t.s));
  }
  int pol = (i < 0) ? t.below : t.above;
  if (pol == 1) return 0;
  if (pol == 2) return deriv ? 65536 : x;
  if (i < 0) return deriv ? t.w[0] : t.v[0];
  int k = t.n - 1;
  return deriv ? n.sat32(i128(t.w[k]) + t.e[k]) : n.sat32(i128(t.v[k]) + t.d[k]);
}

inline int msb(i128 x) {
  int p = 0;
  for (int i = 0; i < 127; i++)
    if ((x >> i) & 1) p = i;
  return p;
}

// OP
class Model {
 public:
  State st;

  // Runs rows [op start, stop_row) of one op, or the whole op when
  // stop_row is at least rows. ctx is the unit context given with the op.
  Result execute(const VecOp &op, int cls, uint32_t start, uint32_t stop_row, uint8_t ctx, uint16_t win_base,
                 uint16_t win_limit, std::vector<uint8_t> &mem) {
    Result res;
    Num n;
    Spad sp(mem);
    int fn = op.fn;

    uint8_t elem_refs = 0, line_refs = 0;
    switch (fn) {
      case ADD: case SUB: case MUL: case MSE: case SMAX_BWD: elem_refs = 0x0B; break;
      case SCALE: case CONVERT: case SMAX_FWD: elem_refs = 0x09; break;
      case LN_FWD: elem_refs = 0x1F; line_refs = 0x20; break;
      case LN_BWD: elem_refs = 0x0F; line_refs = 0x10; break;
      case GELU: elem_refs = 0x19; break;
      case TLOAD: line_refs = 0x01; break;
      default: break;
    }
    bool one_row[6] = {fn == TLOAD, (op.flags & FLAG_BCAST1) || fn == LN_FWD || fn == LN_BWD,
                       (op.flags & FLAG_BCAST2) || fn == LN_FWD, false, false, false};

    // FIELD CHECKS
    bool fmt_bad = false;
    for (int k = 0; k < 6; k++)
      if (((elem_refs >> k) & 1 || ((line_refs >> k) & 1 && fn != TLOAD)) && op.r[k].fmt > 2) fmt_bad = true;
    if (fn > TLOAD) return error(res, ERR_BAD_OP);
    if (fn == MSE && cls == 1) return error(res, ERR_CLASS);
    if (op.rows == 0 || op.cols == 0 || fmt_bad) return error(res, ERR_BAD_OP);
    if (fn == TLOAD && uint32_t(op.c0) > 3) return error(res, ERR_BAD_OP);

    // A table load that passes the field checks turns its shadow bank
    // invalid, so any later failure leaves it so.
    if (fn == TLOAD) {
      TableState &ts = st.tables[cls][op.c0];
      ts.valid[1 - ts.active] = false;
    }

    // WINDOW
    for (int k = 0; k < 6; k++) {
      if (!((elem_refs | line_refs) >> k & 1)) continue;
      const Ref &r = op.r[k];
      uint64_t lines = ((line_refs >> k) & 1) ? 1 : (uint64_t(op.cols) * (1u << r.fmt) + 63) / 64;
      uint64_t span = one_row[k] ? 0 : uint64_t(op.rows - 1) * r.pitch;
      uint64_t end = uint64_t(r.line) + span + lines;
      if (r.line < win_base || end > win_limit) return error(res, ERR_WINDOW);
    }

    if (fn == TLOAD) return table_load(res, op, cls, win_limit, sp);

    // TABLE BANKS
    int bank[4];
    for (int t = 0; t < 4; t++) bank[t] = (ctx & 0x80) ? ((ctx >> t) & 1) : st.tables[cls][t].active;
    int needs = (fn == SMAX_FWD) ? 0x3 : (fn == LN_FWD) ? 0x4 : (fn == GELU) ? 0x8 : 0;
    for (int t = 0; t < 4; t++)
      if ((needs >> t & 1) && !st.tables[cls][t].valid[bank[t]]) return error(res, ERR_NO_TABLE);
    const Image &t_exp = st.tables[cls][TBL_EXP].img[bank[TBL_EXP]];
    const Image &t_recip = st.tables[cls][TBL_RECIP].img[bank[TBL_RECIP]];
    const Image &t_rsqrt = st.tables[cls][TBL_RSQRT].img[bank[TBL_RSQRT]];
    const Image &t_gelu = st.tables[cls][TBL_GELU].img[bank[TBL_GELU]];

    // ROWS
    uint32_t end_row = std::min<uint32_t>(stop_row, op.rows);
    int cols = op.cols;
    for (uint32_t r = start; r < end_row; r++) {
      auto in = [&](int k, int c) -> int32_t {
        return n.load(sp.elem(op.r[k], sp.row_line(op.r[k], r, one_row[k]), c), op.r[k].frac);
      };
      auto out = [&](int k, const std::vector<int32_t> &v) {
        std::vector<int64_t> s(v.size());
        for (size_t c = 0; c < v.size(); c++) s[c] = n.store(v[c], op.r[k].fmt, op.r[k].frac);
        sp.put_row(op.r[k], sp.row_line(op.r[k], r, false), s);
      };
      int nvalid = cols;
      if ((op.flags & FLAG_CAUSAL) && (fn == SMAX_FWD || fn == SMAX_BWD)) {
        int64_t lim = int64_t(r) + int64_t(op.c1) + 1;
        nvalid = int(std::max<int64_t>(0, std::min<int64_t>(lim, cols)));
      }
      std::vector<int32_t> y(cols, 0), y1(cols, 0);

      switch (fn) {
        case ADD: case SUB: case MUL: case SCALE: case CONVERT:
          for (int c = 0; c < cols; c++) {
            int32_t x = in(0, c);
            if (fn == ADD) y[c] = n.sat32(i128(x) + in(1, c));
            if (fn == SUB) y[c] = n.sat32(i128(x) - in(1, c));
            if (fn == MUL) y[c] = n.mulq(x, in(1, c));
            if (fn == SCALE) y[c] = n.mulq(x, op.c0);
            if (fn == CONVERT) y[c] = x;
          }
          out(3, y);
          break;
        case MSE: {
          i128 sum = 0;
          for (int c = 0; c < cols; c++) {
            int32_t d = n.sat32(i128(in(0, c)) - in(1, c));
            y[c] = n.mulq(d, op.c0);
            sum += i128(d) * d;
          }
          i128 total = i128(st.loss) + sum;
          if (total > i128(UINT64_MAX)) {
            st.loss = UINT64_MAX;
            st.loss_sat = true;
            n.sat = true;
          } else {
            st.loss = uint64_t(total);
          }
          out(3, y);
          break;
        }
        case GELU:
          for (int c = 0; c < cols; c++) {
            int32_t x = in(0, c);
            y[c] = lookup(n, t_gelu, x, false);
            y1[c] = lookup(n, t_gelu, x, true);
          }
          out(3, y);
          out(4, y1);
          break;
        case SMAX_FWD: {
          if (nvalid > 0) {
            std::vector<int32_t> x(nvalid), e(nvalid);
            int32_t m = INT32_MIN;
            for (int c = 0; c < nvalid; c++) {
              x[c] = in(0, c);
              m = std::max(m, x[c]);
            }
            i128 S = 0;
            for (int c = 0; c < nvalid; c++) {
              e[c] = lookup(n, t_exp, n.sat32(i128(x[c]) - m), false);
              S += e[c];
            }
            if (S > 0) {
              int p = msb(S);
              i128 q = (p >= 16) ? (S >> (p - 16)) : (S << (16 - p));
              int32_t rr = lookup(n, t_recip, int32_t(q), false);
              for (int c = 0; c < nvalid; c++) y[c] = n.sat32(Num::rnd(i128(e[c]) * rr, p));
            }
          }
          out(3, y);
          break;
        }
        case SMAX_BWD: {
          std::vector<int32_t> a(cols), da(cols);
          i128 sum = 0;
          for (int c = 0; c < nvalid; c++) {
            a[c] = in(0, c);
            da[c] = in(1, c);
            sum += Num::rnd(i128(a[c]) * da[c], 16);
          }
          int32_t G = n.sat32(sum);
          for (int c = 0; c < nvalid; c++) y[c] = n.mulq(a[c], n.sat32(i128(da[c]) - G));
          out(3, y);
          break;
        }
        case LN_FWD: {
          std::vector<int32_t> x(cols);
          i128 sum = 0;
          bool all_equal = true;
          for (int c = 0; c < cols; c++) {
            x[c] = in(0, c);
            sum += x[c];
            if (x[c] != x[0]) all_equal = false;
          }
          uint32_t c1 = uint32_t(op.c1);
          int32_t mean = all_equal ? x[0] : n.sat32(Num::rnd(sum * c1, 31));
          std::vector<int32_t> d(cols);
          i128 V = 0;
          for (int c = 0; c < cols; c++) {
            d[c] = n.sat32(i128(x[c]) - mean);
            V += Num::rnd(i128(d[c]) * d[c], 16);
          }
          i128 vlim = (i128(1) << 47) - 1;
          if (V > vlim) {
            V = vlim;
            n.sat = true;
          }
          int32_t var = n.sat32(Num::rnd(V * c1, 31));
          int32_t v = n.sat32(i128(var) + op.c0);
          if (v <= 0) return error(res, ERR_BAD_OP, n.sat);
          int p = msb(v);
          int h = (p - 16) >> 1;  // floor
          int32_t q = (h >= 0) ? (v >> (2 * h)) : int32_t(int64_t(v) << (-2 * h));
          int32_t t = lookup(n, t_rsqrt, q, false);
          int32_t rstd = (h >= 0) ? int32_t(Num::rnd(t, h)) : n.sat32(i128(t) << (-h));
          for (int c = 0; c < cols; c++) {
            y1[c] = n.sat32(Num::rnd(i128(d[c]) * t, 16 + h));
            y[c] = n.sat32(i128(n.mulq(in(1, c), y1[c])) + in(2, c));
          }
          out(3, y);
          out(4, y1);
          std::vector<int64_t> rs(1, n.store(rstd, op.r[5].fmt, op.r[5].frac));
          sp.put_row(op.r[5], sp.row_line(op.r[5], r, false), rs);
          break;
        }
        case LN_BWD: {
          int32_t rstd = n.load(sp.elem(op.r[4], sp.row_line(op.r[4], r, false), 0), op.r[4].frac);
          std::vector<int32_t> g(cols), xh(cols);
          i128 A = 0, B = 0;
          for (int c = 0; c < cols; c++) {
            g[c] = n.mulq(in(0, c), in(1, c));
            xh[c] = in(2, c);
            A += g[c];
            B += Num::rnd(i128(g[c]) * xh[c], 16);
          }
          uint32_t c1 = uint32_t(op.c1);
          int32_t m1 = n.sat32(Num::rnd(A * c1, 31));
          int32_t m2 = n.sat32(Num::rnd(i128(n.sat_w(B, 48)) * c1, 31));
          for (int c = 0; c < cols; c++)
            y[c] = n.mulq(rstd, n.sat32(i128(n.sat32(i128(g[c]) - m1)) - n.mulq(xh[c], m2)));
          out(3, y);
          break;
        }
        default: break;
      }
    }
    res.sat = n.sat;
    if (end_row < op.rows && start < op.rows) {
      res.status = RSP_STOPPED;
      res.ctx = uint8_t(0x80 | bank[0] | (bank[1] << 1) | (bank[2] << 2) | (bank[3] << 3));
    }
    return res;
  }

 private:
  static Result error(Result &res, int err, bool sat = false) {
    res.status = RSP_ERROR;
    res.err = err;
    res.sat = sat;
    return res;
  }

  Result table_load(Result &res, const VecOp &op, int cls, uint16_t win_limit, Spad &sp) {
    const uint8_t *h = &sp.mem[size_t(op.r[0].line) * LINE];
    uint32_t magic;
    std::memcpy(&magic, h, 4);
    int id = h[4], cnt = h[5], s = h[6], below = h[7], above = h[8];
    int32_t x0;
    std::memcpy(&x0, h + 12, 4);
    if (magic != TABLE_MAGIC || id != op.c0 || cnt == 0 || cnt > 64 || s > 24 || below > 2 || above > 2)
      return error(res, ERR_BAD_TABLE);
    bool gelu = (op.c0 == TBL_GELU);
    int per_line = gelu ? 4 : 8;
    uint64_t lines = (cnt + per_line - 1) / per_line;
    if (uint64_t(op.r[0].line) + 1 + lines > win_limit) return error(res, ERR_WINDOW);
    TableState &ts = st.tables[cls][op.c0];
    int shadow = 1 - ts.active;
    Image &im = ts.img[shadow];
    im = Image();
    im.x0 = x0;
    im.s = s;
    im.n = cnt;
    im.below = below;
    im.above = above;
    for (int i = 0; i < cnt; i++) {
      const uint8_t *p = h + LINE * (1 + i / per_line) + (gelu ? 16 : 8) * (i % per_line);
      std::memcpy(&im.v[i], p, 4);
      std::memcpy(&im.d[i], p + 4, 4);
      if (gelu) {
        std::memcpy(&im.w[i], p + 8, 4);
        std::memcpy(&im.e[i], p + 12, 4);
      }
    }
    ts.valid[shadow] = true;
    ts.active = shadow;
    return res;
  }
};

}  // namespace vecref

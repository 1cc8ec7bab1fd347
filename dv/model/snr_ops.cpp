#include <algorithm>
#include <cstring>

#include "snr_model.h"

namespace snr {

namespace {

OpResult fail(uint8_t err, OpResult r = {}) {
  r.status = OpStatus::kError;
  r.err = err;
  return r;
}

uint64_t ceil_div(uint64_t a, uint64_t b) { return (a + b - 1) / b; }

uint64_t row_lines(uint64_t cols, unsigned fmt) { return ceil_div(cols * fmt_bytes(fmt), kLineBytes); }

}  // namespace

// SCRATCHPAD ACCESS
bool Model::lines_in_window(uint64_t first, uint64_t rows, uint64_t pitch, uint64_t lines_per_row,
                            uint32_t wb, uint32_t wl) const {
  uint64_t last = first + (rows - 1) * pitch + lines_per_row - 1;
  return first >= wb && last < wl && last < build.lines();
}

int64_t Model::spad_raw(uint64_t byte, unsigned fmt) const {
  switch (fmt) {
    case FMT_INT8:
      return int8_t(spad[byte]);
    case FMT_INT16:
      return int16_t(uint16_t(spad[byte] | (spad[byte + 1] << 8)));
    default:
      return int32_t(uint32_t(spad[byte]) | (uint32_t(spad[byte + 1]) << 8) |
                     (uint32_t(spad[byte + 2]) << 16) | (uint32_t(spad[byte + 3]) << 24));
  }
}

void Model::spad_put(uint64_t byte, unsigned fmt, int64_t value) {
  for (unsigned i = 0; i < fmt_bytes(fmt); i++) spad[byte + i] = uint8_t(uint64_t(value) >> (8 * i));
}

uint32_t Model::op_units(const uint8_t* line) const {
  switch (line[0]) {
    case OPC_DMA:
      return decode_dma(line).rows;
    case OPC_GEMM: {
      GemmOp op = decode_gemm(line);
      return uint32_t(ceil_div(op.m, build.array) * ceil_div(op.n, build.array));
    }
    case OPC_VEC: {
      VecOp op = decode_vec(line);
      return op.hdr.subop == VEC_TLOAD ? 1 : op.rows;
    }
    case OPC_OPT:
      return uint32_t(ceil_div(decode_opt(line).count, kOptGroup));
    default:
      return 0;
  }
}

unsigned op_unit(const uint8_t* line) {
  switch (line[0]) {
    case OPC_DMA:
      return line[3] == DMA_STORE ? UNIT_STORE : UNIT_LOAD;
    case OPC_GEMM:
      return UNIT_GEMM;
    case OPC_VEC:
      return UNIT_VEC;
    case OPC_OPT:
      return UNIT_OPT;
    default:
      return kNumUnits;
  }
}

const char* unit_name(unsigned unit) {
  static const char* const names[kNumUnits] = {"DMA load", "GEMM", "vector", "optimizer", "DMA store"};
  return unit < kNumUnits ? names[unit] : "no unit";
}

OpResult Model::exec_op(const uint8_t* line, Class cls, uint32_t win_base, uint32_t win_limit,
                        const OpOptions& options) {
  switch (line[0]) {
    case OPC_DMA:
      return exec_dma(line, cls, win_base, win_limit, options);
    case OPC_GEMM:
      return exec_gemm(line, cls, win_base, win_limit, options);
    case OPC_VEC:
      return exec_vec(line, cls, win_base, win_limit, options);
    case OPC_OPT:
      return exec_opt(line, cls, win_base, win_limit, options);
    default:
      return fail(ERR_BAD_OP);
  }
}

// DMA
OpResult Model::exec_dma(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl,
                         const OpOptions& o) {
  DmaOp op = decode_dma(line);
  OpResult r;
  r.units = op.rows;
  bool store = op.hdr.subop == DMA_STORE;
  bool via_entry = op.mflags & DMA_MF_ENTRY;

  // field checks
  if (op.hdr.subop > DMA_STORE || op.row_bytes == 0 || op.row_bytes > 65535 || op.rows == 0 ||
      op.mem_pitch % 16 != 0 || (via_entry && op.entry >= kTensorEntries) ||
      (store && !via_entry) || op.mem_offset % 16 != 0)
    return fail(ERR_BAD_OP, r);

  uint64_t lines_per_row = ceil_div(op.row_bytes, kLineBytes);
  if (!lines_in_window(op.spad_line, op.rows, op.spad_pitch, lines_per_row, wb, wl))
    return fail(ERR_WINDOW, r);

  // address resolution
  unsigned __int128 end =
      (unsigned __int128)op.mem_offset + uint64_t(op.rows - 1) * op.mem_pitch + op.row_bytes;
  uint64_t addr;
  if (via_entry) {
    TtEntry& e = tt[op.entry];
    unsigned region = 0;
    if (e.kind != TT_KIND_SCRATCH && e.kind != TT_KIND_VERSIONED) return fail(ERR_ENTRY, r);
    if (e.kind == TT_KIND_VERSIONED) {
      if (store) {
        if (cls == CLS_INFER) return fail(ERR_VER_WRITE, r);
        region = e.committed ? 0 : 1;
      } else {
        region = cls == CLS_TRAIN ? unsigned(e.committed) : unsigned((pin >> op.entry) & 1);
      }
    }
    if (end > e.size) return fail(ERR_BOUNDS, r);
    if (store && e.kind == TT_KIND_VERSIONED) e.dirty = true;
    addr = e.base[region] + op.mem_offset;
  } else {
    for (const TtEntry& e : tt) {
      if (e.kind != TT_KIND_VERSIONED) continue;
      for (unsigned k = 0; k < 2; k++) {
        if (op.mem_offset < e.base[k] + e.size && e.base[k] < end) return fail(ERR_ABS_READ, r);
      }
    }
    addr = op.mem_offset;
  }

  // transfer, one row at a time
  uint32_t last = uint32_t(std::min<uint64_t>(op.rows, uint64_t(o.first_unit) + o.max_units));
  std::vector<uint8_t> buffer(lines_per_row * kLineBytes);
  for (uint32_t row = o.first_unit; row < last; row++) {
    uint64_t mem_addr = addr + uint64_t(row) * op.mem_pitch;
    uint64_t spad_byte = (uint64_t(op.spad_line) + uint64_t(row) * op.spad_pitch) * kLineBytes;
    r.next = row;
    if (store) {
      if (!mem_write_bursts(mem_addr, op.row_bytes, &spad[spad_byte])) {
        step.wr_err[cls] = true;
        return fail(ERR_WR_RESP, r);
      }
      if (dropped_) step.wr_err[cls] = true;
      dropped_ = false;
    } else {
      std::fill(buffer.begin(), buffer.end(), 0);
      if (!mem_read_bursts(mem_addr, op.row_bytes, buffer.data())) {
        step.rd_err[cls] = true;
        return fail(ERR_RD_RESP, r);
      }
      std::memcpy(&spad[spad_byte], buffer.data(), buffer.size());
    }
    count(store ? STAT_BYTES_STORED : STAT_BYTES_LOADED, (uint64_t(op.row_bytes) + 15) / 16 * 16);  // whole beats
  }
  r.next = last;
  return r;
}

// GEMM
OpResult Model::exec_gemm(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl,
                          const OpOptions& o) {
  GemmOp op = decode_gemm(line);
  OpResult r;
  const uint32_t array = build.array;
  uint32_t mt = uint32_t(ceil_div(op.m, array));
  uint32_t nt = uint32_t(ceil_div(op.n, array));
  r.units = mt * nt;

  // field checks
  auto operand_ok = [](const Ref& ref) {
    if (ref.fmt == FMT_INT8) return ref.frac <= 8;
    if (ref.fmt == FMT_INT16) return ref.frac == 0;
    return false;
  };
  if (op.hdr.subop > GEMM_ABT || op.m == 0 || op.n == 0 || op.k == 0 || op.out_fmt > FMT_INT32 ||
      op.out_shift > 63 || !operand_ok(op.a) || !operand_ok(op.b) || op.c.fmt != op.out_fmt)
    return fail(ERR_BAD_OP, r);

  // stored shapes of A' and B'
  const uint32_t M = op.m, N = op.n, K = op.k;
  uint32_t a_rows = op.hdr.subop == GEMM_ATB ? K : M;
  uint32_t a_cols = op.hdr.subop == GEMM_ATB ? M : K;
  uint32_t b_rows = op.hdr.subop == GEMM_ABT ? N : K;
  uint32_t b_cols = op.hdr.subop == GEMM_ABT ? K : N;
  if (!lines_in_window(op.a.line, a_rows, op.a.pitch, row_lines(a_cols, op.a.fmt), wb, wl) ||
      !lines_in_window(op.b.line, b_rows, op.b.pitch, row_lines(b_cols, op.b.fmt), wb, wl) ||
      !lines_in_window(op.c.line, M, op.c.pitch, row_lines(N, op.c.fmt), wb, wl))
    return fail(ERR_WINDOW, r);

  auto element = [&](const Ref& ref, uint32_t row, uint32_t col) {
    uint64_t byte = (uint64_t(ref.line) + uint64_t(row) * ref.pitch) * kLineBytes +
                    uint64_t(col) * fmt_bytes(ref.fmt);
    return widen_operand(spad_raw(byte, ref.fmt), ref.fmt, ref.frac);
  };

  // Operands are widened one tile row of a and one tile column of b at a
  // time, which bounds the buffers to ARRAY x K for any pitch.
  std::vector<int32_t> a(size_t(array) * K), b(size_t(array) * K);
  uint32_t a_block = UINT32_MAX;
  uint32_t last = uint32_t(std::min<uint64_t>(r.units, uint64_t(o.first_unit) + o.max_units));
  const unsigned out_bytes = fmt_bytes(op.out_fmt);
  for (uint32_t t = o.first_unit; t < last; t++) {
    uint32_t m_first = (t / nt) * array, m_end = std::min(M, m_first + array);
    uint32_t n_first = (t % nt) * array, n_end = std::min(N, n_first + array);
    if (a_block != t / nt) {
      a_block = t / nt;
      for (uint32_t m = m_first; m < m_end; m++)
        for (uint32_t k = 0; k < K; k++)
          a[size_t(m - m_first) * K + k] =
              op.hdr.subop == GEMM_ATB ? element(op.a, k, m) : element(op.a, m, k);
    }
    for (uint32_t n = n_first; n < n_end; n++)
      for (uint32_t k = 0; k < K; k++)
        b[size_t(n - n_first) * K + k] =
            op.hdr.subop == GEMM_ABT ? element(op.b, n, k) : element(op.b, k, n);

    for (uint32_t m = m_first; m < m_end; m++) {
      const int32_t* arow = &a[size_t(m - m_first) * K];
      uint64_t row_byte = (uint64_t(op.c.line) + uint64_t(m) * op.c.pitch) * kLineBytes;
      for (uint32_t n = n_first; n < n_end; n++) {
        const int32_t* bcol = &b[size_t(n - n_first) * K];
        int64_t acc = 0;
        for (uint32_t k = 0; k < K; k++) acc += int64_t(arow[k]) * bcol[k];
        int64_t value = sat_fmt(rnd(i128(acc) * op.m0, op.out_shift), op.out_fmt, &r.sat);
        spad_put(row_byte + uint64_t(n) * out_bytes, op.out_fmt, value);
      }
    }
    count(STAT_TILES);
  }
  r.next = last;

  if (r.sat && cls == CLS_TRAIN && (op.hdr.flags & FLAG_GRAD)) step.step_invalid = true;
  return r;
}

// VECTOR
namespace {

enum class Shape { kRows, kOneRow, kLinePerRow };

struct Use {
  unsigned ref;
  Shape shape;
};

// Operands of each function, reads then writes, ahead of the broadcast flags.
std::vector<Use> vec_uses(unsigned fn) {
  const Shape R = Shape::kRows, O = Shape::kOneRow, L = Shape::kLinePerRow;
  switch (fn) {
    case VEC_ADD:
    case VEC_SUB:
    case VEC_MUL:
    case VEC_SMAX_BWD:
    case VEC_MSE:
      return {{0, R}, {1, R}, {3, R}};
    case VEC_SCALE:
    case VEC_CONVERT:
    case VEC_SMAX_FWD:
      return {{0, R}, {3, R}};
    case VEC_LN_FWD:
      return {{0, R}, {1, O}, {2, O}, {3, R}, {4, R}, {5, L}};
    case VEC_LN_BWD:
      return {{0, R}, {1, O}, {2, R}, {4, L}, {3, R}};
    case VEC_GELU:
      return {{0, R}, {3, R}, {4, R}};
    default:
      return {};
  }
}

std::vector<unsigned> vec_tables(unsigned fn) {
  switch (fn) {
    case VEC_SMAX_FWD:
      return {TBL_EXP, TBL_RECIP};
    case VEC_LN_FWD:
      return {TBL_RSQRT};
    case VEC_GELU:
      return {TBL_GELU};
    default:
      return {};
  }
}

}  // namespace

// FOOTPRINTS
namespace {

// Rows that touch or overlap are one span.
void add_rows(std::vector<Span>& spans, uint64_t first, uint64_t rows, uint64_t pitch, uint64_t length) {
  if (rows == 0 || length == 0) return;
  if (rows == 1 || pitch <= length) {
    spans.push_back({first, first + (rows - 1) * pitch + length});
    return;
  }
  for (uint64_t r = 0; r < rows; r++) spans.push_back({first + r * pitch, first + r * pitch + length});
}

}  // namespace

Footprint Model::op_footprint(const uint8_t* line, Class cls) const {
  Footprint f;
  switch (line[0]) {
    case OPC_DMA: {
      DmaOp op = decode_dma(line);
      bool store = op.hdr.subop == DMA_STORE;
      add_rows(store ? f.spad_read : f.spad_write, op.spad_line, op.rows, op.spad_pitch,
               ceil_div(op.row_bytes, kLineBytes));

      // resolution as in exec_dma, nothing when the entry cannot resolve
      uint64_t addr = op.mem_offset;
      if (op.mflags & DMA_MF_ENTRY) {
        if (op.entry >= kTensorEntries) break;
        const TtEntry& e = tt[op.entry];
        if (e.kind != TT_KIND_SCRATCH && e.kind != TT_KIND_VERSIONED) break;
        unsigned region = 0;
        if (e.kind == TT_KIND_VERSIONED) {
          if (store)
            region = e.committed ? 0 : 1;
          else
            region = cls == CLS_TRAIN ? unsigned(e.committed) : unsigned((pin >> op.entry) & 1);
        }
        addr = e.base[region] + op.mem_offset;
      }
      add_rows(store ? f.mem_write : f.mem_read, addr & kAxiAddrMask, op.rows, op.mem_pitch, op.row_bytes);
      break;
    }

    case OPC_GEMM: {
      GemmOp op = decode_gemm(line);
      uint32_t a_rows = op.hdr.subop == GEMM_ATB ? op.k : op.m;
      uint32_t a_cols = op.hdr.subop == GEMM_ATB ? op.m : op.k;
      uint32_t b_rows = op.hdr.subop == GEMM_ABT ? op.n : op.k;
      uint32_t b_cols = op.hdr.subop == GEMM_ABT ? op.k : op.n;
      add_rows(f.spad_read, op.a.line, a_rows, op.a.pitch, row_lines(a_cols, op.a.fmt));
      add_rows(f.spad_read, op.b.line, b_rows, op.b.pitch, row_lines(b_cols, op.b.fmt));
      add_rows(f.spad_write, op.c.line, op.m, op.c.pitch, row_lines(op.n, op.c.fmt));
      break;
    }

    case OPC_VEC: {
      VecOp op = decode_vec(line);
      const unsigned fn = op.hdr.subop;
      if (fn == VEC_TLOAD) {
        uint64_t lines = 1;
        if (op.r[0].line < build.lines() && op.c0 >= 0 && op.c0 < int32_t(kNumTables))
          lines += ceil_div(spad[uint64_t(op.r[0].line) * kLineBytes + 5], table_entries_per_line(unsigned(op.c0)));
        add_rows(f.spad_read, op.r[0].line, 1, 0, lines);
        break;
      }
      for (Use u : vec_uses(fn)) {
        if ((u.ref == 1 && (op.hdr.flags & FLAG_BCAST1)) || (u.ref == 2 && (op.hdr.flags & FLAG_BCAST2)))
          if (u.shape == Shape::kRows) u.shape = Shape::kOneRow;
        const Ref& ref = op.r[u.ref];
        uint64_t rows = u.shape == Shape::kOneRow ? 1 : op.rows;
        uint64_t lines = u.shape == Shape::kLinePerRow ? 1 : row_lines(op.cols, ref.fmt);
        bool write = u.ref >= 3 && !(fn == VEC_LN_BWD && u.ref == 4);  // rstd is an input of LN backward
        add_rows(write ? f.spad_write : f.spad_read, ref.line, rows, ref.pitch, lines);
      }
      break;
    }

    case OPC_OPT: {
      OptOp op = decode_opt(line);
      bool update = op.hdr.subop == OPT_UPD;
      uint64_t lines32 = ceil_div(uint64_t(op.count) * 4, kLineBytes);
      uint64_t lines16 = ceil_div(uint64_t(op.count) * 2, kLineBytes);
      for (unsigned i = 0; i < (update ? 6u : 2u); i++) {
        uint64_t lines = i == 5 ? lines16 : lines32;
        if (i < (update ? 3u : 2u)) add_rows(f.spad_read, op.r[i].line, 1, 0, lines);
        if (update ? i >= 3 : i == 1) add_rows(f.spad_write, op.r[i].line, 1, 0, lines);
      }
      break;
    }

    default:
      break;
  }
  return f;
}

OpResult Model::exec_table_load(const VecOp& op, Class cls, uint32_t wb, uint32_t wl) {
  OpResult r;
  r.units = 1;
  if (op.c0 < 0 || op.c0 >= int32_t(kNumTables)) return fail(ERR_BAD_OP, r);

  // A failed load leaves the shadow bank invalid.
  TableBanks& banks = tables[cls].table[size_t(op.c0)];
  Table& shadow_bank = banks.bank[banks.active ^ 1];
  auto failed = [&](uint8_t err) {
    shadow_bank.valid = false;
    table_log.push_back({uint8_t(cls), uint8_t(op.c0), false});
    return fail(err, r);
  };
  if (!lines_in_window(op.r[0].line, 1, 0, 1, wb, wl)) return failed(ERR_WINDOW);

  const uint8_t* header = &spad[uint64_t(op.r[0].line) * kLineBytes];
  if (check_table_header(header, unsigned(op.c0)) != ERR_NONE) return failed(ERR_BAD_TABLE);

  unsigned per_line = table_entries_per_line(unsigned(op.c0));
  uint64_t entry_lines = ceil_div(header[5], per_line);
  if (!lines_in_window(op.r[0].line, 1, 0, 1 + entry_lines, wb, wl)) return failed(ERR_WINDOW);

  Table loaded;
  parse_table_image(header, (1 + entry_lines) * kLineBytes, unsigned(op.c0), &loaded);
  shadow_bank = loaded;
  banks.active ^= 1;
  table_log.push_back({uint8_t(cls), uint8_t(op.c0), true});
  r.next = 1;
  return r;
}

OpResult Model::exec_vec(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl,
                         const OpOptions& o) {
  VecOp op = decode_vec(line);
  OpResult r;
  const unsigned fn = op.hdr.subop;
  r.units = fn == VEC_TLOAD ? 1 : op.rows;

  // field and class checks
  if (fn > VEC_TLOAD) return fail(ERR_BAD_OP, r);
  if (fn == VEC_MSE && cls == CLS_INFER) return fail(ERR_CLASS, r);
  if (op.rows == 0 || op.cols == 0) return fail(ERR_BAD_OP, r);
  if (fn == VEC_TLOAD) return exec_table_load(op, cls, wb, wl);

  std::vector<Use> uses = vec_uses(fn);
  for (Use& u : uses) {
    if ((u.ref == 1 && (op.hdr.flags & FLAG_BCAST1)) || (u.ref == 2 && (op.hdr.flags & FLAG_BCAST2)))
      if (u.shape == Shape::kRows) u.shape = Shape::kOneRow;
    if (op.r[u.ref].fmt > FMT_INT32) return fail(ERR_BAD_OP, r);
  }

  // window
  for (const Use& u : uses) {
    const Ref& ref = op.r[u.ref];
    uint64_t rows = u.shape == Shape::kOneRow ? 1 : op.rows;
    uint64_t lines = u.shape == Shape::kLinePerRow ? 1 : row_lines(op.cols, ref.fmt);
    if (!lines_in_window(ref.line, rows, ref.pitch, lines, wb, wl)) return fail(ERR_WINDOW, r);
  }

  // table banks, latched at the op start
  const Table* table[kNumTables] = {nullptr, nullptr, nullptr, nullptr};
  for (unsigned t : vec_tables(fn)) {
    int8_t bank = o.bank[t] >= 0 ? o.bank[t] : int8_t(tables[cls].table[t].active);
    r.bank[t] = bank;
    table[t] = &tables[cls].table[t].bank[size_t(bank)];
    if (!table[t]->valid) return fail(ERR_NO_TABLE, r);
  }

  const uint32_t cols = op.cols;
  bool& sat_flag = r.sat;
  auto shape_of = [&](unsigned ref) {
    for (const Use& u : uses)
      if (u.ref == ref) return u.shape;
    return Shape::kRows;
  };
  auto row_byte = [&](unsigned ref, uint32_t row) {
    uint32_t actual = shape_of(ref) == Shape::kOneRow ? 0 : row;
    return (uint64_t(op.r[ref].line) + uint64_t(actual) * op.r[ref].pitch) * kLineBytes;
  };
  auto load = [&](unsigned ref, uint32_t row, uint32_t col) {
    const Ref& rf = op.r[ref];
    return load_elem(spad_raw(row_byte(ref, row) + uint64_t(col) * fmt_bytes(rf.fmt), rf.fmt), rf.frac,
                     &sat_flag);
  };
  auto load_row = [&](unsigned ref, uint32_t row) {
    std::vector<int32_t> x(cols);
    for (uint32_t j = 0; j < cols; j++) x[j] = load(ref, row, j);
    return x;
  };

  // Whole lines are written, zero past the last element.
  auto store_row = [&](unsigned ref, uint32_t row, const std::vector<int32_t>& x) {
    const Ref& rf = op.r[ref];
    uint64_t base = row_byte(ref, row);
    uint64_t lines = shape_of(ref) == Shape::kLinePerRow ? 1 : row_lines(cols, rf.fmt);
    std::memset(&spad[base], 0, lines * kLineBytes);
    for (size_t j = 0; j < x.size(); j++)
      spad_put(base + j * fmt_bytes(rf.fmt), rf.fmt, store_elem(x[j], rf.fmt, rf.frac, &sat_flag));
  };

  uint32_t last = uint32_t(std::min<uint64_t>(op.rows, uint64_t(o.first_unit) + o.max_units));
  const bool causal = op.hdr.flags & FLAG_CAUSAL;
  const uint32_t c1u = uint32_t(op.c1);

  for (uint32_t row = o.first_unit; row < last; row++) {
    r.next = row;

    // causal prefix length
    uint32_t valid = cols;
    if (causal) {
      int64_t lim = int64_t(row) + int64_t(op.c1) + 1;
      valid = lim <= 0 ? 0 : uint32_t(std::min<int64_t>(lim, cols));
    }

    switch (fn) {
      case VEC_ADD:
      case VEC_SUB:
      case VEC_MUL: {
        std::vector<int32_t> x = load_row(0, row), y = load_row(1, row), out(cols);
        for (uint32_t j = 0; j < cols; j++) {
          if (fn == VEC_ADD) out[j] = sat32(i128(x[j]) + y[j], &sat_flag);
          if (fn == VEC_SUB) out[j] = sat32(i128(x[j]) - y[j], &sat_flag);
          if (fn == VEC_MUL) out[j] = mulq(x[j], y[j], &sat_flag);
        }
        store_row(3, row, out);
        break;
      }

      case VEC_SCALE:
      case VEC_CONVERT: {
        std::vector<int32_t> x = load_row(0, row);
        if (fn == VEC_SCALE)
          for (int32_t& v : x) v = mulq(v, op.c0, &sat_flag);
        store_row(3, row, x);
        break;
      }

      case VEC_SMAX_FWD: {
        std::vector<int32_t> out(cols, 0);
        if (valid > 0) {
          std::vector<int32_t> x(valid), e(valid);
          for (uint32_t j = 0; j < valid; j++) x[j] = load(0, row, j);
          int32_t m = *std::max_element(x.begin(), x.end());
          i128 sum = 0;
          for (uint32_t j = 0; j < valid; j++) {
            e[j] = table_lookup(*table[TBL_EXP], sat32(i128(x[j]) - m, &sat_flag), &sat_flag).value;
            sum += e[j];
          }
          if (sum > 0) {
            unsigned p = msb_index(uint64_t(sum));
            int64_t q = p > 16 ? int64_t(sum >> (p - 16)) : int64_t(sum) << (16 - p);
            int32_t recip = table_lookup(*table[TBL_RECIP], int32_t(q), &sat_flag).value;
            for (uint32_t j = 0; j < valid; j++)
              out[j] = sat32(rnd(i128(int64_t(e[j]) * recip), p), &sat_flag);
          }
        }
        store_row(3, row, out);
        break;
      }

      case VEC_SMAX_BWD: {
        std::vector<int32_t> out(cols, 0);
        std::vector<int32_t> a(valid), da(valid);
        i128 sum = 0;
        for (uint32_t j = 0; j < valid; j++) {
          a[j] = load(0, row, j);
          da[j] = load(1, row, j);
          sum += rnd(i128(int64_t(a[j]) * da[j]), 16);
        }
        int32_t g = sat32(sum, &sat_flag);
        for (uint32_t j = 0; j < valid; j++)
          out[j] = mulq(a[j], sat32(i128(da[j]) - g, &sat_flag), &sat_flag);
        store_row(3, row, out);
        break;
      }

      case VEC_LN_FWD: {
        std::vector<int32_t> x = load_row(0, row), gamma = load_row(1, 0), beta = load_row(2, 0);
        bool all_equal = std::all_of(x.begin(), x.end(), [&](int32_t v) { return v == x[0]; });
        i128 sum = 0;
        for (int32_t v : x) sum += v;
        int32_t mean = all_equal ? x[0] : sat32(rnd(sum * c1u, 31), &sat_flag);

        std::vector<int32_t> d(cols);
        i128 var_sum = 0;
        for (uint32_t j = 0; j < cols; j++) {
          d[j] = sat32(i128(x[j]) - mean, &sat_flag);
          var_sum += rnd(i128(int64_t(d[j]) * d[j]), 16);
        }
        const i128 var_max = (i128(1) << 47) - 1;
        if (var_sum > var_max) {
          var_sum = var_max;
          sat_flag = true;
        }
        int32_t var = sat32(rnd(var_sum * c1u, 31), &sat_flag);
        int32_t v = sat32(i128(var) + op.c0, &sat_flag);
        if (v <= 0) return fail(ERR_BAD_OP, r);

        // normalize v into [2^16, 2^18) by an even shift
        int p = int(msb_index(uint64_t(v)));
        int h = (p - 16) >> 1;  // floor
        int64_t q = h >= 0 ? int64_t(v) >> (2 * h) : int64_t(v) << (-2 * h);
        int32_t t = table_lookup(*table[TBL_RSQRT], int32_t(q), &sat_flag).value;
        int32_t rstd = h >= 0 ? int32_t(rnd(t, unsigned(h))) : sat32(i128(t) * (int64_t(1) << -h), &sat_flag);

        std::vector<int32_t> xhat(cols), y(cols);
        for (uint32_t j = 0; j < cols; j++) {
          xhat[j] = sat32(rnd(i128(int64_t(d[j]) * t), unsigned(16 + h)), &sat_flag);
          y[j] = sat32(i128(mulq(gamma[j], xhat[j], &sat_flag)) + beta[j], &sat_flag);
        }
        store_row(3, row, y);
        store_row(4, row, xhat);
        store_row(5, row, {rstd});
        break;
      }

      case VEC_LN_BWD: {
        std::vector<int32_t> dy = load_row(0, row), gamma = load_row(1, 0), xhat = load_row(2, row);
        int32_t rstd = load_elem(spad_raw(row_byte(4, row), op.r[4].fmt), op.r[4].frac, &sat_flag);
        std::vector<int32_t> g(cols), dx(cols);
        i128 sum_a = 0, sum_b = 0;
        for (uint32_t j = 0; j < cols; j++) {
          g[j] = mulq(dy[j], gamma[j], &sat_flag);
          sum_a += g[j];
          sum_b += rnd(i128(int64_t(g[j]) * xhat[j]), 16);
        }
        int32_t m1 = sat32(rnd(sum_a * c1u, 31), &sat_flag);
        int32_t m2 = sat32(rnd(i128(sat(sum_b, 48, &sat_flag)) * c1u, 31), &sat_flag);
        for (uint32_t j = 0; j < cols; j++) {
          int32_t centered = sat32(i128(g[j]) - m1, &sat_flag);
          int32_t inner = sat32(i128(centered) - mulq(xhat[j], m2, &sat_flag), &sat_flag);
          dx[j] = mulq(rstd, inner, &sat_flag);
        }
        store_row(3, row, dx);
        break;
      }

      case VEC_GELU: {
        std::vector<int32_t> x = load_row(0, row), value(cols), deriv(cols);
        for (uint32_t j = 0; j < cols; j++) {
          Lookup l = table_lookup(*table[TBL_GELU], x[j], &sat_flag);
          value[j] = l.value;
          deriv[j] = l.deriv;
        }
        store_row(3, row, value);
        store_row(4, row, deriv);
        break;
      }

      case VEC_MSE: {
        std::vector<int32_t> x = load_row(0, row), target = load_row(1, row), dx(cols);
        for (uint32_t j = 0; j < cols; j++) {
          int32_t d = sat32(i128(x[j]) - target[j], &sat_flag);
          dx[j] = mulq(d, op.c0, &sat_flag);
          bool loss_sat = false;
          step.loss = add_sat_u64(step.loss, uint64_t(int64_t(d) * d), &loss_sat);
          if (loss_sat) {
            step.loss_sat = true;
            sat_flag = true;
          }
        }
        store_row(3, row, dx);
        break;
      }
    }
  }
  r.next = last;

  if (r.sat && cls == CLS_TRAIN && (op.hdr.flags & FLAG_GRAD)) step.step_invalid = true;
  return r;
}

// OPTIMIZER
OpResult Model::exec_opt(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl,
                         const OpOptions& o) {
  OptOp op = decode_opt(line);
  OpResult r;
  r.units = uint32_t(ceil_div(op.count, kOptGroup));
  const bool update = op.hdr.subop == OPT_UPD;

  if (cls == CLS_INFER) return fail(ERR_CLASS, r);
  if (op.hdr.subop > OPT_UPD || op.count == 0 || (update && op.r[5].frac > 16))
    return fail(ERR_BAD_OP, r);

  uint64_t lines32 = ceil_div(uint64_t(op.count) * 4, kLineBytes);
  uint64_t lines16 = ceil_div(uint64_t(op.count) * 2, kLineBytes);
  unsigned used = update ? 6 : 2;
  for (unsigned i = 0; i < used; i++) {
    uint64_t lines = i == 5 ? lines16 : lines32;
    if (!lines_in_window(op.r[i].line, 1, 0, lines, wb, wl)) return fail(ERR_WINDOW, r);
  }

  auto addr = [&](unsigned ref, uint64_t i, unsigned fmt) {
    return uint64_t(op.r[ref].line) * kLineBytes + i * fmt_bytes(fmt);
  };
  const int32_t lr = int32_t(active.lr), mu = int32_t(active.mu), scale = int32_t(active.gscale);
  const unsigned f = op.r[0].frac;
  bool norm_sat = false;

  uint32_t last = uint32_t(std::min<uint64_t>(r.units, uint64_t(o.first_unit) + o.max_units));
  for (uint32_t group = o.first_unit; group < last; group++) {
    uint64_t first = uint64_t(group) * kOptGroup;
    uint64_t end = std::min<uint64_t>(op.count, first + kOptGroup);
    size_t n = size_t(end - first);

    // whole group read ahead of its writes
    std::vector<int32_t> g(n), x1(n), x2(n);  // r0, r1 accumulator or master, r2 momentum
    for (size_t i = 0; i < n; i++) {
      g[i] = int32_t(spad_raw(addr(0, first + i, FMT_INT32), FMT_INT32));
      x1[i] = int32_t(spad_raw(addr(1, first + i, FMT_INT32), FMT_INT32));
      if (update) x2[i] = int32_t(spad_raw(addr(2, first + i, FMT_INT32), FMT_INT32));
    }

    for (size_t i = 0; i < n; i++) {
      uint64_t e = first + i;
      if (!update) {
        int32_t acc = (op.hdr.flags & FLAG_FIRST) ? g[i] : sat32(i128(x1[i]) + g[i], &r.sat);
        spad_put(addr(1, e, FMT_INT32), FMT_INT32, acc);
        continue;
      }
      int32_t gs = sat32(rnd(i128(int64_t(g[i]) * scale), f), &r.sat);
      int32_t v_new = sat32(i128(mulq(mu, x2[i], &r.sat)) + gs, &r.sat);
      int32_t w_new = sat32(i128(x1[i]) - mulq(lr, v_new, &r.sat), &r.sat);
      int64_t wc = sat(rnd(w_new, 16 - op.r[5].frac), 16, &r.sat);
      step.norm = add_sat_u64(step.norm, uint64_t(int64_t(gs) * gs), &norm_sat);
      spad_put(addr(3, e, FMT_INT32), FMT_INT32, w_new);
      spad_put(addr(4, e, FMT_INT32), FMT_INT32, v_new);
      spad_put(addr(5, e, FMT_INT16), FMT_INT16, wc);
    }
  }
  r.next = last;

  if (norm_sat) {
    step.norm_sat = true;
    r.sat = true;
  }
  if (r.sat) step.step_invalid = true;
  return r;
}

}  // namespace snr

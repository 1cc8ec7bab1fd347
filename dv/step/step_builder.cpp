#include "step_builder.h"

#include <algorithm>
#include <stdexcept>

namespace step {

using namespace snr;

// INDICES AND SHAPES
Idx operator+(Idx a, const Idx& b) {
  a.base += b.base;
  for (const auto& t : b.terms) {
    auto it = std::find_if(a.terms.begin(), a.terms.end(), [&](const auto& x) { return x.first == t.first; });
    if (it != a.terms.end())
      it->second += t.second;
    else
      a.terms.push_back(t);
  }
  a.terms.erase(std::remove_if(a.terms.begin(), a.terms.end(), [](const auto& x) { return x.second == 0; }),
                a.terms.end());
  std::sort(a.terms.begin(), a.terms.end());
  if (a.terms.size() > 2) throw std::logic_error("index depends on more than two loops");
  return a;
}

Idx operator*(Idx a, int64_t k) {
  a.base *= k;
  for (auto& t : a.terms) t.second *= k;
  if (k == 0) a.terms.clear();
  return a;
}

unsigned fmt_size(uint8_t fmt) { return fmt == FMT_INT8 ? 1 : fmt == FMT_INT16 ? 2 : 4; }

uint32_t lines_for(unsigned cols, uint8_t fmt) { return (cols * fmt_size(fmt) + kLineBytes - 1) / kLineBytes; }

uint32_t Buf::row_lines() const { return lines_for(cols, fmt); }

Buf Buf::rows_of(unsigned first, unsigned count) const {
  if (first + count > rows) throw std::logic_error(name + ": row view past the end");
  Buf b = *this;
  b.line += first * lpitch;
  b.rows = count;
  b.owned = false;
  return b;
}

Buf Buf::cols_of(unsigned first, unsigned count) const {
  if (first + count > cols || first * fmt_size(fmt) % kLineBytes != 0)
    throw std::logic_error(name + ": column view not on a line");
  Buf b = *this;
  b.line += first * fmt_size(fmt) / kLineBytes;
  b.cols = count;
  b.owned = false;
  return b;
}

// SCRATCHPAD ALLOCATION
// Next fit over the free spans, so a released block is not handed out again
// at once and the DMA that refills it need not wait for its last reader.
Builder::Builder(uint32_t heap_lo, uint32_t heap_hi, bool check_heap)
    : heap_lo_(heap_lo), heap_hi_(heap_hi), check_heap_(check_heap), cursor_(heap_lo) {
  free_.push_back({heap_lo, heap_hi});
}

Buf Builder::alloc_lines(const std::string& name, uint32_t lines) {
  Buf b;
  b.name = name;
  b.rows = lines;
  b.cols = kLineBytes;
  b.fmt = FMT_INT8;
  b.lpitch = 1;
  b.owned = true;

  auto fits = [&](const Span& s, uint32_t from) { return std::max(s.lo, from) + lines <= s.hi; };
  int pick = -1;
  for (int pass = 0; pass < 2 && pick < 0; pass++) {
    for (size_t i = 0; i < free_.size(); i++) {
      uint32_t from = pass == 0 ? cursor_ : heap_lo_;
      if (free_[i].hi > from && fits(free_[i], from)) {
        pick = int(i);
        break;
      }
    }
    if (pick < 0) cursor_ = heap_lo_;
  }
  if (pick < 0) {
    if (check_heap_) {
      uint32_t free_lines = 0;
      for (const Span& f : free_) free_lines += f.hi - f.lo;
      throw std::runtime_error("scratchpad full allocating " + std::to_string(lines) + " lines for " + name + ", " +
                               std::to_string(free_lines) + " lines free in " + std::to_string(free_.size()) +
                               " spans of [" + std::to_string(heap_lo_) + ", " + std::to_string(heap_hi_) + ")");
    }
    // The sizing pass grows the heap past the window and carries on.
    free_.push_back({heap_hi_, heap_hi_ + lines});
    heap_hi_ += lines;
    pick = int(free_.size() - 1);
    cursor_ = free_.back().lo;
  }

  Span s = free_[size_t(pick)];
  uint32_t at = std::max(s.lo, cursor_ >= s.lo && cursor_ < s.hi ? cursor_ : s.lo);
  free_.erase(free_.begin() + pick);
  if (at > s.lo) free_.push_back({s.lo, at});
  if (at + lines < s.hi) free_.push_back({at + lines, s.hi});
  std::sort(free_.begin(), free_.end(), [](const Span& x, const Span& y) { return x.lo < y.lo; });
  b.line = at;
  live_ += lines;
  live_peak_ = std::max(live_peak_, live_);
  cursor_ = at + lines;
  peak_ = std::max(peak_, at + lines);
  return b;
}

Buf Builder::alloc(const std::string& name, unsigned rows, unsigned cols, uint8_t fmt, int exp, int mul) {
  const uint32_t pitch = lines_for(cols, fmt);
  Buf b = alloc_lines(name, rows * pitch);
  b.rows = rows;
  b.cols = cols;
  b.fmt = fmt;
  b.exp = exp;
  b.mul = mul;
  b.lpitch = pitch;
  return b;
}

void Builder::release(Buf& buf) {
  if (!buf.owned) return;
  buf.owned = false;
  live_ -= buf.lines();
  free_.push_back({buf.line, buf.line + buf.lines()});
  std::sort(free_.begin(), free_.end(), [](const Span& x, const Span& y) { return x.lo < y.lo; });
  std::vector<Span> merged;
  for (const Span& s : free_) {
    if (!merged.empty() && merged.back().hi >= s.lo)
      merged.back().hi = std::max(merged.back().hi, s.hi);
    else
      merged.push_back(s);
  }
  free_ = merged;
}

// VIEWS
Buf Builder::load(const Mat& m, Idx row, unsigned rows, Idx col, unsigned cols, const std::string& note) {
  if (m.in_spad) return dest(m, row, rows, col, cols);
  Buf b = alloc(m.name, rows, cols, m.fmt, m.exp, m.mul);
  Idx offset = m.offset + row * m.pitch + col * fmt_size(m.fmt);
  dma(false, m.entry, offset, m.pitch, cols * fmt_size(m.fmt), uint16_t(rows), b.line, uint16_t(b.lpitch),
      note.empty() ? "load " + m.name : note);
  return b;
}

Buf Builder::dest(const Mat& m, Idx row, unsigned rows, Idx col, unsigned cols) {
  if (!m.in_spad) return alloc(m.name, rows, cols, m.fmt, m.exp, m.mul);
  if (!row.fixed() || !col.fixed()) throw std::logic_error(m.name + ": scratchpad view inside a loop");
  Buf b;
  b.name = m.name;
  b.rows = m.rows;
  b.cols = m.cols;
  b.fmt = m.fmt;
  b.exp = m.exp;
  b.mul = m.mul;
  b.line = m.line;
  b.lpitch = m.lpitch;
  return b.rows_of(unsigned(row.base), rows).cols_of(unsigned(col.base), cols);
}

void Builder::store(const Buf& buf, const Mat& m, Idx row, Idx col, const std::string& note) {
  if (m.in_spad) return;
  Idx offset = m.offset + row * m.pitch + col * fmt_size(m.fmt);
  dma(true, m.entry, offset, m.pitch, buf.cols * fmt_size(m.fmt), uint16_t(buf.rows), buf.line,
      uint16_t(buf.lpitch), note.empty() ? "store " + m.name : note);
}

// Flat arrays move as rows of up to 1 KiB, so bursts stay long.
void Builder::load_flat(const Buf& buf, uint8_t entry, Idx offset, uint32_t bytes, const std::string& note) {
  const uint32_t row = std::min<uint32_t>(bytes, 1024);
  if (bytes % row != 0) throw std::logic_error("flat transfer not a whole number of rows");
  dma(false, entry, offset, row, row, uint16_t(bytes / row), buf.line, uint16_t(row / kLineBytes), note);
}

void Builder::store_flat(const Buf& buf, uint8_t entry, Idx offset, uint32_t bytes, const std::string& note) {
  const uint32_t row = std::min<uint32_t>(bytes, 1024);
  if (bytes % row != 0) throw std::logic_error("flat transfer not a whole number of rows");
  dma(true, entry, offset, row, row, uint16_t(bytes / row), buf.line, uint16_t(row / kLineBytes), note);
}

// LOOPS
Idx Builder::begin_loop(unsigned count) {
  if (count == 0) throw std::logic_error("loop of no passes");
  if (count == 1) {
    loops_.push_back({-1, 0, 1, 0, {}});
    return Idx(0);
  }
  unsigned open = 0;
  for (const Loop& l : loops_) open += l.id >= 0;
  if (open >= 2) throw std::logic_error("loops nest two deep at most");
  Loop l{next_loop_++, open == 0 ? 1u : 0u, count, unsigned(ops.size()), {}};
  loops_.push_back(l);
  Idx v;
  v.terms.push_back({l.id, 1});
  return v;
}

unsigned Builder::open_loops() const {
  unsigned open = 0;
  for (const Loop& l : loops_) open += l.id >= 0;
  return open;
}

// A register is stepped by every loop in its key and wound back after each
// of them, so it holds the sum of its terms and returns to 0 once free.
void Builder::end_loop() {
  Loop l = loops_.back();
  loops_.pop_back();
  if (l.id < 0) return;

  LoopOp op;
  op.hdr.subop = uint8_t(l.counter);
  op.target = uint16_t(l.body);
  op.count = uint16_t(l.count);
  for (const auto& r : l.regs) op.step[r.second] += int32_t(r.first);
  emit(encode(op), "loop");
  if (l.regs.empty()) return;

  // A single pass on the idle counter winds the registers back.
  LoopOp rewind;
  rewind.hdr.subop = uint8_t(l.counter);
  rewind.target = uint16_t(ops.size() + 1);
  rewind.count = 1;
  for (const auto& r : l.regs) {
    rewind.step[r.second] += int32_t(-int64_t(l.count) * r.first);
    Reg& reg = regs_[r.second];
    reg.key.erase(std::remove_if(reg.key.begin(), reg.key.end(), [&](const auto& t) { return t.first == l.id; }),
                  reg.key.end());
    if (reg.key.empty()) reg.used = false;
  }
  emit(encode(rewind), "rewind arguments");
}

uint8_t Builder::arg_for(const Idx& offset) {
  for (unsigned i = 0; i < kNumArgs; i++)
    if (regs_[i].used && regs_[i].key == offset.terms) return uint8_t(i);
  for (unsigned i = 0; i < kNumArgs; i++) {
    if (regs_[i].used) continue;
    for (const auto& t : offset.terms) {
      auto frame = std::find_if(loops_.begin(), loops_.end(), [&](const Loop& l) { return l.id == t.first; });
      if (frame == loops_.end()) throw std::logic_error("index of a loop that is not open");
      frame->regs.push_back({t.second, i});
    }
    regs_[i].used = true;
    regs_[i].key = offset.terms;
    return uint8_t(i);
  }
  throw std::logic_error("out of argument registers");
}

// OPS
unsigned Builder::emit(const OpLine& line, const std::string& note) {
  ops.push_back(line);
  notes.push_back(note);
  return unsigned(ops.size() - 1);
}

void Builder::dma(bool store, uint8_t entry, Idx offset, uint32_t mem_pitch, uint32_t row_bytes, uint16_t rows,
                  uint32_t spad_line, uint16_t spad_pitch, const std::string& note) {
  bool aligned = offset.base >= 0 && offset.base % 16 == 0 && mem_pitch % 16 == 0;
  for (const auto& t : offset.terms) aligned = aligned && t.second % 16 == 0;
  if (!aligned) throw std::logic_error(note + ": memory offset or pitch not 16-byte aligned");
  DmaOp op;
  op.hdr.subop = store ? DMA_STORE : DMA_LOAD;
  op.mflags = DMA_MF_ENTRY;
  op.entry = entry;
  if (!offset.fixed()) {
    op.mflags |= DMA_MF_ARG;
    op.arg = arg_for(offset);
  }
  op.mem_offset = uint64_t(offset.base);
  op.mem_pitch = mem_pitch;
  op.row_bytes = row_bytes;
  op.rows = rows;
  op.spad_pitch = spad_pitch;
  op.spad_line = spad_line;
  emit(encode(op), note);
}

void Builder::gemm(uint8_t mode, const Buf& a, const Buf& b, const Buf& c, bool grad, const std::string& note,
                   int scale_mul, int scale_exp) {
  const unsigned m = c.rows, n = c.cols;
  unsigned k = 0;
  bool ok = false;
  switch (mode) {
    case GEMM_AB:
      k = a.cols;
      ok = a.rows == m && b.rows == k && b.cols == n;
      break;
    case GEMM_ATB:
      k = a.rows;
      ok = a.cols == m && b.rows == k && b.cols == n;
      break;
    default:
      k = a.cols;
      ok = a.rows == m && b.rows == n && b.cols == k;
      break;
  }
  if (!ok) throw std::logic_error(note + ": operand shapes do not match");
  if (c.mul != 1 || a.fmt == FMT_INT32 || b.fmt == FMT_INT32) throw std::logic_error(note + ": bad formats");

  int64_t m0 = int64_t(a.mul) * b.mul * scale_mul;
  int shift = a.exp + b.exp + scale_exp - c.exp;
  if (shift < 0) {
    m0 <<= -shift;
    shift = 0;
  }
  while (m0 % 2 == 0 && shift > 0 && m0 > 1) {
    m0 /= 2;
    shift--;
  }
  if (m0 > 32767 || shift > 63) throw std::logic_error(note + ": requantization out of range");

  GemmOp op;
  op.hdr.subop = mode;
  op.hdr.flags = grad ? FLAG_GRAD : 0;
  op.m = uint16_t(m);
  op.n = uint16_t(n);
  op.k = uint16_t(k);
  op.m0 = int16_t(m0);
  op.out_fmt = c.fmt;
  op.out_shift = uint8_t(shift);
  op.a = Ref{a.line, uint16_t(a.lpitch), a.fmt, 0};
  op.b = Ref{b.line, uint16_t(b.lpitch), b.fmt, 0};
  op.c = Ref{c.line, uint16_t(c.lpitch), c.fmt, 0};
  emit(encode(op), note);
}

void Builder::vec(const VecOp& op, const std::string& note) { emit(encode(op), note); }

void Builder::opt(const OptOp& op, const std::string& note) { emit(encode(op), note); }

void Builder::table_load(uint32_t line, unsigned id) {
  VecOp op;
  op.hdr.subop = VEC_TLOAD;
  op.rows = 1;
  op.cols = 1;
  op.r[0].line = line;
  op.c0 = int32_t(id);
  emit(encode(op), "table load " + std::to_string(id));
}

void Builder::commit() { emit(encode(OpHeader{OPC_COMMIT}), "commit"); }

// WAIT MASKS
namespace {

struct Range {
  uint64_t lo, hi;
};

void add_rows(std::vector<Range>& v, uint64_t first, uint64_t rows, uint64_t pitch, uint64_t len) {
  if (rows == 1 || pitch <= len) {
    v.push_back({first, first + (rows - 1) * pitch + len});
    return;
  }
  for (uint64_t r = 0; r < rows; r++) v.push_back({first + r * pitch, first + r * pitch + len});
}

void normalize(std::vector<Range>& v) {
  std::sort(v.begin(), v.end(), [](const Range& a, const Range& b) { return a.lo < b.lo; });
  std::vector<Range> out;
  for (const Range& r : v) {
    if (!out.empty() && out.back().hi >= r.lo)
      out.back().hi = std::max(out.back().hi, r.hi);
    else
      out.push_back(r);
  }
  v = out;
}

bool overlap(const std::vector<Range>& a, const std::vector<Range>& b) {
  size_t i = 0, j = 0;
  while (i < a.size() && j < b.size()) {
    if (a[i].hi <= b[j].lo)
      i++;
    else if (b[j].hi <= a[i].lo)
      j++;
    else
      return true;
  }
  return false;
}

// Scratchpad lines and memory bytes one op reads and writes, from its op line
// as the specification defines the footprint of each op.
struct Foot {
  unsigned unit = 0;
  std::vector<Range> sr, sw, mr, mw;
};

uint64_t row_lines_of(uint64_t cols, unsigned fmt) { return (cols * fmt_size(uint8_t(fmt)) + 63) / 64; }

void ref_rows(std::vector<Range>& v, const Ref& r, uint64_t rows, uint64_t lines) {
  add_rows(v, r.line, rows, r.pitch, lines);
}

Foot footprint(const uint8_t* line, const std::array<uint32_t, kNumArgs>& args) {
  Foot f;
  switch (line[0]) {
    case OPC_DMA: {
      DmaOp op = decode_dma(line);
      const bool store = op.hdr.subop == DMA_STORE;
      f.unit = store ? UNIT_STORE : UNIT_LOAD;
      uint64_t offset = op.mem_offset;
      if (op.mflags & DMA_MF_ARG) offset += uint64_t(int64_t(int32_t(args[op.arg])));
      const uint64_t key = (uint64_t(op.entry) << 40) + offset;
      add_rows(store ? f.mw : f.mr, key, op.rows, op.mem_pitch, op.row_bytes);
      add_rows(store ? f.sr : f.sw, op.spad_line, op.rows, op.spad_pitch, (op.row_bytes + 63) / 64);
      break;
    }
    case OPC_GEMM: {
      GemmOp op = decode_gemm(line);
      f.unit = UNIT_GEMM;
      const uint64_t M = op.m, N = op.n, K = op.k;
      const bool at = op.hdr.subop == GEMM_ATB, bt = op.hdr.subop == GEMM_ABT;
      ref_rows(f.sr, op.a, at ? K : M, row_lines_of(at ? M : K, op.a.fmt));
      ref_rows(f.sr, op.b, bt ? N : K, row_lines_of(bt ? K : N, op.b.fmt));
      ref_rows(f.sw, op.c, M, row_lines_of(N, op.c.fmt));
      break;
    }
    case OPC_VEC: {
      VecOp op = decode_vec(line);
      f.unit = UNIT_VEC;
      const uint64_t rows = op.rows;
      auto full = [&](std::vector<Range>& v, unsigned i, bool one_row = false) {
        ref_rows(v, op.r[i], one_row ? 1 : rows, row_lines_of(op.cols, op.r[i].fmt));
      };
      auto per_line = [&](std::vector<Range>& v, unsigned i) { ref_rows(v, op.r[i], rows, 1); };
      const bool b1 = op.hdr.flags & FLAG_BCAST1;
      switch (op.hdr.subop) {
        case VEC_ADD:
        case VEC_SUB:
        case VEC_MUL:
        case VEC_SMAX_BWD:
        case VEC_MSE:
          full(f.sr, 0);
          full(f.sr, 1, b1);
          full(f.sw, 3);
          break;
        case VEC_SCALE:
        case VEC_CONVERT:
        case VEC_SMAX_FWD:
          full(f.sr, 0);
          full(f.sw, 3);
          break;
        case VEC_LN_FWD:
          full(f.sr, 0);
          full(f.sr, 1, true);
          full(f.sr, 2, true);
          full(f.sw, 3);
          full(f.sw, 4);
          per_line(f.sw, 5);
          break;
        case VEC_LN_BWD:
          full(f.sr, 0);
          full(f.sr, 1, true);
          full(f.sr, 2);
          per_line(f.sr, 4);
          full(f.sw, 3);
          break;
        case VEC_GELU:
          full(f.sr, 0);
          full(f.sw, 3);
          full(f.sw, 4);
          break;
        default:  // table load, header and at most 16 entry lines
          f.sr.push_back({op.r[0].line, uint64_t(op.r[0].line) + 17});
          break;
      }
      break;
    }
    case OPC_OPT: {
      OptOp op = decode_opt(line);
      f.unit = UNIT_OPT;
      const uint64_t l32 = (uint64_t(op.count) * 4 + 63) / 64, l16 = (uint64_t(op.count) * 2 + 63) / 64;
      auto flat = [&](std::vector<Range>& v, unsigned i, uint64_t lines) {
        v.push_back({op.r[i].line, op.r[i].line + lines});
      };
      flat(f.sr, 0, l32);
      flat(f.sr, 1, l32);
      if (op.hdr.subop == OPT_ACC) {
        flat(f.sw, 1, l32);
      } else {
        flat(f.sr, 2, l32);
        flat(f.sw, 3, l32);
        flat(f.sw, 4, l32);
        flat(f.sw, 5, l16);
      }
      break;
    }
    default:
      break;
  }
  for (auto* v : {&f.sr, &f.sw, &f.mr, &f.mw}) normalize(*v);
  return f;
}

bool conflict(const Foot& x, const Foot& y) {
  return overlap(x.sw, y.sr) || overlap(x.sw, y.sw) || overlap(x.sr, y.sw) || overlap(x.mw, y.mr) ||
         overlap(x.mw, y.mw) || overlap(x.mr, y.mw);
}

uint64_t ceil_div(uint64_t a, uint64_t b) { return (a + b - 1) / b; }

bool is_engine(unsigned unit) { return unit == UNIT_LOAD || unit == UNIT_STORE; }

// COST MODEL
// Each DMA engine has its own AXI channel of one 16-byte beat a cycle. An op
// pays its check and resolution, then the read latency (load) or the
// scratchpad read (store) before its first beat, and a store answers at the
// B response of its last burst. Those fixed costs add up to 80 cycles for a
// load and 120 for a store. A GEMM streams ARRAY rows per K-step and output tile. The
// vector unit makes one pass over a row per input read, VECTOR_LANES
// elements a cycle. The optimizer takes a line group a cycle for each tensor
// it reads.
constexpr uint64_t kDmaSetup = 16;       // check and version-table resolution
constexpr uint64_t kLoadLead = 64;       // AR to the first R beat
constexpr uint64_t kStoreLead = 8;       // scratchpad read ahead of the first W beat
constexpr uint64_t kStoreTail = 96;      // last W beat to its B response
constexpr uint64_t kBurstsAhead = 256;   // beats of 16 bursts in flight

struct Cost {
  uint64_t cycles = 0, mac = 0, beats = 0;
};

Cost op_cost(const uint8_t* line, unsigned array, unsigned lanes) {
  Cost c;
  switch (line[0]) {
    case OPC_DMA: {
      DmaOp op = decode_dma(line);
      c.beats = uint64_t(op.rows) * ceil_div(op.row_bytes, 16);
      break;
    }
    case OPC_GEMM: {
      GemmOp op = decode_gemm(line);
      const uint64_t tiles = ceil_div(op.m, array) * ceil_div(op.n, array);
      const uint64_t steps = ceil_div(op.k, array);
      c.mac = tiles * steps * array;
      c.cycles = c.mac + 3 * array + 40;
      if (op.out_fmt == FMT_INT32 && steps < 4) c.cycles += tiles * array;
      break;
    }
    case OPC_VEC: {
      VecOp op = decode_vec(line);
      unsigned passes = 1;
      switch (op.hdr.subop) {
        case VEC_SMAX_FWD:
        case VEC_LN_FWD:
        case VEC_LN_BWD:
          passes = 3;
          break;
        case VEC_SMAX_BWD:
          passes = 2;
          break;
        default:
          break;
      }
      c.cycles = op.hdr.subop == VEC_TLOAD ? 40 : uint64_t(op.rows) * (passes * ceil_div(op.cols, lanes) + 8) + 20;
      break;
    }
    case OPC_OPT: {
      OptOp op = decode_opt(line);
      c.cycles = ceil_div(uint64_t(op.count) * 4, kLineBytes) * (op.hdr.subop == OPT_ACC ? 2 : 3) + 20;
      break;
    }
    default:
      break;
  }
  return c;
}

// ISSUE MODEL
// The sequencer as the specification describes it: ops issue in program
// order into a unit slot, once every unit in the wait mask has completed all
// it was given. GEMM, vector and optimizer hold one op. A DMA engine holds
// two and takes the second when the first has issued its last burst, so its
// beats follow with no gap. An op is known complete once a later op waited
// on its unit, and so is everything that op waited for.
struct Issue {
  static constexpr size_t kNone = ~size_t{0};
  struct Dyn {
    Foot foot;
    std::array<size_t, kNumUnits> known{};
    uint64_t issue = 0, take = 0, data_end = 0, done = 0;
    uint64_t cycles = 0, beats = 0;
    size_t issue_by = kNone;    // op whose answer set the issue, none for the op ahead
    bool channel_bound = false;  // first beat waited for the engine's previous op
    size_t engine_prev = kNone;
  };
  std::vector<Dyn> dyn;
  std::array<std::vector<size_t>, kNumUnits> by_unit;
  std::array<size_t, kNumUnits> known{};
  std::array<uint64_t, kNumUnits> held_until{};  // end of the unit's busy time so far
  Estimate est;

  // Op whose answer frees a place in the unit's slot.
  size_t slot_op(unsigned unit) const {
    const size_t depth = is_engine(unit) ? 2 : 1;
    const auto& ops = by_unit[unit];
    return ops.size() < depth ? kNone : ops[ops.size() - depth];
  }

  // A DMA engine runs its own ops in op order, so it needs no bit of its own.
  uint8_t mask_for(const Foot& f, uint8_t mask) const {
    for (unsigned v = 0; v < kNumUnits; v++) {
      if (mask & (1u << v) || (v == f.unit && is_engine(v))) continue;
      for (size_t i = known[v]; i < by_unit[v].size(); i++) {
        if (conflict(f, dyn[by_unit[v][i]].foot)) {
          mask |= uint8_t(1u << v);
          break;
        }
      }
    }
    return mask;
  }

  uint64_t issue_at(const Foot& f, uint8_t mask, size_t* by = nullptr) const {
    uint64_t t = dyn.empty() ? 0 : dyn.back().issue + 1;
    size_t bound = kNone;
    auto after = [&](size_t op) {
      if (op != kNone && dyn[op].done > t) {
        t = dyn[op].done;
        bound = op;
      }
    };
    after(slot_op(f.unit));
    for (unsigned v = 0; v < kNumUnits; v++)
      if (mask & (1u << v) && !by_unit[v].empty()) after(by_unit[v].back());
    if (by) *by = bound;
    return t;
  }

  // First beat of a DMA op on its engine's channel. The engine takes the op
  // once its previous op has issued its last burst, 16 bursts ahead of that
  // op's last beat.
  uint64_t first_beat_at(unsigned unit, uint64_t issue, uint64_t* take = nullptr, bool* queued = nullptr) const {
    const uint64_t lead = kDmaSetup + (unit == UNIT_LOAD ? kLoadLead : kStoreLead);
    uint64_t taken = issue, beat = issue + lead;
    bool behind = false;
    if (!by_unit[unit].empty()) {
      const Dyn& prev = dyn[by_unit[unit].back()];
      taken = std::max(issue, std::max(prev.data_end - std::min(prev.beats, kBurstsAhead), prev.take));
      beat = taken + lead;
      behind = prev.data_end >= beat;
      beat = std::max(beat, prev.data_end);
    }
    if (take) *take = taken;
    if (queued) *queued = behind;
    return beat;
  }

  // When the op would start its work: its first beat for a DMA op, its
  // issue otherwise.
  uint64_t start_at(const Foot& f, uint8_t mask) const {
    const uint64_t t = issue_at(f, mask);
    return is_engine(f.unit) ? first_beat_at(f.unit, t) : t;
  }

  void add(Foot f, uint8_t mask, const Cost& cost) {
    std::array<size_t, kNumUnits> next = known;
    for (unsigned v = 0; v < kNumUnits; v++) {
      if (!(mask & (1u << v)) || by_unit[v].empty()) continue;
      next[v] = std::max(next[v], by_unit[v].size());
      const Dyn& prior = dyn[by_unit[v].back()];
      for (unsigned w = 0; w < kNumUnits; w++) next[w] = std::max(next[w], prior.known[w]);
    }
    known = next;

    Dyn x;
    const unsigned u = f.unit;
    x.issue = issue_at(f, mask, &x.issue_by);
    x.take = x.issue;
    x.cycles = cost.cycles;
    x.beats = cost.beats;
    if (is_engine(u)) {
      const bool load = u == UNIT_LOAD;
      const uint64_t first_beat = first_beat_at(u, x.issue, &x.take, &x.channel_bound);
      if (!by_unit[u].empty()) x.engine_prev = by_unit[u].back();
      x.data_end = first_beat + x.beats;
      x.done = x.data_end + (load ? 0 : kStoreTail);
      (load ? est.load_bytes : est.store_bytes) += 16 * x.beats;
      (load ? est.load_ops : est.store_ops)++;
    } else {
      x.done = x.issue + x.cycles;
    }
    if (x.done > std::max(x.take, held_until[u])) est.busy[u] += x.done - std::max(x.take, held_until[u]);
    held_until[u] = std::max(held_until[u], x.done);
    est.cycles = std::max(est.cycles, x.done);
    est.mac += cost.mac;

    x.foot = std::move(f);
    x.known = known;
    by_unit[u].push_back(dyn.size());
    dyn.push_back(std::move(x));
  }

  // Walks back from the last answer along whatever set each time, and
  // charges every stretch to the unit that was working or to in-order issue.
  void critical_path() {
    est.path.fill(0);
    if (dyn.empty()) return;
    size_t j = 0;
    for (size_t i = 0; i < dyn.size(); i++)
      if (dyn[i].done >= dyn[j].done) j = i;
    enum { kDone, kLastBeat, kIssued } at = kDone;
    while (true) {
      const Dyn& x = dyn[j];
      const unsigned u = x.foot.unit;
      if (at == kDone) {
        est.path[u] += x.done - (is_engine(u) ? x.data_end : x.issue);
        at = is_engine(u) ? kLastBeat : kIssued;
      } else if (at == kLastBeat) {
        if (x.channel_bound) {
          est.path[u] += x.data_end - dyn[x.engine_prev].data_end;
          j = x.engine_prev;
        } else {
          est.path[u] += x.data_end - x.issue;
          at = kIssued;
        }
      } else if (x.issue_by != kNone) {
        j = x.issue_by;
        at = kDone;
      } else if (j == 0) {
        est.path[kNumUnits] += x.issue;
        break;
      } else {
        est.path[kNumUnits] += x.issue - dyn[j - 1].issue;
        j--;
      }
    }
  }
};

}  // namespace

// Walks the program as the sequencer runs it, loops and argument registers
// included. An op gets the bit of every unit that ran an earlier op touching
// its lines or bytes (read after write, write after read or write), unless
// that op is already known complete: an op with a unit's bit issues only
// after every earlier op of that unit completed, and so after everything
// those ops waited for. GEMM, vector and optimizer ops also get the bit of
// their own unit, which costs nothing because such a unit holds one op. A
// DMA engine holds two and runs them in op order, so its own bit would only
// keep the second op out.
unsigned Builder::finalize() {
  Issue model;
  std::array<uint32_t, kNumArgs> args{};
  std::array<bool, 2> busy{};
  std::array<uint32_t, 2> value{};
  size_t pc = 0;
  unsigned executed = 0;
  while (pc < ops.size()) {
    uint8_t* line = ops[pc].data();
    executed++;
    if (executed > 50000000) throw std::logic_error("program does not end");
    if (line[0] == OPC_END || line[0] == OPC_COMMIT) break;
    if (line[0] == OPC_LOOP) {
      LoopOp op = decode_loop(line);
      for (unsigned i = 0; i < kNumArgs; i++) args[i] += uint32_t(op.step[i]);
      const unsigned c = op.hdr.subop & 1;
      if (!busy[c]) {
        value[c] = op.count - 1u;
        busy[c] = true;
      }
      if (value[c] == 0) {
        busy[c] = false;
        pc++;
      } else {
        value[c]--;
        pc = op.target;
      }
      continue;
    }
    Foot f = footprint(line, args);
    line[1] = model.mask_for(f, line[1]);
    model.add(std::move(f), line[1], op_cost(line, array_, lanes_));
    pc++;
  }
  model.critical_path();
  estimate_ = model.est;
  return executed;
}

// LIST SCHEDULING
// Within each stretch of ops that run once, the next op is the one that can
// start first on the issue model, among the ops whose predecessors are all
// placed and that lie within a window past the oldest unplaced op. Ties keep
// program order. A DMA op counts from its first beat, not from its entry
// into the engine: a load placed as soon as the engine has room would make
// every later op that waits on the load engine wait for it too.
void Builder::reorder() {
  constexpr size_t kReorderWindow = 48;  // ops past the oldest unplaced one
  std::vector<bool> in_loop(ops.size(), false);
  for (size_t j = 0; j < ops.size(); j++) {
    if (ops[j][0] != OPC_LOOP) continue;
    const size_t target = decode_loop(ops[j].data()).target;
    for (size_t i = target; i <= j && i < ops.size(); i++) in_loop[i] = true;
  }
  auto movable = [&](size_t i) {
    const uint8_t code = ops[i][0];
    return !in_loop[i] && (code == OPC_DMA || code == OPC_GEMM || code == OPC_VEC || code == OPC_OPT);
  };

  const std::array<uint32_t, kNumArgs> zero{};
  size_t start = 0;
  while (start < ops.size()) {
    if (!movable(start)) {
      start++;
      continue;
    }
    size_t end = start;
    while (end < ops.size() && movable(end)) end++;
    const size_t n = end - start;

    std::vector<Foot> feet(n);
    std::vector<Cost> costs(n);
    for (size_t i = 0; i < n; i++) {
      feet[i] = footprint(ops[start + i].data(), zero);
      costs[i] = op_cost(ops[start + i].data(), array_, lanes_);
    }
    // Predecessors, as counts still unplaced: every earlier op touching the
    // same lines or bytes, and for the vector unit and the optimizer the
    // previous op of the unit, because table loads, the loss and the norm
    // are state that footprints do not show.
    std::vector<unsigned> waiting(n, 0);
    std::vector<std::vector<size_t>> followers(n);
    std::array<size_t, kNumUnits> prev_of_unit;
    prev_of_unit.fill(n);
    for (size_t i = 0; i < n; i++) {
      const unsigned u = feet[i].unit;
      const bool ordered = u == UNIT_VEC || u == UNIT_OPT;
      for (size_t j = 0; j < i; j++) {
        const bool chained = ordered && j == prev_of_unit[u];
        if (!chained && !conflict(feet[i], feet[j])) continue;
        waiting[i]++;
        followers[j].push_back(i);
      }
      prev_of_unit[u] = i;
    }

    Issue model;
    std::vector<size_t> order;
    std::vector<bool> placed(n, false);
    order.reserve(n);
    size_t oldest = 0;
    while (order.size() < n) {
      while (placed[oldest]) oldest++;
      size_t pick = n;
      uint64_t best = 0;
      uint8_t best_mask = 0;
      for (size_t i = oldest; i < n && i < oldest + kReorderWindow; i++) {
        if (placed[i] || waiting[i] != 0) continue;
        const uint8_t mask = model.mask_for(feet[i], 0);
        const uint64_t t = model.start_at(feet[i], mask);
        if (pick == n || t < best) {
          pick = i;
          best = t;
          best_mask = mask;
        }
      }
      if (pick == n) throw std::logic_error("reorder found no op to place");

      // A DMA op placed now holds back every later op that waits on its
      // engine until its answer. Place first the earliest such op instead
      // when that costs the DMA op less than it would cost the other.
      const unsigned engine = feet[pick].unit;
      if (is_engine(engine)) {
        const uint64_t answer = model.first_beat_at(engine, model.issue_at(feet[pick], best_mask)) +
                                costs[pick].beats + (engine == UNIT_STORE ? kStoreTail : 0);
        size_t other = n;
        uint64_t other_start = 0;
        uint8_t other_mask = 0;
        for (size_t i = oldest; i < n && i < oldest + kReorderWindow; i++) {
          if (placed[i] || waiting[i] != 0 || feet[i].unit == engine) continue;
          const uint8_t mask = model.mask_for(feet[i], 0);
          if (!(mask & (1u << engine))) continue;
          const uint64_t t = model.start_at(feet[i], mask);
          if (other == n || t < other_start) {
            other = i;
            other_start = t;
            other_mask = mask;
          }
        }
        if (other != n && answer > other_start && answer - other_start > other_start + 1 - best) {
          pick = other;
          best = other_start;
          best_mask = other_mask;
        }
      }

      placed[pick] = true;
      for (size_t f : followers[pick]) waiting[f]--;
      model.add(feet[pick], best_mask, costs[pick]);
      order.push_back(pick);
    }

    std::vector<OpLine> moved(n);
    std::vector<std::string> moved_notes(n);
    for (size_t k = 0; k < n; k++) {
      moved[k] = ops[start + order[k]];
      moved_notes[k] = notes[start + order[k]];
    }
    std::copy(moved.begin(), moved.end(), ops.begin() + long(start));
    std::copy(moved_notes.begin(), moved_notes.end(), notes.begin() + long(start));
    start = end;
  }
}

}  // namespace step

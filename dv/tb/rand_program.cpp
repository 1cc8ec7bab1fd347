#include "rand_program.h"

#include <algorithm>
#include <cstring>
#include <stdexcept>

namespace tb {

namespace {

const char* const kKindNames[kKindCount] = {
    "dma_load_entry", "dma_load_abs", "dma_load_arg", "dma_load_versioned", "dma_read_back", "dma_store",
    "dma_store_versioned", "gemm_ab", "gemm_atb", "gemm_abt", "vec_add", "vec_sub", "vec_mul", "vec_scale",
    "vec_convert", "vec_softmax_fwd", "vec_softmax_bwd", "vec_ln_fwd", "vec_ln_bwd", "vec_gelu", "vec_mse",
    "vec_table_load", "opt_accumulate", "opt_update", "loop", "commit", "end"};

// Memory keys of versioned regions, apart from every bus address.
constexpr uint64_t kKeyCommitted = uint64_t{1} << 48;
constexpr uint64_t kKeyShadow = uint64_t{2} << 48;

bool overlap(const LineSpan& a, const LineSpan& b) { return a.lo < b.hi && b.lo < a.hi; }
bool overlap(const MemSpan& a, const MemSpan& b) { return a.lo < b.hi && b.lo < a.hi; }

template <typename Span>
bool any_overlap(const std::vector<Span>& a, const std::vector<Span>& b) {
  for (const auto& x : a)
    for (const auto& y : b)
      if (overlap(x, y)) return true;
  return false;
}

uint64_t round16(uint64_t bytes) { return (bytes + 15) & ~uint64_t{15}; }

void put_elem(std::vector<uint8_t>& bytes, size_t at, unsigned fmt, int64_t value) {
  for (unsigned b = 0; b < fmt_bytes(fmt); ++b) bytes[at + b] = static_cast<uint8_t>(static_cast<uint64_t>(value) >> (8 * b));
}

}  // namespace

const char* rand_kind_name(unsigned kind) { return kind < kKindCount ? kKindNames[kind] : "unknown"; }

uint64_t rand_versioned_base(unsigned entry, unsigned version) {
  return kRandVersioned + 0x20000ull * (entry - kRandEntryMaster) + uint64_t{kRandVersionedSize} * version;
}

uint64_t rand_image_addr(unsigned cls, unsigned slice) {
  return kRandImages + 0x10000ull * cls + 0x2000ull * (slice % kRandSlices);
}

RandTableSet rand_table_images(Harness& h) {
  RandTableSet set;
  uint64_t addr = kRandTables;
  for (unsigned image = 0; image < set.addr.size(); ++image) {
    const unsigned id = image < SNR_NUM_TABLES ? image : (image == 4 ? SNR_TABLE_EXP : SNR_TABLE_GELU);
    std::vector<uint8_t> bytes = table_image(id);
    if (image >= SNR_NUM_TABLES) {
      // Offset every knot value of the variant by a small amount.
      const unsigned stride = id == SNR_TABLE_GELU ? 16 : 8;
      for (size_t at = SNR_LINE_BYTES; at + 4 <= bytes.size(); at += stride) {
        int32_t v;
        std::memcpy(&v, &bytes[at], 4);
        v += 97;
        std::memcpy(&bytes[at], &v, 4);
      }
    }
    h.mem_load(addr, bytes);
    set.addr[image] = addr;
    set.lines[image] = static_cast<unsigned>(bytes.size() / SNR_LINE_BYTES);
    set.id[image] = id;
    set.total_lines += set.lines[image];
    addr += bytes.size();
  }
  return set;
}

// RANDOM HELPERS

RandProgramGen::RandProgramGen(std::mt19937_64& rng, const BuildParams& build) : rng_(rng), build_(build) {
  std::mt19937_64 copy = rng;
  aux_.seed(copy() ^ 0x1AB1ACE);
}

unsigned RandProgramGen::pick(unsigned lo, unsigned hi) { return lo + static_cast<unsigned>(rng_() % (hi - lo + 1)); }

bool RandProgramGen::chance(unsigned pct) { return rng_() % 100 < pct; }

// Edge sizes come often: one, around the array and lane counts, and past them.
unsigned RandProgramGen::dim(unsigned limit) {
  const unsigned a = build_.array;
  const unsigned edges[] = {1, 1, 2, a - 1, a, a + 1, 2 * a + 1, build_.vec_lanes + 1};
  unsigned d = chance(50) ? edges[pick(0, 7)] : pick(1, limit);
  return std::max(1u, std::min(d, limit));
}

int64_t RandProgramGen::value(unsigned fmt, unsigned flavor) {
  const int64_t max = fmt == SNR_FMT_INT8 ? 127 : fmt == SNR_FMT_INT16 ? 32767 : 2147483647;
  if (flavor == 1) return chance(50) ? max : -max - 1;
  const int64_t span = fmt == SNR_FMT_INT8 ? 127 : fmt == SNR_FMT_INT16 ? 3000 : (1 << 20);
  return static_cast<int64_t>(rng_() % static_cast<uint64_t>(2 * span + 1)) - span;
}

uint8_t RandProgramGen::frac_for(unsigned fmt) {
  if (fmt == SNR_FMT_INT8) return static_cast<uint8_t>(pick(0, 7));
  if (fmt == SNR_FMT_INT16) return static_cast<uint8_t>(pick(4, 15));
  return static_cast<uint8_t>(chance(70) ? 16 : pick(8, 24));
}

// SCRATCHPAD

LineSpan RandProgramGen::span_of(const snr_ref_t& r, unsigned rows, unsigned lines_per_row) {
  return {r.line, r.line + (rows - 1) * r.pitch + lines_per_row};
}

LineSpan RandProgramGen::span_of(const Tensor& t) {
  return span_of(t.ref, t.rows, std::max(row_lines(t.cols, t.ref.fmt), (t.flat_bytes + 63) / 64));
}

// An output either lands on top of an older tensor, which makes a hazard
// that the wait masks must carry, or at the bump pointer.
uint32_t RandProgramGen::alloc(uint32_t lines, const std::vector<LineSpan>& avoid) {
  const uint32_t limit = config_.win_limit;
  auto free_at = [&](uint32_t at) {
    if (at < data_lo_ || at + lines > limit) return false;
    for (const auto& span : avoid)
      if (overlap(span, LineSpan{at, at + lines})) return false;
    return true;
  };
  if (!pool_.empty() && chance(30)) {
    const Tensor& t = pool_[pick(0, static_cast<unsigned>(pool_.size() - 1))];
    if (t.live && free_at(t.ref.line)) return t.ref.line;
  }
  for (unsigned tries = 0; tries < 64; ++tries) {
    if (bump_ + lines > limit) bump_ = data_lo_;
    if (free_at(bump_)) {
      const uint32_t at = bump_;
      bump_ += lines;
      return at;
    }
    bump_ += 1 + static_cast<uint32_t>(rng_() % 16);
  }
  return UINT32_MAX;
}

// Pool indices stay valid within one op; dead tensors go between ops.
void RandProgramGen::retire(const LineSpan& span) {
  for (auto& t : pool_)
    if (overlap(span_of(t), span)) t.live = false;
}

void RandProgramGen::compact() {
  pool_.erase(std::remove_if(pool_.begin(), pool_.end(), [](const Tensor& t) { return !t.live; }), pool_.end());
}

int RandProgramGen::add_tensor(const snr_ref_t& r, unsigned rows, unsigned cols, uint32_t flat_bytes, bool lines_defined,
                               bool produced) {
  Tensor t{r, rows, cols, flat_bytes, true, lines_defined, false, produced};
  retire(span_of(t));
  pool_.push_back(t);
  return static_cast<int>(pool_.size() - 1);
}

int RandProgramGen::find(unsigned rows, unsigned cols, int fmt, bool gemm_operand, uint32_t flat_bytes,
                         const std::vector<int>& exclude) {
  std::vector<int> fits;
  for (int i = 0; i < static_cast<int>(pool_.size()); ++i) {
    const Tensor& t = pool_[i];
    if (!t.live || std::find(exclude.begin(), exclude.end(), i) != exclude.end()) continue;
    if (t.rows < rows || t.cols < cols || t.flat_bytes < flat_bytes) continue;
    if (fmt >= 0 && t.ref.fmt != fmt) continue;
    if (gemm_operand && t.ref.fmt == SNR_FMT_INT32) continue;
    fits.push_back(i);
  }
  if (fits.empty()) return -1;
  return fits[pick(0, static_cast<unsigned>(fits.size() - 1))];
}

// A pool tensor that fits, or a fresh load.
int RandProgramGen::operand(unsigned rows, unsigned cols, bool gemm_operand, const std::vector<int>& exclude) {
  int index = chance(60) ? find(rows, cols, -1, gemm_operand, 0, exclude) : -1;
  if (index >= 0) return index;
  const unsigned fmt = gemm_operand ? pick(0, 1) : pick(0, 2);
  std::vector<LineSpan> avoid;
  for (int e : exclude)
    if (e >= 0) avoid.push_back(span_of(pool_[e]));
  return load_new(rows, cols, fmt, avoid);
}

// OP LINES

unsigned RandProgramGen::emit(const Line& line, unsigned unit, unsigned kind, Footprint fp) {
  const unsigned index = job_.program.raw(line);
  job_.kinds.push_back(kind);
  if (unit != kUnitNone) trace_.push_back({index, unit, std::move(fp)});
  return index;
}

unsigned RandProgramGen::emit_dma(const DmaArgs& args, unsigned kind, Footprint fp) {
  Program scratch;
  scratch.dma(0, args);
  const unsigned index = emit(scratch.op(0), args.store ? kUnitStore : kUnitLoad, kind, std::move(fp));
  if (args.store) job_.store_ops.push_back(index);
  return index;
}

// An input larger than the slice would run into the next job's slice, whose
// images are written while this job may still be reading.
uint64_t RandProgramGen::input_bytes(const std::vector<uint8_t>& bytes, uint64_t align) {
  if (bytes.size() > kRandSliceBytes) throw std::runtime_error("random input larger than a job's slice");
  uint64_t at = round16(in_next_) + 16 * pick(0, 3);
  // Now and then a footprint crosses a 4 KB boundary on purpose.
  if (chance(20)) at = ((at + 4095) & ~uint64_t{4095}) - 16 * pick(1, 8);
  at = (at + align - 1) / align * align;
  if (at + bytes.size() > kRandSliceBytes) at = 0;
  in_next_ = at + bytes.size();
  job_.inputs.push_back({job_.in_lo + at, bytes});
  return at;
}

// DMA

int RandProgramGen::load_new(unsigned rows, unsigned cols, unsigned fmt, const std::vector<LineSpan>& avoid) {
  const unsigned size = fmt_bytes(fmt);
  const uint32_t row_bytes = cols * size;
  const unsigned lines = row_lines(cols, fmt);
  const unsigned pitch = lines + (chance(15) ? pick(1, 2) : 0);
  const uint32_t mem_pitch = static_cast<uint32_t>(round16(row_bytes) + 16 * (chance(30) ? pick(1, 3) : 0));
  if (uint64_t{rows - 1} * mem_pitch + row_bytes > kRandSliceBytes) return -1;
  const uint32_t total = (rows - 1) * pitch + lines;
  const uint32_t line = alloc(total, avoid);
  if (line == UINT32_MAX) return -1;

  // Values: plain, full scale, or rows of one value for zero-variance rows.
  const unsigned flavor = chance(70) ? 0 : chance(50) ? 1 : 2;
  std::vector<uint8_t> bytes(size_t{rows - 1} * mem_pitch + row_bytes);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng_());
  for (unsigned r = 0; r < rows; ++r) {
    const int64_t constant = value(fmt, 0);
    for (unsigned c = 0; c < cols; ++c) {
      const int64_t v = flavor == 2 ? constant : value(fmt, flavor == 1 && chance(50) ? 1 : 0);
      put_elem(bytes, size_t{r} * mem_pitch + c * size, fmt, v);
    }
  }
  const uint64_t at = input_bytes(bytes, 16);

  DmaArgs args;
  unsigned kind = kKindLoadEntry;
  const unsigned mode = pick(0, 2);
  if (mode == 0) {
    args.entry = kRandEntryIn;
    args.mem_offset = job_.in_lo - kRandInput + at;
  } else if (mode == 1) {
    args.through_entry = false;
    args.mem_offset = job_.in_lo + at;
    kind = kKindLoadAbs;
  } else {
    args.entry = kRandEntryIn;
    args.add_arg = true;
    args.arg = 1;
    args.mem_offset = at;
    kind = kKindLoadArg;
  }
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = static_cast<uint16_t>(rows);
  args.spad_pitch = static_cast<uint16_t>(pitch);
  args.spad_line = line;
  const snr_ref_t r = ref(line, static_cast<uint16_t>(pitch), static_cast<uint8_t>(fmt), frac_for(fmt));

  Footprint fp;
  fp.writes.push_back(span_of(r, rows, lines));
  fp.mem_reads.push_back({job_.in_lo + at, job_.in_lo + at + bytes.size()});
  const unsigned op = emit_dma(args, kind, fp);
  if (!in_loop_) job_.input_loads.push_back({op, job_.in_lo + at});
  const uint32_t flat = pitch == lines ? rows * lines * SNR_LINE_BYTES : lines * SNR_LINE_BYTES;
  return add_tensor(r, rows, cols, flat, true, false);
}

int RandProgramGen::load_versioned(unsigned flat_count, unsigned entry, const std::vector<LineSpan>& avoid) {
  if (entry == 0) entry = pick(kRandEntryMaster, kRandEntryWork);
  const unsigned fmt = entry == kRandEntryWork ? SNR_FMT_INT16 : SNR_FMT_INT32;
  const unsigned rows = flat_count ? 1 : dim(8), cols = flat_count ? flat_count : dim(40);
  const uint32_t row_bytes = cols * fmt_bytes(fmt);
  const unsigned lines = row_lines(cols, fmt);
  const uint32_t mem_pitch = static_cast<uint32_t>(round16(row_bytes));
  const uint64_t bytes = uint64_t{rows - 1} * mem_pitch + row_bytes;
  const uint64_t offset = 16 * (rng_() % ((kRandVersionedSize - bytes) / 16));
  const uint32_t line = alloc(rows * lines, avoid);
  if (line == UINT32_MAX) return -1;

  DmaArgs args;
  args.entry = static_cast<uint8_t>(entry);
  args.mem_offset = offset;
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = static_cast<uint16_t>(rows);
  args.spad_pitch = static_cast<uint16_t>(lines);
  args.spad_line = line;
  const snr_ref_t r = ref(line, static_cast<uint16_t>(lines), static_cast<uint8_t>(fmt), frac_for(fmt));
  Footprint fp;
  fp.writes.push_back(span_of(r, rows, lines));
  const uint64_t key = kKeyCommitted + (uint64_t{entry} << 20);
  fp.mem_reads.push_back({key + offset, key + offset + bytes});
  emit_dma(args, kKindLoadVersioned, fp);
  return add_tensor(r, rows, cols, rows * lines * SNR_LINE_BYTES, true, false);
}

void RandProgramGen::store(unsigned index, bool whole) {
  const Tensor t = pool_[index];
  const unsigned size = fmt_bytes(t.ref.fmt);
  const unsigned rows = whole ? t.rows : pick(1, t.rows);
  const unsigned cols = whole ? t.cols : pick(1, t.cols);
  const unsigned lines = row_lines(cols, t.ref.fmt);
  // Whole lines of a tensor written as lines carry its zero padding too.
  const uint32_t row_bytes = whole && t.lines_defined ? row_lines(t.cols, t.ref.fmt) * SNR_LINE_BYTES : cols * size;
  const uint32_t mem_pitch = static_cast<uint32_t>(round16(row_bytes) + 16 * (chance(20) ? pick(1, 2) : 0));
  const uint64_t bytes = uint64_t{rows - 1} * mem_pitch + row_bytes;
  uint64_t at = round16(out_next_) + 16 * pick(0, 2);
  if (at + bytes > kRandSliceBytes) return;
  out_next_ = at + bytes;

  DmaArgs args;
  args.store = true;
  args.entry = kRandEntryOut;
  if (chance(60)) {
    args.add_arg = true;
    args.arg = 0;
    args.mem_offset = at;
  } else {
    args.mem_offset = job_.out_lo - kRandOutput + at;
  }
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = static_cast<uint16_t>(rows);
  args.spad_pitch = t.ref.pitch;
  args.spad_line = t.ref.line;

  Footprint fp;
  fp.reads.push_back(span_of(t.ref, rows, std::max(lines, (row_bytes + 63) / 64)));
  fp.mem_writes.push_back({job_.out_lo + at, job_.out_lo + at + bytes});
  const unsigned op = emit_dma(args, kKindStore, fp);
  job_.output_stores.push_back({op, job_.out_lo + at});
  last_store_ = {op, job_.out_lo + at + bytes};
  if (whole) pool_[index].stored = true;
  stored_shapes_.push_back({at, mem_pitch, row_bytes, static_cast<uint16_t>(rows), t.ref.fmt, row_bytes / size});
}

void RandProgramGen::store_versioned(unsigned index, unsigned entry) {
  const Tensor t = pool_[index];
  const uint32_t row_bytes = std::min<uint32_t>(t.flat_bytes, t.cols * fmt_bytes(t.ref.fmt));
  const unsigned rows = t.ref.pitch == 0 ? 1 : t.rows;
  const uint32_t mem_pitch = static_cast<uint32_t>(round16(row_bytes));
  const uint64_t bytes = uint64_t{rows - 1} * mem_pitch + row_bytes;
  const uint64_t offset = 16 * (rng_() % ((kRandVersionedSize - bytes) / 16));

  DmaArgs args;
  args.store = true;
  args.entry = static_cast<uint8_t>(entry);
  args.mem_offset = offset;
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = static_cast<uint16_t>(rows);
  args.spad_pitch = t.ref.pitch;
  args.spad_line = t.ref.line;
  Footprint fp;
  fp.reads.push_back(span_of(t.ref, rows, (row_bytes + 63) / 64));
  const uint64_t key = kKeyShadow + (uint64_t{entry} << 20);
  fp.mem_writes.push_back({key + offset, key + offset + bytes});
  emit_dma(args, kKindStoreVersioned, fp);
}

// Loads back what an earlier store of this job wrote, so the store engine's
// wait bit must order it behind that store's write responses.
int RandProgramGen::read_back() {
  if (stored_shapes_.empty()) return -1;
  const StoredShape s = stored_shapes_[pick(0, static_cast<unsigned>(stored_shapes_.size() - 1))];
  if (s.cols == 0) return -1;
  const unsigned lines = (s.row_bytes + 63) / 64;
  const uint32_t line = alloc(s.rows * lines, {});
  if (line == UINT32_MAX) return -1;
  DmaArgs args;
  args.entry = kRandEntryOut;
  args.add_arg = true;
  args.arg = 0;
  args.mem_offset = s.offset;
  args.mem_pitch = s.pitch;
  args.row_bytes = s.row_bytes;
  args.rows = s.rows;
  args.spad_pitch = static_cast<uint16_t>(lines);
  args.spad_line = line;
  const snr_ref_t r = ref(line, static_cast<uint16_t>(lines), static_cast<uint8_t>(s.fmt), frac_for(s.fmt));
  Footprint fp;
  fp.writes.push_back(span_of(r, s.rows, lines));
  fp.mem_reads.push_back({job_.out_lo + s.offset, job_.out_lo + s.offset + (uint64_t{s.rows} - 1) * s.pitch + s.row_bytes});
  emit_dma(args, kKindReadBack, fp);
  return add_tensor(r, s.rows, s.cols, s.rows * lines * SNR_LINE_BYTES, true, false);
}

// GEMM

void RandProgramGen::gemm() {
  const unsigned a = build_.array;
  const unsigned limit = 2 * a + 3;
  GemmArgs g;
  g.mode = static_cast<uint8_t>(pick(0, 2));
  g.m = static_cast<uint16_t>(dim(limit * config_.scale));
  g.n = static_cast<uint16_t>(dim(limit * config_.scale));
  // A long inner dimension now and then keeps a tile in flight for a while.
  g.k = static_cast<uint16_t>(chance(15) ? pick(4 * a, 24 * a) : dim(limit));
  const unsigned a_rows = g.mode == SNR_GEMM_ATB ? g.k : g.m, a_cols = g.mode == SNR_GEMM_ATB ? g.m : g.k;
  const unsigned b_rows = g.mode == SNR_GEMM_ABT ? g.n : g.k, b_cols = g.mode == SNR_GEMM_ABT ? g.k : g.n;
  const int ia = operand(a_rows, a_cols, true, {});
  if (ia < 0) return;
  const int ib = operand(b_rows, b_cols, true, {ia});
  if (ib < 0) return;
  const Tensor ta = pool_[ia], tb = pool_[ib];
  g.a = ta.ref;
  g.b = tb.ref;
  g.a.frac = ta.ref.fmt == SNR_FMT_INT8 ? static_cast<uint8_t>(pick(0, 8)) : 0;
  g.b.frac = tb.ref.fmt == SNR_FMT_INT8 ? static_cast<uint8_t>(pick(0, 8)) : 0;
  g.out_fmt = static_cast<uint8_t>(pick(0, 2));
  const int16_t m0_edges[] = {1, -1, 32767, -32768};
  g.m0 = chance(20) ? m0_edges[pick(0, 3)] : static_cast<int16_t>(rng_());
  // Shifts near the product width keep most outputs in range; small ones saturate.
  g.out_shift = static_cast<uint8_t>(chance(20) ? pick(0, 63) : pick(14, 30));

  const unsigned out_lines = row_lines(g.n, g.out_fmt);
  const unsigned pitch = out_lines + (chance(15) ? 1 : 0);
  const std::vector<LineSpan> avoid = {span_of(ta.ref, a_rows, row_lines(a_cols, ta.ref.fmt)),
                                       span_of(tb.ref, b_rows, row_lines(b_cols, tb.ref.fmt))};
  const uint32_t line = alloc((g.m - 1) * pitch + out_lines, avoid);
  if (line == UINT32_MAX) return;
  g.c = ref(line, static_cast<uint16_t>(pitch), g.out_fmt, 0);

  Footprint fp;
  fp.reads = avoid;
  fp.writes.push_back(span_of(g.c, g.m, out_lines));
  const uint8_t flags = config_.cls == SNR_CLASS_TRAIN && chance(5) ? SNR_OPF_GRAD : 0;
  Program scratch;
  scratch.gemm(0, g, flags);
  emit(scratch.op(0), kUnitGemm, kKindGemmAb + g.mode, fp);
  snr_ref_t out = g.c;
  out.frac = frac_for(g.out_fmt);
  add_tensor(out, g.m, g.n, g.n * fmt_bytes(g.out_fmt), false, true);
}

// VECTOR

void RandProgramGen::vec() {
  const bool train = config_.cls == SNR_CLASS_TRAIN;
  unsigned fn = pick(0, 10);
  if (fn == SNR_VEC_MSE && !train) fn = SNR_VEC_GELU;
  VecArgs v;
  v.fn = static_cast<uint8_t>(fn);
  v.rows = static_cast<uint16_t>(dim(12 * config_.scale));
  v.cols = static_cast<uint16_t>(chance(20) ? pick(64, 200) : dim(48));
  uint8_t flags = train && chance(5) ? SNR_OPF_GRAD : 0;

  std::vector<int> inputs;
  std::vector<LineSpan> reads;
  auto input = [&](unsigned slot, unsigned rows) {
    const int index = operand(rows, v.cols, false, inputs);
    if (index < 0) return false;
    inputs.push_back(index);
    v.r[slot] = pool_[index].ref;
    v.r[slot].frac = frac_for(v.r[slot].fmt);
    reads.push_back(span_of(v.r[slot], rows, row_lines(v.cols, v.r[slot].fmt)));
    return true;
  };

  bool ok = input(0, v.rows);
  switch (fn) {
    case SNR_VEC_ADD:
    case SNR_VEC_SUB:
    case SNR_VEC_MUL:
    case SNR_VEC_MSE:
      if (chance(25)) flags |= SNR_OPF_BCAST1;
      ok = ok && input(1, flags & SNR_OPF_BCAST1 ? 1 : v.rows);
      if (fn == SNR_VEC_MSE) v.c0 = static_cast<int32_t>(q16((static_cast<double>(pick(1, 64))) / 256.0));
      break;
    case SNR_VEC_SCALE:
      v.c0 = static_cast<int32_t>(rng_() % (8u << 16)) - (4 << 16);
      break;
    case SNR_VEC_SMAX_FWD:
    case SNR_VEC_SMAX_BWD:
      if (chance(60)) {
        flags |= SNR_OPF_CAUSAL;
        v.c1 = static_cast<int32_t>(pick(0, 5)) - 2;  // offset 0 leaves the first row one element
      }
      if (fn == SNR_VEC_SMAX_BWD) ok = ok && input(1, v.rows);
      break;
    case SNR_VEC_LN_FWD:
      ok = ok && input(1, 1) && input(2, 1);
      v.c0 = static_cast<int32_t>(pick(1, 4096));
      v.c1 = static_cast<int32_t>(static_cast<uint32_t>((2147483648.0 / v.cols) + 0.5));
      break;
    case SNR_VEC_LN_BWD: {
      ok = ok && input(1, 1) && input(2, v.rows);
      const int rstd = ok ? operand(v.rows, 1, false, inputs) : -1;
      ok = ok && rstd >= 0;
      if (ok) {
        inputs.push_back(rstd);
        v.r[4] = pool_[rstd].ref;
        v.r[4].frac = frac_for(v.r[4].fmt);
        reads.push_back(span_of(v.r[4], v.rows, 1));
      }
      v.c1 = static_cast<int32_t>(static_cast<uint32_t>((2147483648.0 / v.cols) + 0.5));
      break;
    }
    default:
      break;
  }
  if (!ok) return;

  // outputs, none on an input or on each other
  std::vector<LineSpan> avoid = reads;
  std::vector<std::pair<unsigned, unsigned>> outs;  // slot, columns
  auto output = [&](unsigned slot, unsigned cols, unsigned fmt, uint8_t frac) {
    const unsigned lines = row_lines(cols, fmt);
    const unsigned pitch = lines + (chance(10) ? 1 : 0);
    const uint32_t line = alloc((v.rows - 1) * pitch + lines, avoid);
    if (line == UINT32_MAX) return false;
    v.r[slot] = ref(line, static_cast<uint16_t>(pitch), static_cast<uint8_t>(fmt), frac);
    avoid.push_back(span_of(v.r[slot], v.rows, lines));
    outs.push_back({slot, cols});
    return true;
  };
  // An in-place output takes the ref of row input r0, whose rows share no line.
  const snr_ref_t first = v.r[0];
  const bool in_place = config_.in_place_pct && aux_() % 100 < config_.in_place_pct &&
                        first.pitch >= row_lines(v.cols, first.fmt);
  const unsigned out_fmt = in_place ? first.fmt : pick(0, 2);
  if (in_place) {
    v.r[3] = ref(first.line, first.pitch, first.fmt, frac_for(first.fmt));
    outs.push_back({3, v.cols});
    ++job_.in_place_ops;
  } else {
    ok = output(3, v.cols, out_fmt, frac_for(out_fmt));
  }
  if (fn == SNR_VEC_LN_FWD) ok = ok && output(4, v.cols, SNR_FMT_INT32, 16) && output(5, 1, SNR_FMT_INT32, 16);
  if (fn == SNR_VEC_GELU) ok = ok && output(4, v.cols, SNR_FMT_INT32, 16);
  if (!ok) return;

  Footprint fp;
  fp.reads = reads;
  for (const auto& o : outs) fp.writes.push_back(span_of(v.r[o.first], v.rows, row_lines(o.second, v.r[o.first].fmt)));
  Program scratch;
  scratch.vec(0, v, flags);
  emit(scratch.op(0), kUnitVec, kKindVecFirst + fn, fp);
  for (const auto& o : outs) {
    const snr_ref_t r = v.r[o.first];
    const unsigned lines = row_lines(o.second, r.fmt);
    add_tensor(r, v.rows, o.second, r.pitch == lines ? v.rows * lines * SNR_LINE_BYTES : lines * SNR_LINE_BYTES, true, true);
  }
}

void RandProgramGen::table_load(unsigned image) {
  VecArgs v;
  v.fn = SNR_VEC_TLOAD;
  v.rows = 1;
  v.cols = 1;
  v.r[0] = ref(image_line_[image], 1, SNR_FMT_INT32);
  v.c0 = static_cast<int32_t>(config_.tables->id[image]);
  Footprint fp;
  fp.reads.push_back({image_line_[image], image_line_[image] + config_.tables->lines[image]});
  Program scratch;
  scratch.vec(0, v);
  emit(scratch.op(0), kUnitVec, kKindVecFirst + SNR_VEC_TLOAD, fp);
}

// OPTIMIZER

void RandProgramGen::opt() {
  const unsigned counts[] = {1, 31, 32, 33, 64, 65};
  unsigned count = chance(50) ? counts[pick(0, 5)] : pick(1, 96);
  if (chance(20)) count = pick(200, 640);  // long enough to be preempted
  const uint32_t bytes = count * 4;
  const unsigned lines = (bytes + 63) / 64;
  auto flat = [&](const std::vector<int>& exclude, unsigned versioned) {
    int index = versioned ? -1 : find(1, 1, SNR_FMT_INT32, false, bytes, exclude);
    if (index >= 0) return index;
    std::vector<LineSpan> avoid;
    for (int e : exclude) avoid.push_back(span_of(pool_[e]));
    if (versioned) {
      index = load_versioned(count, versioned, avoid);
      if (index >= 0) return index;
    }
    return load_new(1, count, SNR_FMT_INT32, avoid);
  };
  OptArgs o;
  o.count = count;
  uint8_t flags = 0;
  Footprint fp;
  const int g = flat({}, 0);
  if (g < 0) return;
  o.r[0] = pool_[g].ref;
  o.r[0].frac = static_cast<uint8_t>(pick(14, 20));
  fp.reads.push_back({o.r[0].line, o.r[0].line + lines});

  if (!chance(50)) {
    o.fn = SNR_OPT_ACC;
    const int acc = chance(40) ? -1 : find(1, 1, SNR_FMT_INT32, false, bytes, {g});
    uint32_t line;
    if (acc >= 0) {
      line = pool_[acc].ref.line;
      fp.reads.push_back({line, line + lines});
    } else {
      flags |= SNR_OPF_FIRST;
      line = alloc(lines, fp.reads);
      if (line == UINT32_MAX) return;
    }
    o.r[1] = ref(line, 1, SNR_FMT_INT32, 16);
    fp.writes.push_back({line, line + lines});
    Program scratch;
    scratch.opt(0, o, flags);
    emit(scratch.op(0), kUnitOpt, kKindOptAcc, fp);
    add_tensor(o.r[1], 1, count, bytes, false, true);
    return;
  }

  o.fn = SNR_OPT_UPDATE;
  const int w = flat({g}, chance(60) ? kRandEntryMaster : 0);
  if (w < 0) return;
  const int m = flat({g, w}, chance(60) ? kRandEntryMomentum : 0);
  if (m < 0) return;
  o.r[1] = ref(pool_[w].ref.line, 1, SNR_FMT_INT32, 16);
  o.r[2] = ref(pool_[m].ref.line, 1, SNR_FMT_INT32, 16);
  fp.reads.push_back({o.r[1].line, o.r[1].line + lines});
  fp.reads.push_back({o.r[2].line, o.r[2].line + lines});
  std::vector<LineSpan> avoid = fp.reads;
  const uint32_t w_line = chance(50) ? o.r[1].line : alloc(lines, avoid);
  if (w_line == UINT32_MAX) return;
  avoid.push_back({w_line, w_line + lines});
  const uint32_t m_line = chance(50) ? o.r[2].line : alloc(lines, avoid);
  if (m_line == UINT32_MAX) return;
  avoid.push_back({m_line, m_line + lines});
  const unsigned work_lines = (count * 2 + 63) / 64;
  const uint32_t c_line = alloc(work_lines, avoid);
  if (c_line == UINT32_MAX) return;
  o.r[3] = ref(w_line, 1, SNR_FMT_INT32, 16);
  o.r[4] = ref(m_line, 1, SNR_FMT_INT32, 16);
  o.r[5] = ref(c_line, 1, SNR_FMT_INT16, static_cast<uint8_t>(chance(10) ? pick(11, 16) : pick(2, 10)));
  fp.writes.push_back({w_line, w_line + lines});
  fp.writes.push_back({m_line, m_line + lines});
  fp.writes.push_back({c_line, c_line + work_lines});
  Program scratch;
  scratch.opt(0, o, flags);
  emit(scratch.op(0), kUnitOpt, kKindOptUpdate, fp);
  add_tensor(o.r[3], 1, count, bytes, false, true);
  add_tensor(o.r[4], 1, count, bytes, false, true);
  add_tensor(o.r[5], 1, count, count * 2, false, true);

  // shadow write-back of the three forms
  if (chance(70)) {
    for (unsigned k = 0; k < pool_.size(); ++k) {
      const Tensor& t = pool_[k];
      if (t.live && t.ref.line == w_line && t.flat_bytes == bytes) store_versioned(k, kRandEntryMaster);
    }
    for (unsigned k = 0; k < pool_.size(); ++k) {
      const Tensor& t = pool_[k];
      if (t.live && t.ref.line == m_line && t.flat_bytes == bytes) store_versioned(k, kRandEntryMomentum);
    }
    for (unsigned k = 0; k < pool_.size(); ++k) {
      const Tensor& t = pool_[k];
      if (t.live && t.ref.line == c_line) store_versioned(k, kRandEntryWork);
    }
  }
}

// LOOP
// A body of load, vector op and store runs up to three times; argument
// registers 2 and 3 step the input and output addresses.
void RandProgramGen::loop() {
  if (looped_) return;
  looped_ = true;
  const unsigned count = pick(1, 3);
  const unsigned rows = dim(6), cols = dim(40);
  const unsigned fmt = pick(0, 2);
  const unsigned size = fmt_bytes(fmt);
  const uint32_t row_bytes = cols * size;
  const unsigned lines = row_lines(cols, fmt);
  const uint32_t mem_pitch = static_cast<uint32_t>(round16(row_bytes));
  const uint64_t in_stride = round16(uint64_t{rows} * mem_pitch);
  const uint32_t in_line = alloc(rows * lines, {});
  if (in_line == UINT32_MAX) return;
  const unsigned out_fmt = pick(0, 2);
  const unsigned out_lines = row_lines(cols, out_fmt);
  const uint32_t out_line = alloc(rows * out_lines, {{in_line, in_line + rows * lines}});
  if (out_line == UINT32_MAX) return;
  const uint64_t out_stride = uint64_t{rows} * out_lines * SNR_LINE_BYTES;
  const uint64_t out_at = round16(out_next_);
  if (out_at + count * out_stride > kRandSliceBytes) return;
  out_next_ = out_at + count * out_stride;

  if (count * in_stride > kRandSliceBytes) return;
  std::vector<uint8_t> bytes(count * in_stride);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng_());
  for (size_t at = 0; at + size <= bytes.size(); at += size) put_elem(bytes, at, fmt, value(fmt, chance(10) ? 1 : 0));
  in_loop_ = true;
  const uint64_t in_at = input_bytes(bytes, 16);
  in_loop_ = false;
  job_.args[2] = static_cast<uint32_t>(job_.in_lo - kRandInput + in_at);
  job_.args[3] = static_cast<uint32_t>(job_.out_lo - kRandOutput + out_at);

  const unsigned fns[] = {SNR_VEC_SCALE, SNR_VEC_CONVERT, SNR_VEC_GELU, SNR_VEC_SMAX_FWD};
  VecArgs v;
  v.fn = static_cast<uint8_t>(fns[pick(0, 3)]);
  v.rows = static_cast<uint16_t>(rows);
  v.cols = static_cast<uint16_t>(cols);
  v.r[0] = ref(in_line, static_cast<uint16_t>(lines), static_cast<uint8_t>(fmt), frac_for(fmt));
  v.r[3] = ref(out_line, static_cast<uint16_t>(out_lines), static_cast<uint8_t>(out_fmt), frac_for(out_fmt));
  v.c0 = q16(0.75);
  uint32_t deriv_line = UINT32_MAX;
  const unsigned deriv_lines = row_lines(cols, SNR_FMT_INT32);
  if (v.fn == SNR_VEC_GELU) {
    deriv_line = alloc(rows * deriv_lines, {{in_line, in_line + rows * lines}, {out_line, out_line + rows * out_lines}});
    if (deriv_line == UINT32_MAX) return;
    v.r[4] = ref(deriv_line, static_cast<uint16_t>(deriv_lines), SNR_FMT_INT32, 16);
  }

  DmaArgs load;
  load.entry = kRandEntryIn;
  load.add_arg = true;
  load.arg = 2;
  load.mem_pitch = mem_pitch;
  load.row_bytes = row_bytes;
  load.rows = static_cast<uint16_t>(rows);
  load.spad_pitch = static_cast<uint16_t>(lines);
  load.spad_line = in_line;
  DmaArgs put;
  put.store = true;
  put.entry = kRandEntryOut;
  put.add_arg = true;
  put.arg = 3;
  put.mem_pitch = static_cast<uint32_t>(out_lines * SNR_LINE_BYTES);
  put.row_bytes = put.mem_pitch;
  put.rows = static_cast<uint16_t>(rows);
  put.spad_pitch = static_cast<uint16_t>(out_lines);
  put.spad_line = out_line;

  Program scratch;
  scratch.dma(0, load);
  scratch.vec(0, v);
  scratch.dma(0, put);
  const unsigned target = job_.program.size();
  const unsigned first_trace = static_cast<unsigned>(trace_.size());
  Footprint fl, fv, fs;
  fl.writes.push_back({in_line, in_line + rows * lines});
  fv.reads.push_back({in_line, in_line + rows * lines});
  fv.writes.push_back({out_line, out_line + rows * out_lines});
  if (deriv_line != UINT32_MAX) fv.writes.push_back({deriv_line, deriv_line + rows * deriv_lines});
  fs.reads.push_back({out_line, out_line + rows * out_lines});
  emit(scratch.op(0), kUnitLoad, kKindLoadArg, fl);
  emit(scratch.op(1), kUnitVec, kKindVecFirst + v.fn, fv);
  const unsigned store_op = emit(scratch.op(2), kUnitStore, kKindStore, fs);
  job_.store_ops.push_back(store_op);

  // Later iterations go into the trace as copies with their own addresses.
  for (unsigned it = 0; it < count; ++it) {
    TraceOp* ops[3];
    if (it > 0) {
      for (unsigned k = 0; k < 3; ++k) {
        const TraceOp copy = trace_[first_trace + k];
        trace_.push_back(copy);
      }
    }
    for (unsigned k = 0; k < 3; ++k) ops[k] = &trace_[trace_.size() - 3 + k];
    ops[0]->fp.mem_reads = {{job_.in_lo + in_at + it * in_stride, job_.in_lo + in_at + (it + 1) * in_stride}};
    ops[2]->fp.mem_writes = {{job_.out_lo + out_at + it * out_stride, job_.out_lo + out_at + (it + 1) * out_stride}};
  }

  std::array<int32_t, 8> step{};
  step[2] = static_cast<int32_t>(in_stride);
  step[3] = static_cast<int32_t>(out_stride);
  Program loop_op;
  loop_op.loop(pick(0, 1), static_cast<uint16_t>(target), static_cast<uint16_t>(count), step);
  emit(loop_op.op(0), kUnitNone, kKindLoop, {});

  add_tensor(v.r[0], rows, cols, rows * lines * SNR_LINE_BYTES, true, false);
  const int out = add_tensor(v.r[3], rows, cols, rows * out_lines * SNR_LINE_BYTES, true, true);
  pool_[out].stored = true;
  if (deriv_line != UINT32_MAX) add_tensor(v.r[4], rows, cols, rows * deriv_lines * SNR_LINE_BYTES, true, true);
}

// WAIT MASKS
// Each dynamic op gets the bit of every other unit that holds an earlier op
// whose footprint meets its own, in the scratchpad or in memory, unless a
// wait in between already ordered that op. Ops of one unit take effect in
// op order, also on a DMA engine that holds two. A static op's mask is the
// union over its dynamic copies, plus random extra bits.
void RandProgramGen::finish_masks() {
  std::vector<uint8_t> mask(job_.program.size(), 0);
  for (size_t j = 0; j < trace_.size(); ++j) {
    const TraceOp& b = trace_[j];
    uint8_t need = 0;
    bool concurrent = false;
    std::array<bool, kNumUnits> covered{};
    for (size_t i = j; i-- > 0;) {
      const TraceOp& a = trace_[i];
      if (!covered[a.unit] && a.unit != b.unit) {
        const bool conflict = any_overlap(a.fp.writes, b.fp.reads) || any_overlap(a.fp.writes, b.fp.writes) ||
                              any_overlap(a.fp.reads, b.fp.writes) || any_overlap(a.fp.mem_writes, b.fp.mem_reads) ||
                              any_overlap(a.fp.mem_writes, b.fp.mem_writes) ||
                              any_overlap(a.fp.mem_reads, b.fp.mem_writes);
        concurrent = concurrent || !conflict;
        if (conflict) {
          need |= static_cast<uint8_t>(1u << a.unit);
          covered[a.unit] = true;
        }
      }
      for (unsigned u = 0; u < kNumUnits; ++u) covered[u] = covered[u] || (mask[a.op] >> u & 1);
    }
    if (chance(10)) need |= static_cast<uint8_t>(1u << pick(0, kNumUnits - 1));
    if (chance(3)) need = kWaitAll;
    mask[b.op] |= need;
    if (concurrent && need != kWaitAll) ++job_.concurrent_pairs;
  }
  for (unsigned i = 0; i < job_.program.size(); ++i) {
    const uint8_t opcode = job_.program.op(i)[0];
    if (opcode == SNR_OPC_DMA || opcode == SNR_OPC_GEMM || opcode == SNR_OPC_VEC || opcode == SNR_OPC_OPT)
      job_.program.op(i)[1] = mask[i];
  }
}

// JOB

RandJob RandProgramGen::generate(const RandJobConfig& config) {
  config_ = config;
  job_ = RandJob{};
  pool_.clear();
  trace_.clear();
  stored_shapes_.clear();
  in_next_ = 0;
  out_next_ = 0;
  looped_ = false;
  last_store_ = {UINT32_MAX, 0};
  const unsigned slice = config.index % kRandSlices;
  const uint64_t half = config.cls == SNR_CLASS_TRAIN ? 0 : kRandScratchSize / 2;
  job_.cls = config.cls;
  job_.index = config.index;
  job_.in_lo = kRandInput + half + slice * kRandSliceBytes;
  job_.in_hi = job_.in_lo + kRandSliceBytes;
  job_.out_lo = kRandOutput + half + slice * kRandSliceBytes;
  job_.out_hi = job_.out_lo + kRandSliceBytes;
  job_.args[0] = static_cast<uint32_t>(job_.out_lo - kRandOutput);
  job_.args[1] = static_cast<uint32_t>(job_.in_lo - kRandInput);
  job_.prog_line = config.win_base;
  job_.image_addr = rand_image_addr(config.cls, slice);

  // TABLE IMAGES AND FIRST LOADS
  const RandTableSet& tables = *config.tables;
  uint32_t line = config.win_base + kRandProgLines;
  for (unsigned image = 0; image < tables.addr.size(); ++image) {
    image_line_[image] = line;
    line += tables.lines[image];
  }
  data_lo_ = line;
  bump_ = data_lo_;
  DmaArgs images;
  images.through_entry = false;
  images.mem_offset = tables.addr[0];
  images.mem_pitch = SNR_LINE_BYTES;
  images.row_bytes = SNR_LINE_BYTES;
  images.rows = static_cast<uint16_t>(tables.total_lines);
  images.spad_line = image_line_[0];
  Footprint fp;
  fp.writes.push_back({image_line_[0], data_lo_});
  emit_dma(images, kKindLoadAbs, fp);
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) table_load(id);

  // PROBES OF THE PIN AND THE FLIP
  const bool train = config.cls == SNR_CLASS_TRAIN;
  if (config.pin_probe && !train) {
    for (unsigned entry = kRandEntryMaster; entry <= kRandEntryWork; ++entry) {
      const int index = load_versioned(0, entry);
      if (index >= 0) store(static_cast<unsigned>(index), true);
    }
  }
  if (config.dirty && train) {
    const int index = load_new(dim(8), dim(40), pick(0, 2), {});
    if (index >= 0) store_versioned(static_cast<unsigned>(index), pick(kRandEntryMaster, kRandEntryWork));
  }

  // BODY
  const unsigned budget = kRandProgLines - 12;
  for (unsigned n = 0; n < config.body_ops && job_.program.size() + 6 < budget; ++n) {
    compact();
    const unsigned roll = pick(0, 99);
    if (roll < 12) {
      load_new(dim(12), dim(64), pick(0, 2), {});
    } else if (roll < 18) {
      load_versioned();
    } else if (roll < 26) {
      if (!pool_.empty()) store(pick(0, static_cast<unsigned>(pool_.size() - 1)), chance(50));
    } else if (roll < 30) {
      read_back();
    } else if (roll < 50) {
      gemm();
    } else if (roll < 72) {
      vec();
    } else if (roll < 78) {
      table_load(pick(0, 5));
    } else if (roll < 90) {
      if (train) opt();
      else vec();
    } else if (roll < 95) {
      loop();
    } else if (train && !pool_.empty()) {
      const unsigned k = pick(0, static_cast<unsigned>(pool_.size() - 1));
      store_versioned(k, pick(kRandEntryMaster, kRandEntryWork));
    }
  }

  // FINAL STORES
  compact();
  for (unsigned k = 0; k < pool_.size() && job_.program.size() + 1 < kRandProgLines; ++k) {
    if (pool_[k].live && pool_[k].produced && !pool_[k].stored) store(k, true);
  }
  // A step to be aimed at ends with a store, whose last response is held.
  if (config.dirty && last_store_.first + 1 != job_.program.size() && job_.program.size() + 2 < kRandProgLines) {
    int index = -1;
    for (unsigned k = 0; k < pool_.size(); ++k)
      if (pool_[k].live) index = static_cast<int>(k);
    if (index < 0) index = load_new(dim(8), dim(40), pick(0, 2), {});
    if (index >= 0) store(static_cast<unsigned>(index), true);
  }
  finish_masks();
  if (last_store_.first + 1 == job_.program.size()) {
    job_.tail_store_op = last_store_.first;
    job_.tail_hi = last_store_.second;
    job_.tail_lo = (last_store_.second - 1) & ~uint64_t{15};
  }
  job_.last_op = train && config.commit ? job_.program.commit() : job_.program.end();
  job_.kinds.push_back(train && config.commit ? kKindCommit : kKindEnd);
  return job_;
}

}  // namespace tb

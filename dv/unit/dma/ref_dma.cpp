#include "ref_dma.h"

#include <algorithm>

namespace dmatb {

namespace {

using u128 = unsigned __int128;

bool overlap(uint64_t a_lo, uint64_t a_hi, uint64_t b_lo, uint64_t b_hi) {
  return a_lo < b_hi && b_lo < a_hi;
}

}  // namespace

std::vector<uint64_t> SparseMem::pages() const {
  std::vector<uint64_t> list;
  for (const auto& entry : pages_) list.push_back(entry.first * kPage);
  std::sort(list.begin(), list.end());
  return list;
}

// TABLE

uint8_t RefDma::program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1,
                        uint32_t size) {
  if (kind == KIND_INVALID) {
    tt[index] = RefEntry{};
    return PROG_OK;
  }
  if (kind > KIND_VERSIONED) return PROG_BAD;
  const bool versioned = kind == KIND_VERSIONED;
  const uint64_t end0 = base0 + size;
  const uint64_t end1 = base1 + size;
  if (base0 % 64 || size == 0 || size % 64 || end0 > kAddrSpace) return PROG_BAD;
  if (versioned && (base1 % 64 || end1 > kAddrSpace)) return PROG_BAD;

  std::vector<std::pair<uint64_t, uint64_t>> mine{{base0, end0}};
  if (versioned) mine.push_back({base1, end1});
  if (versioned && overlap(base0, end0, base1, end1)) return PROG_OVERLAP;
  for (unsigned r = 0; r < 2; ++r) {
    if (ring_bytes[r] == 0) continue;
    for (const auto& m : mine) {
      if (overlap(m.first, m.second, ring_base[r], ring_base[r] + ring_bytes[r])) return PROG_OVERLAP;
    }
  }
  for (unsigned e = 0; e < kEntries; ++e) {
    if (e == index || tt[e].kind == KIND_INVALID) continue;
    const unsigned regions = tt[e].kind == KIND_VERSIONED ? 2 : 1;
    for (unsigned v = 0; v < regions; ++v) {
      for (const auto& m : mine) {
        if (overlap(m.first, m.second, tt[e].base[v], tt[e].base[v] + tt[e].size)) return PROG_OVERLAP;
      }
    }
  }
  RefEntry entry;
  entry.kind = static_cast<uint8_t>(kind);
  entry.base = {base0, base1};
  entry.size = size;
  tt[index] = entry;
  return PROG_OK;
}

void RefDma::commit() {
  for (auto& e : tt) {
    if (e.dirty) e.committed = !e.committed;
    e.dirty = false;
  }
}

void RefDma::discard() {
  for (auto& e : tt) e.dirty = false;
}

void RefDma::pin() {
  for (auto& e : tt) e.pin = e.committed;
}

void RefDma::reset_table() { tt.fill(RefEntry{}); }

uint64_t RefDma::committed_bits() const {
  uint64_t bits = 0;
  for (unsigned e = 0; e < kEntries; ++e) bits |= uint64_t{tt[e].committed} << e;
  return bits;
}

uint64_t RefDma::dirty_bits() const {
  uint64_t bits = 0;
  for (unsigned e = 0; e < kEntries; ++e) bits |= uint64_t{tt[e].dirty} << e;
  return bits;
}

bool RefDma::overlaps_versioned(uint64_t lo, uint64_t hi) const {
  for (const auto& e : tt) {
    if (e.kind != KIND_VERSIONED) continue;
    for (unsigned v = 0; v < 2; ++v) {
      if (overlap(lo, hi, e.base[v], e.base[v] + e.size)) return true;
    }
  }
  return false;
}

// OP CHECKS

Resolution RefDma::check(const DmaOp& op) {
  Resolution res;
  const uint32_t start_row = op.start >> 16;
  const uint32_t start_off = op.start & 0xFFFF;
  bool bad = op.subop > 1 || op.rows == 0 || op.row_bytes == 0 || op.row_bytes > 65535;
  bad = bad || op.offset % 16 || op.mem_pitch % 16;
  bad = bad || (op.store() && op.absolute());
  bad = bad || (!op.absolute() && op.entry >= kEntries);
  bad = bad || start_row >= op.rows || start_off >= op.row_bytes || start_off % kLineBytes;
  const u128 foot = u128{op.rows > 0 ? op.rows - 1u : 0u} * op.mem_pitch + op.row_bytes;
  bad = bad || (op.absolute() && u128{op.offset} + foot > kAddrSpace);
  if (bad) {
    res.err = ERR_BAD_OP;
    return res;
  }

  const uint64_t first = op.spad_line;
  const uint64_t end = first + uint64_t{op.rows - 1u} * op.spad_pitch + op.lines_per_row();
  if (first < op.win_base || end > op.win_limit) {
    res.err = ERR_WINDOW;
    return res;
  }

  if (op.absolute()) {
    const uint64_t lo = op.offset;
    const uint64_t hi = static_cast<uint64_t>(u128{op.offset} + foot);
    if (overlaps_versioned(lo, hi)) {
      res.err = ERR_ABS_READ;
      return res;
    }
    res.addr = op.offset;
    return res;
  }

  RefEntry& e = tt[op.entry];
  if (e.kind == KIND_INVALID) {
    res.err = ERR_ENTRY;
    return res;
  }
  const bool versioned = e.kind == KIND_VERSIONED;
  if (versioned && op.cls == INFER && op.store()) {
    res.err = ERR_VER_WRITE;
    return res;
  }
  if (u128{op.offset} + foot > e.size) {
    res.err = ERR_BOUNDS;
    return res;
  }
  unsigned region = 0;
  if (versioned) {
    if (op.cls == TRAIN) {
      region = op.store() ? !e.committed : e.committed;
      if (op.store()) e.dirty = true;
    } else {
      region = e.pin;
    }
  }
  res.addr = e.base[region] + op.offset;
  return res;
}

// DATA

void RefDma::move(const DmaOp& op, uint64_t addr, uint32_t from) {
  const uint32_t start_row = from >> 16;
  const uint32_t start_off = from & 0xFFFF;
  const uint32_t row_span = op.lines_per_row() * kLineBytes;
  for (uint32_t r = start_row; r < op.rows; ++r) {
    const uint64_t mem_row = addr + uint64_t{r} * op.mem_pitch;
    const uint64_t spad_row = (uint64_t{op.spad_line} + uint64_t{r} * op.spad_pitch) * kLineBytes;
    const uint32_t first = r == start_row ? start_off : 0;
    for (uint32_t b = first; b < op.row_bytes; ++b) {
      if (op.store()) {
        mem.set(mem_row + b, spad[spad_row + b]);
      } else {
        spad[spad_row + b] = mem.get(mem_row + b);
      }
    }
    if (!op.store()) {
      for (uint32_t b = op.row_bytes; b < row_span; ++b) spad[spad_row + b] = 0;
    }
  }
}

std::vector<Burst> RefDma::bursts(const DmaOp& op, uint64_t addr) {
  std::vector<Burst> list;
  for (uint32_t r = 0; r < op.rows; ++r) {
    const uint64_t row = addr + uint64_t{r} * op.mem_pitch;
    uint32_t off = 0;
    while (off < op.row_bytes) {
      const uint64_t a = row + off;
      const uint64_t page_room = kPage - a % kPage;
      const uint64_t cap = 256 - off % kLineBytes;
      const uint64_t len = std::min<uint64_t>({op.row_bytes - off, page_room, cap});
      list.push_back({a, static_cast<unsigned>((len + kBeatBytes - 1) / kBeatBytes)});
      off += static_cast<uint32_t>(len);
    }
  }
  return list;
}

std::vector<std::pair<uint64_t, uint64_t>> RefDma::mem_ranges(const DmaOp& op, uint64_t addr) {
  std::vector<std::pair<uint64_t, uint64_t>> list;
  for (uint32_t r = 0; r < op.rows; ++r) {
    const uint64_t row = addr + uint64_t{r} * op.mem_pitch;
    list.push_back({row, row + op.row_bytes});
  }
  return list;
}

std::vector<uint32_t> RefDma::spad_lines(const DmaOp& op) {
  std::vector<uint32_t> list;
  for (uint32_t r = 0; r < op.rows; ++r) {
    for (uint32_t l = 0; l < op.lines_per_row(); ++l) list.push_back(op.spad_line + r * op.spad_pitch + l);
  }
  return list;
}

}  // namespace dmatb

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <iterator>
#include <stdexcept>

#include "snr_model.h"

namespace snr {

namespace {

uint32_t strb_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (unsigned i = 0; i < 4; i++)
    if (strb & (1u << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint32_t mask) {
  return (old_value & ~mask) | (data & mask);
}

bool overlaps(uint64_t a, uint64_t a_len, uint64_t b, uint64_t b_len) {
  return (unsigned __int128)a < (unsigned __int128)b + b_len &&
         (unsigned __int128)b < (unsigned __int128)a + a_len;
}

unsigned log2_u32(uint32_t x) { return 31 - unsigned(__builtin_clz(x)); }

}  // namespace

// MEMORY
uint8_t Memory::read8(uint64_t addr) const {
  addr &= kAxiAddrMask;
  auto it = pages_.find(addr / kPage);
  return it == pages_.end() ? 0 : it->second[addr % kPage];
}

void Memory::write8(uint64_t addr, uint8_t value) {
  addr &= kAxiAddrMask;
  pages_[addr / kPage][addr % kPage] = value;
}

void Memory::read(uint64_t addr, void* dst, size_t len) const {
  uint8_t* out = static_cast<uint8_t*>(dst);
  while (len > 0) {
    uint64_t a = addr & kAxiAddrMask;
    size_t chunk = std::min<size_t>(len, kPage - a % kPage);
    auto it = pages_.find(a / kPage);
    if (it == pages_.end())
      std::memset(out, 0, chunk);
    else
      std::memcpy(out, &it->second[a % kPage], chunk);
    out += chunk;
    addr += chunk;
    len -= chunk;
  }
}

void Memory::write(uint64_t addr, const void* src, size_t len) {
  const uint8_t* in = static_cast<const uint8_t*>(src);
  while (len > 0) {
    uint64_t a = addr & kAxiAddrMask;
    size_t chunk = std::min<size_t>(len, kPage - a % kPage);
    std::memcpy(&pages_[a / kPage][a % kPage], in, chunk);
    in += chunk;
    addr += chunk;
    len -= chunk;
  }
}

std::vector<uint8_t> Memory::read(uint64_t addr, size_t len) const {
  std::vector<uint8_t> out(len);
  read(addr, out.data(), len);
  return out;
}

uint32_t Memory::read32(uint64_t addr) const {
  uint8_t b[4];
  read(addr, b, 4);
  return uint32_t(b[0]) | uint32_t(b[1]) << 8 | uint32_t(b[2]) << 16 | uint32_t(b[3]) << 24;
}

void Memory::write32(uint64_t addr, uint32_t value) {
  uint8_t b[4] = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
  write(addr, b, 4);
}

// BURSTS AND ERROR INJECTION
void Model::inject_error(uint64_t addr, uint64_t len, Dir dir) {
  addr &= kAxiAddrMask;
  injected_.push_back({addr, addr + len, dir});
}

bool Model::burst_error(uint64_t addr, uint64_t len, Dir dir) {
  addr &= kAxiAddrMask;
  for (auto it = injected_.begin(); it != injected_.end(); ++it) {
    if (it->dir == dir && overlaps(addr, len, it->lo, it->hi - it->lo)) {
      injected_.erase(it);
      return true;
    }
  }
  return false;
}

// Bursts run up to 16 beats, a 4 KB boundary or the end of the range. The
// data of a burst answered with an error is dropped, and the transfer stops.
bool Model::mem_read_bursts(uint64_t addr, uint64_t len, uint8_t* dst) {
  uint64_t cur = addr, end = addr + len;
  while (cur < end) {
    uint64_t beat = cur & ~uint64_t(15);
    uint64_t stop = std::min({end, beat + 256, (beat | 4095) + 1});
    uint64_t beats_end = (stop + 15) & ~uint64_t(15);
    if (burst_error(beat, beats_end - beat, Dir::kRead)) return false;
    mem.read(cur, dst + (cur - addr), size_t(stop - cur));
    cur = stop;
  }
  return true;
}

bool Model::mem_write_bursts(uint64_t addr, uint64_t len, const uint8_t* src) {
  uint64_t cur = addr, end = addr + len;
  while (cur < end) {
    uint64_t beat = cur & ~uint64_t(15);
    uint64_t stop = std::min({end, beat + 256, (beat | 4095) + 1});
    uint64_t beats_end = (stop + 15) & ~uint64_t(15);
    if (burst_error(beat, beats_end - beat, Dir::kWrite)) return false;
    if (overlaps(beat, beats_end - beat, drop_lo_, drop_hi_ - drop_lo_)) {
      dropped_ = true;
      for (uint64_t a = cur; a < stop; a++)
        if ((a & kAxiAddrMask) < drop_lo_ || (a & kAxiAddrMask) >= drop_hi_) mem.write8(a, src[a - addr]);
    } else {
      mem.write(cur, src + (cur - addr), size_t(stop - cur));
    }
    if (write_trace)
      for (uint64_t a = cur; a < stop; a++) write_trace->push_back({a & kAxiAddrMask, src[a - addr]});
    cur = stop;
  }
  return true;
}

// PROGRAM HAZARDS
std::string Hazard::message() const {
  auto describe = [&](unsigned k) {
    return "op " + std::to_string(op[k]) + " (" + unit_name(unit[k]) + ", run position " + std::to_string(seq[k]) +
           (writes[k] ? ") writes" : ") reads");
  };
  char place[48];
  std::snprintf(place, sizeof place, memory ? "memory byte 0x%llx" : "scratchpad line %llu",
                static_cast<unsigned long long>(where));
  return std::string(cls == CLS_TRAIN ? "training" : "inference") + " program hazard: " + describe(0) + " and " +
         describe(1) + " " + place + ", and no wait bit " + std::to_string(unit[0]) + " (" + unit_name(unit[0]) +
         ") orders them";
}

bool HazardCheck::overlap(const SpanMap& map, const Span& span, uint64_t* where, Owner* owner) {
  auto it = map.upper_bound(span.lo);
  if (it != map.begin()) {
    auto before = std::prev(it);
    if (before->second.hi > span.lo) {
      *where = span.lo;
      *owner = before->second.owner;
      return true;
    }
  }
  if (it != map.end() && it->first < span.hi) {
    *where = it->first;
    *owner = it->second.owner;
    return true;
  }
  return false;
}

// Segments stay disjoint. A later op of the unit takes over what it covers,
// which loses nothing because every op in one map is unordered alike.
void HazardCheck::insert(SpanMap& map, const Span& span, const Owner& owner) {
  if (span.hi <= span.lo) return;
  auto it = map.lower_bound(span.lo);

  // cut the segment that starts before the span
  if (it != map.begin()) {
    auto before = std::prev(it);
    if (before->second.hi > span.lo) {
      if (before->second.hi > span.hi) map.emplace(span.hi, before->second);
      before->second.hi = span.lo;
    }
  }

  // drop or cut the segments that start inside it
  while (it != map.end() && it->first < span.hi) {
    if (it->second.hi > span.hi) map.emplace(span.hi, Segment{it->second.hi, it->second.owner});
    it = map.erase(it);
  }

  // join the neighbours of the same op
  uint64_t lo = span.lo, hi = span.hi;
  auto next = map.lower_bound(lo);
  if (next != map.end() && next->first == hi && next->second.owner.seq == owner.seq) {
    hi = next->second.hi;
    next = map.erase(next);
  }
  if (next != map.begin()) {
    auto before = std::prev(next);
    if (before->second.hi == lo && before->second.owner.seq == owner.seq) {
      before->second.hi = hi;
      return;
    }
  }
  map.emplace_hint(next, lo, Segment{hi, owner});
}

bool HazardCheck::add(uint32_t op_index, uint64_t seq, unsigned unit, uint8_t wait_mask, const Footprint& footprint,
                      Hazard* found) {
  // the op's own wait bits order it after every open op of those units
  for (unsigned u = 0; u < kNumUnits; u++)
    if (wait_mask & (1u << u))
      for (SpanMap& map : open_[u]) map.clear();
  if (unit >= kNumUnits) return true;

  // what this op touches against what the other units' open ops touch
  struct Pair {
    const std::vector<Span>* mine;
    Access theirs;
    bool writes;
    bool memory;
  };
  const Pair pairs[] = {
      {&footprint.spad_write, kSpadWrite, true, false}, {&footprint.spad_write, kSpadRead, true, false},
      {&footprint.spad_read, kSpadWrite, false, false}, {&footprint.mem_write, kMemWrite, true, true},
      {&footprint.mem_write, kMemRead, true, true},     {&footprint.mem_read, kMemWrite, false, true},
  };
  bool clean = true;
  for (unsigned u = 0; u < kNumUnits && clean; u++) {
    if (u == unit) continue;
    for (const Pair& pair : pairs) {
      for (const Span& span : *pair.mine) {
        uint64_t where;
        Owner owner;
        if (!overlap(open_[u][pair.theirs], span, &where, &owner)) continue;
        if (found) {
          found->op = {owner.op, op_index};
          found->seq = {owner.seq, seq};
          found->unit = {uint8_t(u), uint8_t(unit)};
          found->writes = {pair.theirs == kSpadWrite || pair.theirs == kMemWrite, pair.writes};
          found->memory = pair.memory;
          found->where = where;
        }
        clean = false;
        break;
      }
      if (!clean) break;
    }
  }

  // the op stays open until a wait bit of its unit, COMMIT or END
  const Owner owner{op_index, seq};
  for (const Span& span : footprint.spad_read) insert(open_[unit][kSpadRead], span, owner);
  for (const Span& span : footprint.spad_write) insert(open_[unit][kSpadWrite], span, owner);
  for (const Span& span : footprint.mem_read) insert(open_[unit][kMemRead], span, owner);
  for (const Span& span : footprint.mem_write) insert(open_[unit][kMemWrite], span, owner);
  return clean;
}

void HazardCheck::barrier() {
  for (auto& unit_maps : open_)
    for (SpanMap& map : unit_maps) map.clear();
}

size_t HazardCheck::segments() const {
  size_t total = 0;
  for (const auto& unit_maps : open_)
    for (const SpanMap& map : unit_maps) total += map.size();
  return total;
}

// CONSTRUCTION AND RESET
Model::Model(const Build& b) : build(b), spad(b.spad_bytes, 0) { reset(); }

void Model::reset() {
  for (ClassTables& ct : tables)
    for (TableBanks& tb : ct.table) {
      tb.bank[0].valid = false;
      tb.bank[1].valid = false;
      tb.active = 0;
    }
  step = StepState{};
  shadow = Config{};
  active = Config{};
  stats.fill(0);
  stat_hi_latch_.fill(0);
  stats_frozen = false;
  infer_latency_max = 0;
  tt.fill(TtEntry{});
  pin = 0;
  ring.fill(Ring{});
  job.fill(Job{});
  injected_.clear();
  drop_lo_ = drop_hi_ = 0;
  dropped_ = false;
  doorbell_order_.clear();
  completed.clear();
  table_log.clear();
  irq_status_ = 0;
  irq_enable_ = 0;
  err_info_ = 0;
  abort_pending_ = false;
  abort_after_ops_ = 0;
  inf_win_base_ = 0;
  inf_win_limit_ = 0;
  tt_index_ = 0;
  tt_base_[0] = tt_base_[1] = 0;
  tt_size_ = 0;
  tt_status_ = TT_OK;
}

// TENSOR TABLE PROGRAMMING
uint8_t Model::tt_program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1,
                          uint32_t size) {
  index &= kTensorEntries - 1;
  if (job_active_any()) return tt_status_ = TT_BUSY;
  if (kind == TT_KIND_INVALID) {
    tt[index] = TtEntry{};
    return tt_status_ = TT_OK;
  }
  if (kind > TT_KIND_VERSIONED) return tt_status_ = TT_BAD;

  unsigned regions = kind == TT_KIND_VERSIONED ? 2 : 1;
  uint64_t base[2] = {base0, base1};
  if (size == 0 || size % kLineBytes != 0) return tt_status_ = TT_BAD;
  for (unsigned k = 0; k < regions; k++)
    if (base[k] % kLineBytes != 0) return tt_status_ = TT_BAD;

  // overlap against the entry itself, every other valid entry and both rings
  if (regions == 2 && overlaps(base[0], size, base[1], size)) return tt_status_ = TT_OVERLAP;
  for (unsigned k = 0; k < regions; k++) {
    for (unsigned other = 0; other < kTensorEntries; other++) {
      const TtEntry& e = tt[other];
      if (other == index || e.kind == TT_KIND_INVALID) continue;
      unsigned other_regions = e.kind == TT_KIND_VERSIONED ? 2 : 1;
      for (unsigned j = 0; j < other_regions; j++)
        if (overlaps(base[k], size, e.base[j], e.size)) return tt_status_ = TT_OVERLAP;
    }
    for (const Ring& rg : ring)
      if (overlaps(base[k], size, rg.base, rg.bytes())) return tt_status_ = TT_OVERLAP;
  }

  TtEntry e;
  e.kind = uint8_t(kind);
  e.base[0] = base0;
  e.base[1] = regions == 2 ? base1 : 0;
  e.size = size;
  tt[index] = e;
  return tt_status_ = TT_OK;
}

// REGISTERS
void Model::ring_write(Class cls, uint32_t field, uint32_t data, uint32_t mask) {
  Ring& rg = ring[cls];
  const bool configurable = rg.count() == 0 && !job[cls].active;
  Ring next = rg;

  switch (field) {
    case reg::RING_BASE_LO:
      next.base = (rg.base & ~uint64_t(0xFFFFFFFF)) | (merge(uint32_t(rg.base), data, mask) & ~0x3Fu);
      break;
    case reg::RING_BASE_HI:
      next.base = (rg.base & 0xFFFFFFFF) | (uint64_t(merge(uint32_t(rg.base >> 32), data, mask) & 0xFF) << 32);
      break;
    case reg::RING_SIZE: {
      uint32_t size = merge(rg.size_log2, data, mask) & 0xF;
      if (size > 12) return;
      next.size_log2 = uint8_t(size);
      break;
    }
    case reg::RING_TAIL: {
      uint32_t tail = merge(rg.tail, data, mask) & rg.ptr_mask();
      uint32_t count = (tail - rg.head) & rg.ptr_mask();
      if (count > (1u << rg.size_log2)) return;
      rg.tail = tail;

      // queued jobs are the ring count less the active one
      int64_t queued = int64_t(std::count(doorbell_order_.begin(), doorbell_order_.end(), cls));
      int64_t want = std::max<int64_t>(0, int64_t(count) - (job[cls].active ? 1 : 0));
      for (; queued < want; queued++) doorbell_order_.push_back(cls);
      for (; queued > want; queued--) {
        auto it = std::find(doorbell_order_.rbegin(), doorbell_order_.rend(), cls);
        doorbell_order_.erase(std::next(it).base());
      }
      return;
    }
    default:
      return;
  }

  if (!configurable) return;
  next.head = 0;
  next.tail = 0;
  rg = next;
}

RegResp Model::reg_read(uint32_t offset) {
  RegResp r;
  uint32_t off = offset & 0xFFC;

  if ((off >= reg::TRAIN_RING && off <= reg::TRAIN_RING + reg::RING_HEAD) ||
      (off >= reg::INFER_RING && off <= reg::INFER_RING + reg::RING_HEAD)) {
    const Ring& rg = ring[off >= reg::INFER_RING ? CLS_INFER : CLS_TRAIN];
    switch (off & 0x1F) {
      case reg::RING_BASE_LO:
        r.data = uint32_t(rg.base);
        break;
      case reg::RING_BASE_HI:
        r.data = uint32_t(rg.base >> 32) & 0xFF;
        break;
      case reg::RING_SIZE:
        r.data = rg.size_log2;
        break;
      case reg::RING_TAIL:
        r.data = rg.tail;
        break;
      default:
        r.data = rg.head;
        break;
    }
    return r;
  }

  if (off >= reg::STATS && off < reg::STATS + 8 * STAT_COUNT) {
    unsigned i = (off - reg::STATS) / 8;
    if (off % 8 == 0) {
      stat_hi_latch_[i] = uint32_t(stats[i] >> 32);
      r.data = uint32_t(stats[i]);
    } else {
      r.data = stat_hi_latch_[i];
    }
    return r;
  }

  auto bits = [&](bool train_side, bool hi) {
    uint64_t v = 0;
    for (unsigned i = 0; i < kTensorEntries; i++)
      if (train_side ? tt[i].committed : tt[i].dirty) v |= uint64_t(1) << i;
    return uint32_t(hi ? v >> 32 : v);
  };

  switch (off) {
    case reg::ID:
      r.data = kIdValue;
      break;
    case reg::BUILD:
      r.data = build.array | (build.vec_lanes << 8) | (log2_u32(build.lines()) << 16);
      break;
    case reg::VERSION:
      r.data = kVersionValue;
      break;
    case reg::TRAIN_CTX:
      r.data = ctx_word(CLS_TRAIN);
      break;
    case reg::TRAIN_LOOP:
      r.data = loop_word(CLS_TRAIN);
      break;
    case reg::INFER_CTX:
      r.data = ctx_word(CLS_INFER);
      break;
    case reg::INFER_LOOP:
      r.data = loop_word(CLS_INFER);
      break;
    case reg::INFER_LATENCY_MAX:
      r.data = uint32_t(infer_latency_max);
      break;
    case reg::STATS_FREEZE:
      r.data = stats_frozen ? 1 : 0;
      break;
    case reg::IRQ_STATUS:
      r.data = irq_status_;
      break;
    case reg::IRQ_ENABLE:
      r.data = irq_enable_;
      break;
    case reg::ABORT:
    case reg::TT_CMD:
    case reg::STATS_CLEAR:
      r.data = 0;
      break;
    case reg::STATE:
      r.data = (job[CLS_TRAIN].active ? 1u : 0) |
               (job[CLS_TRAIN].active && job[CLS_INFER].active ? 2u : 0) |
               (job[CLS_INFER].active ? 4u : 0) | (abort_pending_ ? 16u : 0);
      break;
    case reg::ERR_INFO:
      r.data = err_info_;
      break;
    case reg::CFG_LR:
      r.data = shadow.lr;
      break;
    case reg::CFG_MU:
      r.data = shadow.mu;
      break;
    case reg::CFG_GSCALE:
      r.data = shadow.gscale;
      break;
    case reg::CFG_TWIN_BASE:
      r.data = shadow.twin_base;
      break;
    case reg::CFG_TWIN_LIMIT:
      r.data = shadow.twin_limit;
      break;
    case reg::INF_WIN_BASE:
      r.data = inf_win_base_;
      break;
    case reg::INF_WIN_LIMIT:
      r.data = inf_win_limit_;
      break;
    case reg::ACT_LR:
      r.data = active.lr;
      break;
    case reg::ACT_MU:
      r.data = active.mu;
      break;
    case reg::ACT_GSCALE:
      r.data = active.gscale;
      break;
    case reg::ACT_TWIN_BASE:
      r.data = active.twin_base;
      break;
    case reg::ACT_TWIN_LIMIT:
      r.data = active.twin_limit;
      break;
    case reg::TT_INDEX:
      r.data = tt_index_;
      break;
    case reg::TT_BASE0_LO:
      r.data = uint32_t(tt_base_[0]);
      break;
    case reg::TT_BASE0_HI:
      r.data = uint32_t(tt_base_[0] >> 32);
      break;
    case reg::TT_BASE1_LO:
      r.data = uint32_t(tt_base_[1]);
      break;
    case reg::TT_BASE1_HI:
      r.data = uint32_t(tt_base_[1] >> 32);
      break;
    case reg::TT_SIZE:
      r.data = tt_size_;
      break;
    case reg::TT_STATUS:
      r.data = tt_status_;
      break;
    case reg::TT_COMMITTED_LO:
      r.data = bits(true, false);
      break;
    case reg::TT_COMMITTED_HI:
      r.data = bits(true, true);
      break;
    case reg::TT_DIRTY_LO:
      r.data = bits(false, false);
      break;
    case reg::TT_DIRTY_HI:
      r.data = bits(false, true);
      break;
    case reg::LOSS_LO:
      r.data = uint32_t(step.loss);
      break;
    case reg::LOSS_HI:
      r.data = uint32_t(step.loss >> 32);
      break;
    case reg::NORM_LO:
      r.data = uint32_t(step.norm);
      break;
    case reg::NORM_HI:
      r.data = uint32_t(step.norm >> 32);
      break;
    case reg::STEP_FLAGS:
      r.data = step.flags_word();
      break;
    case reg::TABLE_STATUS:
      r.data = tables[CLS_TRAIN].status_bits() | (tables[CLS_INFER].status_bits() << 12);
      break;
    default:
      r.slverr = true;
      break;
  }
  return r;
}

RegResp Model::reg_write(uint32_t offset, uint32_t data, uint8_t strb) {
  RegResp r;
  uint32_t off = offset & 0xFFC;
  uint32_t mask = strb_mask(strb);

  if ((off >= reg::TRAIN_RING && off <= reg::TRAIN_RING + reg::RING_HEAD) ||
      (off >= reg::INFER_RING && off <= reg::INFER_RING + reg::RING_HEAD)) {
    ring_write(off >= reg::INFER_RING ? CLS_INFER : CLS_TRAIN, off & 0x1F, data, mask);
    return r;
  }
  if (off >= reg::STATS && off < reg::STATS + 8 * STAT_COUNT) return r;

  auto merge_hi = [&](uint64_t old_value, bool hi) {
    if (hi)
      return (old_value & 0xFFFFFFFF) |
             (uint64_t(merge(uint32_t(old_value >> 32), data, mask) & 0xFF) << 32);
    return (old_value & ~uint64_t(0xFFFFFFFF)) | merge(uint32_t(old_value), data, mask);
  };

  switch (off) {
    case reg::ID:
    case reg::BUILD:
    case reg::STATE:
    case reg::ACT_LR:
    case reg::ACT_MU:
    case reg::ACT_GSCALE:
    case reg::ACT_TWIN_BASE:
    case reg::ACT_TWIN_LIMIT:
    case reg::TT_STATUS:
    case reg::TT_COMMITTED_LO:
    case reg::TT_COMMITTED_HI:
    case reg::TT_DIRTY_LO:
    case reg::TT_DIRTY_HI:
    case reg::LOSS_LO:
    case reg::LOSS_HI:
    case reg::NORM_LO:
    case reg::NORM_HI:
    case reg::STEP_FLAGS:
    case reg::TABLE_STATUS:
    case reg::VERSION:
    case reg::TRAIN_CTX:
    case reg::TRAIN_LOOP:
    case reg::INFER_CTX:
    case reg::INFER_LOOP:
    case reg::INFER_LATENCY_MAX:
      break;
    case reg::STATS_FREEZE:
      if (mask & 1) stats_frozen = (data & 1) != 0;
      break;
    case reg::IRQ_STATUS:
      irq_status_ &= ~(data & mask & 0xF);
      break;
    case reg::IRQ_ENABLE:
      irq_enable_ = merge(irq_enable_, data, mask) & 0xF;
      break;
    case reg::ABORT:
      if (data & mask & 1) request_abort(AbortTiming::kBeforeFlip);
      break;
    case reg::ERR_INFO:
      err_info_ = 0;
      break;
    case reg::CFG_LR:
      shadow.lr = merge(shadow.lr, data, mask);
      break;
    case reg::CFG_MU:
      shadow.mu = merge(shadow.mu, data, mask);
      break;
    case reg::CFG_GSCALE:
      shadow.gscale = merge(shadow.gscale, data, mask);
      break;
    case reg::CFG_TWIN_BASE:
      shadow.twin_base = merge(shadow.twin_base, data, mask);
      break;
    case reg::CFG_TWIN_LIMIT:
      shadow.twin_limit = merge(shadow.twin_limit, data, mask);
      break;
    case reg::INF_WIN_BASE:
      inf_win_base_ = merge(inf_win_base_, data, mask);
      break;
    case reg::INF_WIN_LIMIT:
      inf_win_limit_ = merge(inf_win_limit_, data, mask);
      break;
    case reg::TT_INDEX:
      tt_index_ = merge(tt_index_, data, mask) & (kTensorEntries - 1);
      break;
    case reg::TT_BASE0_LO:
      tt_base_[0] = merge_hi(tt_base_[0], false);
      break;
    case reg::TT_BASE0_HI:
      tt_base_[0] = merge_hi(tt_base_[0], true);
      break;
    case reg::TT_BASE1_LO:
      tt_base_[1] = merge_hi(tt_base_[1], false);
      break;
    case reg::TT_BASE1_HI:
      tt_base_[1] = merge_hi(tt_base_[1], true);
      break;
    case reg::TT_SIZE:
      tt_size_ = merge(tt_size_, data, mask);
      break;
    case reg::TT_CMD:
      tt_program(tt_index_, data & mask & 3, tt_base_[0], tt_base_[1], tt_size_);
      break;
    case reg::STATS_CLEAR:
      stats.fill(0);
      stat_hi_latch_.fill(0);
      infer_latency_max = 0;
      break;
    default:
      r.slverr = true;
      break;
  }
  return r;
}

// JOBS
void Model::request_abort(AbortTiming timing, uint32_t ops_before) {
  if (timing == AbortTiming::kAfterFlip || !job[CLS_TRAIN].active || abort_pending_) return;
  abort_pending_ = true;
  abort_after_ops_ = ops_before;
}

void Model::record_error(Class cls, uint8_t err, uint32_t op_index) {
  err_info_ = uint32_t(err) | (uint32_t(cls) << 8) | ((op_index & 0xFFFF) << 16);
}

void Model::discard_dirty() {
  for (TtEntry& e : tt) e.dirty = false;
}

bool Model::start_job(Class cls) {
  Job& j = job[cls];
  Ring& rg = ring[cls];
  if (j.active || rg.count() == 0) return false;

  auto token = std::find(doorbell_order_.begin(), doorbell_order_.end(), cls);
  if (token != doorbell_order_.end()) doorbell_order_.erase(token);

  // descriptor fetch
  j = Job{};
  j.active = true;
  j.desc_addr = rg.slot_addr(rg.head);
  uint8_t bytes[64];
  if (!mem_read_bursts(j.desc_addr, 64, bytes)) {
    step.rd_err[cls] = true;
    j.start_err = ERR_DESC;
    return true;
  }
  j.desc = decode_descriptor(bytes);
  j.args = j.desc.args;
  j.ctx_index = 0;

  // class start actions
  if (cls == CLS_TRAIN) {
    active = shadow;
    step.loss = 0;
    step.norm = 0;
    step.step_invalid = false;
    step.loss_sat = false;
    step.norm_sat = false;
    step.wr_err[CLS_TRAIN] = false;
    step.rd_err[CLS_TRAIN] = false;
    j.win_base = active.twin_base;
    j.win_limit = active.twin_limit;
  } else {
    if (job[CLS_TRAIN].active) count(STAT_PREEMPTIONS);
    step.wr_err[CLS_INFER] = false;
    step.rd_err[CLS_INFER] = false;
    j.win_base = inf_win_base_;
    j.win_limit = inf_win_limit_;
    pin = 0;
    for (unsigned i = 0; i < kTensorEntries; i++)
      if (tt[i].committed) pin |= uint64_t(1) << i;
  }

  // program preload, checked whole before any line is written
  if (j.desc.preload_ops != 0) {
    if (!lines_in_window(j.desc.prog_line, 1, 0, j.desc.preload_ops, j.win_base, j.win_limit)) {
      j.start_err = ERR_PRELOAD;
      j.ctx_index = kNoOpIndex;
      return true;
    }
    std::vector<uint8_t> image(size_t(j.desc.preload_ops) * kLineBytes);
    if (!mem_read_bursts(j.desc.preload_addr, image.size(), image.data())) {
      step.rd_err[cls] = true;
      j.start_err = ERR_RD_RESP;
      j.ctx_index = kNoOpIndex;
      return true;
    }
    std::memcpy(&spad[uint64_t(j.desc.prog_line) * kLineBytes], image.data(), image.size());
  }
  return true;
}

void Model::finish_job(Class cls, uint8_t outcome, uint8_t err, uint32_t op_index, uint32_t ops,
                       JobRecord* record) {
  Job& j = job[cls];

  // step outcome
  if (cls == CLS_TRAIN) {
    if (outcome != OUT_COMMITTED) discard_dirty();
    if (outcome == OUT_COMMITTED) count(STAT_COMMITS);
    if (outcome == OUT_DISCARDED || outcome == OUT_ABORTED || outcome == OUT_ERROR) count(STAT_DISCARDS);
  }
  count(cls == CLS_TRAIN ? STAT_JOBS_TRAIN : STAT_JOBS_INFER);
  if (outcome == OUT_ERROR) record_error(cls, err, op_index);

  // status word, written back before the head moves
  StatusWord sw;
  sw.outcome = outcome;
  sw.step_invalid = cls == CLS_TRAIN && step.step_invalid;
  sw.wr_err = step.wr_err[cls];
  sw.rd_err = step.rd_err[cls];
  sw.loss_sat = cls == CLS_TRAIN && step.loss_sat;
  sw.err = err;
  sw.op_index = uint16_t(outcome == OUT_ERROR ? op_index : kNoOpIndex);
  uint32_t word = sw.pack();
  uint8_t bytes[4] = {uint8_t(word), uint8_t(word >> 8), uint8_t(word >> 16), uint8_t(word >> 24)};
  bool status_failed = !mem_write_bursts(j.desc_addr + 56, 4, bytes);
  if (status_failed) {
    step.wr_err[cls] = true;
    record_error(cls, ERR_DESC, kNoOpIndex);
  }

  Ring& rg = ring[cls];
  rg.head = (rg.head + 1) & rg.ptr_mask();

  // interrupt causes
  bool flag = j.start_err != ERR_DESC && (j.desc.flags & 1);
  if (flag && cls == CLS_INFER) irq_status_ |= IRQ_INFER_DONE;
  if (flag && cls == CLS_TRAIN && outcome == OUT_COMMITTED) irq_status_ |= IRQ_TRAIN_COMMITTED;
  if (flag && cls == CLS_TRAIN &&
      (outcome == OUT_DONE || outcome == OUT_DISCARDED || outcome == OUT_ABORTED))
    irq_status_ |= IRQ_TRAIN_UNCOMMITTED;
  if (outcome == OUT_ERROR || status_failed) irq_status_ |= IRQ_ERROR;

  JobRecord rec{cls, j.desc_addr, word, ops};
  completed.push_back(rec);
  if (record) *record = rec;
  if (cls == CLS_TRAIN) abort_pending_ = false;
  j.active = false;
}

bool Model::run_job(Class cls, JobRecord* record) {
  Job& j = job[cls];
  if (!j.active) return false;
  if (j.start_err != ERR_NONE) {
    finish_job(cls, OUT_ERROR, j.start_err, kNoOpIndex, 0, record);
    return true;
  }

  // A job that ends with its class error flag set ends in error.
  auto end_outcome = [&](uint8_t normal, uint32_t pc, uint32_t ops) {
    if (step.rd_err[cls])
      finish_job(cls, OUT_ERROR, ERR_RD_RESP, pc, ops, record);
    else if (step.wr_err[cls])
      finish_job(cls, OUT_ERROR, ERR_WR_RESP, pc, ops, record);
    else
      finish_job(cls, normal, ERR_NONE, pc, ops, record);
  };

  // Unit ops run whole in program order, which gives the block's result only
  // when the wait masks order every pair of ops that share a line or byte.
  HazardCheck hazards;
  auto run_unit_op = [&](const OpLine& unit_line, uint32_t index, uint64_t seq) {
    Footprint footprint = op_footprint(unit_line.data(), cls);
    OpResult res = exec_op(unit_line, cls, j.win_base, j.win_limit);
    bool ran = res.ok() || res.err == ERR_RD_RESP || res.err == ERR_WR_RESP || res.next > 0;
    Hazard found;
    if (ran && !hazards.add(index, seq, op_unit(unit_line.data()), unit_line[1], footprint, &found)) {
      found.cls = cls;
      if (!hazard_log) throw ProgramHazard(found);
      hazard_log->push_back(found);
    }
    return res;
  };

  uint32_t pc = 0;
  uint64_t executed = 0;
  for (;;) {
    j.ctx_index = pc;
    if (cls == CLS_TRAIN && abort_pending_ && executed >= abort_after_ops_) {
      finish_job(cls, OUT_ABORTED, ERR_NONE, kNoOpIndex, uint32_t(executed), record);
      return true;
    }
    if (executed >= op_limit) throw std::runtime_error("snr model: op limit reached");

    uint64_t line_no = uint64_t(j.desc.prog_line) + pc;
    if (!lines_in_window(line_no, 1, 0, 1, j.win_base, j.win_limit)) {
      finish_job(cls, OUT_ERROR, ERR_WINDOW, pc, uint32_t(executed), record);
      return true;
    }
    OpLine line;
    std::memcpy(line.data(), &spad[line_no * kLineBytes], kLineBytes);
    executed++;

    uint8_t err = ERR_NONE;
    switch (line[0]) {
      case OPC_END:
        if (cls == CLS_TRAIN && abort_pending_) {
          finish_job(cls, OUT_ABORTED, ERR_NONE, kNoOpIndex, uint32_t(executed), record);
          return true;
        }
        end_outcome(OUT_DONE, pc, uint32_t(executed));
        return true;

      case OPC_LOOP: {
        LoopOp op = decode_loop(line.data());
        if (op.count == 0) {
          err = ERR_BAD_OP;
          break;
        }
        for (unsigned i = 0; i < kNumArgs; i++) j.args[i] += uint32_t(op.step[i]);
        unsigned c = op.hdr.subop & 1;
        if (!j.loop_busy[c]) {
          j.loop_value[c] = op.count - 1u;
          j.loop_busy[c] = true;
        }
        if (j.loop_value[c] == 0) {
          j.loop_busy[c] = false;
          pc++;
        } else {
          j.loop_value[c]--;
          pc = op.target;
        }
        continue;
      }

      case OPC_COMMIT: {
        if (cls == CLS_INFER) {
          err = ERR_CLASS;
          break;
        }
        if (abort_pending_) {
          finish_job(cls, OUT_ABORTED, ERR_NONE, kNoOpIndex, uint32_t(executed), record);
          return true;
        }
        if (step.wr_err[cls] || step.rd_err[cls]) {
          end_outcome(OUT_DISCARDED, pc, uint32_t(executed));
          return true;
        }
        if (step.step_invalid) {
          finish_job(cls, OUT_DISCARDED, ERR_NONE, pc, uint32_t(executed), record);
          return true;
        }
        for (TtEntry& e : tt) {
          if (e.dirty) e.committed = !e.committed;
          e.dirty = false;
        }
        finish_job(cls, OUT_COMMITTED, ERR_NONE, pc, uint32_t(executed), record);
        return true;
      }

      case OPC_DMA: {
        DmaOp op = decode_dma(line.data());
        if (op.mflags & DMA_MF_ARG) {
          if (op.arg >= kNumArgs) {
            err = ERR_BAD_OP;
            break;
          }
          op.mem_offset += uint64_t(int64_t(int32_t(j.args[op.arg])));
        }
        OpLine applied = encode(op);
        std::memcpy(applied.data() + 32, line.data() + 32, 32);  // reserved bytes as fetched
        OpResult res = run_unit_op(applied, pc, executed - 1);
        if (!res.ok()) err = res.err;
        break;
      }

      case OPC_GEMM:
      case OPC_VEC:
      case OPC_OPT: {
        OpResult res = run_unit_op(line, pc, executed - 1);
        if (!res.ok()) err = res.err;
        break;
      }

      default:
        err = ERR_BAD_OP;
        break;
    }

    if (err != ERR_NONE) {
      finish_job(cls, OUT_ERROR, err, pc, uint32_t(executed), record);
      return true;
    }
    pc++;
  }
}

uint32_t Model::ctx_word(Class cls) const {
  const Job& j = job[cls];
  return (j.ctx_index & 0xFFFF) | (j.loop_busy[0] ? 1u << 16 : 0) | (j.loop_busy[1] ? 1u << 17 : 0);
}

uint32_t Model::loop_word(Class cls) const {
  const Job& j = job[cls];
  return (j.loop_value[0] & 0xFFFF) | (j.loop_value[1] & 0xFFFF) << 16;
}

void Model::run_all() {
  if (job[CLS_INFER].active) run_job(CLS_INFER);
  if (job[CLS_TRAIN].active) run_job(CLS_TRAIN);
  while (!doorbell_order_.empty()) {
    Class cls = doorbell_order_.front();
    if (!start_job(cls)) {
      doorbell_order_.pop_front();
      continue;
    }
    run_job(cls);
  }
}

}  // namespace snr

#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <set>

#ifndef SNR_TB_ARRAY
#error "SNR_TB_ARRAY, SNR_TB_SPAD_BYTES and SNR_TB_VEC_LANES come from the build's file list"
#endif

namespace tb {

BuildParams build_params() { return {SNR_TB_ARRAY, SNR_TB_SPAD_BYTES, SNR_TB_VEC_LANES}; }

namespace {

snr::Build model_build() {
  const BuildParams p = build_params();
  return snr::Build{p.array, p.spad_bytes, p.vec_lanes};
}

}  // namespace

std::string hex32(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%08llx", static_cast<unsigned long long>(value));
  return text;
}

std::string hex_dump(const uint8_t* data, size_t len) {
  std::string text;
  char byte[4];
  for (size_t i = 0; i < len; ++i) {
    std::snprintf(byte, sizeof byte, "%02x", data[i]);
    text += byte;
    if (i + 1 < len) text += (i % 16 == 15) ? "\n    " : " ";
  }
  return text;
}

Harness::Harness(Env& env_in, uint64_t seed, const std::string& test_name)
    : env(env_in), model(model_build()), build(build_params()), rng(seed), name_(test_name) {}

// CHECKS

void Harness::expect(bool ok, const std::string& what) {
  if (!ok) failures_.push_back("cycle " + std::to_string(env.cycle()) + ": " + what);
}

void Harness::expect_eq(uint64_t got, uint64_t want, const std::string& what) {
  if (got != want) expect(false, what + ": got " + hex32(got) + ", expected " + hex32(want));
}

void Harness::fatal(const std::string& what) {
  throw TestFailure("cycle " + std::to_string(env.cycle()) + ": " + what);
}

void Harness::note_program(const std::string& name, const Program& program) {
  for (auto& entry : programs_) {
    if (entry.first == name) {
      entry.second = program.listing();
      return;
    }
  }
  programs_.push_back({name, program.listing()});
}

std::vector<std::string> Harness::notes() const {
  std::vector<std::string> all = notes_;
  for (const auto& entry : programs_) all.push_back("last " + entry.first + ":\n" + entry.second);
  return all;
}

// HOST

void Harness::reset(unsigned cycles) {
  env.reset(cycles);
  model.reset();
  ring_base_ = {};
  ring_log2_ = {};
  tail_ = {};
  posted_ = {};
}

void Harness::reg_write(uint32_t offset, uint32_t value, uint32_t strb) {
  const AxilAccess done = env.access(true, offset, value, strb);
  last_write_cycle_ = done.accept_cycle;
  last_write_response_ = done.response_cycle;
  const snr::RegResp want = model.reg_write(offset, value, static_cast<uint8_t>(strb));
  const unsigned want_resp = want.slverr ? kRespSlvErr : kRespOkay;
  if (done.resp != want_resp) {
    expect(false, "write of " + hex32(offset) + " answered BRESP " + std::to_string(done.resp) + ", model " +
                      std::to_string(want_resp));
  }
}

uint32_t Harness::reg_read(uint32_t offset) { return env.read(offset); }

uint64_t Harness::reg_read64(uint32_t lo_offset) {
  const uint64_t lo = reg_read(lo_offset);
  const uint64_t hi = reg_read(lo_offset + 4);
  return hi << 32 | lo;
}

uint64_t Harness::stat(unsigned index) { return reg_read64(SNR_REG_STAT_LO(index)); }

uint64_t Harness::unit_busy(unsigned unit) {
  return stat(SNR_STAT_BUSY(SNR_CLASS_TRAIN, unit)) + stat(SNR_STAT_BUSY(SNR_CLASS_INFER, unit));
}

void Harness::mem_load(uint64_t addr, const void* data, size_t len) {
  env.mem.write(addr, data, len);
  model.mem.write(addr, data, len);
}

unsigned Harness::tt_program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size) {
  reg_write(SNR_REG_TT_INDEX, index);
  reg_write(SNR_REG_TT_BASE0_LO, static_cast<uint32_t>(base0));
  reg_write(SNR_REG_TT_BASE0_HI, static_cast<uint32_t>(base0 >> 32));
  reg_write(SNR_REG_TT_BASE1_LO, static_cast<uint32_t>(base1));
  reg_write(SNR_REG_TT_BASE1_HI, static_cast<uint32_t>(base1 >> 32));
  reg_write(SNR_REG_TT_SIZE, size);
  reg_write(SNR_REG_TT_CMD, kind);
  uint32_t status = 0;
  env.wait_until(
      [&] {
        status = reg_read(SNR_REG_TT_STATUS);
        return (status & SNR_TT_STATUS_PENDING) == 0;
      },
      20000, "TT_STATUS pending to clear");
  const unsigned got = status & SNR_TT_STATUS_RESULT_MASK;
  const unsigned want = model.reg_read(SNR_REG_TT_STATUS).data & SNR_TT_STATUS_RESULT_MASK;
  expect(got == want, "tensor entry " + std::to_string(index) + " programming result " + std::to_string(got) +
                          ", model " + std::to_string(want));
  return got;
}

void Harness::ring_setup(unsigned cls, uint64_t base, unsigned log2_slots) {
  reg_write(SNR_REG_RING_BASE_LO(cls), static_cast<uint32_t>(base));
  reg_write(SNR_REG_RING_BASE_HI(cls), static_cast<uint32_t>(base >> 32));
  reg_write(SNR_REG_RING_SIZE(cls), log2_slots);
  ring_base_[cls] = base;
  ring_log2_[cls] = log2_slots;
  tail_[cls] = 0;
  posted_[cls] = 0;
}

void Harness::windows(uint32_t train_base, uint32_t train_limit, uint32_t infer_base, uint32_t infer_limit) {
  reg_write(SNR_REG_CFG_TWIN_BASE, train_base);
  reg_write(SNR_REG_CFG_TWIN_LIMIT, train_limit);
  reg_write(SNR_REG_INF_WIN_BASE, infer_base);
  reg_write(SNR_REG_INF_WIN_LIMIT, infer_limit);
}

void Harness::config(uint32_t lr, uint32_t mu, uint32_t gscale) {
  reg_write(SNR_REG_CFG_LR, lr);
  reg_write(SNR_REG_CFG_MU, mu);
  reg_write(SNR_REG_CFG_GSCALE, gscale);
}

// JOBS

uint64_t Harness::post(unsigned cls, const snr_desc_t& desc) {
  const uint32_t mask = (1u << ring_log2_[cls]) - 1;
  const uint32_t slot = (tail_[cls] + posted_[cls]) & mask;
  const uint64_t addr = ring_base_[cls] + uint64_t{SNR_DESC_BYTES} * slot;
  snr_desc_t image = desc;
  image.status = 0;
  mem_load(addr, &image, sizeof image);
  ++posted_[cls];
  return addr;
}

void Harness::doorbell(unsigned cls) {
  const uint32_t ptr_mask = (2u << ring_log2_[cls]) - 1;
  tail_[cls] = (tail_[cls] + posted_[cls]) & ptr_mask;
  posted_[cls] = 0;
  reg_write(SNR_REG_RING_TAIL(cls), tail_[cls]);
  // The model ignores a doorbell that overfills its ring, so a test must run
  // the model's jobs as the block finishes them before ringing again.
  if (model.ring[cls].tail != tail_[cls]) fatal("model ring " + std::to_string(cls) + " refused tail " + std::to_string(tail_[cls]));
}

uint64_t Harness::wait_jobs(uint64_t max_cycles) {
  const uint64_t start = env.cycle();
  while (true) {
    const uint32_t state = reg_read(SNR_REG_STATE);
    if ((state & (SNR_STATE_TRAIN_ACTIVE | SNR_STATE_INFER_ACTIVE)) == 0 &&
        reg_read(SNR_REG_RING_HEAD(SNR_CLASS_TRAIN)) == tail_[SNR_CLASS_TRAIN] &&
        reg_read(SNR_REG_RING_HEAD(SNR_CLASS_INFER)) == tail_[SNR_CLASS_INFER])
      return env.cycle() - start;
    if (env.cycle() - start > max_cycles) fatal("jobs still running after " + std::to_string(max_cycles) + " cycles");
    env.step(64);
  }
}

uint64_t Harness::wait_head(unsigned cls, uint32_t want, uint64_t max_cycles) {
  const uint64_t start = env.cycle();
  while (reg_read(SNR_REG_RING_HEAD(cls)) != want) {
    if (env.cycle() - start > max_cycles)
      fatal("ring " + std::to_string(cls) + " head did not reach " + std::to_string(want));
    env.step(32);
  }
  return env.cycle() - start;
}

// COMPARISONS

bool Harness::compare_region(const Region& region) {
  unsigned shown = 0, count = 0;
  std::string report;
  for (uint64_t addr = region.lo; addr < region.hi; ++addr) {
    bool skip = false;
    for (const auto& ex : excluded_) skip = skip || (addr >= ex.lo && addr < ex.hi);
    if (skip) continue;
    const uint8_t got = env.mem.byte(addr);
    const uint8_t want = model.mem.read8(addr);
    if (got == want) continue;
    ++count;
    if (shown < 12) {
      char text[96];
      std::snprintf(text, sizeof text, "\n    0x%010llx: block %02x, model %02x", static_cast<unsigned long long>(addr),
                    got, want);
      report += text;
      ++shown;
    }
  }
  if (count) expect(false, region.name + ": " + std::to_string(count) + " bytes differ from the model" + report);
  return count == 0;
}

bool Harness::compare_memory(const std::string& label) {
  std::set<uint64_t> pages;
  for (uint64_t page : env.mem.pages()) pages.insert(page);
  for (const auto& region : watched_) {
    for (uint64_t page = region.lo & ~(kPageBytes - 1); page < region.hi; page += kPageBytes) pages.insert(page);
  }
  bool ok = true;
  for (uint64_t page : pages) ok = compare_region({page, page + kPageBytes, label + " page " + hex32(page)}) && ok;
  return ok;
}

bool Harness::compare_registers(bool stats) {
  struct Named {
    uint32_t offset;
    const char* name;
  };
  static const Named registers[] = {
      {SNR_REG_IRQ_STATUS, "IRQ_STATUS"},
      {SNR_REG_IRQ_ENABLE, "IRQ_ENABLE"},
      {SNR_REG_STATE, "STATE"},
      {SNR_REG_ERR_INFO, "ERR_INFO"},
      {SNR_REG_TRAIN_RING_HEAD, "TRAIN_RING_HEAD"},
      {SNR_REG_TRAIN_RING_TAIL, "TRAIN_RING_TAIL"},
      {SNR_REG_INFER_RING_HEAD, "INFER_RING_HEAD"},
      {SNR_REG_INFER_RING_TAIL, "INFER_RING_TAIL"},
      {SNR_REG_ACT_LR, "ACT_LR"},
      {SNR_REG_ACT_MU, "ACT_MU"},
      {SNR_REG_ACT_GSCALE, "ACT_GSCALE"},
      {SNR_REG_ACT_TWIN_BASE, "ACT_TWIN_BASE"},
      {SNR_REG_ACT_TWIN_LIMIT, "ACT_TWIN_LIMIT"},
      {SNR_REG_TT_COMMITTED_LO, "TT_COMMITTED_LO"},
      {SNR_REG_TT_COMMITTED_HI, "TT_COMMITTED_HI"},
      {SNR_REG_TT_DIRTY_LO, "TT_DIRTY_LO"},
      {SNR_REG_TT_DIRTY_HI, "TT_DIRTY_HI"},
      {SNR_REG_LOSS_LO, "LOSS_LO"},
      {SNR_REG_LOSS_HI, "LOSS_HI"},
      {SNR_REG_NORM_LO, "NORM_LO"},
      {SNR_REG_NORM_HI, "NORM_HI"},
      {SNR_REG_STEP_FLAGS, "STEP_FLAGS"},
      {SNR_REG_TABLE_STATUS, "TABLE_STATUS"},
  };
  bool ok = true;
  for (const auto& r : registers) {
    const uint32_t got = reg_read(r.offset);
    const uint32_t want = model.reg_read(r.offset).data;
    if (got != want) {
      expect(false, std::string(r.name) + " is " + hex32(got) + ", model " + hex32(want));
      ok = false;
    }
  }
  for (unsigned index = 0; stats && index < SNR_NUM_STATS; ++index) {
    if (snr::stat_is_timing(index)) continue;
    const uint64_t got = stat(index);
    const uint64_t want_lo = model.reg_read(SNR_REG_STAT_LO(index)).data;
    const uint64_t want = uint64_t{model.reg_read(SNR_REG_STAT_HI(index)).data} << 32 | want_lo;
    if (got != want) {
      expect(false, "statistics counter " + std::to_string(index) + " is " + std::to_string(got) + ", model " +
                        std::to_string(want));
      ok = false;
    }
  }
  return ok;
}

void Harness::expect_status(uint64_t slot, unsigned outcome, unsigned code, unsigned op_index, const std::string& what) {
  const uint32_t word = status_word(slot);
  const unsigned got_outcome = word & SNR_STATUS_OUTCOME_MASK;
  const unsigned got_code = (word & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;
  const unsigned got_op = (word & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  if (got_outcome != outcome || got_code != code || got_op != op_index) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: status word 0x%08x (outcome %u, code 0x%02x, op %u), expected outcome %u, code 0x%02x, op %u",
                  what.c_str(), word, got_outcome, got_code, got_op, outcome, code, op_index);
    expect(false, text);
  }
}

void Harness::expect_outcome(uint64_t slot, unsigned outcome, unsigned code, const std::string& what) {
  const uint32_t word = status_word(slot);
  const unsigned got_outcome = word & SNR_STATUS_OUTCOME_MASK;
  const unsigned got_code = (word & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;
  if (got_outcome != outcome || got_code != code) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: status word 0x%08x (outcome %u, code 0x%02x), expected outcome %u, code 0x%02x",
                  what.c_str(), word, got_outcome, got_code, outcome, code);
    expect(false, text);
  }
}

void Harness::finish(bool stats) {
  compare_memory();
  compare_registers(stats);
  env.step(4);
  expect(env.irq() == model.irq(), std::string("irq is ") + (env.irq() ? "high" : "low") + ", model " +
                                       (model.irq() ? "high" : "low"));
  expect(env.mem.idle(), "AXI4 traffic still open at the end of the test");
}

// TEST DATA

std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t len) {
  std::vector<uint8_t> bytes(len);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

std::vector<uint8_t> random_elems(std::mt19937_64& rng, size_t count, unsigned fmt, int64_t lo, int64_t hi) {
  const unsigned size = fmt_bytes(fmt);
  std::vector<uint8_t> bytes(count * size);
  for (size_t i = 0; i < count; ++i) {
    const int64_t value = lo + static_cast<int64_t>(rng() % static_cast<uint64_t>(hi - lo + 1));
    for (unsigned b = 0; b < size; ++b) bytes[i * size + b] = static_cast<uint8_t>(static_cast<uint64_t>(value) >> (8 * b));
  }
  return bytes;
}

std::vector<uint8_t> matrix(std::mt19937_64& rng, unsigned rows, unsigned cols, unsigned fmt, int64_t lo, int64_t hi,
                            unsigned pitch_bytes) {
  std::vector<uint8_t> bytes = random_bytes(rng, size_t{rows} * pitch_bytes);
  for (unsigned r = 0; r < rows; ++r) {
    const auto row = random_elems(rng, cols, fmt, lo, hi);
    std::copy(row.begin(), row.end(), bytes.begin() + static_cast<long>(size_t{r} * pitch_bytes));
  }
  return bytes;
}

}  // namespace tb

#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "env.h"
#include "program.h"
#include "snr_model.h"
#include "snr_npu_regs.h"

namespace tb {

struct Region {
  uint64_t lo, hi;  // [lo, hi)
  std::string name;
};

// Compile-time build of this binary, from the -G values of the file list.
struct BuildParams {
  unsigned array, spad_bytes, vec_lanes;
  unsigned lines() const { return spad_bytes / SNR_LINE_BYTES; }
  bool large() const { return array >= 32; }
};
BuildParams build_params();

class Harness {
 public:
  Harness(Env& env, uint64_t seed, const std::string& test_name);

  Env& env;
  snr::Model model;
  const BuildParams build;
  std::mt19937_64 rng;

  // CHECKS
  void expect(bool ok, const std::string& what);
  void expect_eq(uint64_t got, uint64_t want, const std::string& what);
  [[noreturn]] void fatal(const std::string& what);
  unsigned failures() const { return static_cast<unsigned>(failures_.size()); }
  const std::vector<std::string>& failure_list() const { return failures_; }
  void note(const std::string& text) { notes_.push_back(text); }
  std::vector<std::string> notes() const;  // notes, then the last program of each name
  void note_program(const std::string& name, const Program& program);

  // HOST, MIRRORED TO THE MODEL
  void reset(unsigned cycles = 8);  // block and model, memory kept
  void reg_write(uint32_t offset, uint32_t value, uint32_t strb = 0xF);
  uint32_t reg_read(uint32_t offset);  // block only
  uint64_t last_write_cycle() const { return last_write_cycle_; }  // address handshake of the last reg_write
  uint64_t last_write_response() const { return last_write_response_; }  // BVALID rise of the last reg_write
  uint64_t reg_read64(uint32_t lo_offset);
  uint64_t stat(unsigned index);
  uint64_t unit_busy(unsigned unit);  // busy cycles of both classes
  uint64_t dma_busy() { return unit_busy(SNR_UNIT_LOAD) + unit_busy(SNR_UNIT_STORE); }
  uint64_t dma_bytes() { return stat(SNR_STAT_BYTES_LOADED) + stat(SNR_STAT_BYTES_STORED); }
  void mem_load(uint64_t addr, const void* data, size_t len);
  void mem_load(uint64_t addr, const std::vector<uint8_t>& bytes) { mem_load(addr, bytes.data(), bytes.size()); }
  unsigned tt_program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size);
  void ring_setup(unsigned cls, uint64_t base, unsigned log2_slots);
  void windows(uint32_t train_base, uint32_t train_limit, uint32_t infer_base, uint32_t infer_limit);
  void config(uint32_t lr, uint32_t mu, uint32_t gscale);

  // JOBS
  uint64_t post(unsigned cls, const snr_desc_t& desc);  // descriptor into the next slot, no doorbell
  void doorbell(unsigned cls);  // tail advanced by every descriptor posted since the last doorbell
  uint64_t submit(unsigned cls, const snr_desc_t& desc) {
    const uint64_t slot = post(cls, desc);
    doorbell(cls);
    return slot;
  }
  uint32_t head(unsigned cls) { return reg_read(SNR_REG_RING_HEAD(cls)); }
  uint32_t tail(unsigned cls) const { return tail_[cls]; }
  uint64_t wait_jobs(uint64_t max_cycles);  // both rings drained and no job active
  uint64_t wait_head(unsigned cls, uint32_t head, uint64_t max_cycles);
  uint32_t status_word(uint64_t slot) const { return env.mem.read32(slot + SNR_DESC_STATUS_OFFSET); }
  uint64_t ring_base(unsigned cls) const { return ring_base_[cls]; }
  unsigned ring_log2(unsigned cls) const { return ring_log2_[cls]; }

  // REFERENCE COMPARISONS
  void exclude(uint64_t lo, uint64_t hi) { excluded_.push_back({lo, hi, "excluded"}); }
  void clear_exclusions() { excluded_.clear(); }
  void watch(uint64_t lo, uint64_t hi, const std::string& name) { watched_.push_back({lo, hi, name}); }
  bool compare_memory(const std::string& label = "memory");
  bool compare_region(const Region& region);
  bool compare_registers(bool stats = true);
  void expect_status(uint64_t slot, unsigned outcome, unsigned code, unsigned op_index, const std::string& what);
  void expect_outcome(uint64_t slot, unsigned outcome, unsigned code, const std::string& what);
  void finish(bool stats = true);  // memory and registers against the model

 private:
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
  std::vector<std::pair<std::string, std::string>> programs_;
  std::vector<Region> excluded_, watched_;
  std::array<uint64_t, 2> ring_base_{};
  std::array<unsigned, 2> ring_log2_{};
  std::array<uint32_t, 2> tail_{};  // with wrap bit
  std::array<uint32_t, 2> posted_{};
  std::string name_;
  uint64_t last_write_cycle_ = 0;
  uint64_t last_write_response_ = 0;
};

// Values for test data.
std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t len);
std::vector<uint8_t> random_elems(std::mt19937_64& rng, size_t count, unsigned fmt, int64_t lo, int64_t hi);
std::vector<uint8_t> matrix(std::mt19937_64& rng, unsigned rows, unsigned cols, unsigned fmt, int64_t lo, int64_t hi,
                            unsigned pitch_bytes);
std::string hex_dump(const uint8_t* data, size_t len);
std::string hex32(uint64_t value);

}  // namespace tb

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "snr_npu_regs.h"

namespace tb {

using Line = std::array<uint8_t, SNR_LINE_BYTES>;

// WAIT-MASK BITS
// One bit per execution unit, numbered as the units. kWaitDma names both
// DMA engines, which is what "wait for the DMA" meant while it was one unit.
constexpr uint8_t kWaitLoad = 1u << SNR_UNIT_LOAD;
constexpr uint8_t kWaitGemm = 1u << SNR_UNIT_GEMM;
constexpr uint8_t kWaitVec = 1u << SNR_UNIT_VEC;
constexpr uint8_t kWaitOpt = 1u << SNR_UNIT_OPT;
constexpr uint8_t kWaitStore = 1u << SNR_UNIT_STORE;
constexpr uint8_t kWaitDma = kWaitLoad | kWaitStore;
constexpr uint8_t kWaitAll = kWaitDma | kWaitGemm | kWaitVec | kWaitOpt;
constexpr unsigned kNumUnits = SNR_NUM_STAT_UNITS;

inline snr_ref_t ref(uint32_t line, uint16_t pitch, uint8_t fmt, uint8_t frac = 0) {
  snr_ref_t r{};
  r.line = line;
  r.pitch = pitch;
  r.fmt = fmt;
  r.frac = frac;
  return r;
}

inline unsigned fmt_bytes(unsigned fmt) { return fmt == SNR_FMT_INT8 ? 1 : fmt == SNR_FMT_INT16 ? 2 : 4; }

// Lines one row of cols elements takes.
inline unsigned row_lines(unsigned cols, unsigned fmt) {
  return (cols * fmt_bytes(fmt) + SNR_LINE_BYTES - 1) / SNR_LINE_BYTES;
}

struct DmaArgs {
  bool store = false;
  bool through_entry = true;
  bool add_arg = false;
  uint8_t entry = 0;
  uint8_t arg = 0;
  uint64_t mem_offset = 0;
  uint32_t mem_pitch = 0;
  uint32_t row_bytes = 0;
  uint16_t rows = 1;
  uint16_t spad_pitch = 1;
  uint32_t spad_line = 0;
};

struct GemmArgs {
  uint8_t mode = SNR_GEMM_AB;
  uint16_t m = 1, n = 1, k = 1;
  int16_t m0 = 1;
  uint8_t out_fmt = SNR_FMT_INT16;
  uint8_t out_shift = 0;
  snr_ref_t a{}, b{}, c{};
};

struct VecArgs {
  uint8_t fn = SNR_VEC_ADD;
  uint16_t rows = 1, cols = 1;
  std::array<snr_ref_t, 6> r{};
  int32_t c0 = 0, c1 = 0;
};

struct OptArgs {
  uint8_t fn = SNR_OPT_ACC;
  uint32_t count = 1;
  std::array<snr_ref_t, 6> r{};
};

class Program {
 public:
  // Each call appends one op line and returns its op index.
  unsigned end();
  unsigned commit();
  unsigned loop(unsigned counter, uint16_t target, uint16_t count, const std::array<int32_t, 8>& step = {});
  unsigned dma(uint8_t wait, const DmaArgs& args, uint8_t flags = 0);
  unsigned gemm(uint8_t wait, const GemmArgs& args, uint8_t flags = 0);
  unsigned vec(uint8_t wait, const VecArgs& args, uint8_t flags = 0);
  unsigned opt(uint8_t wait, const OptArgs& args, uint8_t flags = 0);
  unsigned table_load(uint8_t wait, uint32_t image_line, unsigned table_id);
  unsigned raw(const Line& line);

  // Convenience for whole 2-D tensors.
  unsigned load(uint8_t wait, uint8_t entry, uint64_t offset, uint32_t mem_pitch, uint32_t row_bytes,
                uint16_t rows, uint32_t spad_line, uint16_t spad_pitch);
  unsigned store(uint8_t wait, uint8_t entry, uint64_t offset, uint32_t mem_pitch, uint32_t row_bytes,
                 uint16_t rows, uint32_t spad_line, uint16_t spad_pitch);
  unsigned load_abs(uint8_t wait, uint64_t addr, uint32_t mem_pitch, uint32_t row_bytes, uint16_t rows,
                    uint32_t spad_line, uint16_t spad_pitch);

  Line& op(unsigned index) { return lines_.at(index); }
  unsigned size() const { return static_cast<unsigned>(lines_.size()); }
  std::vector<uint8_t> image() const;
  std::string listing() const;  // one line per op, for failure reports

 private:
  unsigned append(const void* op);
  std::vector<Line> lines_;
};

std::string describe_op(const Line& line);

// Descriptor image.
snr_desc_t descriptor(uint32_t prog_line, uint16_t preload_ops, uint64_t preload_addr, bool irq,
                      const std::array<uint32_t, 8>& args = {});

// FUNCTION TABLES
// The images are generated at build time by this code and handed to the
// engine and to the reference model through memory, so both load the same
// bytes; nothing is committed under dv/tests/cases.
struct TableSpec {
  unsigned id;
  double lo, hi;  // covered input range
  unsigned shift;  // segment width 2^shift in Q16.16 units
  unsigned entries;
  unsigned below, above;  // out-of-range policies
};

TableSpec table_spec(unsigned id);
std::vector<uint8_t> table_image(unsigned id);
std::vector<uint8_t> table_image(const TableSpec& spec);
unsigned table_lines(unsigned id);

// Double-precision lookups of the tabulated functions.
double table_function(unsigned id, double x);
double table_derivative(unsigned id, double x);  // GELU only

}  // namespace tb

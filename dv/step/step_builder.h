#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "snr_model.h"

namespace step {

// AFFINE INDEX
// base plus a multiple of the iteration of up to two open loops.
struct Idx {
  int64_t base = 0;
  std::vector<std::pair<int, int64_t>> terms;  // loop id and multiplier, sorted by loop id
  Idx() = default;
  Idx(int64_t value) : base(value) {}  // NOLINT: constants convert
  bool fixed() const { return terms.empty(); }
};
Idx operator+(Idx a, const Idx& b);
Idx operator*(Idx a, int64_t k);

// A matrix with a home in memory (a tensor entry) or in the scratchpad.
// Its real value is e * mul * 2^-exp for stored integer e.
struct Mat {
  std::string name;
  unsigned rows = 0, cols = 0;
  uint8_t fmt = snr::FMT_INT16;
  int exp = 0;
  int mul = 1;
  bool in_spad = false;
  uint8_t entry = 0;   // memory home
  Idx offset;          // bytes into the entry
  uint32_t pitch = 0;  // bytes between rows
  uint32_t line = 0;   // scratchpad home
  uint32_t lpitch = 0;
};

// A block of scratchpad lines holding rows x cols elements.
struct Buf {
  std::string name;
  unsigned rows = 0, cols = 0;
  uint8_t fmt = snr::FMT_INT16;
  int exp = 0;
  int mul = 1;
  uint32_t line = 0;
  uint32_t lpitch = 0;
  bool owned = false;
  uint32_t lines() const { return rows == 0 ? 0 : (rows - 1) * lpitch + row_lines(); }
  uint32_t row_lines() const;
  Buf rows_of(unsigned first, unsigned count) const;
  Buf cols_of(unsigned first, unsigned count) const;
};

// Cycles of one run on a simple cost model of the units, for choosing an
// op order and for reports. The RTL figures come from the testbench. Units
// are indexed as the wait-mask bits (load, GEMM, vector, optimizer, store).
struct Estimate {
  uint64_t cycles = 0;
  std::array<uint64_t, snr::kNumUnits> busy{};      // cycles holding at least one op
  std::array<uint64_t, snr::kNumUnits + 1> path{};  // critical path by unit, then in-order issue
  uint64_t mac = 0;
  uint64_t load_bytes = 0;
  uint64_t store_bytes = 0;
  unsigned load_ops = 0;
  unsigned store_ops = 0;
};

unsigned fmt_size(uint8_t fmt);
uint32_t lines_for(unsigned cols, uint8_t fmt);

class Builder {
 public:
  Builder(uint32_t heap_lo, uint32_t heap_hi, bool check_heap);

  std::vector<snr::OpLine> ops;
  std::vector<std::string> notes;
  uint32_t heap_peak() const { return peak_; }
  uint32_t live_lines() const { return live_; }
  uint32_t live_peak() const { return live_peak_; }

  // SCRATCHPAD
  Buf alloc(const std::string& name, unsigned rows, unsigned cols, uint8_t fmt, int exp, int mul = 1);
  Buf alloc_lines(const std::string& name, uint32_t lines);  // flat block, rows of one line
  void release(Buf& buf);

  // VIEWS OF A MATRIX
  // load: contents in the scratchpad, by DMA unless the matrix lives there.
  // dest: space for results, the matrix itself when it lives in the scratchpad.
  // store: DMA to the memory home, nothing for a scratchpad home.
  Buf load(const Mat& m, Idx row, unsigned rows, Idx col, unsigned cols, const std::string& note = "");
  Buf dest(const Mat& m, Idx row, unsigned rows, Idx col, unsigned cols);
  void store(const Buf& buf, const Mat& m, Idx row, Idx col, const std::string& note = "");
  void load_flat(const Buf& buf, uint8_t entry, Idx offset, uint32_t bytes, const std::string& note);
  void store_flat(const Buf& buf, uint8_t entry, Idx offset, uint32_t bytes, const std::string& note);

  // LOOPS
  // Returns the iteration as an index. A single pass emits no loop op.
  Idx begin_loop(unsigned count);
  void end_loop();
  unsigned open_loops() const;

  // OPS
  void dma(bool store, uint8_t entry, Idx offset, uint32_t mem_pitch, uint32_t row_bytes, uint16_t rows,
           uint32_t spad_line, uint16_t spad_pitch, const std::string& note);
  // c = op(a) x op(b) * scale_mul * 2^-scale_exp, requantized to c's binary point.
  void gemm(uint8_t mode, const Buf& a, const Buf& b, const Buf& c, bool grad, const std::string& note,
            int scale_mul = 1, int scale_exp = 0);
  void vec(const snr::VecOp& op, const std::string& note);
  void opt(const snr::OptOp& op, const std::string& note);
  void table_load(uint32_t line, unsigned id);
  void commit();

  // Unit sizes of the cost model.
  void set_cost(unsigned array, unsigned lanes) {
    array_ = array;
    lanes_ = lanes;
  }

  // Reorders the ops that run once (outside every loop body) so the units
  // overlap. Two ops that touch the same lines or bytes keep their order, and
  // so does every pair on the vector unit or the optimizer, so the results
  // do not change.
  void reorder();

  // Sets every wait mask from the data flow of the executed op sequence and
  // returns the number of ops one run executes.
  unsigned finalize();
  const Estimate& estimate() const { return estimate_; }

 private:
  struct Span {
    uint32_t lo, hi;  // lines [lo, hi)
  };
  struct Loop {
    int id;
    unsigned counter;
    unsigned count;
    unsigned body;
    std::vector<std::pair<int64_t, unsigned>> regs;  // stride, argument register
  };
  struct Reg {
    bool used = false;
    std::vector<std::pair<int, int64_t>> key;  // the loop terms whose sum it holds
  };

  unsigned emit(const snr::OpLine& line, const std::string& note);
  uint8_t arg_for(const Idx& offset);

  uint32_t heap_lo_, heap_hi_;
  bool check_heap_;
  uint32_t peak_ = 0;
  uint32_t live_ = 0;
  uint32_t live_peak_ = 0;
  std::vector<Span> free_;
  uint32_t cursor_;
  std::vector<Loop> loops_;
  int next_loop_ = 0;
  std::array<Reg, snr::kNumArgs> regs_{};
  unsigned array_ = 32, lanes_ = 16;
  Estimate estimate_;
};

}  // namespace step

#pragma once

#include "tests.h"

namespace tb {

class VecJob {
 public:
  VecJob(Harness& h, const Layout& layout, unsigned cls);

  // Operands. An input is written to memory and loaded by DMA; an output is
  // stored back as whole lines after the next op.
  snr_ref_t input(unsigned rows, unsigned cols, unsigned fmt, unsigned frac, int64_t lo, int64_t hi);
  snr_ref_t input_data(unsigned rows, unsigned cols, unsigned fmt, unsigned frac, const std::vector<int64_t>& values);
  snr_ref_t output(unsigned rows, unsigned cols, unsigned fmt, unsigned frac);
  uint32_t image(const std::vector<uint8_t>& bytes);  // a table image in scratchpad, returns its line

  void tables();  // every standard table image, loaded into this class's banks
  unsigned op(VecArgs args, uint8_t flags = 0, uint8_t wait = kWaitAll);
  unsigned table_load(uint32_t line, unsigned id, uint8_t wait = kWaitDma);
  void flush();  // stores of the outputs made since the last op

  // Posts the job and rings the doorbell; run() also waits and runs the model.
  uint64_t submit(bool irq = true);
  uint64_t run(uint64_t max_cycles);
  void compare();  // every output region against the model

  Program program;
  const unsigned cls;

 private:
  struct Pending {
    snr_ref_t ref;
    unsigned rows;
    uint64_t offset;
  };
  Harness& h_;
  const Layout& layout_;
  uint32_t next_line_;
  uint32_t limit_line_;
  uint64_t next_in_ = 0x20000, next_out_;
  std::vector<Pending> pending_;
  std::vector<Region> outputs_;
};

}  // namespace tb

#include "tests.h"

#include <cmath>

namespace tb {

std::vector<TestCase>& registry() {
  static std::vector<TestCase> cases;
  return cases;
}

uint64_t versioned_base(unsigned entry, unsigned version) {
  return kVersioned + 0x20000ull * (entry - kEntryMaster) + 0x10000ull * version;
}

uint32_t q16(double value) { return static_cast<uint32_t>(static_cast<int32_t>(std::llround(value * 65536.0))); }

int64_t rnd_shift(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

Layout common_setup(Harness& h, bool tensors) {
  Layout layout{};
  const uint32_t lines = h.build.lines();
  layout.train_base = 0;
  layout.train_limit = lines / 4 * 3;
  layout.infer_base = layout.train_limit;
  layout.infer_limit = lines;
  layout.train_prog = layout.train_base;
  layout.infer_prog = layout.infer_base;
  layout.train_data = layout.train_base + 128;
  layout.infer_data = layout.infer_base + 64;
  uint32_t line = layout.train_base + 64;
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) {
    layout.table_lines[id] = line;
    line += table_lines(id);
  }

  h.reg_write(SNR_REG_IRQ_ENABLE, SNR_IRQ_MASK);
  h.ring_setup(SNR_CLASS_TRAIN, kTrainRing, kRingLog2);
  h.ring_setup(SNR_CLASS_INFER, kInferRing, kRingLog2);
  h.windows(layout.train_base, layout.train_limit, layout.infer_base, layout.infer_limit);
  h.config(q16(0.125), q16(0.875), q16(1.0));

  uint64_t addr = kTables;
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) {
    const auto image = table_image(id);
    h.mem_load(addr, image);
    addr += image.size();
  }

  if (tensors) {
    h.expect_eq(h.tt_program(kEntryIn, SNR_TT_KIND_SCRATCH, kScratch0, 0, kScratchSize), SNR_TT_OK, "entry 0 programming");
    h.expect_eq(h.tt_program(kEntryOut, SNR_TT_KIND_SCRATCH, kScratch1, 0, kScratchSize), SNR_TT_OK, "entry 1 programming");
    for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry) {
      h.expect_eq(h.tt_program(entry, SNR_TT_KIND_VERSIONED, versioned_base(entry, 0), versioned_base(entry, 1), kVersionedSize),
                  SNR_TT_OK, "versioned entry programming");
    }
  }
  return layout;
}

void load_tables_op(Program& program, const Layout&, uint32_t first_line, uint8_t wait) {
  unsigned lines = 0;
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) lines += table_lines(id);
  program.load_abs(wait, kTables, SNR_LINE_BYTES, SNR_LINE_BYTES, static_cast<uint16_t>(lines), first_line, 1);
}

uint64_t submit_program(Harness& h, unsigned cls, const Program& program, uint32_t prog_line, uint64_t image_addr,
                        const std::array<uint32_t, 8>& args, bool irq) {
  h.mem_load(image_addr, program.image());
  h.note_program(cls == SNR_CLASS_TRAIN ? "training program" : "inference program", program);
  return h.submit(cls, descriptor(prog_line, static_cast<uint16_t>(program.size()), image_addr, irq, args));
}

uint64_t run_program(Harness& h, unsigned cls, const Program& program, uint32_t prog_line, uint64_t image_addr,
                     uint64_t max_cycles, const std::array<uint32_t, 8>& args) {
  const uint64_t slot = submit_program(h, cls, program, prog_line, image_addr, args);
  h.wait_jobs(max_cycles);
  h.model.run_all();
  return slot;
}

}  // namespace tb

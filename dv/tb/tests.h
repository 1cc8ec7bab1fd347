#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace tb {

// kGroupKnown holds regression tests of open RTL faults: make soak runs them, CI does not.
enum TestGroup : unsigned { kGroupSmall = 1, kGroupLarge = 2, kGroupPerf = 4, kGroupKnown = 8 };

struct TestCase {
  std::string name;
  unsigned groups;
  uint64_t watchdog;  // cycles
  std::function<void(Harness&)> body;
};

std::vector<TestCase>& registry();

struct Register {
  Register(const std::string& name, unsigned groups, uint64_t watchdog, std::function<void(Harness&)> body) {
    registry().push_back({name, groups, watchdog, std::move(body)});
  }
};

#define SNR_TEST(name, groups, watchdog)                                   \
  static void test_##name(tb::Harness& h);                                 \
  static tb::Register register_##name(#name, groups, watchdog, test_##name); \
  static void test_##name(tb::Harness& h)

// MEMORY MAP
constexpr uint64_t kTrainRing = 0x0000'1000;
constexpr uint64_t kInferRing = 0x0000'2000;
constexpr unsigned kRingLog2 = 2;
constexpr uint64_t kTrainImage = 0x0001'0000;  // program images for preload
constexpr uint64_t kInferImage = 0x0001'8000;
constexpr uint64_t kTables = 0x0002'0000;  // exp, reciprocal, rsqrt, GELU images back to back
constexpr uint64_t kScratch0 = 0x0010'0000;  // inputs
constexpr uint64_t kScratch1 = 0x0018'0000;  // outputs
constexpr uint32_t kScratchSize = 0x0008'0000;
constexpr uint64_t kVersioned = 0x0020'0000;  // entry e region v at kVersioned + 0x20000 * e' + 0x10000 * v
constexpr uint32_t kVersionedSize = 0x0001'0000;

// Tensor entries of the common setup.
constexpr unsigned kEntryIn = 0;
constexpr unsigned kEntryOut = 1;
constexpr unsigned kEntryMaster = 2;
constexpr unsigned kEntryMomentum = 3;
constexpr unsigned kEntryWork = 4;

uint64_t versioned_base(unsigned entry, unsigned version);

// Scratchpad windows and program lines.
struct Layout {
  uint32_t train_base, train_limit;
  uint32_t infer_base, infer_limit;
  uint32_t train_prog, infer_prog;  // 64 op lines each
  uint32_t train_data, infer_data;  // first free line after the program
  uint32_t table_lines[4];  // table images in the training window, after the program
};

// Rings, windows, configuration, interrupt enable, the five tensor entries
// and the table images in memory.
Layout common_setup(Harness& h, bool tensors = true);
void load_tables_op(Program& program, const Layout& layout, uint32_t first_line, uint8_t wait = 0);

// Posts a job whose program is preloaded from image_addr, rings the doorbell.
uint64_t submit_program(Harness& h, unsigned cls, const Program& program, uint32_t prog_line, uint64_t image_addr,
                        const std::array<uint32_t, 8>& args = {}, bool irq = true);

// Runs one job on the block and the model, waits for it to end.
uint64_t run_program(Harness& h, unsigned cls, const Program& program, uint32_t prog_line, uint64_t image_addr,
                     uint64_t max_cycles, const std::array<uint32_t, 8>& args = {});

uint32_t q16(double value);
int64_t rnd_shift(int64_t value, unsigned shift);  // rounding of the specification, for input data

}  // namespace tb

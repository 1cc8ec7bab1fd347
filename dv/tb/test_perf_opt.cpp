#include <cstdio>
#include <string>

#include "tests.h"

namespace tb {

namespace {

// Four lanes take a group of 32 elements in eight cycles.
constexpr double kLaneCycles = 8.0;
constexpr uint32_t kShortGroups = 64;
constexpr uint32_t kLongGroups = 128;

struct OptKind {
  const char* name;
  uint8_t fn;
  uint8_t flags;
};

// One job: the operands come in by DMA, then a single optimizer op runs on
// them. Returns the optimizer busy cycles of the job.
uint64_t run_opt_job(Harness& h, const Layout& layout, const OptKind& kind, uint32_t groups) {
  const uint32_t count = 32 * groups;
  const uint32_t bytes32 = count * 4;
  const uint16_t lines32 = static_cast<uint16_t>(count / 16);
  const uint32_t lg = layout.train_data;
  const uint32_t lx = lg + lines32;
  const uint32_t lv = lx + lines32;
  const uint32_t lw = lv + lines32;

  Program p;
  p.load(0, kEntryIn, 0, bytes32, bytes32, 1, lg, lines32);
  p.load(0, kEntryMaster, 0, bytes32, bytes32, 1, lx, lines32);
  p.load(0, kEntryMomentum, 0, bytes32, bytes32, 1, lv, lines32);
  OptArgs op;
  op.fn = kind.fn;
  op.count = count;
  op.r[0] = ref(lg, 0, SNR_FMT_INT32, 16);
  op.r[1] = op.r[3] = ref(lx, 0, SNR_FMT_INT32, 16);
  op.r[2] = op.r[4] = ref(lv, 0, SNR_FMT_INT32, 16);
  op.r[5] = ref(lw, 0, SNR_FMT_INT16, 12);
  p.opt(kWaitDma, op, kind.flags);
  // Only what the op wrote goes out, because the rest of the scratchpad
  // holds no defined value.
  p.store(kWaitOpt, kEntryOut, 0, bytes32, bytes32, 1, lx, lines32);
  if (kind.fn == SNR_OPT_UPDATE) {
    p.store(0, kEntryOut, bytes32, bytes32, bytes32, 1, lv, lines32);
    p.store(0, kEntryOut, 2 * bytes32, count * 2, count * 2, 1, lw, lines32 / 2);
  }
  p.end();

  const uint64_t before = h.unit_busy(SNR_UNIT_OPT);
  const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage, 4000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, kind.name);
  h.compare_memory(kind.name);
  return h.unit_busy(SNR_UNIT_OPT) - before;
}

}  // namespace

// Cycles per group of accumulate and update with the operands resident in
// the scratchpad. The difference between a long and a short op removes the
// fixed cost of an op, and that steady rate must reach the lane rate.
SNR_TEST(perf_opt_rate, kGroupPerf, 40000000) {
  const Layout layout = common_setup(h);
  h.config(q16(0.01), q16(0.9), q16(1.0));
  const uint32_t elems = 32 * kLongGroups;
  h.mem_load(kScratch0, random_elems(h.rng, elems, SNR_FMT_INT32, -(1 << 20), 1 << 20));
  h.mem_load(versioned_base(kEntryMaster, 0), random_elems(h.rng, elems, SNR_FMT_INT32, -(1 << 18), 1 << 18));
  h.mem_load(versioned_base(kEntryMomentum, 0), random_elems(h.rng, elems, SNR_FMT_INT32, -(1 << 12), 1 << 12));

  const OptKind kinds[] = {
      {"accumulate, first", SNR_OPT_ACC, SNR_OPF_FIRST},
      {"accumulate", SNR_OPT_ACC, 0},
      {"update", SNR_OPT_UPDATE, 0},
  };
  for (const OptKind& kind : kinds) {
    const uint64_t short_cycles = run_opt_job(h, layout, kind, kShortGroups);
    const uint64_t long_cycles = run_opt_job(h, layout, kind, kLongGroups);
    const double steady = double(long_cycles - short_cycles) / (kLongGroups - kShortGroups);
    std::printf("  %s: %llu cycles for %u groups (%.2f a group), %.2f cycles a group in steady state\n", kind.name,
                static_cast<unsigned long long>(long_cycles), kLongGroups, double(long_cycles) / kLongGroups, steady);
    char text[120];
    std::snprintf(text, sizeof text, "%s: %.2f cycles a group in steady state, %.2f over %u groups", kind.name, steady,
                  double(long_cycles) / kLongGroups, kLongGroups);
    h.note(text);
    h.expect(steady <= kLaneCycles, std::string(kind.name) + ": below the lane rate of eight cycles a group");
  }
  h.finish(false);
}

}  // namespace tb

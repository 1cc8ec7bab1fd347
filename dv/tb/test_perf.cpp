#include <cstdio>

#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

constexpr unsigned kEntryBigIn = 6;  // scratch, 8 MiB
constexpr unsigned kEntryBigOut = 7;  // scratch, 4 MiB
constexpr unsigned kEntryBigVer = 8;  // versioned, 256 KiB regions
constexpr uint64_t kBigIn = 0x0100'0000, kBigOut = 0x0200'0000;
constexpr uint64_t kBigVer0 = 0x0300'0000, kBigVer1 = 0x0304'0000;
constexpr uint32_t kBigVerSize = 0x40000;
constexpr uint64_t kLatencyLimit = 5000;

void big_entries(Harness& h) {
  h.expect_eq(h.tt_program(kEntryBigIn, SNR_TT_KIND_SCRATCH, kBigIn, 0, 0x0080'0000), SNR_TT_OK, "big input entry");
  h.expect_eq(h.tt_program(kEntryBigOut, SNR_TT_KIND_SCRATCH, kBigOut, 0, 0x0040'0000), SNR_TT_OK, "big output entry");
  h.expect_eq(h.tt_program(kEntryBigVer, SNR_TT_KIND_VERSIONED, kBigVer0, kBigVer1, kBigVerSize), SNR_TT_OK,
              "big versioned entry");
}

struct Latency {
  uint64_t doorbell = 0, fetch = 0, first_dma = 0;
};

// Cycles from the doorbell write to the descriptor fetch and to the first
// data burst of the inference job, which reads [lo, hi).
Latency measure(Harness& h, uint64_t doorbell, uint64_t lo, uint64_t hi) {
  Latency l;
  l.doorbell = doorbell;
  for (const auto& ar : h.env.mem.ar_log()) {
    if (ar.cycle < doorbell) continue;
    if (!l.fetch && ar.addr >= kInferRing && ar.addr < kInferRing + (SNR_DESC_BYTES << kRingLog2)) l.fetch = ar.cycle - doorbell;
    if (!l.first_dma && ar.addr >= lo && ar.addr < hi) l.first_dma = ar.cycle - doorbell;
  }
  return l;
}

void report_latency(Harness& h, const std::string& name, const Latency& l) {
  std::printf("  %s: descriptor fetch %llu cycles, first data burst %llu cycles after the doorbell\n", name.c_str(),
              static_cast<unsigned long long>(l.fetch), static_cast<unsigned long long>(l.first_dma));
  h.note(name + ": first data burst " + std::to_string(l.first_dma) + " cycles after the doorbell");
  h.expect(l.first_dma != 0, name + ": the inference job issued no data burst");
  h.expect(l.first_dma <= kLatencyLimit, name + ": first inference DMA " + std::to_string(l.first_dma) +
                                             " cycles after the doorbell, limit " + std::to_string(kLatencyLimit));
}

// Inference job reading 4 KiB at each end of the big versioned entry and
// storing both to the output entry at argument register 0.
Program versioned_reader(const Layout& layout) {
  Program p;
  p.load(0, kEntryBigVer, 0, 4096, 4096, 1, layout.infer_data, 1);
  p.load(0, kEntryBigVer, kBigVerSize - 4096, 4096, 4096, 1, layout.infer_data + 64, 1);
  DmaArgs out;
  out.store = true;
  out.entry = kEntryBigOut;
  out.add_arg = true;
  out.mem_pitch = 8192;
  out.row_bytes = 8192;
  out.spad_line = layout.infer_data;
  p.dma(kWaitLoad, out);
  p.end();
  return p;
}

// A training step that copies 256 KiB into the shadow of the big versioned entry and commits.
Program writeback_step(const Layout& layout) {
  Program p;
  p.load(0, kEntryBigIn, 0, 0x8000, 0x8000, 8, layout.train_data, 512);
  p.store(kWaitLoad, kEntryBigVer, 0, 0x8000, 0x8000, 8, layout.train_data, 512);
  p.commit();
  return p;
}

}  // namespace

SNR_TEST(latency_k4096, kGroupPerf, 20000000) {
  const Layout layout = common_setup(h);
  big_entries(h);
  StepOptions options;
  load_step_data(h, options);

  // training GEMM of K = 4096, four output tiles of 4,096 cycles each
  const uint16_t k = 4096, m = 64, n = 64;
  const uint16_t a_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT16));
  const uint16_t b_lines = static_cast<uint16_t>(row_lines(k, SNR_FMT_INT8));
  h.mem_load(kBigIn, random_elems(h.rng, size_t{m} * k, SNR_FMT_INT16, -200, 200));
  h.mem_load(kBigIn + 0x100000, random_elems(h.rng, size_t{n} * k, SNR_FMT_INT8, -128, 127));
  Program train;
  const uint32_t la = layout.train_data, lb = la + m * a_lines, lc = lb + n * b_lines;
  train.load(0, kEntryBigIn, 0, k * 2, k * 2, m, la, a_lines);
  train.load(0, kEntryBigIn, 0x100000, k, k, n, lb, b_lines);
  GemmArgs g;
  g.mode = SNR_GEMM_ABT;
  g.m = m;
  g.n = n;
  g.k = k;
  g.m0 = 1;
  g.out_fmt = SNR_FMT_INT16;
  g.out_shift = 14;
  g.a = ref(la, a_lines, SNR_FMT_INT16);
  g.b = ref(lb, b_lines, SNR_FMT_INT8, 2);
  g.c = ref(lc, 2, SNR_FMT_INT16);
  train.gemm(kWaitLoad, g);
  train.store(kWaitGemm, kEntryBigOut, 0, 128, 128, m, lc, 2);
  train.end();

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 2500; }, 4000000, "the K = 4096 GEMM");
  const Program infer = build_infer(h, layout, options);
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  const uint64_t doorbell = h.last_write_cycle();
  h.wait_jobs(8000000);
  h.model.run_all();
  report_latency(h, "doorbell during a K = 4096 GEMM",
                 measure(h, doorbell, versioned_base(kEntryWork, 0), versioned_base(kEntryWork, 1) + kVersionedSize));
  h.expect_status(step, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training GEMM job");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.finish();
}

SNR_TEST(latency_writeback, kGroupPerf, 20000000) {
  const Layout layout = common_setup(h);
  big_entries(h);
  h.mem_load(kBigIn, random_bytes(h.rng, 0x40000));
  h.mem_load(kBigVer0, random_bytes(h.rng, kBigVerSize));
  const Program train = writeback_step(layout);
  const Program infer = versioned_reader(layout);

  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
  h.env.wait_until(
      [&] {
        const auto& log = h.env.mem.aw_log();
        return !log.empty() && log.back().addr >= kBigVer1 && log.back().addr < kBigVer1 + kBigVerSize &&
               log.back().addr >= kBigVer1 + 0x8000;
      },
      4000000, "the shadow write-back");
  const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  const uint64_t doorbell = h.last_write_cycle();
  h.wait_jobs(8000000);
  // The inference job started during the write-back, ahead of the commit.
  h.model.start_job(snr::CLS_TRAIN);
  h.model.start_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_INFER);
  h.model.run_job(snr::CLS_TRAIN);
  report_latency(h, "doorbell during the shadow write-back", measure(h, doorbell, kBigVer0, kBigVer1 + kBigVerSize));
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "write-back step");
  h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "inference job");
  h.finish();
}

// The doorbell lands at offsets around the flip. The version the inference
// job reads first tells which side of the commit it started on, and the
// model is run in that order, so a job that mixed versions fails the compare.
SNR_TEST(latency_commit, kGroupPerf, 60000000) {
  const uint64_t bus_seed = h.rng();
  bool loaded = false;
  uint64_t worst = 0;
  unsigned before = 0, after = 0;

  auto run = [&](int64_t offset) -> uint64_t {
    h.reset();
    h.env.mem.reseed(bus_seed);
    h.env.axil.reseed(bus_seed + 1);
    const Layout layout = common_setup(h);
    big_entries(h);
    if (!loaded) {
      h.mem_load(kBigIn, random_bytes(h.rng, 0x40000));
      h.mem_load(kBigVer0, random_bytes(h.rng, kBigVerSize));
      loaded = true;
    }
    const Program train = writeback_step(layout);
    const Program infer = versioned_reader(layout);
    const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
    const uint64_t start = h.env.cycle();
    if (offset < 0) {
      // calibration: cycles to the training status write, just after the flip
      h.env.wait_until(
          [&] {
            const auto& log = h.env.mem.aw_log();
            return !log.empty() && log.back().addr >= kTrainRing && log.back().addr < kTrainRing + 0x100;
          },
          4000000, "the training status write");
      const uint64_t span = h.env.cycle() - start;
      h.wait_jobs(1000000);
      h.model.run_all();
      h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "calibration step");
      return span;
    }
    h.env.step(static_cast<uint64_t>(offset));
    const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
    const uint64_t doorbell = h.last_write_cycle();
    h.wait_jobs(4000000);

    const Latency l = measure(h, doorbell, kBigVer0, kBigVer1 + kBigVerSize);
    bool read_old = true;
    for (const auto& ar : h.env.mem.ar_log()) {
      if (ar.cycle >= doorbell && ar.addr >= kBigVer0 && ar.addr < kBigVer1 + kBigVerSize) {
        read_old = ar.addr < kBigVer1;
        break;
      }
    }
    if (read_old) {
      ++before;
      h.model.start_job(snr::CLS_TRAIN);
      h.model.start_job(snr::CLS_INFER);
      h.model.run_job(snr::CLS_INFER);
      h.model.run_job(snr::CLS_TRAIN);
    } else {
      ++after;
      h.model.run_all();
    }
    const std::string name = "doorbell " + std::to_string(offset) + " cycles after the training doorbell";
    report_latency(h, name, l);
    h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": step");
    h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": inference job");
    h.compare_memory(name);
    h.compare_registers(false);
    for (uint64_t page : h.env.mem.pages()) {
      std::vector<uint8_t> bytes(kPageBytes);
      h.env.mem.read(page, bytes.data(), bytes.size());
      h.model.mem.write(page, bytes.data(), bytes.size());
    }
    worst = std::max(worst, l.first_dma);
    return l.first_dma;
  };

  const int64_t flip = static_cast<int64_t>(run(-1));
  for (int64_t delta = -360; delta <= 120; delta += 60) run(std::max<int64_t>(0, flip + delta));
  std::printf("  commit window: worst first-burst latency %llu cycles, %u jobs pinned the old version, %u the new\n",
              static_cast<unsigned long long>(worst), before, after);
  h.expect(before > 0 && after > 0, "doorbells landed on both sides of the commit");
}

// One GEMM of M x N x K in one mode, measured from the op's accept to its
// response against ARRAY^2 MACs a cycle. A^T x B takes INT16 operands and
// writes INT32, the other modes take INT16 x INT8 and write INT16.
void utilization(Harness& h, unsigned mode, uint16_t m, uint16_t n, uint16_t k) {
  common_setup(h);
  big_entries(h);
  const uint32_t lines = h.build.lines();
  h.windows(0, lines, 0, 0);
  const bool atb = mode == SNR_GEMM_ATB, abt = mode == SNR_GEMM_ABT;
  const uint8_t b_fmt = atb ? SNR_FMT_INT16 : SNR_FMT_INT8;
  const uint8_t out_fmt = atb ? SNR_FMT_INT32 : SNR_FMT_INT16;
  const unsigned a_rows = atb ? k : m, a_cols = atb ? m : k;
  const unsigned b_rows = abt ? n : k, b_cols = abt ? k : n;
  const uint16_t a_lines = static_cast<uint16_t>(row_lines(a_cols, SNR_FMT_INT16));
  const uint16_t b_lines = static_cast<uint16_t>(row_lines(b_cols, b_fmt));
  const uint16_t c_lines = static_cast<uint16_t>(row_lines(n, out_fmt));
  const unsigned a_row = a_cols * 2, b_row = b_cols * fmt_bytes(b_fmt), c_row = n * fmt_bytes(out_fmt);
  // A^T x B reads A as both operands, which keeps 512 x 512 x 512 with its
  // INT32 result inside the large scratchpad.
  const bool share = atb && m == n;
  const uint32_t la = 64, lb = share ? la : la + a_rows * a_lines, lc = lb + (share ? a_rows * a_lines : b_rows * b_lines);
  h.expect(lc + uint32_t{m} * c_lines <= lines, "the GEMM fits the scratchpad");

  h.mem_load(kBigIn, random_elems(h.rng, size_t{a_rows} * a_cols, SNR_FMT_INT16, -300, 300));
  if (!share) h.mem_load(kBigIn + 0x80000, random_elems(h.rng, size_t{b_rows} * b_cols, b_fmt, -128, 127));

  Program p;
  p.load(0, kEntryBigIn, 0, a_row, a_row, static_cast<uint16_t>(a_rows), la, a_lines);
  if (!share) p.load(0, kEntryBigIn, 0x80000, b_row, b_row, static_cast<uint16_t>(b_rows), lb, b_lines);
  GemmArgs g;
  g.mode = static_cast<uint8_t>(mode);
  g.m = m;
  g.n = n;
  g.k = k;
  g.m0 = 1;
  g.out_fmt = out_fmt;
  g.out_shift = atb ? 0 : 12;
  g.a = ref(la, a_lines, SNR_FMT_INT16);
  g.b = ref(lb, b_lines, b_fmt, atb ? 0 : 1);
  g.c = ref(lc, c_lines, out_fmt);
  p.gemm(kWaitLoad, g);
  p.store(kWaitGemm, kEntryBigOut, 0, c_row, c_row, m, lc, c_lines);
  p.end();

  h.reg_write(SNR_REG_STATS_CLEAR, 1);
  const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, p, 0, kTrainImage);
  const uint64_t doorbell = h.last_write_cycle();
  h.wait_jobs(20000000);
  const uint64_t total = h.env.cycle() - doorbell;
  h.model.run_all();
  const std::string shape = std::to_string(m) + " x " + std::to_string(n) + " x " + std::to_string(k);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, shape + " GEMM job");

  const uint64_t busy = h.unit_busy(SNR_UNIT_GEMM), mac = h.stat(SNR_STAT_MAC_ACTIVE);
  const double macs = double(m) * n * k, per_cycle = double(h.build.array) * h.build.array;
  const double util = busy ? macs / (per_cycle * double(busy)) : 0.0;
  const char* names[] = {"A x B", "A^T x B", "A x B^T"};
  const std::string name = std::string(names[mode]) + " " + shape;
  std::printf("  %s: GEMM op %llu cycles, MAC-active %llu cycles, doorbell to done %llu cycles, utilization %.1f%%\n",
              name.c_str(), static_cast<unsigned long long>(busy), static_cast<unsigned long long>(mac),
              static_cast<unsigned long long>(total), 100.0 * util);
  h.note(name + " utilization " + std::to_string(100.0 * util) + "%");
  h.expect(util >= 0.85, name + ": utilization below 85%");
  h.expect(mac <= busy, "MAC-active cycles exceed the GEMM busy cycles");
  h.finish();
}

SNR_TEST(util_ab, kGroupPerf, 30000000) { utilization(h, SNR_GEMM_AB, 512, 512, 512); }
SNR_TEST(util_atb, kGroupPerf, 30000000) { utilization(h, SNR_GEMM_ATB, 512, 512, 512); }
SNR_TEST(util_abt, kGroupPerf, 30000000) { utilization(h, SNR_GEMM_ABT, 512, 512, 512); }

// INT32 outputs need two lines a row in the large build, and the output
// skid buffer must keep the array at full rate from K = 2 x ARRAY on.
SNR_TEST(util_atb_k64, kGroupPerf, 30000000) { utilization(h, SNR_GEMM_ATB, 512, 512, 64); }
SNR_TEST(util_atb_k2a, kGroupSmall, 30000000) {
  const uint16_t a = static_cast<uint16_t>(h.build.array);
  utilization(h, SNR_GEMM_ATB, 16 * a, 16 * a, 2 * a);
}

}  // namespace tb

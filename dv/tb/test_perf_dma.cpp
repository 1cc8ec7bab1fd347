#include <algorithm>
#include <cstdio>

#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kEntrySource = 6;  // scratch, 8 MiB
constexpr unsigned kEntrySink = 7;  // scratch, 8 MiB
constexpr uint64_t kSource = 0x0100'0000, kSink = 0x0200'0000;
constexpr uint32_t kRegionSize = 0x0080'0000;
constexpr unsigned kBurstLimit = 16;  // bursts in flight per direction
constexpr double kPeakBytes = 16.0;  // one 128-bit beat a cycle
constexpr double kMargin = 0.9;

constexpr unsigned kShortOps = 16;
constexpr uint32_t kShortOpBytes = 4096;

struct Shape {
  const char* name;
  uint32_t row_bytes;
  uint32_t mem_pitch;
  uint16_t rows;
  unsigned ops;  // the move is split into this many ops, one after another
};

// One op of each shape moves `total` bytes. The 2-D shapes leave a gap of
// one row between memory rows. The last shape is a run of short
// contiguous ops with nothing between them.
std::vector<Shape> shapes(uint32_t total) {
  return {
      {"contiguous", 0x8000, 0x8000, static_cast<uint16_t>(total / 0x8000), 1},
      {"rows of 64 B", 64, 128, static_cast<uint16_t>(total / 64), 1},
      {"rows of 256 B", 256, 512, static_cast<uint16_t>(total / 256), 1},
      {"rows of 4 KB", 4096, 8192, static_cast<uint16_t>(total / 4096), 1},
      {"16 ops of 4 KB", kShortOpBytes, kShortOpBytes, 1, kShortOps},
  };
}

uint16_t spad_pitch(const Shape& shape) { return static_cast<uint16_t>(row_lines(shape.row_bytes, SNR_FMT_INT8)); }

// Memory that answers every address and data beat at once and returns read
// data and write responses exactly `latency` cycles after the address or the
// last W beat.
void fixed_latency(Harness& h, unsigned latency) {
  AxiMemConfig& c = h.env.mem.config();
  c.ar_ready_pct = c.aw_ready_pct = c.w_ready_pct = 100;
  c.r_valid_pct = c.b_valid_pct = 100;
  c.r_lat_min = c.r_lat_max = latency;
  c.b_lat_min = c.b_lat_max = latency;
}

// What 16 bursts of one shape can carry over the latency, capped at one
// beat a cycle.
double burst_bound(const Shape& shape, unsigned latency) {
  const double burst = std::min<uint32_t>(shape.row_bytes, kBurstLimit * kBeatBytes);
  return std::min(kPeakBytes, kBurstLimit * burst / latency);
}

struct Setup {
  Layout layout;
  uint32_t total;
  uint32_t load_line, store_line;
};

Setup setup(Harness& h) {
  Setup s;
  s.layout = common_setup(h);
  h.expect_eq(h.tt_program(kEntrySource, SNR_TT_KIND_SCRATCH, kSource, 0, kRegionSize), SNR_TT_OK, "source entry");
  h.expect_eq(h.tt_program(kEntrySink, SNR_TT_KIND_SCRATCH, kSink, 0, kRegionSize), SNR_TT_OK, "sink entry");
  const uint32_t window = s.layout.train_limit - s.layout.train_data;
  s.total = std::min<uint32_t>(0x20000, window / 2 * SNR_LINE_BYTES) & ~uint32_t{0x7FFF};
  s.load_line = s.layout.train_data;
  s.store_line = s.load_line + s.total / SNR_LINE_BYTES;
  h.mem_load(kSource, random_bytes(h.rng, 2 * s.total));
  return s;
}

enum class Mix { kLoad, kStore, kBoth };

// Bytes a cycle of each engine, its payload over its own busy cycles.
struct Rates {
  double load = 0.0, store = 0.0;
};

Rates engine_rates(Harness& h, uint64_t load_bytes, uint64_t store_bytes) {
  const uint64_t load_busy = h.unit_busy(SNR_UNIT_LOAD), store_busy = h.unit_busy(SNR_UNIT_STORE);
  Rates r;
  r.load = load_busy ? double(load_bytes) / double(load_busy) : 0.0;
  r.store = store_busy ? double(store_bytes) / double(store_busy) : 0.0;
  return r;
}

// One job of the shape's loads, its stores, or both with no wait between
// them, so that the two engines run at once.
Rates run(Harness& h, const Setup& s, const Shape& shape, unsigned latency, Mix mix) {
  fixed_latency(h, latency);
  const uint16_t pitch = spad_pitch(shape);
  const uint32_t op_lines = shape.rows * pitch;
  const uint64_t op_span = uint64_t{shape.mem_pitch} * shape.rows;
  const uint64_t op_bytes = uint64_t{shape.row_bytes} * shape.rows;
  Program p;
  uint64_t load_bytes = 0, store_bytes = 0;
  for (unsigned op = 0; op < shape.ops; ++op) {
    if (mix != Mix::kStore) {
      p.load(0, kEntrySource, op * op_span, shape.mem_pitch, shape.row_bytes, shape.rows, s.load_line + op * op_lines,
             pitch);
      load_bytes += op_bytes;
    }
    if (mix != Mix::kLoad) {
      p.store(0, kEntrySink, op * op_span, shape.mem_pitch, shape.row_bytes, shape.rows, s.store_line + op * op_lines,
              pitch);
      store_bytes += op_bytes;
    }
  }
  p.end();

  h.reg_write(SNR_REG_STATS_CLEAR, 1);
  const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, p, s.layout.train_prog, kTrainImage, 4000000);
  h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, std::string(shape.name) + " job");
  return engine_rates(h, load_bytes, store_bytes);
}

void check_rate(Harness& h, const std::string& name, double rate, double want) {
  h.note(name + ": " + std::to_string(rate) + " bytes/cycle");
  h.expect(rate >= want, name + ": " + std::to_string(rate) + " bytes/cycle, below " + std::to_string(want));
}

void report(Harness& h, Mix mix) {
  const Setup s = setup(h);
  if (mix != Mix::kLoad) {
    // Fill the store source from memory first, outside the measurement.
    fixed_latency(h, 50);
    Program fill;
    fill.load(0, kEntrySource, s.total, SNR_LINE_BYTES, SNR_LINE_BYTES, static_cast<uint16_t>(s.total / SNR_LINE_BYTES),
              s.store_line, 1);
    fill.end();
    run_program(h, SNR_CLASS_TRAIN, fill, s.layout.train_prog, kTrainImage, 4000000);
  }
  for (const unsigned latency : {50u, 200u}) {
    for (const Shape& shape : shapes(s.total)) {
      const Rates rate = run(h, s, shape, latency, mix);
      const double bound = burst_bound(shape, latency);
      const std::string name = std::string(shape.name) + ", latency " + std::to_string(latency);
      if (mix != Mix::kStore) {
        std::printf("  load%s, %s: %.2f bytes/cycle (16-burst bound %.2f)\n", mix == Mix::kBoth ? " beside a store" : "",
                    name.c_str(), rate.load, bound);
        check_rate(h, "load, " + name, rate.load, kMargin * bound);
      }
      if (mix != Mix::kLoad) {
        std::printf("  store%s, %s: %.2f bytes/cycle (16-burst bound %.2f)\n", mix == Mix::kBoth ? " beside a load" : "",
                    name.c_str(), rate.store, bound);
        check_rate(h, "store, " + name, rate.store, kMargin * bound);
      }
    }
  }
  h.finish();
}

// A contiguous load and then a store under a GEMM that the wait masks let
// run at the same time. The GEMM reads two scratchpad lines and writes one
// in most cycles, so the DMA meets bank conflicts on both of its ports.
void beside_gemm(Harness& h) {
  const Setup s = setup(h);
  const Shape shape = shapes(s.total).front();
  const uint16_t size = static_cast<uint16_t>(h.build.array * 8);
  const uint16_t a_lines = static_cast<uint16_t>(row_lines(size, SNR_FMT_INT16));
  const uint16_t b_lines = static_cast<uint16_t>(row_lines(size, SNR_FMT_INT8));
  const uint32_t la = s.store_line + s.total / SNR_LINE_BYTES, lb = la + size * a_lines, lc = lb + size * b_lines;
  const uint64_t a_offset = 4 * uint64_t{s.total}, b_offset = a_offset + uint64_t{size} * size * 2;
  h.mem_load(kSource + a_offset, random_elems(h.rng, size_t{size} * size, SNR_FMT_INT16, -300, 300));
  h.mem_load(kSource + b_offset, random_elems(h.rng, size_t{size} * size, SNR_FMT_INT8, -128, 127));

  fixed_latency(h, 50);
  Program fill;
  fill.load(0, kEntrySource, s.total, SNR_LINE_BYTES, SNR_LINE_BYTES, static_cast<uint16_t>(s.total / SNR_LINE_BYTES),
            s.store_line, 1);
  fill.load(0, kEntrySource, a_offset, size * 2, size * 2, size, la, a_lines);
  fill.load(0, kEntrySource, b_offset, size, size, size, lb, b_lines);
  fill.end();
  run_program(h, SNR_CLASS_TRAIN, fill, s.layout.train_prog, kTrainImage, 4000000);

  for (const unsigned latency : {50u, 200u}) {
    fixed_latency(h, latency);
    GemmArgs g;
    g.mode = SNR_GEMM_AB;
    g.m = g.n = g.k = size;
    g.m0 = 1;
    g.out_fmt = SNR_FMT_INT16;
    g.out_shift = 12;
    g.a = ref(la, a_lines, SNR_FMT_INT16);
    g.b = ref(lb, b_lines, SNR_FMT_INT8, 1);
    g.c = ref(lc, a_lines, SNR_FMT_INT16);
    const uint16_t pitch = spad_pitch(shape);
    Program p;
    p.gemm(0, g);
    p.load(0, kEntrySource, 0, shape.mem_pitch, shape.row_bytes, shape.rows, s.load_line, pitch);
    p.store(0, kEntrySink, 0, shape.mem_pitch, shape.row_bytes, shape.rows, s.store_line, pitch);
    p.end();

    h.reg_write(SNR_REG_STATS_CLEAR, 1);
    const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, p, s.layout.train_prog, kTrainImage, 4000000);
    h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "DMA beside a GEMM");
    const Rates rate = engine_rates(h, s.total, s.total);
    const uint64_t gemm = h.unit_busy(SNR_UNIT_GEMM);
    std::printf("  load and store beside a %u^3 GEMM, latency %u: load %.2f, store %.2f bytes/cycle, GEMM busy %llu cycles\n",
                size, latency, rate.load, rate.store, static_cast<unsigned long long>(gemm));
    const std::string name = "beside a GEMM, latency " + std::to_string(latency);
    check_rate(h, "load " + name, rate.load, kMargin * kPeakBytes);
    check_rate(h, "store " + name, rate.store, kMargin * kPeakBytes);
  }
  h.finish();
}

}  // namespace

SNR_TEST(perf_dma_beside_gemm, kGroupPerf, 40000000) { beside_gemm(h); }

// A training store streams with 16 writes open and slow write responses
// while inference jobs stop it again and again, so most stops find store
// bursts queued for an AW slot. Its rows cross 4 KB inside lines. The
// stopped and resumed store must write what an unstopped one writes.
SNR_TEST(preempt_streamed_store, kGroupSmall | kGroupLarge, 12000000) {
  const Layout layout = common_setup(h);
  const uint16_t rows = 40, spad_pitch = 16;
  const uint32_t row_bytes = 1000, pitch = 1008;
  const uint64_t dst = 0xF80;
  h.mem_load(kScratch0, random_bytes(h.rng, uint64_t{rows} * spad_pitch * SNR_LINE_BYTES));

  Program p;
  p.load(0, kEntryIn, 0, spad_pitch * SNR_LINE_BYTES, spad_pitch * SNR_LINE_BYTES, rows, layout.train_data,
         spad_pitch);
  p.store(kWaitLoad, kEntryOut, dst, pitch, row_bytes, rows, layout.train_data, spad_pitch);
  p.end();
  Program small;
  small.load(0, kEntryIn, 0x40000, 64, 64, 2, layout.infer_data, 1);
  small.store(kWaitLoad, kEntryOut, 0x40000, 64, 64, 2, layout.infer_data, 1);
  small.end();
  h.mem_load(kScratch0 + 0x40000, random_bytes(h.rng, 128));
  h.mem_load(kInferImage, small.image());

  fixed_latency(h, 50);
  h.env.mem.config().b_lat_min = h.env.mem.config().b_lat_max = 300;
  auto store_bursts = [&] {
    unsigned count = 0;
    for (const auto& aw : h.env.mem.aw_log()) count += aw.addr >= kScratch1 + dst && aw.addr < kScratch1 + 0x10000;
    return count;
  };
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return store_bursts() >= 16; }, 400000, "the training store");
  unsigned jobs = 0;
  while (jobs < 12 && (h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_ACTIVE)) {
    h.submit(SNR_CLASS_INFER, descriptor(layout.infer_prog, static_cast<uint16_t>(small.size()), kInferImage, false));
    ++jobs;
    h.env.wait_until(
        [&] {
          return (h.reg_read(SNR_REG_STATE) & SNR_STATE_INFER_ACTIVE) == 0 &&
                 h.head(SNR_CLASS_INFER) == h.tail(SNR_CLASS_INFER);
        },
        400000, "the inference job");
    h.model.start_job(snr::CLS_INFER);
    h.model.run_job(snr::CLS_INFER);
    h.env.step(h.rng() % 200);
  }
  h.wait_jobs(4000000);
  h.model.run_all();
  h.note(std::to_string(jobs) + " inference jobs ran during the training store");
  h.expect(jobs >= 4, "at least four inference jobs landed during the training store");
  h.expect_status(step, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training store job");
  h.finish();
}
SNR_TEST(perf_dma_load, kGroupPerf, 40000000) { report(h, Mix::kLoad); }
SNR_TEST(perf_dma_store, kGroupPerf, 40000000) { report(h, Mix::kStore); }
SNR_TEST(perf_dma_both, kGroupPerf, 40000000) { report(h, Mix::kBoth); }

}  // namespace tb

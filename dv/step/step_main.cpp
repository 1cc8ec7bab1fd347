#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "snr_model.h"
#include "step_case.h"
#include "step_program.h"

using namespace snr;
using namespace step;

namespace {

struct Options {
  std::string mode;
  std::string case_dir;
  std::string out = ".";
  std::string build = "large";
  unsigned steps = 1;
  unsigned micro_batches = 2;
  uint64_t seed = 1;
  bool headroom = false;
  Hyper hyper;
  bool listing = false;
};

unsigned passes = 0, failures = 0;

void check(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what.c_str());
  (ok ? passes : failures)++;
}

// HOST
// Everything goes through the register interface the way a driver would
// program the block: memory images, tensor table, ring, windows, config.
class Host {
 public:
  Host(Model& model, const StepImage& image) : m_(model), im_(image) {}

  void write(uint32_t offset, uint32_t value) {
    if (m_.reg_write(offset, value).slverr) throw std::runtime_error("register write answered SLVERR");
  }
  uint32_t read(uint32_t offset) { return m_.reg_read(offset).data; }
  uint64_t read64(uint32_t lo) { return read(lo) | (uint64_t(read(lo + 4)) << 32); }

  void setup() {
    for (const Segment& s : im_.memory) m_.mem.write(s.addr, s.bytes.data(), s.bytes.size());
    write(reg::TRAIN_RING + reg::RING_BASE_LO, uint32_t(im_.ring_base));
    write(reg::TRAIN_RING + reg::RING_BASE_HI, uint32_t(im_.ring_base >> 32));
    write(reg::TRAIN_RING + reg::RING_SIZE, im_.ring_log2);
    write(reg::CFG_TWIN_BASE, im_.plan.win_base);
    write(reg::CFG_TWIN_LIMIT, im_.plan.win_limit);
    write(reg::INF_WIN_BASE, im_.plan.inf_base);
    write(reg::INF_WIN_LIMIT, im_.plan.inf_limit);
    write(reg::CFG_LR, im_.hyper.lr);
    write(reg::CFG_MU, im_.hyper.mu);
    write(reg::CFG_GSCALE, im_.hyper.gscale);
    write(reg::IRQ_ENABLE, 0xF);
    for (const EntrySetup& e : im_.entries) {
      write(reg::TT_INDEX, e.index);
      write(reg::TT_BASE0_LO, uint32_t(e.base0));
      write(reg::TT_BASE0_HI, uint32_t(e.base0 >> 32));
      write(reg::TT_BASE1_LO, uint32_t(e.base1));
      write(reg::TT_BASE1_HI, uint32_t(e.base1 >> 32));
      write(reg::TT_SIZE, e.size);
      write(reg::TT_CMD, e.kind);
      if (read(reg::TT_STATUS) != TT_OK) throw std::runtime_error("tensor entry " + std::to_string(e.index) + " rejected");
    }
  }

  // Writes the step's inputs and descriptor and rings the doorbell.
  uint64_t post(unsigned step_index, const Case& c) {
    std::vector<uint8_t> in = step_inputs(c, im_, step_index);
    m_.mem.write(im_.input_addr, in.data(), in.size());
    const uint32_t tail = read(reg::TRAIN_RING + reg::RING_TAIL);
    const uint32_t slots = 1u << im_.ring_log2;
    const uint64_t slot = im_.ring_base + uint64_t(tail & (slots - 1)) * 64;
    auto bytes = encode(im_.descriptor);
    m_.mem.write(slot, bytes.data(), bytes.size());
    write(reg::TRAIN_RING + reg::RING_TAIL, (tail + 1) & (2 * slots - 1));
    return slot;
  }

  uint64_t committed() { return read64(reg::TT_COMMITTED_LO); }

  std::vector<uint8_t> region(unsigned entry, size_t bytes) {
    return m_.mem.read(committed_base(im_, entry, committed()), bytes);
  }

  std::vector<int32_t> accumulator(const ParamSlot& p) {
    std::vector<int32_t> out(p.count());
    if (p.acc_in_spad)
      std::memcpy(out.data(), &m_.spad[size_t(p.acc_line) * kLineBytes], out.size() * 4);
    else
      m_.mem.read(p.acc_addr, out.data(), out.size() * 4);
    return out;
  }

 private:
  Model& m_;
  const StepImage& im_;
};

// OP-LEVEL EXECUTION
// Runs a started training job op by op with units working side by side. Each
// unit takes its ops in issue order and advances by random numbers of work
// units, and an op issues only when its wait mask allows. A missing wait bit
// lets a reader see a half-written buffer, and the result then differs from
// the atomic run.
struct UnitOp {
  OpLine line;
  uint32_t next = 0;
  uint32_t units = 0;
  std::array<int8_t, kNumTables> bank{{-1, -1, -1, -1}};
  uint64_t seq = 0;
};

struct Headroom {
  int64_t peak = 0;
  int64_t limit = 1;
  unsigned saturated = 0;
};

bool run_ops(Model& m, std::mt19937_64* rng, std::map<std::string, Headroom>* headroom, const StepImage& im,
             std::string* error) {
  Job& job = m.job[CLS_TRAIN];
  std::array<std::vector<UnitOp>, kNumUnits> queue;
  std::array<uint64_t, kNumUnits> issued{}, completed{};
  uint32_t pc = 0;
  bool fetch_done = false;

  auto record = [&](const OpLine& line, const OpResult& r, uint32_t pc_of) {
    if (!headroom) return;
    const std::string note = im.notes[pc_of % im.notes.size()];
    if (r.sat) (*headroom)[note].saturated++;
    auto scan = [&](const std::string& name, const Ref& ref, uint32_t rows, uint32_t cols) {
      Headroom& h = (*headroom)[name];
      const unsigned size = ref.fmt == FMT_INT8 ? 1 : ref.fmt == FMT_INT16 ? 2 : 4;
      h.limit = (int64_t(1) << (8 * size - 1)) - 1;
      for (uint32_t row = 0; row < rows; row++) {
        const uint8_t* p = &m.spad[(uint64_t(ref.line) + uint64_t(row) * ref.pitch) * kLineBytes];
        for (uint32_t col = 0; col < cols; col++) {
          int64_t v = 0;
          for (unsigned b = 0; b < size; b++) v |= int64_t(p[size * col + b]) << (8 * b);
          v = (v << (64 - 8 * size)) >> (64 - 8 * size);
          h.peak = std::max(h.peak, v < 0 ? -v : v);
        }
      }
    };
    if (line[0] == OPC_GEMM) {
      GemmOp op = decode_gemm(line.data());
      scan(note, op.c, op.m, op.n);
    } else if (line[0] == OPC_VEC) {
      VecOp op = decode_vec(line.data());
      if (op.hdr.subop == VEC_TLOAD) return;
      scan(note, op.r[3], op.rows, op.cols);
      if (op.hdr.subop == VEC_LN_FWD || op.hdr.subop == VEC_GELU) scan(note + ", second output", op.r[4], op.rows, op.cols);
    }
  };

  while (true) {
    // sequencer: LOOP ops at once, unit ops when their wait mask allows
    bool progressed = false;
    while (!fetch_done) {
      const uint64_t line_no = uint64_t(job.desc.prog_line) + pc;
      OpLine line;
      std::memcpy(line.data(), &m.spad[line_no * kLineBytes], kLineBytes);
      if (line[0] == OPC_LOOP) {
        LoopOp op = decode_loop(line.data());
        for (unsigned i = 0; i < kNumArgs; i++) job.args[i] += uint32_t(op.step[i]);
        const unsigned c = op.hdr.subop & 1;
        if (!job.loop_busy[c]) {
          job.loop_value[c] = op.count - 1u;
          job.loop_busy[c] = true;
        }
        if (job.loop_value[c] == 0) {
          job.loop_busy[c] = false;
          pc++;
        } else {
          job.loop_value[c]--;
          pc = op.target;
        }
        progressed = true;
        continue;
      }
      if (line[0] == OPC_COMMIT || line[0] == OPC_END) {
        bool idle = true;
        for (unsigned u = 0; u < kNumUnits; u++) idle = idle && queue[u].empty();
        if (idle) fetch_done = true;
        break;
      }
      bool ready = true;
      for (unsigned u = 0; u < kNumUnits; u++)
        if ((line[1] >> u) & 1) ready = ready && completed[u] == issued[u];
      const unsigned unit = op_unit(line.data());
      if (unit >= kNumUnits) {
        throw std::runtime_error("step program: op without a unit at line " + std::to_string(line_no));
      }
      const size_t held = unit == UNIT_LOAD || unit == UNIT_STORE ? 2 : 1;
      if (!ready || queue[unit].size() >= held) break;
      bool any_busy = false;
      for (unsigned v = 0; v < kNumUnits; v++) any_busy = any_busy || !queue[v].empty();
      if (rng && any_busy && (*rng)() % 3 == 0) break;  // fetch hesitates now and then
      UnitOp op;
      if (line[0] == OPC_DMA) {
        DmaOp d = decode_dma(line.data());
        if (d.mflags & DMA_MF_ARG) d.mem_offset += uint64_t(int64_t(int32_t(job.args[d.arg])));
        op.line = encode(d);
        std::memcpy(op.line.data() + 32, line.data() + 32, 32);
      } else {
        op.line = line;
      }
      op.units = m.op_units(op.line.data());
      op.seq = pc;
      queue[unit].push_back(op);
      issued[unit]++;
      pc++;
      progressed = true;
    }
    if (fetch_done) break;

    // units: advance one unit's head op
    std::vector<unsigned> busy;
    for (unsigned u = 0; u < kNumUnits; u++)
      if (!queue[u].empty()) busy.push_back(u);
    if (busy.empty()) {
      if (!progressed) {
        *error = "sequencer stalled at op " + std::to_string(pc);
        return false;
      }
      continue;
    }
    const unsigned u = busy[rng ? (*rng)() % busy.size() : 0];
    UnitOp& op = queue[u].front();
    OpOptions o;
    o.first_unit = op.next;
    o.max_units = rng ? uint32_t(1 + (*rng)() % 3) : 0xFFFFFFFF;
    o.bank = op.bank;
    OpResult r = m.exec_op(op.line, CLS_TRAIN, job.win_base, job.win_limit, o);
    if (!r.ok()) {
      *error = "op " + std::to_string(op.seq) + " (" + im.notes[op.seq % im.notes.size()] + ") failed with code " +
               std::to_string(r.err);
      return false;
    }
    for (unsigned t = 0; t < kNumTables; t++)
      if (op.bank[t] < 0) op.bank[t] = r.bank[t];
    op.next = r.next;
    if (op.next >= op.units) {
      record(op.line, r, uint32_t(op.seq));
      queue[u].erase(queue[u].begin());
      completed[u]++;
    }
  }
  return true;
}

// COMMON SETUP
struct Bench {
  Case c;
  StepImage image;
  Model model;
  Host host;
  Bench(const Options& o, const Build& build)
      : c(load_case(o.case_dir)),
        image(build_step(c, default_plan(build, c.shape, o.micro_batches), o.hyper)),
        model(build),
        host(model, image) {
    host.setup();
  }
};

Build build_of(const std::string& name) {
  if (name == "large") return kLargeBuild;
  if (name == "small") return kSmallBuild;
  throw std::runtime_error("unknown build " + name);
}

void describe(const StepImage& im) {
  const Plan& p = im.plan;
  std::printf("program: %zu op lines, %u ops per step; data: at most %u lines live, up to line %u; window %u lines (%u KiB)\n",
              im.program.size(), im.dynamic_ops, im.live_lines, im.prog_line + uint32_t(im.program.size()) + im.data_lines,
              p.win_limit - p.win_base, (p.win_limit - p.win_base) * kLineBytes / 1024);
  std::printf("plan: T %u D %u, %u micro-batches, rows %u, ffn %u, queries %u, keys %u, %s\n", im.shape.t,
              im.shape.d, p.micro_batches, p.row_chunk, p.ffn_chunk, p.query_chunk, p.key_chunk,
              p.resident ? "resident working copies and accumulators" : "everything streamed");
  const Estimate& e = im.estimate;
  auto pct = [&](uint64_t part) { return e.cycles ? 100.0 * double(part) / double(e.cycles) : 0.0; };
  std::printf("cost model: %llu cycles a step, busy load %.1f%%, GEMM %.1f%%, vector %.1f%%, optimizer %.1f%%, "
              "store %.1f%%, MAC active %.1f%%\n",
              (unsigned long long)e.cycles, pct(e.busy[UNIT_LOAD]), pct(e.busy[UNIT_GEMM]), pct(e.busy[UNIT_VEC]),
              pct(e.busy[UNIT_OPT]), pct(e.busy[UNIT_STORE]), pct(e.mac));
  std::printf("cost model: loads %u ops, %llu bytes; stores %u ops, %llu bytes\n", e.load_ops,
              (unsigned long long)e.load_bytes, e.store_ops, (unsigned long long)e.store_bytes);
  std::printf("cost model: critical path load %.1f%%, GEMM %.1f%%, vector %.1f%%, optimizer %.1f%%, store %.1f%%, "
              "in-order issue %.1f%%\n",
              pct(e.path[UNIT_LOAD]), pct(e.path[UNIT_GEMM]), pct(e.path[UNIT_VEC]), pct(e.path[UNIT_OPT]),
              pct(e.path[UNIT_STORE]), pct(e.path[kNumUnits]));
}

StatusWord run_step(Bench& b, unsigned step_index) {
  const uint64_t slot = b.host.post(step_index, b.c);
  b.model.run_all();
  return StatusWord::unpack(b.model.mem.read32(slot + 56));
}

std::vector<std::vector<uint8_t>> masters(Bench& b) {
  std::vector<std::vector<uint8_t>> out;
  for (const ParamSlot& p : b.image.params) out.push_back(b.host.region(p.master_entry, p.count() * 4));
  return out;
}

// MODES
int mode_run(const Options& o) {
  Bench b(o, build_of(o.build));
  describe(b.image);
  auto before = masters(b);
  StatusWord sw = run_step(b, 0);
  check(sw.outcome == OUT_COMMITTED, "step ends committed (status " + std::to_string(sw.pack()) + ")");
  const uint64_t loss = b.host.read64(reg::LOSS_LO);
  const uint32_t flags = b.host.read(reg::STEP_FLAGS);
  check(loss != 0 && !(flags & SF_LOSS_SAT), "loss is finite and not zero (" + std::to_string(double(loss) / 4294967296.0) + ")");
  check(flags == 0, "no step flag set (" + std::to_string(flags) + ")");
  auto after = masters(b);
  for (size_t i = 0; i < after.size(); i++) check(after[i] != before[i], "parameters changed: " + b.image.params[i].name);

  // The same step again with units interleaved at random on a second model,
  // then once more with every wait mask cleared, which must go wrong, or the
  // interleaving could not have caught a missing bit.
  auto interleaved = [&](const StepImage& im, uint64_t seed) {
    Model other(build_of(o.build));
    Host host(other, im);
    host.setup();
    host.post(0, b.c);
    other.start_job(CLS_TRAIN);
    std::mt19937_64 rng(seed);
    std::string error;
    if (!run_ops(other, &rng, nullptr, im, &error)) {
      std::printf("  %s\n", error.c_str());
      return false;
    }
    bool same = other.spad == b.model.spad && other.step.loss == b.model.step.loss &&
                other.step.norm == b.model.step.norm && other.step.flags_word() == b.model.step.flags_word();
    for (const EntrySetup& e : im.entries) {
      const unsigned regions = e.kind == TT_KIND_VERSIONED ? 2 : 1;
      for (unsigned k = 0; k < regions && same; k++) {
        const uint64_t base = k ? e.base1 : e.base0;
        same = other.mem.read(base, e.size) == b.model.mem.read(base, e.size);
      }
    }
    return same;
  };
  for (unsigned trial = 0; trial < 2; trial++)
    check(interleaved(b.image, o.seed + trial), "interleaved units give the same scratchpad, memory and registers (seed " +
                                                    std::to_string(o.seed + trial) + ")");
  // Copies of the image with some wait bits cleared in every op line.
  auto without = [&](uint8_t bits) {
    StepImage im = b.image;
    for (OpLine& line : im.program) line[1] &= uint8_t(~bits);
    for (Segment& s : im.memory)
      if (s.addr == im.prog_addr)
        for (size_t i = 0; i < im.program.size(); i++) s.bytes[i * kLineBytes + 1] = im.program[i][1];
    return im;
  };
  const StepImage loose = without(0xFF);
  check(!interleaved(loose, o.seed), "the same run without wait masks differs");

  // The model's hazard check, which would stop the first run, must also
  // find the conflicts that the load and store bits carry.
  auto hazards = [&](const StepImage& im) {
    Model other(build_of(o.build));
    std::vector<Hazard> log;
    other.hazard_log = &log;
    Host host(other, im);
    host.setup();
    host.post(0, b.c);
    other.run_all();
    return log.size();
  };
  check(hazards(b.image) == 0, "the model finds no program hazard");
  for (unsigned unit : {UNIT_LOAD, UNIT_STORE}) {
    const size_t found = hazards(without(uint8_t(1u << unit)));
    check(found > 0, std::string("the model finds hazards without the ") + unit_name(unit) + " bit (" +
                         std::to_string(found) + ")");
  }
  return failures ? 1 : 0;
}

int mode_grad(const Options& o) {
  Bench b(o, build_of(o.build));
  describe(b.image);
  if (o.headroom) {
    // op-level run of the same step, to see how close each result comes to its format limit
    b.host.post(0, b.c);
    b.model.start_job(CLS_TRAIN);
    std::map<std::string, Headroom> h;
    std::string error;
    if (!run_ops(b.model, nullptr, &h, b.image, &error)) throw std::runtime_error(error);
    for (const auto& kv : h) {
      if (kv.second.limit <= 1 && !kv.second.saturated) continue;
      const double use = double(kv.second.peak) / double(kv.second.limit);
      std::printf("  %-34s peak %6.3f of range, %.1f bits spare%s\n", kv.first.c_str(), use,
                  use > 0 ? -std::log2(use) : 99.0, kv.second.saturated ? "  SATURATED" : "");
    }
    return 0;
  }
  StatusWord sw = run_step(b, 0);
  check(sw.outcome == OUT_COMMITTED, "step ends committed");
  const uint64_t loss = b.host.read64(reg::LOSS_LO);

  std::ofstream meta(o.out + "/grad_meta.txt");
  meta.precision(17);
  meta << "case " << o.case_dir << "\n";
  meta << "micro_batches " << b.image.plan.micro_batches << "\n";
  meta << "sequences";
  for (unsigned mb = 0; mb < b.image.plan.micro_batches; mb++) meta << " " << mb % b.c.sequences;
  meta << "\n";
  meta << "loss_scale " << double(b.image.hyper.loss_scale) / 65536.0 << "\n";
  meta << "eps " << 1.0 / 65536.0 << "\n";
  meta << "loss " << double(loss) / 4294967296.0 << "\n";
  for (const ParamSlot& p : b.image.params) {
    std::vector<int32_t> acc = b.host.accumulator(p);
    std::vector<double> real(acc.size());
    for (size_t i = 0; i < acc.size(); i++) real[i] = std::ldexp(double(acc[i]), -p.grad_frac);
    npy_write(o.out + "/grad_" + p.name + ".npy", real, {p.rows, p.cols});
    meta << "grad " << p.name << " " << p.grad_frac << "\n";
  }
  std::printf("hardware gradients written to %s\n", o.out.c_str());
  return failures ? 1 : 0;
}

int mode_train(const Options& o) {
  Bench b(o, build_of(o.build));
  describe(b.image);
  std::ofstream log(o.out + "/train.log");
  log << "# step outcome loss norm, then per tensor: name master momentum working checksums\n";
  std::vector<double> losses;
  for (unsigned s = 0; s < o.steps; s++) {
    StatusWord sw = run_step(b, s);
    const uint64_t loss = b.host.read64(reg::LOSS_LO);
    const uint64_t norm = b.host.read64(reg::NORM_LO);
    losses.push_back(double(loss) / 4294967296.0);
    std::ostringstream line;
    line << s << " " << unsigned(sw.outcome) << " " << loss << " " << norm;
    for (const ParamSlot& p : b.image.params) {
      auto w = b.host.region(p.master_entry, p.count() * 4);
      auto v = b.host.region(p.momentum_entry, p.count() * 4);
      auto wc = b.host.region(p.working_entry, p.count() * 2);
      char buf[96];
      std::snprintf(buf, sizeof buf, " %s %016llx %016llx %016llx", p.name.c_str(),
                    (unsigned long long)checksum(w.data(), w.size()), (unsigned long long)checksum(v.data(), v.size()),
                    (unsigned long long)checksum(wc.data(), wc.size()));
      line << buf;
    }
    log << line.str() << "\n";
    std::printf("step %2u  %s  loss %12.3f  norm %.4g\n", s, sw.outcome == OUT_COMMITTED ? "committed" : "NOT COMMITTED",
                losses.back(), double(norm) / 4294967296.0);
    check(sw.outcome == OUT_COMMITTED, "step " + std::to_string(s) + " ends committed");
  }
  // Steps s and s + 2 see the same sequences, so compare like with like.
  const size_t period = std::max<size_t>(1, b.c.sequences / b.image.plan.micro_batches);
  if (losses.size() >= 2 * period) {
    double head = 0, tail = 0;
    for (size_t i = 0; i < period; i++) {
      head += losses[i];
      tail += losses[losses.size() - period + i];
    }
    std::printf("loss over the first and last %zu steps: %.3f -> %.3f (%.1f%%)\n", period, head, tail,
                100.0 * (tail - head) / head);
    check(tail < head, "loss decreases on the copy task");
  }
  return failures ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  o.hyper = default_hyper();
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s run|grad|train|plan --case DIR [--build large|small] [--out DIR] [--steps N]\n", argv[0]);
    return 2;
  }
  o.mode = argv[1];
  for (int i = 2; i < argc; i++) {
    std::string a = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) throw std::runtime_error(a + " needs a value");
      return argv[++i];
    };
    if (a == "--case") o.case_dir = value();
    else if (a == "--out") o.out = value();
    else if (a == "--build") o.build = value();
    else if (a == "--steps") o.steps = unsigned(std::stoul(value()));
    else if (a == "--micro-batches") o.micro_batches = unsigned(std::stoul(value()));
    else if (a == "--seed") o.seed = std::stoull(value());
    else if (a == "--headroom") o.headroom = true;
    else if (a == "--lr") o.hyper.lr = uint32_t(std::stoul(value()));
    else if (a == "--mu") o.hyper.mu = uint32_t(std::stoul(value()));
    else if (a == "--gscale") o.hyper.gscale = uint32_t(std::stoul(value()));
    else if (a == "--listing") o.listing = true;
    else {
      std::fprintf(stderr, "unknown argument %s\n", a.c_str());
      return 2;
    }
  }
  int status = 0;
  try {
    if (o.mode == "plan") {
      Case c = load_case(o.case_dir);
      StepImage im = build_step(c, default_plan(build_of(o.build), c.shape, o.micro_batches), o.hyper);
      describe(im);
      // DMA bytes by op note, for the op lines as written (loop bodies once)
      std::map<std::string, std::pair<unsigned, uint64_t>> bytes;
      for (size_t i = 0; i < im.program.size(); i++) {
        if (im.program[i][0] != OPC_DMA) continue;
        DmaOp op = decode_dma(im.program[i].data());
        auto& b = bytes[im.notes[i]];
        b.first++;
        b.second += 16ull * op.rows * ((op.row_bytes + 15) / 16);
      }
      for (const auto& kv : bytes)
        std::printf("  %-36s %4u ops %9llu bytes\n", kv.first.c_str(), kv.second.first, (unsigned long long)kv.second.second);
      return 0;
    }
    if (o.listing) {
      Case c = load_case(o.case_dir);
      StepImage im = build_step(c, default_plan(build_of(o.build), c.shape, o.micro_batches), o.hyper);
      std::fputs(listing(im).c_str(), stdout);
      return 0;
    }
    if (o.mode == "run")
      status = mode_run(o);
    else if (o.mode == "grad")
      status = mode_grad(o);
    else if (o.mode == "train")
      status = mode_train(o);
    else {
      std::fprintf(stderr, "unknown mode %s\n", o.mode.c_str());
      return 2;
    }
  } catch (const std::exception& e) {
    check(false, e.what());
    status = 1;
  }
  std::printf("%u passed, %u failed\n", passes, failures);
  return status;
}

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_gemm.h"
#include "snr_model.h"
#include "spad_model.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

#ifndef TB_ARRAY
#define TB_ARRAY 8
#endif

namespace {

using Op = snr::GemmOp;
using snr::Ref;

constexpr int kArray = TB_ARRAY;
const snr::Build kBuild = kArray == 32 ? snr::kLargeBuild : snr::kSmallBuild;
constexpr int kLines = kArray == 32 ? 32768 : 4096;
constexpr int kModeAB = snr::GEMM_AB, kModeATB = snr::GEMM_ATB, kModeABT = snr::GEMM_ABT;

int elem_bytes(int fmt) { return 1 << fmt; }
int lines_per_row(int cols, int fmt) { return (cols * elem_bytes(fmt) + 63) / 64; }
constexpr int kRspDone = 0, kRspStopped = 1, kRspError = 2;
constexpr int kErrBadOp = 1, kErrWindow = 2;

int g_failures = 0;
int g_ops_passed = 0;
int g_ops_failed = 0;

// Counts one checked op as passed or failed by the failures it added.
class OpScope {
 public:
  OpScope() : before_(g_failures) {}
  ~OpScope() { (g_failures == before_ ? g_ops_passed : g_ops_failed)++; }

 private:
  int before_;
};

// Coverage of the random tests, printed at the end.
struct Tally {
  int stopped = 0;
  int stopped_first = 0;  // stopped before the first tile
  int saturated = 0;
  int ops_by_mode[3] = {0, 0, 0};
  int out_fmt[3] = {0, 0, 0};
  uint64_t toggles_inside = 0;  // most changes of one column inside N
} g_tally;

#define CHECK(cond, ...)                         \
  do {                                           \
    if (!(cond)) {                               \
      std::printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      std::printf(__VA_ARGS__);                  \
      std::printf("\n");                         \
      g_failures++;                              \
    }                                            \
  } while (0)

struct OpResult {
  int status = -1;
  uint32_t next = 0;
  int err = 0;
  bool sat = false;
  uint64_t cycles = 0;
  uint64_t tiles_done = 0;
  uint64_t mac_cycles = 0;
  uint64_t requests = 0;
  bool timeout = false;
};

class Harness {
 public:
  explicit Harness(VerilatedContext* ctx, uint64_t seed)
      : ctx_(ctx), top_(new Vtb_gemm(ctx)), sp(kLines, 3, seed ^ 0x5eed), rng(seed) {
    write_count_.assign(sp.mem.size(), 0);
    ok_a_.assign(kLines, false);
    ok_b_.assign(kLines, false);
    ok_c_.assign(kLines, false);
    // Reset falls after time zero, so the asynchronous reset sees an edge.
    top_->clk = 0;
    top_->rst_n = 1;
    use_rtl_spad(false);
    idle_inputs();
    top_->eval();
    ctx_->timeInc(1);
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) step();
    top_->rst_n = 1;
  }

  ~Harness() {
    top_->final();
#if VM_TRACE
    if (trace_) trace_->close();
#endif
  }

#if VM_TRACE
  void open_trace(const char* path) {
    ctx_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    trace_->open(path);
  }
  VerilatedVcdC* trace_ = nullptr;
#endif

  // One clock cycle: responses and op inputs, then grants, then the edge.
  void step() {
    if (!rtl_spad_) {
      std::array<uint32_t, 16> data{};
      const bool a_rsp = sp.response(spad::Model::kPortA, cycle_, data);
      set_line(top_->model_a_rsp_data, a_rsp ? data : junk());
      top_->model_a_rsp_valid = a_rsp;
      const bool b_rsp = sp.response(spad::Model::kPortB, cycle_, data);
      set_line(top_->model_b_rsp_data, b_rsp ? data : junk());
      top_->model_b_rsp_valid = b_rsp;
    }
    top_->eval();

    std::array<spad::Request, 3> req;
    req[0] = {bool(top_->a_req_valid), top_->a_req_line, bool(top_->a_req_write), 0, nullptr};
    req[1] = {bool(top_->b_req_valid), top_->b_req_line, bool(top_->b_req_write), 0, nullptr};
    req[2] = {bool(top_->w_req_valid), top_->w_req_line, bool(top_->w_req_write), top_->w_req_mask,
              &top_->w_req_data[0]};
    if (!top_->rst_n) {
      CHECK(!req[0].valid && !req[1].valid && !req[2].valid && !top_->rsp_valid,
            "request or response during reset");
    }
    monitor(req);
    if (!rtl_spad_) {
      const auto ready = sp.arbitrate(cycle_, req);
      top_->model_a_ready = ready[0];
      top_->model_b_ready = ready[1];
      top_->model_w_ready = ready[2];
      top_->eval();
    }
    const bool ready[3] = {bool(top_->a_req_ready), bool(top_->b_req_ready), bool(top_->w_req_ready)};

    if (req[2].valid && ready[2])
      for (int byte = 0; byte < 64; byte++)
        if ((req[2].mask >> byte) & 1) write_count_[size_t(req[2].line) * 64 + byte]++;
    for (int p = 0; p < 3; p++)
      if (req[p].valid && ready[p]) requests_++;
    if (top_->op_valid && top_->op_ready) accepted_ = true;
    if (top_->rsp_valid) {
      rsp_seen_ = true;
      rsp_.status = top_->rsp_status;
      rsp_.next = top_->rsp_next;
      rsp_.err = top_->rsp_err;
      rsp_.sat = top_->rsp_sat;
      CHECK(top_->rsp_ctx == 0, "context %d", top_->rsp_ctx);
    }
    tile_dones_ += top_->tile_done;
    mac_cycles_ += top_->mac_active;
    const bool load_taken = top_->load_valid && top_->load_ready;
    const bool read_taken = top_->read_valid && top_->read_ready;
    if (top_->read_rsp_valid) {
      read_data_.resize(16);
      for (int w = 0; w < 16; w++) read_data_[w] = top_->read_rsp_data[w];
      read_done_ = true;
    }

    top_->clk = 1;
    top_->eval();
#if VM_TRACE
    if (trace_) trace_->dump(ctx_->time());
#endif
    ctx_->timeInc(1);
    top_->clk = 0;
    if (load_taken) top_->load_valid = 0;
    if (read_taken) top_->read_valid = 0;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
    if (ctx_->gotFinish()) {
      std::printf("FAIL: simulation finished early (assertion)\n");
      std::exit(1);
    }
  }

  // Selects snr_spad or the C++ model as the unit's scratchpad. With snr_spad
  // the C++ image is copied in and out through the DMA ports.
  void use_rtl_spad(bool on) {
    rtl_spad_ = on;
    top_->use_rtl_spad = on;
  }

  void rtl_spad_store() {
    for (int line = 0; line < kLines; line++) {
      top_->load_valid = 1;
      top_->load_line = line;
      for (int w = 0; w < 16; w++) {
        uint32_t v = 0;
        for (int i = 0; i < 4; i++) v |= uint32_t(sp.mem[size_t(line) * 64 + 4 * w + i]) << (8 * i);
        top_->load_data[w] = v;
      }
      while (top_->load_valid) step();
    }
  }

  void rtl_spad_fetch() {
    for (int line = 0; line < kLines; line++) {
      top_->read_valid = 1;
      top_->read_line = line;
      read_done_ = false;
      int wait = 0;
      while (!read_done_ && ++wait < 100) step();
      CHECK(read_done_, "no read data for line %d", line);
      if (!read_done_) return;
      for (int b = 0; b < 64; b++) sp.mem[size_t(line) * 64 + b] = (read_data_[b / 4] >> (8 * (b % 4))) & 0xff;
    }
  }

  void set_footprints(const Op& op) {
    std::fill(ok_a_.begin(), ok_a_.end(), false);
    std::fill(ok_b_.begin(), ok_b_.end(), false);
    std::fill(ok_c_.begin(), ok_c_.end(), false);
    const bool atb = op.hdr.subop == kModeATB, abt = op.hdr.subop == kModeABT;
    mark(ok_a_, op.a, atb ? op.k : op.m, atb ? op.m : op.k);
    mark(ok_b_, op.b, abt ? op.n : op.k, abt ? op.k : op.n);
    mark(ok_c_, op.c, op.m, op.n);
  }

  void clear_write_counts() { std::fill(write_count_.begin(), write_count_.end(), 0); }

  // Datapath register changes counted by the wrapper from the next cycle on.
  void clear_toggles() {
    top_->toggle_clear = 1;
    step();
    top_->toggle_clear = 0;
  }
  uint32_t column_toggles(int column) const { return top_->col_toggles[column]; }
  uint32_t all_toggles() const { return top_->all_toggles; }
  const std::vector<uint8_t>& write_counts() const { return write_count_; }

  // Issues one op and waits for its response. stop_after < 0 runs it
  // unstopped; otherwise stop is raised that many cycles after accept.
  OpResult run_op(const Op& op, uint32_t start, int64_t stop_after, uint64_t limit,
                  uint16_t win_base = 0, uint16_t win_limit = kLines) {
    OpResult r;
    const auto bytes = snr::encode(op);
    for (int w = 0; w < 16; w++) {
      uint32_t v = 0;
      for (int i = 0; i < 4; i++) v |= uint32_t(bytes[4 * w + i]) << (8 * i);
      top_->op_line[w] = v;
    }
    top_->op_start = start;
    top_->op_win_base = win_base;
    top_->op_win_limit = win_limit;
    top_->op_cls = rng() & 1;
    top_->op_valid = 1;
    accepted_ = false;
    rsp_seen_ = false;
    tile_dones_ = 0;
    mac_cycles_ = 0;
    requests_ = 0;
    int wait = 0;
    while (!accepted_) {
      step();
      if (++wait > 100) {
        CHECK(false, "op not accepted");
        r.timeout = true;
        return r;
      }
    }
    idle_inputs();
    uint64_t t = 0;
    while (!rsp_seen_) {
      if (stop_after >= 0 && int64_t(t) >= stop_after) top_->stop = 1;
      CHECK(top_->busy, "busy low while an op is in flight");
      step();
      t++;
      if (t > limit) {
        CHECK(false, "watchdog: no response after %llu cycles", (unsigned long long)t);
        r.timeout = true;
        return r;
      }
    }
    top_->stop = 0;
    r = rsp_;
    r.cycles = t;
    // The last tile-done pulse may trail the response by a cycle.
    step();
    CHECK(!top_->busy, "busy high after the response");
    r.tiles_done = tile_dones_;
    r.mac_cycles = mac_cycles_;
    r.requests = requests_;
    return r;
  }

  void reset_pulse(int cycles) {
    top_->rst_n = 0;
    idle_inputs();
    sp.reset();
    for (int i = 0; i < cycles; i++) step();
    top_->rst_n = 1;
  }

  void idle_inputs() {
    top_->op_valid = 0;
    top_->stop = 0;
    top_->model_a_rsp_valid = 0;
    top_->model_b_rsp_valid = 0;
    top_->model_a_ready = 0;
    top_->model_b_ready = 0;
    top_->model_w_ready = 0;
    top_->load_valid = 0;
    top_->read_valid = 0;
    top_->toggle_clear = 0;
  }

  Vtb_gemm* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }

  spad::Model sp;
  std::mt19937_64 rng;

 private:
  static void mark(std::vector<bool>& ok, const Ref& r, int rows, int cols) {
    const int lpr = lines_per_row(cols, r.fmt);
    for (int row = 0; row < rows; row++)
      for (int l = 0; l < lpr; l++) {
        const size_t line = size_t(r.line) + size_t(row) * r.pitch + l;
        if (line < ok.size()) ok[line] = true;
      }
  }

  static bool allowed(const std::vector<bool>& ok, uint32_t line) {
    return line < ok.size() && ok[line];
  }

  void monitor(const std::array<spad::Request, 3>& req) {
    if (req[0].valid) {
      CHECK(!req[0].write, "write on the A read port");
      CHECK(allowed(ok_a_, req[0].line), "cycle %llu: A read of line %u outside the operand",
            (unsigned long long)cycle_, req[0].line);
    }
    if (req[1].valid) {
      CHECK(!req[1].write, "write on the B read port");
      CHECK(allowed(ok_b_, req[1].line), "cycle %llu: B read of line %u outside the operand",
            (unsigned long long)cycle_, req[1].line);
    }
    if (req[2].valid) {
      CHECK(req[2].write, "read on the output write port");
      CHECK(req[2].mask != 0, "empty write mask");
      CHECK(allowed(ok_c_, req[2].line), "cycle %llu: write of line %u outside the result",
            (unsigned long long)cycle_, req[2].line);
    }
  }

  std::array<uint32_t, 16> junk() {
    std::array<uint32_t, 16> d;
    for (auto& w : d) w = uint32_t(rng());
    return d;
  }

  template <typename W>
  static void set_line(W& wide, const std::array<uint32_t, 16>& d) {
    for (int w = 0; w < 16; w++) wide[w] = d[w];
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_gemm> top_;
  uint64_t cycle_ = 0;
  std::vector<uint8_t> write_count_;
  std::vector<bool> ok_a_, ok_b_, ok_c_;
  bool accepted_ = false;
  bool rsp_seen_ = false;
  OpResult rsp_;
  uint64_t tile_dones_ = 0;
  uint64_t mac_cycles_ = 0;
  uint64_t requests_ = 0;
  bool rtl_spad_ = false;
  bool read_done_ = false;
  std::vector<uint32_t> read_data_;
};

// REFERENCE MODEL

struct Expected {
  std::vector<uint8_t> mem;
  snr::OpResult result;
};

// The op executed by the reference model on a copy of the scratchpad.
Expected model_run(const std::vector<uint8_t>& mem, const Op& op, uint16_t win_base = 0,
                   uint16_t win_limit = kLines) {
  static snr::Model model(kBuild);
  model.spad = mem;
  Expected e;
  e.result = model.exec_op(snr::encode(op), snr::CLS_TRAIN, win_base, win_limit);
  e.mem = model.spad;
  return e;
}

// SHAPES AND PLACEMENT

int tiles_of(const Op& op) {
  return ((op.m + kArray - 1) / kArray) * ((op.n + kArray - 1) / kArray);
}

// Cycles the array needs at full rate.
uint64_t ideal_cycles(const Op& op) {
  return uint64_t(tiles_of(op)) * ((op.k + kArray - 1) / kArray) * kArray;
}

// Rows inside M summed over tiles [first, last), times the K-steps.
uint64_t mac_rows(const Op& op, uint32_t first, uint32_t last) {
  const int nt = (op.n + kArray - 1) / kArray;
  const int ks = (op.k + kArray - 1) / kArray;
  uint64_t rows = 0;
  for (uint32_t t = first; t < last; t++) {
    const int m0 = int(t / nt) * kArray;
    rows += uint64_t(std::min(kArray, op.m - m0)) * ks;
  }
  return rows;
}

struct Shape {
  int mode, m, n, k;
};

// Places A, B and C one after another with random gaps and pitches.
// Returns false if the op does not fit the scratchpad.
bool place(Op& op, std::mt19937_64& rng, bool tight) {
  const bool atb = op.hdr.subop == kModeATB, abt = op.hdr.subop == kModeABT;
  struct Item {
    Ref* ref;
    int rows, cols;
  } items[3] = {{&op.a, atb ? op.k : op.m, atb ? op.m : op.k},
                {&op.b, abt ? op.n : op.k, abt ? op.k : op.n},
                {&op.c, op.m, op.n}};
  int order[3] = {0, 1, 2};
  std::shuffle(order, order + 3, rng);
  uint64_t at = tight ? 0 : rng() % 8;
  for (int i : order) {
    Item& it = items[i];
    const int lpr = lines_per_row(it.cols, it.ref->fmt);
    const int pitch = lpr + (tight ? 0 : int(rng() % 3));
    it.ref->pitch = uint16_t(pitch);
    it.ref->line = uint32_t(at);
    at += uint64_t(it.rows - 1) * pitch + lpr + (tight ? 0 : rng() % 5);
  }
  return at <= uint64_t(kLines);
}

void random_formats(Op& op, std::mt19937_64& rng) {
  op.a.fmt = rng() % 2;
  op.b.fmt = rng() % 2;
  op.a.frac = op.a.fmt == snr::FMT_INT8 ? rng() % 9 : 0;
  op.b.frac = op.b.fmt == snr::FMT_INT8 ? rng() % 9 : 0;
  op.out_fmt = rng() % 3;
  op.c.fmt = op.out_fmt;
  op.c.frac = rng() % 32;
  op.m0 = int16_t(rng());
  // Shifts that keep most outputs in range, with some saturation.
  const int in_bits = (op.a.fmt ? 15 : 7 + op.a.frac) + (op.b.fmt ? 15 : 7 + op.b.frac) + 15;
  const int out_bits = 8 * elem_bytes(op.out_fmt) - 1;
  int shift = in_bits - out_bits + int(rng() % 7) - 2;
  if (rng() % 8 == 0) shift = rng() % 64;
  op.out_shift = uint8_t(std::clamp(shift, 0, 63));
}

void fill_random(std::vector<uint8_t>& mem, std::mt19937_64& rng) {
  for (auto& b : mem) b = uint8_t(rng());
}

// Checks results, write counts and status against the reference.
bool check_result(Harness& h, const Op& op, const std::vector<uint8_t>& expected, bool sat_ref,
                  bool sat_dut, const char* what) {
  bool ok = true;
  if (h.sp.mem != expected) {
    size_t first = 0;
    while (h.sp.mem[first] == expected[first]) first++;
    CHECK(false, "%s: scratchpad differs from the reference at byte %zu (line %zu): got %02x want %02x",
          what, first, first / 64, h.sp.mem[first], expected[first]);
    ok = false;
  }
  CHECK(sat_ref == sat_dut, "%s: sat %d, reference %d", what, sat_dut, sat_ref);
  const auto& counts = h.write_counts();
  const int size = elem_bytes(op.out_fmt);
  std::vector<uint8_t> want(counts.size(), 0);
  for (int m = 0; m < op.m; m++)
    for (int n = 0; n < op.n; n++)
      for (int i = 0; i < size; i++)
        want[(size_t(op.c.line) + size_t(m) * op.c.pitch) * 64 + size_t(n) * size + i] = 1;
  if (counts != want) {
    size_t first = 0;
    while (counts[first] == want[first]) first++;
    CHECK(false, "%s: byte %zu written %d times, expected %d", what, first, counts[first], want[first]);
    ok = false;
  }
  return ok;
}

const char* mode_name(int mode) { return mode == 0 ? "AxB" : mode == 1 ? "ATxB" : "AxBT"; }

// One op, optionally preempted at random, checked against the reference.
bool run_checked(Harness& h, const Op& op, bool preempt, const char* tag) {
  OpScope scope;
  // A preempted op is first run unstopped from the same image, and the two
  // final images must match.
  std::vector<uint8_t> unstopped;
  if (preempt) {
    const std::vector<uint8_t> initial = h.sp.mem;
    if (!run_checked(h, op, false, "unstopped")) return false;
    unstopped = h.sp.mem;
    h.sp.mem = initial;
  }
  h.set_footprints(op);
  h.clear_write_counts();
  const Expected model = model_run(h.sp.mem, op);
  const std::vector<uint8_t>& expected = model.mem;
  const bool sat_ref = model.result.sat;
  const uint32_t tiles = tiles_of(op);

  CHECK(model.result.ok() && model.result.units == tiles, "model rejects the op: err %d", model.result.err);
  const uint64_t limit = ideal_cycles(op) * 8 + 4000;
  uint32_t start = 0;
  bool sat = false;
  int pieces = 0;
  char what[160];
  std::snprintf(what, sizeof what, "%s %s m=%d n=%d k=%d a%d b%d c%d", tag, mode_name(op.hdr.subop), op.m,
                op.n, op.k, op.a.fmt, op.b.fmt, op.out_fmt);
  while (true) {
    int64_t stop_after = -1;
    if (preempt && pieces < 6) stop_after = int64_t(h.rng() % (ideal_cycles(op) * 3 / 4 + 20));
    const OpResult r = h.run_op(op, start, stop_after, limit);
    if (r.timeout) return false;
    pieces++;
    sat |= r.sat;
    if (r.status == kRspStopped) {
      g_tally.stopped++;
      if (r.next == start) g_tally.stopped_first++;
      CHECK(r.next >= start && r.next < tiles, "%s: stopped with next %u after start %u", what, r.next,
            start);
      CHECK(r.tiles_done == r.next - start, "%s: %llu tile pulses for tiles %u..%u", what,
            (unsigned long long)r.tiles_done, start, r.next);
      CHECK(r.mac_cycles == mac_rows(op, start, r.next), "%s: %llu MAC-active cycles, expected %llu",
            what, (unsigned long long)r.mac_cycles, (unsigned long long)mac_rows(op, start, r.next));
      if (r.next < start || r.next >= tiles) return false;
      start = r.next;
      continue;
    }
    CHECK(r.status == kRspDone, "%s: status %d err %d", what, r.status, r.err);
    if (r.status != kRspDone) return false;
    CHECK(r.next == tiles, "%s: done with next %u, expected %u", what, r.next, tiles);
    CHECK(r.tiles_done == tiles - start, "%s: %llu tile pulses, expected %u", what,
          (unsigned long long)r.tiles_done, tiles - start);
    CHECK(r.mac_cycles == mac_rows(op, start, tiles), "%s: %llu MAC-active cycles, expected %llu", what,
          (unsigned long long)r.mac_cycles, (unsigned long long)mac_rows(op, start, tiles));
    break;
  }
  if (preempt) CHECK(h.sp.mem == unstopped, "%s: image differs from the unstopped run", what);
  g_tally.saturated += sat_ref;
  g_tally.ops_by_mode[op.hdr.subop % 3]++;
  g_tally.out_fmt[op.out_fmt % 3]++;
  return check_result(h, op, expected, sat_ref, sat, what);
}

Op make_op(int mode, int m, int n, int k, std::mt19937_64& rng) {
  Op op;
  op.hdr.subop = mode;
  op.m = m;
  op.n = n;
  op.k = k;
  random_formats(op, rng);
  return op;
}

// TESTS

int test_directed(Harness& h) {
  const int A = kArray;
  const std::vector<Shape> shapes = {
      {0, 1, 1, 1},           {1, 1, 1, 1},           {2, 1, 1, 1},
      {0, 1, 1, 4095},        {1, 1, 1, 4095},        {2, 1, 1, 4095},
      {0, A, A, A},           {1, A, A, A},           {2, A, A, A},
      {0, A - 1, A + 1, 1},   {1, A + 1, A - 1, A - 1}, {2, A - 1, A - 1, A + 1},
      {0, A + 1, A + 1, A + 1}, {1, A - 1, A + 1, A + 1}, {2, A + 1, A - 1, A - 1},
      {0, 2 * A + 3, A + 5, 3 * A - 1}, {1, 3 * A - 1, 2 * A + 3, A + 5},
      {2, A + 5, 3 * A - 1, 2 * A + 3}, {0, 1, 3 * A, 2 * A}, {1, 3 * A, 1, 2 * A},
      {2, 2 * A, 2 * A, 1},
  };
  int n = 0;
  for (const auto& s : shapes) {
    for (int rep = 0; rep < 2; rep++) {
      Op op = make_op(s.mode, s.m, s.n, s.k, h.rng);
      if (!place(op, h.rng, rep == 1)) continue;
      fill_random(h.sp.mem, h.rng);
      run_checked(h, op, false, "directed");
      n++;
    }
  }
  return n;
}

// An idle array changes no datapath register.
void check_idle(Harness& h, int cycles, const char* after) {
  h.clear_toggles();
  for (int i = 0; i < cycles; i++) h.step();
  CHECK(h.all_toggles() == 0, "idle after %s: %u datapath register changes in %d cycles, expected 0", after,
        h.all_toggles(), cycles);
}

// Edge tiles narrower than the array. The columns past N change none of
// their MAC-path registers, accumulator or requantizer. A column inside N
// changes each MAC-path register at most once per row inside M, its ring
// head once per activation slot and its requantizer once per written row.
int test_toggles(Harness& h) {
  const int A = kArray;
  check_idle(h, 300, "reset");
  const std::vector<Shape> shapes = {
      {0, A + 3, A - 3, 2 * A + 5}, {1, A - 2, A - 3, 2 * A + 5}, {2, 2 * A + 1, A - 3, A + 1},
      {0, A - 1, 1, A},             {1, 1, A - 1, 3 * A},         {2, A, 2, 2 * A - 1},
  };
  int count = 0;
  for (const auto& shape : shapes) {
    Op op = make_op(shape.mode, shape.m, shape.n, shape.k, h.rng);
    if (!place(op, h.rng, false)) continue;
    fill_random(h.sp.mem, h.rng);
    h.clear_toggles();
    run_checked(h, op, false, "toggles");
    count++;
    const uint64_t rows = mac_rows(op, 0, tiles_of(op));
    const uint64_t slots = uint64_t(tiles_of(op)) * ((op.k + A - 1) / A) * A;
    const uint64_t written = rows / ((op.k + A - 1) / A);
    const uint64_t bound = 3 * uint64_t(A) * rows + slots + written;
    // Random operands move the first column, so a count of zero there
    // means the counter does not see the registers.
    CHECK(h.column_toggles(0) > 0, "toggles: no change counted in column 0");
    for (int column = 0; column < A; column++) {
      const uint32_t toggles = h.column_toggles(column);
      if (column < op.n) g_tally.toggles_inside = std::max<uint64_t>(g_tally.toggles_inside, toggles);
      if (column >= op.n) {
        CHECK(toggles == 0, "toggles %s m=%d n=%d k=%d: column %d past N changed %u times, expected 0",
              mode_name(op.hdr.subop), op.m, op.n, op.k, column, toggles);
      } else {
        CHECK(toggles <= bound, "toggles %s m=%d n=%d k=%d: column %d changed %u times, at most %llu",
              mode_name(op.hdr.subop), op.m, op.n, op.k, column, toggles, (unsigned long long)bound);
      }
    }
    check_idle(h, 100, "an edge-tile op");
  }
  std::printf("tb_gemm: toggles: %d edge-tile ops, columns past N unchanged, at most %llu changes in a column inside N\n",
              count, (unsigned long long)g_tally.toggles_inside);
  return count;
}

int test_random(Harness& h, int count, bool preempt) {
  int n = 0;
  for (int i = 0; i < count; i++) {
    const int A = kArray;
    const int mode = h.rng() % 3;
    auto dim = [&](int cap) { return 1 + int(h.rng() % cap); };
    Op op = make_op(mode, dim(4 * A), dim(4 * A), dim(h.rng() % 4 == 0 ? 16 * A : 4 * A), h.rng);
    if (!place(op, h.rng, h.rng() % 4 == 0)) continue;
    const double rates[] = {0.0, 0.2, 0.5, 0.9};
    h.sp.set_traffic(rates[h.rng() % 4], h.rng() % 3 == 0 ? 0.1 : 0.0);
    fill_random(h.sp.mem, h.rng);
    run_checked(h, op, preempt, preempt ? "preempt" : "random");
    n++;
  }
  h.sp.set_traffic(0, 0);
  return n;
}

// Random ops served by snr_spad, the image copied in and out by DMA ports.
int test_rtl_spad(Harness& h, int count) {
  h.use_rtl_spad(true);
  int n = 0;
  for (int i = 0; i < count; i++) {
    OpScope scope;
    const int A = kArray;
    auto dim = [&](int cap) { return 1 + int(h.rng() % cap); };
    Op op = make_op(h.rng() % 3, dim(3 * A), dim(3 * A), dim(3 * A), h.rng);
    if (!place(op, h.rng, false)) continue;
    fill_random(h.sp.mem, h.rng);
    h.rtl_spad_store();
    h.set_footprints(op);
    h.clear_write_counts();
    const Expected model = model_run(h.sp.mem, op);
    const OpResult r = h.run_op(op, 0, -1, ideal_cycles(op) * 8 + 4000);
    h.rtl_spad_fetch();
    CHECK(r.status == kRspDone, "snr_spad op: status %d err %d", r.status, r.err);
    check_result(h, op, model.mem, model.result.sat, r.sat, "snr_spad");
    n++;
  }
  h.use_rtl_spad(false);
  return n;
}

// INT32 output rate for short K, where the skid buffer and credits decide it.
void test_int32_rate(Harness& h) {
  for (int steps = 1; steps <= 6; steps++) {
    Op op;
    op.hdr.subop = kModeATB;
    op.m = op.n = 16 * kArray;
    op.k = steps * kArray;
    op.a.fmt = op.b.fmt = snr::FMT_INT16;
    op.out_fmt = op.c.fmt = snr::FMT_INT32;
    op.m0 = 1;
    if (!place(op, h.rng, true)) continue;
    fill_random(h.sp.mem, h.rng);
    h.set_footprints(op);
    h.clear_write_counts();
    const Expected model = model_run(h.sp.mem, op);
    const OpResult r = h.run_op(op, 0, -1, 1000000);
    check_result(h, op, model.mem, model.result.sat, r.sat, "INT32 rate");
    std::printf("rate K=%d ATxB INT32: %llu cycles, utilization %.1f%%\n", op.k,
                (unsigned long long)r.cycles,
                100.0 * double(op.m) * op.n * op.k / (double(kArray) * kArray * double(r.cycles)));
  }
}

// Field and window errors answer before any scratchpad access.
int test_errors(Harness& h) {
  struct Case {
    const char* name;
    int err;
    void (*mutate)(Op&);
  };
  const Case cases[] = {
      {"mode 3", kErrBadOp, [](Op& o) { o.hdr.subop = 3; }},
      {"opcode", kErrBadOp, [](Op& o) { o.hdr.opcode = 0x21; }},
      {"A INT32", kErrBadOp, [](Op& o) { o.a.fmt = 2; }},
      {"B fmt 5", kErrBadOp, [](Op& o) { o.b.fmt = 5; }},
      {"A INT16 frac", kErrBadOp, [](Op& o) { o.a.fmt = 1; o.a.frac = 1; }},
      {"B INT8 frac 9", kErrBadOp, [](Op& o) { o.b.fmt = 0; o.b.frac = 9; }},
      {"out fmt 3", kErrBadOp, [](Op& o) { o.out_fmt = 3; o.c.fmt = 3; }},
      {"c fmt", kErrBadOp, [](Op& o) { o.c.fmt = (o.out_fmt + 1) % 3; }},
      {"shift 64", kErrBadOp, [](Op& o) { o.out_shift = 64; }},
      {"m 0", kErrBadOp, [](Op& o) { o.m = 0; }},
      {"n 0", kErrBadOp, [](Op& o) { o.n = 0; }},
      {"k 0", kErrBadOp, [](Op& o) { o.k = 0; }},
      {"both", kErrBadOp, [](Op& o) { o.k = 0; o.c.line = 60000; }},
      {"A line high", kErrWindow, [](Op& o) { o.a.line = 0x10000 + o.a.line; }},
  };
  int n = 0;
  for (const auto& c : cases) {
    OpScope scope;
    Op op = make_op(h.rng() % 3, 1 + h.rng() % 20, 1 + h.rng() % 20, 1 + h.rng() % 20, h.rng);
    place(op, h.rng, false);
    c.mutate(op);
    const Expected model = model_run(h.sp.mem, op);
    CHECK(!model.result.ok() && model.result.err == c.err, "error case %s: model err %d", c.name,
          model.result.err);
    const OpResult r = h.run_op(op, 0, -1, 200);
    CHECK(r.status == kRspError && r.err == model.result.err, "error case %s: status %d err %d", c.name,
          r.status, r.err);
    CHECK(r.next == model.result.next, "error case %s: next %u, model %u", c.name, r.next,
          model.result.next);
    CHECK(r.requests == 0, "error case %s: %llu scratchpad requests", c.name,
          (unsigned long long)r.requests);
    CHECK(r.cycles == 5, "error case %s: answered after %llu cycles, expected 5", c.name,
          (unsigned long long)r.cycles);
    n++;
  }
  // Windows one line too small at either end of each operand, and exact.
  for (int i = 0; i < 24; i++) {
    OpScope scope;
    Op op = make_op(h.rng() % 3, 1 + h.rng() % 40, 1 + h.rng() % 40, 1 + h.rng() % 40, h.rng);
    if (!place(op, h.rng, true)) continue;
    const bool atb = op.hdr.subop == kModeATB, abt = op.hdr.subop == kModeABT;
    struct Span {
      uint32_t first, last;
    } spans[3];
    auto span = [](const Ref& r, int rows, int cols) {
      return Span{r.line, r.line + uint32_t(rows - 1) * r.pitch +
                              uint32_t(lines_per_row(cols, r.fmt)) - 1};
    };
    spans[0] = span(op.a, atb ? op.k : op.m, atb ? op.m : op.k);
    spans[1] = span(op.b, abt ? op.n : op.k, abt ? op.k : op.n);
    spans[2] = span(op.c, op.m, op.n);
    uint32_t lo = kLines, hi = 0;
    for (auto& s : spans) {
      lo = std::min(lo, s.first);
      hi = std::max(hi, s.last);
    }
    // Shift everything up by 2 lines so a base above the first line fits.
    op.a.line += 2;
    op.b.line += 2;
    op.c.line += 2;
    lo += 2;
    hi += 2;
    if (hi + 2 >= uint32_t(kLines)) continue;
    const int which = i % 3;
    CHECK(model_run(h.sp.mem, op, uint16_t(lo + 1), uint16_t(hi + 1)).result.err == kErrWindow &&
              model_run(h.sp.mem, op, uint16_t(lo), uint16_t(hi)).result.err == kErrWindow,
          "model accepts a window one line short");
    const OpResult low = h.run_op(op, 0, -1, 200, uint16_t(lo + 1), uint16_t(hi + 1));
    const OpResult high = h.run_op(op, 0, -1, 200, uint16_t(lo), uint16_t(hi));
    CHECK(low.status == kRspError && low.err == kErrWindow, "window base: status %d err %d",
          low.status, low.err);
    CHECK(high.status == kRspError && high.err == kErrWindow, "window limit: status %d err %d",
          high.status, high.err);
    CHECK(low.requests == 0 && high.requests == 0, "window error with scratchpad requests");
    (void)which;
    fill_random(h.sp.mem, h.rng);
    h.set_footprints(op);
    h.clear_write_counts();
    const Expected model = model_run(h.sp.mem, op, uint16_t(lo), uint16_t(hi + 1));
    const std::vector<uint8_t>& expected = model.mem;
    const bool sat_ref = model.result.sat;
    const OpResult exact = h.run_op(op, 0, -1, ideal_cycles(op) * 8 + 4000, uint16_t(lo), uint16_t(hi + 1));
    CHECK(exact.status == kRspDone, "exact window: status %d err %d", exact.status, exact.err);
    check_result(h, op, expected, sat_ref, exact.sat, "exact window");
    n += 3;
  }
  // A start past the last tile has nothing to do.
  {
    OpScope scope;
    Op op = make_op(0, 2 * kArray, 2 * kArray, kArray, h.rng);
    place(op, h.rng, false);
    h.set_footprints(op);
    const OpResult r = h.run_op(op, 4, -1, 200);
    CHECK(r.status == kRspDone && r.next == 4 && r.requests == 0, "start past the end: status %d next %u",
          r.status, r.next);
    n++;
  }
  return n;
}

// Reset in the middle of an op, then an op presented in the first cycle
// after reset ends.
int test_reset(Harness& h) {
  int n = 0;
  for (int i = 0; i < 6; i++) {
    Op op = make_op(h.rng() % 3, 3 * kArray, 2 * kArray + 1, 3 * kArray, h.rng);
    place(op, h.rng, false);
    fill_random(h.sp.mem, h.rng);
    h.set_footprints(op);
    // Run part of the op: the stop cycle doubles as the reset point.
    auto* top = h.top();
    const auto bytes = snr::encode(op);
    for (int w = 0; w < 16; w++) {
      uint32_t v = 0;
      for (int b = 0; b < 4; b++) v |= uint32_t(bytes[4 * w + b]) << (8 * b);
      top->op_line[w] = v;
    }
    top->op_start = 0;
    top->op_win_base = 0;
    top->op_win_limit = kLines;
    top->op_valid = 1;
    h.step();
    top->op_valid = 0;
    const int run = int(h.rng() % (ideal_cycles(op) + 50));
    for (int c = 0; c < run; c++) h.step();
    h.reset_pulse(1 + int(h.rng() % 3));
    Op next = make_op(h.rng() % 3, 1 + h.rng() % (2 * kArray), 1 + h.rng() % (2 * kArray),
                      1 + h.rng() % (2 * kArray), h.rng);
    place(next, h.rng, false);
    CHECK(top->op_ready, "op port not ready in the first cycle after reset");
    run_checked(h, next, false, "after reset");
    n++;
  }
  return n;
}

// Utilization on 512 x 512 x 512 in each mode (16 ARRAY on a side in the
// small build), from accept to response, with the C++ scratchpad model and
// with snr_spad.
int test_perf(Harness& h, double& worst) {
  struct Case {
    int mode, a_fmt, b_fmt, out_fmt;
  } cases[] = {{0, 1, 0, 1}, {2, 1, 0, 1}, {1, 1, 1, 2}};
  worst = 1.0;
  int n = 0;
  for (int rtl = 0; rtl < 2; rtl++) {
    h.use_rtl_spad(rtl);
    for (const auto& c : cases) {
      OpScope scope;
      Op op;
      op.hdr.subop = c.mode;
      op.m = op.n = op.k = 16 * kArray;
      op.a.fmt = c.a_fmt;
      op.b.fmt = c.b_fmt;
      op.a.frac = 0;
      op.b.frac = c.b_fmt == 0 ? 4 : 0;
      op.out_fmt = c.out_fmt;
      op.c.fmt = c.out_fmt;
      op.m0 = 12345;
      op.out_shift = c.out_fmt == 2 ? 20 : 36;
      if (!place(op, h.rng, true)) {
        CHECK(false, "perf op does not fit the scratchpad");
        continue;
      }
      fill_random(h.sp.mem, h.rng);
      if (rtl) h.rtl_spad_store();
      h.set_footprints(op);
      h.clear_write_counts();
      const Expected model = model_run(h.sp.mem, op);
      const OpResult r = h.run_op(op, 0, -1, 1000000);
      if (rtl) h.rtl_spad_fetch();
      CHECK(r.status == kRspDone, "perf %s: status %d", mode_name(op.hdr.subop), r.status);
      check_result(h, op, model.mem, model.result.sat, r.sat, "perf");
      const double util = double(op.m) * op.n * op.k / (double(kArray) * kArray * double(r.cycles));
      std::printf("perf %d^3 %-5s A %s B %s C %s, %s: %llu cycles, utilization %.1f%%\n",
                  op.m, mode_name(op.hdr.subop), c.a_fmt ? "INT16" : "INT8", c.b_fmt ? "INT16" : "INT8",
                  c.out_fmt == 2 ? "INT32" : c.out_fmt == 1 ? "INT16" : "INT8",
                  rtl ? "snr_spad" : "spad model", (unsigned long long)r.cycles, 100.0 * util);
      worst = std::min(worst, util);
      n++;
    }
  }
  h.use_rtl_spad(false);
  return n;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->assertOn(true);
  uint64_t seed = 1;
  std::string test = "all";
  int count = 40;
  for (int i = 1; i < argc; i++) {
    const std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoull(a.substr(6));
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
    if (a.rfind("+count=", 0) == 0) count = std::stoi(a.substr(7));
  }
  std::printf("tb_gemm: ARRAY %d, seed %llu, test %s\n", kArray, (unsigned long long)seed, test.c_str());
  Harness h(ctx.get(), seed);
#if VM_TRACE
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+trace=", 0) == 0) h.open_trace(argv[i] + 7);
#endif
  if (test == "perf") {
    double worst = 0;
    test_perf(h, worst);
    test_int32_rate(h);
    if (kArray == 32) CHECK(worst >= 0.85, "utilization %.1f%% below the 85%% target", 100.0 * worst);
  } else {
    int n = 0;
    if (test == "all" || test == "directed") n += test_directed(h);
    if (test == "all" || test == "errors") n += test_errors(h);
    if (test == "all" || test == "random") n += test_random(h, count, false);
    if (test == "all" || test == "preempt") n += test_random(h, count / 2, true);
    if (test == "all" || test == "toggles") n += test_toggles(h);
    if (test == "all" || test == "reset") n += test_reset(h);
    if (test == "all" || test == "spad") n += test_rtl_spad(h, kArray == 32 ? 2 : 6);
    std::printf("tb_gemm: %d ops checked in %llu cycles\n", n, (unsigned long long)h.cycle());
    std::printf("tb_gemm: modes %d/%d/%d, outputs INT8/16/32 %d/%d/%d, %d saturated, %d stops (%d before the first tile)\n",
                g_tally.ops_by_mode[0], g_tally.ops_by_mode[1], g_tally.ops_by_mode[2], g_tally.out_fmt[0],
                g_tally.out_fmt[1], g_tally.out_fmt[2], g_tally.saturated, g_tally.stopped,
                g_tally.stopped_first);
  }
  std::printf("tb_gemm: %d passed, %d failed\n", g_ops_passed, g_ops_failed);
  if (g_failures) {
    std::printf("tb_gemm: FAILED with %d failures\n", g_failures);
    return 1;
  }
  std::printf("tb_gemm: PASSED\n");
  return 0;
}

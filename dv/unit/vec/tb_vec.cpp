#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vtb_vec.h"
#include "verilated.h"
#ifdef VEC_TRACE
#include "verilated_vcd_c.h"
#endif
#include "snr_model.h"
#include "vec_ref.h"

using namespace vecref;

namespace {

const uint64_t OP_WATCHDOG = 400000;  // cycles for one op
int rd_lat = 4;  // scratchpad read latency of the model, +rdlat=N

struct Rng {
  uint64_t s;
  explicit Rng(uint64_t seed) : s(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  }
  int range(int lo, int hi) { return lo + int(next() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return double(next() % 1000000) < p * 1000000.0; }
  template <class T>
  T pick(const std::vector<T> &v) { return v[next() % v.size()]; }
};

struct OpRun {
  int status = -1;
  int err = 0;
  bool sat = false;
  uint8_t ctx = 0;
  uint32_t next = 0;
  uint64_t cycles = 0;
  bool timeout = false;
};

// TABLE IMAGES
struct ImageSpec {
  int id, s, n, below, above;
  int32_t x0;
  std::vector<int32_t> v, d, w, e;
};

double gelu_f(double x) { return 0.5 * x * (1.0 + std::erf(x / std::sqrt(2.0))); }
double gelu_df(double x) {
  return 0.5 * (1.0 + std::erf(x / std::sqrt(2.0))) + x * std::exp(-0.5 * x * x) / std::sqrt(2.0 * M_PI);
}

ImageSpec make_image(int id) {
  ImageSpec im;
  im.id = id;
  im.n = 64;
  std::function<double(double)> f, df;
  double lo = 0;
  switch (id) {
    case TBL_EXP:
      lo = -16.0;
      im.s = 14;  // 0.25
      im.below = 1;
      im.above = 0;
      f = [](double x) { return std::exp(x); };
      break;
    case TBL_RECIP:
      lo = 1.0;
      im.s = 10;  // 1/64
      im.below = 0;
      im.above = 0;
      f = [](double x) { return 1.0 / x; };
      break;
    case TBL_RSQRT:
      // A power-of-two segment over [1, 4) takes 48 entries; 64 reach 5.
      lo = 1.0;
      im.s = 12;  // 1/16
      im.below = 0;
      im.above = 0;
      f = [](double x) { return 1.0 / std::sqrt(x); };
      break;
    default:
      lo = -4.0;
      im.s = 13;  // 1/8
      im.below = 1;
      im.above = 2;
      f = gelu_f;
      df = gelu_df;
      break;
  }
  im.x0 = int32_t(std::lround(lo * 65536.0));
  double step = double(1 << im.s) / 65536.0;
  for (int i = 0; i < im.n; i++) {
    double x = lo + i * step;
    int32_t v0 = int32_t(std::lround(f(x) * 65536.0));
    int32_t v1 = int32_t(std::lround(f(x + step) * 65536.0));
    im.v.push_back(v0);
    im.d.push_back(v1 - v0);
    if (df) {
      int32_t w0 = int32_t(std::lround(df(x) * 65536.0));
      int32_t w1 = int32_t(std::lround(df(x + step) * 65536.0));
      im.w.push_back(w0);
      im.e.push_back(w1 - w0);
    } else {
      im.w.push_back(0);
      im.e.push_back(0);
    }
  }
  return im;
}

ImageSpec random_image(Rng &rng, int id) {
  ImageSpec im;
  im.id = id;
  im.n = rng.range(1, 64);
  im.s = rng.range(0, 24);
  im.below = rng.range(0, 2);
  im.above = rng.range(0, 2);
  im.x0 = int32_t(rng.next());
  if (rng.chance(0.7)) im.x0 = rng.range(-8 << 16, 2 << 16);
  for (int i = 0; i < im.n; i++) {
    bool big = rng.chance(0.2);
    auto val = [&]() { return big ? int32_t(rng.next()) : rng.range(-(1 << 20), 1 << 20); };
    im.v.push_back(val());
    im.d.push_back(val());
    im.w.push_back(val());
    im.e.push_back(val());
  }
  return im;
}

// Lines of an image, header first.
std::vector<uint8_t> image_bytes(const ImageSpec &im) {
  bool gelu = im.id == TBL_GELU;
  int per = gelu ? 4 : 8;
  int lines = 1 + (im.n + per - 1) / per;
  std::vector<uint8_t> b(size_t(lines) * LINE, 0);
  std::memcpy(&b[0], &TABLE_MAGIC, 4);
  b[4] = uint8_t(im.id);
  b[5] = uint8_t(im.n);
  b[6] = uint8_t(im.s);
  b[7] = uint8_t(im.below);
  b[8] = uint8_t(im.above);
  std::memcpy(&b[12], &im.x0, 4);
  for (int i = 0; i < im.n; i++) {
    uint8_t *p = &b[LINE * (1 + i / per) + (gelu ? 16 : 8) * (i % per)];
    std::memcpy(p, &im.v[i], 4);
    std::memcpy(p + 4, &im.d[i], 4);
    if (gelu) {
      std::memcpy(p + 8, &im.w[i], 4);
      std::memcpy(p + 12, &im.e[i], 4);
    }
  }
  return b;
}

class Bench {
 public:
  Bench(int lanes, int lines, uint64_t seed)
      : lanes_(lines == 32768 ? 16 : lanes),
        lines_(lines),
        rng_(seed),
        pm_(lines == 32768 ? snr::kLargeBuild : snr::kSmallBuild) {
    top_ = new Vtb_vec;
    mem_.assign(size_t(lines) * LINE, 0);
    for (auto &b : mem_) b = uint8_t(rng_.next());
    // Start with reset released so its fall is an edge the flops see.
    top_->clk = 0;
    top_->rst_n = 1;
    top_->op_valid = 0;
    top_->op_stop = 0;
    top_->train_start = 0;
    top_->rd_ready = 0;
    top_->rd_rsp_valid = 0;
    top_->wr_ready = 0;
    top_->eval();
#ifdef VEC_TRACE
    Verilated::traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    trace_->open("vec.vcd");
#endif
    reset(4);
  }
  ~Bench() {
#ifdef VEC_TRACE
    trace_->close();
#endif
    top_->final();
    delete top_;
  }

  // CLOCK
  void step() {
    top_->rd_ready = rng_.chance(p_rd_) ? 1 : 0;
    top_->wr_ready = rng_.chance(p_wr_) ? 1 : 0;
    if (!rsp_q_.empty() && rsp_q_.front().first == cycle_) {
      top_->rd_rsp_valid = 1;
      std::memcpy(top_->rd_rsp_data.data(), rsp_q_.front().second.data(), LINE);
      rsp_q_.pop_front();
    } else {
      top_->rd_rsp_valid = 0;
    }
    top_->clk = 0;
    top_->eval();
#ifdef VEC_TRACE
    trace_->dump(2 * cycle_);
#endif
    if (!top_->rst_n) {
      if (top_->op_ready || top_->rd_valid || top_->wr_valid || top_->rsp_valid) fail("port active in reset");
    }
    if (top_->rd_valid && top_->rd_ready) {
      if (top_->rd_write) fail("read port asked for a write");
      check_line(top_->rd_line);
      std::vector<uint8_t> d(LINE);
      std::memcpy(d.data(), &mem_[size_t(top_->rd_line) * LINE], LINE);
      rsp_q_.push_back({cycle_ + uint64_t(rd_lat), d});
    }
    if (top_->wr_valid && top_->wr_ready) {
      if (!top_->wr_write || top_->wr_mask != ~0ull) fail("write is not a whole line");
      check_line(top_->wr_line);
      if (top_->wr_line < win_base_ || top_->wr_line >= win_limit_) fail("write outside the window");
      std::memcpy(&mem_[size_t(top_->wr_line) * LINE], top_->wr_data.data(), LINE);
      writes_++;
    }
    rsp_seen_ = top_->rsp_valid;
    if (rsp_seen_) {
      last_.status = top_->rsp_status;
      last_.err = top_->rsp_err;
      last_.sat = top_->rsp_sat;
      last_.ctx = top_->rsp_ctx;
      last_.next = top_->rsp_next;
    }
    top_->clk = 1;
    top_->eval();
#ifdef VEC_TRACE
    trace_->dump(2 * cycle_ + 1);
#endif
    cycle_++;
    if (Verilated::gotFinish()) fail("simulation finished early (assertion)");
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->eval();
    rsp_q_.clear();
    for (int i = 0; i < cycles; i++) step();
    top_->rst_n = 1;
    model_.st.reset();
    pm_.reset();
  }

  void check_line(uint32_t line) {
    if (line >= uint32_t(lines_)) fail("line past the scratchpad");
  }

  void fail(const std::string &what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  // OP DRIVE
  // Issues one op and waits for its answer. stop_after raises stop that
  // many cycles after the op is taken; a negative value never stops.
  OpRun drive(const VecOp &op, int cls, uint32_t start, uint8_t ctx, int stop_after,
              std::function<void(uint64_t)> each_cycle = nullptr) {
    OpRun run;
    uint8_t line[LINE];
    op.pack(line);
    std::memcpy(top_->op_line.data(), line, LINE);
    top_->op_cls = cls;
    top_->op_start = start;
    top_->op_ctx = ctx;
    top_->op_win_base = win_base_;
    top_->op_win_limit = win_limit_;
    top_->op_valid = 1;
    uint64_t t0 = cycle_;
    bool taken = false;
    while (!taken) {
      top_->clk = 0;
      top_->eval();
      taken = top_->op_ready;
      step();
      if (cycle_ - t0 > 100) {
        fail("op not taken");
        run.timeout = true;
        top_->op_valid = 0;
        return run;
      }
    }
    top_->op_valid = 0;
    uint64_t t1 = cycle_;
    while (true) {
      uint64_t age = cycle_ - t1;
      top_->op_stop = (stop_after >= 0 && age >= uint64_t(stop_after)) ? 1 : 0;
      if (each_cycle) each_cycle(age);
      step();
      if (rsp_seen_) break;
      if (age > OP_WATCHDOG) {
        fail("watchdog: no response");
        run.timeout = true;
        top_->op_stop = 0;
        return run;
      }
    }
    top_->op_stop = 0;
    run = last_;
    run.cycles = cycle_ - t1;
    step();
    if (top_->busy) fail("busy after the response");
    return run;
  }

  // Puts an op on the port and returns once it is taken.
  void start_op(const VecOp &op, int cls, uint32_t start, uint8_t ctx) {
    uint8_t line[LINE];
    op.pack(line);
    std::memcpy(top_->op_line.data(), line, LINE);
    top_->op_cls = cls;
    top_->op_start = start;
    top_->op_ctx = ctx;
    top_->op_win_base = win_base_;
    top_->op_win_limit = win_limit_;
    top_->op_valid = 1;
    bool taken = false;
    for (int i = 0; i < 100 && !taken; i++) {
      top_->clk = 0;
      top_->eval();
      taken = top_->op_ready;
      step();
    }
    top_->op_valid = 0;
    if (!taken) fail("op not taken");
  }

  // Runs an op on the engine and on the project's reference model, then
  // compares the answer, the scratchpad, the loss register and the table
  // status. The testbench's own reading of the specification (vec_ref.h)
  // runs beside it, and any disagreement between the two is reported too.
  OpRun run(const VecOp &op, int cls, uint32_t start, uint8_t ctx, int stop_after, const char *tag,
            std::function<void(uint64_t)> each_cycle = nullptr) {
    std::vector<uint8_t> own = mem_;
    pm_.spad = mem_;
    OpRun got = drive(op, cls, start, ctx, stop_after, each_cycle);
    if (got.timeout) return got;
    char msg[320];
    uint32_t stop_row = 0xffffffffu;
    if (got.status == RSP_STOPPED) {
      stop_row = got.next;
      if (got.next < start || got.next >= op.rows) fail(std::string(tag) + ": stopped with next out of range");
    }

    // Project model
    uint8_t line[LINE];
    op.pack(line);
    snr::OpOptions opt;
    opt.first_unit = start;
    if (got.status == RSP_STOPPED) opt.max_units = got.next - start;
    if (ctx & 0x80)
      for (int t = 0; t < 4; t++) opt.bank[t] = int8_t((ctx >> t) & 1);
    snr::OpResult pr = pm_.exec_op(line, snr::Class(cls), win_base_, win_limit_, opt);
    Result want;
    want.sat = pr.sat;
    if (!pr.ok()) {
      want.status = RSP_ERROR;
      want.err = pr.err;
    } else if (got.status == RSP_STOPPED && pr.next < pr.units) {
      want.status = RSP_STOPPED;
    }
    // sat of an error answer is not compared: an error ends the job and
    // discards its step, so the flag is never seen at the block's ports, and
    // the specification does not say which loads of the failing row count.
    bool sat_counts = (want.status != RSP_ERROR);
    if (got.status != want.status || got.err != want.err || (sat_counts && got.sat != want.sat)) {
      std::snprintf(msg, sizeof msg, "%s fn %d: response status %d err 0x%x sat %d, expected %d 0x%x %d", tag,
                    op.fn, got.status, got.err, got.sat, want.status, want.err, want.sat);
      fail(msg);
    }
    if (got.status == RSP_STOPPED) {
      bool ctx_ok = (got.ctx & 0xf0) == 0x80;
      for (int t = 0; t < 4; t++)
        if (pr.bank[t] >= 0 && ((got.ctx >> t) & 1) != pr.bank[t]) ctx_ok = false;
      if (!ctx_ok) {
        std::snprintf(msg, sizeof msg, "%s: ctx 0x%02x does not hold the latched banks", tag, got.ctx);
        fail(msg);
      }
    }
    compare_spad(pm_.spad, tag, op, "scratchpad");
    if (top_->loss != pm_.step.loss || bool(top_->loss_sat) != pm_.step.loss_sat) {
      std::snprintf(msg, sizeof msg, "%s: loss %016llx sat %d, expected %016llx %d", tag,
                    (unsigned long long)top_->loss, top_->loss_sat, (unsigned long long)pm_.step.loss,
                    pm_.step.loss_sat);
      fail(msg);
    }
    uint32_t status = pm_.tables[0].status_bits() | (pm_.tables[1].status_bits() << 12);
    if (top_->table_status != status) {
      std::snprintf(msg, sizeof msg, "%s: table status %06x, expected %06x", tag, top_->table_status, status);
      fail(msg);
    }

    // Own reading of the specification against the project model
    Result mine = model_.execute(op, cls, start, stop_row, ctx, win_base_, win_limit_, own);
    if (mine.status != want.status || mine.err != want.err || (sat_counts && mine.sat != want.sat) ||
        own != pm_.spad ||
        model_.st.loss != pm_.step.loss || model_.st.loss_sat != pm_.step.loss_sat ||
        model_.st.status() != status) {
      std::snprintf(msg, sizeof msg, "%s fn %d: the two references disagree (status %d/%d err 0x%x/0x%x sat %d/%d)",
                    tag, op.fn, mine.status, want.status, mine.err, want.err, mine.sat, want.sat);
      fail(msg);
      model_.st.loss = pm_.step.loss;
      model_.st.loss_sat = pm_.step.loss_sat;
    }
    mem_ = pm_.spad;
    ops_++;
    return got;
  }

  void compare_spad(const std::vector<uint8_t> &expect, const char *tag, const VecOp &op, const char *what) {
    if (expect == mem_) return;
    size_t at = 0;
    while (expect[at] == mem_[at]) at++;
    char msg[320];
    std::snprintf(msg, sizeof msg, "%s fn %d rows %d cols %d: %s differs at line %zu byte %zu (0x%02x, expected 0x%02x)",
                  tag, op.fn, op.rows, op.cols, what, at / LINE, at % LINE, mem_[at], expect[at]);
    fail(msg);
  }

  void train_start() {
    top_->train_start = 1;
    step();
    top_->train_start = 0;
    model_.st.loss = 0;
    model_.st.loss_sat = false;
    pm_.step.loss = 0;
    pm_.step.loss_sat = false;
  }

  // TABLES
  OpRun load_table(const ImageSpec &im, int cls, uint32_t at, int c0 = -1, const char *tag = "table load") {
    std::vector<uint8_t> b = image_bytes(im);
    std::memcpy(&mem_[size_t(at) * LINE], b.data(), b.size());
    VecOp op;
    op.fn = TLOAD;
    op.rows = 1;
    op.cols = 1;
    op.r[0].line = at;
    op.c0 = (c0 < 0) ? im.id : c0;
    return run(op, cls, 0, 0, -1, tag);
  }

  void load_all(int cls) {
    for (int t = 0; t < 4; t++) load_table(make_image(t), cls, table_area_);
  }

  // RANDOM DATA
  int32_t random_elem(int fmt, int frac, int mode) {
    int bits = 8 << fmt;
    int64_t lo = -(int64_t(1) << (bits - 1)), hi = (int64_t(1) << (bits - 1)) - 1;
    int64_t v;
    switch (mode) {
      case 0:  // any pattern
        v = int64_t(rng_.next());
        break;
      case 1: {  // around one, |x| < 8
        double x = (double(rng_.next() % 2000001) / 1000000.0 - 1.0) * 8.0;
        v = int64_t(std::llround(std::ldexp(x, std::min(frac, 40))));
        break;
      }
      case 2:  // extremes
        v = rng_.chance(0.5) ? lo : hi;
        if (rng_.chance(0.3)) v += rng_.range(-3, 3);
        break;
      default: {  // small integers in Q form
        double x = double(rng_.range(-64, 64)) / 16.0;
        v = int64_t(std::llround(std::ldexp(x, std::min(frac, 40))));
        break;
      }
    }
    if (bits < 64) {
      uint64_t m = (uint64_t(1) << bits) - 1;
      uint64_t u = uint64_t(v) & m;
      v = (u >> (bits - 1)) ? int64_t(u | ~m) : int64_t(u);
    }
    return int32_t(v);
  }

  void fill_ref(const Ref &r, int rows, int cols, bool one_row, int mode) {
    int sz = 1 << r.fmt;
    for (int row = 0; row < (one_row ? 1 : rows); row++) {
      size_t at = (size_t(r.line) + size_t(row) * r.pitch) * LINE;
      for (int c = 0; c < cols; c++) {
        int32_t v = random_elem(r.fmt, r.frac, mode);
        std::memcpy(&mem_[at + size_t(c) * sz], &v, sz);
      }
    }
  }

  uint32_t lines_of(const Ref &r, int cols, bool line_ref) {
    return line_ref ? 1 : uint32_t((cols * (1 << r.fmt) + 63) / 64);
  }

  // Places refs one after another from a random line, each with its own
  // pitch. Returns false when they do not fit.
  bool place(VecOp &op, uint8_t refs, uint8_t line_refs, const bool one_row[6]) {
    uint32_t at = uint32_t(rng_.range(win_base_, win_base_ + 64));
    for (int k = 0; k < 6; k++) {
      if (!((refs | line_refs) >> k & 1)) continue;
      Ref &r = op.r[k];
      uint32_t lpr = lines_of(r, op.cols, (line_refs >> k) & 1);
      r.pitch = uint16_t(lpr + (rng_.chance(0.3) ? rng_.range(0, 3) : 0));
      r.line = at;
      uint32_t span = (one_row[k] ? 0 : uint32_t(op.rows - 1) * r.pitch) + lpr;
      at += span + uint32_t(rng_.range(0, 2));
    }
    return at <= win_limit_;
  }

  int random_frac(int fmt) {
    if (rng_.chance(0.08)) return rng_.pick(std::vector<int>{0, 16, 17, 24, 31, 32, 40, 47, 48, 60, 255});
    switch (fmt) {
      case 0: return rng_.range(0, 8);
      case 1: return rng_.range(4, 14);
      default: return rng_.range(8, 20);
    }
  }

  // One random op of a function, with data, run and checked.
  void random_op(int fn, int cls, const char *tag, int stop_chance_pct = 15) {
    VecOp op;
    op.fn = uint8_t(fn);
    int big = (lanes_ == 16) ? 1 : 0;
    std::vector<int> col_set = {1, 2, 3, lanes_ - 1, lanes_, lanes_ + 1, 15, 16, 17, 31, 32, 33,
                                63, 64, 65, 100, 127, 128, 129, 200, 255, 256, 300};
    op.cols = uint16_t(rng_.pick(col_set));
    if (rng_.chance(0.04)) op.cols = uint16_t(rng_.range(700, big ? 3000 : 1200));
    op.rows = uint16_t(rng_.chance(0.8) ? rng_.range(1, 5) : rng_.range(6, 14));
    if (op.cols > 600) op.rows = uint16_t(rng_.range(1, 2));
    for (int k = 0; k < 6; k++) {
      op.r[k].fmt = uint8_t(rng_.range(0, 2));
      op.r[k].frac = uint8_t(random_frac(op.r[k].fmt));
    }
    uint8_t refs = 0, line_refs = 0;
    switch (fn) {
      case ADD: case SUB: case MUL: case MSE: case SMAX_BWD: refs = 0x0B; break;
      case SCALE: case CONVERT: case SMAX_FWD: refs = 0x09; break;
      case LN_FWD: refs = 0x1F; line_refs = 0x20; break;
      case LN_BWD: refs = 0x0F; line_refs = 0x10; break;
      case GELU: refs = 0x19; break;
    }
    if ((fn == ADD || fn == SUB || fn == MUL || fn == MSE || fn == SMAX_BWD) && rng_.chance(0.3))
      op.flags |= FLAG_BCAST1;
    if (fn == LN_BWD && rng_.chance(0.2)) op.flags |= FLAG_BCAST2;
    if ((fn == SMAX_FWD || fn == SMAX_BWD) && rng_.chance(0.6)) op.flags |= FLAG_CAUSAL;
    bool one_row[6] = {false, (op.flags & FLAG_BCAST1) || fn == LN_FWD || fn == LN_BWD,
                       (op.flags & FLAG_BCAST2) || fn == LN_FWD, false, false, false};

    int mode = rng_.range(0, 3);
    switch (fn) {
      case SCALE: case MSE:
        op.c0 = rng_.chance(0.2) ? int32_t(rng_.next()) : rng_.range(-4 << 16, 4 << 16);
        break;
      case SMAX_FWD: case SMAX_BWD:
        op.c1 = rng_.chance(0.5) ? 0 : rng_.range(-int(op.cols) - 3, int(op.cols) + 3);
        if (fn == SMAX_FWD && mode == 0) mode = 1;
        break;
      case LN_FWD:
        op.c0 = rng_.chance(0.1) ? rng_.range(-(1 << 16), 0) : rng_.range(1, 1 << 10);
        op.c1 = int32_t(uint32_t(std::llround(2147483648.0 / op.cols)));
        if (rng_.chance(0.1)) op.c1 = int32_t(rng_.next());
        break;
      case LN_BWD:
        op.c1 = int32_t(uint32_t(std::llround(2147483648.0 / op.cols)));
        break;
    }
    if (!place(op, refs, line_refs, one_row)) return;
    for (int k = 0; k < 3; k++)
      if (refs >> k & 1) fill_ref(op.r[k], op.rows, op.cols, one_row[k], (rng_.chance(0.8) ? mode : rng_.range(0, 3)));
    if (fn == LN_BWD) {
      for (int row = 0; row < op.rows; row++) {
        Ref &r = op.r[4];
        int32_t v = random_elem(r.fmt, r.frac, rng_.chance(0.8) ? 1 : 0);
        std::memcpy(&mem_[(size_t(r.line) + size_t(row) * r.pitch) * LINE], &v, 1 << r.fmt);
      }
    }
    int stop_after = rng_.chance(stop_chance_pct / 100.0) ? rng_.range(0, 400) : -1;
    OpRun got = run(op, cls, 0, 0, stop_after, tag);
    // Resume a stopped op where it left off, with its context.
    int guard = 0;
    while (got.status == RSP_STOPPED && guard++ < 50 && !got.timeout) {
      int again = rng_.chance(0.5) ? rng_.range(0, 300) : -1;
      got = run(op, cls, got.next, got.ctx, again, tag);
    }
  }

  // ACCESS
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  int ops() const { return ops_; }
  std::vector<uint8_t> &mem() { return mem_; }
  Model &model() { return model_; }
  Rng &rng() { return rng_; }
  Vtb_vec *top() { return top_; }
  void set_ready(double rd, double wr) {
    p_rd_ = rd;
    p_wr_ = wr;
  }
  void set_window(uint16_t base, uint16_t limit) {
    win_base_ = base;
    win_limit_ = limit;
  }
  uint16_t win_limit() const { return win_limit_; }
  int lanes() const { return lanes_; }
  int lines() const { return lines_; }
  uint32_t table_area() const { return table_area_; }

 private:
  Vtb_vec *top_;
#ifdef VEC_TRACE
  VerilatedVcdC *trace_ = nullptr;
#endif
  int lanes_;
  int lines_;
  Rng rng_;
  snr::Model pm_;
  Model model_;
  std::vector<uint8_t> mem_;
  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> rsp_q_;
  uint64_t cycle_ = 0;
  double p_rd_ = 1.0, p_wr_ = 1.0;
  uint16_t win_base_ = 0, win_limit_ = 0;
  uint32_t table_area_ = 8;
  OpRun last_;
  bool rsp_seen_ = false;
  int errors_ = 0;
  int ops_ = 0;
  uint64_t writes_ = 0;
};

// TESTS
struct Suite {
  int lanes, lines;
  uint64_t seed;
  int passed = 0, failed = 0;

  void report(const char *name, Bench &b) {
    if (b.errors() == 0) {
      passed++;
      std::printf("PASS %s (%d ops, %llu cycles)\n", name, b.ops(), (unsigned long long)b.cycle());
    } else {
      failed++;
      std::printf("FAIL %s (%d errors)\n", name, b.errors());
    }
    std::fflush(stdout);
  }

  std::unique_ptr<Bench> bench(uint64_t salt) {
    auto b = std::make_unique<Bench>(lanes, lines, seed * 131 + salt);
    uint16_t limit = uint16_t(std::min(lines, 65535));
    b->set_window(0, limit);
    return b;
  }

  // Every function with random shapes, formats and backpressure.
  void random_functions(int count) {
    auto b = bench(1);
    b->load_all(0);
    b->load_all(1);
    const std::vector<std::pair<double, double>> ready = {{1.0, 1.0}, {0.7, 0.8}, {0.3, 0.5}, {1.0, 0.2}};
    for (int i = 0; i < count; i++) {
      auto r = ready[(i / 20) % ready.size()];
      b->set_ready(r.first, r.second);
      int fn = b->rng().range(0, 10);
      int cls = (fn == MSE) ? 0 : b->rng().range(0, 1);
      b->set_window(uint16_t(b->table_area() + 8), uint16_t(b->lines()));
      b->random_op(fn, cls, "random");
      b->set_window(0, uint16_t(b->lines()));
      if (b->rng().chance(0.05)) {
        int t = b->rng().range(0, 3);
        b->load_table(b->rng().chance(0.3) ? random_image(b->rng(), t) : make_image(t), b->rng().range(0, 1),
                      b->table_area(), -1, "reload");
      }
      if (b->errors()) break;
    }
    report("random_functions", *b);
  }

  // Random images, including saturating slopes and every range policy.
  void random_tables(int count) {
    auto b = bench(2);
    b->set_ready(0.8, 0.8);
    for (int i = 0; i < count; i++) {
      for (int t = 0; t < 4; t++) b->load_table(random_image(b->rng(), t), 0, b->table_area());
      b->set_window(uint16_t(b->table_area() + 8), uint16_t(b->lines()));
      for (int k = 0; k < 4; k++) b->random_op(b->rng().pick(std::vector<int>{SMAX_FWD, LN_FWD, GELU}), 0, "random table", 0);
      b->set_window(0, uint16_t(b->lines()));
      if (b->errors()) break;
    }
    report("random_tables", *b);
  }

  // The first causal row has one valid element.
  void first_causal_row() {
    auto b = bench(3);
    b->load_all(0);
    for (int cols : {1, lanes, lanes + 3, 70}) {
      VecOp op;
      op.fn = SMAX_FWD;
      op.flags = FLAG_CAUSAL;
      op.rows = 3;
      op.cols = uint16_t(cols);
      op.c1 = 0;
      op.r[0] = {200, 4, 1, 8};
      op.r[3] = {300, 4, 1, 14};
      b->fill_ref(op.r[0], op.rows, op.cols, false, 1);
      b->run(op, 0, 0, 0, -1, "first causal row");
      int16_t a0;
      std::memcpy(&a0, &b->mem()[size_t(300) * LINE], 2);
      // exp(0) normalized by itself is one, 2^14 at binary point 14.
      if (std::abs(a0 - (1 << 14)) > 64) b->fail("first causal row is not one");
      for (int c = 1; c < cols; c++) {
        int16_t v;
        std::memcpy(&v, &b->mem()[size_t(300) * LINE + 2 * c], 2);
        if (v != 0) b->fail("masked element of the first causal row is not zero");
      }
    }
    report("first_causal_row", *b);
  }

  // All-equal LayerNorm rows: xhat is exactly zero and y equals beta.
  void zero_variance() {
    auto b = bench(4);
    b->load_all(0);
    for (int cols : {1, 7, lanes, 64, 255}) {
      VecOp op;
      op.fn = LN_FWD;
      op.rows = 2;
      op.cols = uint16_t(cols);
      op.c0 = 16;
      op.c1 = int32_t(uint32_t(std::llround(2147483648.0 / cols)));
      op.r[0] = {100, 16, 2, 16};
      op.r[1] = {140, 16, 2, 16};
      op.r[2] = {160, 16, 2, 16};
      op.r[3] = {200, 16, 2, 16};
      op.r[4] = {240, 16, 2, 16};
      op.r[5] = {280, 1, 2, 16};
      b->fill_ref(op.r[1], 1, cols, true, 1);
      b->fill_ref(op.r[2], 1, cols, true, 1);
      for (int row = 0; row < 2; row++) {
        int32_t x = (row == 0) ? (3 << 16) + 12345 : -(1 << 30);
        for (int c = 0; c < cols; c++)
          std::memcpy(&b->mem()[(size_t(100) + row * 16) * LINE + 4 * c], &x, 4);
      }
      b->run(op, 0, 0, 0, -1, "zero variance");
      for (int row = 0; row < 2; row++)
        for (int c = 0; c < cols; c++) {
          int32_t y, xh, beta;
          std::memcpy(&y, &b->mem()[(size_t(200) + row * 16) * LINE + 4 * c], 4);
          std::memcpy(&xh, &b->mem()[(size_t(240) + row * 16) * LINE + 4 * c], 4);
          std::memcpy(&beta, &b->mem()[size_t(160) * LINE + 4 * c], 4);
          if (xh != 0 || y != beta) b->fail("zero-variance row: xhat not 0 or y not beta");
        }
    }
    report("zero_variance", *b);
  }

  // Full-scale rows in LayerNorm forward and backward and softmax backward.
  void full_scale() {
    auto b = bench(5);
    b->load_all(0);
    int big = (lanes == 16) ? 4000 : 1500;
    for (int fn : {LN_FWD, LN_BWD, SMAX_BWD}) {
      for (int cols : {lanes, 255, big}) {
        VecOp op;
        op.fn = uint8_t(fn);
        op.rows = 2;
        op.cols = uint16_t(cols);
        op.c0 = 1;
        op.c1 = (fn == SMAX_BWD) ? cols : int32_t(uint32_t(std::llround(2147483648.0 / cols)));
        uint32_t lpr = uint32_t((cols * 4 + 63) / 64);
        uint32_t at = 100;
        for (int k = 0; k < 6; k++) {
          op.r[k] = {at, uint16_t(lpr), 2, 16};
          at += 2 * lpr + 1;
        }
        op.r[(fn == LN_FWD) ? 5 : 4].pitch = 1;
        for (int k = 0; k < 3; k++) b->fill_ref(op.r[k], 2, cols, false, 2);
        if (fn == LN_BWD) {
          int32_t big_rstd = 0x7fffffff;
          for (int row = 0; row < 2; row++)
            std::memcpy(&b->mem()[(size_t(op.r[4].line) + row) * LINE], &big_rstd, 4);
        }
        b->run(op, 0, 0, 0, -1, "full scale");
      }
    }
    report("full_scale", *b);
  }

  // The loss register saturates, keeps its flag, and clears at a training start.
  void loss_saturation() {
    auto b = bench(6);
    VecOp op;
    op.fn = MSE;
    op.rows = 3;
    op.cols = 8;
    op.c0 = 1 << 16;
    op.r[0] = {100, 1, 2, 16};
    op.r[1] = {110, 1, 2, 16};
    op.r[3] = {120, 1, 2, 16};
    for (int c = 0; c < 8; c++) {
      int32_t hi = 0x7fffffff, lo = int32_t(0x80000000u);
      for (int row = 0; row < 3; row++) {
        std::memcpy(&b->mem()[(size_t(100) + row) * LINE + 4 * c], &hi, 4);
        std::memcpy(&b->mem()[(size_t(110) + row) * LINE + 4 * c], &lo, 4);
      }
    }
    b->run(op, 0, 0, 0, -1, "loss saturation");
    if (!b->top()->loss_sat || b->top()->loss != ~0ull) b->fail("loss did not saturate");
    b->run(op, 0, 0, 0, -1, "loss stays saturated");
    // A row that adds nothing must leave the flag set.
    VecOp same = op;
    same.r[1] = op.r[0];
    b->run(same, 0, 0, 0, -1, "loss adds zero");
    if (!b->top()->loss_sat) b->fail("loss flag not sticky");
    b->train_start();
    if (b->top()->loss_sat || b->top()->loss != 0) b->fail("training start did not clear the loss");
    op.r[0].frac = 24;
    op.r[1].frac = 24;
    b->run(op, 0, 0, 0, -1, "loss after clear");
    report("loss_saturation", *b);
  }

  // A reload of the same class while a softmax is stopped, and loads of the
  // other class in between; the resumed softmax keeps its latched images.
  void reload_in_flight() {
    auto b = bench(7);
    b->set_ready(0.9, 0.9);
    uint32_t img_a = b->table_area(), img_b = img_a + 20, img_c = img_a + 40;
    b->load_all(0);
    b->load_all(1);
    VecOp op;
    op.fn = SMAX_FWD;
    op.flags = FLAG_CAUSAL;
    // Enough rows that every stop below lands inside the op in both builds.
    op.rows = 64;
    op.cols = 40;
    op.c1 = 4;
    op.r[0] = {400, 2, 1, 10};
    op.r[3] = {600, 2, 1, 14};
    b->fill_ref(op.r[0], op.rows, op.cols, false, 1);
    VecOp inf = op;
    inf.r[0].line = 800;
    inf.r[3].line = 1000;
    b->fill_ref(inf.r[0], inf.rows, inf.cols, false, 1);
    for (int round = 0; round < 6; round++) {
      OpRun got = b->run(op, 0, 0, 0, 150 + 40 * round, "softmax before stop");
      uint32_t next = got.next;
      uint8_t ctx = got.ctx;
      if (got.status != RSP_STOPPED) b->fail("softmax was not stopped");
      // Inference reloads its own exp and reciprocal images and runs.
      b->load_table(random_image(b->rng(), TBL_EXP), 1, img_b);
      b->load_table(make_image(TBL_RECIP), 1, img_c);
      b->run(inf, 1, 0, 0, -1, "inference softmax");
      // Training reloads its exp image while its softmax is stopped.
      ImageSpec fresh = (round % 2) ? random_image(b->rng(), TBL_EXP) : make_image(TBL_EXP);
      b->load_table(fresh, 0, img_a);
      while (got.status == RSP_STOPPED) {
        got = b->run(op, 0, next, ctx, (round % 3 == 0) ? 60 : -1, "softmax resumed");
        next = got.next;
        ctx = got.ctx;
      }
      b->run(op, 0, 0, 0, -1, "softmax on the new image");
    }
    report("reload_in_flight", *b);
  }

  // Ops that need a table that was never loaded fail before any write.
  void table_never_loaded() {
    auto b = bench(8);
    for (int fn : {SMAX_FWD, LN_FWD, GELU}) b->random_op(fn, 0, "never loaded", 0);
    b->load_table(make_image(TBL_EXP), 0, b->table_area());
    b->random_op(SMAX_FWD, 0, "reciprocal never loaded", 0);
    b->random_op(SMAX_FWD, 1, "other class never loaded", 0);
    report("table_never_loaded", *b);
  }

  // Every bad header field fails the load, leaves the shadow bank invalid and
  // keeps the active image.
  void bad_table() {
    auto b = bench(9);
    b->load_all(0);
    uint32_t at = b->table_area();
    for (int field = 0; field < 8; field++) {
      ImageSpec im = make_image(field % 4);
      int c0 = -1;
      switch (field) {
        case 0: im.n = 0; break;
        case 1: im.n = 65; break;
        case 2: im.s = 25; break;
        case 3: im.below = 3; break;
        case 4: im.above = 7; break;
        case 5: c0 = (im.id + 1) % 4; break;
        case 6: im.n = 64; break;
        default: break;
      }
      if (im.n > 64) {
        im.v.resize(im.n);
        im.d.resize(im.n);
        im.w.resize(im.n);
        im.e.resize(im.n);
      }
      std::vector<uint8_t> bytes = image_bytes(im);
      if (field == 6) bytes[0] ^= 1;  // magic
      if (field == 7) bytes[5] = 200;
      std::memcpy(&b->mem()[size_t(at) * LINE], bytes.data(), std::min<size_t>(bytes.size(), 18 * LINE));
      VecOp op;
      op.fn = TLOAD;
      op.r[0].line = at;
      op.c0 = (c0 < 0) ? im.id : c0;
      OpRun got = b->run(op, 0, 0, 0, -1, "bad header");
      if (got.err != ERR_BAD_TABLE) b->fail("bad header not refused");
      for (int fn : {SMAX_FWD, LN_FWD, GELU}) b->random_op(fn, 0, "after bad header", 0);
    }
    // An image whose header is inside the window and whose entries are not.
    ImageSpec im = make_image(TBL_GELU);
    b->set_window(0, uint16_t(at + 10));
    OpRun got = b->load_table(im, 0, at, -1, "entries past the window");
    if (got.err != ERR_WINDOW) b->fail("entries past the window not refused");
    b->set_window(0, uint16_t(b->lines()));
    b->random_op(GELU, 0, "after the window refusal", 0);
    report("bad_table", *b);
  }

  // Field, class and window errors, and a LayerNorm row with v <= 0.
  void op_errors() {
    auto b = bench(10);
    b->load_all(0);
    b->load_all(1);
    VecOp op;
    op.fn = ADD;
    op.rows = 3;
    op.cols = 20;
    op.r[0] = {100, 2, 1, 8};
    op.r[1] = {110, 2, 1, 8};
    op.r[3] = {120, 2, 1, 8};
    for (int code : {12, 13, 64, 255}) {
      VecOp bad = op;
      bad.fn = uint8_t(code);
      b->run(bad, 0, 0, 0, -1, "unknown function");
    }
    VecOp bad = op;
    bad.rows = 0;
    b->run(bad, 0, 0, 0, -1, "no rows");
    bad = op;
    bad.cols = 0;
    b->run(bad, 0, 0, 0, -1, "no columns");
    for (int k : {0, 1, 3}) {
      bad = op;
      bad.r[k].fmt = 3;
      b->run(bad, 0, 0, 0, -1, "bad format");
    }
    bad = op;
    bad.fn = TLOAD;
    bad.c0 = 4;
    b->run(bad, 0, 0, 0, -1, "bad table id");
    for (int rows : {0, 1}) {
      bad = op;
      bad.fn = TLOAD;
      bad.rows = uint16_t(rows);
      bad.cols = uint16_t(1 - rows);
      bad.c0 = TBL_GELU;
      b->run(bad, 0, 0, 0, -1, "table load without rows or columns");
    }
    bad = op;
    bad.fn = MSE;
    b->run(bad, 1, 0, 0, -1, "mse in inference");
    for (int k : {0, 1, 3}) {
      bad = op;
      b->set_window(105, 200);
      if (k != 0) b->set_window(90, uint16_t(op.r[k].line + 2));
      b->run(bad, 0, 0, 0, -1, "window");
      b->set_window(0, uint16_t(b->lines()));
    }
    // LayerNorm with a negative eps and a constant row fails at that row.
    VecOp ln;
    ln.fn = LN_FWD;
    ln.rows = 4;
    ln.cols = 33;
    ln.c0 = -5;
    ln.c1 = int32_t(uint32_t(std::llround(2147483648.0 / 33)));
    for (int k = 0; k < 6; k++) ln.r[k] = {uint32_t(200 + 20 * k), 3, 1, 10};
    ln.r[5].pitch = 1;
    b->fill_ref(ln.r[0], 4, 33, false, 1);
    b->fill_ref(ln.r[1], 1, 33, true, 1);
    b->fill_ref(ln.r[2], 1, 33, true, 1);
    for (int c = 0; c < 33; c++) {
      int16_t x = 77;
      std::memcpy(&b->mem()[(size_t(200) + 2 * 3) * LINE + 2 * c], &x, 2);
    }
    OpRun got = b->run(ln, 0, 0, 0, -1, "variance not positive");
    if (got.err != ERR_BAD_OP) b->fail("LayerNorm with v <= 0 not refused");

    // The failing row at each place in a row group, and after a start row.
    // Rows before it must be complete and no later row written.
    const int err_cases[][3] = {{0, 6, 0}, {3, 9, 0}, {5, 9, 1}, {6, 7, 2}, {4, 12, 4}};
    for (const auto &e : err_cases) {
      ln.rows = uint16_t(e[1]);
      for (int k = 0; k < 6; k++) ln.r[k] = {uint32_t(400 + 40 * k), 3, 1, 10};
      ln.r[5].pitch = 1;
      b->fill_ref(ln.r[0], e[1], 33, false, 1);
      b->fill_ref(ln.r[1], 1, 33, true, 1);
      b->fill_ref(ln.r[2], 1, 33, true, 1);
      for (int c = 0; c < 33; c++) {
        int16_t x = -1234;
        std::memcpy(&b->mem()[(size_t(400) + 3 * size_t(e[0])) * LINE + 2 * c], &x, 2);
      }
      got = b->run(ln, 0, uint32_t(e[2]), 0, -1, "variance not positive in a group");
      if (got.err != ERR_BAD_OP) b->fail("LayerNorm with v <= 0 in a row group not refused");
    }
    report("op_errors", *b);
  }

  // Stops at random points of every multi-pass function, with backpressure.
  void stop_resume(int count) {
    auto b = bench(11);
    b->load_all(0);
    b->load_all(1);
    b->set_ready(0.6, 0.6);
    for (int i = 0; i < count; i++) {
      int fn = b->rng().pick(std::vector<int>{SMAX_FWD, SMAX_BWD, LN_FWD, LN_BWD, MSE, GELU, ADD});
      b->set_window(uint16_t(b->table_area() + 8), uint16_t(b->lines()));
      b->random_op(fn, 0, "stop and resume", 90);
      b->set_window(0, uint16_t(b->lines()));
      if (b->errors()) break;
    }
    report("stop_resume", *b);
  }

  // Reset in the middle of an op, then an op in the first cycle after it.
  void reset_mid_op() {
    auto b = bench(12);
    b->load_all(0);
    b->load_all(1);
    VecOp op;
    op.fn = GELU;
    op.rows = 8;
    op.cols = 200;
    op.r[0] = {300, 8, 2, 16};
    op.r[3] = {400, 8, 2, 16};
    op.r[4] = {500, 8, 2, 16};
    b->fill_ref(op.r[0], 8, 200, false, 1);
    for (int when : {3, 60, 200}) {
      b->set_ready(0.7, 0.5);
      b->start_op(op, 0, 0, 0);
      for (int i = 0; i < when; i++) b->step();
      if (!b->top()->busy) b->fail("op finished before the reset");
      b->reset(3);
      // The op was cut off, so what the engine wrote becomes the new image.
      if (b->top()->table_status != 0) b->fail("table state survived reset");
      OpRun got = b->run(op, 0, 0, 0, -1, "first op after reset");
      if (got.err != ERR_NO_TABLE) b->fail("op after reset did not see the tables cleared");
      if (got.cycles > 20) b->fail("op after reset was slow to answer");
      b->load_all(0);
      b->run(op, 0, 0, 0, -1, "after reload");
    }
    report("reset_mid_op", *b);
  }

  // One op of INT16 rows at binary point 10 for the rate tests, refs packed
  // one after another from line 100, broadcast rows as one row.
  VecOp rate_op(Bench &b, int fn, int rows, int cols, int flags) {
    VecOp op;
    op.fn = uint8_t(fn);
    op.flags = uint8_t(flags);
    op.rows = uint16_t(rows);
    op.cols = uint16_t(cols);
    op.c0 = 16;
    op.c1 = (fn == LN_FWD || fn == LN_BWD) ? int32_t(uint32_t(std::llround(2147483648.0 / cols))) : 0;
    uint8_t used = 0x09;
    switch (fn) {
      case LN_FWD: used = 0x3f; break;
      case LN_BWD: used = 0x1f; break;
      case GELU: used = 0x19; break;
      case SMAX_FWD: case SCALE: case CONVERT: used = 0x09; break;
      default: used = 0x0b; break;
    }
    uint32_t lpr = uint32_t((cols * 2 + 63) / 64);
    uint32_t at = 100;
    for (int k = 0; k < 6; k++) {
      if (!(used >> k & 1)) continue;
      bool line_ref = (fn == LN_FWD && k == 5) || (fn == LN_BWD && k == 4);
      bool one_row = (k == 1 && (fn == LN_FWD || fn == LN_BWD)) || (k == 2 && fn == LN_FWD);
      op.r[k] = {at, uint16_t(line_ref ? 1 : lpr), 1, 10};
      at += (one_row ? 1 : uint32_t(rows)) * (line_ref ? 1 : lpr) + 1;
      b.fill_ref(op.r[k], rows, line_ref ? 1 : cols, one_row, 1);
    }
    if (at > uint32_t(b.lines())) b.fail("rate op does not fit the scratchpad");
    return op;
  }

  // Rows of 64, 128 and 256 elements in ops of 128 rows (T of the reference
  // layer), against one chunk a cycle in every pass. Figures only: the
  // bound is in the top-level perf test.
  void row_rates() {
    auto b = bench(14);
    b->load_all(0);
    const struct {
      const char *name;
      int fn, passes;
    } fns[] = {{"softmax fwd", SMAX_FWD, 3}, {"softmax bwd", SMAX_BWD, 2}, {"layernorm fwd", LN_FWD, 3},
               {"layernorm bwd", LN_BWD, 2}};
    std::printf("  %-14s %5s %5s %8s %9s %9s %7s\n", "function", "rows", "cols", "cycles", "cyc/elem", "chunk", "ratio");
    for (const auto &f : fns) {
      for (int cols : {64, 128, 256}) {
        VecOp op = rate_op(*b, f.fn, 128, cols, 0);
        OpRun got = b->run(op, 0, 0, 0, -1, f.name);
        double per = double(got.cycles) / (128.0 * cols);
        double chunk = double(f.passes) / lanes;
        std::printf("  %-14s %5d %5d %8llu %9.3f %9.3f %7.3f\n", f.name, 128, cols, (unsigned long long)got.cycles,
                    per, chunk, per / chunk);
        if (b->errors()) break;
      }
    }
    report("row_rates", *b);
  }

  // Many short rows back to back, from one element to a few chunks, first
  // with no backpressure for the figures, then with random grants.
  void short_rows() {
    auto b = bench(15);
    b->load_all(0);
    const struct {
      const char *name;
      int fn, flags;
    } fns[] = {{"softmax fwd", SMAX_FWD, 0}, {"softmax causal", SMAX_FWD, FLAG_CAUSAL},
               {"softmax bwd", SMAX_BWD, 0}, {"layernorm fwd", LN_FWD, 0},
               {"layernorm bwd", LN_BWD, 0}, {"gelu", GELU, 0},
               {"add", ADD, 0}, {"mse", MSE, 0}};
    const int rows = 131;
    std::vector<int> widths = {1, lanes, lanes + 1, 2 * lanes + 1, 24};
    if (lanes > 1) widths.insert(widths.begin() + 1, lanes - 1);
    std::printf("  %-14s %5s %5s %8s %9s %9s\n", "function", "rows", "cols", "cycles", "cyc/elem", "cyc/row");
    for (const auto &f : fns) {
      for (int cols : widths) {
        b->set_ready(1.0, 1.0);
        VecOp op = rate_op(*b, f.fn, rows, cols, f.flags);
        OpRun got = b->run(op, 0, 0, 0, -1, f.name);
        std::printf("  %-14s %5d %5d %8llu %9.3f %9.2f\n", f.name, rows, cols, (unsigned long long)got.cycles,
                    double(got.cycles) / (double(rows) * cols), double(got.cycles) / rows);
        b->set_ready(0.5, 0.6);
        op = rate_op(*b, f.fn, rows, cols, f.flags);
        b->run(op, 0, 0, 0, -1, f.name);
        if (b->errors()) break;
      }
    }
    report("short_rows", *b);
  }

  // Cycles of a few reference-workload shapes with no backpressure.
  void throughput() {
    auto b = bench(13);
    b->load_all(0);
    struct Shape {
      const char *name;
      int fn, rows, cols, flags, passes;
    };
    std::vector<Shape> shapes;
    const std::vector<std::pair<const char *, std::pair<int, int>>> fns = {
        {"softmax fwd", {SMAX_FWD, 3}}, {"softmax bwd", {SMAX_BWD, 2}}, {"layernorm fwd", {LN_FWD, 3}},
        {"layernorm bwd", {LN_BWD, 2}}, {"gelu", {GELU, 1}},           {"add", {ADD, 1}},
        {"mse", {MSE, 1}}};
    for (const auto &f : fns)
      for (int cols : {64, 256, 1024}) shapes.push_back({f.first, f.second.first, 16, cols, 0, f.second.second});
    shapes.push_back({"softmax fwd causal", SMAX_FWD, 128, 128, FLAG_CAUSAL, 3});
    shapes.push_back({"softmax bwd causal", SMAX_BWD, 128, 128, FLAG_CAUSAL, 2});
    std::printf("  %-20s %5s %5s %8s %9s %9s\n", "function", "rows", "cols", "cycles", "cyc/elem", "ideal");
    for (const Shape &s : shapes) {
      VecOp op;
      op.fn = uint8_t(s.fn);
      op.flags = uint8_t(s.flags);
      op.rows = uint16_t(s.rows);
      op.cols = uint16_t(s.cols);
      op.c0 = 16;
      op.c1 = (s.fn == LN_FWD || s.fn == LN_BWD) ? int32_t(uint32_t(std::llround(2147483648.0 / s.cols))) : 0;
      uint32_t lpr = uint32_t((s.cols * 2 + 63) / 64);
      uint32_t at = 100;
      for (int k = 0; k < 6; k++) {
        bool line_ref = (s.fn == LN_FWD && k == 5) || (s.fn == LN_BWD && k == 4);
        op.r[k] = {at, uint16_t(line_ref ? 1 : lpr), 1, 10};
        at += uint32_t(s.rows) * (line_ref ? 1 : lpr) + 1;
        b->fill_ref(op.r[k], s.rows, s.cols, false, 1);
      }
      OpRun got = b->run(op, 0, 0, 0, -1, s.name);
      double elems = double(s.rows) * s.cols;
      std::printf("  %-20s %5d %5d %8llu %9.3f %9.3f\n", s.name, s.rows, s.cols, (unsigned long long)got.cycles,
                  double(got.cycles) / elems, double(s.passes) / lanes);
      if (b->errors()) break;
    }
    report("throughput", *b);
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  int lanes = 4;
  uint64_t seed = 1;
  int scale = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+lanes=", 0) == 0) lanes = std::atoi(a.c_str() + 7);
    if (a.rfind("+seed=", 0) == 0) seed = std::strtoull(a.c_str() + 6, nullptr, 0);
    if (a.rfind("+scale=", 0) == 0) scale = std::atoi(a.c_str() + 7);
    if (a.rfind("+rdlat=", 0) == 0) rd_lat = std::max(1, std::atoi(a.c_str() + 7));
  }
  int lines = (lanes == 16) ? 32768 : 4096;
  std::printf("vector unit testbench: %d lanes, %d lines, seed %llu\n", lanes, lines, (unsigned long long)seed);
  Suite s{lanes, lines, seed};
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+only=", 0) == 0) only = a.substr(6);
  }
  const std::vector<std::pair<const char *, std::function<void()>>> tests = {
      {"first_causal_row", [&] { s.first_causal_row(); }},
      {"zero_variance", [&] { s.zero_variance(); }},
      {"full_scale", [&] { s.full_scale(); }},
      {"loss_saturation", [&] { s.loss_saturation(); }},
      {"reload_in_flight", [&] { s.reload_in_flight(); }},
      {"table_never_loaded", [&] { s.table_never_loaded(); }},
      {"bad_table", [&] { s.bad_table(); }},
      {"op_errors", [&] { s.op_errors(); }},
      {"reset_mid_op", [&] { s.reset_mid_op(); }},
      {"random_tables", [&] { s.random_tables(15 * scale); }},
      {"stop_resume", [&] { s.stop_resume(120 * scale); }},
      {"random_functions", [&] { s.random_functions(600 * scale); }},
      {"throughput", [&] { s.throughput(); }},
      {"row_rates", [&] { s.row_rates(); }},
      {"short_rows", [&] { s.short_rows(); }},
  };
  for (const auto &t : tests)
    if (only.empty() || only == t.first) t.second();
  std::printf("%d passed, %d failed\n", s.passed, s.failed);
  return s.failed ? 1 : 0;
}

#include "step_program.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <map>
#include <sstream>
#include <stdexcept>

#include "step_builder.h"

namespace step {

using namespace snr;

namespace {

// MEMORY MAP
constexpr uint64_t kRingAddr = 0x10000;
constexpr unsigned kRingLog2 = 2;
constexpr uint64_t kProgAddr = 0x100000;
constexpr uint64_t kConstAddr = 0x200000;
constexpr uint64_t kInputAddr = 0x300000;
constexpr uint64_t kWeightAddr = 0x400000;
constexpr uint64_t kAccAddr = 0x800000;
constexpr uint64_t kSpillAddr = 0x1000000;
constexpr uint64_t kParamAddr = 0x4000000;

constexpr uint8_t kEntryConst = 0;
constexpr uint8_t kEntryInput = 1;
constexpr uint8_t kEntryWeights = 2;
constexpr uint8_t kEntrySpill = 3;
constexpr uint8_t kEntryAcc = 4;
constexpr uint8_t kEntryParam = 8;  // three per trainable tensor: master, momentum, working copy

uint64_t round_up(uint64_t x, uint64_t to) { return (x + to - 1) / to * to; }

// BINARY POINTS
// Fraction bits of every stored activation and gradient. INT32 partial sums
// keep 16 so the vector unit loads them exactly.
const std::map<std::string, int>& fracs() {
  static const std::map<std::string, int> table = {
      // forward
      {"n1", 11}, {"xhat1", 11}, {"rstd", 16}, {"u", 11}, {"q", 11}, {"k", 11}, {"v", 11},
      {"s", 11}, {"p", 14}, {"ctx", 11}, {"attn", 12}, {"h1", 11}, {"n2", 11},
      {"xhat2", 11}, {"z", 11}, {"g", 11}, {"gd", 14}, {"acc", 16}, {"y", 16}, {"dy", 12},
      // backward
      {"dv2", 12}, {"dg", 13}, {"dz", 13}, {"dv1", 12}, {"dn2", 13}, {"dh1", 12}, {"dvo", 12},
      {"dc", 12}, {"dp", 8}, {"ds", 12}, {"dq", 13}, {"dk", 11}, {"dv", 10}, {"dvq", 14},
      {"dvk", 12}, {"dvv", 11}, {"dn1", 10}, {"prod_ln1", 9}, {"prod_ln2", 10}, {"norm", 11}};
  return table;
}

int frac(const std::string& name) {
  auto it = fracs().find(name);
  if (it == fracs().end()) throw std::logic_error("no binary point for " + name);
  return it->second;
}

// Binary points of the accumulated gradients, by trainable tensor.
int grad_frac(const std::string& name) {
  static const std::map<std::string, int> table = {
      {"ln1_gamma", 21}, {"ln1_beta", 21}, {"q_a", 24}, {"q_b", 23}, {"k_a", 23}, {"k_b", 23},
      {"v_a", 21},       {"v_b", 21},      {"o_a", 20}, {"o_b", 20}, {"ln2_gamma", 21}, {"ln2_beta", 22},
      {"f1_a", 22},      {"f1_b", 22},     {"f2_a", 20}, {"f2_b", 20}};
  return table.at(name);
}

Ref ref(const Buf& b, int frac_bits) {
  if (frac_bits < 0 || frac_bits > 40) throw std::logic_error(b.name + ": binary point out of range");
  return Ref{b.line, uint16_t(b.lpitch), b.fmt, uint8_t(frac_bits)};
}

class Layer {
 public:
  Layer(const Case& c, const Plan& plan, const Hyper& hyper, uint32_t prog_lines, bool check);
  void emit();
  unsigned finalize() {
    if (plan_.unroll) b_.reorder();
    return b_.finalize();
  }
  StepImage image() const;

 private:
  struct Param {
    ParamSlot slot;
    Mat wc;   // working copy, one row per line
    Mat acc;  // INT32 gradient accumulator, flat
  };

  // layout
  void lay_out_memory();
  void lay_out_resident();
  Mat& spill(const std::string& name) { return spill_.at(name); }
  Param& param(const std::string& name);
  Buf wc(const std::string& name, Idx row, unsigned rows);
  Buf wc_cols(const std::string& name, Idx col, unsigned cols);

  // vector ops
  void vadd(const Buf& x, const Buf& y, const Buf& out, bool grad, const std::string& note, uint8_t bcast = 0);
  void vmul(const Buf& x, const Buf& y, const Buf& out, bool grad, const std::string& note, uint8_t bcast = 0);
  void convert(const Buf& x, const Buf& out, bool grad, const std::string& note);
  void ln_fwd(const Buf& x, const Buf& gamma, const Buf& beta, const Buf& y, const Buf& xhat, const Buf& rstd);
  void ln_bwd(const Buf& dy, const Buf& gamma, const Buf& xhat, const Buf& rstd, const Buf& dx);
  void softmax(const Buf& s, const Buf& p, unsigned offset, bool grad);
  void softmax_bwd(const Buf& p, const Buf& dp, const Buf& ds, unsigned offset);
  void gelu(const Buf& z, const Buf& g, const Buf& gd);
  void mse(const Buf& y, const Buf& t, const Buf& dy);
  void zero(const Buf& shape, const Buf& out, bool grad);

  // Runs body once per chunk, as a loop where the program must stay short and
  // every view it takes can follow a loop index, otherwise unrolled.
  template <typename Body>
  void chunks(unsigned count, bool loop, Body body) {
    if (loop && !plan_.unroll && count > 1 && b_.open_loops() < 2) {
      Idx v = b_.begin_loop(count);
      body(v);
      b_.end_loop();
      return;
    }
    for (unsigned i = 0; i < count; i++) body(Idx(i));
  }

  // layer pieces
  void init();
  void microbatch(Idx mb, bool first);
  void copy_sequence(Idx mb);
  void project(const Buf& x, const std::string& w, const Buf& u, const std::string& up, const Buf& out, bool grad,
               const std::string& note);
  void project_back(const Buf& dy, const std::string& w, const Buf& dv, const std::string& down, const Buf& out,
                    const std::string& note);
  void sum_into(Buf& acc, Buf& spare, Buf& part, bool first, bool grad, const std::string& note);
  void forward_qkv();
  void forward_attention();
  void forward_out_ffn();
  void backward_ffn_out();
  void backward_attention();
  void backward_qkv();
  void weight_gradients(bool first);
  void grad_job(const std::string& a_src, const std::string& norm,
                const std::vector<std::pair<std::string, std::string>>& jobs, bool first);
  void norm_job(const std::string& norm, const std::string& dn, const std::string& xhat, bool first);
  void accumulate(Param& p, const Buf& g, Idx row, unsigned rows, Idx col, unsigned cols, bool first);
  void optimizer();

  const Case& c_;
  const Plan plan_;
  const Hyper hyper_;
  const Shape s_;
  Builder b_;
  uint32_t prog_lines_;

  std::map<std::string, Mat> spill_;
  std::map<std::string, Mat> frozen_;
  std::vector<Param> params_;
  Mat input_;
  uint64_t input_stride_ = 0;
  std::vector<Segment> memory_;
  std::vector<EntrySetup> entries_;
  Buf consts_;
  std::array<uint32_t, 4> table_line_{};
  uint32_t ones_line_ = 0;
  int sqrt_mul_ = 1, sqrt_exp_ = 0;  // 1 / sqrt(head_dim)
};

Layer::Layer(const Case& c, const Plan& plan, const Hyper& hyper, uint32_t prog_lines, bool check)
    : c_(c),
      plan_(plan),
      hyper_(hyper),
      s_(c.shape),
      b_(plan.win_base + prog_lines, plan.win_limit, check),
      prog_lines_(prog_lines) {
  b_.set_cost(plan.build.array, plan.build.vec_lanes);
  const Shape& s = s_;
  if (s.d % s.heads != 0 || s.rank % 16 != 0 || s.d % 32 != 0 || s.ffn % 32 != 0)
    throw std::runtime_error("shape not supported");
  auto divides = [&](unsigned part, unsigned whole, const char* what) {
    if (part == 0 || whole % part != 0) throw std::runtime_error(std::string("plan: ") + what + " does not divide");
  };
  divides(plan.row_chunk, s.t, "row chunk");
  divides(2 * plan.ffn_chunk, s.ffn, "FFN chunk pair");
  divides(plan.query_chunk, s.t, "query chunk");
  divides(plan.key_chunk, s.t, "key chunk");
  divides(plan.proj_cols, s.d, "projection columns");

  // 1 / sqrt(head_dim), exact when head_dim is a power of four
  const unsigned hd = s.head_dim();
  const int log2hd = int(std::lround(std::log2(double(hd))));
  if ((1u << log2hd) == hd && log2hd % 2 == 0) {
    sqrt_exp_ = log2hd / 2;
  } else {
    sqrt_mul_ = int(std::lround(16384.0 / std::sqrt(double(hd))));
    sqrt_exp_ = 14;
  }
  lay_out_memory();
  lay_out_resident();
}

// MEMORY LAYOUT
void Layer::lay_out_memory() {
  const Shape& s = s_;

  // constants: function tables and a line holding a single 1
  std::vector<uint8_t> consts;
  for (unsigned id = 0; id < kNumTables; id++) {
    table_line_[id] = uint32_t(consts.size() / kLineBytes);
    std::vector<uint8_t> img = table_image(id);
    consts.insert(consts.end(), img.begin(), img.end());
  }
  ones_line_ = uint32_t(consts.size() / kLineBytes);
  consts.resize(consts.size() + kLineBytes, 0);
  consts[size_t(ones_line_) * kLineBytes] = 1;
  memory_.push_back({kConstAddr, consts});
  entries_.push_back({kEntryConst, TT_KIND_SCRATCH, kConstAddr, 0, uint32_t(round_up(consts.size(), 4096))});

  // inputs, one sequence of t + 1 rows per micro-batch
  input_.name = "seq";
  input_.rows = s.t + 1;
  input_.cols = s.d;
  input_.fmt = FMT_INT16;
  input_.exp = c_.x_frac;
  input_.entry = kEntryInput;
  input_.pitch = s.d * 2;
  input_stride_ = round_up(uint64_t(s.t + 1) * s.d * 2, 4096);
  entries_.push_back({kEntryInput, TT_KIND_SCRATCH, kInputAddr, 0,
                      uint32_t(input_stride_ * plan_.micro_batches)});

  // frozen weights
  uint64_t at = 0;
  std::vector<uint8_t> weights;
  for (const char* name : {"wq", "wk", "wv", "wo", "w1", "w2"}) {
    const Frozen& f = c_.frozen.at(name);
    Mat m;
    m.name = name;
    m.rows = f.rows;
    m.cols = f.cols;
    m.fmt = FMT_INT8;
    m.exp = f.k;
    m.mul = f.m;
    m.entry = kEntryWeights;
    m.offset = Idx(int64_t(at));
    m.pitch = f.cols;
    frozen_[name] = m;
    weights.resize(at + f.q.size());
    std::memcpy(&weights[at], f.q.data(), f.q.size());
    at = round_up(at + f.q.size(), 4096);
  }
  memory_.push_back({kWeightAddr, weights});
  entries_.push_back({kEntryWeights, TT_KIND_SCRATCH, kWeightAddr, 0, uint32_t(round_up(at, 4096))});

  // spill rows: every activation kept between passes, one slot per tensor
  struct Slot {
    const char* name;
    unsigned cols;
    uint8_t fmt;
    const char* point;
  };
  const unsigned D = s.d, R = s.rank, F = s.ffn, T = s.t;
  const Slot slots[] = {
      {"seq", D, FMT_INT16, nullptr}, {"xhat1", D, FMT_INT16, "xhat1"}, {"rstd1", 1, FMT_INT32, "rstd"},
      {"q", D, FMT_INT16, "q"},       {"k", D, FMT_INT16, "k"},         {"v", D, FMT_INT16, "v"},
      {"uq", R, FMT_INT16, "u"},      {"uk", R, FMT_INT16, "u"},        {"uv", R, FMT_INT16, "u"},
      {"ctx", D, FMT_INT16, "ctx"},   {"uo", R, FMT_INT16, "u"},        {"xhat2", D, FMT_INT16, "xhat2"},
      {"rstd2", 1, FMT_INT32, "rstd"}, {"u1", R, FMT_INT16, "u"},       {"u2", R, FMT_INT16, "u"},
      {"g", F, FMT_INT16, "g"},       {"gd", F, FMT_INT16, "gd"},       {"dy", D, FMT_INT16, "dy"},
      {"dv2", R, FMT_INT16, "dv2"},   {"dz", F, FMT_INT16, "dz"},       {"dv1", R, FMT_INT16, "dv1"},
      {"dn2", D, FMT_INT16, "dn2"},   {"dh1", D, FMT_INT16, "dh1"},     {"dvo", R, FMT_INT16, "dvo"},
      {"dc", D, FMT_INT16, "dc"},     {"p", T, FMT_INT16, "p"},         {"ds", T, FMT_INT16, "ds"},
      {"dq", D, FMT_INT16, "dq"},     {"dk", D, FMT_INT16, "dk"},       {"dv", D, FMT_INT16, "dv"},
      {"dvq", R, FMT_INT16, "dvq"},   {"dvk", R, FMT_INT16, "dvk"},     {"dvv", R, FMT_INT16, "dvv"},
      {"dn1", D, FMT_INT16, "dn1"}};
  uint64_t col = 0;
  for (const Slot& sl : slots) {
    Mat m;
    m.name = sl.name;
    m.rows = T + 1;
    m.cols = sl.cols;
    m.fmt = sl.fmt;
    m.exp = sl.point ? frac(sl.point) : c_.x_frac;
    m.entry = kEntrySpill;
    m.offset = Idx(int64_t(col));
    spill_[sl.name] = m;
    col += round_up(uint64_t(sl.cols) * fmt_size(sl.fmt), kLineBytes);
  }
  for (auto& kv : spill_) kv.second.pitch = uint32_t(col);
  entries_.push_back({kEntrySpill, TT_KIND_SCRATCH, kSpillAddr, 0, uint32_t(round_up(col * (T + 1), 4096))});

  // trainable tensors: master, momentum and working copy, two regions each
  uint64_t addr = kParamAddr;
  uint64_t acc_at = 0;
  for (size_t i = 0; i < c_.trainable.size(); i++) {
    const Trainable& t = c_.trainable[i];
    Param p;
    ParamSlot& sl = p.slot;
    sl.name = t.name;
    sl.rows = t.rows;
    sl.cols = t.cols;
    sl.wc_frac = t.frac;
    sl.grad_frac = grad_frac(t.name);
    sl.master_entry = kEntryParam + 3 * unsigned(i);
    sl.momentum_entry = sl.master_entry + 1;
    sl.working_entry = sl.master_entry + 2;

    std::vector<uint8_t> master(t.count() * 4), momentum(t.count() * 4, 0), working(t.count() * 2);
    for (unsigned e = 0; e < t.count(); e++) {
      const int32_t m = int32_t(t.init[e]) * (1 << (16 - t.frac));
      std::memcpy(&master[4 * e], &m, 4);
      std::memcpy(&working[2 * e], &t.init[e], 2);
    }
    const std::vector<uint8_t>* data[3] = {&master, &momentum, &working};
    for (unsigned k = 0; k < 3; k++) {
      const uint64_t size = round_up(data[k]->size(), 4096);
      entries_.push_back({sl.master_entry + k, TT_KIND_VERSIONED, addr, addr + size, uint32_t(size)});
      memory_.push_back({addr, *data[k]});
      addr += 2 * size;
    }

    p.wc.name = t.name;
    p.wc.rows = t.rows;
    p.wc.cols = t.cols;
    p.wc.fmt = FMT_INT16;
    p.wc.exp = t.frac;
    p.wc.entry = uint8_t(sl.working_entry);
    p.wc.pitch = t.cols * 2;

    p.acc.name = "grad " + t.name;
    p.acc.rows = t.rows;
    p.acc.cols = t.cols;
    p.acc.fmt = FMT_INT32;
    p.acc.exp = sl.grad_frac;
    p.acc.entry = kEntryAcc;
    p.acc.offset = Idx(int64_t(acc_at));
    p.acc.pitch = t.cols * 4;
    sl.acc_addr = kAccAddr + acc_at;
    acc_at = round_up(acc_at + t.count() * 4, 4096);
    params_.push_back(p);
  }
  entries_.push_back({kEntryAcc, TT_KIND_SCRATCH, kAccAddr, 0, uint32_t(acc_at)});
}

// Constants, and in the large build the working copies and accumulators,
// stay in the scratchpad for the whole step.
void Layer::lay_out_resident() {
  consts_ = b_.alloc_lines("constants", uint32_t(memory_[0].bytes.size() / kLineBytes));
  auto keep = [&](Mat& m) {
    Buf b = b_.alloc(m.name, m.rows, m.cols, m.fmt, m.exp, m.mul);
    m.in_spad = true;
    m.line = b.line;
    m.lpitch = b.lpitch;
  };
  for (const std::string& name : plan_.resident_frozen) keep(frozen_.at(name));
  if (!plan_.resident) return;
  for (Param& p : params_) {
    Buf w = b_.alloc(p.wc.name, p.wc.rows, p.wc.cols, FMT_INT16, p.wc.exp);
    p.wc.in_spad = true;
    p.wc.line = w.line;
    p.wc.lpitch = w.lpitch;
    Buf a = b_.alloc(p.acc.name, p.acc.rows, p.acc.cols, FMT_INT32, p.acc.exp);
    p.acc.in_spad = true;
    p.acc.line = a.line;
    p.acc.lpitch = a.lpitch;
    p.slot.acc_in_spad = true;
    p.slot.acc_line = a.line;
  }
}

Layer::Param& Layer::param(const std::string& name) {
  for (Param& p : params_)
    if (p.slot.name == name) return p;
  throw std::logic_error("no trainable tensor " + name);
}

Buf Layer::wc(const std::string& name, Idx row, unsigned rows) {
  Param& p = param(name);
  return b_.load(p.wc, row, rows, Idx(0), p.wc.cols, "load working copy " + name);
}

Buf Layer::wc_cols(const std::string& name, Idx col, unsigned cols) {
  Param& p = param(name);
  return b_.load(p.wc, Idx(0), 1, col, cols, "load working copy " + name);
}

// VECTOR OPS
// Linear ops may take an operand whose binary point is past 16. The op then
// sees every linear operand and its result scaled up by the same power of
// two, so the loads into Q16.16 drop no bits.
namespace {

int lift(int exp) { return std::max(0, exp - 16); }

VecOp vec_op(uint8_t fn, unsigned rows, unsigned cols, bool grad) {
  VecOp op;
  op.hdr.subop = fn;
  op.hdr.flags = grad ? FLAG_GRAD : 0;
  op.rows = uint16_t(rows);
  op.cols = uint16_t(cols);
  return op;
}

}  // namespace

void Layer::vadd(const Buf& x, const Buf& y, const Buf& out, bool grad, const std::string& note, uint8_t bcast) {
  const int l = std::max(lift(x.exp), lift(y.exp));
  VecOp op = vec_op(VEC_ADD, x.rows, x.cols, grad);
  op.hdr.flags |= bcast;
  op.r[0] = ref(x, x.exp - l);
  op.r[1] = ref(y, y.exp - l);
  op.r[3] = ref(out, out.exp - l);
  b_.vec(op, note);
}

void Layer::vmul(const Buf& x, const Buf& y, const Buf& out, bool grad, const std::string& note, uint8_t bcast) {
  const int l = lift(x.exp);
  VecOp op = vec_op(VEC_MUL, x.rows, x.cols, grad);
  op.hdr.flags |= bcast;
  op.r[0] = ref(x, x.exp - l);
  op.r[1] = ref(y, y.exp);
  op.r[3] = ref(out, out.exp - l);
  b_.vec(op, note);
}

void Layer::convert(const Buf& x, const Buf& out, bool grad, const std::string& note) {
  const int l = lift(x.exp);
  VecOp op = vec_op(VEC_CONVERT, x.rows, x.cols, grad);
  op.r[0] = ref(x, x.exp - l);
  op.r[3] = ref(out, out.exp - l);
  b_.vec(op, note);
}

void Layer::ln_fwd(const Buf& x, const Buf& gamma, const Buf& beta, const Buf& y, const Buf& xhat, const Buf& rstd) {
  VecOp op = vec_op(VEC_LN_FWD, x.rows, x.cols, false);
  op.r[0] = ref(x, x.exp);
  op.r[1] = ref(gamma, gamma.exp);
  op.r[2] = ref(beta, beta.exp);
  op.r[3] = ref(y, y.exp);
  op.r[4] = ref(xhat, xhat.exp);
  op.r[5] = ref(rstd, rstd.exp);
  op.c0 = 1;  // eps = 2^-16
  op.c1 = int32_t(uint32_t(std::llround(2147483648.0 / x.cols)));
  b_.vec(op, "layernorm");
}

void Layer::ln_bwd(const Buf& dy, const Buf& gamma, const Buf& xhat, const Buf& rstd, const Buf& dx) {
  const int l = lift(dy.exp);
  VecOp op = vec_op(VEC_LN_BWD, dy.rows, dy.cols, true);
  op.r[0] = ref(dy, dy.exp - l);
  op.r[1] = ref(gamma, gamma.exp);
  op.r[2] = ref(xhat, xhat.exp);
  op.r[4] = ref(rstd, rstd.exp);
  op.r[3] = ref(dx, dx.exp - l);
  op.c1 = int32_t(uint32_t(std::llround(2147483648.0 / dy.cols)));
  b_.vec(op, "layernorm backward");
}

void Layer::softmax(const Buf& s, const Buf& p, unsigned offset, bool grad) {
  VecOp op = vec_op(VEC_SMAX_FWD, s.rows, s.cols, grad);
  op.hdr.flags |= FLAG_CAUSAL;
  op.r[0] = ref(s, s.exp);
  op.r[3] = ref(p, p.exp);
  op.c1 = int32_t(offset);
  b_.vec(op, "softmax");
}

void Layer::softmax_bwd(const Buf& p, const Buf& dp, const Buf& ds, unsigned offset) {
  const int l = lift(dp.exp);
  VecOp op = vec_op(VEC_SMAX_BWD, p.rows, p.cols, true);
  op.hdr.flags |= FLAG_CAUSAL;
  op.r[0] = ref(p, p.exp);
  op.r[1] = ref(dp, dp.exp - l);
  op.r[3] = ref(ds, ds.exp - l);
  op.c1 = int32_t(offset);
  b_.vec(op, "softmax backward");
}

void Layer::gelu(const Buf& z, const Buf& g, const Buf& gd) {
  VecOp op = vec_op(VEC_GELU, z.rows, z.cols, false);
  op.r[0] = ref(z, z.exp);
  op.r[3] = ref(g, g.exp);
  op.r[4] = ref(gd, gd.exp);
  b_.vec(op, "gelu");
}

// A running sum starts from zero: any buffer of the right shape scaled by 0.
void Layer::zero(const Buf& shape, const Buf& out, bool grad) {
  VecOp op = vec_op(VEC_SCALE, out.rows, out.cols, grad);
  op.r[0] = ref(shape, std::min(shape.exp, 16));
  op.r[3] = ref(out, std::min(out.exp, 16));
  op.c0 = 0;
  b_.vec(op, "clear sum");
}

void Layer::mse(const Buf& y, const Buf& t, const Buf& dy) {
  VecOp op = vec_op(VEC_MSE, y.rows, y.cols, true);
  op.r[0] = ref(y, y.exp);
  op.r[1] = ref(t, t.exp);
  op.r[3] = ref(dy, dy.exp);
  op.c0 = hyper_.loss_scale;
  b_.vec(op, "mse");
}

// STEP
void Layer::emit() {
  init();
  microbatch(Idx(0), true);
  if (plan_.micro_batches > 1) chunks(plan_.micro_batches - 1, true, [&](Idx m) { microbatch(m + Idx(1), false); });
  optimizer();
  b_.commit();
}

void Layer::init() {
  b_.dma(false, kEntryConst, Idx(0), uint32_t(consts_.lines() * kLineBytes), consts_.lines() * kLineBytes, 1,
         consts_.line, 1, "load tables");
  for (unsigned id = 0; id < kNumTables; id++) b_.table_load(consts_.line + table_line_[id], id);
  for (const std::string& name : plan_.resident_frozen) {
    const Mat& m = frozen_.at(name);
    b_.dma(false, m.entry, m.offset, m.pitch, m.cols, uint16_t(m.rows), m.line, uint16_t(m.lpitch), "load " + name);
  }
  if (!plan_.resident) return;
  for (Param& p : params_) {
    b_.dma(false, p.wc.entry, Idx(0), p.wc.pitch, p.wc.cols * 2, uint16_t(p.wc.rows), p.wc.line,
           uint16_t(p.wc.lpitch), "load working copy " + p.wc.name);
  }
}

void Layer::microbatch(Idx mb, bool first) {
  const uint32_t live = b_.live_lines();
  auto stage = [&](void (Layer::*fn)(), const char* name) {
    (this->*fn)();
    if (b_.live_lines() != live) throw std::logic_error(std::string(name) + " leaves scratchpad allocated");
  };
  copy_sequence(mb);
  stage(&Layer::forward_qkv, "forward_qkv");
  stage(&Layer::forward_attention, "forward_attention");
  stage(&Layer::forward_out_ffn, "forward_out_ffn");
  stage(&Layer::backward_ffn_out, "backward_ffn_out");
  stage(&Layer::backward_attention, "backward_attention");
  stage(&Layer::backward_qkv, "backward_qkv");
  weight_gradients(first);
  if (b_.live_lines() != live) throw std::logic_error("weight gradients leave scratchpad allocated");
}

// The sequence moves into the spill rows, so the row loops that follow need
// no micro-batch index.
void Layer::copy_sequence(Idx mb) {
  Mat in = input_;
  in.offset = mb * int64_t(input_stride_);
  const unsigned rows = s_.t + 1, n = plan_.copy_rows;
  auto copy = [&](Idx r, unsigned count) {
    Buf x = b_.load(in, r, count, Idx(0), s_.d, "load sequence");
    b_.store(x, spill("seq"), r, Idx(0));
    b_.release(x);
  };
  chunks(rows / n, true, [&](Idx i) { copy(i * n, n); });
  if (rows % n) copy(Idx(rows - rows % n), rows % n);
}

// out = x W + u up^T, in column chunks of W.
void Layer::project(const Buf& x, const std::string& w, const Buf& u, const std::string& up, const Buf& out,
                    bool grad, const std::string& note) {
  const Mat& wm = frozen_.at(w);
  const unsigned cols = std::min(plan_.proj_cols, wm.cols);
  for (unsigned n = 0; n < wm.cols; n += cols) {
    Buf wb = b_.load(wm, Idx(0), wm.rows, Idx(n), cols, "load " + w);
    Buf base = b_.alloc("proj", x.rows, cols, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_AB, x, wb, base, grad, note + " x " + w);
    b_.release(wb);
    Buf ub = wc(up, Idx(n), cols);
    Buf low = b_.alloc("proj", x.rows, cols, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_ABT, u, ub, low, grad, note + " adapter up");
    b_.release(ub);
    vadd(base, low, out.cols_of(n, cols), grad, note + " sum");
    b_.release(base);
    b_.release(low);
  }
}

// out = dy W^T + dv down^T, in row chunks of W.
void Layer::project_back(const Buf& dy, const std::string& w, const Buf& dv, const std::string& down,
                         const Buf& out, const std::string& note) {
  const Mat& wm = frozen_.at(w);
  const unsigned rows = std::min(plan_.proj_cols, wm.rows);
  for (unsigned n = 0; n < wm.rows; n += rows) {
    Buf wb = b_.load(wm, Idx(n), rows, Idx(0), wm.cols, "load " + w);
    Buf base = b_.alloc("proj", dy.rows, rows, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_ABT, dy, wb, base, true, note + " x " + w + "^T");
    b_.release(wb);
    Buf db = wc(down, Idx(n), rows);
    Buf low = b_.alloc("proj", dy.rows, rows, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_ABT, dv, db, low, true, note + " adapter down");
    b_.release(db);
    vadd(base, low, out.cols_of(n, rows), true, note + " sum");
    b_.release(base);
    b_.release(low);
  }
}

// Running INT32 sum of chunk results. The sum alternates between two buffers
// because the specification does not say whether a vector op may write the
// lines it reads.
void Layer::sum_into(Buf& acc, Buf& spare, Buf& part, bool first, bool grad, const std::string& note) {
  if (first) {
    std::swap(acc, part);
    return;
  }
  vadd(acc, part, spare, grad, note);
  std::swap(acc, spare);
  b_.release(part);
}

// FORWARD
void Layer::forward_qkv() {
  const unsigned T = s_.t, D = s_.d, R = s_.rank, Tc = plan_.row_chunk;
  chunks(T / Tc, true, [&](Idx pass) {
    Idx r = pass * Tc;
    Buf x = b_.load(spill("seq"), r, Tc, Idx(0), D);
    Buf gamma = wc("ln1_gamma", Idx(0), 1), beta = wc("ln1_beta", Idx(0), 1);
    Buf n1 = b_.alloc("n1", Tc, D, FMT_INT16, frac("n1"));
    Buf xh = b_.dest(spill("xhat1"), r, Tc, Idx(0), D);
    Buf rs = b_.dest(spill("rstd1"), r, Tc, Idx(0), 1);
    ln_fwd(x, gamma, beta, n1, xh, rs);
    b_.store(xh, spill("xhat1"), r, Idx(0));
    b_.store(rs, spill("rstd1"), r, Idx(0));
    for (Buf* buf : {&x, &gamma, &beta, &xh, &rs}) b_.release(*buf);

    for (const char* name : {"q", "k", "v"}) {
      const std::string n = name;
      Buf down = wc(n + "_a", Idx(0), D);
      Buf u = b_.dest(spill("u" + n), r, Tc, Idx(0), R);
      b_.gemm(GEMM_AB, n1, down, u, false, "n1 x " + n + "_a");
      b_.release(down);
      Buf out = b_.dest(spill(n), r, Tc, Idx(0), D);
      project(n1, "w" + n, u, n + "_b", out, false, n);
      b_.store(u, spill("u" + n), r, Idx(0));
      b_.store(out, spill(n), r, Idx(0));
      b_.release(u);
      b_.release(out);
    }
    b_.release(n1);
  });
}

void Layer::forward_attention() {
  const unsigned T = s_.t, hd = s_.head_dim(), Tq = plan_.query_chunk;
  chunks(s_.heads, true, [&](Idx pass) {
    Idx col = pass * hd;
    Buf q = b_.load(spill("q"), Idx(0), T, col, hd);
    Buf k = b_.load(spill("k"), Idx(0), T, col, hd);
    Buf v = b_.load(spill("v"), Idx(0), T, col, hd);
    for (unsigned q0 = 0; q0 < T; q0 += Tq) {
      const unsigned end = q0 + Tq;
      Buf s = b_.alloc("s", Tq, end, FMT_INT16, frac("s"));
      b_.gemm(GEMM_ABT, q.rows_of(q0, Tq), k.rows_of(0, end), s, false, "scores", sqrt_mul_, sqrt_exp_);
      Buf p = b_.alloc("p", Tq, end, FMT_INT16, frac("p"));
      softmax(s, p, q0, false);
      b_.release(s);
      Buf ctx = b_.dest(spill("ctx"), Idx(q0), Tq, col, hd);
      b_.gemm(GEMM_AB, p, v.rows_of(0, end), ctx, false, "context");
      b_.release(p);
      b_.store(ctx, spill("ctx"), Idx(q0), col);
      b_.release(ctx);
    }
    for (Buf* buf : {&q, &k, &v}) b_.release(*buf);
  });
}

void Layer::forward_out_ffn() {
  const unsigned T = s_.t, D = s_.d, R = s_.rank, F = s_.ffn, Tc = plan_.row_chunk, Fc = plan_.ffn_chunk;
  chunks(T / Tc, true, [&](Idx pass) {
    Idx r = pass * Tc;

    // attention output and residual
    Buf ctx = b_.load(spill("ctx"), r, Tc, Idx(0), D);
    Buf down = wc("o_a", Idx(0), D);
    Buf uo = b_.dest(spill("uo"), r, Tc, Idx(0), R);
    b_.gemm(GEMM_AB, ctx, down, uo, false, "ctx x o_a");
    b_.release(down);
    Buf attn = b_.alloc("attn", Tc, D, FMT_INT16, frac("attn"));
    project(ctx, "wo", uo, "o_b", attn, false, "o");
    b_.store(uo, spill("uo"), r, Idx(0));
    b_.release(uo);
    b_.release(ctx);
    Buf x = b_.load(spill("seq"), r, Tc, Idx(0), D);
    Buf h1 = b_.alloc("h1", Tc, D, FMT_INT16, frac("h1"));
    vadd(x, attn, h1, false, "residual 1");
    b_.release(x);
    b_.release(attn);

    // second LayerNorm
    Buf gamma = wc("ln2_gamma", Idx(0), 1), beta = wc("ln2_beta", Idx(0), 1);
    Buf n2 = b_.alloc("n2", Tc, D, FMT_INT16, frac("n2"));
    Buf xh = b_.dest(spill("xhat2"), r, Tc, Idx(0), D);
    Buf rs = b_.dest(spill("rstd2"), r, Tc, Idx(0), 1);
    ln_fwd(h1, gamma, beta, n2, xh, rs);
    b_.store(xh, spill("xhat2"), r, Idx(0));
    b_.store(rs, spill("rstd2"), r, Idx(0));
    for (Buf* buf : {&gamma, &beta, &xh, &rs}) b_.release(*buf);

    // feed-forward in column chunks
    Buf a1 = wc("f1_a", Idx(0), D);
    Buf u1 = b_.dest(spill("u1"), r, Tc, Idx(0), R);
    b_.gemm(GEMM_AB, n2, a1, u1, false, "n2 x f1_a");
    b_.release(a1);
    Buf f = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc")), f_spare = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    Buf u2 = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc")), u2_spare = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc"));
    zero(n2, f, false);
    zero(u1, u2, false);
    // Two chunks a pass, so each running sum goes there and back.
    chunks(F / (2 * Fc), !plan_.resident, [&](Idx pair) {
      for (unsigned half = 0; half < 2; half++) {
        Idx j = pair * (2 * Fc) + Idx(half * Fc);
        Buf w1 = b_.load(frozen_.at("w1"), Idx(0), D, j, Fc);
        Buf z1 = b_.alloc("acc", Tc, Fc, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_AB, n2, w1, z1, false, "n2 x w1");
        b_.release(w1);
        Buf b1 = wc("f1_b", j, Fc);
        Buf z2 = b_.alloc("acc", Tc, Fc, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_ABT, u1, b1, z2, false, "u1 x f1_b^T");
        b_.release(b1);
        Buf z = b_.alloc("z", Tc, Fc, FMT_INT16, frac("z"));
        vadd(z1, z2, z, false, "z");
        b_.release(z1);
        b_.release(z2);
        Buf g = b_.dest(spill("g"), r, Tc, j, Fc);
        Buf gd = b_.dest(spill("gd"), r, Tc, j, Fc);
        gelu(z, g, gd);
        b_.release(z);
        b_.store(gd, spill("gd"), r, j);
        b_.release(gd);

        Buf w2 = b_.load(frozen_.at("w2"), j, Fc, Idx(0), D);
        Buf fp = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_AB, g, w2, fp, false, "g x w2");
        b_.release(w2);
        vadd(half ? f_spare : f, fp, half ? f : f_spare, false, "ffn sum");
        b_.release(fp);
        Buf a2 = wc("f2_a", j, Fc);
        Buf up = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_AB, g, a2, up, false, "g x f2_a");
        b_.release(a2);
        vadd(half ? u2_spare : u2, up, half ? u2 : u2_spare, false, "u2 sum");
        b_.release(up);
        b_.store(g, spill("g"), r, j);
        b_.release(g);
      }
    });
    b_.release(f_spare);
    b_.release(u2_spare);
    b_.store(u1, spill("u1"), r, Idx(0));
    b_.release(u1);
    b_.release(n2);

    Buf u2s = b_.dest(spill("u2"), r, Tc, Idx(0), R);
    convert(u2, u2s, false, "u2");
    b_.release(u2);
    Buf b2 = wc("f2_b", Idx(0), D);
    Buf fl = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_ABT, u2s, b2, fl, false, "u2 x f2_b^T");
    b_.release(b2);
    b_.store(u2s, spill("u2"), r, Idx(0));
    b_.release(u2s);
    Buf ffn = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    vadd(f, fl, ffn, false, "ffn");
    b_.release(f);
    b_.release(fl);
    Buf y = b_.alloc("y", Tc, D, FMT_INT32, frac("y"));
    vadd(h1, ffn, y, false, "residual 2");
    b_.release(h1);
    b_.release(ffn);

    // loss gradient against the next vector
    Buf t = b_.load(spill("seq"), r + Idx(1), Tc, Idx(0), D, "load target");
    Buf dy = b_.dest(spill("dy"), r, Tc, Idx(0), D);
    mse(y, t, dy);
    b_.store(dy, spill("dy"), r, Idx(0));
    for (Buf* buf : {&y, &t, &dy}) b_.release(*buf);
  });
}

// BACKWARD
void Layer::backward_ffn_out() {
  const unsigned T = s_.t, D = s_.d, R = s_.rank, F = s_.ffn, Tc = plan_.row_chunk, Fc = plan_.ffn_chunk;
  chunks(T / Tc, true, [&](Idx pass) {
    Idx r = pass * Tc;
    Buf dy = b_.load(spill("dy"), r, Tc, Idx(0), D);
    Buf b2 = wc("f2_b", Idx(0), D);
    Buf dv2 = b_.dest(spill("dv2"), r, Tc, Idx(0), R);
    b_.gemm(GEMM_AB, dy, b2, dv2, true, "dy x f2_b");
    b_.release(b2);

    Buf dn2 = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc")), dn2_spare = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    Buf dv1 = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc")), dv1_spare = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc"));
    zero(dy, dn2, true);
    zero(dv2, dv1, true);
    chunks(F / (2 * Fc), !plan_.resident, [&](Idx pair) {
      for (unsigned half = 0; half < 2; half++) {
        Idx j = pair * (2 * Fc) + Idx(half * Fc);
        Buf w2 = b_.load(frozen_.at("w2"), j, Fc, Idx(0), D);
        Buf dg1 = b_.alloc("acc", Tc, Fc, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_ABT, dy, w2, dg1, true, "dy x w2^T");
        b_.release(w2);
        Buf a2 = wc("f2_a", j, Fc);
        Buf dg2 = b_.alloc("acc", Tc, Fc, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_ABT, dv2, a2, dg2, true, "dv2 x f2_a^T");
        b_.release(a2);
        Buf dg = b_.alloc("dg", Tc, Fc, FMT_INT16, frac("dg"));
        vadd(dg1, dg2, dg, true, "dg");
        b_.release(dg1);
        b_.release(dg2);
        Buf gd = b_.load(spill("gd"), r, Tc, j, Fc);
        Buf dz = b_.dest(spill("dz"), r, Tc, j, Fc);
        vmul(dg, gd, dz, true, "dz");
        b_.release(dg);
        b_.release(gd);

        Buf w1 = b_.load(frozen_.at("w1"), Idx(0), D, j, Fc);
        Buf dp = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_ABT, dz, w1, dp, true, "dz x w1^T");
        b_.release(w1);
        vadd(half ? dn2_spare : dn2, dp, half ? dn2 : dn2_spare, true, "dn2 sum");
        b_.release(dp);
        Buf b1 = wc("f1_b", j, Fc);
        Buf vp = b_.alloc("acc", Tc, R, FMT_INT32, frac("acc"));
        b_.gemm(GEMM_AB, dz, b1, vp, true, "dz x f1_b");
        b_.release(b1);
        vadd(half ? dv1_spare : dv1, vp, half ? dv1 : dv1_spare, true, "dv1 sum");
        b_.release(vp);
        b_.store(dz, spill("dz"), r, j);
        b_.release(dz);
      }
    });
    b_.release(dn2_spare);
    b_.release(dv1_spare);

    Buf dv1s = b_.dest(spill("dv1"), r, Tc, Idx(0), R);
    convert(dv1, dv1s, true, "dv1");
    b_.release(dv1);
    Buf a1 = wc("f1_a", Idx(0), D);
    Buf low = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    b_.gemm(GEMM_ABT, dv1s, a1, low, true, "dv1 x f1_a^T");
    b_.release(a1);
    b_.store(dv1s, spill("dv1"), r, Idx(0));
    b_.release(dv1s);
    Buf dn2s = b_.dest(spill("dn2"), r, Tc, Idx(0), D);
    vadd(dn2, low, dn2s, true, "dn2");
    b_.release(dn2);
    b_.release(low);

    // second LayerNorm and the residual
    Buf gamma = wc("ln2_gamma", Idx(0), 1);
    Buf xh = b_.load(spill("xhat2"), r, Tc, Idx(0), D);
    Buf rs = b_.load(spill("rstd2"), r, Tc, Idx(0), 1);
    Buf dln = b_.alloc("dh1", Tc, D, FMT_INT16, frac("dh1"));
    ln_bwd(dn2s, gamma, xh, rs, dln);
    b_.store(dn2s, spill("dn2"), r, Idx(0));
    for (Buf* buf : {&gamma, &xh, &rs, &dn2s}) b_.release(*buf);
    Buf dh1 = b_.dest(spill("dh1"), r, Tc, Idx(0), D);
    vadd(dln, dy, dh1, true, "dh1");
    b_.release(dln);
    b_.release(dy);

    // attention output projection
    Buf bo = wc("o_b", Idx(0), D);
    Buf dvo = b_.dest(spill("dvo"), r, Tc, Idx(0), R);
    b_.gemm(GEMM_AB, dh1, bo, dvo, true, "dh1 x o_b");
    b_.release(bo);
    Buf dc = b_.dest(spill("dc"), r, Tc, Idx(0), D);
    project_back(dh1, "wo", dvo, "o_a", dc, "dc");
    b_.store(dh1, spill("dh1"), r, Idx(0));
    b_.store(dvo, spill("dvo"), r, Idx(0));
    b_.store(dc, spill("dc"), r, Idx(0));
    b_.store(dv2, spill("dv2"), r, Idx(0));
    for (Buf* buf : {&dh1, &dvo, &dc, &dv2}) b_.release(*buf);
  });
}

// Per head: scores and probabilities again, then dP, dS and dQ by query
// chunk. P and dS go to the spill rows when the chunks do not cover every
// query, and dK and dV are then taken by key chunk over all queries.
void Layer::backward_attention() {
  const unsigned T = s_.t, hd = s_.head_dim(), Tq = plan_.query_chunk, Tk = plan_.key_chunk;
  const bool whole = Tq == T && Tk == T;
  chunks(s_.heads, true, [&](Idx pass) {
    Idx col = pass * hd;
    Buf q = b_.load(spill("q"), Idx(0), T, col, hd);
    Buf k = b_.load(spill("k"), Idx(0), T, col, hd);
    Buf v = b_.load(spill("v"), Idx(0), T, col, hd);
    Buf dc = b_.load(spill("dc"), Idx(0), T, col, hd);
    Buf p_keep, ds_keep;
    for (unsigned q0 = 0; q0 < T; q0 += Tq) {
      Buf s = b_.alloc("s", Tq, T, FMT_INT16, frac("s"));
      b_.gemm(GEMM_ABT, q.rows_of(q0, Tq), k, s, true, "scores", sqrt_mul_, sqrt_exp_);
      Buf p = b_.alloc("p", Tq, T, FMT_INT16, frac("p"));
      softmax(s, p, q0, true);
      b_.release(s);
      Buf dp = b_.alloc("dp", Tq, T, FMT_INT16, frac("dp"));
      b_.gemm(GEMM_ABT, dc.rows_of(q0, Tq), v, dp, true, "dP");
      Buf ds = b_.alloc("ds", Tq, T, FMT_INT16, frac("ds"));
      softmax_bwd(p, dp, ds, q0);
      b_.release(dp);
      Buf dq = b_.dest(spill("dq"), Idx(q0), Tq, col, hd);
      b_.gemm(GEMM_AB, ds, k, dq, true, "dQ", sqrt_mul_, sqrt_exp_);
      b_.store(dq, spill("dq"), Idx(q0), col);
      b_.release(dq);
      if (whole) {
        p_keep = p;
        ds_keep = ds;
        continue;
      }
      b_.store(p, spill("p"), Idx(q0), Idx(0));
      b_.store(ds, spill("ds"), Idx(q0), Idx(0));
      b_.release(p);
      b_.release(ds);
    }

    chunks(T / Tk, true, [&](Idx key) {
      Idx k0 = key * Tk;
      Buf p = whole ? p_keep : b_.load(spill("p"), Idx(0), T, k0, Tk);
      Buf ds = whole ? ds_keep : b_.load(spill("ds"), Idx(0), T, k0, Tk);
      Buf dv = b_.dest(spill("dv"), k0, Tk, col, hd);
      b_.gemm(GEMM_ATB, p, dc, dv, true, "dV");
      Buf dk = b_.dest(spill("dk"), k0, Tk, col, hd);
      b_.gemm(GEMM_ATB, ds, q, dk, true, "dK", sqrt_mul_, sqrt_exp_);
      b_.store(dv, spill("dv"), k0, col);
      b_.store(dk, spill("dk"), k0, col);
      for (Buf* buf : {&p, &ds, &dv, &dk}) b_.release(*buf);
    });
    for (Buf* buf : {&q, &k, &v, &dc}) b_.release(*buf);
  });
}

void Layer::backward_qkv() {
  const unsigned T = s_.t, D = s_.d, R = s_.rank, Tc = plan_.row_chunk;
  chunks(T / Tc, true, [&](Idx pass) {
    Idx r = pass * Tc;
    Buf dn1, spare = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
    bool first = true;
    for (const char* name : {"q", "k", "v"}) {
      const std::string n = name;
      Buf dx = b_.load(spill("d" + n), r, Tc, Idx(0), D);
      Buf up = wc(n + "_b", Idx(0), D);
      Buf dvx = b_.dest(spill("dv" + n), r, Tc, Idx(0), R);
      b_.gemm(GEMM_AB, dx, up, dvx, true, "d" + n + " x " + n + "_b");
      b_.release(up);
      Buf part = b_.alloc("acc", Tc, D, FMT_INT32, frac("acc"));
      project_back(dx, "w" + n, dvx, n + "_a", part, "dn1 " + n);
      sum_into(dn1, spare, part, first, true, "dn1 sum");
      first = false;
      b_.store(dvx, spill("dv" + n), r, Idx(0));
      b_.release(dvx);
      b_.release(dx);
    }
    b_.release(spare);
    Buf dn1s = b_.dest(spill("dn1"), r, Tc, Idx(0), D);
    convert(dn1, dn1s, true, "dn1");
    b_.store(dn1s, spill("dn1"), r, Idx(0));
    b_.release(dn1);
    b_.release(dn1s);
  });
}

// WEIGHT GRADIENTS
// Every gradient is (rows x rank) or (1 x d), so a chunk of gradient rows
// is a contiguous run of its flat accumulator.
void Layer::accumulate(Param& p, const Buf& g, Idx row, unsigned rows, Idx col, unsigned cols, bool first) {
  Buf acc = first ? b_.dest(p.acc, row, rows, col, cols)
                  : b_.load(p.acc, row, rows, col, cols, "load gradient sum " + p.slot.name);
  OptOp op;
  op.hdr.subop = OPT_ACC;
  op.hdr.flags = first ? FLAG_FIRST : 0;
  op.count = rows * cols;
  op.r[0] = ref(g, g.exp);
  op.r[1] = ref(acc, acc.exp);
  b_.opt(op, "accumulate " + p.slot.name);
  b_.store(acc, p.acc, row, col, "store gradient sum " + p.slot.name);
  b_.release(acc);
}

// Gradients of factors as a^T b over all T rows, by chunks of gradient rows,
// for every (tensor, b) pair that shares a. With norm set, a is rebuilt as
// gamma * xhat + beta of that LayerNorm.
void Layer::grad_job(const std::string& a_src, const std::string& norm,
                     const std::vector<std::pair<std::string, std::string>>& jobs, bool first) {
  const unsigned T = s_.t, R = s_.rank, M = param(jobs[0].first).slot.rows;
  const unsigned Mg = std::min(plan_.grad_rows, M);
  if (M % Mg != 0) throw std::runtime_error("plan: gradient rows do not divide");
  chunks(M / Mg, !plan_.resident, [&](Idx chunk) {
    Idx m = chunk * Mg;
    Buf a = b_.load(spill(a_src), Idx(0), T, m, Mg);
    if (!norm.empty()) {
      Buf gamma = wc_cols(norm + "_gamma", m, Mg), beta = wc_cols(norm + "_beta", m, Mg);
      Buf scaled = b_.alloc("acc", T, Mg, FMT_INT32, frac("acc"));
      vmul(a, gamma, scaled, true, "rebuild " + norm + " scale", FLAG_BCAST1);
      Buf n = b_.alloc("norm", T, Mg, FMT_INT16, frac("norm"));
      vadd(scaled, beta, n, true, "rebuild " + norm + " output", FLAG_BCAST1);
      for (Buf* buf : {&gamma, &beta, &scaled, &a}) b_.release(*buf);
      a = n;
    }
    for (const auto& job : jobs) {
      Param& p = param(job.first);
      Buf bb = b_.load(spill(job.second), Idx(0), T, Idx(0), R);
      Buf g = b_.alloc("grad", Mg, R, FMT_INT32, p.slot.grad_frac);
      b_.gemm(GEMM_ATB, a, bb, g, true, "gradient " + job.first);
      b_.release(bb);
      accumulate(p, g, m, Mg, Idx(0), R, first);
      b_.release(g);
    }
    b_.release(a);
  });
}

// gamma and beta gradients are column sums, taken through the array as
// ones^T x (dn * xhat) and ones^T x dn. The ones operand is one line read
// with a pitch of 0.
void Layer::norm_job(const std::string& norm, const std::string& dn, const std::string& xhat, bool first) {
  Param& pg = param(norm + "_gamma");
  Param& pb = param(norm + "_beta");
  const unsigned T = s_.t, D = s_.d;
  const unsigned Nc = std::min(plan_.grad_rows, D);
  Buf ones;
  ones.name = "ones";
  ones.rows = T;
  ones.cols = 1;
  ones.fmt = FMT_INT16;
  ones.line = consts_.line + ones_line_;
  ones.lpitch = 0;
  chunks(D / Nc, !plan_.resident, [&](Idx chunk) {
    Idx n = chunk * Nc;
    Buf d = b_.load(spill(dn), Idx(0), T, n, Nc);
    Buf xh = b_.load(spill(xhat), Idx(0), T, n, Nc);
    Buf prod = b_.alloc("prod", T, Nc, FMT_INT16, frac("prod_" + norm));
    vmul(d, xh, prod, true, dn + " * " + xhat);
    b_.release(xh);
    Buf gg = b_.alloc("grad", 1, Nc, FMT_INT32, pg.slot.grad_frac);
    b_.gemm(GEMM_ATB, ones, prod, gg, true, "gradient " + pg.slot.name);
    b_.release(prod);
    accumulate(pg, gg, Idx(0), 1, n, Nc, first);
    b_.release(gg);
    Buf gb = b_.alloc("grad", 1, Nc, FMT_INT32, pb.slot.grad_frac);
    b_.gemm(GEMM_ATB, ones, d, gb, true, "gradient " + pb.slot.name);
    b_.release(d);
    accumulate(pb, gb, Idx(0), 1, n, Nc, first);
    b_.release(gb);
  });
}

void Layer::weight_gradients(bool first) {
  grad_job("xhat1", "ln1", {{"q_a", "dvq"}, {"k_a", "dvk"}, {"v_a", "dvv"}}, first);
  grad_job("dq", "", {{"q_b", "uq"}}, first);
  grad_job("dk", "", {{"k_b", "uk"}}, first);
  grad_job("dv", "", {{"v_b", "uv"}}, first);
  grad_job("ctx", "", {{"o_a", "dvo"}}, first);
  grad_job("dh1", "", {{"o_b", "uo"}}, first);
  grad_job("xhat2", "ln2", {{"f1_a", "dv1"}}, first);
  grad_job("dz", "", {{"f1_b", "u1"}}, first);
  grad_job("g", "", {{"f2_a", "dv2"}}, first);
  grad_job("dy", "", {{"f2_b", "u2"}}, first);
  norm_job("ln1", "dn1", "xhat1", first);
  norm_job("ln2", "dn2", "xhat2", first);
}

// OPTIMIZER
// Masters and momenta stream through the scratchpad in chunks. The new
// master, momentum and working copy go to the shadow regions by DMA.
void Layer::optimizer() {
  for (Param& p : params_) {
    const ParamSlot& sl = p.slot;
    const unsigned count = sl.count();
    const unsigned n = std::min(plan_.opt_chunk, count);
    if (count % n != 0) throw std::runtime_error("plan: optimizer chunk does not divide");
    chunks(count / n, true, [&](Idx chunk) {
      Idx e = chunk * n;
      Buf w = b_.alloc_lines("master", n * 4 / kLineBytes);
      Buf v = b_.alloc_lines("momentum", n * 4 / kLineBytes);
      b_.load_flat(w, uint8_t(sl.master_entry), e * 4, n * 4, "load master " + sl.name);
      b_.load_flat(v, uint8_t(sl.momentum_entry), e * 4, n * 4, "load momentum " + sl.name);
      Buf g = p.acc.in_spad ? Buf() : b_.alloc_lines("grad", n * 4 / kLineBytes);
      uint32_t g_line = 0;
      if (p.acc.in_spad) {
        if (!e.fixed()) throw std::logic_error("resident accumulator inside a loop");
        g_line = p.acc.line + uint32_t(e.base) * 4 / kLineBytes;
      } else {
        b_.load_flat(g, kEntryAcc, p.acc.offset + e * 4, n * 4, "load gradient sum " + sl.name);
        g_line = g.line;
      }
      Buf w2 = b_.alloc_lines("master", n * 4 / kLineBytes);
      Buf v2 = b_.alloc_lines("momentum", n * 4 / kLineBytes);
      Buf wc2 = b_.alloc_lines("working", (n * 2 + kLineBytes - 1) / kLineBytes);
      OptOp op;
      op.hdr.subop = OPT_UPD;
      op.count = n;
      op.r[0] = Ref{g_line, 0, FMT_INT32, uint8_t(sl.grad_frac)};
      op.r[1] = Ref{w.line, 0, FMT_INT32, 16};
      op.r[2] = Ref{v.line, 0, FMT_INT32, 16};
      op.r[3] = Ref{w2.line, 0, FMT_INT32, 16};
      op.r[4] = Ref{v2.line, 0, FMT_INT32, 16};
      op.r[5] = Ref{wc2.line, 0, FMT_INT16, uint8_t(sl.wc_frac)};
      b_.opt(op, "update " + sl.name);
      b_.store_flat(w2, uint8_t(sl.master_entry), e * 4, n * 4, "store master " + sl.name);
      b_.store_flat(v2, uint8_t(sl.momentum_entry), e * 4, n * 4, "store momentum " + sl.name);
      b_.store_flat(wc2, uint8_t(sl.working_entry), e * 2, n * 2, "store working copy " + sl.name);
      for (Buf* buf : {&w, &v, &g, &w2, &v2, &wc2}) b_.release(*buf);
    });
  }
}

StepImage Layer::image() const {
  StepImage im;
  im.plan = plan_;
  im.shape = s_;
  im.hyper = hyper_;
  im.program = b_.ops;
  im.notes = b_.notes;
  im.prog_line = plan_.win_base;
  im.prog_addr = kProgAddr;
  im.memory = memory_;
  std::vector<uint8_t> prog;
  for (const OpLine& l : b_.ops) prog.insert(prog.end(), l.begin(), l.end());
  im.memory.push_back({kProgAddr, prog});
  im.entries = entries_;
  im.ring_base = kRingAddr;
  im.ring_log2 = kRingLog2;
  im.descriptor.prog_line = plan_.win_base;
  im.descriptor.preload_ops = uint16_t(b_.ops.size());
  im.descriptor.preload_addr = kProgAddr;
  im.descriptor.flags = 1;
  im.input_addr = kInputAddr;
  im.input_stride = input_stride_;
  for (const Param& p : params_) im.params.push_back(p.slot);
  im.data_lines = b_.heap_peak() - plan_.win_base - prog_lines_;
  im.live_lines = b_.live_peak();
  im.estimate = b_.estimate();
  return im;
}

}  // namespace

// PLANS
Plan default_plan(const Build& build, const Shape& s, unsigned micro_batches) {
  Plan p;
  p.build = build;
  p.micro_batches = micro_batches;
  const bool large = build.spad_bytes >= kLargeBuild.spad_bytes;
  const uint32_t lines = build.lines();
  if (large) {
    // 1.5 MiB of training window, the rest for inference
    p.win_base = 0;
    p.win_limit = 24576;
    p.row_chunk = 64;
    p.ffn_chunk = 256;
    p.query_chunk = s.t;
    p.key_chunk = s.t;
    p.proj_cols = s.d;
    p.grad_rows = 1024;
    p.opt_chunk = 16384;
    p.copy_rows = s.t + 1;
    p.resident = true;
    p.unroll = true;
    p.resident_frozen = {"wq", "wk", "wv", "wo"};
  } else {
    p.win_base = 0;
    p.win_limit = lines - lines / 8;
    p.row_chunk = 16;
    p.ffn_chunk = 64;
    p.query_chunk = 32;
    p.key_chunk = 32;
    p.proj_cols = 128;
    p.grad_rows = 64;
    p.opt_chunk = 1024;
    p.copy_rows = 32;
    p.resident = false;
  }
  p.inf_base = p.win_limit;
  p.inf_limit = lines;
  p.row_chunk = std::min(p.row_chunk, s.t);
  p.ffn_chunk = std::min(p.ffn_chunk, s.ffn / 2);
  p.query_chunk = std::min(p.query_chunk, s.t);
  p.key_chunk = std::min(p.key_chunk, s.t);
  p.proj_cols = std::min(p.proj_cols, s.d);
  return p;
}

Hyper default_hyper() {
  Hyper h;
  h.lr = 1u << 9;      // 2^-7
  h.mu = 58982;        // 0.9
  h.gscale = 1u << 8;  // 2^-8
  h.loss_scale = 1 << 16;
  return h;
}

StepImage build_step(const Case& c, const Plan& plan, const Hyper& hyper) {
  // The first pass only counts ops, which do not depend on where buffers go.
  Layer sizing(c, plan, hyper, 0, false);
  sizing.emit();
  const uint32_t ops = uint32_t(sizing.image().program.size());

  Layer layer(c, plan, hyper, ops, true);
  layer.emit();
  const unsigned executed = layer.finalize();
  StepImage im = layer.image();
  im.dynamic_ops = executed;
  return im;
}

std::vector<uint8_t> step_inputs(const Case& c, const StepImage& image, unsigned step_index) {
  const Shape& s = c.shape;
  const size_t seq_bytes = size_t(s.t + 1) * s.d * 2;
  std::vector<uint8_t> out(image.input_stride * image.plan.micro_batches, 0);
  for (unsigned b = 0; b < image.plan.micro_batches; b++) {
    const unsigned which = (step_index * image.plan.micro_batches + b) % c.sequences;
    std::memcpy(&out[b * image.input_stride], &c.seq[size_t(which) * (s.t + 1) * s.d], seq_bytes);
  }
  return out;
}

uint64_t committed_base(const StepImage& image, unsigned entry, uint64_t committed_bits) {
  for (const EntrySetup& e : image.entries)
    if (e.index == entry) return (committed_bits >> entry) & 1 ? e.base1 : e.base0;
  throw std::logic_error("no entry " + std::to_string(entry));
}

std::string listing(const StepImage& image) {
  std::ostringstream out;
  for (size_t i = 0; i < image.program.size(); i++) {
    const OpLine& l = image.program[i];
    char head[64];
    std::snprintf(head, sizeof head, "%5zu  op %02x wait %x flags %02x sub %u  ", i, l[0], l[1], l[2], l[3]);
    out << head << image.notes[i] << "\n";
  }
  return out.str();
}

uint64_t checksum(const uint8_t* data, size_t len) {
  uint64_t h = 0xcbf29ce484222325ull;
  for (size_t i = 0; i < len; i++) {
    h ^= data[i];
    h *= 0x100000001b3ull;
  }
  return h;
}

}  // namespace step

#include "step_case.h"

#include <cmath>
#include <cstring>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace step {

const char* const kTrainableNames[16] = {
    "ln1_gamma", "ln1_beta", "q_a", "q_b", "k_a", "k_b",  "v_a",  "v_b",
    "o_a",       "o_b",      "ln2_gamma", "ln2_beta", "f1_a", "f1_b", "f2_a", "f2_b"};

const Trainable& Case::param(const std::string& name) const {
  for (const Trainable& p : trainable)
    if (p.name == name) return p;
  throw std::runtime_error("case has no trainable tensor " + name);
}

// NPY
size_t NpyArray::count() const {
  size_t n = 1;
  for (size_t s : shape) n *= s;
  return n;
}

namespace {

size_t descr_bytes(const std::string& descr) {
  if (descr == "<i1" || descr == "|i1") return 1;
  if (descr == "<i2") return 2;
  if (descr == "<i4") return 4;
  if (descr == "<f8") return 8;
  throw std::runtime_error("unsupported npy type " + descr);
}

std::string header_field(const std::string& header, const std::string& key) {
  size_t at = header.find("'" + key + "'");
  if (at == std::string::npos) throw std::runtime_error("npy header has no " + key);
  at = header.find(':', at) + 1;
  while (header[at] == ' ') at++;
  size_t end = header[at] == '(' ? header.find(')', at) + 1
               : header[at] == '\'' ? header.find('\'', at + 1) + 1
                                    : header.find_first_of(",}", at);
  return header.substr(at, end - at);
}

}  // namespace

NpyArray npy_read(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) throw std::runtime_error("cannot open " + path);
  char magic[8];
  in.read(magic, 8);
  if (!in || std::memcmp(magic, "\x93NUMPY", 6) != 0) throw std::runtime_error(path + " is not an npy file");
  uint32_t header_len = 0;
  if (magic[6] == 1) {
    uint8_t b[2];
    in.read(reinterpret_cast<char*>(b), 2);
    header_len = b[0] | (b[1] << 8);
  } else {
    uint8_t b[4];
    in.read(reinterpret_cast<char*>(b), 4);
    header_len = b[0] | (b[1] << 8) | (b[2] << 16) | (uint32_t(b[3]) << 24);
  }
  std::string header(header_len, ' ');
  in.read(&header[0], header_len);

  NpyArray a;
  a.descr = header_field(header, "descr");
  a.descr = a.descr.substr(1, a.descr.size() - 2);
  if (header_field(header, "fortran_order") != "False") throw std::runtime_error(path + " is not in C order");
  std::string shape = header_field(header, "shape");
  std::stringstream ss(shape.substr(1, shape.size() - 2));
  std::string item;
  while (std::getline(ss, item, ','))
    if (item.find_first_not_of(' ') != std::string::npos) a.shape.push_back(std::stoul(item));

  a.data.resize(a.count() * descr_bytes(a.descr));
  in.read(reinterpret_cast<char*>(a.data.data()), std::streamsize(a.data.size()));
  if (!in) throw std::runtime_error(path + " is truncated");
  return a;
}

void npy_write(const std::string& path, const std::vector<double>& values, const std::vector<size_t>& shape) {
  std::string dims;
  for (size_t s : shape) dims += std::to_string(s) + ",";
  if (shape.size() > 1) dims.pop_back();
  std::string header = "{'descr': '<f8', 'fortran_order': False, 'shape': (" + dims + "), }";
  while ((10 + header.size() + 1) % 64 != 0) header += ' ';
  header += '\n';

  std::ofstream out(path, std::ios::binary);
  if (!out) throw std::runtime_error("cannot write " + path);
  out.write("\x93NUMPY\x01\x00", 8);
  const uint8_t len[2] = {uint8_t(header.size()), uint8_t(header.size() >> 8)};
  out.write(reinterpret_cast<const char*>(len), 2);
  out << header;
  out.write(reinterpret_cast<const char*>(values.data()), std::streamsize(values.size() * sizeof(double)));
}

// CASE FILES
namespace {

template <typename T>
std::vector<T> npy_values(const std::string& path, const char* descr, size_t rows, size_t cols) {
  NpyArray a = npy_read(path);
  if (a.descr != descr && !(std::string(descr) == "<i1" && a.descr == "|i1"))
    throw std::runtime_error(path + " has type " + a.descr + ", expected " + descr);
  if (a.count() != rows * cols) throw std::runtime_error(path + " has the wrong size");
  std::vector<T> out(a.count());
  std::memcpy(out.data(), a.data.data(), a.data.size());
  return out;
}

}  // namespace

Case load_case(const std::string& dir) {
  Case c;
  c.dir = dir;
  std::ifstream in(dir + "/case.txt");
  if (!in) throw std::runtime_error("cannot open " + dir + "/case.txt");
  std::map<std::string, std::vector<long>> kv;
  std::string line;
  while (std::getline(in, line)) {
    std::stringstream ss(line);
    std::string key;
    ss >> key;
    long v;
    while (ss >> v) kv[key].push_back(v);
  }
  auto get = [&](const std::string& key, size_t i = 0) {
    auto it = kv.find(key);
    if (it == kv.end() || it->second.size() <= i) throw std::runtime_error("case.txt has no " + key);
    return it->second[i];
  };

  Shape& s = c.shape;
  s.t = unsigned(get("t"));
  s.d = unsigned(get("d"));
  s.heads = unsigned(get("heads"));
  s.ffn = unsigned(get("ffn"));
  s.rank = unsigned(get("rank"));
  c.sequences = unsigned(get("sequences"));
  c.x_frac = int(get("x_frac"));

  const std::pair<const char*, std::pair<unsigned, unsigned>> weights[] = {
      {"wq", {s.d, s.d}}, {"wk", {s.d, s.d}}, {"wv", {s.d, s.d}},
      {"wo", {s.d, s.d}}, {"w1", {s.d, s.ffn}}, {"w2", {s.ffn, s.d}}};
  for (const auto& w : weights) {
    Frozen f;
    f.rows = w.second.first;
    f.cols = w.second.second;
    f.q = npy_values<int8_t>(dir + "/" + w.first + ".npy", "<i1", f.rows, f.cols);
    f.m = int(get(std::string("scale_") + w.first, 0));
    f.k = int(get(std::string("scale_") + w.first, 1));
    c.frozen[w.first] = f;
  }

  for (const char* name : kTrainableNames) {
    Trainable p;
    p.name = name;
    std::string n = name;
    if (n.find("gamma") != std::string::npos || n.find("beta") != std::string::npos) {
      p.rows = 1;
      p.cols = s.d;
    } else {
      bool wide = n == "f2_a" || n == "f1_b";
      p.rows = wide ? s.ffn : s.d;
      p.cols = s.rank;
    }
    p.frac = int(get("frac_" + n));
    p.init = npy_values<int16_t>(dir + "/" + n + ".npy", "<i2", p.rows, p.cols);
    c.trainable.push_back(p);
  }

  c.seq = npy_values<int16_t>(dir + "/sequences.npy", "<i2", size_t(c.sequences) * (s.t + 1), s.d);
  return c;
}

// FUNCTION TABLES
double gelu(double x) { return 0.5 * x * (1.0 + std::erf(x / std::sqrt(2.0))); }

double gelu_derivative(double x) {
  const double pdf = std::exp(-0.5 * x * x) / std::sqrt(2.0 * M_PI);
  return 0.5 * (1.0 + std::erf(x / std::sqrt(2.0))) + x * pdf;
}

namespace {

struct TableSpec {
  unsigned id;
  double x0;
  unsigned seg;  // segment width 2^seg in Q16.16 units
  unsigned entries;
  unsigned below, above;
};

TableSpec spec_of(unsigned id) {
  switch (id) {
    case snr::TBL_EXP:
      return {id, -8.0, 13, 64, snr::TPOL_ZERO, snr::TPOL_CLAMP};
    case snr::TBL_RECIP:
      return {id, 1.0, 10, 64, snr::TPOL_CLAMP, snr::TPOL_CLAMP};
    case snr::TBL_RSQRT:
      // 48 segments of 1/16 cover the normalized input range [1, 4).
      return {id, 1.0, 12, 48, snr::TPOL_CLAMP, snr::TPOL_CLAMP};
    default:
      return {id, -4.0, 13, 64, snr::TPOL_ZERO, snr::TPOL_IDENT};
  }
}

double function_of(unsigned id, double x) {
  switch (id) {
    case snr::TBL_EXP:
      return std::exp(x);
    case snr::TBL_RECIP:
      return 1.0 / x;
    case snr::TBL_RSQRT:
      return 1.0 / std::sqrt(x);
    default:
      return gelu(x);
  }
}

// Value and slope of one segment in Q16.16.
std::pair<int32_t, int32_t> segment(double (*f)(unsigned, double), unsigned id, double lo, double width) {
  const double y0 = f(id, lo), y1 = f(id, lo + width);
  double err_hi = -1e300, err_lo = 1e300;
  for (int i = 0; i <= 64; i++) {
    const double u = double(i) / 64.0;
    const double err = f(id, lo + u * width) - (y0 + (y1 - y0) * u);
    err_hi = std::max(err_hi, err);
    err_lo = std::min(err_lo, err);
  }
  const double offset = 0.5 * (err_hi + err_lo);
  return {int32_t(std::llround(65536.0 * (y0 + offset))), int32_t(std::llround(65536.0 * (y1 - y0)))};
}

double derivative_of(unsigned, double x) { return gelu_derivative(x); }

}  // namespace

std::vector<uint8_t> table_image(unsigned id) {
  const TableSpec spec = spec_of(id);
  snr::TableImage image;
  image.id = uint8_t(id);
  image.n = uint8_t(spec.entries);
  image.seg = uint8_t(spec.seg);
  image.below = uint8_t(spec.below);
  image.above = uint8_t(spec.above);
  image.x0 = int32_t(std::llround(spec.x0 * 65536.0));
  const double width = std::ldexp(1.0, int(spec.seg) - 16);
  for (unsigned i = 0; i < spec.entries; i++) {
    const double lo = spec.x0 + width * i;
    std::array<int32_t, 4> entry{};
    auto value = segment(function_of, id, lo, width);
    entry[0] = value.first;
    entry[1] = value.second;
    if (id == snr::TBL_GELU) {
      auto deriv = segment(derivative_of, id, lo, width);
      entry[2] = deriv.first;
      entry[3] = deriv.second;
    }
    image.entry.push_back(entry);
  }
  return snr::encode_table_image(image);
}

}  // namespace step

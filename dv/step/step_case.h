#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "snr_model.h"

namespace step {

struct Shape {
  unsigned t = 0;
  unsigned d = 0;
  unsigned heads = 0;
  unsigned ffn = 0;
  unsigned rank = 0;
  unsigned head_dim() const { return d / heads; }
};

// Frozen INT8 weight, real value q * m * 2^-k.
struct Frozen {
  unsigned rows = 0, cols = 0;
  std::vector<int8_t> q;
  int m = 1;
  int k = 0;
};

// Trainable tensor with its initial INT16 working copy at binary point frac.
// The Q16.16 master starts as the working copy shifted to 16 fraction bits.
struct Trainable {
  std::string name;
  unsigned rows = 0, cols = 0;
  int frac = 0;
  std::vector<int16_t> init;
  unsigned count() const { return rows * cols; }
};

struct Case {
  std::string dir;
  Shape shape;
  unsigned sequences = 0;
  int x_frac = 0;
  std::map<std::string, Frozen> frozen;  // wq wk wv wo w1 w2
  std::vector<Trainable> trainable;      // in kTrainableNames order
  std::vector<int16_t> seq;              // sequences x (t + 1) x d
  const Trainable& param(const std::string& name) const;
};

extern const char* const kTrainableNames[16];

Case load_case(const std::string& dir);

// .npy files of little-endian integers or doubles in C order.
struct NpyArray {
  std::string descr;  // <i1 <i2 <i4 <f8
  std::vector<size_t> shape;
  std::vector<uint8_t> data;
  size_t count() const;
};
NpyArray npy_read(const std::string& path);
void npy_write(const std::string& path, const std::vector<double>& values, const std::vector<size_t>& shape);

// FUNCTION TABLES
// Each segment line is the chord moved by half its largest error, so the
// error is spread evenly above and below the function.
std::vector<uint8_t> table_image(unsigned id);
double gelu(double x);
double gelu_derivative(double x);

}  // namespace step

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "snr_model.h"
#include "step_builder.h"
#include "step_case.h"

namespace step {

// CHUNKING
// Rows of T, FFN columns and output rows handled by one op, chosen per build
// so the staging buffers, the program and the resident tensors fit the window.
struct Plan {
  snr::Build build = snr::kLargeBuild;
  uint32_t win_base = 0;   // training window, lines
  uint32_t win_limit = 0;
  uint32_t inf_base = 0;   // inference window, lines
  uint32_t inf_limit = 0;
  unsigned micro_batches = 2;
  unsigned row_chunk = 0;     // rows of T per pass of a row loop
  unsigned ffn_chunk = 0;     // FFN columns per chunk
  unsigned query_chunk = 0;   // query rows per attention chunk
  unsigned key_chunk = 0;     // key rows per dK and dV op
  unsigned proj_cols = 0;     // output columns per D x D projection op
  unsigned grad_rows = 0;     // gradient rows per weight-gradient op
  unsigned opt_chunk = 0;     // elements per optimizer op
  unsigned copy_rows = 0;     // rows per sequence copy
  bool resident = false;      // working copies and accumulators kept in the scratchpad
  bool unroll = false;        // every loop written out, so the ops can be reordered
  std::vector<std::string> resident_frozen;  // frozen weights loaded once a step
};

Plan default_plan(const snr::Build& build, const Shape& shape, unsigned micro_batches);

// Training hyperparameters, Q16.16.
struct Hyper {
  uint32_t lr = 0;
  uint32_t mu = 0;
  uint32_t gscale = 0;
  int32_t loss_scale = 0;  // MSE constant k, dL/dy = k (y - t)
};

Hyper default_hyper();

struct Segment {
  uint64_t addr = 0;
  std::vector<uint8_t> bytes;
};

struct EntrySetup {
  unsigned index = 0;
  unsigned kind = 0;
  uint64_t base0 = 0, base1 = 0;
  uint32_t size = 0;
};

// Where one trainable tensor lives.
struct ParamSlot {
  std::string name;
  unsigned rows = 0, cols = 0;
  int wc_frac = 0;    // INT16 working copy
  int grad_frac = 0;  // INT32 accumulated gradient
  unsigned master_entry = 0, momentum_entry = 0, working_entry = 0;
  bool acc_in_spad = false;
  uint32_t acc_line = 0;   // scratchpad line of the accumulator when resident
  uint64_t acc_addr = 0;   // memory address of the accumulator otherwise
  unsigned count() const { return rows * cols; }
};

struct StepImage {
  Plan plan;
  Shape shape;
  Hyper hyper;

  std::vector<snr::OpLine> program;
  std::vector<std::string> notes;  // one per op line
  uint32_t prog_line = 0;
  uint64_t prog_addr = 0;

  std::vector<Segment> memory;       // written once before the first step
  std::vector<EntrySetup> entries;   // tensor table
  uint64_t ring_base = 0;
  unsigned ring_log2 = 0;
  snr::Descriptor descriptor;

  uint64_t input_addr = 0;           // micro-batch b sequence at input_addr + b * input_stride
  uint64_t input_stride = 0;
  std::vector<ParamSlot> params;     // kTrainableNames order

  unsigned dynamic_ops = 0;          // ops one step executes
  uint32_t data_lines = 0;           // highest data line used, past the program
  uint32_t live_lines = 0;           // most data lines allocated at once
  Estimate estimate;                 // cost-model cycles of one step
};

// Builds the step for one build. Throws if the layout does not fit.
StepImage build_step(const Case& c, const Plan& plan, const Hyper& hyper);

// Bytes of the input entry for one step: the micro-batch sequences in order.
std::vector<uint8_t> step_inputs(const Case& c, const StepImage& image, unsigned step_index);

// Committed region of a versioned entry, given the committed bits.
uint64_t committed_base(const StepImage& image, unsigned entry, uint64_t committed_bits);

// One line per op for failure reports.
std::string listing(const StepImage& image);

// FNV-1a over a byte range, for per-step parameter checksums.
uint64_t checksum(const uint8_t* data, size_t len);

}  // namespace step

#pragma once

#include "tests.h"

namespace tb {

// X (t x d) times the working copy W (d x d), LayerNorm, MSE gradient
// against a target, dW = X^T dY, optimizer accumulate and update, write-back
// of master, momentum and working copy to their shadows, commit.
struct StepOptions {
  unsigned t = 16;
  unsigned d = 32;  // multiple of 32, so an INT16 row is whole lines
  unsigned long_gemm_k = 0;  // adds a GEMM of this K ahead of the update, 0 for none
  unsigned long_gemm_tiles = 4;  // output tiles of that GEMM
  bool commit = true;  // END instead of COMMIT when false
  bool saturate = false;  // learning rate that saturates the master
};

struct StepPlan {
  Program program;
  unsigned commit_op = 0;
  unsigned long_gemm_op = 0;
  unsigned long_gemm_tiles = 0;
  unsigned tiles = 0;  // output tiles of every GEMM in the program
  uint32_t end_line = 0;  // first line past the step's data
};

void load_step_data(Harness& h, const StepOptions& options);
StepPlan build_step(const Harness& h, const Layout& layout, const StepOptions& options);

// Loads W through the working-copy entry and X2 from the input entry, and
// stores X2 W to the output entry at 0x1000 plus argument register 0.
Program build_infer(const Harness& h, const Layout& layout, const StepOptions& options);

constexpr uint64_t kInferOutOffset = 0x1000;

}  // namespace tb

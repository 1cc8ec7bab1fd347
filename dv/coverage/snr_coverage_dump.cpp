#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The top-level testbench runs one test per process, named after --test on
// its command line. The name goes into the file name so that a cover point
// can be traced to the tests that hit it.
static std::string test_name() {
  std::FILE* file = std::fopen("/proc/self/cmdline", "rb");
  if (!file) return "";
  std::vector<std::string> args(1);
  for (int c = std::fgetc(file); c != EOF; c = std::fgetc(file)) {
    if (c == 0) {
      args.emplace_back();
    } else {
      args.back() += static_cast<char>(c);
    }
  }
  std::fclose(file);
  for (size_t i = 0; i + 1 < args.size(); ++i) {
    if (args[i] == "--test") return args[i + 1] + "_";
  }
  return "";
}

// Every model writes a file of its own when it finishes, because a testbench
// may run many tests in parallel from one binary, or one model after another
// in one process.
extern "C" void snr_coverage_write() {
  VerilatedContext* context = static_cast<const VerilatedScope*>(svGetScope())->contextp();

  const char* dir = std::getenv("SNR_COVERAGE_DIR");
  if (!dir || !*dir) {
    std::fprintf(stderr, "coverage: SNR_COVERAGE_DIR is not set, counts not written\n");
    return;
  }
  std::string path = std::string(dir) + "/run_" + test_name() + "XXXXXX.dat";
  const int fd = mkstemps(&path[0], 4);
  if (fd < 0) {
    std::fprintf(stderr, "coverage: cannot create a file in %s\n", dir);
    return;
  }
  close(fd);
  context->coveragep()->write(path);

  // The context keeps pointers into the model, which is deleted after its
  // final blocks, so its points are dropped here. A generated main
  // (--binary) writes the context again after the final blocks, and that
  // empty write is sent nowhere.
  context->coveragep()->clear();
  context->coverageFilename("/dev/null");
}

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "tests.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: snr_tb --list small|large|perf|known\n"
               "       snr_tb --test NAME [--seed N] [+verilator+...]\n");
}

void report(const tb::Harness& h, const std::string& name, uint64_t seed, const std::string& fatal) {
  std::printf("FAIL %s (seed %llu)\n", name.c_str(), static_cast<unsigned long long>(seed));
  if (!fatal.empty()) std::printf("  %s\n", fatal.c_str());
  for (const auto& failure : h.failure_list()) std::printf("  %s\n", failure.c_str());
  for (const auto& note : h.notes()) std::printf("  %s\n", note.c_str());
}

}  // namespace

int main(int argc, char** argv) {
  std::string test_name, list_group;
  uint64_t seed = 1;
  std::vector<std::string> plusargs;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) {
      test_name = argv[++i];
    } else if (arg == "--seed" && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--list" && i + 1 < argc) {
      list_group = argv[++i];
    } else if (arg[0] == '+') {
      plusargs.push_back(arg);
    } else {
      usage();
      return 2;
    }
  }

  if (!list_group.empty()) {
    const unsigned group = list_group == "large"   ? tb::kGroupLarge
                           : list_group == "perf"  ? tb::kGroupPerf
                           : list_group == "known" ? tb::kGroupKnown
                                                   : tb::kGroupSmall;
    const unsigned large = tb::build_params().large();
    for (const auto& test : tb::registry()) {
      if (!(test.groups & group)) continue;
      // perf tests run on the large build only
      if (group == tb::kGroupPerf && !large) continue;
      std::printf("%s\n", test.name.c_str());
    }
    return 0;
  }

  const tb::TestCase* selected = nullptr;
  for (const auto& test : tb::registry()) {
    if (test.name == test_name) selected = &test;
  }
  if (!selected) {
    usage();
    std::fprintf(stderr, "no test named '%s'\n", test_name.c_str());
    return 2;
  }

  // A regression test named <test>_s<N> replays seed N whatever --seed says.
  const size_t mark = selected->name.rfind("_s");
  if (mark != std::string::npos && mark + 2 < selected->name.size() &&
      selected->name.find_first_not_of("0123456789", mark + 2) == std::string::npos) {
    seed = std::strtoull(selected->name.c_str() + mark + 2, nullptr, 10);
  }

  tb::Env env(seed, plusargs);
  env.set_watchdog(selected->watchdog);
  // SNR_TB_TRACE=1 prints every accepted AXI4 address, for debugging a failure.
  if (std::getenv("SNR_TB_TRACE")) {
    env.mem.on_address = [](const tb::BurstRecord& burst) {
      std::printf("  %8llu %s 0x%010llx %2u beats\n", static_cast<unsigned long long>(burst.cycle), burst.write ? "AW" : "AR",
                  static_cast<unsigned long long>(burst.addr), burst.beats);
    };
  }
  tb::Harness h(env, seed, selected->name);
  std::string fatal;
  try {
    h.reset();
    selected->body(h);
  } catch (const tb::TestFailure& failure) {
    fatal = failure.what();
  } catch (const std::exception& error) {
    fatal = std::string("exception: ") + error.what();
  }

  if (!fatal.empty() || h.failures()) {
    report(h, selected->name, seed, fatal);
    return 1;
  }
  std::printf("PASS %s (seed %llu, %llu cycles)\n", selected->name.c_str(), static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(env.cycle()));
  return 0;
}

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "axil_driver.h"

class VerilatedContext;
class Vsnr_npu_top;

namespace tb {

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct IrqEdge {
  uint64_t cycle;
  bool level;
};

class Env {
 public:
  Env(uint64_t seed, const std::vector<std::string>& plusargs);
  ~Env();
  Env(const Env&) = delete;
  Env& operator=(const Env&) = delete;

  AxiMem mem;
  AxilDriver axil;

  // CLOCK AND RESET
  void step(uint64_t cycles = 1);
  void set_reset(bool asserted);  // takes effect in the next cycle
  bool in_reset() const { return !rst_n_; }
  void reset(unsigned cycles = 8);  // assert, hold and release
  uint64_t cycle() const { return cycle_; }
  uint64_t reset_release_cycle() const { return release_cycle_; }

  // REGISTER ACCESS
  AxilAccess access(bool write, uint32_t offset, uint32_t data = 0, uint32_t strb = 0xF, uint64_t limit = 4000);
  uint32_t read(uint32_t offset);  // fails on any response but OKAY
  void write(uint32_t offset, uint32_t data, uint32_t strb = 0xF);

  // WAITS AND WATCHDOG
  uint64_t wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  void set_watchdog(uint64_t cycles) { deadline_ = cycle_ + cycles; }
  uint64_t watchdog_left() const { return deadline_ > cycle_ ? deadline_ - cycle_ : 0; }

  // MONITORS
  bool irq() const { return irq_; }
  const std::vector<IrqEdge>& irq_log() const { return irq_log_; }
  std::function<void()> on_cycle;  // called after every clock edge
  // Called at every clock edge with the AXI4 pins as sampled for that cycle.
  std::function<void(const AxiReq&, const AxiRsp&, bool rst_n)> on_axi;

 private:
  void eval_half();
  void fail(const std::string& what);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsnr_npu_top> top_;
  bool rst_n_ = false;
  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  uint64_t deadline_ = 1000000;
  bool irq_ = false;
  std::vector<IrqEdge> irq_log_;
  size_t mem_violations_seen_ = 0;
  size_t axil_violations_seen_ = 0;
};

}  // namespace tb

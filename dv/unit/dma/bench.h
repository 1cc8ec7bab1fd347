#pragma once

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_dma_top.h"
#include "axi_mem.h"
#include "ref_dma.h"

namespace dmatb {

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

#define EXPECT(cond, ...)                                        \
  do {                                                           \
    if (!(cond)) throw ::dmatb::TestFailure(::dmatb::strf(__VA_ARGS__)); \
  } while (0)

struct Rsp {
  uint8_t status = 0;
  uint8_t err = 0;
  uint32_t next = 0;
};

struct CtlReq {
  uint8_t kind = CTL_DESC;
  uint8_t cls = TRAIN;
  uint64_t addr = 0;
  uint32_t line = 0;
  uint16_t lines = 0;
  uint32_t data = 0;
};

struct CtlRsp {
  std::array<uint8_t, kLineBytes> data{};
  bool error = false;
};

// When the op port raises stop: never, once the op has had this many data
// bursts accepted on AR or AW, or this many cycles after the op is accepted.
struct StopPlan {
  enum Mode { kNever, kAfterBursts, kAfterCycles } mode = kNever;
  unsigned count = 0;
};

class Spad {
 public:
  std::vector<uint8_t> bytes = std::vector<uint8_t>(size_t{kSpadLines} * kLineBytes, 0);
  unsigned read_ready_pct = 80;
  unsigned write_ready_pct = 80;
  unsigned extra_latency = 0;  // cycles added to the design's grant-to-data latency

  struct Sample {
    bool read = false;
    uint32_t read_line = 0;
    bool write = false;
    uint32_t write_line = 0;
    uint64_t write_mask = 0;
    std::array<uint8_t, kLineBytes> write_data{};
  };

  void drive(Vtb_dma_top& top, uint64_t cycle, std::mt19937_64& rng);
  static Sample sample(const Vtb_dma_top& top);
  void clock(const Sample& sample, uint64_t cycle, bool rst_n);

 private:
  struct Pending {
    uint64_t cycle;
    std::array<uint8_t, kLineBytes> data;
  };
  std::deque<Pending> reads_;
  unsigned latency_ = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed);
  ~Bench();

  std::unique_ptr<Vtb_dma_top> top;
  tb::AxiMem mem;
  Spad spad;
  RefDma ref;
  std::mt19937_64 rng;
  uint64_t cycle = 0;

  // CLOCK AND RESET
  void tick(unsigned cycles = 1);
  void reset(unsigned cycles = 4);
  void set_reset(bool asserted) { rst_n_ = !asserted; }
  template <typename Pred>
  void wait_for(Pred pred, const char* what, uint64_t limit = 400000) {
    const uint64_t end = cycle + limit;
    while (!pred()) {
      EXPECT(cycle < end, "watchdog: %s not seen after %llu cycles", what,
             static_cast<unsigned long long>(limit));
      tick();
    }
  }

  // OP PORTS
  // Engine 0 is the load engine and 1 the store engine. An op goes to the
  // engine its subop names. Stop levels drop by themselves once the engine
  // holds no op, unless a test drives them with set_stop.
  static unsigned engine_of(const DmaOp& op) { return op.subop == 1 ? 1u : 0u; }
  void issue_op(const DmaOp& op, const StopPlan& plan = {});
  bool op_answered() const { return !answers_.empty(); }
  bool op_answered(unsigned engine) const;
  Rsp take_rsp();
  Rsp take_rsp(unsigned engine);
  Rsp run_op(const DmaOp& op, const StopPlan& plan = {});
  // Presents the next op on the engine once the op before it has been
  // taken, as the command processor may. It is taken once the open op
  // leaves the issue stage.
  void issue_op_behind(const DmaOp& op);
  bool presenting(unsigned engine) const { return port_[engine].presenting; }
  size_t held(unsigned engine) const { return port_[engine].held.size(); }
  void raise_stop();  // the class of the engine's newest op, on that engine
  void set_stop(unsigned engine, unsigned classes);
  void release_stop() { manual_stop_ = false; }
  bool stop_up() const { return top->ld_stop != 0 || top->st_stop != 0; }
  bool busy() const { return top->ld_busy || top->st_busy; }
  uint64_t last_accept_cycle(unsigned engine) const { return port_[engine].accept_cycle; }
  uint64_t last_answer_cycle(unsigned engine) const { return port_[engine].answer_cycle; }

  // CONTROL PORT
  void issue_ctl(const CtlReq& req);
  bool ctl_answered() const { return ctl_ready_; }
  CtlRsp take_ctl();
  CtlRsp run_ctl(const CtlReq& req);

  // TABLE
  uint8_t program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size);
  void set_rings(uint64_t base0, uint64_t bytes0, uint64_t base1, uint64_t bytes1);
  void pin();
  void commit();
  void discard();
  void clear_flags(unsigned mask);
  uint64_t committed() const { return top->committed; }
  uint64_t dirty() const { return top->dirty; }

  // STATE AND CHECKS
  void fill_mem(uint64_t addr, uint64_t len);
  void fill_spad(uint32_t line, uint32_t lines);
  void settle();  // waits for every memory response, then a few idle cycles
  void compare_spad(const std::vector<uint32_t>& lines, const char* what);
  void compare_spad_all(const char* what);
  void compare_mem_range(uint64_t lo, uint64_t hi, const char* what);
  void compare_mem_all(const char* what);
  void sync_spad(const std::vector<uint32_t>& lines);
  void sync_mem(uint64_t lo, uint64_t hi);
  void check_beats(const char* what);
  uint64_t data_beats() const { return data_beats_; }

  // MONITORS
  std::vector<Burst> data_ar;  // data bursts accepted on AR, in order
  std::vector<Burst> data_aw;  // data bursts presented on AW, in order
  unsigned data_bursts_since_op = 0;
  uint64_t data_r_beats_open = 0;  // data beats requested and not yet returned
  uint64_t max_queued_at_ctl = 0;  // data beats open when a control read was accepted
  unsigned data_ar_after_ctl = 0;  // data ARs presented between control accept and its AR
  unsigned data_aw_after_ctl = 0;  // data AWs presented between control accept and its AW
  bool ctl_ar_seen = true;
  bool ctl_aw_seen = true;
  uint64_t ctl_accept_cycle = 0;
  uint64_t ctl_ar_cycle = 0;
  unsigned hold_clear = 0;  // flag clear held high every cycle
  uint64_t first_ar_latency = 0;  // op accept to its first AR presented
  uint64_t last_prog_cycles = 0;  // program pulse to done
  unsigned peak_reads = 0;  // most read bursts open at the memory, cleared by tests
  unsigned peak_writes = 0;

 private:
  void sample_monitors();
  bool ctl_read_addr(uint64_t addr) const;
  bool ctl_write_addr(uint64_t addr, unsigned len) const;

  struct Port {
    bool presenting = false;
    uint8_t presented_cls = TRAIN;
    std::deque<uint8_t> held;  // classes of the ops taken and not answered
    uint8_t run_cls = TRAIN;  // class of the op taken last, which owns every burst the engine sends
    uint8_t last_cls = TRAIN;  // class of the op issued last
    StopPlan plan{};
    bool plan_live = false;  // the planned op is presented or held
    unsigned plan_ahead = 0;  // answers due before the planned op's
    uint8_t plan_cls = TRAIN;
    uint64_t plan_accept = 0;
    uint64_t accept_cycle = 0;
    uint64_t answer_cycle = 0;
  };
  void drive_op(unsigned engine, const DmaOp& op);

  bool rst_n_ = false;
  std::array<Port, 2> port_{};
  std::deque<std::pair<unsigned, Rsp>> answers_;
  bool manual_stop_ = false;
  uint8_t ar_cls_ = TRAIN;  // class of the load engine's op when the AR on the bus was presented
  bool ctl_ready_ = false;
  CtlRsp ctl_rsp_{};
  bool first_ar_seen_ = true;
  uint8_t aw_run_cls_ = TRAIN;  // class of the store engine's op when the AW on the bus was presented
  uint64_t op_accept_cycle_ = 0;
  bool ctl_open_ = false;
  bool ctl_accepted_ = false;
  CtlReq ctl_{};
  bool prog_open_ = false;
  uint8_t prog_status_ = 0;

  // AXI order of bursts, for attributing beats
  struct Tracked {
    bool data;
    unsigned beats;
    uint8_t cls;
  };
  std::deque<Tracked> ar_order_;
  std::deque<Tracked> aw_order_;
  bool ar_held_ = false;
  bool aw_held_ = false;
  std::array<unsigned, 2> wr_open_{};
  uint64_t data_beats_ = 0;
  uint64_t beat_pulses_ = 0;
};

}  // namespace dmatb

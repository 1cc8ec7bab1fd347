#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

namespace snr {

using i128 = __int128;

// GEOMETRY
constexpr uint32_t kLineBytes = 64;
constexpr uint32_t kTensorEntries = 64;
constexpr uint32_t kNumArgs = 8;
constexpr uint32_t kNumTables = 4;
constexpr uint32_t kTableMaxEntries = 64;
constexpr uint32_t kOptGroup = 32;  // optimizer work unit, elements
constexpr uint32_t kNoOpIndex = 0xFFFF;
constexpr uint64_t kAxiAddrMask = (uint64_t(1) << 40) - 1;
constexpr uint32_t kTableMagic = 0x54424C53;
constexpr uint32_t kIdValue = 0x534E5231;
constexpr uint32_t kVersionValue = 0x0100;  // major 1, minor 0
constexpr uint32_t kNumUnits = 5;  // DMA load, GEMM, vector, optimizer, DMA store

struct Build {
  uint32_t array;
  uint32_t spad_bytes;
  uint32_t vec_lanes;
  uint32_t lines() const { return spad_bytes / kLineBytes; }
};
constexpr Build kLargeBuild{32, 2097152, 16};
constexpr Build kSmallBuild{8, 262144, 4};

// ENCODINGS
enum Class : uint8_t { CLS_TRAIN = 0, CLS_INFER = 1 };

enum Err : uint8_t {
  ERR_NONE = 0x00,
  ERR_BAD_OP = 0x01,
  ERR_WINDOW = 0x02,
  ERR_ENTRY = 0x03,
  ERR_BOUNDS = 0x04,
  ERR_VER_WRITE = 0x05,
  ERR_ABS_READ = 0x06,
  ERR_RD_RESP = 0x07,
  ERR_WR_RESP = 0x08,
  ERR_NO_TABLE = 0x09,
  ERR_BAD_TABLE = 0x0A,
  ERR_CLASS = 0x0B,
  ERR_PRELOAD = 0x0C,
  ERR_DESC = 0x0D
};

enum Outcome : uint8_t {
  OUT_NONE = 0,
  OUT_DONE = 1,
  OUT_COMMITTED = 2,
  OUT_DISCARDED = 3,
  OUT_ABORTED = 4,
  OUT_ERROR = 5
};

enum Fmt : uint8_t { FMT_INT8 = 0, FMT_INT16 = 1, FMT_INT32 = 2 };

enum Opcode : uint8_t {
  OPC_END = 0x01,
  OPC_LOOP = 0x02,
  OPC_COMMIT = 0x03,
  OPC_DMA = 0x10,
  OPC_GEMM = 0x20,
  OPC_VEC = 0x30,
  OPC_OPT = 0x40
};

enum WaitBit : uint8_t {
  WAIT_LOAD = 1,
  WAIT_GEMM = 2,
  WAIT_VEC = 4,
  WAIT_OPT = 8,
  WAIT_STORE = 16,
  WAIT_DMA = WAIT_LOAD | WAIT_STORE  // both DMA engines
};

enum OpFlag : uint8_t {
  FLAG_GRAD = 1 << 0,
  FLAG_BCAST1 = 1 << 1,
  FLAG_BCAST2 = 1 << 2,
  FLAG_CAUSAL = 1 << 3,
  FLAG_FIRST = 1 << 4
};

enum DmaSubop : uint8_t { DMA_LOAD = 0, DMA_STORE = 1 };
enum DmaMflag : uint8_t { DMA_MF_ENTRY = 1 << 0, DMA_MF_ARG = 1 << 1 };
enum GemmMode : uint8_t { GEMM_AB = 0, GEMM_ATB = 1, GEMM_ABT = 2 };
enum OptSubop : uint8_t { OPT_ACC = 0, OPT_UPD = 1 };

enum VecFn : uint8_t {
  VEC_ADD = 0,
  VEC_SUB = 1,
  VEC_MUL = 2,
  VEC_SCALE = 3,
  VEC_CONVERT = 4,
  VEC_SMAX_FWD = 5,
  VEC_SMAX_BWD = 6,
  VEC_LN_FWD = 7,
  VEC_LN_BWD = 8,
  VEC_GELU = 9,
  VEC_MSE = 10,
  VEC_TLOAD = 11
};

enum TableId : uint8_t { TBL_EXP = 0, TBL_RECIP = 1, TBL_RSQRT = 2, TBL_GELU = 3 };
enum TablePolicy : uint8_t { TPOL_CLAMP = 0, TPOL_ZERO = 1, TPOL_IDENT = 2 };

enum TtKind : uint8_t { TT_KIND_INVALID = 0, TT_KIND_SCRATCH = 1, TT_KIND_VERSIONED = 2 };
enum TtStatus : uint8_t { TT_OK = 0, TT_OVERLAP = 1, TT_BUSY = 2, TT_BAD = 3 };

// REGISTER OFFSETS
namespace reg {
constexpr uint32_t ID = 0x000;
constexpr uint32_t BUILD = 0x004;
constexpr uint32_t IRQ_STATUS = 0x010;
constexpr uint32_t IRQ_ENABLE = 0x014;
constexpr uint32_t ABORT = 0x018;
constexpr uint32_t STATE = 0x01C;
constexpr uint32_t ERR_INFO = 0x020;
constexpr uint32_t TRAIN_RING = 0x040;  // ring block, fields below are added
constexpr uint32_t INFER_RING = 0x060;
constexpr uint32_t RING_BASE_LO = 0x00;
constexpr uint32_t RING_BASE_HI = 0x04;
constexpr uint32_t RING_SIZE = 0x08;
constexpr uint32_t RING_TAIL = 0x0C;
constexpr uint32_t RING_HEAD = 0x10;
constexpr uint32_t CFG_LR = 0x080;
constexpr uint32_t CFG_MU = 0x084;
constexpr uint32_t CFG_GSCALE = 0x088;
constexpr uint32_t CFG_TWIN_BASE = 0x08C;
constexpr uint32_t CFG_TWIN_LIMIT = 0x090;
constexpr uint32_t INF_WIN_BASE = 0x094;
constexpr uint32_t INF_WIN_LIMIT = 0x098;
constexpr uint32_t ACT_LR = 0x0A0;
constexpr uint32_t ACT_MU = 0x0A4;
constexpr uint32_t ACT_GSCALE = 0x0A8;
constexpr uint32_t ACT_TWIN_BASE = 0x0AC;
constexpr uint32_t ACT_TWIN_LIMIT = 0x0B0;
constexpr uint32_t TT_INDEX = 0x0C0;
constexpr uint32_t TT_BASE0_LO = 0x0C4;
constexpr uint32_t TT_BASE0_HI = 0x0C8;
constexpr uint32_t TT_BASE1_LO = 0x0CC;
constexpr uint32_t TT_BASE1_HI = 0x0D0;
constexpr uint32_t TT_SIZE = 0x0D4;
constexpr uint32_t TT_CMD = 0x0D8;
constexpr uint32_t TT_STATUS = 0x0DC;
constexpr uint32_t TT_COMMITTED_LO = 0x0E0;
constexpr uint32_t TT_COMMITTED_HI = 0x0E4;
constexpr uint32_t TT_DIRTY_LO = 0x0E8;
constexpr uint32_t TT_DIRTY_HI = 0x0EC;
constexpr uint32_t LOSS_LO = 0x100;
constexpr uint32_t LOSS_HI = 0x104;
constexpr uint32_t NORM_LO = 0x108;
constexpr uint32_t NORM_HI = 0x10C;
constexpr uint32_t STEP_FLAGS = 0x110;
constexpr uint32_t TABLE_STATUS = 0x114;
constexpr uint32_t VERSION = 0x008;
constexpr uint32_t TRAIN_CTX = 0x120;  // context block of class c at TRAIN_CTX + 8 * c
constexpr uint32_t TRAIN_LOOP = 0x124;
constexpr uint32_t INFER_CTX = 0x128;
constexpr uint32_t INFER_LOOP = 0x12C;
constexpr uint32_t STATS = 0x200;  // counter i at STATS + 8 * i
constexpr uint32_t INFER_LATENCY_MAX = 0x2E0;
constexpr uint32_t STATS_FREEZE = 0x2F8;
constexpr uint32_t STATS_CLEAR = 0x2FC;
}  // namespace reg

enum Stat : uint32_t {
  STAT_CYCLES = 0,
  STAT_MAC_ACTIVE,
  STAT_TILES,
  STAT_PREEMPTIONS,
  STAT_COMMITS,
  STAT_DISCARDS,
  STAT_JOBS_TRAIN,
  STAT_JOBS_INFER,
  STAT_BYTES_LOADED,
  STAT_BYTES_STORED,
  STAT_AXI_RD_WAIT,
  STAT_AXI_WR_WAIT,
  STAT_SPAD_WAIT,  // requester group g at STAT_SPAD_WAIT + g
  STAT_BUSY = STAT_SPAD_WAIT + 5,  // class c, unit u at STAT_BUSY + 5 * c + u
  STAT_COUNT = STAT_BUSY + 2 * kNumUnits
};

enum SpadGroup : uint32_t { GROUP_GEMM = 0, GROUP_VEC, GROUP_OPT, GROUP_DMA, GROUP_CP };
enum Unit : uint32_t { UNIT_LOAD = 0, UNIT_GEMM, UNIT_VEC, UNIT_OPT, UNIT_STORE };

constexpr uint32_t stat_busy(unsigned cls, unsigned unit) { return STAT_BUSY + kNumUnits * cls + unit; }

// True for counters that depend on timing and are never compared with the model.
bool stat_is_timing(uint32_t index);

// IRQ_STATUS bits
constexpr uint32_t IRQ_INFER_DONE = 1 << 0;
constexpr uint32_t IRQ_TRAIN_COMMITTED = 1 << 1;
constexpr uint32_t IRQ_TRAIN_UNCOMMITTED = 1 << 2;
constexpr uint32_t IRQ_ERROR = 1 << 3;

// STEP_FLAGS bits
constexpr uint32_t SF_STEP_INVALID = 1 << 0;
constexpr uint32_t SF_LOSS_SAT = 1 << 1;
constexpr uint32_t SF_NORM_SAT = 1 << 2;
constexpr uint32_t SF_TRAIN_WR_ERR = 1 << 3;
constexpr uint32_t SF_TRAIN_RD_ERR = 1 << 4;
constexpr uint32_t SF_INFER_WR_ERR = 1 << 5;
constexpr uint32_t SF_INFER_RD_ERR = 1 << 6;

// NUMERIC HELPERS
// A saturation flag argument is OR-ed with true when a clamp changes a value.
i128 rnd(i128 x, unsigned s);
int64_t sat(i128 x, unsigned width, bool* flag = nullptr);
int32_t sat32(i128 x, bool* flag = nullptr);
int64_t sat_fmt(i128 x, unsigned fmt, bool* flag = nullptr);
int32_t mulq(int32_t a, int32_t b, bool* flag = nullptr);
unsigned fmt_bytes(unsigned fmt);
int32_t load_elem(int64_t e, unsigned frac, bool* flag = nullptr);
int64_t store_elem(int32_t x, unsigned fmt, unsigned frac, bool* flag = nullptr);
int32_t widen_operand(int64_t e, unsigned fmt, unsigned shift);
unsigned msb_index(uint64_t x);
uint64_t add_sat_u64(uint64_t acc, uint64_t x, bool* flag = nullptr);

// FUNCTION TABLES
struct Table {
  bool valid = false;
  uint8_t id = 0;
  uint8_t n = 0;
  uint8_t seg = 0;  // segment width is 2^seg
  uint8_t below = 0;
  uint8_t above = 0;
  int32_t x0 = 0;
  std::array<std::array<int32_t, 4>, kTableMaxEntries> entry{};  // v, d, w, e
};

struct TableBanks {
  std::array<Table, 2> bank;
  uint8_t active = 0;
};

struct ClassTables {
  std::array<TableBanks, kNumTables> table;
  uint32_t status_bits() const;  // 12 bits of TABLE_STATUS for one class
};

struct Lookup {
  int32_t value = 0;
  int32_t deriv = 0;
};

Lookup table_lookup(const Table& t, int32_t x, bool* flag = nullptr);

struct TableImage {
  uint32_t magic = kTableMagic;
  uint8_t id = 0;
  uint8_t n = 0;
  uint8_t seg = 0;
  uint8_t below = 0;
  uint8_t above = 0;
  int32_t x0 = 0;
  std::vector<std::array<int32_t, 4>> entry;  // v, d and for GELU w, e
};

// Header line and entry lines, as a table load reads them from scratchpad.
std::vector<uint8_t> encode_table_image(const TableImage& image);
unsigned table_entries_per_line(unsigned id);
// Header line checks and a whole image parse, ERR_NONE or ERR_BAD_TABLE.
Err check_table_header(const uint8_t* header, unsigned expect_id);
Err parse_table_image(const uint8_t* image, size_t bytes, unsigned expect_id, Table* out);

// OP LINES
using OpLine = std::array<uint8_t, kLineBytes>;

struct Ref {
  uint32_t line = 0;
  uint16_t pitch = 0;
  uint8_t fmt = 0;
  uint8_t frac = 0;
};

struct OpHeader {
  uint8_t opcode = 0;
  uint8_t wait_mask = 0;
  uint8_t flags = 0;
  uint8_t subop = 0;
};

struct LoopOp {
  OpHeader hdr{OPC_LOOP};
  uint16_t target = 0;
  uint16_t count = 0;
  std::array<int32_t, kNumArgs> step{};
};

struct DmaOp {
  OpHeader hdr{OPC_DMA};
  uint8_t mflags = 0;
  uint8_t entry = 0;
  uint8_t arg = 0;
  uint64_t mem_offset = 0;
  uint32_t mem_pitch = 0;
  uint32_t row_bytes = 0;
  uint16_t rows = 0;
  uint16_t spad_pitch = 0;
  uint32_t spad_line = 0;
};

struct GemmOp {
  OpHeader hdr{OPC_GEMM};
  uint16_t m = 0;
  uint16_t n = 0;
  uint16_t k = 0;
  int16_t m0 = 0;
  uint8_t out_fmt = 0;
  uint8_t out_shift = 0;
  Ref a, b, c;
};

struct VecOp {
  OpHeader hdr{OPC_VEC};
  uint16_t rows = 0;
  uint16_t cols = 0;
  std::array<Ref, 6> r{};
  int32_t c0 = 0;
  int32_t c1 = 0;
};

struct OptOp {
  OpHeader hdr{OPC_OPT};
  uint32_t count = 0;
  std::array<Ref, 6> r{};
};

OpLine encode(const OpHeader& hdr);  // END, COMMIT
OpLine encode(const LoopOp& op);
OpLine encode(const DmaOp& op);
OpLine encode(const GemmOp& op);
OpLine encode(const VecOp& op);
OpLine encode(const OptOp& op);

OpHeader decode_header(const uint8_t* line);
LoopOp decode_loop(const uint8_t* line);
DmaOp decode_dma(const uint8_t* line);
GemmOp decode_gemm(const uint8_t* line);
VecOp decode_vec(const uint8_t* line);
OptOp decode_opt(const uint8_t* line);

// DESCRIPTORS
struct Descriptor {
  uint32_t prog_line = 0;
  uint16_t preload_ops = 0;
  uint16_t flags = 0;  // [0] raise the completion interrupt
  uint64_t preload_addr = 0;
  std::array<uint32_t, kNumArgs> args{};
  uint64_t user = 0;
  uint32_t status = 0;
  uint32_t reserved = 0;
};

std::array<uint8_t, 64> encode(const Descriptor& d);
Descriptor decode_descriptor(const uint8_t* bytes);

struct StatusWord {
  uint8_t outcome = OUT_NONE;
  bool step_invalid = false;
  bool wr_err = false;
  bool rd_err = false;
  bool loss_sat = false;
  uint8_t err = ERR_NONE;
  uint16_t op_index = kNoOpIndex;
  uint32_t pack() const;
  static StatusWord unpack(uint32_t word);
};

// OP-LEVEL STATE
enum class OpStatus : uint8_t { kDone, kError };

struct OpResult {
  OpStatus status = OpStatus::kDone;
  uint8_t err = ERR_NONE;
  bool sat = false;
  uint32_t units = 0;  // work units of the whole op
  uint32_t next = 0;   // first work unit not run
  std::array<int8_t, kNumTables> bank{{-1, -1, -1, -1}};  // latched table banks
  bool ok() const { return status == OpStatus::kDone; }
};

// Work units are GEMM output tiles, vector rows, optimizer line groups and,
// coarser than the block, DMA rows. A resumed op passes first_unit and the
// banks its first part latched.
struct OpOptions {
  uint32_t first_unit = 0;
  uint32_t max_units = 0xFFFFFFFF;
  std::array<int8_t, kNumTables> bank{{-1, -1, -1, -1}};
};

struct StepState {
  uint64_t loss = 0;
  uint64_t norm = 0;
  bool step_invalid = false;
  bool loss_sat = false;
  bool norm_sat = false;
  std::array<bool, 2> wr_err{};  // per class
  std::array<bool, 2> rd_err{};
  uint32_t flags_word() const;
};

struct Config {
  uint32_t lr = 0;  // Q16.16
  uint32_t mu = 0;
  uint32_t gscale = 0;
  uint32_t twin_base = 0;
  uint32_t twin_limit = 0;
};

struct TtEntry {
  uint8_t kind = TT_KIND_INVALID;
  std::array<uint64_t, 2> base{};
  uint32_t size = 0;
  bool committed = false;
  bool dirty = false;
};

// MEMORY
class Memory {
 public:
  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  void read(uint64_t addr, void* dst, size_t len) const;
  void write(uint64_t addr, const void* src, size_t len);
  std::vector<uint8_t> read(uint64_t addr, size_t len) const;
  uint32_t read32(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  void clear() { pages_.clear(); }

 private:
  static constexpr uint64_t kPage = 4096;
  std::unordered_map<uint64_t, std::array<uint8_t, kPage>> pages_;
};

enum class Dir : uint8_t { kRead, kWrite };

// One table load that passed its field checks, in the order run.
struct TableEvent {
  uint8_t cls = 0;
  uint8_t table = 0;
  bool ok = false;  // valid and active, else the shadow bank is left invalid
};

struct Ring {
  uint64_t base = 0;
  uint8_t size_log2 = 0;
  uint32_t head = 0;
  uint32_t tail = 0;
  uint32_t index_mask() const { return (1u << size_log2) - 1; }
  uint32_t ptr_mask() const { return (2u << size_log2) - 1; }
  uint32_t count() const { return (tail - head) & ptr_mask(); }
  uint64_t slot_addr(uint32_t ptr) const { return base + uint64_t(ptr & index_mask()) * 64; }
  uint64_t bytes() const { return uint64_t(64) << size_log2; }
};

struct Job {
  bool active = false;
  uint8_t start_err = ERR_NONE;  // fetch or preload failure, ends the job at run
  uint64_t desc_addr = 0;
  Descriptor desc;
  std::array<uint32_t, kNumArgs> args{};
  std::array<bool, 2> loop_busy{};
  std::array<uint32_t, 2> loop_value{};
  uint32_t ctx_index = kNoOpIndex;  // next op to issue, or the op that ended the job
  uint32_t win_base = 0;
  uint32_t win_limit = 0;
};

struct JobRecord {
  Class cls = CLS_TRAIN;
  uint64_t desc_addr = 0;
  uint32_t status = 0;
  uint32_t ops = 0;  // ops executed
};

enum class AbortTiming : uint8_t { kBeforeFlip, kAfterFlip };

struct RegResp {
  uint32_t data = 0;
  bool slverr = false;
};

// PROGRAM HAZARDS
// Unit that runs an op line, by opcode and for a DMA op by subop (1 store,
// any other value load). END, LOOP, COMMIT and unknown opcodes give kNumUnits.
unsigned op_unit(const uint8_t* line);
const char* unit_name(unsigned unit);

struct Span {
  uint64_t lo = 0;
  uint64_t hi = 0;  // first line or byte past the span
};

// Scratchpad lines and memory bytes that one op reads and writes.
struct Footprint {
  std::vector<Span> spad_read;
  std::vector<Span> spad_write;
  std::vector<Span> mem_read;
  std::vector<Span> mem_write;
};

// Two ops of one job that no unit or wait bit orders, on a common line or
// byte that at least one of them writes. Index 0 is the earlier op.
struct Hazard {
  uint8_t cls = CLS_TRAIN;
  std::array<uint32_t, 2> op{};    // program index
  std::array<uint64_t, 2> seq{};   // position in the job's run, loops unrolled
  std::array<uint8_t, 2> unit{};
  std::array<bool, 2> writes{};
  bool memory = false;  // a memory byte, else a scratchpad line
  uint64_t where = 0;
  std::string message() const;
};

struct ProgramHazard : std::runtime_error {
  explicit ProgramHazard(const Hazard& found) : std::runtime_error(found.message()), hazard(found) {}
  Hazard hazard;
};

// Takes the unit ops of one job in run order. An op is ordered after an
// earlier one on its own unit, or after every op of unit u once some op from
// the earlier one up to itself carries wait bit u, or after a COMMIT or END.
// Each unit keeps the lines and bytes of its ops not yet ordered that way.
class HazardCheck {
 public:
  // False on a conflict with an earlier op, the first one found in *found.
  bool add(uint32_t op_index, uint64_t seq, unsigned unit, uint8_t wait_mask, const Footprint& footprint,
           Hazard* found);
  void barrier();  // COMMIT and END
  size_t segments() const;

 private:
  struct Owner {
    uint32_t op;
    uint64_t seq;
  };
  struct Segment {
    uint64_t hi;
    Owner owner;
  };
  using SpanMap = std::map<uint64_t, Segment>;  // disjoint, keyed by lo
  enum Access { kSpadRead, kSpadWrite, kMemRead, kMemWrite, kAccesses };

  static bool overlap(const SpanMap& map, const Span& span, uint64_t* where, Owner* owner);
  static void insert(SpanMap& map, const Span& span, const Owner& owner);

  std::array<std::array<SpanMap, kAccesses>, kNumUnits> open_;
};

// MODEL
class Model {
 public:
  explicit Model(const Build& build = kLargeBuild);

  const Build build;

  // Scratchpad, tables and step state, used directly at op level.
  std::vector<uint8_t> spad;
  std::array<ClassTables, 2> tables;
  StepState step;
  Config shadow;  // CFG_*
  Config active;  // ACT_*, read by the optimizer
  std::array<uint64_t, STAT_COUNT> stats{};
  bool stats_frozen = false;  // STATS_FREEZE[0]
  uint64_t infer_latency_max = 0;  // timing, set by a test that measures it
  // TRAIN_CTX or INFER_CTX and the loop register of one class.
  uint32_t ctx_word(Class cls) const;
  uint32_t loop_word(Class cls) const;

  // Executes one unit op line (DMA, GEMM, VEC, OPT) with its arguments
  // applied, so a DMA op ignores mflags[1]. DMA ops use the memory and tensor
  // table below. Any other opcode answers ERR_BAD_OP.
  OpResult exec_op(const uint8_t* line, Class cls, uint32_t win_base, uint32_t win_limit,
                   const OpOptions& options = {});
  OpResult exec_op(const OpLine& line, Class cls, uint32_t win_base, uint32_t win_limit,
                   const OpOptions& options = {}) {
    return exec_op(line.data(), cls, win_base, win_limit, options);
  }
  uint32_t op_units(const uint8_t* line) const;
  // Lines and bytes of a unit op line with its arguments applied, memory
  // addresses resolved as the op would resolve them now.
  Footprint op_footprint(const uint8_t* line, Class cls) const;

  // Memory and error injection. The next read or write burst of the given
  // direction whose beats touch [addr, addr + len) answers with an error and
  // the mark is consumed. Bursts never cross 4 KB or 16 beats or a row end.
  Memory mem;
  void inject_error(uint64_t addr, uint64_t len, Dir dir);
  // A write burst answered with an error after its store has answered: the
  // bytes in [addr, addr + len) are not written, the class write flag is
  // set, and the store goes on.
  void drop_writes(uint64_t addr, uint64_t len) { drop_lo_ = addr & kAxiAddrMask, drop_hi_ = drop_lo_ + len; }
  void clear_injected_errors() {
    injected_.clear();
    drop_lo_ = drop_hi_ = 0;
  }
  // Optional trace of every memory byte a burst writes, as address and value.
  std::vector<std::pair<uint64_t, uint8_t>>* write_trace = nullptr;
  std::vector<TableEvent> table_log;

  // Tensor version table.
  std::array<TtEntry, kTensorEntries> tt;
  uint64_t pin = 0;  // committed bits taken at inference start
  uint8_t tt_program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1,
                     uint32_t size);

  // Registers.
  RegResp reg_read(uint32_t offset);
  RegResp reg_write(uint32_t offset, uint32_t data, uint8_t strb = 0xF);
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t err_info() const { return err_info_; }

  // Jobs.
  std::array<Ring, 2> ring;
  std::array<Job, 2> job;
  bool abort_pending() const { return abort_pending_; }
  bool start_job(Class cls);
  bool run_job(Class cls, JobRecord* record = nullptr);
  // Active jobs end first, inference ahead of training, then every queued job
  // is started and run to its end in doorbell order.
  void run_all();
  // kBeforeFlip sets the abort pending flag when a training job is active and
  // the job ends aborted after ops_before more ops. kAfterFlip has no effect.
  void request_abort(AbortTiming timing, uint32_t ops_before = 0);
  std::vector<JobRecord> completed;
  uint64_t op_limit = 100000000;  // ops per job before the model throws
  // run_job throws ProgramHazard at the first program hazard of a job. The
  // model's own self-test sets this log to collect them and run on instead.
  std::vector<Hazard>* hazard_log = nullptr;

  void reset();

 private:
  struct Injected {
    uint64_t lo;
    uint64_t hi;
    Dir dir;
  };

  // op execution
  OpResult exec_dma(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl, const OpOptions& o);
  OpResult exec_gemm(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl, const OpOptions& o);
  OpResult exec_vec(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl, const OpOptions& o);
  OpResult exec_opt(const uint8_t* line, Class cls, uint32_t wb, uint32_t wl, const OpOptions& o);
  OpResult exec_table_load(const VecOp& op, Class cls, uint32_t wb, uint32_t wl);

  bool lines_in_window(uint64_t first, uint64_t rows, uint64_t pitch, uint64_t lines_per_row,
                       uint32_t wb, uint32_t wl) const;
  int64_t spad_raw(uint64_t byte, unsigned fmt) const;
  void spad_put(uint64_t byte, unsigned fmt, int64_t value);
  bool burst_error(uint64_t addr, uint64_t len, Dir dir);
  bool mem_read_bursts(uint64_t addr, uint64_t len, uint8_t* dst);
  bool mem_write_bursts(uint64_t addr, uint64_t len, const uint8_t* src);

  // jobs
  void finish_job(Class cls, uint8_t outcome, uint8_t err, uint32_t op_index, uint32_t ops,
                  JobRecord* record);
  void discard_dirty();
  void record_error(Class cls, uint8_t err, uint32_t op_index);
  void count(Stat index, uint64_t amount = 1) {
    if (!stats_frozen) stats[index] += amount;
  }
  void ring_write(Class cls, uint32_t field, uint32_t value, uint32_t mask);
  bool job_active_any() const { return job[0].active || job[1].active; }

  std::vector<Injected> injected_;
  uint64_t drop_lo_ = 0, drop_hi_ = 0;
  bool dropped_ = false;  // a burst met the dropped range
  std::deque<Class> doorbell_order_;

  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t err_info_ = 0;
  bool abort_pending_ = false;
  uint32_t abort_after_ops_ = 0;
  uint32_t inf_win_base_ = 0;
  uint32_t inf_win_limit_ = 0;
  uint32_t tt_index_ = 0;
  uint64_t tt_base_[2] = {0, 0};
  uint32_t tt_size_ = 0;
  uint8_t tt_status_ = TT_OK;
  std::array<uint32_t, STAT_COUNT> stat_hi_latch_{};
};

}  // namespace snr

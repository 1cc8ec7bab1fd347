#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "tests.h"

namespace tb {

// MEMORY MAP OF THE RANDOM TESTS
// Each class owns half of the input and output entries, cut into slices,
// and a job uses the slice of its index modulo kRandSlices.
constexpr uint64_t kRandTrainRing = 0x0000'1000;
constexpr uint64_t kRandInferRing = 0x0000'2000;
constexpr uint64_t kRandImages = 0x0001'0000;  // program images, 4 KiB per class and slice
constexpr uint64_t kRandTables = 0x0003'0000;  // table images and their variants
constexpr uint64_t kRandInput = 0x0010'0000;  // entry 0, scratch
constexpr uint64_t kRandOutput = 0x0020'0000;  // entry 1, scratch
constexpr uint32_t kRandScratchSize = 0x0010'0000;
constexpr uint64_t kRandVersioned = 0x0040'0000;  // entries 2 to 4, two regions each
constexpr uint32_t kRandVersionedSize = 0x0001'0000;
constexpr unsigned kRandSlices = 8;
constexpr uint64_t kRandSliceBytes = kRandScratchSize / 2 / kRandSlices;
constexpr unsigned kRandEntryIn = 0;
constexpr unsigned kRandEntryOut = 1;
constexpr unsigned kRandEntryMaster = 2;
constexpr unsigned kRandEntryMomentum = 3;
constexpr unsigned kRandEntryWork = 4;
constexpr unsigned kRandProgLines = 72;

uint64_t rand_versioned_base(unsigned entry, unsigned version);
uint64_t rand_image_addr(unsigned cls, unsigned slice);

// Table images: the four standard ones, then an exp and a GELU variant whose
// values are offset, so a result shows which bank an op latched.
struct RandTableSet {
  std::array<uint64_t, 6> addr{};
  std::array<unsigned, 6> lines{};
  std::array<unsigned, 6> id{};
  unsigned total_lines = 0;
};
RandTableSet rand_table_images(Harness& h);

// OP KINDS, FOR COVER POINTS
enum RandKind : unsigned {
  kKindLoadEntry,
  kKindLoadAbs,
  kKindLoadArg,
  kKindLoadVersioned,
  kKindReadBack,
  kKindStore,
  kKindStoreVersioned,
  kKindGemmAb,
  kKindGemmAtb,
  kKindGemmAbt,
  kKindVecFirst,  // one kind per vector function after this
  kKindOptAcc = kKindVecFirst + 12,
  kKindOptUpdate,
  kKindLoop,
  kKindCommit,
  kKindEnd,
  kKindCount
};
const char* rand_kind_name(unsigned kind);

enum RandUnit : unsigned { kUnitLoad = 0, kUnitGemm = 1, kUnitVec = 2, kUnitOpt = 3, kUnitStore = 4, kUnitNone = 5 };

struct LineSpan {
  uint32_t lo, hi;  // scratchpad lines [lo, hi)
};

// Memory spans are keyed so that a committed region and a shadow never
// meet, because one job reads the first and writes the second.
struct MemSpan {
  uint64_t lo, hi;
};

struct Footprint {
  std::vector<LineSpan> reads, writes;
  std::vector<MemSpan> mem_reads, mem_writes;
};

struct RandJobConfig {
  unsigned cls = SNR_CLASS_TRAIN;
  unsigned index = 0;  // job number of its class, picks the slice
  uint32_t win_base = 0, win_limit = 0;
  bool commit = true;  // training ends with COMMIT, else END
  unsigned body_ops = 16;  // generated ops before the final stores
  unsigned scale = 1;  // multiplies the GEMM and vector sizes
  const RandTableSet* tables = nullptr;
  unsigned in_place_pct = 0;  // vector ops that write r3 over r0 where the layout allows
  bool pin_probe = false;  // inference: load and store every versioned entry first
  bool dirty = false;  // training: write a shadow first, so a commit flips an entry
};

// One generated job: its program, input images and the spans it may write.
struct RandJob {
  unsigned cls = 0;
  unsigned index = 0;
  Program program;
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> inputs;
  std::array<uint32_t, 8> args{};
  uint32_t prog_line = 0;
  uint64_t image_addr = 0;
  uint64_t out_lo = 0, out_hi = 0;  // output slice, absolute
  uint64_t in_lo = 0, in_hi = 0;  // input slice, absolute
  std::vector<unsigned> kinds;  // per op line
  std::vector<unsigned> store_ops;
  std::vector<std::pair<unsigned, uint64_t>> input_loads;  // op and first input address it reads
  std::vector<std::pair<unsigned, uint64_t>> output_stores;  // op and first output address it writes
  unsigned last_op = 0;
  unsigned concurrent_pairs = 0;  // ops with an unordered earlier op of another unit
  unsigned in_place_ops = 0;  // vector ops that write r3 over r0
  // The store just ahead of the final END or COMMIT and its last beat, or none.
  unsigned tail_store_op = UINT32_MAX;
  uint64_t tail_lo = 0, tail_hi = 0;
};

class RandProgramGen {
 public:
  RandProgramGen(std::mt19937_64& rng, const BuildParams& build);
  RandJob generate(const RandJobConfig& config);

 private:
  struct Tensor {
    snr_ref_t ref;
    unsigned rows, cols;
    uint32_t flat_bytes;  // defined bytes from the first line on
    bool live;  // cleared when a later write lands on it
    bool lines_defined;  // every line of every row written
    bool stored;  // whole tensor already stored
    bool produced;  // written by a compute op
  };
  struct TraceOp {
    unsigned op;  // op line
    unsigned unit;
    Footprint fp;
  };

  // random helpers
  unsigned pick(unsigned lo, unsigned hi);  // [lo, hi]
  bool chance(unsigned pct);
  unsigned dim(unsigned limit);
  int64_t value(unsigned fmt, unsigned flavor);
  uint8_t frac_for(unsigned fmt);

  // scratchpad allocation
  uint32_t alloc(uint32_t lines, const std::vector<LineSpan>& avoid);
  void retire(const LineSpan& span);
  void compact();
  static LineSpan span_of(const snr_ref_t& r, unsigned rows, unsigned lines_per_row);
  static LineSpan span_of(const Tensor& t);

  // op builders, each returns the tensor it wrote or -1
  int load_new(unsigned rows, unsigned cols, unsigned fmt, const std::vector<LineSpan>& avoid);
  int load_versioned(unsigned flat_count = 0, unsigned entry = 0, const std::vector<LineSpan>& avoid = {});
  void store(unsigned index, bool whole);
  void store_versioned(unsigned index, unsigned entry);
  int read_back();
  void gemm();
  void vec();
  void opt();
  void table_load(unsigned image);
  void loop();
  int find(unsigned rows, unsigned cols, int fmt, bool gemm_operand, uint32_t flat_bytes, const std::vector<int>& exclude);
  int operand(unsigned rows, unsigned cols, bool gemm_operand, const std::vector<int>& exclude);
  int add_tensor(const snr_ref_t& r, unsigned rows, unsigned cols, uint32_t flat_bytes, bool lines_defined, bool produced);
  unsigned emit(const Line& line, unsigned unit, unsigned kind, Footprint fp);
  unsigned emit_dma(const DmaArgs& args, unsigned kind, Footprint fp);
  uint64_t input_bytes(const std::vector<uint8_t>& bytes, uint64_t align);
  void finish_masks();

  std::mt19937_64& rng_;
  std::mt19937_64 aux_;  // draws that leave the main stream of a seed as it was
  const BuildParams build_;
  RandJobConfig config_;
  RandJob job_;
  std::vector<Tensor> pool_;
  std::vector<TraceOp> trace_;
  uint32_t data_lo_ = 0, bump_ = 0;
  uint64_t in_next_ = 0, out_next_ = 0;  // offsets inside the slices
  std::array<uint32_t, 6> image_line_{};
  struct StoredShape {
    uint64_t offset;
    uint32_t pitch, row_bytes;
    uint16_t rows;
    unsigned fmt, cols;
  };
  std::vector<StoredShape> stored_shapes_;
  bool in_loop_ = false;
  bool looped_ = false;
  std::pair<unsigned, uint64_t> last_store_{UINT32_MAX, 0};  // op and end address of the latest store
};

}  // namespace tb

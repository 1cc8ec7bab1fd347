#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <unordered_map>
#include <utility>
#include <vector>

namespace dmatb {

constexpr unsigned kLineBytes = 64;
constexpr unsigned kBeatBytes = 16;
constexpr unsigned kSpadLines = 65536;
constexpr unsigned kEntries = 64;
constexpr uint64_t kAddrSpace = uint64_t{1} << 40;
constexpr uint64_t kPage = 4096;

enum Err : uint8_t {
  ERR_NONE = 0x00,
  ERR_BAD_OP = 0x01,
  ERR_WINDOW = 0x02,
  ERR_ENTRY = 0x03,
  ERR_BOUNDS = 0x04,
  ERR_VER_WRITE = 0x05,
  ERR_ABS_READ = 0x06,
  ERR_RD_RESP = 0x07,
  ERR_WR_RESP = 0x08
};

enum RspStatus : uint8_t { RSP_DONE = 0, RSP_STOPPED = 1, RSP_ERROR = 2 };
enum Kind : uint8_t { KIND_INVALID = 0, KIND_SCRATCH = 1, KIND_VERSIONED = 2 };
enum ProgStatus : uint8_t { PROG_OK = 0, PROG_OVERLAP = 1, PROG_BUSY = 2, PROG_BAD = 3 };
enum CtlKind : uint8_t { CTL_DESC = 0, CTL_STATUS = 1, CTL_PRELOAD = 2 };
enum Cls : uint8_t { TRAIN = 0, INFER = 1 };

struct DmaOp {
  uint8_t subop = 0;   // 0 load, 1 store
  uint8_t mflags = 1;  // [0] through an entry
  uint8_t entry = 0;
  uint64_t offset = 0;
  uint32_t mem_pitch = 0;
  uint32_t row_bytes = 0;
  uint16_t rows = 0;
  uint16_t spad_pitch = 0;
  uint32_t spad_line = 0;
  uint8_t cls = TRAIN;
  uint32_t start = 0;  // {row, byte offset in the row}
  uint16_t win_base = 0;
  uint16_t win_limit = 0xFFFF;

  bool store() const { return subop == 1; }
  bool absolute() const { return (mflags & 1) == 0; }
  uint32_t lines_per_row() const { return (row_bytes + kLineBytes - 1) / kLineBytes; }
};

struct Burst {
  uint64_t addr;
  unsigned beats;
  bool operator==(const Burst& other) const { return addr == other.addr && beats == other.beats; }
};

class SparseMem {
 public:
  uint8_t get(uint64_t addr) const {
    auto it = pages_.find(addr / kPage);
    return it == pages_.end() ? 0 : it->second[addr % kPage];
  }
  void set(uint64_t addr, uint8_t value) { pages_[addr / kPage][addr % kPage] = value; }
  std::vector<uint64_t> pages() const;

 private:
  std::unordered_map<uint64_t, std::array<uint8_t, kPage>> pages_;
};

struct RefEntry {
  uint8_t kind = KIND_INVALID;
  std::array<uint64_t, 2> base{};
  uint32_t size = 0;
  bool committed = false;
  bool dirty = false;
  bool pin = false;
};

struct Resolution {
  uint8_t err = ERR_NONE;
  uint64_t addr = 0;  // address of the footprint start
};

// Reference of the DMA op and tensor table rules, written from the
// specification. Data moves happen whole, at the moment they are applied.
class RefDma {
 public:
  SparseMem mem;
  std::vector<uint8_t> spad = std::vector<uint8_t>(size_t{kSpadLines} * kLineBytes, 0);
  std::array<RefEntry, kEntries> tt{};
  std::array<uint64_t, 2> ring_base{};
  std::array<uint64_t, 2> ring_bytes{};

  uint8_t program(unsigned index, unsigned kind, uint64_t base0, uint64_t base1, uint32_t size);
  void commit();
  void discard();
  void pin();
  void reset_table();
  uint64_t committed_bits() const;
  uint64_t dirty_bits() const;

  // Field, window and table checks of one issue of an op. A successful
  // training write to a versioned entry sets its dirty bit.
  Resolution check(const DmaOp& op);
  // Moves the op's bytes from work unit `from` to its end.
  void move(const DmaOp& op, uint64_t addr, uint32_t from);
  // Bursts of an unstopped op, in issue order.
  static std::vector<Burst> bursts(const DmaOp& op, uint64_t addr);
  // Memory bytes and scratchpad lines that an op covers.
  static std::vector<std::pair<uint64_t, uint64_t>> mem_ranges(const DmaOp& op, uint64_t addr);
  static std::vector<uint32_t> spad_lines(const DmaOp& op);

 private:
  bool overlaps_versioned(uint64_t lo, uint64_t hi) const;
};

}  // namespace dmatb

#include "program.h"

#include <cmath>
#include <cstdio>
#include <cstring>
#include <stdexcept>

namespace tb {

// OP LINES

unsigned Program::append(const void* op) {
  Line line{};
  std::memcpy(line.data(), op, SNR_OP_BYTES);
  lines_.push_back(line);
  return static_cast<unsigned>(lines_.size() - 1);
}

unsigned Program::raw(const Line& line) { return append(line.data()); }

unsigned Program::end() {
  snr_op_plain_t op{};
  op.hdr.opcode = SNR_OPC_END;
  return append(&op);
}

unsigned Program::commit() {
  snr_op_plain_t op{};
  op.hdr.opcode = SNR_OPC_COMMIT;
  return append(&op);
}

unsigned Program::loop(unsigned counter, uint16_t target, uint16_t count, const std::array<int32_t, 8>& step) {
  snr_op_loop_t op{};
  op.hdr.opcode = SNR_OPC_LOOP;
  op.hdr.subop = static_cast<uint8_t>(counter & SNR_LOOP_COUNTER_MASK);
  op.target = target;
  op.count = count;
  for (unsigned i = 0; i < 8; ++i) op.step[i] = step[i];
  return append(&op);
}

unsigned Program::dma(uint8_t wait, const DmaArgs& args, uint8_t flags) {
  snr_op_dma_t op{};
  op.hdr.opcode = SNR_OPC_DMA;
  op.hdr.wait_mask = wait;
  op.hdr.flags = flags;
  op.hdr.subop = args.store ? SNR_DMA_STORE : SNR_DMA_LOAD;
  op.mflags = static_cast<uint8_t>((args.through_entry ? SNR_DMA_MF_ENTRY : 0) | (args.add_arg ? SNR_DMA_MF_ARG : 0));
  op.entry = args.entry;
  op.arg = args.arg;
  op.mem_offset = args.mem_offset;
  op.mem_pitch = args.mem_pitch;
  op.row_bytes = args.row_bytes;
  op.rows = args.rows;
  op.spad_pitch = args.spad_pitch;
  op.spad_line = args.spad_line;
  return append(&op);
}

unsigned Program::gemm(uint8_t wait, const GemmArgs& args, uint8_t flags) {
  snr_op_gemm_t op{};
  op.hdr.opcode = SNR_OPC_GEMM;
  op.hdr.wait_mask = wait;
  op.hdr.flags = flags;
  op.hdr.subop = args.mode;
  op.m = args.m;
  op.n = args.n;
  op.k = args.k;
  op.m0 = args.m0;
  op.out_fmt = args.out_fmt;
  op.out_shift = args.out_shift;
  op.a = args.a;
  op.b = args.b;
  op.c = args.c;
  return append(&op);
}

unsigned Program::vec(uint8_t wait, const VecArgs& args, uint8_t flags) {
  snr_op_vec_t op{};
  op.hdr.opcode = SNR_OPC_VEC;
  op.hdr.wait_mask = wait;
  op.hdr.flags = flags;
  op.hdr.subop = args.fn;
  op.rows = args.rows;
  op.cols = args.cols;
  for (unsigned i = 0; i < 6; ++i) op.r[i] = args.r[i];
  op.c0 = args.c0;
  op.c1 = args.c1;
  return append(&op);
}

unsigned Program::opt(uint8_t wait, const OptArgs& args, uint8_t flags) {
  snr_op_opt_t op{};
  op.hdr.opcode = SNR_OPC_OPT;
  op.hdr.wait_mask = wait;
  op.hdr.flags = flags;
  op.hdr.subop = args.fn;
  op.count = args.count;
  for (unsigned i = 0; i < 6; ++i) op.r[i] = args.r[i];
  return append(&op);
}

unsigned Program::table_load(uint8_t wait, uint32_t image_line, unsigned table_id) {
  VecArgs args;
  args.fn = SNR_VEC_TLOAD;
  args.rows = 1;
  args.cols = 1;
  args.r[0] = ref(image_line, 1, SNR_FMT_INT32);
  args.c0 = static_cast<int32_t>(table_id);
  return vec(wait, args);
}

unsigned Program::load(uint8_t wait, uint8_t entry, uint64_t offset, uint32_t mem_pitch, uint32_t row_bytes,
                       uint16_t rows, uint32_t spad_line, uint16_t spad_pitch) {
  DmaArgs args;
  args.entry = entry;
  args.mem_offset = offset;
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = rows;
  args.spad_line = spad_line;
  args.spad_pitch = spad_pitch;
  return dma(wait, args);
}

unsigned Program::store(uint8_t wait, uint8_t entry, uint64_t offset, uint32_t mem_pitch, uint32_t row_bytes,
                        uint16_t rows, uint32_t spad_line, uint16_t spad_pitch) {
  DmaArgs args;
  args.store = true;
  args.entry = entry;
  args.mem_offset = offset;
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = rows;
  args.spad_line = spad_line;
  args.spad_pitch = spad_pitch;
  return dma(wait, args);
}

unsigned Program::load_abs(uint8_t wait, uint64_t addr, uint32_t mem_pitch, uint32_t row_bytes, uint16_t rows,
                           uint32_t spad_line, uint16_t spad_pitch) {
  DmaArgs args;
  args.through_entry = false;
  args.mem_offset = addr;
  args.mem_pitch = mem_pitch;
  args.row_bytes = row_bytes;
  args.rows = rows;
  args.spad_line = spad_line;
  args.spad_pitch = spad_pitch;
  return dma(wait, args);
}

std::vector<uint8_t> Program::image() const {
  std::vector<uint8_t> bytes;
  bytes.reserve(lines_.size() * SNR_LINE_BYTES);
  for (const auto& line : lines_) bytes.insert(bytes.end(), line.begin(), line.end());
  return bytes;
}

// LISTING

namespace {

std::string ref_text(const snr_ref_t& r) {
  char text[64];
  std::snprintf(text, sizeof text, "{line %u pitch %u fmt %u frac %u}", r.line, r.pitch, r.fmt, r.frac);
  return text;
}

}  // namespace

std::string describe_op(const Line& line) {
  char text[512];
  const uint8_t opcode = line[0];
  switch (opcode) {
    case SNR_OPC_END:
      return "END";
    case SNR_OPC_COMMIT:
      return "COMMIT";
    case SNR_OPC_LOOP: {
      snr_op_loop_t op;
      std::memcpy(&op, line.data(), sizeof op);
      std::snprintf(text, sizeof text, "LOOP counter %u target %u count %u", op.hdr.subop & 1u, op.target, op.count);
      return text;
    }
    case SNR_OPC_DMA: {
      snr_op_dma_t op;
      std::memcpy(&op, line.data(), sizeof op);
      std::snprintf(text, sizeof text,
                    "DMA %s wait 0x%x mflags %u entry %u arg %u offset 0x%llx pitch %u row_bytes %u rows %u "
                    "spad %u/%u",
                    op.hdr.subop ? "store" : "load", op.hdr.wait_mask, op.mflags, op.entry, op.arg,
                    static_cast<unsigned long long>(op.mem_offset), op.mem_pitch, op.row_bytes, op.rows,
                    op.spad_line, op.spad_pitch);
      return text;
    }
    case SNR_OPC_GEMM: {
      snr_op_gemm_t op;
      std::memcpy(&op, line.data(), sizeof op);
      std::snprintf(text, sizeof text, "GEMM mode %u wait 0x%x flags 0x%x m %u n %u k %u m0 %d fmt %u shift %u a %s b %s c %s",
                    op.hdr.subop, op.hdr.wait_mask, op.hdr.flags, op.m, op.n, op.k, op.m0, op.out_fmt,
                    op.out_shift, ref_text(op.a).c_str(), ref_text(op.b).c_str(), ref_text(op.c).c_str());
      return text;
    }
    case SNR_OPC_VEC: {
      snr_op_vec_t op;
      std::memcpy(&op, line.data(), sizeof op);
      std::string refs;
      for (const auto& r : op.r) refs += " " + ref_text(r);
      std::snprintf(text, sizeof text, "VEC fn %u wait 0x%x flags 0x%x rows %u cols %u c0 %d c1 %d r%s",
                    op.hdr.subop, op.hdr.wait_mask, op.hdr.flags, op.rows, op.cols, op.c0, op.c1, refs.c_str());
      return text;
    }
    case SNR_OPC_OPT: {
      snr_op_opt_t op;
      std::memcpy(&op, line.data(), sizeof op);
      std::string refs;
      for (const auto& r : op.r) refs += " " + ref_text(r);
      std::snprintf(text, sizeof text, "OPT fn %u wait 0x%x flags 0x%x count %u r%s", op.hdr.subop,
                    op.hdr.wait_mask, op.hdr.flags, op.count, refs.c_str());
      return text;
    }
    default:
      std::snprintf(text, sizeof text, "opcode 0x%02x", opcode);
      return text;
  }
}

std::string Program::listing() const {
  std::string text;
  for (unsigned i = 0; i < lines_.size(); ++i) text += "  op " + std::to_string(i) + ": " + describe_op(lines_[i]) + "\n";
  return text;
}

// DESCRIPTOR

snr_desc_t descriptor(uint32_t prog_line, uint16_t preload_ops, uint64_t preload_addr, bool irq,
                      const std::array<uint32_t, 8>& args) {
  snr_desc_t desc{};
  desc.prog_line = prog_line;
  desc.preload_ops = preload_ops;
  desc.flags = irq ? SNR_DESC_FLAG_IRQ : 0;
  desc.preload_addr = preload_addr;
  for (unsigned i = 0; i < 8; ++i) desc.args[i] = args[i];
  desc.user = 0x5553455200000000ull | prog_line;
  return desc;
}

// FUNCTION TABLES

TableSpec table_spec(unsigned id) {
  switch (id) {
    case SNR_TABLE_EXP:
      return {id, -16.0, 0.0, 14, 64, SNR_TPOL_ZERO, SNR_TPOL_CLAMP};
    case SNR_TABLE_RECIP:
      return {id, 1.0, 2.0, 10, 64, SNR_TPOL_CLAMP, SNR_TPOL_CLAMP};
    case SNR_TABLE_RSQRT:
      // Segments are powers of two, so 64 entries of 1/16 cover [1, 5); the
      // normalized input stays below 4 and the top 16 entries go unused.
      return {id, 1.0, 5.0, 12, 64, SNR_TPOL_CLAMP, SNR_TPOL_CLAMP};
    case SNR_TABLE_GELU:
      return {id, -4.0, 4.0, 13, 64, SNR_TPOL_ZERO, SNR_TPOL_IDENT};
    default:
      throw std::runtime_error("unknown table id " + std::to_string(id));
  }
}

double table_function(unsigned id, double x) {
  switch (id) {
    case SNR_TABLE_EXP:
      return std::exp(x);
    case SNR_TABLE_RECIP:
      return 1.0 / x;
    case SNR_TABLE_RSQRT:
      return 1.0 / std::sqrt(x);
    default:
      return 0.5 * x * (1.0 + std::erf(x / std::sqrt(2.0)));
  }
}

double table_derivative(unsigned, double x) {
  const double pdf = std::exp(-0.5 * x * x) / std::sqrt(2.0 * M_PI);
  return 0.5 * (1.0 + std::erf(x / std::sqrt(2.0))) + x * pdf;
}

unsigned table_lines(unsigned id) {
  const TableSpec spec = table_spec(id);
  const unsigned per_line = id == SNR_TABLE_GELU ? 4 : 8;
  return 1 + (spec.entries + per_line - 1) / per_line;
}

std::vector<uint8_t> table_image(unsigned id) { return table_image(table_spec(id)); }

std::vector<uint8_t> table_image(const TableSpec& spec) {
  const bool gelu = spec.id == SNR_TABLE_GELU;
  const unsigned per_line = gelu ? 4 : 8;
  const unsigned lines = 1 + (spec.entries + per_line - 1) / per_line;
  std::vector<uint8_t> image(lines * SNR_LINE_BYTES, 0);

  snr_table_hdr_t hdr{};
  hdr.magic = SNR_TABLE_MAGIC;
  hdr.id = static_cast<uint8_t>(spec.id);
  hdr.entries = static_cast<uint8_t>(spec.entries);
  hdr.shift = static_cast<uint8_t>(spec.shift);
  hdr.below = static_cast<uint8_t>(spec.below);
  hdr.above = static_cast<uint8_t>(spec.above);
  hdr.x0 = static_cast<int32_t>(std::llround(spec.lo * 65536.0));
  std::memcpy(image.data(), &hdr, sizeof hdr);

  // Each knot is rounded once and a slope is the step to the next knot, so
  // the interpolation is continuous across segments.
  const double width = std::ldexp(1.0, static_cast<int>(spec.shift)) / 65536.0;
  auto knot = [&](unsigned i, bool deriv) {
    const double x = spec.lo + width * i;
    return std::llround(65536.0 * (deriv ? table_derivative(spec.id, x) : table_function(spec.id, x)));
  };
  for (unsigned i = 0; i < spec.entries; ++i) {
    uint8_t* slot = image.data() + SNR_LINE_BYTES + i * (gelu ? 16 : 8);
    if (gelu) {
      snr_table_gelu_entry_t entry{};
      entry.value = static_cast<int32_t>(knot(i, false));
      entry.slope = static_cast<int32_t>(knot(i + 1, false) - knot(i, false));
      entry.deriv = static_cast<int32_t>(knot(i, true));
      entry.deriv_slope = static_cast<int32_t>(knot(i + 1, true) - knot(i, true));
      std::memcpy(slot, &entry, sizeof entry);
    } else {
      snr_table_entry_t entry{};
      entry.value = static_cast<int32_t>(knot(i, false));
      entry.slope = static_cast<int32_t>(knot(i + 1, false) - knot(i, false));
      std::memcpy(slot, &entry, sizeof entry);
    }
  }
  return image;
}

}  // namespace tb

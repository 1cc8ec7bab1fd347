#include "vec_job.h"

namespace tb {

VecJob::VecJob(Harness& h, const Layout& layout, unsigned job_class)
    : cls(job_class), h_(h), layout_(layout) {
  const bool train = cls == SNR_CLASS_TRAIN;
  next_line_ = train ? layout.train_data : layout.infer_data;
  limit_line_ = train ? layout.train_limit : layout.infer_limit;
  next_in_ = train ? 0x20000 : 0x50000;
  next_out_ = train ? 0x0 : 0x40000;
}

snr_ref_t VecJob::input(unsigned rows, unsigned cols, unsigned fmt, unsigned frac, int64_t lo, int64_t hi) {
  std::vector<int64_t> values(size_t{rows} * cols);
  for (auto& v : values) v = lo + static_cast<int64_t>(h_.rng() % static_cast<uint64_t>(hi - lo + 1));
  return input_data(rows, cols, fmt, frac, values);
}

snr_ref_t VecJob::input_data(unsigned rows, unsigned cols, unsigned fmt, unsigned frac, const std::vector<int64_t>& values) {
  const unsigned size = fmt_bytes(fmt);
  const unsigned row_bytes = cols * size;
  const unsigned pitch = (row_bytes + 15) & ~15u;
  std::vector<uint8_t> bytes = random_bytes(h_.rng, size_t{rows} * pitch);
  for (unsigned r = 0; r < rows; ++r) {
    for (unsigned c = 0; c < cols; ++c) {
      const uint64_t v = static_cast<uint64_t>(values[size_t{r} * cols + c]);
      for (unsigned b = 0; b < size; ++b) bytes[size_t{r} * pitch + c * size + b] = static_cast<uint8_t>(v >> (8 * b));
    }
  }
  const uint64_t offset = next_in_;
  next_in_ = (next_in_ + bytes.size() + 255) & ~uint64_t{255};
  h_.mem_load(kScratch0 + offset, bytes);

  const unsigned lines = row_lines(cols, fmt);
  const uint32_t line = next_line_;
  next_line_ += rows * lines;
  if (next_line_ > limit_line_) h_.fatal("vector job data past the window");
  program.load(0, kEntryIn, offset, pitch, row_bytes, static_cast<uint16_t>(rows), line, static_cast<uint16_t>(lines));
  return ref(line, static_cast<uint16_t>(lines), static_cast<uint8_t>(fmt), static_cast<uint8_t>(frac));
}

snr_ref_t VecJob::output(unsigned rows, unsigned cols, unsigned fmt, unsigned frac) {
  const unsigned lines = row_lines(cols, fmt);
  const uint32_t line = next_line_;
  next_line_ += rows * lines;
  if (next_line_ > limit_line_) h_.fatal("vector job data past the window");
  const snr_ref_t r = ref(line, static_cast<uint16_t>(lines), static_cast<uint8_t>(fmt), static_cast<uint8_t>(frac));
  pending_.push_back({r, rows, next_out_});
  const uint64_t bytes = uint64_t{rows} * lines * SNR_LINE_BYTES;
  outputs_.push_back({kScratch1 + next_out_, kScratch1 + next_out_ + bytes, "vector output"});
  next_out_ = (next_out_ + bytes + 255) & ~uint64_t{255};
  return r;
}

uint32_t VecJob::image(const std::vector<uint8_t>& bytes) {
  const uint64_t offset = next_in_;
  next_in_ = (next_in_ + bytes.size() + 255) & ~uint64_t{255};
  h_.mem_load(kScratch0 + offset, bytes);
  const uint32_t line = next_line_;
  const auto lines = static_cast<uint16_t>(bytes.size() / SNR_LINE_BYTES);
  next_line_ += lines;
  program.load(0, kEntryIn, offset, SNR_LINE_BYTES, SNR_LINE_BYTES, lines, line, 1);
  return line;
}

void VecJob::tables() {
  for (unsigned id = 0; id < SNR_NUM_TABLES; ++id) table_load(image(table_image(id)), id);
}

unsigned VecJob::table_load(uint32_t line, unsigned id, uint8_t wait) { return program.table_load(wait, line, id); }

void VecJob::flush() {
  for (const auto& out : pending_) {
    const uint32_t bytes = out.ref.pitch * SNR_LINE_BYTES;
    program.store(kWaitVec, kEntryOut, out.offset, bytes, bytes, static_cast<uint16_t>(out.rows), out.ref.line,
                  out.ref.pitch);
  }
  pending_.clear();
}

unsigned VecJob::op(VecArgs args, uint8_t flags, uint8_t wait) {
  const unsigned index = program.vec(wait, args, flags);
  flush();
  return index;
}

uint64_t VecJob::submit(bool irq) {
  flush();
  program.end();
  const bool train = cls == SNR_CLASS_TRAIN;
  const uint64_t image_addr = train ? kTrainImage : kInferImage;
  h_.mem_load(image_addr, program.image());
  h_.note_program(train ? "training program" : "inference program", program);
  return h_.submit(cls, descriptor(train ? layout_.train_prog : layout_.infer_prog,
                                   static_cast<uint16_t>(program.size()), image_addr, irq));
}

uint64_t VecJob::run(uint64_t max_cycles) {
  const uint64_t slot = submit();
  h_.wait_jobs(max_cycles);
  h_.model.run_all();
  return slot;
}

void VecJob::compare() {
  for (const auto& region : outputs_) h_.compare_region(region);
}

}  // namespace tb

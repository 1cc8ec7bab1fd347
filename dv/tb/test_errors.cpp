#include "tests.h"
#include "vec_job.h"
#include "workload.h"

namespace tb {

namespace {

// Status word, ERR_INFO and the error cause of a job that failed at op_index.
void expect_job_error(Harness& h, uint64_t slot, unsigned cls, unsigned code, unsigned op_index, const std::string& what) {
  h.expect_status(slot, SNR_OUTCOME_ERROR, code, op_index, what);
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), code | (cls ? SNR_ERR_INFO_CLASS_BIT : 0) | op_index << SNR_ERR_INFO_OP_SHIFT,
              what + ": ERR_INFO");
  h.expect(h.reg_read(SNR_REG_IRQ_STATUS) & SNR_IRQ_ERROR, what + ": error cause in IRQ_STATUS");
  h.reg_write(SNR_REG_IRQ_STATUS, SNR_IRQ_MASK);
}

// A job whose single failing op follows a shadow write, so the discard has something to drop.
Program dirty_then(const Layout& layout, unsigned cls) {
  Program p;
  const uint32_t line = cls == SNR_CLASS_TRAIN ? layout.train_data : layout.infer_data;
  p.load(0, kEntryIn, 0, 64, 64, 16, line, 1);
  if (cls == SNR_CLASS_TRAIN) p.store(kWaitDma, kEntryMaster, 0, 64, 64, 16, line, 1);
  return p;
}

void load_inputs(Harness& h) { h.mem_load(kScratch0, random_bytes(h.rng, 0x4000)); }

}  // namespace

SNR_TEST(err_window, kGroupSmall, 2000000) {
  const Layout layout = common_setup(h);
  load_inputs(h);

  // training GEMM writing into the inference window
  Program train = dirty_then(layout, SNR_CLASS_TRAIN);
  GemmArgs g;
  g.m = g.n = g.k = 4;
  g.a = g.b = ref(layout.train_data, 1, SNR_FMT_INT16);
  g.c = ref(layout.infer_base + 8, 1, SNR_FMT_INT16);
  const unsigned bad = train.gemm(kWaitDma, g);
  train.commit();
  const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage, 400000);
  expect_job_error(h, slot, SNR_CLASS_TRAIN, SNR_ERR_WINDOW, bad, "training op outside its window");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the failed step");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the failed step");

  // inference DMA load into the training window, and a vector op past the scratchpad end
  Program infer;
  const unsigned bad_load = infer.load(0, kEntryIn, 0, 64, 64, 4, layout.train_data, 1);
  infer.end();
  const uint64_t slot2 = run_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage, 400000);
  expect_job_error(h, slot2, SNR_CLASS_INFER, SNR_ERR_WINDOW, bad_load, "inference load into the training window");

  Program edge;
  edge.load(0, kEntryIn, 0, 64, 64, 2, layout.infer_limit - 2, 1);
  const unsigned past = edge.load(kWaitDma, kEntryIn, 0, 64, 64, 2, layout.infer_limit - 1, 1);
  edge.end();
  const uint64_t slot3 = run_program(h, SNR_CLASS_INFER, edge, layout.infer_prog, kInferImage, 400000);
  expect_job_error(h, slot3, SNR_CLASS_INFER, SNR_ERR_WINDOW, past, "load one line past the window limit");
  h.finish();
}

SNR_TEST(err_infer_during_training, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  options.long_gemm_k = 1024;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.unit_busy(SNR_UNIT_GEMM) > 2000; }, 2000000, "the long training GEMM");

  Program infer;
  const unsigned bad = infer.load(0, kEntryIn, 0, 64, 64, 4, layout.train_data, 1);
  infer.end();
  const uint64_t slot = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
  h.wait_jobs(6000000);
  h.model.run_all();
  h.expect_status(slot, SNR_OUTCOME_ERROR, SNR_ERR_WINDOW, bad, "inference error during training");
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training step after the inference error");
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), SNR_ERR_WINDOW | SNR_ERR_INFO_CLASS_BIT | bad << SNR_ERR_INFO_OP_SHIFT,
              "ERR_INFO holds the inference error");
  h.finish();
}

SNR_TEST(err_preload, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const uint64_t first = run_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage, 3000000);
  h.expect_status(first, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "first step");

  // An inference preload onto the resident training program must fail before writing.
  Program junk;
  for (unsigned i = 0; i < 8; ++i) junk.end();
  h.mem_load(kInferImage, junk.image());
  const uint64_t slot = h.submit(SNR_CLASS_INFER, descriptor(layout.train_prog, 8, kInferImage, true));
  h.wait_jobs(200000);
  h.model.run_all();
  h.expect_outcome(slot, SNR_OUTCOME_ERROR, SNR_ERR_PRELOAD, "preload into the training window");
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO) & (SNR_ERR_INFO_CODE_MASK | SNR_ERR_INFO_CLASS_BIT),
              SNR_ERR_PRELOAD | SNR_ERR_INFO_CLASS_BIT, "ERR_INFO of the preload");

  // The resident program runs a second step unchanged.
  const uint64_t second = h.submit(SNR_CLASS_TRAIN, descriptor(layout.train_prog, 0, 0, true));
  h.wait_jobs(3000000);
  h.model.run_all();
  h.expect_status(second, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "second step from the resident program");
  h.finish();
}

SNR_TEST(err_dma_checks, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  load_inputs(h);
  const uint32_t line = layout.infer_data;
  struct Case {
    const char* name;
    unsigned cls;
    DmaArgs dma;
    unsigned code;  // ERR_NONE when the op must pass
  };
  auto load = [&](uint8_t entry, uint64_t offset, uint32_t bytes) {
    DmaArgs d;
    d.entry = entry;
    d.mem_offset = offset;
    d.mem_pitch = (bytes + 15) & ~15u;
    d.row_bytes = bytes;
    d.spad_line = line;
    return d;
  };
  std::vector<Case> cases;
  {
    DmaArgs d = load(kEntryOut, 0, 64);
    d.store = true;
    d.through_entry = false;
    d.mem_offset = kScratch1;
    cases.push_back({"store without an entry", SNR_CLASS_INFER, d, SNR_ERR_BAD_OP});
  }
  {
    DmaArgs d = load(kEntryWork, 0, 64);
    d.store = true;
    cases.push_back({"inference store to a versioned entry", SNR_CLASS_INFER, d, SNR_ERR_VER_WRITE});
  }
  {
    DmaArgs d = load(0, versioned_base(kEntryWork, 1) + 0x40, 64);
    d.through_entry = false;
    cases.push_back({"absolute read inside a shadow region", SNR_CLASS_INFER, d, SNR_ERR_ABS_READ});
    d.mem_offset = versioned_base(kEntryMaster, 0) - 0x20;
    cases.push_back({"absolute read straddling a committed region", SNR_CLASS_INFER, d, SNR_ERR_ABS_READ});
    d.mem_offset = versioned_base(kEntryMaster, 0) - 0x40;
    cases.push_back({"absolute read ending at a versioned region", SNR_CLASS_INFER, d, SNR_ERR_NONE});
    d.mem_offset = versioned_base(kEntryMaster, 0) - 0x40;
    d.row_bytes = 0x41;
    d.mem_pitch = 0x50;
    cases.push_back({"absolute read one byte into a versioned region", SNR_CLASS_INFER, d, SNR_ERR_ABS_READ});
  }
  cases.push_back({"load past the entry size", SNR_CLASS_INFER, load(kEntryIn, kScratchSize - 0x30, 0x40), SNR_ERR_BOUNDS});
  cases.push_back({"load ending at the entry size", SNR_CLASS_INFER, load(kEntryIn, kScratchSize - 0x40, 0x40), SNR_ERR_NONE});
  {
    DmaArgs d = load(kEntryOut, kScratchSize - 0x100, 0x40);
    d.rows = 5;
    d.store = true;
    cases.push_back({"store whose last row passes the entry size", SNR_CLASS_INFER, d, SNR_ERR_BOUNDS});
  }
  cases.push_back({"offset not a multiple of 16", SNR_CLASS_INFER, load(kEntryIn, 0x08, 0x40), SNR_ERR_BAD_OP});
  cases.push_back({"load through an invalid entry", SNR_CLASS_INFER, load(9, 0, 0x40), SNR_ERR_ENTRY});
  {
    DmaArgs d = load(kEntryIn, 0x100, 0x40);
    d.add_arg = true;
    d.arg = 2;  // argument register 2 holds -0x200
    cases.push_back({"argument register that makes the offset negative", SNR_CLASS_INFER, d, SNR_ERR_BOUNDS});
  }

  std::array<uint32_t, 8> args{};
  args[2] = static_cast<uint32_t>(-0x200);
  for (const auto& c : cases) {
    Program p;
    const unsigned index = p.dma(0, c.dma);
    p.end();
    const uint64_t slot = run_program(h, c.cls, p, layout.infer_prog, kInferImage, 400000, args);
    if (c.code == SNR_ERR_NONE) {
      h.expect_status(slot, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, c.name);
    } else {
      expect_job_error(h, slot, c.cls, c.code, index, c.name);
    }
  }
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "committed bits after the DMA errors");
  h.finish();
}

SNR_TEST(err_read_response, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);

  // inference load hits a read error
  Program infer;
  const unsigned op = infer.load(0, kEntryIn, 0, 64, 64, 16, layout.infer_data, 1);
  infer.end();
  h.env.mem.add_error(kScratch0 + 0x200, kScratch0 + 0x210, true, false);
  h.model.inject_error(kScratch0 + 0x200, 16, snr::Dir::kRead);
  const uint64_t slot = run_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage, 400000);
  expect_job_error(h, slot, SNR_CLASS_INFER, SNR_ERR_RD_RESP, op, "inference read error");
  h.expect(h.status_word(slot) & SNR_STATUS_RD_ERR, "read error flag in the inference status word");
  h.expect(h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_INFER_RD_ERR, "STEP_FLAGS inference read error");
  h.env.mem.clear_errors();
  h.model.clear_injected_errors();

  // training step reading the committed master hits one; the step is discarded
  const StepPlan plan = build_step(h, layout, options);
  h.env.mem.add_error(versioned_base(kEntryMaster, 0) + 0x400, versioned_base(kEntryMaster, 0) + 0x410, true, false);
  h.model.inject_error(versioned_base(kEntryMaster, 0) + 0x400, 16, snr::Dir::kRead);
  const uint64_t step = run_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage, 3000000);
  h.expect_outcome(step, SNR_OUTCOME_ERROR, SNR_ERR_RD_RESP, "training read error");
  h.expect(h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_TRAIN_RD_ERR, "STEP_FLAGS training read error");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "nothing committed after the read error");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "no dirty bit after the read error");
  // Loads issued behind the failing one may have moved their bytes.
  h.finish(false);
}

SNR_TEST(err_write_response, kGroupSmall, 6000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);

  // A late SLVERR on the master shadow write: the step must not commit.
  const uint64_t bad = versioned_base(kEntryMaster, 1) + 0x800;
  h.env.mem.add_error(bad, bad + 16, false, true);
  h.env.mem.add_delay(bad, bad + 16, 0, 3000);
  h.model.inject_error(bad, 16, snr::Dir::kWrite);
  const uint64_t step = run_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage, 3000000);
  h.expect_outcome(step, SNR_OUTCOME_ERROR, SNR_ERR_WR_RESP, "training step with a shadow write error");
  h.expect(h.status_word(step) & SNR_STATUS_WR_ERR, "write error flag in the training status word");
  h.expect(h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_TRAIN_WR_ERR, "STEP_FLAGS training write error");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 0, "nothing committed after the write error");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "no dirty bit after the write error");
  // The error comes back late, so the stores issued after the failing one may
  // have run; which of their bursts land, like the rest of the failing store,
  // is not specified. Only the committed regions are compared there.
  for (unsigned entry = kEntryMaster; entry <= kEntryWork; ++entry)
    h.exclude(versioned_base(entry, 1), versioned_base(entry, 1) + kVersionedSize);
  h.exclude(kScratch1 + 0x8000, kScratch1 + 0xC000);
  h.env.mem.clear_errors();
  h.env.mem.clear_delays();
  h.model.clear_injected_errors();

  // The inference output write fails; the job reports it.
  const Program infer = build_infer(h, layout, options);
  const uint64_t out = kScratch1 + kInferOutOffset + 0x100;
  h.env.mem.add_error(out, out + 16, false, true);
  h.model.inject_error(out, 16, snr::Dir::kWrite);
  const uint64_t slot = run_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage, 400000);
  h.expect_outcome(slot, SNR_OUTCOME_ERROR, SNR_ERR_WR_RESP, "inference output write error");
  h.expect(h.reg_read(SNR_REG_STEP_FLAGS) & SNR_STEP_INFER_WR_ERR, "STEP_FLAGS inference write error");
  h.exclude(kScratch1 + kInferOutOffset, kScratch1 + kInferOutOffset + 0x1000);
  h.finish(false);
}

SNR_TEST(err_tables, kGroupSmall, 3000000) {
  const Layout layout = common_setup(h);

  // No table ever loaded: softmax, LayerNorm and GELU fail.
  const unsigned fns[] = {SNR_VEC_SMAX_FWD, SNR_VEC_LN_FWD, SNR_VEC_GELU};
  for (unsigned fn : fns) {
    VecJob job(h, layout, SNR_CLASS_TRAIN);
    VecArgs args;
    args.fn = static_cast<uint8_t>(fn);
    args.rows = 2;
    args.cols = 16;
    args.r[0] = job.input(2, 16, SNR_FMT_INT16, 8, -100, 100);
    args.r[1] = args.r[2] = job.input(1, 16, SNR_FMT_INT16, 8, 200, 300);
    args.r[3] = job.output(2, 16, SNR_FMT_INT16, 8);
    args.r[4] = job.output(2, 16, SNR_FMT_INT16, 8);
    args.r[5] = job.output(2, 1, SNR_FMT_INT32, 16);
    args.c1 = 1 << 27;
    const unsigned index = job.op(args);
    const uint64_t slot = job.run(400000);
    expect_job_error(h, slot, SNR_CLASS_TRAIN, SNR_ERR_NO_TABLE, index, "vector function " + std::to_string(fn) + " without its table");
  }

  // Bad images leave the banks as they were.
  VecJob job(h, layout, SNR_CLASS_INFER);
  auto image = table_image(SNR_TABLE_EXP);
  job.table_load(job.image(image), SNR_TABLE_EXP);
  image[0] ^= 1;
  const unsigned bad_magic = job.table_load(job.image(image), SNR_TABLE_EXP);
  const uint64_t slot = job.run(400000);
  expect_job_error(h, slot, SNR_CLASS_INFER, SNR_ERR_BAD_TABLE, bad_magic, "table image with a bad magic");

  const unsigned field_offsets[] = {4, 5, 5, 6, 7};
  const uint8_t field_values[] = {SNR_TABLE_RSQRT, 0, 65, 25, 3};
  for (unsigned i = 0; i < 5; ++i) {
    VecJob bad(h, layout, SNR_CLASS_INFER);
    auto broken = table_image(SNR_TABLE_EXP);
    broken[field_offsets[i]] = field_values[i];
    const unsigned index = bad.table_load(bad.image(broken), SNR_TABLE_EXP);
    const uint64_t s = bad.run(400000);
    expect_job_error(h, s, SNR_CLASS_INFER, SNR_ERR_BAD_TABLE, index, "table header byte " + std::to_string(field_offsets[i]));
  }
  h.finish();
}

SNR_TEST(err_class, kGroupSmall, 2000000) {
  const Layout layout = common_setup(h);
  load_inputs(h);
  for (unsigned which = 0; which < 3; ++which) {
    Program p;
    p.load(0, kEntryIn, 0, 64, 64, 4, layout.infer_data, 1);
    unsigned index;
    if (which == 0) {
      index = p.commit();
    } else if (which == 1) {
      VecArgs mse;
      mse.fn = SNR_VEC_MSE;
      mse.rows = 4;
      mse.cols = 32;
      mse.r[0] = mse.r[1] = mse.r[3] = ref(layout.infer_data, 1, SNR_FMT_INT16, 8);
      mse.c0 = 256;
      index = p.vec(kWaitDma, mse);
    } else {
      OptArgs acc;
      acc.count = 32;
      acc.r[0] = acc.r[1] = ref(layout.infer_data, 0, SNR_FMT_INT32, 16);
      index = p.opt(kWaitDma, acc, SNR_OPF_FIRST);
    }
    p.end();
    const uint64_t slot = run_program(h, SNR_CLASS_INFER, p, layout.infer_prog, kInferImage, 400000);
    const char* names[] = {"COMMIT", "MSE", "optimizer op"};
    expect_job_error(h, slot, SNR_CLASS_INFER, SNR_ERR_CLASS, index, std::string(names[which]) + " in an inference program");
  }

  // Unknown opcode and a loop count of 0 in a training program.
  Program p;
  p.loop(0, 0, 0);
  const uint64_t slot = run_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage, 400000);
  expect_job_error(h, slot, SNR_CLASS_TRAIN, SNR_ERR_BAD_OP, 0, "loop count of 0");
  h.finish();
}

SNR_TEST(err_tt_program, kGroupSmall, 2000000) {
  const Layout layout = common_setup(h);
  struct Case {
    const char* name;
    unsigned index, kind;
    uint64_t base0, base1;
    uint32_t size;
    unsigned want;
  };
  const Case cases[] = {
      {"scratch overlapping entry 0", 10, SNR_TT_KIND_SCRATCH, kScratch0 + kScratchSize - 64, 0, 128, SNR_TT_OVERLAP},
      {"versioned region 1 overlapping the master", 10, SNR_TT_KIND_VERSIONED, 0x40'0000, versioned_base(kEntryMaster, 1) + 64,
       0x1000, SNR_TT_OVERLAP},
      {"versioned regions overlapping each other", 10, SNR_TT_KIND_VERSIONED, 0x40'0000, 0x40'0800, 0x1000, SNR_TT_OVERLAP},
      {"overlapping the training ring", 10, SNR_TT_KIND_SCRATCH, kTrainRing + 0xC0, 0, 64, SNR_TT_OVERLAP},
      {"overlapping the inference ring", 10, SNR_TT_KIND_SCRATCH, kInferRing - 64, 0, 128, SNR_TT_OVERLAP},
      {"base not 64-byte aligned", 10, SNR_TT_KIND_SCRATCH, 0x40'0020, 0, 64, SNR_TT_BAD},
      {"size of 0", 10, SNR_TT_KIND_SCRATCH, 0x40'0000, 0, 0, SNR_TT_BAD},
      {"size not a multiple of 64", 10, SNR_TT_KIND_SCRATCH, 0x40'0000, 0, 100, SNR_TT_BAD},
      {"scratch entry ending where entry 0 starts", 10, SNR_TT_KIND_SCRATCH, kScratch0 - 64, 0, 64, SNR_TT_OK},
      {"reprogramming entry 10 over itself", 10, SNR_TT_KIND_SCRATCH, kScratch0 - 128, 0, 128, SNR_TT_OK},
      {"scratch entry starting at the master's region 0", 12, SNR_TT_KIND_SCRATCH, versioned_base(kEntryMaster, 0), 0, 64,
       SNR_TT_OVERLAP},
      {"high address bits", 11, SNR_TT_KIND_VERSIONED, 0x12'0000'0000ull, 0x12'0001'0000ull, 0x1000, SNR_TT_OK},
      {"invalidate entry 11", 11, SNR_TT_KIND_INVALID, 0, 0, 0, SNR_TT_OK},
  };
  for (const auto& c : cases) {
    h.expect_eq(h.tt_program(c.index, c.kind, c.base0, c.base1, c.size), c.want, c.name);
  }

  // Programming is refused while a job runs.
  StepOptions options;
  options.long_gemm_k = 512;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.env.wait_until([&] { return h.reg_read(SNR_REG_STATE) & SNR_STATE_TRAIN_ACTIVE; }, 100000, "the training job to start");
  h.model.start_job(snr::CLS_TRAIN);
  h.expect_eq(h.tt_program(12, SNR_TT_KIND_SCRATCH, 0x50'0000, 0, 64), SNR_TT_BUSY, "programming while a job runs");
  h.wait_jobs(6000000);
  h.model.run_job(snr::CLS_TRAIN);
  h.finish();
}

}  // namespace tb

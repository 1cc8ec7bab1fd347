#include <cstdio>

#include "tests.h"

namespace tb {

namespace {

uint32_t entry_bit(unsigned entry) { return 1u << entry; }

// Cycle of the first write address into [lo, hi), or 0.
uint64_t first_write(const Harness& h, uint64_t lo, uint64_t hi) {
  for (const auto& aw : h.env.mem.aw_log()) {
    if (aw.addr < hi && aw.addr + 16ull * aw.beats > lo) return aw.cycle;
  }
  return 0;
}

bool read_sent(const Harness& h, uint64_t lo, uint64_t hi) {
  for (const auto& ar : h.env.mem.ar_log()) {
    if (ar.addr < hi && ar.addr + 16ull * ar.beats > lo) return true;
  }
  return false;
}

bool same_bytes(const Harness& h, uint64_t addr, const std::vector<uint8_t>& want) {
  for (size_t i = 0; i < want.size(); ++i) {
    if (h.env.mem.byte(addr + i) != want[i]) return false;
  }
  return true;
}

struct HookGuard {
  explicit HookGuard(Env& env) : env_(env), address_(env.mem.on_address), cycle_(env.on_cycle) {}
  ~HookGuard() {
    env_.mem.on_address = address_;
    env_.on_cycle = cycle_;
  }
  Env& env_;
  std::function<void(const BurstRecord&)> address_;
  std::function<void()> cycle_;
};

}  // namespace

// COMMIT WAITS FOR THE LAST SHADOW RESPONSE
// The response of the last shadow burst is held 3,000 cycles. TT_COMMITTED
// is polled throughout, and when the working copy's bit flips its shadow
// must already hold the new data.
SNR_TEST(protocol_commit_waits_write, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  const uint64_t shadow = versioned_base(kEntryWork, 1);
  const std::vector<uint8_t> chunk = random_bytes(h.rng, 0x1000);
  h.mem_load(kScratch0 + 0x60000, chunk);
  h.mem_load(versioned_base(kEntryWork, 0), random_bytes(h.rng, 0x1000));
  h.mem_load(shadow, random_bytes(h.rng, 0x1000));
  h.env.mem.add_delay(shadow + 0xF00, shadow + 0x1000, 0, 3000);

  Program p;
  p.load(0, kEntryIn, 0x60000, 1024, 1024, 4, layout.train_data, 16);
  p.store(kWaitDma, kEntryWork, 0, 1024, 1024, 4, layout.train_data, 16);
  p.commit();
  const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);

  unsigned polls_while_held = 0;
  bool landed_at_flip = false;
  h.env.wait_until(
      [&] {
        const uint32_t committed = h.reg_read(SNR_REG_TT_COMMITTED_LO);
        const bool held = first_write(h, shadow + 0xF00, shadow + 0x1000) != 0;
        if (committed & entry_bit(kEntryWork)) {
          landed_at_flip = same_bytes(h, shadow, chunk);
          return true;
        }
        polls_while_held += held && !same_bytes(h, shadow, chunk);
        return false;
      },
      200000, "the working copy to commit");
  h.wait_jobs(200000);
  h.model.run_all();

  std::printf("  %u TT_COMMITTED reads while the last shadow response was held\n", polls_while_held);
  h.expect(polls_while_held >= 100, "TT_COMMITTED was read at least 100 times while the last shadow response was held");
  h.expect(landed_at_flip, "the committed bit flipped before the shadow held the new data");
  h.expect_status(slot, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step with a held shadow response");
  h.finish();
}

// INFERENCE DOORBELL AROUND THE COMMIT
// The step writes the master and the working copy, the last shadow response
// held 1,500 cycles. One run rings the inference doorbell during the hold,
// then a sweep rings it at offsets around the flip. The inference job copies
// both tensors out, so it must show both old or both new, and the model is
// run in the order that the first tensor shows.
SNR_TEST(protocol_infer_at_commit, kGroupSmall, 60000000) {
  const uint64_t bus_seed = h.rng();
  const uint64_t work_shadow = versioned_base(kEntryWork, 1);
  std::vector<uint8_t> old_master, old_work, new_master, new_work;
  bool loaded = false;
  unsigned before = 0, after = 0, runs = 0;

  // offset < 0: calibration, returns cycles from the doorbell to the training status write
  auto run = [&](int64_t offset, bool during_hold) -> uint64_t {
    h.reset();
    h.env.mem.reseed(bus_seed);
    h.env.axil.reseed(bus_seed + 1);
    h.env.mem.clear_delays();
    const Layout layout = common_setup(h);
    if (!loaded) {
      old_master = random_bytes(h.rng, 0x400);
      old_work = random_bytes(h.rng, 0x400);
      new_master = random_bytes(h.rng, 0x400);
      new_work = random_bytes(h.rng, 0x400);
      h.mem_load(versioned_base(kEntryMaster, 0), old_master);
      h.mem_load(versioned_base(kEntryWork, 0), old_work);
      h.mem_load(kScratch0 + 0x60000, new_master);
      h.mem_load(kScratch0 + 0x60400, new_work);
      loaded = true;
    }
    h.env.mem.add_delay(work_shadow + 0x300, work_shadow + 0x400, 0, 1500);
    const uint32_t line = layout.train_data;
    Program train;
    train.load(0, kEntryIn, 0x60000, 0x400, 0x400, 2, line, 16);
    train.store(kWaitDma, kEntryMaster, 0, 0x400, 0x400, 1, line, 16);
    train.store(0, kEntryWork, 0, 0x400, 0x400, 1, line + 16, 16);
    train.commit();
    Program infer;
    infer.load(0, kEntryMaster, 0, 0x400, 0x400, 1, layout.infer_data, 16);
    infer.load(0, kEntryWork, 0, 0x400, 0x400, 1, layout.infer_data + 16, 16);
    infer.store(kWaitDma, kEntryOut, 0x40000, 0x400, 0x400, 2, layout.infer_data, 16);
    infer.end();

    const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, train, layout.train_prog, kTrainImage);
    const uint64_t start = h.last_write_cycle();
    if (offset < 0 && !during_hold) {
      h.env.wait_until([&] { return first_write(h, kTrainRing, kTrainRing + 0x100) != 0; }, 400000, "the training status write");
      const uint64_t span = first_write(h, kTrainRing, kTrainRing + 0x100) - start;
      h.wait_jobs(400000);
      h.model.run_all();
      h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "calibration step");
      h.compare_memory("calibration");
      return span;
    }
    if (during_hold) {
      h.env.wait_until([&] { return first_write(h, work_shadow + 0x300, work_shadow + 0x400) != 0; }, 400000,
                       "the held shadow burst");
      h.env.step(200);
    } else {
      const uint64_t now = h.env.cycle();
      if (start + static_cast<uint64_t>(offset) > now) h.env.step(start + static_cast<uint64_t>(offset) - now);
    }
    h.env.axil.set_max_delay(0);
    const uint64_t job = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage);
    h.env.axil.set_max_delay(3);
    const uint64_t doorbell = h.last_write_cycle();

    bool both_states = false;
    while (true) {
      const uint32_t state = h.reg_read(SNR_REG_STATE);
      both_states = both_states || ((state & SNR_STATE_INFER_ACTIVE) && (state & SNR_STATE_COMMIT_BUSY));
      if (h.head(SNR_CLASS_INFER) == h.tail(SNR_CLASS_INFER)) break;
      if (h.env.cycle() - doorbell > 400000) h.fatal("inference job did not end");
    }
    h.wait_jobs(400000);

    const std::string name = during_hold ? "doorbell during the held shadow response"
                                         : "doorbell " + std::to_string(offset) + " cycles after the training doorbell";
    const uint64_t out = kScratch1 + 0x40000;
    const bool master_old = same_bytes(h, out, old_master), master_new = same_bytes(h, out, new_master);
    const bool work_old = same_bytes(h, out + 0x400, old_work), work_new = same_bytes(h, out + 0x400, new_work);
    h.expect(master_old || master_new, name + ": master copy is neither version");
    h.expect((master_old && work_old) || (master_new && work_new), name + ": the job read a mix of versions (master " +
                                                                       (master_old ? "old" : "new") + ", working copy " +
                                                                       (work_old ? "old" : work_new ? "new" : "neither") + ")");
    h.expect(!both_states, name + ": STATE showed the inference job active during the commit");
    if (master_old) {
      ++before;
      h.model.start_job(snr::CLS_TRAIN);
      h.model.start_job(snr::CLS_INFER);
      h.model.run_job(snr::CLS_INFER);
      h.model.run_job(snr::CLS_TRAIN);
    } else {
      ++after;
      h.model.run_all();
    }
    h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": step");
    h.expect_status(job, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, name + ": inference job");
    h.compare_memory(name);
    h.compare_registers(false);
    ++runs;
    return 0;
  };

  const int64_t flip = static_cast<int64_t>(run(-1, false));
  run(-1, true);
  for (int64_t delta = -66; delta <= 12; delta += 6) run(std::max<int64_t>(0, flip + delta), false);
  h.note("training doorbell to status write " + std::to_string(flip) + " cycles; " + std::to_string(runs) + " runs, " +
         std::to_string(before) + " jobs read the old versions, " + std::to_string(after) + " the new");
  std::printf("  commit window: %lld cycles to the status write, %u jobs old, %u new\n", static_cast<long long>(flip), before,
              after);
  h.expect(after > 0, "a doorbell landed after the flip");
  h.expect(before > 1, "doorbells landed before the flip");
}

// FAILED STEP WITH A LATE WRITE ERROR, NEXT STEP QUEUED
// Step 1 fails on a vector op while its master shadow store is open; one
// shadow burst answers SLVERR 3,000 cycles late. Step 1 must end after that
// response and carry the write error, and step 2 must commit clean.
SNR_TEST(protocol_failed_step_drains, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  const uint32_t line = layout.train_data;
  const uint64_t bad = versioned_base(kEntryMaster, 1) + 0x300;
  h.mem_load(kScratch0 + 0x60000, random_bytes(h.rng, 0x1000));
  h.mem_load(kScratch0 + 0x61000, random_bytes(h.rng, 0x400));

  Program first;
  first.load(0, kEntryIn, 0x60000, 1024, 1024, 4, line, 16);
  const unsigned store_op = first.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 4, line, 16);
  VecArgs softmax;
  softmax.fn = SNR_VEC_SMAX_FWD;
  softmax.rows = 4;
  softmax.cols = 16;
  softmax.r[0] = ref(line + 128, 1, SNR_FMT_INT16, 8);
  softmax.r[3] = ref(line + 132, 1, SNR_FMT_INT16, 8);
  const unsigned vec_op = first.vec(0, softmax);
  first.commit();
  Program second;
  second.load(0, kEntryIn, 0x61000, 1024, 1024, 1, line, 16);
  second.store(kWaitDma, kEntryWork, 0, 1024, 1024, 1, line, 16);
  second.commit();

  uint64_t error_cycle = 0;
  h.env.on_cycle = [&] {
    if (!error_cycle && h.env.mem.error_responses() > 0) error_cycle = h.env.cycle();
  };
  h.env.mem.add_error(bad, bad + 16, false, true);
  h.env.mem.add_delay(bad, bad + 16, 0, 3000);
  h.model.inject_error(bad, 16, snr::Dir::kWrite);
  h.mem_load(kTrainImage, first.image());
  h.mem_load(kTrainImage + 0x4000, second.image());
  h.note_program("training program", first);
  const uint64_t slot1 = h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(first.size()), kTrainImage, true));
  const uint64_t slot2 =
      h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(second.size()), kTrainImage + 0x4000, true));
  h.doorbell(SNR_CLASS_TRAIN);
  h.wait_jobs(1000000);
  h.model.run_all();

  const uint64_t status1 = first_write(h, slot1 + SNR_DESC_STATUS_OFFSET, slot1 + SNR_DESC_STATUS_OFFSET + 4);
  h.note("SLVERR answered at cycle " + std::to_string(error_cycle) + ", step 1 status written at cycle " + std::to_string(status1));
  h.expect(error_cycle != 0 && status1 > error_cycle, "step 1 ended before its late write error was answered");

  // Which of the two errors the status reports is not fixed by the
  // specification; either is accepted, and both must leave the flag.
  const uint32_t word = h.status_word(slot1);
  const unsigned code = (word & SNR_STATUS_CODE_MASK) >> SNR_STATUS_CODE_SHIFT;
  const unsigned op = (word & SNR_STATUS_OP_MASK) >> SNR_STATUS_OP_SHIFT;
  std::printf("  failed step status %s (code 0x%02x at op %u)\n", hex32(word).c_str(), code, op);
  h.expect_eq(word & SNR_STATUS_OUTCOME_MASK, SNR_OUTCOME_ERROR, "step 1 outcome");
  h.expect((code == SNR_ERR_NO_TABLE && op == vec_op) || (code == SNR_ERR_WR_RESP && op == store_op),
           "step 1 error is ERR_NO_TABLE at op " + std::to_string(vec_op) + " or ERR_WR_RESP at op " + std::to_string(store_op));
  h.expect(word & SNR_STATUS_WR_ERR, "step 1 status carries the write error");
  h.expect_eq(h.reg_read(SNR_REG_ERR_INFO), code | op << SNR_ERR_INFO_OP_SHIFT, "ERR_INFO of step 1");
  h.expect_status(slot2, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step 2 behind the failed step");
  h.expect((h.status_word(slot2) & (SNR_STATUS_WR_ERR | SNR_STATUS_RD_ERR)) == 0, "step 2 status carries no error flag");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), entry_bit(kEntryWork), "committed bits after step 2");

  h.reg_write(SNR_REG_ERR_INFO, 0);
  h.exclude(slot1 + SNR_DESC_STATUS_OFFSET, slot1 + SNR_DESC_STATUS_OFFSET + 4);
  h.exclude(versioned_base(kEntryMaster, 1), versioned_base(kEntryMaster, 1) + kVersionedSize);
  h.finish(false);
}

// ABORT WITH READS HELD
// The abort is written as the first read burst of the step is accepted,
// with read data held 3,000 cycles. The status write must follow the last
// read beat.
SNR_TEST(protocol_abort_drains_reads, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  const uint64_t src = kScratch0 + 0x70000;
  h.mem_load(src, random_bytes(h.rng, 0x1000));
  h.env.mem.add_delay(src, src + 0x1000, 3000, 0);

  Program p;
  p.load(0, kEntryIn, 0x70000, 1024, 1024, 4, layout.train_data, 16);
  p.store(kWaitDma, kEntryWork, 0, 1024, 1024, 4, layout.train_data, 16);
  p.commit();

  uint64_t last_read_open = 0;
  std::vector<std::string> early;
  const auto previous = h.env.mem.on_address;
  h.env.on_cycle = [&] {
    if (h.env.mem.reads_outstanding() > 0) last_read_open = h.env.cycle();
  };
  const uint64_t slot = submit_program(h, SNR_CLASS_TRAIN, p, layout.train_prog, kTrainImage);
  h.env.mem.on_address = [&](const BurstRecord& burst) {
    if (previous) previous(burst);
    if (burst.write && burst.addr >= slot && burst.addr < slot + SNR_DESC_BYTES && h.env.mem.reads_outstanding() > 0)
      early.push_back("status write at cycle " + std::to_string(burst.cycle) + " with " +
                      std::to_string(h.env.mem.reads_outstanding()) + " read bursts open");
  };
  h.env.wait_until([&] { return read_sent(h, src, src + 0x1000); }, 200000, "the first read burst of the step");
  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, 0);
  h.env.axil.set_max_delay(0);
  h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  h.env.axil.set_max_delay(3);
  h.wait_jobs(1000000);
  h.model.run_job(snr::CLS_TRAIN);

  const uint64_t status = first_write(h, slot, slot + SNR_DESC_BYTES);
  h.note("last read open at cycle " + std::to_string(last_read_open) + ", status written at cycle " + std::to_string(status));
  for (const auto& text : early) h.expect(false, text);
  h.expect(status > last_read_open, "status write after the last read data");
  h.expect_status(slot, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step aborted with reads held");
  h.expect(!first_write(h, versioned_base(kEntryWork, 1), versioned_base(kEntryWork, 1) + kVersionedSize),
           "no shadow write from the aborted step");
  h.finish(false);
}

// ABORT, THEN A READ ERROR ON A HELD BURST, NEXT STEP QUEUED
// Step 1 is aborted while its second read burst is held 3,000 cycles; that
// burst then answers SLVERR. Step 1 must end aborted after the burst, with
// the read error flag, and step 2, which loads into the same lines, must
// commit clean and match the model.
SNR_TEST(protocol_abort_read_error, kGroupSmall, 4000000) {
  const Layout layout = common_setup(h);
  HookGuard guard(h.env);
  const uint32_t line = layout.train_data;
  const uint64_t src = kScratch0 + 0x78000, held = src + 0x100;
  h.mem_load(src, random_bytes(h.rng, 0x1000));
  h.mem_load(kScratch0 + 0x7C000, random_bytes(h.rng, 0x1000));
  h.env.mem.add_error(held, held + 16, true, false);
  h.env.mem.add_delay(held, held + 16, 3000, 0);

  Program first;
  first.load(0, kEntryIn, 0x78000, 1024, 1024, 4, line, 16);
  first.store(kWaitDma, kEntryMaster, 0, 1024, 1024, 4, line, 16);
  first.commit();
  Program second;
  second.load(0, kEntryIn, 0x7C000, 1024, 1024, 4, line, 16);
  second.store(kWaitDma, kEntryWork, 0, 1024, 1024, 4, line, 16);
  second.store(0, kEntryOut, 0x7C000, 1024, 1024, 4, line, 16);
  second.commit();

  uint64_t error_cycle = 0;
  h.env.on_cycle = [&] {
    if (!error_cycle && h.env.mem.error_responses() > 0) error_cycle = h.env.cycle();
  };
  h.mem_load(kTrainImage, first.image());
  h.mem_load(kTrainImage + 0x4000, second.image());
  h.note_program("training program", first);
  const uint64_t slot1 = h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(first.size()), kTrainImage, true));
  const uint64_t slot2 =
      h.post(SNR_CLASS_TRAIN, descriptor(layout.train_prog, static_cast<uint16_t>(second.size()), kTrainImage + 0x4000, true));
  h.doorbell(SNR_CLASS_TRAIN);
  h.env.wait_until([&] { return read_sent(h, held, held + 16); }, 200000, "the held read burst");

  // The model never sees the error: it aborts before the load, so its
  // status word for step 1 lacks the read flag and is checked here instead.
  h.model.start_job(snr::CLS_TRAIN);
  h.model.request_abort(snr::AbortTiming::kBeforeFlip, 0);
  h.reg_write(SNR_REG_ABORT, SNR_ABORT_REQUEST);
  const uint64_t abort_cycle = h.last_write_cycle();
  h.wait_jobs(1000000);
  h.model.run_job(snr::CLS_TRAIN);
  h.model.run_all();

  const uint64_t status1 = first_write(h, slot1 + SNR_DESC_STATUS_OFFSET, slot1 + SNR_DESC_STATUS_OFFSET + 4);
  h.note("abort at cycle " + std::to_string(abort_cycle) + ", SLVERR at cycle " + std::to_string(error_cycle) +
         ", step 1 status written at cycle " + std::to_string(status1));
  h.expect(error_cycle > abort_cycle, "the read error came after the abort");
  h.expect(status1 > error_cycle, "step 1 ended before its held read burst was answered");
  h.expect_status(slot1, SNR_OUTCOME_ABORTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step 1 aborted with a read error pending");
  h.expect(h.status_word(slot1) & SNR_STATUS_RD_ERR, "step 1 status carries the read error flag");
  h.expect_status(slot2, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "step 2 behind the aborted step");
  h.expect((h.status_word(slot2) & (SNR_STATUS_WR_ERR | SNR_STATUS_RD_ERR)) == 0, "step 2 status carries no error flag");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), entry_bit(kEntryWork), "committed bits after step 2");
  h.exclude(slot1 + SNR_DESC_STATUS_OFFSET, slot1 + SNR_DESC_STATUS_OFFSET + 4);
  h.finish(false);
}

}  // namespace tb

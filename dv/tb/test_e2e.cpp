#include "tests.h"
#include "workload.h"

namespace tb {

namespace {

// Checks the interrupt line and cause, then clears the cause.
void take_irq(Harness& h, uint32_t cause, const std::string& what) {
  h.expect(h.env.irq(), what + ": irq is low");
  const uint32_t status = h.reg_read(SNR_REG_IRQ_STATUS);
  h.expect_eq(status, cause, what + ": IRQ_STATUS");
  h.expect_eq(h.model.irq_status(), cause, what + ": model IRQ_STATUS");
  h.reg_write(SNR_REG_IRQ_STATUS, status);
  h.env.step(4);
  h.expect(!h.env.irq(), what + ": irq still high after the cause was cleared");
  h.expect_eq(h.reg_read(SNR_REG_IRQ_STATUS), 0, what + ": IRQ_STATUS after the W1C write");
}

}  // namespace

SNR_TEST(e2e_train_infer, kGroupSmall | kGroupLarge, 4000000) {
  const Layout layout = common_setup(h);
  StepOptions options;
  load_step_data(h, options);
  const StepPlan plan = build_step(h, layout, options);
  const Program infer = build_infer(h, layout, options);

  // INFERENCE ON THE INITIAL VERSION
  const uint64_t before = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage, {0});
  h.wait_jobs(400000);
  h.model.run_all();
  h.expect_status(before, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "first inference job");
  take_irq(h, SNR_IRQ_INFER_DONE, "first inference job");

  // TRAINING STEP
  const uint64_t step = submit_program(h, SNR_CLASS_TRAIN, plan.program, layout.train_prog, kTrainImage);
  h.wait_jobs(3000000);
  h.model.run_all();
  h.expect_status(step, SNR_OUTCOME_COMMITTED, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "training step");
  take_irq(h, SNR_IRQ_TRAIN_COMMITTED, "training step");
  h.expect_eq(h.reg_read(SNR_REG_TT_COMMITTED_LO), 1u << kEntryMaster | 1u << kEntryMomentum | 1u << kEntryWork,
              "committed bits after the step");
  h.expect_eq(h.reg_read(SNR_REG_TT_DIRTY_LO), 0, "dirty bits after the step");
  h.expect_eq(h.reg_read(SNR_REG_STEP_FLAGS), 0, "step flags of a clean step");
  h.expect(h.reg_read64(SNR_REG_LOSS_LO) != 0, "loss register is zero after an MSE op");
  h.expect(h.reg_read64(SNR_REG_NORM_LO) != 0, "norm register is zero after an update");

  // INFERENCE ON THE COMMITTED VERSION
  const uint64_t after = submit_program(h, SNR_CLASS_INFER, infer, layout.infer_prog, kInferImage, {0x2000});
  h.wait_jobs(400000);
  h.model.run_all();
  h.expect_status(after, SNR_OUTCOME_DONE, SNR_ERR_NONE, SNR_STATUS_OP_NONE, "second inference job");
  take_irq(h, SNR_IRQ_INFER_DONE, "second inference job");

  h.expect_eq(h.stat(SNR_STAT_COMMITS), 1, "commit counter");
  h.expect_eq(h.stat(SNR_STAT_TILES), plan.tiles + 2 * ((options.t + h.build.array - 1) / h.build.array) *
                                                       ((options.d + h.build.array - 1) / h.build.array),
              "output tiles written");
  h.finish();
}

}  // namespace tb

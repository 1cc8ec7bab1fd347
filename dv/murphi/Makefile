BUILD_DIR ?= $(abspath ../../build/murphi)
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := commit_protocol sequencer_pipeline

# Each model must pass as designed (BUG = 0). Each broken variant must fail
# on the check that it was written to trip.
commit_protocol_BROKEN := 1 2 3 4
commit_protocol_EXPECT_1 := commit published a region with a missing or failed write
commit_protocol_EXPECT_2 := inference read a mix of tensor versions
commit_protocol_EXPECT_3 := head passed a training status word that is not written
commit_protocol_EXPECT_4 := training status write-error bit differs from its own write responses

sequencer_pipeline_BROKEN := 1 2 3 4 5 6 7 8
sequencer_pipeline_EXPECT_1 := reload overtook the earlier store to the same memory
sequencer_pipeline_EXPECT_2 := a job ends only when no unit holds one of its ops
sequencer_pipeline_EXPECT_3 := a job ends in error or is discarded only for its own faults
sequencer_pipeline_EXPECT_4 := head passes a status word only after it is written
sequencer_pipeline_EXPECT_5 := every job ends with a status
sequencer_pipeline_EXPECT_6 := a job ends only when its memory traffic has drained
sequencer_pipeline_EXPECT_7 := GEMM read a line that was not loaded
sequencer_pipeline_EXPECT_8 := work unit done twice

.PHONY: run pass broken clean
.DELETE_ON_ERROR:

run: pass broken

$(BUILD_DIR):
	mkdir -p $@

# VERIFIER FOR ONE VARIANT
# $(1) model, $(2) variant
define variant_rules
$(BUILD_DIR)/$(1)_b$(2).m: $(1).m | $(BUILD_DIR)
	sed 's/^  BUG : 0;/  BUG : $(2);/' $$< > $$@
	grep -q '^  BUG : $(2);' $$@

# A broken variant runs on one thread, so that the search is in plain
# breadth-first order and always meets the same failing check first.
$(BUILD_DIR)/$(1)_b$(2).c: $(BUILD_DIR)/$(1)_b$(2).m
	$(RUMUR) --quiet --deadlock-detection off --threads $(if $(filter 0,$(2)),$(THREADS),1) --output $$@ $$<

$(BUILD_DIR)/$(1)_b$(2): $(BUILD_DIR)/$(1)_b$(2).c
	$(CC) $(CFLAGS) -o $$@ $$< -lpthread
endef

# DESIGN RUN
# The verifiers run every time. Only generation and compilation are cached.
define pass_rule
.PHONY: pass-$(1)
pass-$(1): $(BUILD_DIR)/$(1)_b0
	@start=$$$$(date +%s); \
	timeout $(TIME_LIMIT) $$< > $(BUILD_DIR)/$(1)_b0.log 2>&1; rc=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(grep -E '[0-9]+ states,' $(BUILD_DIR)/$(1)_b0.log | sed 's/^[[:space:]]*//'); \
	if [ $$$$rc -eq 124 ]; then echo "FAIL $(1): ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$$$rc -ne 0 ]; then \
	  grep -E 'failed|violated|not hit|error' $(BUILD_DIR)/$(1)_b0.log | head -5; \
	  echo "FAIL $(1): $$$$states"; exit 1; \
	fi; \
	echo "PASS $(1): $$$$states ($$$$seconds s wall)"
endef

# BROKEN VARIANT RUN
define fail_rule
.PHONY: fail-$(1)-$(2)
fail-$(1)-$(2): $(BUILD_DIR)/$(1)_b$(2)
	@timeout $(TIME_LIMIT) $$< > $(BUILD_DIR)/$(1)_b$(2).log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 124 ]; then echo "FAIL $(1) variant $(2): ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$$$rc -eq 0 ]; then echo "FAIL $(1) variant $(2): broken variant passed"; exit 1; fi; \
	if ! grep -qF -- '$($(1)_EXPECT_$(2))' $(BUILD_DIR)/$(1)_b$(2).log; then \
	  grep -E 'failed|violated|error' $(BUILD_DIR)/$(1)_b$(2).log | head -3; \
	  echo "FAIL $(1) variant $(2): expected check did not trip"; exit 1; \
	fi; \
	echo "EXPECTED FAIL $(1) variant $(2): $($(1)_EXPECT_$(2))"
endef

$(foreach m,$(MODELS),$(foreach v,0 $($(m)_BROKEN),$(eval $(call variant_rules,$(m),$(v)))))
$(foreach m,$(MODELS),$(eval $(call pass_rule,$(m))))
$(foreach m,$(MODELS),$(foreach v,$($(m)_BROKEN),$(eval $(call fail_rule,$(m),$(v)))))

pass: $(foreach m,$(MODELS),pass-$(m))
broken: $(foreach m,$(MODELS),$(foreach v,$($(m)_BROKEN),fail-$(m)-$(v)))

clean:
	rm -rf $(BUILD_DIR)

SHELL := bash

BUILD_DIR ?= ../../build/formal
override BUILD_DIR := $(abspath $(BUILD_DIR))
JOBS ?= 2

PROOFS := \
  fifo.d2_prove fifo.d3_prove fifo.d4_prove fifo.d3_cover \
  fifo_ram.d3_prove fifo_ram.d4_prove fifo_ram.d5_prove fifo_ram.d4_cover \
  rr_arb.n3_prove rr_arb.n10_prove rr_arb.n3_cover rr_arb.n10_cover \
  spad.ctl_prove spad.b0_prove spad.b63_prove spad.cover \
  tvt.prove tvt.cover \
  cp_seq.prove cp_seq.cover \
  cp.prove cp.cover

# The longest tasks start first, so none of them is left to run alone at
# the end. The summary keeps the order of PROOFS.
SLOW := cp_seq.prove tvt.prove spad.b63_prove spad.b0_prove spad.cover tvt.cover spad.ctl_prove cp.cover
RESULTS := $(addprefix $(BUILD_DIR)/result/,$(SLOW) $(filter-out $(SLOW),$(PROOFS)))

.PHONY: run planted clean FORCE

# One line per task. Any result but PASS fails the target.
run:
	@rm -rf $(BUILD_DIR)/result
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(RESULTS) || true
	@echo "formal: summary"
	@fail=0; \
	for proof in $(PROOFS); do \
	  file=$(BUILD_DIR)/result/$$proof; \
	  if [ -s $$file ]; then cat $$file; else printf '%-22s %-8s\n' $$proof ERROR; fi; \
	  if [ ! -s $$file ] || [ "$$(awk '{print $$2}' $$file)" != PASS ]; then fail=1; fi; \
	done; \
	exit $$fail

$(BUILD_DIR)/result/%: FORCE
	@mkdir -p $(@D)
	@./prove.sh $(word 1,$(subst ., ,$*)).sby $(word 2,$(subst ., ,$*)) $(BUILD_DIR)/work > $@ || true
	@cat $@

# Each fault of planted.tsv must fail its proof. ROWS="3 7" runs some rows.
planted:
	@./plant.sh $(BUILD_DIR)/planted $(ROWS)

clean:
	rm -rf $(BUILD_DIR)

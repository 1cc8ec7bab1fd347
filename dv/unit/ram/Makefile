# Testbench of snr_ram_1r1w, once on the ASAP7 register-file macro models of
# dv/gate (SNR_ASAP7) and once on its flop array.
#   make run BUILD_DIR=<dir> [SEED=<n>]

SNR_ROOT  ?= $(abspath ../../..)
BUILD_DIR ?= $(SNR_ROOT)/build/unit/ram
override BUILD_DIR := $(abspath $(BUILD_DIR))
VERILATOR ?= verilator
VERILATOR_SIM_FLAGS ?= --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2
SEED      ?= 1

TB_DIR := $(SNR_ROOT)/dv/unit/ram

# The bound checker is left out, because the test reads the word being
# written, which the checker forbids.
SOURCES := \
  $(SNR_ROOT)/rtl/snr_lint.vlt \
  $(TB_DIR)/tb_ram_1r1w.vlt \
  $(SNR_ROOT)/rtl/common/snr_pkg.sv \
  $(SNR_ROOT)/rtl/gemm/snr_gemm_pkg.sv \
  $(SNR_ROOT)/rtl/common/snr_ram_1r1w.sv \
  $(TB_DIR)/tb_ram_1r1w_shape.sv \
  $(TB_DIR)/tb_ram_1r1w.sv
MACRO_MODELS := $(wildcard $(SNR_ROOT)/dv/gate/fakeregfile_*.v)

macro_EXTRA := -DSNR_ASAP7 $(MACRO_MODELS)
flop_EXTRA  :=

PATHS := macro flop

.PHONY: run build clean
build: $(foreach p,$(PATHS),$(BUILD_DIR)/$(p)/Vtb_ram_1r1w)

run: build
	@passed=0; failed=0; \
	for p in $(PATHS); do \
	  $(BUILD_DIR)/$$p/Vtb_ram_1r1w +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD_DIR)/$$p/run.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|snr_ram|%)' $(BUILD_DIR)/$$p/run.log; \
	  counts=$$(sed -nE 's/^ram: ([0-9]+) passed, ([0-9]+) failed/\1 \2/p' $(BUILD_DIR)/$$p/run.log); \
	  if [ $$status -ne 0 ] || [ -z "$$counts" ]; then failed=$$((failed + 1)); continue; fi; \
	  passed=$$((passed + $${counts% *})); failed=$$((failed + $${counts#* })); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(BUILD_DIR)/%/Vtb_ram_1r1w: $(SOURCES) $(MACRO_MODELS)
	@mkdir -p $(BUILD_DIR)/$*
	$(VERILATOR) --binary --timing --timescale 1ns/1ps $(VERILATOR_SIM_FLAGS) --top tb_ram_1r1w \
	  -Mdir $(BUILD_DIR)/$* -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $($*_EXTRA) $(SOURCES) > $(BUILD_DIR)/$*/build.log 2>&1 || \
	  { tail -n 30 $(BUILD_DIR)/$*/build.log; exit 1; }

clean:
	rm -rf $(BUILD_DIR)/macro $(BUILD_DIR)/flop

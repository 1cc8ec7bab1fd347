# Unit testbench of the scratchpad response fence, checked against its own model.
#   make run BUILD_DIR=<dir> [SEEDS="1 2 3"] [CYCLES=<n>]

SNR_ROOT  ?= $(abspath ../../..)
BUILD_DIR ?= $(SNR_ROOT)/build/unit/fence
override BUILD_DIR := $(abspath $(BUILD_DIR))
VERILATOR ?= verilator
VERILATOR_SIM_FLAGS ?= --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2
SEEDS     ?= 1 2 3
CYCLES    ?= 200000

RTL := $(SNR_ROOT)/rtl
SOURCES := \
  $(RTL)/snr_lint.vlt \
  $(RTL)/common/snr_pkg.sv \
  $(RTL)/common/snr_fifo.sv \
  $(RTL)/spad/snr_spad_fence.sv \
  $(RTL)/check/snr_fifo_chk.sv \
  $(RTL)/check/snr_spad_fence_chk.sv \
  $(SNR_ROOT)/dv/unit/fence/snr_spad_fence_tb.sv
SIM := $(BUILD_DIR)/obj/Vsnr_spad_fence_tb

.PHONY: run build
build: $(SIM)

run: $(SIM)
	@passed=0; failed=0; \
	for s in $(SEEDS); do \
	  if $(SIM) +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s +cycles=$(CYCLES); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(SIM): $(SOURCES)
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing --timescale 1ns/1ps $(VERILATOR_SIM_FLAGS) \
	  --top snr_spad_fence_tb -Mdir $(BUILD_DIR)/obj -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $(SOURCES)

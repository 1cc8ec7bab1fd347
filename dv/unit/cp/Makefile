# Unit testbench of the command processor.
#   make run BUILD_DIR=<dir> [TEST=<name>] [SEED=<n>] [ROUNDS=<n>]

SNR_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(SNR_ROOT)/build/cp
override BUILD_DIR := $(abspath $(BUILD_DIR))
VERILATOR ?= verilator
VERILATOR_SIM_FLAGS ?= --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2

SEED ?= 1
ROUNDS ?= 200
TEST ?=

TB_DIR := $(SNR_ROOT)/dv/unit/cp
RTL := \
  $(SNR_ROOT)/rtl/common/snr_pkg.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_pkg.sv \
  $(SNR_ROOT)/rtl/common/snr_fifo.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_regs.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_ring.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_ctl.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_job.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_ctx.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_fetch.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_dma_slot.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_seq.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp_stats.sv \
  $(SNR_ROOT)/rtl/cp/snr_cp.sv \
  $(SNR_ROOT)/rtl/check/snr_fifo_chk.sv \
  $(SNR_ROOT)/rtl/check/snr_cp_chk.sv
TB := \
  $(TB_DIR)/snr_cp_tb_pkg.sv \
  $(TB_DIR)/snr_cp_tb_unit.sv \
  $(TB_DIR)/snr_cp_tb_ctl.sv \
  $(TB_DIR)/snr_cp_tb_spad.sv \
  $(TB_DIR)/snr_cp_tb_tt.sv \
  $(TB_DIR)/snr_cp_tb.sv

SIM := $(BUILD_DIR)/obj/Vsnr_cp_tb
PLUSARGS := +verilator+seed+$(SEED) +seed=$(SEED) +rounds=$(ROUNDS) $(if $(TEST),+test=$(TEST))

.PHONY: run build clean
# The simulation runs in BUILD_DIR, so any file it writes lands there.
run: $(SIM)
	cd $(BUILD_DIR) && $(SIM) $(PLUSARGS) | tee $(BUILD_DIR)/run.log
	@grep -q '^PASS' $(BUILD_DIR)/run.log

build: $(SIM)

$(SIM): $(RTL) $(TB) $(TB_DIR)/snr_cp_tb_tests.svh $(TB_DIR)/snr_cp_tb.vlt
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) --binary --timing --timescale 1ns/1ps $(VERILATOR_SIM_FLAGS) \
	  --top snr_cp_tb -Mdir $(BUILD_DIR)/obj -I$(TB_DIR) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $(SNR_ROOT)/rtl/snr_lint.vlt $(TB_DIR)/snr_cp_tb.vlt $(RTL) $(TB)

clean:
	rm -rf $(BUILD_DIR)/obj $(BUILD_DIR)/run.log

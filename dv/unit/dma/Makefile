SNR_ROOT  ?= $(abspath ../../..)
BUILD_DIR ?= $(SNR_ROOT)/build/unit/dma
VERILATOR ?= verilator
VERILATOR_SIM_FLAGS ?= --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2
SEED      ?= 1

RTL := $(SNR_ROOT)/rtl
TB  := $(SNR_ROOT)/dv/tb
SOURCES := \
  $(RTL)/snr_lint.vlt \
  $(RTL)/common/snr_pkg.sv \
  $(RTL)/common/snr_fifo.sv \
  $(RTL)/common/snr_rr_arb.sv \
  $(RTL)/dma/snr_dma_pkg.sv \
  $(RTL)/dma/snr_dma_agen.sv \
  $(RTL)/dma/snr_dma_op.sv \
  $(RTL)/dma/snr_dma_rd.sv \
  $(RTL)/dma/snr_dma_wr.sv \
  $(RTL)/dma/snr_dma_ctl.sv \
  $(RTL)/dma/snr_dma.sv \
  $(RTL)/tvt/snr_tvt_scan.sv \
  $(RTL)/tvt/snr_tvt.sv \
  $(RTL)/check/snr_fifo_chk.sv \
  $(RTL)/check/snr_rr_arb_chk.sv \
  $(RTL)/check/snr_dma_chk.sv \
  $(RTL)/check/snr_tvt_chk.sv \
  tb_dma_top.sv
CPP := tb_dma.cpp bench.cpp ref_dma.cpp $(TB)/axi_mem.cpp
HDR := bench.h ref_dma.h $(TB)/axi_mem.h
BIN := $(BUILD_DIR)/Vtb_dma_top

.PHONY: build run
build: $(BIN)

run: $(BIN)
	$(BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

$(BIN): $(SOURCES) $(CPP) $(HDR)
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --cc --exe --build -j 2 \
	  --Mdir $(BUILD_DIR) --top-module tb_dma_top \
	  -CFLAGS "-O2 -I$(abspath .) -I$(TB)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	  $(SOURCES) $(abspath $(CPP))

SHELL := bash

SNR_ROOT  ?= $(abspath ../..)
BUILD     ?= small
BUILD_DIR ?= $(SNR_ROOT)/build/tb
SEED      ?= 1
JOBS      ?= 2
TEST_TIMEOUT ?= 900
CXX       ?= g++

VERILATOR ?= verilator
VERILATOR_SIM_FLAGS ?= --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2

# MACROS=1 builds the ASAP7 side of the RAM wrappers (SNR_ASAP7) over the
# project's macro models in dv/gate, in a folder of its own, and run takes
# only MACRO_TESTS, or the whole group where that is empty. The large build
# runs its whole group, because only the large build puts the corner turn on
# RAM banks and the GEMM operand FIFOs on macros. The models carry a
# timescale and the RTL does not, which is harmless here.
MACROS            ?= 0
MACRO_TESTS_small := e2e_train_infer vec_softmax vec_gelu_mse
MACRO_TESTS_large :=
MACRO_TESTS       ?= $(MACRO_TESTS_$(BUILD))
MACRO_MODELS := $(if $(filter 1,$(MACROS)),$(wildcard $(SNR_ROOT)/dv/gate/fake*.v))
MACRO_FLAGS  := $(if $(filter 1,$(MACROS)),+define+SNR_ASAP7 -Wno-TIMESCALEMOD $(MACRO_MODELS))
MACRO_SUFFIX := $(if $(filter 1,$(MACROS)),-asap7)
VARIANT      := $(BUILD)$(MACRO_SUFFIX)

TB_DIR    := $(abspath .)
OUT       := $(BUILD_DIR)/$(VARIANT)
BIN       := $(OUT)/obj/snr_tb
FILELIST  := $(SNR_ROOT)/rtl/snr_npu_$(BUILD).f
CHECKLIST := $(SNR_ROOT)/rtl/snr_npu_check.f
TOP_SV    := $(SNR_ROOT)/rtl/top/snr_npu_top.sv
MONITOR   := $(TB_DIR)/snr_stats_mon.sv

# The top is added here until the file list names it.
TOP_EXTRA := $(if $(shell grep -s 'snr_npu_top\.sv' $(FILELIST)),,$(TOP_SV))
param      = $(shell sed -n 's/^-G$(1)=//p' $(FILELIST))

TB_SRCS    := $(filter-out $(TB_DIR)/selftest.cpp,$(wildcard $(TB_DIR)/*.cpp))
MODEL_SRCS := $(filter-out %_test.cpp %test_%.cpp %main.cpp,$(wildcard $(SNR_ROOT)/dv/model/*.cpp))
STEP_SRCS  := $(addprefix $(SNR_ROOT)/dv/step/,step_case.cpp step_builder.cpp step_program.cpp)
TB_HDRS    := $(wildcard $(TB_DIR)/*.h) $(SNR_ROOT)/sw/snr_npu_regs.h $(wildcard $(SNR_ROOT)/dv/model/*.h) \
              $(wildcard $(SNR_ROOT)/dv/step/*.h)
RTL_SRCS   := $(wildcard $(SNR_ROOT)/rtl/*/*.sv) $(FILELIST) $(CHECKLIST) $(MONITOR)

# The small macro build runs three short tests, so its C++ is compiled
# without optimization. The other small build and the large macro build
# compile the generated C++ through the coverage builds' launcher (-O1, and
# -O0 for the cold half). At -O2 the small build took five times as long and
# its tests ran no faster, and at -O0 the large macro build's tests ran four
# times slower. The large build on flops stays at -O2.
CXX_OPT  := $(if $(filter small-asap7,$(VARIANT)),-O0,-O2)
LAUNCHER := $(if $(filter small large-asap7,$(VARIANT)),-MAKEFLAGS OBJCACHE=$(SNR_ROOT)/dv/coverage/compile.sh)

CFLAGS := $(CXX_OPT) -std=c++17 -I$(TB_DIR) -I$(SNR_ROOT)/sw -I$(SNR_ROOT)/dv/model -I$(SNR_ROOT)/dv/step \
          -DSNR_TB_ARRAY=$(call param,ARRAY) -DSNR_TB_SPAD_BYTES=$(call param,SPAD_BYTES) \
          -DSNR_TB_VEC_LANES=$(call param,VEC_LANES)

# Reset values are random and differ per seed.
RUN_ARGS = --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: build run perf list selftest clean

build: $(BIN)

$(BIN): $(TB_SRCS) $(MODEL_SRCS) $(STEP_SRCS) $(TB_HDRS) $(RTL_SRCS) $(MACRO_MODELS)
	@mkdir -p $(OUT)
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) $(LAUNCHER) -Wno-fatal \
	  --top-module snr_npu_top -F $(FILELIST) -F $(CHECKLIST) $(TOP_EXTRA) $(MONITOR) $(MACRO_FLAGS) \
	  -Mdir $(OUT)/obj -o snr_tb -CFLAGS "$(CFLAGS)" $(TB_SRCS) $(MODEL_SRCS) $(STEP_SRCS)

list: $(BIN)
	@$(BIN) --list $(BUILD)

# GROUP RUN
# $(1) is the test group and $(2) names tests of it to run instead of all.
# Tests run as separate processes, $(JOBS) at a time, each with its own log
# under $(OUT). A testbench that does not build, and a named test that is
# not in the group, count as one failed test. The last line is
# "N passed, N failed".
define run_group
	@mkdir -p $(OUT)
	@if ! $(MAKE) --no-print-directory build > $(OUT)/build.log 2>&1; then \
	  tail -n 40 $(OUT)/build.log; echo "FAIL build ($(OUT)/build.log)"; echo "0 passed, 1 failed"; exit 1; \
	fi; \
	tests=$$($(BIN) --list $(1)); \
	if [ -z "$$tests" ]; then echo "no tests in group $(1)"; echo "0 passed, 1 failed"; exit 1; fi; \
	if [ -n "$(2)" ]; then \
	  for t in $(2); do \
	    if ! printf '%s\n' $$tests | grep -qx "$$t"; then \
	      echo "FAIL $$t is not a test of group $(1)"; echo "0 passed, 1 failed"; exit 1; \
	    fi; \
	  done; \
	  tests="$(2)"; \
	fi; \
	rm -f $(OUT)/*.verdict; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} bash -c \
	  'if timeout $(TEST_TIMEOUT) $(BIN) --test {} $(RUN_ARGS) > $(OUT)/{}.log 2>&1; then echo PASS > $(OUT)/{}.verdict; \
	   else echo FAIL > $(OUT)/{}.verdict; fi; echo "$$(cat $(OUT)/{}.verdict) {} $$(grep -h "^  [a-zA-Z].*cycles" $(OUT)/{}.log | head -n 3)"'; \
	pass=0; fail=0; \
	for t in $$tests; do \
	  if [ "$$(cat $(OUT)/$$t.verdict 2>/dev/null)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "---- $$t"; head -n 60 $(OUT)/$$t.log; fi; \
	done; \
	if [ "$(1)" != perf ] && [ -z "$(2)" ]; then \
	  if $(MAKE) --no-print-directory selftest > $(OUT)/selftest.log 2>&1; then pass=$$((pass + 1)); echo "PASS selftest"; \
	  else fail=$$((fail + 1)); echo "FAIL selftest"; tail -n 20 $(OUT)/selftest.log; fi; \
	fi; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

run:
	$(call run_group,$(BUILD),$(if $(filter 1,$(MACROS)),$(MACRO_TESTS)))

perf:
	$(MAKE) --no-print-directory run_perf BUILD=large

run_perf:
	$(call run_group,perf)

# SELF-CHECK OF THE TESTBENCH PIECES
SELFTEST := $(BUILD_DIR)/selftest/selftest

$(SELFTEST): $(TB_DIR)/selftest.cpp $(TB_DIR)/axi_mem.cpp $(TB_DIR)/axil_driver.cpp $(TB_DIR)/program.cpp $(TB_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -I$(TB_DIR) -I$(SNR_ROOT)/sw -o $@ \
	  $(TB_DIR)/selftest.cpp $(TB_DIR)/axi_mem.cpp $(TB_DIR)/axil_driver.cpp $(TB_DIR)/program.cpp

selftest: $(SELFTEST)
	$(SELFTEST)

clean:
	rm -rf $(BUILD_DIR)

# Sunrise-NPU build and check targets.
#
# The small and large builds share every source file and differ only in the
# parameters of snr_npu_top (ARRAY, SPAD_BYTES, VEC_LANES). Each build's file
# list (rtl/snr_npu_<build>.f) carries them as -G lines, and Verilator, slang
# and Yosys read_slang all take the list with -F, so every tool sees the same
# values. Paths in a list are relative to the list. Checker modules live in
# rtl/snr_npu_check.f, which simulation and lint read and elaboration does not.

SHELL := bash

BUILD_DIR ?= build
BUILDS    := small large
TEST_JOBS ?= 2

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

ROOT      := $(abspath .)
TOP       := snr_npu_top
CHECK_F   := rtl/snr_npu_check.f

# Shared Verilator options for testbenches, exported to the unit Makefiles.
VERILATOR_SIM_FLAGS := --assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2
SNR_ROOT := $(ROOT)
export VERILATOR VERILATOR_SIM_FLAGS SNR_ROOT

# Waivers, one reason each:
#   MULTITOP     every unit is its own top until rtl/top/snr_npu_top.sv is listed
#   rtl/snr_lint.vlt holds the file-scoped waivers, each with its reason
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --assert rtl/snr_lint.vlt
SLANG_LINT     := $(SLANG) -Wextra -Werror --quiet

# The top is listed only once every unit it instantiates exists. Until then
# Verilator lints every unit as its own top, without the top parameters and
# without the checkers, because it does not resolve a bind into a top-level
# module. slang reads the checkers either way.
top_listed = $(shell grep -q 'snr_npu_top\.sv' rtl/snr_npu_$(1).f && echo yes)

.PHONY: all lint elab test model synth pnr coverage formal mutants train20 clean
all: lint elab test

# LINT
LINT_TARGETS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
lint: $(LINT_TARGETS)
	@echo "lint: Verilator -Wall and slang passed on builds: $(BUILDS)"

lint-verilator-%: | $(BUILD_DIR)
	@echo "lint: verilator $*"
	$(if $(call top_listed,$*), \
	  $(VERILATOR_LINT) --top $(TOP) -F rtl/snr_npu_$*.f -F $(CHECK_F), \
	  sed -e '/^-G/d' -e 's|^\([^-+]\)|rtl/\1|' rtl/snr_npu_$*.f > $(BUILD_DIR)/lint_$*.f && \
	  $(VERILATOR_LINT) -Wno-MULTITOP -f $(BUILD_DIR)/lint_$*.f)

lint-slang-%:
	@echo "lint: slang $*"
	$(SLANG_LINT) $(if $(call top_listed,$*),--top $(TOP)) -F rtl/snr_npu_$*.f -F $(CHECK_F)

# ELABORATION
# Undriven nets are found before proc: read_slang ties every undriven bit to
# x, and at that point no other x constant is left in the netlist, so each
# one that setundef turns into an $anyseq cell is an undriven bit.
elab: $(foreach b,$(BUILDS),elab-$(b))
	@echo "elab: no latch, combinational loop, undriven or multiply driven net in builds: $(BUILDS)"

elab_top = $(if $(call top_listed,$(1)),--top $(TOP))
elab_script = \
  read_slang --no-proc -F rtl/snr_npu_$(1).f $(call elab_top,$(1)); \
  hierarchy -check $(if $(call top_listed,$(1)),-top $(TOP)); \
  setundef -anyseq; \
  tee -o $(BUILD_DIR)/elab_$(1)_undriven.txt select -list t:$$anyseq %co1; \
  select -assert-none t:$$anyseq; \
  proc; \
  flatten; \
  check -assert -nolatches

elab-%: | $(BUILD_DIR)
	@echo "elab: yosys $*"
	$(YOSYS) -q -l $(BUILD_DIR)/elab_$*.log -p '$(call elab_script,$*)'
	@echo "elab: $* checked hierarchy, undriven bits, latches, loops and multiple drivers"

# TESTS
test: | $(BUILD_DIR)
	@scripts/run_tests.sh $(BUILD_DIR)/test $(TEST_JOBS)

# NOT BUILT YET
model:
	@if [ -f dv/murphi/Makefile ]; then \
	  $(MAKE) -C dv/murphi run BUILD_DIR=$(ROOT)/$(BUILD_DIR)/murphi; \
	else \
	  echo "make model: dv/murphi does not exist yet" >&2; exit 1; \
	fi

synth pnr coverage formal mutants train20:
	@echo "make $@: this target is not built yet" >&2
	@exit 1

$(BUILD_DIR):
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)

# RUN SELECTION
# SNR_TREE is the copy of the tree the flow reads, SNR_BUILD picks
# rtl/snr_npu_<build>.f and SNR_TOP the module to implement. A unit run keeps
# the build's parameters, so snr_gemm of the large build is the 32 x 32 array.
SNR_BUILD ?= small
SNR_TOP   ?= snr_npu_top
SNR_PARAMS ?=

ifeq ($(SNR_TREE),)
  $(error SNR_TREE must name the source snapshot to implement)
endif

# FILE LIST
SNR_LIST  := $(SNR_TREE)/rtl/snr_npu_$(SNR_BUILD).f
SNR_LINES := $(file < $(SNR_LIST))
ifeq ($(strip $(SNR_LINES)),)
  $(error cannot read $(SNR_LIST))
endif
SNR_SOURCES := $(filter-out -G%,$(SNR_LINES))
SNR_SOURCES += $(if $(filter top/snr_npu_top.sv,$(SNR_SOURCES)),,top/snr_npu_top.sv)

export PLATFORM        = asap7
export DESIGN_NAME     = $(SNR_TOP)
export DESIGN_NICKNAME = snr_$(SNR_BUILD)_$(SNR_TOP)

# HIERARCHICAL RUNS
# A parent run names the children it places as hardened macros in
# SNR_BLOCKS, which becomes the flow's BLOCKS. Each child is laid out first in
# the parent's folder with SNR_PARENT set, under the nickname that BLOCKS
# looks for. A child routes up to M5 only and takes the platform's block
# power grid with its pins on M5, so the parent's M6 stripes and wires pass
# over it. Its signal pins use M2 to M5, twice the layers of a leaf run, so
# a child with thousands of port bits needs a smaller die.
SNR_BLOCKS ?=
SNR_PARENT ?=
ifeq ($(SNR_PARENT),)
  export BLOCKS = $(SNR_BLOCKS)
else
  export DESIGN_NICKNAME   = snr_$(SNR_BUILD)_$(SNR_PARENT)_$(SNR_TOP)
  export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
  export IO_PLACER_H       = M2 M4
  export IO_PLACER_V       = M3 M5
endif

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES      = $(addprefix $(SNR_TREE)/rtl/,$(SNR_SOURCES))
export VERILOG_DEFINES    = -DSNR_ASAP7 -DSYNTHESIS
# SNR_PARAMS (ARRAY=2) comes after the build's values and overrides them.
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(SNR_LINES))) $(SNR_PARAMS))
export SDC_FILE           = $(SNR_TREE)/syn/constraint.sdc

# SYNTHESIS
# Hierarchy is kept down to about 5,000 gates so paths carry unit names.
# read_slang gives every instance a module of its own, and
# syn/share_modules.tcl merges the identical ones again, so each replicated
# module below is mapped once however many instances the build has.
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 5000
export SYNTH_CANONICALIZE_TCL  = $(SNR_TREE)/syn/share_modules.tcl
export SNR_KEEP_MODULES        = snr_pe snr_requant snr_gemm_acc snr_vec_lane \
  snr_vec_mul snr_opt_lane snr_opt_mul snr_spad_bank

# FIFOs and the PE weight registers are flop arrays above the flow's
# 4,096-bit default. RAMs go through snr_ram_sp and snr_ram_1r1w, which map
# those to macros, so a larger inferred memory is flops by intent.
export SYNTH_MEMORY_MAX_BITS = 65536

# CORNERS
export CORNER          = WC
export CORNERS         = WC BC
SNR_MACROS = fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

SNR_MACRO_LIBS = $(foreach m,$(SNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The flow's abstract step writes one model of a block per corner
# (<block>_WC.lib), and the corner lists take them by name. BLOCKS would add
# a typical model (<block>_typ.lib) to ADDITIONAL_LIBS, which the abstract
# step does not write under CORNERS, and synthesis would then blackbox the
# child from it with the child's parameters, which yosys rejects. The
# override keeps the block models out of ADDITIONAL_LIBS, and
# syn/share_modules.tcl empties the child module instead.
snr_block_libs = $(foreach b,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/$(FLOW_VARIANT)/$(b)_$(1).lib)

export ADDITIONAL_LEFS = $(foreach m,$(SNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
override ADDITIONAL_LIBS = $(SNR_MACRO_LIBS)
export ADDITIONAL_LIBS
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(SNR_MACRO_LIBS) $(call snr_block_libs,WC)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(SNR_MACRO_LIBS) $(call snr_block_libs,BC)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2

# HOLD REPAIR
# Detailed routing moves the hold slack of a repaired path by a few ps, and
# no repair follows it, so hold is repaired to 8 ps above zero at CTS and
# after global routing.
export HOLD_SLACK_MARGIN    = 8
export PRE_CTS_TCL          = $(SNR_TREE)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SNR_TREE)/syn/repair_limit.tcl

# Skipping the last-gasp repair keeps a unit run inside the hour. A path it
# would have fixed stays visible in the sign-off check.
export SKIP_LAST_GASP = 1

# OpenROAD flow configuration for Polokwane-RX on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= plk_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

PLK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PLK_RTL ?= $(PLK_ROOT)/rtl
export VERILOG_FILES = $(addprefix $(PLK_RTL)/,$(shell grep -v '^\s*\(//\|$$\)' $(PLK_RTL)/plk.f))
export VERILOG_INCLUDE_DIRS = $(PLK_RTL)/include $(PLK_RTL)/common
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(PLK_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Constant tables (plk_pil_rec, plk_acq_twiddle_rom, plk_acq_chirp_rom) and
# register pipelines written as arrays (plk_pil_est, plk_cpi) reach the memory
# check as arrays of up to 45,056 bits, yet map to logic and flops. Raise the
# limit for them. Every RAM above 4,096 bits is a plk_ram_sp or plk_ram_1r1w.
export SYNTH_MEMORY_MAX_BITS = 65536

# Memory macros behind the RAM wrappers
PLK_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PLK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PLK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and layout
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Repair hold to 30 ps above zero. The repair times the placed design with
# estimated wires, and the routed clock then reaches the register-file macros
# of plk_tim 23 ps later than its flip-flops, which took the first layout,
# repaired to zero, to -20.5 ps at the BC corner. A margin of 40 ps would take
# in some 2,000 endpoints of plk_llr, and it ran plk_out out of hold buffers.
export HOLD_SLACK_MARGIN = 30

# Let every legalization move a cell up to 60 um. The macro placer leaves
# channels no wider than two halos, and the default search (500 sites, 100
# rows) found no site for tie cells that global placement put between the
# register-file macros of plk_mf, nor for a clock buffer that the clock tree
# put under them.
PLK_PLACE_HOOKS = $(PLK_ROOT)/syn/place_hooks.tcl
export PRE_DETAIL_PLACE_TCL = $(PLK_PLACE_HOOKS)
export PRE_CTS_TCL = $(PLK_ROOT)/syn/cts_hooks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PLK_ROOT)/syn/route_hooks.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PLK_PLACE_HOOKS)

# The frame tags of plk_chz_ring are read through one mux from the outputs
# of 32 register-file macros, 2,048 wires. With the platform's 25 % of each
# layer held back, global routing left 30 overflowing edges between the
# macros, so this job holds back 12 %.
ifeq ($(DESIGN_NAME),plk_chz_ring)
export PLK_LAYER_ADJUSTMENT = 0.12
endif

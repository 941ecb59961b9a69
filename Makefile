# Polokwane-RX build and test

SHELL := /bin/bash
ROOT := $(CURDIR)
RTL_DIR ?= $(ROOT)/rtl
BUILD ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow
MACRO_LIBS := $(foreach macro,fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64,\
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

export RTL_DIR BUILD ROOT

# Compile the Verilator output through ccache where it is installed. Mutant rows
# keep the cache of the main build, because a one-line fault changes few of the
# generated files, and file paths and times stay out of the hash.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Compile the evaluation code of unit models at -O1, and at -O2 where a long simulation
# runs on it. Their constructors and coverage tables run once, so they compile at -O0,
# which -CFLAGS could not give because Verilator places it after the level of each file.
VL_OPT_UNIT ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VL_OPT_LONG ?= -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

RTL_FLIST := $(RTL_DIR)/plk.f
RTL_INC := -I$(RTL_DIR)/include -I$(RTL_DIR)/common

# Shipped builds: name and parameter overrides
BUILDS := default ch16 ctx8 ctx32 acq256 acq1024 ps128 fast
PARAMS_default :=
PARAMS_ch16 := NUM_CH=16
PARAMS_ctx8 := NUM_CTX=8
PARAMS_ctx32 := NUM_CTX=32
PARAMS_acq256 := ACQ_N=256
PARAMS_acq1024 := ACQ_N=1024
PARAMS_ps128 := MAX_PILOT_SPACING=128
PARAMS_fast := NUM_CH=16 NUM_CTX=8 ACQ_N=256 MAX_PILOT_SPACING=128

# Tests build with coverage unless COVERAGE is set empty, so that make coverage
# merges the data that make test left
COVERAGE ?= 1
export COVERAGE
include $(ROOT)/dv/coverage/coverage.mk

UNIT_TESTS :=
-include $(wildcard $(ROOT)/dv/unit/*/test.mk)
-include $(ROOT)/dv/tb/test.mk
-include $(filter-out %/test.mk,$(wildcard $(ROOT)/dv/tb/*.mk))
-include $(wildcard $(ROOT)/dv/pymodel/test.mk)
-include $(wildcard $(ROOT)/dv/formal/test.mk)

# Coverage made a simulation about three times slower (117 s against 36 s of CPU for one
# burst scene on the fast top-level build, built with --output-split-cfuncs 1000), so the
# top-level tests and the statistical runs build without it and are left out of make coverage.
# test-chain-rate and test-chain-stop share the BER build, so they write no data either,
# and test-formal-progress runs a proof alone, with no simulation.
COV_OFF_TESTS := tb-% chain-ber chain-ber-seed chain-rate chain-stop acq-measure formal-progress
TB_VFLAGS := $(filter-out $(COV_VFLAGS),$(TB_VFLAGS))
test-tb-%: export TB_COV_DIR =
$(BUILD)/chain/ber/Vplk_chain_ber_tb $(BUILD)/acq-detect/Vtb_acq_detect: COV_VFLAGS :=
test-chain-ber test-chain-ber-seed test-acq-measure: cov_file =

.PHONY: all ci lint elab test list-tests coverage mutants mutants-draw synth pnr gl-netlist gl-reset \
	gl-test clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# One job pool for lint, elaboration, tests, coverage and mutants, the longest chain first
CI_CHECKS := $(addprefix lint-,$(BUILDS)) elab-default elab-fast

ci:
	@$(PYTHON) $(ROOT)/dv/run_tests.py --jobs $(JOBS) --checks "$(CI_CHECKS)" --mutants \
		--mutant-ids "$(MUTANT_IDS)" --coverage "$(COV_TESTS)" $(UNIT_TESTS)

# Verilator -Wall and slang on every shipped build
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* ($(or $(PARAMS_$*),default parameters))"
	@$(VERILATOR) --lint-only -Wall $(RTL_INC) $(RTL_DIR)/lint.vlt -F $(RTL_FLIST) \
		--top-module plk_top $(addprefix -G,$(PARAMS_$*))
	@$(SLANG) -q $(RTL_INC) -F $(RTL_FLIST) --top plk_top $(addprefix -G ,$(PARAMS_$*))

# Yosys reads the whole design as synthesis sees it, with the memory macros as
# black boxes, and finds no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,default fast)

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $* ($(or $(PARAMS_$*),default parameters))"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "\
		read_liberty -lib $(MACRO_LIBS); \
		read_slang $(RTL_INC) -F $(RTL_FLIST) --top plk_top $(addprefix -G ,$(PARAMS_$*)); \
		hierarchy -check -top plk_top; proc; opt_clean; \
		check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: $* clean"

# Self-checking unit and top-level tests, the longest chain of builds and runs first
test:
	@$(PYTHON) $(ROOT)/dv/run_tests.py --jobs $(JOBS) $(UNIT_TESTS)

list-tests:
	@echo $(UNIT_TESTS)

# Line, branch and cover-point coverage of rtl/ merged from the data that make test left
COV_TESTS ?= $(filter-out model model-review pymodel $(COV_OFF_TESTS),$(UNIT_TESTS))

coverage:
	@$(PYTHON) $(ROOT)/dv/coverage/coverage.py --report-only $(COV_TESTS)

# One-line RTL faults applied to copies of the design, every row or the rows in MUTANT_IDS
MUTANT_IDS ?=

mutants:
	@$(PYTHON) $(ROOT)/dv/run_tests.py --jobs $(JOBS) --mutants --mutant-ids "$(MUTANT_IDS)"

mutants-draw:
	@$(PYTHON) $(ROOT)/dv/mutants/mutants.py draw

# Full-size synthesis and timing with the OpenROAD flow, outside CI
synth:
	@$(MAKE) -C $(ROOT)/syn synth

# Layout of every unit, one after another, outside CI
pnr:
	@$(MAKE) -C $(ROOT)/syn pnr

# Gate-level simulation of the fast build, outside CI
IVERILOG ?= iverilog
VVP ?= vvp
GL_DIR := $(ROOT)/dv/gl
GL_OUT := $(BUILD)/gl
GL_NETLIST := $(BUILD)/fast/plk_top.v
GL_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gl-netlist:
	@$(MAKE) -C $(ROOT)/syn fast-netlist

gl-reset: gl-netlist
	@mkdir -p $(GL_OUT)
	@echo "gl-reset: compiling the fast netlist in Icarus"
	@$(IVERILOG) -g2005-sv -o $(GL_OUT)/reset.vvp -s plk_gl_reset_tb $(GL_CELLS) \
		$(GL_DIR)/plk_macro_models.v $(GL_NETLIST) $(GL_DIR)/plk_gl_reset_tb.v
	@$(VVP) -n $(GL_OUT)/reset.vvp | tee $(GL_OUT)/reset.log
	@grep -q "^1 passed, 0 failed$$" $(GL_OUT)/reset.log

# The top-level testbench around the netlist, without the bound checkers,
# which look inside the units. Verilator had not finished reading the 600,000
# instances of the Verilog cell models after 30 minutes, so Yosys first takes
# each cell's function from its Liberty file and flattens the cells into their
# units. plk_top is renamed so that a parameterized wrapper can stand in for it.
# The model is compiled after Verilator exits, which frees the 8.8 GB it holds.
# Its evaluation code is compiled at -O1, and its constructors and reset code,
# which run once but make up nearly half of the C++, at -O0 to keep the compile
# short. The model runs in two threads, because the burst test takes about
# 3.7 million cycles. TB_PLUSARGS asks the testbench for a progress line every
# GL_PROGRESS cycles.
GL_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
GL_UNITS := plk_in plk_chz plk_acq plk_ctx plk_rot plk_mf plk_tim plk_pil plk_cpi plk_llr plk_out plk_reg
GL_TB_SRCS := $(filter-out $(TB_CHECKERS),$(TB_SRCS)) $(GL_DIR)/plk_top_gl.v
GL_BUILD_JOBS ?= 2
GL_THREADS ?= 2
GL_PROGRESS ?= 100000
GL_VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	--x-assign fast --x-initial unique --threads $(GL_THREADS) \
	--top-module plk_tb_top $(RTL_INC) -I$(TB_DIR) -DPLK_GATE_LEVEL $(addprefix -G,$(PARAMS_fast))

$(GL_OUT)/plk_top_netlist.v: $(GL_NETLIST)
	@mkdir -p $(GL_OUT)
	@echo "gl-test: flattening the cells of the fast netlist into its units"
	@TMPDIR=/tmp $(YOSYS) -q -l $(GL_OUT)/flatten.log -p "\
		$(foreach lib,$(GL_LIBS),read_liberty -ignore_miss_func $(lib);) \
		read_liberty -lib $(MACRO_LIBS); \
		read_verilog $(GL_NETLIST); \
		hierarchy -top plk_top; \
		setattr -mod -set keep_hierarchy 1 $(GL_UNITS); \
		flatten -noscopeinfo; \
		opt_clean -purge; \
		rename plk_top plk_top_netlist; \
		write_verilog -noattr $@"

$(GL_OUT)/fast/Vplk_tb_top: $(GL_OUT)/plk_top_netlist.v $(GL_TB_SRCS) $(GL_DIR)/plk_macro_models.v \
		$(TB_MODEL_LIB)
	@mkdir -p $(GL_OUT)/fast
	@echo "gl-test: building the testbench around the fast netlist"
	@$(VERILATOR) $(GL_VFLAGS) --Mdir $(GL_OUT)/fast $(GL_DIR)/plk_macro_models.v \
		$(GL_OUT)/plk_top_netlist.v $(GL_TB_SRCS) -LDFLAGS "$(TB_MODEL_LIB) -lm" \
		> $(GL_OUT)/fast.build.log 2>&1 || { tail -30 $(GL_OUT)/fast.build.log; exit 1; }
	@echo "gl-test: compiling the generated model"
	@$(MAKE) --no-print-directory -C $(GL_OUT)/fast -f Vplk_tb_top.mk -j$(GL_BUILD_JOBS) \
		OPT_FAST=-O1 OPT_SLOW=-O0 \
		>> $(GL_OUT)/fast.build.log 2>&1 || { tail -30 $(GL_OUT)/fast.build.log; exit 1; }

gl-test: gl-netlist
	@$(MAKE) --no-print-directory $(TB_MODEL_LIB) $(GL_OUT)/fast/Vplk_tb_top
	@TB_PLUSARGS=+progress=$(GL_PROGRESS) $(TB_DIR)/plk_tb_run.sh $(GL_OUT) fast:burst:21:12000000

clean:
	rm -rf $(BUILD)

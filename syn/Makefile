# Synthesis, timing and layout through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(abspath $(CURDIR))
BUILD ?= $(abspath $(SYN_DIR)/../build/syn)
PLK_RTL ?= $(abspath $(SYN_DIR)/../rtl)
NUM_CORES ?= 2
SYNTH_JOBS ?= 2

# Largest first, so that two mapping jobs stay busy
UNITS := acq cpi pil ctx reg chz tim mf rot out in llr
UNIT_MODULES := $(addprefix plk_,$(UNITS))

# Run the flow for design $(1) in work area $(2). PLK_RTL_<area> points one
# unit at its own copy of rtl/.
flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk DESIGN_NAME=$(1) PLK_RTL=$(or $(PLK_RTL_$(2)),$(PLK_RTL)) \
	WORK_HOME=$(BUILD)/$(2) NUM_CORES=$(NUM_CORES)
results = $(BUILD)/$(2)/results/asap7/$(1)/base

UNIT_NETLISTS := $(foreach unit,$(UNITS),$(call results,plk_$(unit),$(unit))/1_2_yosys.v)
GLUE_NETLIST := $(call results,plk_top,glue)/1_2_yosys.v

.PHONY: synth netlists units pnr FORCE $(addprefix unit-,$(UNITS))

# Synthesize and time one design up to floorplan
define timed
	@echo "synth: $(1) in $(BUILD)/$(2)"
	@mkdir -p $(BUILD)/$(2)
	$(call flow,$(1),$(2)) synth
	@echo "synth: $(1) floorplan"
	$(call flow,$(1),$(2)) SKIP_REPORT_METRICS=1 $(call results,$(1),$(2))/2_1_floorplan.odb
	@echo "synth: $(1) setup timing"
	$(call flow,$(1),$(2)) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=2_9_timing
endef

# The flat netlist of the whole block does not finish technology mapping in
# an hour, so each unit is mapped on its own and plk_top around black boxes.
# The joined netlist then enters the flow in place of synthesis.
# OpenSTA reads no parameter overrides, so they are cut from the unit
# instances in the plk_top netlist. Every unit is mapped with the defaults.
JOINED := $(BUILD)/top/plk_top_glue.v $(UNIT_NETLISTS)

synth: netlists
	@echo "synth: joining $(words $(UNIT_NETLISTS)) unit netlists under plk_top"
	@mkdir -p $(BUILD)/top
	sed -E -e '/^\s*plk_[a-z]+ #\($$/,/^\s*\) u_[a-z]+ \($$/{s/^(\s*plk_[a-z]+) #\($$/\1/;s/^\s*\) (u_[a-z]+ \()$$/  \1/;/^\s*\./d}' \
		$(GLUE_NETLIST) > $(BUILD)/top/plk_top_glue.v
	PLK_PREPLACE=1 $(call flow,plk_top,top) SYNTH_NETLIST_FILES="$(JOINED)" synth
	@echo "synth: plk_top floorplan"
	PLK_PREPLACE=1 $(call flow,plk_top,top) SYNTH_NETLIST_FILES="$(JOINED)" \
		PRE_FLOORPLAN_TCL=$(SYN_DIR)/floorplan_pre.tcl SKIP_REPORT_METRICS=1 \
		$(call results,plk_top,top)/2_1_floorplan.odb
	@echo "synth: plk_top setup timing"
	$(call flow,plk_top,top) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=2_9_timing \
		PLK_UNITS="$(UNIT_MODULES)"

netlists:
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) $(UNIT_NETLISTS) $(GLUE_NETLIST)

# Map one unit, leaving the flow to decide whether its sources changed
define unit_netlist
$(call results,plk_$(1),$(1))/1_2_yosys.v: FORCE
	@echo "synth: mapping plk_$(1) on its own"
	@mkdir -p $(BUILD)/$(1)
	$$(call flow,plk_$(1),$(1)) $$@
	@echo "synth: plk_$(1) mapped"
endef
$(foreach unit,$(UNITS),$(eval $(call unit_netlist,$(unit))))

$(GLUE_NETLIST): FORCE
	@echo "synth: mapping plk_top around the unit black boxes"
	@mkdir -p $(BUILD)/glue
	$(call flow,plk_top,glue) SYNTH_BLACKBOXES="$(UNIT_MODULES)" $@

FORCE:

units: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	$(call timed,plk_$*,$*)

# Lay out one unit at a time, because the whole block is far past 40,000 cells
DESIGN ?= plk_in
pnr:
	@mkdir -p $(BUILD)/pnr-$(DESIGN)
	$(call flow,$(DESIGN),pnr-$(DESIGN))
	@echo "pnr: reports in $(BUILD)/pnr-$(DESIGN)/reports"

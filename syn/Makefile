# Synthesis, timing and layout through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(abspath $(CURDIR))
BUILD ?= $(abspath $(SYN_DIR)/../build/syn)
PLK_RTL ?= $(abspath $(SYN_DIR)/../rtl)
NUM_CORES ?= 4

UNITS := in chz acq ctx rot mf tim pil cpi llr out reg

# Run the flow for design $(1) in work area $(2)
flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk DESIGN_NAME=$(1) PLK_RTL=$(PLK_RTL) \
	WORK_HOME=$(BUILD)/$(2) NUM_CORES=$(NUM_CORES)
results = $(BUILD)/$(2)/results/asap7/$(1)/base

.PHONY: synth units pnr $(addprefix unit-,$(UNITS))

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

synth:
	$(call timed,plk_top,top)

units: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	$(call timed,plk_$*,$*)

# Lay out one unit at a time, because the whole block is far past 40,000 cells
DESIGN ?= plk_in
pnr:
	@mkdir -p $(BUILD)/pnr-$(DESIGN)
	$(call flow,$(DESIGN),pnr-$(DESIGN))
	@echo "pnr: reports in $(BUILD)/pnr-$(DESIGN)/reports"

# Synthesis, timing and layout through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(abspath $(CURDIR))
BUILD ?= $(abspath $(SYN_DIR)/../build/syn)
PLK_RTL ?= $(abspath $(SYN_DIR)/../rtl)
NUM_CORES ?= 2
SYNTH_JOBS ?= 2
PYTHON ?= python3

# Largest first, so that two mapping jobs stay busy
UNITS := acq cpi pil ctx reg chz tim mf rot out in llr
UNIT_MODULES := $(addprefix plk_,$(UNITS))

# Parameter sets, given to the flow as Tcl dictionaries
PARAMS_fast := NUM_CH 16 NUM_CTX 8 ACQ_N 256 MAX_PILOT_SPACING 128
PARAMS_ch16 := NUM_CH 16

# Run the flow for design $(1) in work area $(2), with parameter set $(3) if
# given. PLK_RTL_<area> points one unit at its own copy of rtl/.
flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk DESIGN_NAME=$(1) PLK_RTL=$(or $(PLK_RTL_$(2)),$(PLK_RTL)) \
	WORK_HOME=$(BUILD)/$(2) NUM_CORES=$(NUM_CORES) \
	$(if $(3),VERILOG_TOP_PARAMS="$(PARAMS_$(3))")
results = $(BUILD)/$(2)/results/asap7/$(1)/base
reports = $(BUILD)/$(2)/reports/asap7/$(1)/base

UNIT_NETLISTS := $(foreach unit,$(UNITS),$(call results,plk_$(unit),$(unit))/1_2_yosys.v)
GLUE_NETLIST := $(call results,plk_top,glue)/1_2_yosys.v
FAST_NETLISTS := $(foreach unit,$(UNITS),$(call results,plk_$(unit),fast/$(unit))/1_2_yosys.v)
FAST_GLUE := $(call results,plk_top,fast/glue)/1_2_yosys.v

.PHONY: synth netlists fast-netlist units pnr pnr-report FORCE $(addprefix unit-,$(UNITS))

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
# instances in the plk_top netlist. Every unit is mapped with the parameters
# of plk_top.
strip_params = sed -E -e '/^\s*plk_[a-z]+ \#\($$/,/^\s*\) u_[a-z]+ \($$/{s/^(\s*plk_[a-z]+) \#\($$/\1/;s/^\s*\) (u_[a-z]+ \()$$/  \1/;/^\s*\./d}'
JOINED := $(BUILD)/top/plk_top_glue.v $(UNIT_NETLISTS)

synth: netlists
	@echo "synth: joining $(words $(UNIT_NETLISTS)) unit netlists under plk_top"
	@mkdir -p $(BUILD)/top
	$(strip_params) $(GLUE_NETLIST) > $(BUILD)/top/plk_top_glue.v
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

# Join the fast build (NUM_CH 16, NUM_CTX 8, ACQ_N 256, MAX_PILOT_SPACING 128)
# for gate-level simulation
fast-netlist:
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) $(FAST_NETLISTS) $(FAST_GLUE)
	@echo "synth: joining the fast build under plk_top"
	$(strip_params) $(FAST_GLUE) > $(BUILD)/fast/plk_top.v.tmp
	cat $(FAST_NETLISTS) >> $(BUILD)/fast/plk_top.v.tmp
	@cmp -s $(BUILD)/fast/plk_top.v.tmp $(BUILD)/fast/plk_top.v && rm $(BUILD)/fast/plk_top.v.tmp || \
		mv $(BUILD)/fast/plk_top.v.tmp $(BUILD)/fast/plk_top.v
	@echo "synth: fast netlist in $(BUILD)/fast/plk_top.v"

# Map one unit in area $(2) with parameter set $(3), leaving the flow to
# decide whether its sources changed
define unit_netlist
$(call results,plk_$(1),$(2))/1_2_yosys.v: FORCE
	@echo "synth: mapping plk_$(1) on its own$(if $(3), with the $(3) parameters)"
	@mkdir -p $(BUILD)/$(2)
	$$(call flow,plk_$(1),$(2),$(3)) $$@
	@echo "synth: plk_$(1) mapped"
endef
$(foreach unit,$(UNITS),$(eval $(call unit_netlist,$(unit),$(unit))))
$(foreach unit,$(UNITS),$(eval $(call unit_netlist,$(unit),fast/$(unit),fast)))

$(GLUE_NETLIST): FORCE
	@echo "synth: mapping plk_top around the unit black boxes"
	@mkdir -p $(BUILD)/glue
	$(call flow,plk_top,glue) SYNTH_BLACKBOXES="$(UNIT_MODULES)" $@

$(FAST_GLUE): FORCE
	@echo "synth: mapping the fast plk_top around the unit black boxes"
	@mkdir -p $(BUILD)/fast/glue
	$(call flow,plk_top,fast/glue,fast) SYNTH_BLACKBOXES="$(UNIT_MODULES)" $@

FORCE:

units: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	$(call timed,plk_$*,$*)

# Layout jobs, one unit after another. A job is a design and, after a dash,
# the parameter set it is built with. Units of at most 40,000 cells are laid
# out whole. plk_ctx, plk_reg and plk_cpi shrink below that with the fast
# parameters. plk_chz, plk_acq and plk_pil do not, because their smaller
# arrays fall under the macro limit and turn into flip-flops, so their
# submodules are laid out instead, plk_acq_fft with ACQ_N 256.
PNR_JOBS ?= plk_in plk_llr plk_out plk_rot plk_mf plk_tim plk_ctx-fast plk_reg-fast plk_cpi-fast \
	plk_chz_pfb plk_chz_fft plk_chz_ring plk_acq_reader plk_acq_dechirp plk_acq_spec \
	plk_acq_release plk_acq_fft-fast plk_acq_cand plk_pil_est
job_design = $(word 1,$(subst -, ,$(1)))
job_params = $(word 2,$(subst -, ,$(1)))

pnr:
	@echo "pnr: jobs $(PNR_JOBS)"
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_JOBS)); status=$$?; \
	$(MAKE) --no-print-directory pnr-report && exit $$status

# Run the whole flow on one job, then time the routed layout at both corners
pnr-%:
	@echo "pnr: $(call job_design,$*)$(if $(call job_params,$*), with the $(call job_params,$*) parameters) in $(BUILD)/pnr-$*"
	@mkdir -p $(BUILD)/pnr-$*
	$(call flow,$(call job_design,$*),pnr-$*,$(call job_params,$*))
	@echo "pnr: $* sign-off timing"
	$(call flow,$(call job_design,$*),pnr-$*,$(call job_params,$*)) run \
		RUN_SCRIPT=$(SYN_DIR)/pnr_signoff.tcl RUN_LOG_NAME_STEM=6_signoff
	@echo "pnr: reports in $(call reports,$(call job_design,$*),pnr-$*)"

pnr-report:
	@$(PYTHON) $(SYN_DIR)/pnr_report.py --build $(BUILD) $(PNR_JOBS)

# Formal proofs, and the same properties in a random Verilator run

UNIT_TESTS += formal formal-progress

FORMAL_DIR := $(ROOT)/dv/formal
FORMAL_BUILD := $(BUILD)/formal
SBY ?= sby
FORMAL_JOBS ?= 2
VERILATOR ?= verilator
RTL_INC ?= -I$(RTL_DIR)/include -I$(RTL_DIR)/common
include $(ROOT)/dv/coverage/coverage.mk

# Proof runs as harness:task, longest first, each with its time limit in seconds
FORMAL_RUNS := ctx:progress_inv out:progress ctx:pair_prove ctx:start ctx:system out:bmc out:prove \
	ctx:prove ctx:arbiter reg:prove ring:prove
FORMAL_LIMIT ?= 120
FORMAL_LIMIT_out_progress := 660
FORMAL_LIMIT_ctx_progress_inv := 600
FORMAL_LIMIT_ctx_progress := 600
FORMAL_LIMIT_ctx_pair_prove := 200
FORMAL_LIMIT_ctx_start := 150
FORMAL_LIMIT_ctx_system := 200
FORMAL_LIMIT_ctx_arbiter := 60
FORMAL_LIMIT_reg_prove := 60
FORMAL_LIMIT_ring_prove := 60

FORMAL_SIM_SRCS := $(RTL_DIR)/plk_reg.v $(RTL_DIR)/plk_ctx.v $(RTL_DIR)/plk_ctx_row.v \
	$(RTL_DIR)/plk_ctx_hist.v $(RTL_DIR)/plk_out.v $(RTL_DIR)/common/plk_ram_sp.v \
	$(RTL_DIR)/common/plk_ram_1r1w.v $(FORMAL_DIR)/plk_formal_props.sv \
	$(FORMAL_DIR)/plk_fv_reg.sv $(FORMAL_DIR)/plk_fv_ctx.sv $(FORMAL_DIR)/plk_fv_out.sv \
	$(FORMAL_DIR)/tb_plk_fv.sv

$(FORMAL_BUILD)/sim/Vtb_plk_fv: $(FORMAL_DIR)/plk_fv_out_inv.svh

$(FORMAL_BUILD)/sim/Vtb_plk_fv: $(FORMAL_SIM_SRCS)
	@mkdir -p $(@D)
	@echo "formal: building the property run in $(@D)"
	@$(VERILATOR) --binary -j 2 --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --x-assign unique \
		--x-initial unique +define+PLK_FV_PROGRESS +define+PLK_FV_ARBITER $(COV_VFLAGS) $(RTL_INC) \
		-I$(FORMAL_DIR) --top-module tb_plk_fv --Mdir $(@D) -o Vtb_plk_fv \
		$(VL_OPT_LONG) $(FORMAL_SIM_SRCS) >$(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

.PHONY: test-formal formal-sim formal-restarts formal-aimed formal-proofs
test-formal:
	@$(MAKE) --no-print-directory -f $(FORMAL_DIR)/test.mk -j $(FORMAL_JOBS) ROOT=$(ROOT) RTL_DIR=$(RTL_DIR) \
		BUILD=$(BUILD) formal-sim formal-restarts formal-aimed formal-proofs
	@pass=0; fail=0; \
	for run in sim restarts aimed $(FORMAL_RUNS); do \
		name=$$(echo $$run | tr : _); \
		result=$$(cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo "DID NOT RUN"); \
		echo "formal: $$run $$result"; \
		if [ "$$result" = "PASS" ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Random run with every property bound, records PASS only on a clean exit
formal-sim: $(FORMAL_BUILD)/sim/Vtb_plk_fv
	@rm -f $(FORMAL_BUILD)/sim.result
	@echo "formal: running the property run"
	@if $(FORMAL_BUILD)/sim/Vtb_plk_fv +verilator+rand+reset+2 +verilator+seed+3 \
		$(call cov_file,$(FORMAL_BUILD)/sim/coverage.dat); then \
		echo PASS >$(FORMAL_BUILD)/sim.result; else echo FAIL >$(FORMAL_BUILD)/sim.result; fi

# The same run with every closed id freed at once and a confirmation in every cycle
formal-restarts: $(FORMAL_BUILD)/sim/Vtb_plk_fv
	@rm -f $(FORMAL_BUILD)/restarts.result
	@echo "formal: running the property run with quick restarts"
	@if $(FORMAL_BUILD)/sim/Vtb_plk_fv +verilator+rand+reset+2 +verilator+seed+3 +aim_restarts \
		$(call cov_file,$(FORMAL_BUILD)/restarts/coverage.dat); then \
		echo PASS >$(FORMAL_BUILD)/restarts.result; else echo FAIL >$(FORMAL_BUILD)/restarts.result; fi

# The same run with end and loss reports aimed at the issue stage
formal-aimed: $(FORMAL_BUILD)/sim/Vtb_plk_fv
	@rm -f $(FORMAL_BUILD)/aimed.result
	@echo "formal: running the property run with aimed reports"
	@if $(FORMAL_BUILD)/sim/Vtb_plk_fv +verilator+rand+reset+2 +verilator+seed+3 +aim_reports \
		$(call cov_file,$(FORMAL_BUILD)/aimed/coverage.dat); then \
		echo PASS >$(FORMAL_BUILD)/aimed.result; else echo FAIL >$(FORMAL_BUILD)/aimed.result; fi

# Each proof writes the status that sby reports, a time-out counts as a failure
formal-proofs: $(addprefix formal-run-,$(subst :,_,$(FORMAL_RUNS)))

formal-run-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/$*.result
	@harness=$$(echo $* | cut -d_ -f1); task=$$(echo $* | cut -d_ -f2-); \
	echo "formal: starting $$harness $$task"; \
	cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(or $(FORMAL_LIMIT_$*),$(FORMAL_LIMIT)) $(SBY) -f -d $(FORMAL_BUILD)/$* \
		plk_fv_$$harness.sby $$task >$(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$(head -n 1 $(FORMAL_BUILD)/$*/status 2>/dev/null | cut -d' ' -f1); \
	echo "$${status:-TIMEOUT}" >$(FORMAL_BUILD)/$*.result; \
	echo "formal: $$harness $$task $${status:-TIMEOUT}"; \
	grep -h "summary: *\(failed assertion\|counterexample\)" $(FORMAL_BUILD)/$*.log || true

# Token and CLOSE progress, which assumes the invariants that test-formal proves
.PHONY: test-formal-progress
test-formal-progress:
	@$(MAKE) --no-print-directory -f $(FORMAL_DIR)/test.mk ROOT=$(ROOT) RTL_DIR=$(RTL_DIR) \
		BUILD=$(BUILD) formal-run-ctx_progress
	@result=$$(cat $(FORMAL_BUILD)/ctx_progress.result 2>/dev/null || echo "DID NOT RUN"); \
	echo "formal: ctx:progress $$result"; \
	[ "$$result" = "PASS" ]

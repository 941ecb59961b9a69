# Rotator, matched filter and timing stage against the reference model

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += rot rot-ctx8

ROT_TEST_RTL := $(addprefix $(RTL_DIR)/,plk_rot.v plk_rot_hb.v plk_rot_sin.v plk_rot_tok_delay.v \
	plk_mf.v plk_mf_taps.v plk_tim.v plk_tim_farrow.v plk_tim_cordic.v common/plk_ram_1r1w.v)
ROT_TEST_CHK := $(addprefix $(ROOT)/dv/checkers/,plk_rot_chk.sv plk_mf_chk.sv plk_tim_chk.sv)
ROT_TEST_TB := $(ROOT)/dv/unit/rot/plk_rot_tb.sv
ROT_TEST_INC := $(wildcard $(ROOT)/dv/unit/chain/plk_chain_*.svh)

# Build and run rule for one context count: name, NUM_CTX
define ROT_TEST_RULES
$(BUILD)/$(1)/Vplk_rot_tb: $(ROT_TEST_RTL) $(ROT_TEST_CHK) $(ROT_TEST_TB) $(ROT_TEST_INC) $(PLK_MODEL_PKG) $(PLK_MODEL_LIB)
	@mkdir -p $(BUILD)/$(1)
	@echo "building plk_rot_tb with NUM_CTX=$(2)"
	@$(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) --Mdir $(BUILD)/$(1) \
		--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
		$(COV_VFLAGS) $(RTL_INC) -I$(ROOT)/dv/unit/chain --top-module plk_rot_tb -GNUM_CTX=$(2) \
		$(PLK_MODEL_PKG) $(ROT_TEST_RTL) $(ROT_TEST_CHK) $(ROT_TEST_TB) $(PLK_MODEL_LIB) \
		-LDFLAGS -lm $(VL_OPT_UNIT) --output-split 4000 >$(BUILD)/$(1)/build.log 2>&1 || (cat $(BUILD)/$(1)/build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/Vplk_rot_tb
	$(BUILD)/$(1)/Vplk_rot_tb +verilator+rand+reset+2 +verilator+seed+7 \
		+slip_case=$(ROOT)/dv/tests/cases/tim_slip_burst.hex $(call cov_file,$(BUILD)/$(1)/coverage.dat)
endef

$(eval $(call ROT_TEST_RULES,rot,64))
$(eval $(call ROT_TEST_RULES,rot-ctx8,8))

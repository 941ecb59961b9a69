# Register file unit test, default build and a 16-channel build with short pilot spacing

UNIT_TESTS += reg

REG_TB_SRC := $(ROOT)/dv/unit/reg/tb_plk_reg.sv $(RTL_DIR)/plk_reg.v \
	$(ROOT)/dv/checkers/plk_reg_chk.sv
REG_TB_FLAGS := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -I$(RTL_DIR)/include -I$(RTL_DIR)/common \
	--top-module tb_plk_reg
REG_PARAMS_ch32 := -GSEED=1
REG_PARAMS_ch16 := -GNUM_CH=16 -GMAX_PILOT_SPACING=128 -GSEED=7

$(BUILD)/reg/%/Vtb_plk_reg: $(REG_TB_SRC)
	@mkdir -p $(BUILD)/reg/$*
	@echo "test-reg: building $*"
	@$(VERILATOR) $(REG_TB_FLAGS) $(COV_VFLAGS) $(REG_PARAMS_$*) --Mdir $(BUILD)/reg/$* $(REG_TB_SRC) \
		>$(BUILD)/reg/$*/build.log 2>&1 || { tail -40 $(BUILD)/reg/$*/build.log; exit 1; }

.PHONY: test-reg
test-reg:
	@$(MAKE) --no-print-directory -j 2 $(BUILD)/reg/ch32/Vtb_plk_reg $(BUILD)/reg/ch16/Vtb_plk_reg
	@echo "test-reg: 32 channels"
	@$(BUILD)/reg/ch32/Vtb_plk_reg +verilator+rand+reset+2 +verilator+seed+11 $(call cov_file,$(BUILD)/reg/ch32/coverage.dat)
	@echo "test-reg: 16 channels, pilot spacing up to 128"
	@$(BUILD)/reg/ch16/Vtb_plk_reg +verilator+rand+reset+2 +verilator+seed+12 $(call cov_file,$(BUILD)/reg/ch16/coverage.dat)

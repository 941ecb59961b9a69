# Ingest unit test

UNIT_TESTS += in

IN_TB_SRC := $(ROOT)/dv/unit/in/tb_plk_in.sv $(RTL_DIR)/plk_in.v $(ROOT)/dv/checkers/plk_in_chk.sv
IN_TB_FLAGS := --binary --timing --assert -j 4 -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -I$(RTL_DIR)/include -I$(RTL_DIR)/common \
	--top-module tb_plk_in

$(BUILD)/in/Vtb_plk_in: $(IN_TB_SRC)
	@mkdir -p $(BUILD)/in
	@echo "test-in: building"
	@$(VERILATOR) $(IN_TB_FLAGS) $(COV_VFLAGS) -GSEED=3 --Mdir $(BUILD)/in $(IN_TB_SRC) \
		>$(BUILD)/in/build.log 2>&1 || { tail -40 $(BUILD)/in/build.log; exit 1; }

.PHONY: test-in
test-in: $(BUILD)/in/Vtb_plk_in
	@$(BUILD)/in/Vtb_plk_in +verilator+rand+reset+2 +verilator+seed+21 $(call cov_file,$(BUILD)/in/coverage.dat)

# Record output unit test

UNIT_TESTS += out

OUT_TB := $(ROOT)/dv/unit/out/tb_out.sv
OUT_SRCS := $(RTL_DIR)/plk_out.v $(RTL_DIR)/common/plk_ram_sp.v $(RTL_DIR)/common/plk_ram_1r1w.v \
	$(ROOT)/dv/checkers/plk_out_chk.sv $(OUT_TB)
OUT_CONFIGS := ctx8 ctx64
OUT_PARAMS_ctx8 := -GNUM_CTX=8 -GSEED=11
OUT_PARAMS_ctx64 := -GNUM_CTX=64 -GSEED=12

$(BUILD)/out/%/Vtb_out: $(OUT_SRCS)
	@mkdir -p $(@D)
	@echo "out: building $*"
	@$(VERILATOR) --binary -j $(JOBS) --output-split 4000 --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps --x-assign unique --x-initial unique \
		$(COV_VFLAGS) $(RTL_INC) --top-module tb_out --Mdir $(@D) -o Vtb_out $(OUT_PARAMS_$*) \
		$(VL_OPT_UNIT) $(OUT_SRCS) >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

.PHONY: test-out
test-out:
	@$(MAKE) --no-print-directory -j2 $(addprefix $(BUILD)/out/,$(addsuffix /Vtb_out,$(OUT_CONFIGS)))
	@for cfg in $(OUT_CONFIGS); do \
		echo "out: running $$cfg"; \
		$(BUILD)/out/$$cfg/Vtb_out +verilator+rand+reset+2 +verilator+seed+7 \
			$(call cov_file,$(BUILD)/out/$$cfg/coverage.dat) || exit 1; \
	done

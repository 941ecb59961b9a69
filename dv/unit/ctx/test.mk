# Context manager unit test

UNIT_TESTS += ctx

CTX_TB := $(ROOT)/dv/unit/ctx/tb_ctx.sv
CTX_SRCS := $(RTL_DIR)/plk_ctx.v $(RTL_DIR)/plk_ctx_hist.v $(RTL_DIR)/plk_ctx_row.v $(RTL_DIR)/common/plk_ram_1r1w.v \
	$(ROOT)/dv/checkers/plk_ctx_chk.sv $(CTX_TB)
CTX_CONFIGS := ctx8 ctx64
CTX_PARAMS_ctx8 := -GNUM_CH=16 -GNUM_CTX=8 -GSEED=21
CTX_PARAMS_ctx64 := -GNUM_CH=32 -GNUM_CTX=64 -GSEED=22

$(BUILD)/ctx/%/Vtb_ctx: $(CTX_SRCS)
	@mkdir -p $(@D)
	@echo "ctx: building $*"
	@$(VERILATOR) --binary -j $(JOBS) --output-split 4000 --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
		--x-assign unique --x-initial unique $(COV_VFLAGS) $(RTL_INC) --top-module tb_ctx --Mdir $(@D) \
		-o Vtb_ctx $(CTX_PARAMS_$*) $(VL_OPT_UNIT) $(CTX_SRCS) >$(@D)/build.log 2>&1 || \
		(cat $(@D)/build.log; exit 1)

.PHONY: test-ctx
test-ctx:
	@$(MAKE) --no-print-directory -j2 $(addprefix $(BUILD)/ctx/,$(addsuffix /Vtb_ctx,$(CTX_CONFIGS)))
	@for cfg in $(CTX_CONFIGS); do \
		echo "ctx: running $$cfg"; \
		$(BUILD)/ctx/$$cfg/Vtb_ctx +verilator+rand+reset+2 +verilator+seed+5 \
			$(call cov_file,$(BUILD)/ctx/$$cfg/coverage.dat) || exit 1; \
	done

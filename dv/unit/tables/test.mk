# Constant tables of the pilot and soft-bit stages against the formulas of their chapters

UNIT_TESTS += tables

TABLES_SRC := $(RTL_DIR)/plk_pil_rec.v $(RTL_DIR)/plk_llr_recip.v $(RTL_DIR)/plk_llr_log.v \
	$(ROOT)/dv/unit/tables/tb_tables.sv

$(BUILD)/tables/Vtb_tables: $(TABLES_SRC)
	@mkdir -p $(@D)
	@echo "tables: building"
	@$(VERILATOR) --binary --timing -O1 -j 2 -Wno-fatal -Wno-lint -Wno-style $(COV_VFLAGS) \
		--top-module tb_tables --Mdir $(@D) $(TABLES_SRC) >$(@D)/build.log 2>&1 || \
		{ tail -40 $(@D)/build.log; exit 1; }

.PHONY: test-tables
test-tables: $(BUILD)/tables/Vtb_tables
	@$(BUILD)/tables/Vtb_tables $(call cov_file,$(BUILD)/tables/coverage.dat)

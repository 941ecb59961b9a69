# Pilot, interpolator and soft-bit stages against the reference model, at two sizes

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += pil pil-small

PIL_TEST_RTL := $(addprefix $(RTL_DIR)/,plk_pil.v plk_pil_est.v plk_pil_cordic.v plk_pil_mul.v \
	plk_pil_rec.v plk_cpi.v plk_cpi_buf.v plk_cpi_rot.v plk_llr.v plk_llr_recip.v plk_llr_log.v \
	common/plk_ram_1r1w.v common/plk_ram_sp.v)
PIL_TEST_CHK := $(addprefix $(ROOT)/dv/checkers/,plk_pil_chk.sv plk_cpi_chk.sv plk_llr_chk.sv)
PIL_TEST_TB := $(ROOT)/dv/unit/pil/plk_pil_tb.sv
PIL_TEST_INC := $(wildcard $(ROOT)/dv/unit/chain/plk_chain_*.svh)

# One build: name, contexts, largest pilot spacing, seed
define PIL_BUILD
$(BUILD)/$(1)/Vplk_pil_tb: $(PIL_TEST_RTL) $(PIL_TEST_CHK) $(PIL_TEST_TB) $(PIL_TEST_INC) $(PLK_MODEL_PKG) $(PLK_MODEL_LIB)
	@mkdir -p $(BUILD)/$(1)
	@echo "building plk_pil_tb for $(1)"
	@$(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) $(COV_VFLAGS) --Mdir $(BUILD)/$(1) \
		--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --output-split-cfuncs 2000 \
		$(RTL_INC) -I$(ROOT)/dv/unit/chain --top-module plk_pil_tb -GNUM_CTX=$(2) -GMAX_PILOT_SPACING=$(3) \
		$(PLK_MODEL_PKG) $(PIL_TEST_RTL) $(PIL_TEST_CHK) $(PIL_TEST_TB) $(PLK_MODEL_LIB) \
		-LDFLAGS -lm $(VL_OPT_UNIT) >$(BUILD)/$(1)/build.log 2>&1 || (cat $(BUILD)/$(1)/build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/Vplk_pil_tb
	$(BUILD)/$(1)/Vplk_pil_tb +verilator+rand+reset+2 +verilator+seed+$(4) $(call cov_file,$(BUILD)/$(1)/coverage.dat)
endef

$(eval $(call PIL_BUILD,pil,64,512,3))
$(eval $(call PIL_BUILD,pil-small,8,128,9))

# Channelizer unit tests at 32 and 16 channels and with the deeper ring

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += chz chz16 chz_acq1024

CHZ_DIR := $(ROOT)/dv/unit/chz
CHZ_RTL := $(RTL_DIR)/common/plk_ram_sp.v $(RTL_DIR)/common/plk_ram_1r1w.v \
	$(RTL_DIR)/plk_chz_round.v $(RTL_DIR)/plk_chz_pfb.v $(RTL_DIR)/plk_chz_fft.v \
	$(RTL_DIR)/plk_chz_ring.v $(RTL_DIR)/plk_chz.v $(ROOT)/dv/checkers/plk_chz_chk.sv
CHZ_SRC := $(CHZ_DIR)/tb_chz.cpp $(CHZ_DIR)/chz_ref.h $(CHZ_DIR)/test.mk

# Build one configuration: name, channel count, seed, ACQ_N
define CHZ_BUILD
$(BUILD)/$(1)/Vplk_chz: $(CHZ_RTL) $(CHZ_SRC) $(PLK_MODEL_LIB)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique -O2 $(COV_VFLAGS) \
		$(RTL_INC) --Mdir $(BUILD)/$(1) --top-module plk_chz -GNUM_CH=$(2) -GACQ_N=$(4) \
		$(VL_OPT_UNIT) -CFLAGS "-DTB_NUM_CH=$(2) -DTB_ACQ_N=$(4) -I$(CHZ_DIR) $(PLK_MODEL_INC)" -LDFLAGS -lm \
		$(CHZ_RTL) $(CHZ_DIR)/tb_chz.cpp $(PLK_MODEL_LIB) >$(BUILD)/$(1)/build.log 2>&1 || \
		(cat $(BUILD)/$(1)/build.log; exit 1)
	@touch $$@

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/Vplk_chz
	cd $(BUILD)/$(1) && ./Vplk_chz +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3)
endef

$(eval $(call CHZ_BUILD,chz,32,7,512))
$(eval $(call CHZ_BUILD,chz16,16,11,256))
$(eval $(call CHZ_BUILD,chz_acq1024,32,13,1024))

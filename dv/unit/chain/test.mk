# Demodulation chain, plk_rot to plk_llr, against the reference model

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += chain

CHAIN_TEST_DIR := $(BUILD)/chain
CHAIN_TEST_RTL := $(addprefix $(RTL_DIR)/,plk_rot.v plk_rot_hb.v plk_rot_sin.v plk_rot_tok_delay.v \
	plk_mf.v plk_mf_taps.v plk_tim.v plk_tim_farrow.v plk_tim_cordic.v \
	plk_pil.v plk_pil_est.v plk_pil_cordic.v plk_pil_mul.v plk_pil_rec.v \
	plk_cpi.v plk_cpi_buf.v plk_cpi_rot.v plk_llr.v plk_llr_recip.v plk_llr_log.v common/plk_ram_1r1w.v \
	common/plk_ram_sp.v)
CHAIN_TEST_CHK := $(wildcard $(addprefix $(ROOT)/dv/checkers/,plk_rot_chk.sv plk_mf_chk.sv plk_grid_chk.sv \
	plk_tim_chk.sv plk_pil_chk.sv plk_cpi_chk.sv plk_llr_chk.sv))
CHAIN_TEST_TB := $(ROOT)/dv/unit/chain/plk_chain_tb.sv
CHAIN_TEST_INC := $(wildcard $(ROOT)/dv/unit/chain/plk_chain_*.svh)

$(CHAIN_TEST_DIR)/Vplk_chain_tb: $(CHAIN_TEST_RTL) $(CHAIN_TEST_CHK) $(CHAIN_TEST_TB) $(CHAIN_TEST_INC) $(PLK_MODEL_PKG) $(PLK_MODEL_LIB)
	@mkdir -p $(CHAIN_TEST_DIR)
	@echo "building plk_chain_tb"
	@$(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) $(COV_VFLAGS) --Mdir $(CHAIN_TEST_DIR) \
		--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --output-split-cfuncs 2000 \
		$(RTL_INC) -I$(ROOT)/dv/unit/chain --top-module plk_chain_tb \
		$(PLK_MODEL_PKG) $(CHAIN_TEST_RTL) $(CHAIN_TEST_CHK) $(CHAIN_TEST_TB) $(PLK_MODEL_LIB) \
		-LDFLAGS -lm $(VL_OPT_UNIT) >$(CHAIN_TEST_DIR)/build.log 2>&1 || (cat $(CHAIN_TEST_DIR)/build.log; exit 1)

.PHONY: test-chain
test-chain: $(CHAIN_TEST_DIR)/Vplk_chain_tb
	$(CHAIN_TEST_DIR)/Vplk_chain_tb +verilator+rand+reset+2 +verilator+seed+5 \
		$(call cov_file,$(CHAIN_TEST_DIR)/coverage.dat)

# Demodulation BER target through the RTL, every token checked against the model
UNIT_TESTS += chain-ber

CHAIN_BER_TB := $(ROOT)/dv/unit/chain/plk_chain_ber_tb.sv
CHAIN_BER_C := $(ROOT)/dv/unit/chain/chain_ber.c
CHAIN_BER_EBN0 := 7.39

$(CHAIN_TEST_DIR)/chain_ber_dpi.o: $(CHAIN_BER_C) $(PLK_MODEL_HDRS)
	@mkdir -p $(CHAIN_TEST_DIR)
	gcc -O2 -std=c11 -Wall -Wextra -D_DEFAULT_SOURCE $(PLK_MODEL_INC) -c $< -o $@

$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb: $(CHAIN_TEST_RTL) $(CHAIN_TEST_CHK) $(CHAIN_BER_TB) $(CHAIN_TEST_INC) \
		$(CHAIN_TEST_DIR)/chain_ber_dpi.o $(PLK_MODEL_LIB)
	@mkdir -p $(CHAIN_TEST_DIR)/ber
	@echo "building plk_chain_ber_tb"
	@$(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) $(COV_VFLAGS) --Mdir $(CHAIN_TEST_DIR)/ber \
		--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --output-split-cfuncs 2000 \
		$(RTL_INC) -I$(ROOT)/dv/unit/chain --top-module plk_chain_ber_tb $(CHAIN_TEST_RTL) $(CHAIN_TEST_CHK) $(CHAIN_BER_TB) \
		-LDFLAGS "$(CHAIN_TEST_DIR)/chain_ber_dpi.o $(PLK_MODEL_LIB) -lm" $(VL_OPT_LONG) \
		>$(CHAIN_TEST_DIR)/ber/build.log 2>&1 || (cat $(CHAIN_TEST_DIR)/ber/build.log; exit 1)

.PHONY: test-chain-ber chain-ber-model chain-ber-sweep
test-chain-ber: $(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb
	$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+9 \
		+ebn0=$(CHAIN_BER_EBN0) +symbols=300000 +slots=21 +seed=1 $(call cov_file,$(BUILD)/chain-ber/coverage.dat)

# Seed 2 at 0.5 dB below the operating point, whose fourth burst once took the wrong carrier branch at block 1
UNIT_TESTS += chain-ber-seed

.PHONY: test-chain-ber-seed
test-chain-ber-seed: $(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb
	$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+10 \
		+ebn0=6.89 +symbols=8192 +slots=4 +seed=2 +max_burst_errors=64 \
		$(call cov_file,$(BUILD)/chain-ber-seed/coverage.dat)

# Applied rate at every symbol rate with pilot spacings of 32 and 128, at the BER target's Eb/N0.
# Each case is rate code, spacing and pilot length, so both pilot lengths meet every rate and spacing.
UNIT_TESTS += chain-rate

CHAIN_RATE_CASES := 0:32:8 0:128:16 1:32:16 1:128:8 2:32:8 2:128:16 3:32:16 3:128:8

.PHONY: test-chain-rate
test-chain-rate: $(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb
	@failed=0; for case in $(CHAIN_RATE_CASES); do \
		IFS=: read -r rate spacing pilots <<<"$$case"; \
		$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+11 \
			+ebn0=$(CHAIN_BER_EBN0) +symbols=8192 +slots=4 +seed=$$((rate * 1000 + spacing)) \
			+rate_code=$$rate +spacing=$$spacing +pilot_len=$$pilots +check_rate \
			$(call cov_file,$(BUILD)/chain-rate/coverage-$$rate-$$spacing.dat) || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "test-chain-rate: at least one case failed"; fi; exit $$failed

# Bursts that stop transmitting mid-payload at every symbol rate, each ended by loss of lock
UNIT_TESTS += chain-stop

CHAIN_STOP_BOUND := 4

.PHONY: test-chain-stop
test-chain-stop: $(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb
	@failed=0; for rate in 0 1 2 3; do \
		$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+12 \
			+ebn0=$(CHAIN_BER_EBN0) +symbols=32768 +slots=8 +seed=$$((rate + 31)) \
			+rate_code=$$rate +pilot_len=$$((16 - 8 * (rate & 1))) +spacing=64 +stop +lock_bound=$(CHAIN_STOP_BOUND) \
			$(call cov_file,$(BUILD)/chain-stop/coverage-$$rate.dat) || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "test-chain-stop: at least one rate failed"; fi; exit $$failed

# The same bursts in the reference model alone
$(CHAIN_TEST_DIR)/chain_ber: $(CHAIN_BER_C) $(PLK_MODEL_LIB)
	@mkdir -p $(CHAIN_TEST_DIR)
	gcc -O2 -std=c11 -Wall -Wextra -D_DEFAULT_SOURCE -DCHAIN_BER_MAIN $(PLK_MODEL_INC) $< $(PLK_MODEL_LIB) -lm -o $@

chain-ber-model: $(CHAIN_TEST_DIR)/chain_ber
	$(CHAIN_TEST_DIR)/chain_ber 300000 $(CHAIN_BER_EBN0) 1 21

# BER 0.5 and 1 dB below the operating point through the RTL, with the grid check, outside make test
chain-ber-sweep: $(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb
	$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+9 \
		+ebn0=6.89 +symbols=300000 +slots=21 +seed=1 && \
	$(CHAIN_TEST_DIR)/ber/Vplk_chain_ber_tb +verilator+rand+reset+2 +verilator+seed+9 \
		+ebn0=6.39 +symbols=300000 +slots=21 +seed=1

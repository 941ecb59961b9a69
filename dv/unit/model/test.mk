# Reference model self-tests

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += model model-review

MODEL_TEST_BIN := $(BUILD)/model/model_test
MODEL_DPI_DIR := $(BUILD)/model/dpi

$(MODEL_TEST_BIN): $(ROOT)/dv/unit/model/model_test.c $(PLK_MODEL_LIB)
	gcc $(PLK_MODEL_CFLAGS) $< $(PLK_MODEL_LIB) -lm -o $@

$(MODEL_DPI_DIR)/Vplk_model_dpi_tb: $(ROOT)/dv/unit/model/plk_model_dpi_tb.sv $(PLK_MODEL_PKG) $(PLK_MODEL_LIB)
	$(VERILATOR) --binary -Wall -Wno-DECLFILENAME --assert -O2 --Mdir $(MODEL_DPI_DIR) \
		--top-module plk_model_dpi_tb $(PLK_MODEL_PKG) $< $(PLK_MODEL_LIB) -LDFLAGS -lm \
		$(VL_OPT_LONG) >$(MODEL_DPI_DIR).log 2>&1 || (cat $(MODEL_DPI_DIR).log; exit 1)

.PHONY: test-model
test-model: $(MODEL_TEST_BIN) $(PLK_MODEL_BIN) $(MODEL_DPI_DIR)/Vplk_model_dpi_tb
	$(MODEL_TEST_BIN)
	$(MODEL_DPI_DIR)/Vplk_model_dpi_tb

.PHONY: test-model-review
test-model-review: $(MODEL_TEST_BIN)
	$(MODEL_TEST_BIN) review

# Reference model self-tests

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += model

MODEL_TEST_BIN := $(BUILD)/model/model_test

$(MODEL_TEST_BIN): $(ROOT)/dv/unit/model/model_test.c $(PLK_MODEL_LIB)
	gcc $(PLK_MODEL_CFLAGS) $< $(PLK_MODEL_LIB) -lm -o $@

.PHONY: test-model
test-model: $(MODEL_TEST_BIN) $(PLK_MODEL_BIN)
	$(MODEL_TEST_BIN)

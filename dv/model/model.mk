# Reference model build rules

ifndef PLK_MODEL_MK
PLK_MODEL_MK := 1

PLK_MODEL_DIR := $(ROOT)/dv/model
PLK_MODEL_INC := -I$(PLK_MODEL_DIR)
PLK_MODEL_SRCS := $(filter-out %_main.c,$(wildcard $(PLK_MODEL_DIR)/*.c))
PLK_MODEL_HDRS := $(wildcard $(PLK_MODEL_DIR)/*.h)
PLK_MODEL_OUT := $(BUILD)/model
PLK_MODEL_LIB := $(PLK_MODEL_OUT)/libplkmodel.a
PLK_MODEL_BIN := $(PLK_MODEL_OUT)/plk_model
PLK_MODEL_PKG := $(PLK_MODEL_DIR)/dpi/plk_model_pkg.sv
PLK_MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror $(PLK_MODEL_INC)

$(PLK_MODEL_OUT)/%.o: $(PLK_MODEL_DIR)/%.c $(PLK_MODEL_HDRS)
	@mkdir -p $(PLK_MODEL_OUT)
	gcc $(PLK_MODEL_CFLAGS) -c $< -o $@

$(PLK_MODEL_LIB): $(patsubst $(PLK_MODEL_DIR)/%.c,$(PLK_MODEL_OUT)/%.o,$(PLK_MODEL_SRCS))
	rm -f $@
	ar rcs $@ $^

$(PLK_MODEL_BIN): $(PLK_MODEL_DIR)/plk_model_main.c $(PLK_MODEL_LIB)
	gcc $(PLK_MODEL_CFLAGS) $< $(PLK_MODEL_LIB) -lm -o $@

.PHONY: model
model: $(PLK_MODEL_LIB) $(PLK_MODEL_BIN)

endif

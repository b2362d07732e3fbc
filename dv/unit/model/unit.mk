# -----------------------------------------------------------------------------
# dv/unit/model/unit.mk : self-test of the C reference model (dv/model)
# -----------------------------------------------------------------------------

MODEL_DIR  := $(GDB_ROOT)/dv/model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/gdb_model*.c)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_BLD  := $(BUILD)/model
MODEL_CC   ?= gcc
MODEL_CFLAGS := -O2 -std=c11 -Wall -Werror -D_DEFAULT_SOURCE -I$(MODEL_DIR)

UNIT_TESTS += test-model

.PHONY: test-model
test-model: $(MODEL_BLD)/test_model
	$(MODEL_BLD)/test_model

$(MODEL_BLD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BLD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SRCS) -lm

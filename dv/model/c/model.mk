# REFERENCE MODEL
MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_OUT ?= $(or $(BUILD),build)/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -std=c11 -Wall -Wextra -fPIC
MODEL_CFLAGS += -I$(MODEL_DIR)
MODEL_MEM_SRC ?= $(MODEL_DIR)/skr_mem.c

MODEL_SRCS := $(MODEL_DIR)/skr_model.c $(MODEL_DIR)/skr_keypoint.c $(MODEL_MEM_SRC)
MODEL_HDRS := $(MODEL_DIR)/skr_model.h $(MODEL_DIR)/skr_model_int.h $(MODEL_DIR)/skr_tables.h
MODEL_LIB := $(MODEL_OUT)/libskr_model.so
MODEL_CLI := $(MODEL_OUT)/skr_model_cli

.PHONY: model-c model-tables model-check
model-c: $(MODEL_LIB) $(MODEL_CLI)

$(MODEL_LIB): $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SRCS)

$(MODEL_CLI): $(MODEL_DIR)/skr_model_cli.c $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/skr_model_cli.c $(MODEL_SRCS)

# Rewrites the committed constant tables.
model-tables:
	python3 $(MODEL_DIR)/gen_tables.py $(MODEL_DIR)/skr_tables.h

# Checks the model against an independent front and double-precision steps.
model-check: $(MODEL_LIB)
	python3 $(MODEL_DIR)/check_model.py --model-lib $(MODEL_LIB)

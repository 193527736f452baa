# DESCRIPTOR MATCHER
MATCH_DIR := $(ROOT)/dv/match
MATCH_BUILD ?= $(BUILD)/match

# MODEL
MATCH_MODEL_DIR := $(MATCH_DIR)/model
MATCH_MODEL_OUT := $(MATCH_BUILD)/model
MATCH_MODEL_CFLAGS := $(MODEL_CFLAGS) -I$(MATCH_MODEL_DIR)
MATCH_MODEL_SRCS := $(MATCH_MODEL_DIR)/skr_match_model.c $(MODEL_MEM_SRC)
MATCH_MODEL_HDRS := $(MATCH_MODEL_DIR)/skr_match_model.h $(MODEL_DIR)/skr_model.h
MATCH_MODEL_LIB := $(MATCH_MODEL_OUT)/libskr_match_model.so
MATCH_MODEL_CLI := $(MATCH_MODEL_OUT)/skr_match_model_cli
MATCH_MODEL_ARCHIVE := $(MATCH_MODEL_OUT)/libskr_match_model.a

$(MATCH_MODEL_LIB): $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -shared -o $@ $(MATCH_MODEL_SRCS)

$(MATCH_MODEL_CLI): $(MATCH_MODEL_DIR)/skr_match_model_cli.c $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -o $@ $(MATCH_MODEL_DIR)/skr_match_model_cli.c $(MATCH_MODEL_SRCS)

$(MATCH_MODEL_ARCHIVE): $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(MATCH_MODEL_OUT)/obj
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -c -o $(MATCH_MODEL_OUT)/obj/skr_match_model.o $(MATCH_MODEL_DIR)/skr_match_model.c
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -c -o $(MATCH_MODEL_OUT)/obj/skr_mem.o $(MODEL_MEM_SRC)
	rm -f $@
	ar rcs $@ $(MATCH_MODEL_OUT)/obj/skr_match_model.o $(MATCH_MODEL_OUT)/obj/skr_mem.o

# TEST SETS
# Generated from the engine's model on the committed scenes and from fixed
# seeds, so every build gives the same bytes.
MATCH_SETS_DIR := $(MATCH_BUILD)/sets
MATCH_SETS_STAMP := $(MATCH_SETS_DIR)/sets.txt

$(MATCH_SETS_STAMP): $(MATCH_MODEL_DIR)/match_sets.py $(MODEL_LIB) $(wildcard $(TOP_CASES)/mixed*.pgm)
	@mkdir -p $(@D)
	$(PYTHON) $(MATCH_MODEL_DIR)/match_sets.py --out $(MATCH_SETS_DIR) --model-lib $(MODEL_LIB)

.PHONY: match-sets check-match-model
match-sets: $(MATCH_SETS_STAMP)

# The C model against the brute force, byte for byte, on every set and in three builds.
check-match-model: $(MATCH_SETS_STAMP) $(MATCH_MODEL_CLI) $(MATCH_MODEL_LIB)
	$(PYTHON) $(MATCH_MODEL_DIR)/match_brute.py --cli $(MATCH_MODEL_CLI) --lib $(MATCH_MODEL_LIB) \
	  --sets $(MATCH_SETS_DIR)

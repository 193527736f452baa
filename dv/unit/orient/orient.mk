# ORIENTATION UNIT TEST
# From the repository root: make -f dv/unit/orient/orient.mk test-orient

ifndef sim_run
include tools/sim.mk
endif

ORIENT_UNIT_DIR := dv/unit/orient
ORIENT_BUILD_DIR ?= $(or $(BUILD),build)/unit/orient
ORIENT_SEED ?= 1
ORIENT_COUNT ?= 100
ORIENT_TRIES ?= 3000
ORIENT_LIST := $(ORIENT_UNIT_DIR)/tb_skr_orient.f
ORIENT_MODEL_DIR := dv/model/c
ORIENT_MODEL_SRCS := $(addprefix $(ORIENT_MODEL_DIR)/,skr_model.c skr_keypoint.c skr_mem.c)
ORIENT_CC ?= gcc
ORIENT_CFLAGS := -O2 -std=c11 -fPIC -I$(abspath $(ORIENT_MODEL_DIR))
ORIENT_VERILATOR ?= verilator
ORIENT_VERILATOR_COVERAGE ?= verilator_coverage
ORIENT_VERILATOR_DIR := $(ORIENT_BUILD_DIR)/verilator
ORIENT_PLUSARGS = +seed=$(ORIENT_SEED) +count=$(ORIENT_COUNT) +tries=$(ORIENT_TRIES) \
  +CASES=$(abspath dv/tests/cases)

# A run passes when it exits 0 and its summary line counts no failure.
orient_check = grep -q -E "^tb_skr_orient: [1-9][0-9]* passed, 0 failed" $(1) || { tail -20 $(1); exit 1; }
orient_report = grep -h -E "^tb_skr_orient: (read latency|[0-9]+ (drops|passed|to)|job queue)" $(1)

.PHONY: test-orient test-orient-sim test-orient-verilator orient-force

test-orient: test-orient-sim test-orient-verilator

# SIMULATOR
test-orient-sim: orient-force
	@mkdir -p $(ORIENT_BUILD_DIR)
	@start=$$(date +%s); \
	$(call sim_run,$(ORIENT_LIST),$(ORIENT_MODEL_SRCS),tb_skr_orient,$(ORIENT_SEED),$(ORIENT_PLUSARGS),$(ORIENT_BUILD_DIR)/sim.log) \
	  || { tail -20 $(ORIENT_BUILD_DIR)/sim.log; exit 1; }; \
	$(call orient_check,$(ORIENT_BUILD_DIR)/sim.log); \
	$(call orient_report,$(ORIENT_BUILD_DIR)/sim.log); \
	echo "test-orient-sim: passed in $$(( $$(date +%s) - start ))s"

# VERILATOR
# The run writes its line coverage to coverage.dat in its own folder.
$(ORIENT_VERILATOR_DIR)/libskr_model.a: $(ORIENT_MODEL_SRCS) $(ORIENT_MODEL_DIR)/skr_model.h
	@mkdir -p $(@D)/model
	cd $(@D)/model && $(ORIENT_CC) $(ORIENT_CFLAGS) -c $(abspath $(ORIENT_MODEL_SRCS))
	rm -f $@ && ar rcs $@ $(@D)/model/*.o

$(ORIENT_VERILATOR_DIR)/Vtb_skr_orient: $(ORIENT_VERILATOR_DIR)/libskr_model.a orient-force
	$(ORIENT_VERILATOR) --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_skr_orient --Mdir $(ORIENT_VERILATOR_DIR) -o Vtb_skr_orient \
	  -F $(ORIENT_LIST) $(abspath $<) > $(ORIENT_BUILD_DIR)/verilator_build.log 2>&1 \
	  || { tail -20 $(ORIENT_BUILD_DIR)/verilator_build.log; exit 1; }

test-orient-verilator: $(ORIENT_VERILATOR_DIR)/Vtb_skr_orient
	@start=$$(date +%s); \
	rm -f $(ORIENT_VERILATOR_DIR)/coverage.dat; \
	(cd $(ORIENT_VERILATOR_DIR) && ./Vtb_skr_orient +verilator+seed+$(ORIENT_SEED) +verilator+rand+reset+2 \
	  $(ORIENT_PLUSARGS)) > $(ORIENT_BUILD_DIR)/verilator.log 2>&1 \
	  || { tail -20 $(ORIENT_BUILD_DIR)/verilator.log; exit 1; }; \
	$(call orient_check,$(ORIENT_BUILD_DIR)/verilator.log); \
	$(call orient_report,$(ORIENT_BUILD_DIR)/verilator.log); \
	$(ORIENT_VERILATOR_COVERAGE) --annotate $(ORIENT_VERILATOR_DIR)/annotated --annotate-all --annotate-min 1 \
	  $(ORIENT_VERILATOR_DIR)/coverage.dat > $(ORIENT_VERILATOR_DIR)/coverage.txt 2>&1; \
	for file in $(ORIENT_VERILATOR_DIR)/annotated/skr_orient*.sv; do \
	  echo "line coverage $$(basename $$file): $$(grep -c '^%' $$file) lines with a point never reached"; \
	done; \
	echo "test-orient-verilator: passed in $$(( $$(date +%s) - start ))s"

orient-force:

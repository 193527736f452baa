# ORIENTATION UNIT TEST
# From the repository root: make -f dv/unit/orient/orient.mk test-orient

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

ORIENT_UNIT_DIR := dv/unit/orient
ORIENT_BUILD_DIR ?= $(or $(BUILD),build)/unit/orient
ORIENT_SEED ?= 1
ORIENT_COUNT ?= 100
ORIENT_TRIES ?= 3000
ORIENT_LIST := $(ORIENT_UNIT_DIR)/tb_skr_orient.f
ORIENT_VERILATOR_DIR := $(ORIENT_BUILD_DIR)/verilator
ORIENT_PLUSARGS = +seed=$(ORIENT_SEED) +count=$(ORIENT_COUNT) +tries=$(ORIENT_TRIES) \
  +CASES=$(abspath dv/tests/cases)

# A run passes when it exits 0 and its summary line counts no failure.
orient_check = grep -q -E "^tb_skr_orient: [1-9][0-9]* passed, 0 failed" $(1) || { tail -20 $(1); exit 1; }
orient_report = grep -h -E "^tb_skr_orient: (read latency|[0-9]+ (drops|passed|to)|job queue)" $(1)

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/orient.dat
UNIT_VERILATOR_TARGETS += test-orient-verilator

.PHONY: test-orient test-orient-sim test-orient-verilator orient-force

test-orient: test-orient-sim test-orient-verilator

# SIMULATOR
test-orient-sim: $(MODEL_LIB) orient-force
	@mkdir -p $(ORIENT_BUILD_DIR)
	@start=$$(date +%s); \
	$(call sim_run,$(ORIENT_LIST),$(MODEL_SIM_LIB),tb_skr_orient,$(ORIENT_SEED),$(ORIENT_PLUSARGS),$(ORIENT_BUILD_DIR)/sim.log) \
	  || { tail -20 $(ORIENT_BUILD_DIR)/sim.log; exit 1; }; \
	$(call orient_check,$(ORIENT_BUILD_DIR)/sim.log); \
	$(call orient_report,$(ORIENT_BUILD_DIR)/sim.log); \
	echo "test-orient-sim: passed in $$(( $$(date +%s) - start ))s"

# VERILATOR
$(ORIENT_VERILATOR_DIR)/Vtb_skr_orient: $(MODEL_ARCHIVE) orient-force
	@mkdir -p $(ORIENT_BUILD_DIR)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_orient --Mdir $(ORIENT_VERILATOR_DIR) -o Vtb_skr_orient \
	  -F $(ORIENT_LIST) $(MODEL_ARCHIVE) > $(ORIENT_BUILD_DIR)/verilator_build.log 2>&1 \
	  || { tail -20 $(ORIENT_BUILD_DIR)/verilator_build.log; exit 1; }

test-orient-verilator: $(ORIENT_VERILATOR_DIR)/Vtb_skr_orient
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); \
	rm -f $(UNIT_COVERAGE_DIR)/orient.dat; \
	(cd $(ORIENT_VERILATOR_DIR) && ./Vtb_skr_orient +verilator+seed+$(ORIENT_SEED) +verilator+rand+reset+2 \
	  $(ORIENT_PLUSARGS) $(call unit_coverage_file,orient)) > $(ORIENT_BUILD_DIR)/verilator.log 2>&1 \
	  || { tail -20 $(ORIENT_BUILD_DIR)/verilator.log; exit 1; }; \
	$(call orient_check,$(ORIENT_BUILD_DIR)/verilator.log); \
	$(call orient_report,$(ORIENT_BUILD_DIR)/verilator.log); \
	echo "test-orient-verilator: passed in $$(( $$(date +%s) - start ))s"

orient-force:

# DETECTOR UNIT TEST
ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

DETECT_UNIT_DIR := dv/unit/detect
DETECT_BUILD ?= $(or $(BUILD),build)/unit/detect
DETECT_CASES ?= 1 2 3
DETECT_SEED ?= 1
DETECT_PY ?= python3
DETECT_LIST := $(DETECT_UNIT_DIR)/tb_detect.f
DETECT_DEPS := $(DETECT_LIST) $(DETECT_UNIT_DIR)/tb_detect.sv rtl/pkg/skr_pkg.sv $(UNIT_COVER_DIR)/skr_cover_detect.sv \
	$(wildcard rtl/detect/*.sv rtl/common/*.sv)
DETECT_CASE_FILES := $(foreach case,$(DETECT_CASES),$(DETECT_BUILD)/case$(case)/passes.txt)

UNIT_COVERAGE += $(DETECT_CASES:%=$(UNIT_COVERAGE_DIR)/detect_case%.dat)
UNIT_VERILATOR_TARGETS += test-detect-verilator

.PHONY: test-detect test-detect-sim test-detect-verilator

# The capture proof runs in make formal (capture_ctrl).
test-detect: test-detect-sim test-detect-verilator

# Case N is the NumPy model's stream and candidate list for seed N.
$(DETECT_BUILD)/case%/passes.txt: $(DETECT_UNIT_DIR)/detect_model.py
	$(DETECT_PY) $(DETECT_UNIT_DIR)/detect_model.py --seed $* --out $(DETECT_BUILD)/case$*

test-detect-sim: $(DETECT_CASE_FILES)
	@mkdir -p $(DETECT_BUILD)/sim
	@for case in $(DETECT_CASES); do \
	  log=$(DETECT_BUILD)/sim/case$$case.log; \
	  $(call sim_run,$(DETECT_LIST),,tb_detect,$(DETECT_SEED),+case=$(DETECT_BUILD)/case$$case +seed=$(DETECT_SEED),$$log) \
	    && grep -q "tb_detect: PASS" $$log || { tail -20 $$log; exit 1; }; \
	done
	@echo "test-detect-sim: passed"

$(DETECT_BUILD)/verilator/tb_detect: $(DETECT_DEPS)
	@mkdir -p $(DETECT_BUILD)/verilator
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_detect --Mdir $(DETECT_BUILD)/verilator -o tb_detect -F $(DETECT_LIST) \
	  $(UNIT_COVER_DIR)/skr_cover_detect.sv \
	  > $(DETECT_BUILD)/verilator_build.log 2>&1 || (tail -20 $(DETECT_BUILD)/verilator_build.log; exit 1)

test-detect-verilator: $(DETECT_BUILD)/verilator/tb_detect $(DETECT_CASE_FILES)
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@for case in $(DETECT_CASES); do \
	  log=$(DETECT_BUILD)/verilator/case$$case.log; \
	  rm -f $(UNIT_COVERAGE_DIR)/detect_case$$case.dat; \
	  $< +case=$(DETECT_BUILD)/case$$case +seed=$(DETECT_SEED) $(call unit_coverage_file,detect_case$$case) > $$log 2>&1 \
	    && grep -q "tb_detect: PASS" $$log || { tail -20 $$log; exit 1; }; \
	done
	@echo "test-detect-verilator: passed"

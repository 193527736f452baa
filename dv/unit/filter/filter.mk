# FILTER BANK UNIT TEST
ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

FILTER_UNIT_DIR := dv/unit/filter
FILTER_BUILD_DIR ?= $(or $(BUILD),build)/unit/filter
FILTER_SEED ?= 1
FILTER_CASES ?= dv/tests/cases/filter_frames.json
FILTER_LISTS := rtl/macros/macros.f rtl/common/common.f rtl/filter/filter.f
FILTER_PKG := rtl/pkg/skr_pkg.sv
FILTER_TB := $(FILTER_UNIT_DIR)/tb_skr_filter_bank.sv
FILTER_PY ?= python3
FILTER_VERILATOR_FLAGS ?=
FILTER_MODEL_LIB ?= $(MODEL_LIB)
FILTER_SCENES := $(shell sed -n 's/.*"scene": *"\([^"]*\)".*/\1/p' $(FILTER_CASES) 2>/dev/null)
FILTER_PLUSARGS = +seed=$(FILTER_SEED) +stim=$(FILTER_BUILD_DIR)/stim.txt

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/filter.dat
UNIT_VERILATOR_TARGETS += test-filter-verilator

.PHONY: test-filter test-filter-sim test-filter-verilator filter-stim

test-filter: test-filter-sim test-filter-verilator

filter-stim: $(FILTER_BUILD_DIR)/stim.txt

$(FILTER_BUILD_DIR)/stim.txt: $(FILTER_CASES) $(FILTER_UNIT_DIR)/filter_cases.py dv/tests/cases/standard.set \
		$(addprefix dv/tests/cases/,$(FILTER_SCENES)) $(FILTER_MODEL_LIB)
	@mkdir -p $(FILTER_BUILD_DIR)
	$(FILTER_PY) $(FILTER_UNIT_DIR)/filter_cases.py gen --cases $(FILTER_CASES) --out $(FILTER_BUILD_DIR) \
		--model-lib $(FILTER_MODEL_LIB)

# Each run must reach its own end and then pass the reference check.
test-filter-sim: $(FILTER_BUILD_DIR)/stim.txt
	rm -f $(FILTER_BUILD_DIR)/sim_dump.txt
	$(call sim_run,$(FILTER_LISTS),$(FILTER_PKG) $(FILTER_TB),tb_skr_filter_bank,$(FILTER_SEED),$(FILTER_PLUSARGS) +dump=$(FILTER_BUILD_DIR)/sim_dump.txt,$(FILTER_BUILD_DIR)/sim.log) || (tail -20 $(FILTER_BUILD_DIR)/sim.log; exit 1)
	@grep -q "^DONE tb_skr_filter_bank" $(FILTER_BUILD_DIR)/sim.log || (tail -20 $(FILTER_BUILD_DIR)/sim.log; exit 1)
	$(FILTER_PY) $(FILTER_UNIT_DIR)/filter_cases.py check --need-model --out $(FILTER_BUILD_DIR) --dump $(FILTER_BUILD_DIR)/sim_dump.txt
	@echo "test-filter-sim: passed"

test-filter-verilator: $(FILTER_BUILD_DIR)/stim.txt
	@mkdir -p $(UNIT_COVERAGE_DIR)
	rm -f $(FILTER_BUILD_DIR)/verilator_dump.txt $(UNIT_COVERAGE_DIR)/filter.dat
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) $(FILTER_VERILATOR_FLAGS) \
		--top-module tb_skr_filter_bank --Mdir $(FILTER_BUILD_DIR)/verilator \
		$(FILTER_PKG) $(foreach list,$(FILTER_LISTS),-F $(list)) $(FILTER_TB) \
		> $(FILTER_BUILD_DIR)/verilator_build.log 2>&1 || (tail -20 $(FILTER_BUILD_DIR)/verilator_build.log; exit 1)
	$(FILTER_BUILD_DIR)/verilator/Vtb_skr_filter_bank +verilator+seed+$(FILTER_SEED) $(FILTER_PLUSARGS) \
		+dump=$(FILTER_BUILD_DIR)/verilator_dump.txt $(call unit_coverage_file,filter) \
		> $(FILTER_BUILD_DIR)/verilator.log 2>&1 || (tail -20 $(FILTER_BUILD_DIR)/verilator.log; exit 1)
	@grep -q "^DONE tb_skr_filter_bank" $(FILTER_BUILD_DIR)/verilator.log || (tail -20 $(FILTER_BUILD_DIR)/verilator.log; exit 1)
	$(FILTER_PY) $(FILTER_UNIT_DIR)/filter_cases.py check --need-model --out $(FILTER_BUILD_DIR) --dump $(FILTER_BUILD_DIR)/verilator_dump.txt
	@echo "test-filter-verilator: passed"

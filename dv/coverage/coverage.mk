# COVERAGE
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_EXCLUSIONS := $(ROOT)/dv/coverage/exclusions.tsv

# The figures merge every Verilator run of the tests, top-level and unit. A
# data file that a run should have written and did not fails the target.
COVERAGE_DATA = $(TOP_COVERAGE) $(UNIT_COVERAGE)

coverage: test-top-verilator $(UNIT_VERILATOR_TARGETS)
	python3 -B $(ROOT)/dv/coverage/coverage.py --root $(ROOT) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --target $(COVERAGE_TARGET) --report $(COVERAGE_DIR)/uncovered.txt $(COVERAGE_DATA)

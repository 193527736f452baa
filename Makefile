# Sikar-SIFT build and test entry points

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
export ROOT BUILD

.DEFAULT_GOAL := help
.PHONY: help lint test models elab perf synth synth-unit gate mutants coverage scenes check-scales accuracy formal clean

help:
	@echo "make lint elab test   checks run on every change"
	@echo "make regress SEEDS=N  the top-level tests on seeds 1 to N in both simulators"
	@echo "make coverage         line, branch and cover point figures of the Verilator runs"
	@echo "make perf             filter bank, keypoint and merge figures on 1024x256 passes"
	@echo "make synth-unit       synthesis and timing of the filter bank and detector"
	@echo "make synth-match      synthesis and timing of the whole matcher, 64 x 8"
	@echo "make gate             netlists of make synth: top-level tests, and reset from unknown state"
	@echo "make mutants          one-line RTL faults against their tests"
	@echo "make check-scales     model scale images against SciPy"
	@echo "make formal           unit proofs, one line each with its result and depth"

include tools/sim.mk
include tools/flow.mk
include dv/model/c/model.mk
include dv/model/py/py.mk
include dv/lint/lint.mk
include dv/unit/common/unit.mk
include dv/unit/fetch/fetch.mk
include dv/unit/filter/filter.mk
include dv/unit/detect/detect.mk
include dv/unit/arith/arith.mk
include dv/unit/refine/refine.mk
include dv/unit/orient/orient.mk
include dv/unit/desc/desc.mk
include dv/unit/seq/seq.mk
include dv/unit/window/window.mk
include dv/unit/select/select.mk
include dv/unit/merge/merge.mk
include dv/unit/match/match_unit.mk
include dv/unit/match/array.mk
include dv/dv.mk
include dv/match/match.mk
include dv/gate/gate.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# TESTS
# Each unit target runs its testbench in the simulator (UNIT-sim) and in Verilator (UNIT-verilator).
UNIT_TEST_TARGETS := test-fetch test-filter test-detect test-arith test-recip test-refine test-orient \
  test-desc test-seq test-window test-select test-merge
TEST_TARGETS := $(UNIT_TEST_TARGETS) test-top test-top-verilator check-match-model test-match \
  test-match-verilator

# The matcher's unit benches.
MATCH_UNIT_TESTS := test-match-rd test-match-qload test-match-map test-match-out test-match-array
UNIT_TEST_TARGETS += $(MATCH_UNIT_TESTS)
TEST_TARGETS += $(MATCH_UNIT_TESTS)

test: $(TOP_VERILATOR_BUILDS) $(TEST_TARGETS)

# A build whose input is still being made waits until make has started every
# later target of test, so the C model is best made in a make of its own.
models: $(MODEL_ARCHIVE) $(MODEL_LIB)

perf: perf-front perf-merge

clean:
	rm -rf $(BUILD)

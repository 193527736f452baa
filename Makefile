# Sikar-SIFT build and test entry points

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
export ROOT BUILD

.DEFAULT_GOAL := help
.PHONY: help lint test elab perf synth synth-unit mutants scenes check-scales accuracy clean

help:
	@echo "make lint elab test   checks run on every change"
	@echo "make perf             filter bank throughput and merge clocks per record on 1024x256 passes"
	@echo "make synth-unit       synthesis and timing of the filter bank and detector"
	@echo "make mutants          one-line RTL faults against their tests"
	@echo "make check-scales     model scale images against SciPy"

include tools/sim.mk
include tools/flow.mk
include dv/model/c/model.mk
include dv/model/py/py.mk
include dv/lint/lint.mk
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
include dv/dv.mk
include dv/mutants/mutants.mk

test: test-fetch test-filter test-detect test-arith test-recip test-refine test-orient test-desc test-seq test-window test-select test-top test-top-verilator

perf: perf-front perf-merge

clean:
	rm -rf $(BUILD)

# SHARED UNIT TEST RULES
ifndef sim_run
include tools/sim.mk
endif
ifndef MODEL_LIB
include dv/model/c/model.mk
endif

UNIT_BUILD := $(abspath $(or $(BUILD),build))
UNIT_COMMON_DIR := dv/unit/common
UNIT_PKG := $(UNIT_COMMON_DIR)/skr_unit_pkg.sv
# Cover points of the test plan, bound into the unit's modules in its Verilator build
UNIT_COVER_DIR := dv/coverage

# VERILATOR
# Unit runs take seconds and their C++ takes minutes, so the hot code is built
# at -O1 and the rest without optimization. Every build counts line coverage.
UNIT_VERILATOR ?= verilator
UNIT_VERILATOR_JOBS ?= 2
UNIT_VERILATOR_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
UNIT_VERILATOR_FLAGS = --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
  -Wno-style -j $(UNIT_VERILATOR_JOBS) -MAKEFLAGS "$(UNIT_VERILATOR_OPT) $(UNIT_OBJCACHE)"
UNIT_OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),OBJCACHE=ccache)
export CCACHE_DIR ?= $(UNIT_BUILD)/ccache

# Each Verilator run writes its coverage here, named after the unit and test.
UNIT_COVERAGE_DIR := $(UNIT_BUILD)/coverage/data
unit_coverage_file = +verilator+coverage+file+$(UNIT_COVERAGE_DIR)/$(1).dat

# C MODEL
# One archive of the model serves every Verilator build, and the shared library
# every simulator run.
MODEL_ARCHIVE := $(UNIT_BUILD)/dpi/libskr_model.a
MODEL_SIM_LIB = $(call sim_dpi_lib,$(basename $(abspath $(MODEL_LIB))))

$(MODEL_ARCHIVE): $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(@D)/obj
	cd $(@D)/obj && $(MODEL_CC) -O2 -std=c11 -fPIC -I$(abspath $(MODEL_DIR)) -c $(abspath $(MODEL_SRCS))
	rm -f $@ && ar rcs $@ $(@D)/obj/*.o

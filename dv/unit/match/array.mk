# MATCHER PE ARRAY UNIT TEST
# From the repository root: make -f dv/unit/match/array.mk test-match-array

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

MATCH_ARRAY_UNIT_DIR := dv/unit/match
MATCH_ARRAY_BUILD_DIR ?= $(or $(BUILD),build)/unit/match_array
MATCH_ARRAY_SEED ?= 1
MATCH_ARRAY_LIST := $(MATCH_ARRAY_UNIT_DIR)/tb_skr_match_array.f
MATCH_ARRAY_VERILATOR_DIR := $(MATCH_ARRAY_BUILD_DIR)/verilator
MATCH_ARRAY_RTL := rtl/pkg/skr_pkg.sv rtl/match/skr_match_pkg.sv rtl/match/skr_match_pe.sv \
  rtl/match/skr_match_group.sv rtl/match/skr_match_array.sv $(wildcard rtl/common/*.sv rtl/common/common.f) \
  $(wildcard rtl/macros/*.sv rtl/macros/macros.f)
MATCH_ARRAY_TB := $(MATCH_ARRAY_UNIT_DIR)/tb_skr_match_array.sv $(MATCH_ARRAY_LIST)
match_array_plusargs = +seed=$(MATCH_ARRAY_SEED) +jobs=$(MATCH_ARRAY_JOBS.$(1)) $(MATCH_ARRAY_PLUSARGS.$(1))

# BUILDS
# The shipped build and a small one with two slot rows, which takes many more
# random jobs in the same time. A random start only has to show the reset.
MATCH_ARRAY_BUILDS := 64x8 8x2
MATCH_ARRAY_JOBS.64x8 ?= 40
MATCH_ARRAY_JOBS.8x2 ?= 400
MATCH_ARRAY_JOBS.random_start ?= 10
# The small build also runs a map of the largest N, so indices need all 17 bits.
MATCH_ARRAY_PLUSARGS.8x2 := +long_map
match_array_pe = $(word 1,$(subst x, ,$(1)))
match_array_slots = $(word 2,$(subst x, ,$(1)))
match_array_params = $(call sim_param,NUM_PE,$(call match_array_pe,$(1))) \
  $(call sim_param,NUM_SLOTS,$(call match_array_slots,$(1)))

# A run passes when it exits 0 and its summary line counts results and no failure.
match_array_check = grep -q -E "^tb_skr_match_array: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-match-array $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_match_array: ([0-9]+ x|[0-9]+ passed)" $(1) | sed 's/^/$(2): /'

UNIT_COVERAGE += $(MATCH_ARRAY_BUILDS:%=$(UNIT_COVERAGE_DIR)/match_array_%.dat)
UNIT_VERILATOR_TARGETS += test-match-array-verilator

.PHONY: test-match-array test-match-array-sim test-match-array-verilator match-array-force

test-match-array: test-match-array-sim test-match-array-verilator

# SIMULATOR
# Each build runs from unknown flops, and once more with every flop of the
# array at a random value, so a missing reset shows up as a failure.
MATCH_ARRAY_SIM_RUNS := $(foreach build,$(MATCH_ARRAY_BUILDS),$(build) $(build)_random_start)
match_array_sim_flags = $(call match_array_params,$(firstword $(subst _, ,$(1)))) \
  $(if $(findstring _random_start,$(1)),$(call sim_random_start,$(MATCH_ARRAY_SEED),skr_match_array))
match_array_sim_kind = $(if $(findstring _random_start,$(1)),random_start,$(1))

test-match-array-sim: $(MATCH_ARRAY_SIM_RUNS:%=$(MATCH_ARRAY_BUILD_DIR)/sim/%.pass)

$(MATCH_ARRAY_BUILD_DIR)/sim/%.pass: match-array-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(MATCH_ARRAY_LIST),$(call match_array_sim_flags,$*),tb_skr_match_array,$(MATCH_ARRAY_SEED),$(call match_array_plusargs,$(call match_array_sim_kind,$*)),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-match-array-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call match_array_check,$(@D)/$*.log,simulator $*)
	@touch $@

# VERILATOR
.PRECIOUS: $(MATCH_ARRAY_VERILATOR_DIR)/%/obj/Vtb_skr_match_array

$(MATCH_ARRAY_VERILATOR_DIR)/%/obj/Vtb_skr_match_array: $(MATCH_ARRAY_RTL) $(MATCH_ARRAY_TB)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_match_array, $* build"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) $(call match_array_params,$*) \
	  --top-module tb_skr_match_array --Mdir $(@D) -o Vtb_skr_match_array -F $(MATCH_ARRAY_LIST) \
	  > $(MATCH_ARRAY_VERILATOR_DIR)/$*/build.log 2>&1 \
	  || { tail -30 $(MATCH_ARRAY_VERILATOR_DIR)/$*/build.log; exit 1; }

test-match-array-verilator: $(MATCH_ARRAY_BUILDS:%=$(MATCH_ARRAY_VERILATOR_DIR)/%.pass)

$(MATCH_ARRAY_VERILATOR_DIR)/%.pass: $(MATCH_ARRAY_VERILATOR_DIR)/%/obj/Vtb_skr_match_array match-array-force
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	rm -f $(UNIT_COVERAGE_DIR)/match_array_$*.dat; \
	$< +verilator+seed+$(MATCH_ARRAY_SEED) +verilator+rand+reset+2 \
	  $(call unit_coverage_file,match_array_$*) $(call match_array_plusargs,$*) \
	  > $(MATCH_ARRAY_VERILATOR_DIR)/$*.log 2>&1 || status=$$?; \
	echo "test-match-array-verilator $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(MATCH_ARRAY_VERILATOR_DIR)/$*.log; exit 1; }
	@$(call match_array_check,$(MATCH_ARRAY_VERILATOR_DIR)/$*.log,verilator $*)
	@touch $@

match-array-force:

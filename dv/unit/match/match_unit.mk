# MATCHER UNIT TESTS
# From the repository root: make -f dv/unit/match/match_unit.mk test-match-out test-match-map

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

MATCH_UNIT_DIR := dv/unit/match
MATCH_UNIT_BUILD ?= $(or $(BUILD),build)/unit/match
MATCH_UNIT_SEED ?= 1
MATCH_OUT_JOBS ?= 40
MATCH_MAP_JOBS ?= 20

# A run passes when it exits 0 and its summary line counts jobs and no failure.
# $(call match_unit_check,LOG,LABEL,BENCH)
match_unit_check = grep -q -E "^$(3): [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "$(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^$(3): [0-9]+ passed" $(1) | sed "s/^/$(2): /"

# $(call match_unit_bench,UNIT,JOBS) defines test-match-UNIT for the bench
# tb_skr_match_UNIT of skr_match_UNIT: two simulator runs, the second with every
# flop of the unit at a random start value so that a missing reset fails, and
# one Verilator run that also counts coverage.
define match_unit_bench
MATCH_$(1)_BENCH := tb_skr_match_$(1)
MATCH_$(1)_LISTS := rtl/macros/macros.f rtl/common/common.f $(MATCH_UNIT_DIR)/tb_skr_match_$(1).f
MATCH_$(1)_RTL := rtl/pkg/skr_pkg.sv rtl/match/skr_match_pkg.sv rtl/match/skr_match_$(1).sv \
  $(wildcard rtl/common/*.sv) $(MATCH_UNIT_DIR)/tb_skr_match_$(1).sv $(MATCH_UNIT_DIR)/tb_skr_match_$(1).f
MATCH_$(1)_DIR := $(MATCH_UNIT_BUILD)/$(1)
MATCH_$(1)_PLUSARGS := +SEED=$(MATCH_UNIT_SEED) +JOBS=$(2)

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/match_$(1).dat
UNIT_VERILATOR_TARGETS += test-match-$(1)-verilator

.PHONY: test-match-$(1) test-match-$(1)-sim test-match-$(1)-verilator

test-match-$(1): test-match-$(1)-sim test-match-$(1)-verilator

test-match-$(1)-sim: $$(MATCH_$(1)_DIR)/sim/four_state.pass $$(MATCH_$(1)_DIR)/sim/random_start.pass

$$(MATCH_$(1)_DIR)/sim/%.pass: match-unit-force
	@mkdir -p $$(@D)
	@rm -f $$@
	@start=$$$$(date +%s); status=0; \
	$$(call sim_run,$$(MATCH_$(1)_LISTS),$$(if $$(filter random_start,$$*),$$(call sim_random_start,$(MATCH_UNIT_SEED),skr_match_$(1))),$$(MATCH_$(1)_BENCH),$(MATCH_UNIT_SEED),$$(MATCH_$(1)_PLUSARGS),$$(@D)/$$*.log) \
	  || status=$$$$?; \
	echo "test-match-$(1)-sim $$*: exit $$$$status after $$$$(( $$$$(date +%s) - start ))s"; \
	test $$$$status -eq 0 || { tail -30 $$(@D)/$$*.log; exit 1; }
	@$$(call match_unit_check,$$(@D)/$$*.log,test-match-$(1) simulator $$*,$$(MATCH_$(1)_BENCH))
	@touch $$@

$$(MATCH_$(1)_DIR)/verilator/obj/V$$(MATCH_$(1)_BENCH): $$(MATCH_$(1)_RTL)
	@mkdir -p $$(@D)
	@echo "building the Verilator model of $$(MATCH_$(1)_BENCH)"
	@$$(UNIT_VERILATOR) $$(UNIT_VERILATOR_FLAGS) \
	  --top-module $$(MATCH_$(1)_BENCH) --Mdir $$(@D) -o V$$(MATCH_$(1)_BENCH) \
	  $$(foreach list,$$(MATCH_$(1)_LISTS),-F $$(list)) \
	  > $$(MATCH_$(1)_DIR)/verilator/build.log 2>&1 || { tail -30 $$(MATCH_$(1)_DIR)/verilator/build.log; exit 1; }

test-match-$(1)-verilator: $$(MATCH_$(1)_DIR)/verilator/obj/V$$(MATCH_$(1)_BENCH)
	@mkdir -p $$(UNIT_COVERAGE_DIR)
	@start=$$$$(date +%s); status=0; rm -f $$(UNIT_COVERAGE_DIR)/match_$(1).dat; \
	$$< +verilator+seed+$(MATCH_UNIT_SEED) +verilator+rand+reset+2 \
	  $$(call unit_coverage_file,match_$(1)) $$(MATCH_$(1)_PLUSARGS) \
	  > $$(MATCH_$(1)_DIR)/verilator/run.log 2>&1 || status=$$$$?; \
	echo "test-match-$(1)-verilator: exit $$$$status after $$$$(( $$$$(date +%s) - start ))s"; \
	test $$$$status -eq 0 || { tail -30 $$(MATCH_$(1)_DIR)/verilator/run.log; exit 1; }
	@$$(call match_unit_check,$$(MATCH_$(1)_DIR)/verilator/run.log,test-match-$(1) verilator,$$(MATCH_$(1)_BENCH))
endef

.PHONY: match-unit-force
match-unit-force:

# RESULTS OUT
$(eval $(call match_unit_bench,out,$(MATCH_OUT_JOBS)))

# MAP BUFFER
$(eval $(call match_unit_bench,map,$(MATCH_MAP_JOBS)))

# MATCHER UNIT TESTS
# From the repository root: make -f dv/unit/match/match_unit.mk test-match-out test-match-map
#   test-match-rd test-match-qload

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

# READ ENGINE
MATCH_BUILD_DIR ?= $(or $(BUILD),build)/unit/match
MATCH_RD_SEEDS ?= 1 2
MATCH_RD_JOBS ?= 80
MATCH_RD_LIST := $(MATCH_UNIT_DIR)/tb_skr_match_rd.f
MATCH_RD_VERILATOR_DIR := $(MATCH_BUILD_DIR)/rd/verilator
MATCH_RD_RTL := rtl/pkg/skr_pkg.sv rtl/match/skr_match_pkg.sv rtl/match/skr_match_rd.sv \
  $(wildcard rtl/common/*.sv)
MATCH_RD_TB := $(MATCH_UNIT_DIR)/tb_skr_match_rd.sv $(MATCH_UNIT_DIR)/skr_match_unit_pkg.sv $(MATCH_RD_LIST)
match_rd_plusargs = +seed=$(1) +jobs=$(MATCH_RD_JOBS)

# A run passes when it exits 0 and its summary line counts jobs and no failure.
match_rd_check = grep -q -E "^tb_skr_match_rd: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-match-rd $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_match_rd: " $(1) | sed "s/^/$(2): /"

UNIT_COVERAGE += $(MATCH_RD_SEEDS:%=$(UNIT_COVERAGE_DIR)/match_rd_seed%.dat)
UNIT_VERILATOR_TARGETS += test-match-rd-verilator

.PHONY: test-match-rd test-match-rd-sim test-match-rd-verilator match-rd-force

test-match-rd: test-match-rd-sim test-match-rd-verilator

# SIMULATOR
# Every seed runs from unknown flops. One more run starts every flop of the
# engine at a random value, so a missing reset shows up as a failure.
MATCH_RD_SIM_RUNS := $(MATCH_RD_SEEDS:%=four_state_%) random_start_$(firstword $(MATCH_RD_SEEDS))
match_rd_seed = $(lastword $(subst _, ,$(1)))
match_rd_sim_flags = $(if $(filter random_start_%,$(1)),$(call sim_random_start,$(call match_rd_seed,$(1)),skr_match_rd))

test-match-rd-sim: $(MATCH_RD_SIM_RUNS:%=$(MATCH_BUILD_DIR)/rd/sim/%.pass)

$(MATCH_BUILD_DIR)/rd/sim/%.pass: match-rd-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(MATCH_RD_LIST),$(call match_rd_sim_flags,$*),tb_skr_match_rd,$(call match_rd_seed,$*),$(call match_rd_plusargs,$(call match_rd_seed,$*)),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-match-rd-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call match_rd_check,$(@D)/$*.log,simulator $*)
	@touch $@

# VERILATOR
$(MATCH_RD_VERILATOR_DIR)/obj/Vtb_skr_match_rd: $(MATCH_RD_RTL) $(MATCH_RD_TB)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_match_rd"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_match_rd --Mdir $(@D) -o Vtb_skr_match_rd -F $(MATCH_RD_LIST) \
	  > $(MATCH_RD_VERILATOR_DIR)/build.log 2>&1 || { tail -30 $(MATCH_RD_VERILATOR_DIR)/build.log; exit 1; }

test-match-rd-verilator: $(MATCH_RD_VERILATOR_DIR)/obj/Vtb_skr_match_rd
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@for seed in $(MATCH_RD_SEEDS); do \
	  start=$$(date +%s); status=0; \
	  rm -f $(UNIT_COVERAGE_DIR)/match_rd_seed$$seed.dat; \
	  $< +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call unit_coverage_file,match_rd_seed$$seed) $(call match_rd_plusargs,$$seed) \
	    > $(MATCH_RD_VERILATOR_DIR)/seed$$seed.log 2>&1 || status=$$?; \
	  echo "test-match-rd-verilator seed $$seed: exit $$status after $$(( $$(date +%s) - start ))s"; \
	  test $$status -eq 0 || { tail -30 $(MATCH_RD_VERILATOR_DIR)/seed$$seed.log; exit 1; }; \
	  $(call match_rd_check,$(MATCH_RD_VERILATOR_DIR)/seed$$seed.log,verilator seed $$seed) || exit 1; \
	done

match-rd-force:

# QUERY LOADER
# Each build of the specification's range runs in the simulator, and the
# shipped and the small build in Verilator.
MATCH_QLOAD_SEED ?= 1
MATCH_QLOAD_PASSES ?= 60
MATCH_QLOAD_LIST := $(MATCH_UNIT_DIR)/tb_skr_match_qload.f
MATCH_QLOAD_RTL := rtl/pkg/skr_pkg.sv rtl/match/skr_match_pkg.sv rtl/match/skr_match_qload.sv
MATCH_QLOAD_TB := $(MATCH_UNIT_DIR)/tb_skr_match_qload.sv $(MATCH_UNIT_DIR)/skr_match_unit_pkg.sv $(MATCH_QLOAD_LIST)
MATCH_QLOAD_SIM_BUILDS := 64x8 8x2 2x1
MATCH_QLOAD_VERILATOR_BUILDS := 64x8 8x2
match_qload_pe = $(word 1,$(subst x, ,$(1)))
match_qload_slots = $(word 2,$(subst x, ,$(1)))
match_qload_params = NUM_PE=$(call match_qload_pe,$(1)) NUM_SLOTS=$(call match_qload_slots,$(1))
match_qload_plusargs = +seed=$(MATCH_QLOAD_SEED) +passes=$(MATCH_QLOAD_PASSES)

match_qload_check = grep -q -E "^tb_skr_match_qload: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-match-qload $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_match_qload: " $(1) | sed "s/^/$(2): /"

UNIT_COVERAGE += $(MATCH_QLOAD_VERILATOR_BUILDS:%=$(UNIT_COVERAGE_DIR)/match_qload_%.dat)
UNIT_VERILATOR_TARGETS += test-match-qload-verilator

.PHONY: test-match-qload test-match-qload-sim test-match-qload-verilator

test-match-qload: test-match-qload-sim test-match-qload-verilator

MATCH_QLOAD_SIM_RUNS := $(MATCH_QLOAD_SIM_BUILDS) random_start_64x8
match_qload_build = $(lastword $(subst _, ,$(1)))
match_qload_sim_flags = $(foreach param,$(call match_qload_params,$(call match_qload_build,$(1))),\
  $(call sim_param,$(word 1,$(subst =, ,$(param))),$(word 2,$(subst =, ,$(param))))) \
  $(if $(filter random_start_%,$(1)),$(call sim_random_start,$(MATCH_QLOAD_SEED),skr_match_qload))

test-match-qload-sim: $(MATCH_QLOAD_SIM_RUNS:%=$(MATCH_BUILD_DIR)/qload/sim/%.pass)

$(MATCH_BUILD_DIR)/qload/sim/%.pass: match-rd-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(MATCH_QLOAD_LIST),$(call match_qload_sim_flags,$*),tb_skr_match_qload,$(MATCH_QLOAD_SEED),$(match_qload_plusargs),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-match-qload-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call match_qload_check,$(@D)/$*.log,simulator $*)
	@touch $@

$(MATCH_BUILD_DIR)/qload/verilator/%/obj/Vtb_skr_match_qload: $(MATCH_QLOAD_RTL) $(MATCH_QLOAD_TB)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_match_qload, $*"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) $(addprefix -G,$(call match_qload_params,$*)) \
	  --top-module tb_skr_match_qload --Mdir $(@D) -o Vtb_skr_match_qload -F $(MATCH_QLOAD_LIST) \
	  > $(@D)/../build.log 2>&1 || { tail -30 $(@D)/../build.log; exit 1; }

test-match-qload-verilator: $(MATCH_QLOAD_VERILATOR_BUILDS:%=$(MATCH_BUILD_DIR)/qload/verilator/%/obj/Vtb_skr_match_qload)
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@for build in $(MATCH_QLOAD_VERILATOR_BUILDS); do \
	  dir=$(MATCH_BUILD_DIR)/qload/verilator/$$build; \
	  start=$$(date +%s); status=0; \
	  rm -f $(UNIT_COVERAGE_DIR)/match_qload_$$build.dat; \
	  $$dir/obj/Vtb_skr_match_qload +verilator+seed+$(MATCH_QLOAD_SEED) +verilator+rand+reset+2 \
	    $(call unit_coverage_file,match_qload_$$build) $(match_qload_plusargs) \
	    > $$dir/run.log 2>&1 || status=$$?; \
	  echo "test-match-qload-verilator $$build: exit $$status after $$(( $$(date +%s) - start ))s"; \
	  test $$status -eq 0 || { tail -30 $$dir/run.log; exit 1; }; \
	  $(call match_qload_check,$$dir/run.log,verilator $$build) || exit 1; \
	done

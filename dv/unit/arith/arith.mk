# CORDIC AND RECIPROCAL SQUARE ROOT UNIT TESTS
# From the repository root: make -f dv/unit/arith/arith.mk test-arith

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

ARITH_BUILD ?= $(or $(BUILD),build)/unit/arith
ARITH_SEED ?= 1
ARITH_TABLES ?= rtl/refine/skr_kp_tables_pkg.sv
ARITH_SWEEP_STEP ?= 1
ARITH_VERILATOR_SWEEP_STEP ?= 16
ARITH_TESTS := cordic_vector cordic_rotate rsqrt
ARITH_UNIT_DIR := dv/unit/arith
ARITH_RTL := $(wildcard rtl/arith/*.sv) rtl/arith/arith.f
ARITH_LISTS = $(ARITH_BUILD)/tables.f rtl/arith/arith.f $(ARITH_UNIT_DIR)/tb_skr_$(1).f
ARITH_PLUSARGS := +seed=$(ARITH_SEED)

UNIT_COVERAGE += $(ARITH_TESTS:%=$(UNIT_COVERAGE_DIR)/arith_%.dat)
UNIT_VERILATOR_TARGETS += test-arith-verilator

.PHONY: test-arith test-arith-sim test-arith-verilator arith-force

test-arith: test-arith-sim test-arith-verilator

# The table package is named by absolute path, so that it can sit anywhere.
$(ARITH_BUILD)/tables.f: arith-force
	@mkdir -p $(@D)
	@test -s $(ARITH_TABLES) || { echo "test-arith: table package $(ARITH_TABLES) not found"; exit 1; }
	@echo "$(abspath $(ARITH_TABLES))" > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# A run passes when it exits 0 and its log ends with the testbench's own pass line.
arith_result = if [ $$status -eq 0 ] && grep -q "^tb_skr_$(1): PASS" $(2); then \
    echo "PASS $(1) $$(( $$(date +%s) - start ))s" > $(3); \
  else echo "FAIL $(1) $$(( $$(date +%s) - start ))s, see $(2)" > $(3); fi; \
  grep -h "^tb_skr_$(1): .* passed" $(2) || true; cat $(3)

arith_summary = passed=$$(cat $(1) | grep -c '^PASS'); failed=$$(cat $(1) | grep -c -v '^PASS'); \
  echo "$(2): $$passed passed, $$failed failed"; test $$failed -eq 0 && test $$passed -eq $(words $(ARITH_TESTS))

# SIMULATOR
test-arith-sim: $(ARITH_TESTS:%=$(ARITH_BUILD)/sim/%.result)
	@$(call arith_summary,$^,test-arith-sim)

$(ARITH_BUILD)/sim/%.result: $(ARITH_BUILD)/tables.f $(MODEL_LIB) arith-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(call ARITH_LISTS,$*),$(MODEL_SIM_LIB),tb_skr_$*,$(ARITH_SEED),$(ARITH_PLUSARGS) +sweep_step=$(ARITH_SWEEP_STEP),$(ARITH_BUILD)/sim/$*.log) \
	  || status=$$?; \
	$(call arith_result,$*,$(ARITH_BUILD)/sim/$*.log,$@)

# VERILATOR
ARITH_VERILATOR_DIR := $(ARITH_BUILD)/verilator

test-arith-verilator: $(ARITH_TESTS:%=$(ARITH_VERILATOR_DIR)/%.result)
	@$(call arith_summary,$^,test-arith-verilator)

$(ARITH_VERILATOR_DIR)/%/sim: $(MODEL_ARCHIVE) $(ARITH_BUILD)/tables.f \
    $(wildcard $(ARITH_TABLES)) $(ARITH_RTL) $(UNIT_PKG) $(ARITH_UNIT_DIR)/tb_skr_%.sv $(ARITH_UNIT_DIR)/tb_skr_%.f
	@mkdir -p $(@D)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_$* --Mdir $(@D) -o sim $(foreach list,$(call ARITH_LISTS,$*),-F $(list)) \
	  $(MODEL_ARCHIVE) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(ARITH_VERILATOR_DIR)/%.result: $(ARITH_VERILATOR_DIR)/%/sim arith-force
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); status=0; rm -f $(UNIT_COVERAGE_DIR)/arith_$*.dat; \
	$< +verilator+seed+$(ARITH_SEED) $(ARITH_PLUSARGS) +sweep_step=$(ARITH_VERILATOR_SWEEP_STEP) \
	  $(call unit_coverage_file,arith_$*) > $(ARITH_VERILATOR_DIR)/$*.log 2>&1 || status=$$?; \
	$(call arith_result,$*,$(ARITH_VERILATOR_DIR)/$*.log,$@)

arith-force:

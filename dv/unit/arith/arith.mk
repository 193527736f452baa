# CORDIC AND RECIPROCAL SQUARE ROOT UNIT TESTS
# From the repository root: make -f dv/unit/arith/arith.mk test-arith

ifndef sim_run
include tools/sim.mk
endif

ARITH_BUILD ?= $(or $(BUILD),build)/unit/arith
ARITH_SEED ?= 1
ARITH_TABLES ?= rtl/refine/skr_kp_tables_pkg.sv
ARITH_SWEEP_STEP ?= 1
ARITH_VERILATOR_SWEEP_STEP ?= 16
ARITH_CC ?= gcc
ARITH_VERILATOR ?= verilator
ARITH_TESTS := cordic_vector cordic_rotate rsqrt
ARITH_UNIT_DIR := dv/unit/arith
ARITH_MODEL_DIR := dv/model/c
ARITH_MODEL_SRCS := $(addprefix $(ARITH_MODEL_DIR)/,skr_model.c skr_keypoint.c skr_mem.c)
ARITH_RTL := $(wildcard rtl/arith/*.sv) rtl/arith/arith.f
ARITH_LISTS = $(ARITH_BUILD)/tables.f rtl/arith/arith.f $(ARITH_UNIT_DIR)/tb_skr_$(1).f
ARITH_PLUSARGS := +seed=$(ARITH_SEED)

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

$(ARITH_BUILD)/sim/%.result: $(ARITH_BUILD)/tables.f arith-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(call ARITH_LISTS,$*),$(ARITH_MODEL_SRCS),tb_skr_$*,$(ARITH_SEED),$(ARITH_PLUSARGS) +sweep_step=$(ARITH_SWEEP_STEP),$(ARITH_BUILD)/sim/$*.log) \
	  || status=$$?; \
	$(call arith_result,$*,$(ARITH_BUILD)/sim/$*.log,$@)

# VERILATOR
ARITH_VERILATOR_DIR := $(ARITH_BUILD)/verilator

test-arith-verilator: $(ARITH_TESTS:%=$(ARITH_VERILATOR_DIR)/%.result)
	@$(call arith_summary,$^,test-arith-verilator)

$(ARITH_VERILATOR_DIR)/libarith_dpi.a: $(ARITH_MODEL_SRCS) $(wildcard $(ARITH_MODEL_DIR)/*.h)
	@mkdir -p $(@D)/dpi
	cd $(@D)/dpi && $(ARITH_CC) -O2 -std=c11 -fPIC -I$(abspath $(ARITH_MODEL_DIR)) -c $(abspath $(ARITH_MODEL_SRCS))
	rm -f $@ && ar rcs $@ $(@D)/dpi/*.o

$(ARITH_VERILATOR_DIR)/%/sim: $(ARITH_VERILATOR_DIR)/libarith_dpi.a $(ARITH_BUILD)/tables.f \
    $(wildcard $(ARITH_TABLES)) $(ARITH_RTL) $(ARITH_UNIT_DIR)/tb_skr_%.sv $(ARITH_UNIT_DIR)/tb_skr_%.f
	@mkdir -p $(@D)
	$(ARITH_VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_skr_$* --Mdir $(@D) -o sim $(foreach list,$(call ARITH_LISTS,$*),-F $(list)) \
	  $(abspath $(ARITH_VERILATOR_DIR)/libarith_dpi.a) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(ARITH_VERILATOR_DIR)/%.result: $(ARITH_VERILATOR_DIR)/%/sim arith-force
	@start=$$(date +%s); status=0; \
	$< +verilator+seed+$(ARITH_SEED) $(ARITH_PLUSARGS) +sweep_step=$(ARITH_VERILATOR_SWEEP_STEP) > $(ARITH_VERILATOR_DIR)/$*.log 2>&1 || status=$$?; \
	$(call arith_result,$*,$(ARITH_VERILATOR_DIR)/$*.log,$@)

arith-force:

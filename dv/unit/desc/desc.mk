# DESCRIPTOR UNIT TEST
# From the repository root: make -f dv/unit/desc/desc.mk test-desc

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

DESC_BUILD ?= $(or $(BUILD),build)/unit/desc
DESC_SEED ?= 1
DESC_JOBS ?= 40
DESC_VERILATOR_JOBS ?= 40
DESC_CASES ?= dv/tests/cases
DESC_UNIT_DIR := dv/unit/desc
DESC_PACKAGES := rtl/pkg/skr_pkg.sv rtl/refine/skr_kp_tables_pkg.sv
DESC_LISTS = $(DESC_BUILD)/packages.f rtl/macros/macros.f rtl/common/common.f rtl/arith/arith.f \
  rtl/desc/desc.f dv/formal/props.f $(DESC_UNIT_DIR)/tb_skr_desc.f
DESC_RTL := $(DESC_PACKAGES) $(wildcard rtl/arith/*.sv rtl/common/*.sv rtl/desc/*.sv rtl/desc/desc.f) \
  $(wildcard dv/formal/*_props.sv dv/formal/props_bind.sv dv/formal/props.f)
desc_plusargs = +SEED=$(DESC_SEED) +JOBS=$(1) +CASES=$(abspath $(DESC_CASES))

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/desc.dat
UNIT_VERILATOR_TARGETS += test-desc-verilator

.PHONY: test-desc test-desc-sim test-desc-verilator desc-force

test-desc: test-desc-sim test-desc-verilator

# The shared packages sit in other units' folders and are named by absolute path.
$(DESC_BUILD)/packages.f: desc-force
	@mkdir -p $(@D)
	@for file in $(DESC_PACKAGES); do \
	  test -s $$file || { echo "test-desc: $$file not found"; exit 1; }; done
	@printf '%s\n' $(abspath $(DESC_PACKAGES)) > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# A run passes when it exits 0 and its summary line counts records and no failure.
desc_check = grep -q -E "^tb_skr_desc: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-desc $(2): FAILED, see $(1)"; exit 1; }; \
  grep -E "^tb_skr_desc: (clocks per job|[0-9]+ passed)" $(1) | sed 's/^/$(2): /'

# SIMULATOR
# The second run starts every flop of the unit at a random value, so a missing
# reset shows up as a mismatch.
DESC_SIM_RUNS := four_state random_start
desc_sim_flags.four_state :=
desc_sim_flags.random_start = $(call sim_random_start,$(DESC_SEED),skr_desc)

test-desc-sim: $(DESC_SIM_RUNS:%=$(DESC_BUILD)/sim/%.pass)

$(DESC_BUILD)/sim/%.pass: $(DESC_BUILD)/packages.f $(MODEL_LIB) desc-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(DESC_LISTS),$(desc_sim_flags.$*) $(MODEL_SIM_LIB),tb_skr_desc,$(DESC_SEED),$(call desc_plusargs,$(DESC_JOBS)),$(DESC_BUILD)/sim/$*.log) \
	  || status=$$?; \
	echo "test-desc-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(DESC_BUILD)/sim/$*.log; exit 1; }
	@$(call desc_check,$(DESC_BUILD)/sim/$*.log,simulator $*)
	@touch $@

# VERILATOR
DESC_VERILATOR_DIR := $(DESC_BUILD)/verilator

$(DESC_VERILATOR_DIR)/obj/Vtb_skr_desc: $(MODEL_ARCHIVE) $(DESC_BUILD)/packages.f \
    $(DESC_RTL) $(UNIT_PKG) $(DESC_UNIT_DIR)/tb_skr_desc.sv $(DESC_UNIT_DIR)/tb_skr_desc.f
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_desc"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_desc --Mdir $(@D) -o Vtb_skr_desc $(foreach list,$(DESC_LISTS),-F $(list)) \
	  $(MODEL_ARCHIVE) > $(DESC_VERILATOR_DIR)/build.log 2>&1 \
	  || { tail -30 $(DESC_VERILATOR_DIR)/build.log; exit 1; }

test-desc-verilator: $(DESC_VERILATOR_DIR)/obj/Vtb_skr_desc
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); status=0; rm -f $(UNIT_COVERAGE_DIR)/desc.dat; \
	$< +verilator+seed+$(DESC_SEED) $(call unit_coverage_file,desc) \
	  $(call desc_plusargs,$(DESC_VERILATOR_JOBS)) \
	  > $(DESC_VERILATOR_DIR)/run.log 2>&1 || status=$$?; \
	echo "test-desc-verilator: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(DESC_VERILATOR_DIR)/run.log; exit 1; }
	@$(call desc_check,$(DESC_VERILATOR_DIR)/run.log,verilator)

desc-force:

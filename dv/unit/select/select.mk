# KEYPOINT SELECTOR UNIT TEST
# From the repository root: make -f dv/unit/select/select.mk test-select

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

SELECT_UNIT_DIR := dv/unit/select
SELECT_BUILD_DIR ?= $(or $(BUILD),build)/unit/select
SELECT_SEED ?= 1
SELECT_LIST := $(SELECT_UNIT_DIR)/tb_skr_select.f
SELECT_VERILATOR_DIR := $(SELECT_BUILD_DIR)/verilator
SELECT_RTL := rtl/pkg/skr_pkg.sv rtl/refine/skr_refine_pkg.sv $(wildcard rtl/common/*.sv rtl/select/*.sv rtl/select/select.f) \
  rtl/seq/skr_select_ctrl.sv rtl/seq/skr_kp_queue.sv \
  rtl/seq/skr_cand_rows.sv \
  $(wildcard dv/formal/*_props.sv dv/formal/props_bind.sv dv/formal/props.f)
SELECT_TB := $(wildcard $(SELECT_UNIT_DIR)/*.sv $(SELECT_UNIT_DIR)/*.svh) $(SELECT_LIST)
SELECT_PLUSARGS = +SEED=$(SELECT_SEED)

# A run passes when it exits 0 and its summary line counts checks and no failure.
select_check = grep -q -E "^tb_skr_select: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-select $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_select: " $(1) | sed 's/^/$(2): /'

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/select.dat
UNIT_VERILATOR_TARGETS += test-select-verilator

.PHONY: test-select test-select-sim test-select-verilator select-force

test-select: test-select-sim test-select-verilator

# SIMULATOR
# The second run starts every flop of the selector at a random value, so a
# missing reset shows up as a failure.
SELECT_SIM_RUNS := four_state random_start
select_sim_flags.four_state :=
select_sim_flags.random_start = $(call sim_random_start,$(SELECT_SEED),skr_select_core)

test-select-sim: $(SELECT_SIM_RUNS:%=$(SELECT_BUILD_DIR)/sim/%.pass)

$(SELECT_BUILD_DIR)/sim/%.pass: select-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(SELECT_LIST),$(select_sim_flags.$*),tb_skr_select,$(SELECT_SEED),$(SELECT_PLUSARGS),$(SELECT_BUILD_DIR)/sim/$*.log) \
	  || status=$$?; \
	echo "test-select-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(SELECT_BUILD_DIR)/sim/$*.log; exit 1; }
	@$(call select_check,$(SELECT_BUILD_DIR)/sim/$*.log,simulator $*)
	@touch $@

# VERILATOR
$(SELECT_VERILATOR_DIR)/obj/Vtb_skr_select: $(SELECT_RTL) $(SELECT_TB)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_select"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_select --Mdir $(@D) -o Vtb_skr_select -F $(SELECT_LIST) \
	  > $(SELECT_VERILATOR_DIR)/build.log 2>&1 \
	  || { tail -30 $(SELECT_VERILATOR_DIR)/build.log; exit 1; }

test-select-verilator: $(SELECT_VERILATOR_DIR)/obj/Vtb_skr_select
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	rm -f $(UNIT_COVERAGE_DIR)/select.dat; \
	$< +verilator+seed+$(SELECT_SEED) +verilator+rand+reset+2 \
	  $(call unit_coverage_file,select) $(SELECT_PLUSARGS) \
	  > $(SELECT_VERILATOR_DIR)/run.log 2>&1 || status=$$?; \
	echo "test-select-verilator: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(SELECT_VERILATOR_DIR)/run.log; exit 1; }
	@$(call select_check,$(SELECT_VERILATOR_DIR)/run.log,verilator)

select-force:

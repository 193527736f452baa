# WINDOW MEMORY UNIT TEST
# From the repository root: make -f dv/unit/window/window.mk test-window

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

WINDOW_UNIT_DIR := dv/unit/window
WINDOW_BUILD_DIR ?= $(or $(BUILD),build)/unit/window
WINDOW_SEED ?= 1
WINDOW_CASES ?= dv/tests/cases
WINDOW_LIST := $(WINDOW_UNIT_DIR)/tb_skr_window.f
WINDOW_VERILATOR_DIR := $(WINDOW_BUILD_DIR)/verilator
WINDOW_RTL := rtl/pkg/skr_pkg.sv rtl/seq/skr_freeze.sv $(wildcard rtl/common/*.sv rtl/window/*.sv rtl/window/window.f) \
  $(wildcard dv/formal/*_props.sv dv/formal/props_bind.sv dv/formal/props.f)
WINDOW_PLUSARGS = +SEED=$(WINDOW_SEED) +CASES=$(abspath $(WINDOW_CASES))

# A run passes when it exits 0 and its summary line counts samples and no failure.
window_check = grep -q -E "^tb_skr_window: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-window $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_window: " $(1) | sed 's/^/$(2): /'

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/window.dat
UNIT_VERILATOR_TARGETS += test-window-verilator

.PHONY: test-window test-window-sim test-window-verilator window-force

test-window: test-window-sim test-window-verilator

# SIMULATOR
# The second run starts every flop of the window at a random value, so a
# missing reset shows up as a failure.
WINDOW_SIM_RUNS := four_state random_start
window_sim_flags.four_state :=
window_sim_flags.random_start = $(call sim_random_start,$(WINDOW_SEED),skr_window)

test-window-sim: $(WINDOW_SIM_RUNS:%=$(WINDOW_BUILD_DIR)/sim/%.pass)

$(WINDOW_BUILD_DIR)/sim/%.pass: $(MODEL_LIB) window-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(WINDOW_LIST),$(window_sim_flags.$*) $(MODEL_SIM_LIB),tb_skr_window,$(WINDOW_SEED),$(WINDOW_PLUSARGS),$(WINDOW_BUILD_DIR)/sim/$*.log) \
	  || status=$$?; \
	echo "test-window-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(WINDOW_BUILD_DIR)/sim/$*.log; exit 1; }
	@$(call window_check,$(WINDOW_BUILD_DIR)/sim/$*.log,simulator $*)
	@touch $@

# VERILATOR
$(WINDOW_VERILATOR_DIR)/obj/Vtb_skr_window: $(MODEL_ARCHIVE) $(WINDOW_RTL) $(UNIT_PKG) $(UNIT_COVER_DIR)/skr_cover_freeze.sv \
    $(WINDOW_UNIT_DIR)/tb_skr_window.sv $(WINDOW_LIST)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_window"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_window --Mdir $(@D) -o Vtb_skr_window -F $(WINDOW_LIST) \
	  $(UNIT_COVER_DIR)/skr_cover_freeze.sv \
	  $(MODEL_ARCHIVE) > $(WINDOW_VERILATOR_DIR)/build.log 2>&1 \
	  || { tail -30 $(WINDOW_VERILATOR_DIR)/build.log; exit 1; }

test-window-verilator: $(WINDOW_VERILATOR_DIR)/obj/Vtb_skr_window
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	rm -f $(UNIT_COVERAGE_DIR)/window.dat; \
	$< +verilator+seed+$(WINDOW_SEED) +verilator+rand+reset+2 \
	  $(call unit_coverage_file,window) $(WINDOW_PLUSARGS) \
	  > $(WINDOW_VERILATOR_DIR)/run.log 2>&1 || status=$$?; \
	echo "test-window-verilator: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(WINDOW_VERILATOR_DIR)/run.log; exit 1; }
	@$(call window_check,$(WINDOW_VERILATOR_DIR)/run.log,verilator)

window-force:

# DESCRIPTOR UNIT TEST
# From the repository root: make -f dv/unit/desc/desc.mk test-desc

ifndef sim_run
include tools/sim.mk
endif

DESC_BUILD ?= $(or $(BUILD),build)/unit/desc
DESC_SEED ?= 1
DESC_JOBS ?= 40
DESC_VERILATOR_JOBS ?= 40
DESC_CASES ?= dv/tests/cases
DESC_CC ?= gcc
DESC_VERILATOR ?= verilator
DESC_UNIT_DIR := dv/unit/desc
DESC_MODEL_DIR := dv/model/c
DESC_MODEL_SRCS := $(addprefix $(DESC_MODEL_DIR)/,skr_model.c skr_keypoint.c skr_mem.c)
DESC_PACKAGES := rtl/pkg/skr_pkg.sv rtl/refine/skr_kp_tables_pkg.sv
DESC_LISTS = $(DESC_BUILD)/packages.f rtl/macros/macros.f rtl/common/common.f rtl/arith/arith.f \
  rtl/desc/desc.f $(DESC_UNIT_DIR)/tb_skr_desc.f
DESC_RTL := $(DESC_PACKAGES) $(wildcard rtl/arith/*.sv rtl/common/*.sv rtl/desc/*.sv rtl/desc/desc.f)
desc_plusargs = +SEED=$(DESC_SEED) +JOBS=$(1) +CASES=$(abspath $(DESC_CASES))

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

$(DESC_BUILD)/sim/%.pass: $(DESC_BUILD)/packages.f desc-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(DESC_LISTS),$(desc_sim_flags.$*) $(DESC_MODEL_SRCS),tb_skr_desc,$(DESC_SEED),$(call desc_plusargs,$(DESC_JOBS)),$(DESC_BUILD)/sim/$*.log) \
	  || status=$$?; \
	echo "test-desc-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(DESC_BUILD)/sim/$*.log; exit 1; }
	@$(call desc_check,$(DESC_BUILD)/sim/$*.log,simulator $*)
	@touch $@

# VERILATOR
DESC_VERILATOR_DIR := $(DESC_BUILD)/verilator

$(DESC_VERILATOR_DIR)/libdesc_model.a: $(DESC_MODEL_SRCS) $(wildcard $(DESC_MODEL_DIR)/*.h)
	@mkdir -p $(@D)/model
	@cd $(@D)/model && $(DESC_CC) -O2 -std=c11 -fPIC -I$(abspath $(DESC_MODEL_DIR)) -c $(abspath $(DESC_MODEL_SRCS))
	@rm -f $@ && ar rcs $@ $(@D)/model/*.o

$(DESC_VERILATOR_DIR)/obj/Vtb_skr_desc: $(DESC_VERILATOR_DIR)/libdesc_model.a $(DESC_BUILD)/packages.f \
    $(DESC_RTL) $(DESC_UNIT_DIR)/tb_skr_desc.sv $(DESC_UNIT_DIR)/tb_skr_desc.f
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_desc"
	@$(DESC_VERILATOR) --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_skr_desc --Mdir $(@D) -o Vtb_skr_desc $(foreach list,$(DESC_LISTS),-F $(list)) \
	  $(abspath $(DESC_VERILATOR_DIR)/libdesc_model.a) > $(DESC_VERILATOR_DIR)/build.log 2>&1 \
	  || { tail -30 $(DESC_VERILATOR_DIR)/build.log; exit 1; }

test-desc-verilator: $(DESC_VERILATOR_DIR)/obj/Vtb_skr_desc
	@start=$$(date +%s); status=0; \
	$< +verilator+seed+$(DESC_SEED) +verilator+coverage+file+$(DESC_VERILATOR_DIR)/coverage.dat \
	  $(call desc_plusargs,$(DESC_VERILATOR_JOBS)) \
	  > $(DESC_VERILATOR_DIR)/run.log 2>&1 || status=$$?; \
	echo "test-desc-verilator: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(DESC_VERILATOR_DIR)/run.log; exit 1; }
	@$(call desc_check,$(DESC_VERILATOR_DIR)/run.log,verilator)

desc-force:

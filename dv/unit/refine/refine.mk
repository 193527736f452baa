# REFINER AND RECIPROCAL UNIT TESTS
# From the repository root: make -f dv/unit/refine/refine.mk test-recip test-refine

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

REFINE_UNIT_DIR := dv/unit/refine
REFINE_BUILD_DIR ?= $(or $(BUILD),build)/unit/refine
REFINE_SEED ?= 1
REFINE_COUNT ?= 24000
REFINE_LISTS := rtl/macros/macros.f rtl/common/common.f rtl/refine/refine.f dv/formal/props.f
REFINE_PKG := rtl/pkg/skr_pkg.sv
REFINE_MODEL_DIR := dv/model/c
REFINE_VERILATOR_FLAGS ?=
REFINE_TESTS := tb_skr_recip tb_skr_refine
REFINE_PLUSARGS = +seed=$(REFINE_SEED) +count=$(REFINE_COUNT)

# A run passes when it exits 0 and its summary line counts no failure.
refine_check = grep -q -E "^$(1): [1-9][0-9]* passed, 0 failed" $(2) || (tail -20 $(2); exit 1)

UNIT_COVERAGE += $(REFINE_TESTS:%=$(UNIT_COVERAGE_DIR)/refine_%.dat)
UNIT_VERILATOR_TARGETS += test-recip-verilator test-refine-verilator

.PHONY: refine-tables refine-force
.PHONY: test-recip test-refine test-recip-sim test-refine-sim test-recip-verilator test-refine-verilator

test-recip: test-recip-sim test-recip-verilator

test-refine: test-refine-sim test-refine-verilator

test-recip-sim: $(REFINE_BUILD_DIR)/tb_skr_recip.sim.pass

test-refine-sim: $(REFINE_BUILD_DIR)/tb_skr_refine.sim.pass

test-recip-verilator: $(REFINE_BUILD_DIR)/tb_skr_recip.verilator.pass

test-refine-verilator: $(REFINE_BUILD_DIR)/tb_skr_refine.verilator.pass

# SIMULATOR
$(REFINE_BUILD_DIR)/%.sim.pass: $(MODEL_LIB) refine-force
	@mkdir -p $(REFINE_BUILD_DIR)
	@rm -f $@
	$(call sim_run,$(REFINE_LISTS),$(REFINE_PKG) $(UNIT_PKG) $(REFINE_UNIT_DIR)/$*.sv $(MODEL_SIM_LIB),$*,$(REFINE_SEED),$(REFINE_PLUSARGS),$(REFINE_BUILD_DIR)/$*.sim.log) || (tail -20 $(REFINE_BUILD_DIR)/$*.sim.log; exit 1)
	@$(call refine_check,$*,$(REFINE_BUILD_DIR)/$*.sim.log)
	@grep "^$*: " $(REFINE_BUILD_DIR)/$*.sim.log | tail -1 > $@
	@echo "$* in the simulator: $$(cat $@)"

# VERILATOR
define refine_verilator_rules
$(REFINE_BUILD_DIR)/verilator/$(1)/V$(1): $(MODEL_ARCHIVE) refine-force
	@mkdir -p $(REFINE_BUILD_DIR)/verilator/$(1)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) --x-assign unique --x-initial unique $(REFINE_VERILATOR_FLAGS) \
		--top-module $(1) --Mdir $(REFINE_BUILD_DIR)/verilator/$(1) $(REFINE_PKG) $(foreach list,$(REFINE_LISTS),-F $(list)) \
		$(UNIT_PKG) $(REFINE_UNIT_DIR)/$(1).sv $(MODEL_ARCHIVE) \
		> $(REFINE_BUILD_DIR)/$(1).verilator_build.log 2>&1 || (tail -20 $(REFINE_BUILD_DIR)/$(1).verilator_build.log; exit 1)

$(REFINE_BUILD_DIR)/$(1).verilator.pass: $(REFINE_BUILD_DIR)/verilator/$(1)/V$(1) refine-force
	@rm -f $$@ $(UNIT_COVERAGE_DIR)/refine_$(1).dat
	@mkdir -p $(UNIT_COVERAGE_DIR)
	$$< +verilator+seed+$(REFINE_SEED) +verilator+rand+reset+2 $(REFINE_PLUSARGS) $(call unit_coverage_file,refine_$(1)) \
		> $(REFINE_BUILD_DIR)/$(1).verilator.log 2>&1 \
		|| (tail -20 $(REFINE_BUILD_DIR)/$(1).verilator.log; exit 1)
	@$$(call refine_check,$(1),$(REFINE_BUILD_DIR)/$(1).verilator.log)
	@grep "^$(1): " $(REFINE_BUILD_DIR)/$(1).verilator.log | tail -1 > $$@
	@echo "$(1) in Verilator: $$$$(cat $$@)"
endef

$(foreach test,$(REFINE_TESTS),$(eval $(call refine_verilator_rules,$(test))))

# Rewrites the generated table package in the house format.
refine-tables:
	@mkdir -p $(REFINE_BUILD_DIR)
	python3 $(REFINE_MODEL_DIR)/gen_tables.py $(REFINE_BUILD_DIR)/skr_tables.h --sv rtl/refine/skr_kp_tables_pkg.sv
	verible-verilog-format --inplace rtl/refine/skr_kp_tables_pkg.sv

refine-force:

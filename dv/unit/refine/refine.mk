# REFINER AND RECIPROCAL UNIT TESTS
# From the repository root: make -f dv/unit/refine/refine.mk test-recip test-refine

ifndef sim_run
include tools/sim.mk
endif

REFINE_UNIT_DIR := dv/unit/refine
REFINE_BUILD_DIR ?= $(or $(BUILD),build)/unit/refine
REFINE_SEED ?= 1
REFINE_COUNT ?= 24000
REFINE_LISTS := rtl/macros/macros.f rtl/common/common.f rtl/refine/refine.f
REFINE_PKG := rtl/pkg/skr_pkg.sv
REFINE_MODEL_DIR := dv/model/c
REFINE_MODEL_SRCS := $(REFINE_MODEL_DIR)/skr_model.c $(REFINE_MODEL_DIR)/skr_keypoint.c $(REFINE_MODEL_DIR)/skr_mem.c
REFINE_CC ?= gcc
REFINE_CFLAGS := -O2 -std=c11 -fPIC -I$(abspath $(REFINE_MODEL_DIR))
REFINE_VERILATOR ?= verilator
REFINE_VERILATOR_FLAGS ?=
REFINE_TESTS := tb_skr_recip tb_skr_refine
REFINE_PLUSARGS = +seed=$(REFINE_SEED) +count=$(REFINE_COUNT)

# A run passes when it exits 0 and its summary line counts no failure.
refine_check = grep -q -E "^$(1): [1-9][0-9]* passed, 0 failed" $(2) || (tail -20 $(2); exit 1)

.PHONY: refine-tables refine-force
.PHONY: test-recip test-refine test-recip-sim test-refine-sim test-recip-verilator test-refine-verilator

test-recip: test-recip-sim test-recip-verilator

test-refine: test-refine-sim test-refine-verilator

test-recip-sim: $(REFINE_BUILD_DIR)/tb_skr_recip.sim.pass

test-refine-sim: $(REFINE_BUILD_DIR)/tb_skr_refine.sim.pass

test-recip-verilator: $(REFINE_BUILD_DIR)/tb_skr_recip.verilator.pass

test-refine-verilator: $(REFINE_BUILD_DIR)/tb_skr_refine.verilator.pass

# SIMULATOR
$(REFINE_BUILD_DIR)/%.sim.pass: refine-force
	@mkdir -p $(REFINE_BUILD_DIR)
	@rm -f $@
	$(call sim_run,$(REFINE_LISTS),$(REFINE_PKG) $(REFINE_UNIT_DIR)/$*.sv $(REFINE_MODEL_SRCS),$*,$(REFINE_SEED),$(REFINE_PLUSARGS),$(REFINE_BUILD_DIR)/$*.sim.log) || (tail -20 $(REFINE_BUILD_DIR)/$*.sim.log; exit 1)
	@$(call refine_check,$*,$(REFINE_BUILD_DIR)/$*.sim.log)
	@grep "^$*: " $(REFINE_BUILD_DIR)/$*.sim.log | tail -1 > $@
	@echo "$* in the simulator: $$(cat $@)"

# VERILATOR
$(REFINE_BUILD_DIR)/libskr_model.a: $(REFINE_MODEL_SRCS) $(REFINE_MODEL_DIR)/skr_model.h
	@mkdir -p $(REFINE_BUILD_DIR)/model
	cd $(REFINE_BUILD_DIR)/model && $(REFINE_CC) $(REFINE_CFLAGS) -c $(abspath $(REFINE_MODEL_SRCS))
	rm -f $@ && ar rcs $@ $(REFINE_BUILD_DIR)/model/*.o

define refine_verilator_rules
$(REFINE_BUILD_DIR)/verilator/$(1)/V$(1): $(REFINE_BUILD_DIR)/libskr_model.a refine-force
	@mkdir -p $(REFINE_BUILD_DIR)/verilator/$(1)
	$(REFINE_VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j 0 $(REFINE_VERILATOR_FLAGS) \
		--top-module $(1) --Mdir $(REFINE_BUILD_DIR)/verilator/$(1) $(REFINE_PKG) $(foreach list,$(REFINE_LISTS),-F $(list)) \
		$(REFINE_UNIT_DIR)/$(1).sv $(abspath $(REFINE_BUILD_DIR)/libskr_model.a) \
		> $(REFINE_BUILD_DIR)/$(1).verilator_build.log 2>&1 || (tail -20 $(REFINE_BUILD_DIR)/$(1).verilator_build.log; exit 1)

$(REFINE_BUILD_DIR)/$(1).verilator.pass: $(REFINE_BUILD_DIR)/verilator/$(1)/V$(1) refine-force
	@rm -f $$@
	$$< +verilator+seed+$(REFINE_SEED) +verilator+rand+reset+2 $(REFINE_PLUSARGS) > $(REFINE_BUILD_DIR)/$(1).verilator.log 2>&1 \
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

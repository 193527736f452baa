# FETCH, WRITER AND COMMON BLOCK UNIT TESTS
ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

FETCH_UNIT_DIR := dv/unit/fetch
FETCH_BUILD_DIR ?= $(or $(BUILD),build)/unit/fetch
FETCH_SEED ?= 1
FETCH_LISTS := rtl/macros/macros.f rtl/common/common.f rtl/fetch/fetch.f dv/formal/props.f
FETCH_PKG := rtl/pkg/skr_pkg.sv
FETCH_VERILATOR_FLAGS ?=

# Each testbench prints its own PASS line only when every check held. A test
# name maps to its testbench and top parameters.
FETCH_TESTS := tb_skr_common tb_skr_fetch tb_skr_ring_writer tb_skr_ring_writer_desc0 \
  tb_skr_base_writer
fetch_tb = $(or $(FETCH_TB.$(1)),$(1))
FETCH_TB.tb_skr_ring_writer_desc0 := tb_skr_ring_writer
FETCH_PARAMS.tb_skr_ring_writer_desc0 := -GDESC_EN=0

FETCH_COVERAGE := $(FETCH_TESTS:%=$(UNIT_COVERAGE_DIR)/fetch_%.dat)
UNIT_COVERAGE += $(FETCH_COVERAGE)
UNIT_VERILATOR_TARGETS += test-fetch-verilator

.PHONY: test-fetch test-fetch-sim test-fetch-verilator
.PHONY: $(addprefix test-fetch-sim-,$(FETCH_TESTS)) $(addprefix test-fetch-verilator-,$(FETCH_TESTS))

test-fetch: test-fetch-sim test-fetch-verilator

test-fetch-sim: $(addprefix test-fetch-sim-,$(FETCH_TESTS))

test-fetch-verilator: $(addprefix test-fetch-verilator-,$(FETCH_TESTS))

$(addprefix test-fetch-sim-,$(FETCH_TESTS)): test-fetch-sim-%:
	@mkdir -p $(FETCH_BUILD_DIR)
	$(call sim_run,$(FETCH_LISTS),$(FETCH_PKG) $(UNIT_PKG) $(FETCH_UNIT_DIR)/$(call fetch_tb,$*).sv,$(call fetch_tb,$*),$(FETCH_SEED),$(FETCH_PARAMS.$*) +seed=$(FETCH_SEED),$(FETCH_BUILD_DIR)/$*.sim.log) || (tail -20 $(FETCH_BUILD_DIR)/$*.sim.log; exit 1)
	@grep -q "^PASS $(call fetch_tb,$*)" $(FETCH_BUILD_DIR)/$*.sim.log || (tail -20 $(FETCH_BUILD_DIR)/$*.sim.log; exit 1)
	@echo "test-fetch-sim-$*: passed"

$(addprefix test-fetch-verilator-,$(FETCH_TESTS)): test-fetch-verilator-%:
	@mkdir -p $(FETCH_BUILD_DIR)/verilator $(UNIT_COVERAGE_DIR)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) $(FETCH_VERILATOR_FLAGS) \
		--top-module $(call fetch_tb,$*) $(FETCH_PARAMS.$*) --Mdir $(FETCH_BUILD_DIR)/verilator/$* \
		$(FETCH_PKG) $(foreach list,$(FETCH_LISTS),-F $(list)) $(UNIT_PKG) $(FETCH_UNIT_DIR)/$(call fetch_tb,$*).sv \
		$(UNIT_COVER_DIR)/skr_cover_fetch.sv $(UNIT_COVER_DIR)/skr_cover_ring.sv \
		> $(FETCH_BUILD_DIR)/$*.verilator_build.log 2>&1 || (tail -20 $(FETCH_BUILD_DIR)/$*.verilator_build.log; exit 1)
	rm -f $(UNIT_COVERAGE_DIR)/fetch_$*.dat
	$(FETCH_BUILD_DIR)/verilator/$*/V$(call fetch_tb,$*) +verilator+seed+$(FETCH_SEED) +seed=$(FETCH_SEED) \
		$(call unit_coverage_file,fetch_$*) \
		> $(FETCH_BUILD_DIR)/$*.verilator.log 2>&1 || (tail -20 $(FETCH_BUILD_DIR)/$*.verilator.log; exit 1)
	@grep -q "^PASS $(call fetch_tb,$*)" $(FETCH_BUILD_DIR)/$*.verilator.log || (tail -20 $(FETCH_BUILD_DIR)/$*.verilator.log; exit 1)
	@echo "test-fetch-verilator-$*: passed"

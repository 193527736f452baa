# RECORD MERGE UNIT TEST
# From the repository root: make -f dv/unit/merge/merge.mk test-merge

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

MERGE_UNIT_DIR := dv/unit/merge
MERGE_BUILD_DIR ?= $(or $(BUILD),build)/unit/merge
MERGE_SEED ?= 1
MERGE_FRAMES ?= 150
MERGE_LIST := $(MERGE_UNIT_DIR)/tb_skr_merge.f
MERGE_VERILATOR_DIR := $(MERGE_BUILD_DIR)/verilator
MERGE_RTL := rtl/pkg/skr_pkg.sv rtl/fetch/skr_axi_wr_core.sv rtl/fetch/skr_axi_wr_arb.sv \
  rtl/fetch/skr_ring_writer_core.sv rtl/fetch/skr_ring_writer.sv \
  $(wildcard rtl/common/*.sv rtl/merge/*.sv rtl/merge/merge.f) \
  $(wildcard dv/formal/*_props.sv dv/formal/props_bind.sv dv/formal/props.f)
MERGE_TB := $(MERGE_UNIT_DIR)/tb_skr_merge.sv $(MERGE_LIST)
merge_plusargs = +seed=$(MERGE_SEED) +frames=$(1)

# A run passes when it exits 0 and its summary line counts frames and no failure.
merge_check = grep -q -E "^tb_skr_merge: [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-merge $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^tb_skr_merge: " $(1) | sed 's/^/$(2): /'

UNIT_COVERAGE += $(UNIT_COVERAGE_DIR)/merge.dat
UNIT_VERILATOR_TARGETS += test-merge-verilator

.PHONY: test-merge test-merge-sim test-merge-verilator perf-merge-unit merge-force

test-merge: test-merge-sim test-merge-verilator

# SIMULATOR
# Both builds run from unknown flops. One more run starts every flop of the merge
# and the ring writer at a random value, so a missing reset shows up as a failure.
MERGE_SIM_RUNS := desc1 desc0 random_start
merge_sim_flags.desc1 :=
merge_sim_flags.desc0 := $(call sim_param,DESC_EN,0)
merge_sim_flags.random_start = $(call sim_random_start,$(MERGE_SEED),skr_merge) \
  $(call sim_random_start,$(MERGE_SEED),skr_ring_writer)
merge_frames.desc1 := $(MERGE_FRAMES)
merge_frames.desc0 := $(MERGE_FRAMES)
merge_frames.random_start := 40

test-merge-sim: $(MERGE_SIM_RUNS:%=$(MERGE_BUILD_DIR)/sim/%.pass)

$(MERGE_BUILD_DIR)/sim/%.pass: merge-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(MERGE_LIST),$(merge_sim_flags.$*),tb_skr_merge,$(MERGE_SEED),$(call merge_plusargs,$(merge_frames.$*)),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-merge-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call merge_check,$(@D)/$*.log,simulator $*)
	@touch $@

# The merge's clocks per record on a longer pass, at a mean read latency of 64 clocks.
perf-merge-unit: merge-force
	@mkdir -p $(MERGE_BUILD_DIR)/sim
	@status=0; \
	$(call sim_run,$(MERGE_LIST),,tb_skr_merge,$(MERGE_SEED),$(call merge_plusargs,0) +perf,$(MERGE_BUILD_DIR)/sim/perf.log) \
	  || status=$$?; \
	test $$status -eq 0 || { tail -30 $(MERGE_BUILD_DIR)/sim/perf.log; exit 1; }
	@grep -h "merge clocks per record" $(MERGE_BUILD_DIR)/sim/perf.log
	@$(call merge_check,$(MERGE_BUILD_DIR)/sim/perf.log,perf-merge-unit)

# VERILATOR
$(MERGE_VERILATOR_DIR)/obj/Vtb_skr_merge: $(MERGE_RTL) $(MERGE_TB) $(UNIT_COVER_DIR)/skr_cover_ring.sv
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_merge"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_merge --Mdir $(@D) -o Vtb_skr_merge -F $(MERGE_LIST) $(UNIT_COVER_DIR)/skr_cover_ring.sv \
	  > $(MERGE_VERILATOR_DIR)/build.log 2>&1 || { tail -30 $(MERGE_VERILATOR_DIR)/build.log; exit 1; }

test-merge-verilator: $(MERGE_VERILATOR_DIR)/obj/Vtb_skr_merge
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	rm -f $(UNIT_COVERAGE_DIR)/merge.dat; \
	$< +verilator+seed+$(MERGE_SEED) +verilator+rand+reset+2 \
	  $(call unit_coverage_file,merge) $(call merge_plusargs,$(MERGE_FRAMES)) \
	  > $(MERGE_VERILATOR_DIR)/run.log 2>&1 || status=$$?; \
	echo "test-merge-verilator: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(MERGE_VERILATOR_DIR)/run.log; exit 1; }
	@$(call merge_check,$(MERGE_VERILATOR_DIR)/run.log,verilator)

merge-force:

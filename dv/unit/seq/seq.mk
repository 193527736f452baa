# FRAME SEQUENCER UNIT TEST
# From the repository root: make -f dv/unit/seq/seq.mk test-seq

ifndef UNIT_BUILD
include dv/unit/common/unit.mk
endif

SEQ_UNIT_DIR := dv/unit/seq
SEQ_BUILD_DIR ?= $(or $(BUILD),build)/unit/seq
SEQ_SEEDS ?= 1 2 3
SEQ_FRAMES ?= 2000
SEQ_LIST := $(SEQ_UNIT_DIR)/tb_skr_seq.f
SEQ_VERILATOR_DIR := $(SEQ_BUILD_DIR)/verilator
SEQ_RTL := rtl/pkg/skr_pkg.sv rtl/seq/skr_cfg_check.sv rtl/seq/skr_seq.sv
seq_plusargs = +seed=$(1) +frames=$(SEQ_FRAMES)

# The start checks and their range pipeline have a testbench of their own.
CHECK_EPISODES ?= 4000
CHECK_LIST := $(SEQ_UNIT_DIR)/tb_skr_cfg_check.f
CHECK_BUILD_DIR := $(SEQ_BUILD_DIR)/cfg_check
CHECK_RTL := rtl/pkg/skr_pkg.sv rtl/seq/skr_cfg_ranges.sv rtl/seq/skr_cfg_check.sv
check_plusargs = +seed=$(1) +episodes=$(CHECK_EPISODES)

# A run passes when it exits 0 and its summary line counts runs and no failure.
# $(call seq_check,LOG,LABEL,BENCH)
seq_check = grep -q -E "^$(3): [1-9][0-9]* passed, 0 failed" $(1) \
  || { tail -30 $(1); echo "test-seq $(2): FAILED, see $(1)"; exit 1; }; \
  grep -h -E "^$(3): " $(1) | sed "s/^/$(2): /"

UNIT_COVERAGE += $(SEQ_SEEDS:%=$(UNIT_COVERAGE_DIR)/seq_seed%.dat) $(SEQ_SEEDS:%=$(UNIT_COVERAGE_DIR)/seq_check_seed%.dat)
UNIT_VERILATOR_TARGETS += test-seq-verilator

.PHONY: test-seq test-seq-sim test-seq-verilator seq-force

test-seq: test-seq-sim test-seq-verilator

# SIMULATOR
# Every seed runs from unknown flops. One more run starts every flop of the
# sequencer at a random value, so a missing reset shows up as a failure.
SEQ_SIM_RUNS := $(SEQ_SEEDS:%=four_state_%) random_start_$(firstword $(SEQ_SEEDS))
seq_seed = $(lastword $(subst _, ,$(1)))
seq_sim_flags = $(if $(filter random_start_%,$(1)),$(call sim_random_start,$(call seq_seed,$(1)),skr_seq))

test-seq-sim: $(SEQ_SIM_RUNS:%=$(SEQ_BUILD_DIR)/sim/%.pass) $(SEQ_SIM_RUNS:%=$(CHECK_BUILD_DIR)/sim/%.pass)

$(SEQ_BUILD_DIR)/sim/%.pass: seq-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(SEQ_LIST),$(call seq_sim_flags,$*),tb_skr_seq,$(call seq_seed,$*),$(call seq_plusargs,$(call seq_seed,$*)),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-seq-sim $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call seq_check,$(@D)/$*.log,simulator $*,tb_skr_seq)
	@touch $@

$(CHECK_BUILD_DIR)/sim/%.pass: seq-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(CHECK_LIST),$(if $(filter random_start_%,$*),$(call sim_random_start,$(call seq_seed,$*),skr_cfg_ranges)),tb_skr_cfg_check,$(call seq_seed,$*),$(call check_plusargs,$(call seq_seed,$*)),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-seq-sim cfg_check $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@$(call seq_check,$(@D)/$*.log,simulator cfg_check $*,tb_skr_cfg_check)
	@touch $@

# VERILATOR
$(SEQ_VERILATOR_DIR)/obj/Vtb_skr_seq: $(SEQ_RTL) $(SEQ_UNIT_DIR)/tb_skr_seq.sv $(SEQ_LIST) \
    $(UNIT_COVER_DIR)/skr_cover_seq.sv
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_seq"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_seq --Mdir $(@D) -o Vtb_skr_seq -F $(SEQ_LIST) $(UNIT_COVER_DIR)/skr_cover_seq.sv \
	  > $(SEQ_VERILATOR_DIR)/build.log 2>&1 || { tail -30 $(SEQ_VERILATOR_DIR)/build.log; exit 1; }

$(SEQ_VERILATOR_DIR)/check/Vtb_skr_cfg_check: $(CHECK_RTL) $(SEQ_UNIT_DIR)/tb_skr_cfg_check.sv $(CHECK_LIST)
	@mkdir -p $(@D)
	@echo "building the Verilator model of tb_skr_cfg_check"
	@$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) \
	  --top-module tb_skr_cfg_check --Mdir $(@D) -o Vtb_skr_cfg_check -F $(CHECK_LIST) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

test-seq-verilator: $(SEQ_VERILATOR_DIR)/obj/Vtb_skr_seq $(SEQ_VERILATOR_DIR)/check/Vtb_skr_cfg_check
	@mkdir -p $(UNIT_COVERAGE_DIR)
	@for seed in $(SEQ_SEEDS); do \
	  log=$(SEQ_VERILATOR_DIR)/seed$$seed.log; \
	  start=$$(date +%s); status=0; rm -f $(UNIT_COVERAGE_DIR)/seq_seed$$seed.dat; \
	  $< +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call unit_coverage_file,seq_seed$$seed) $(call seq_plusargs,$$seed) \
	    > $$log 2>&1 || status=$$?; \
	  echo "test-seq-verilator seed $$seed: exit $$status after $$(( $$(date +%s) - start ))s"; \
	  test $$status -eq 0 || { tail -30 $$log; exit 1; }; \
	  $(call seq_check,$$log,verilator seed $$seed,tb_skr_seq); \
	  log=$(SEQ_VERILATOR_DIR)/check_seed$$seed.log; \
	  start=$$(date +%s); status=0; rm -f $(UNIT_COVERAGE_DIR)/seq_check_seed$$seed.dat; \
	  $(SEQ_VERILATOR_DIR)/check/Vtb_skr_cfg_check +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call unit_coverage_file,seq_check_seed$$seed) $(call check_plusargs,$$seed) \
	    > $$log 2>&1 || status=$$?; \
	  echo "test-seq-verilator cfg_check seed $$seed: exit $$status after $$(( $$(date +%s) - start ))s"; \
	  test $$status -eq 0 || { tail -30 $$log; exit 1; }; \
	  $(call seq_check,$$log,verilator cfg_check seed $$seed,tb_skr_cfg_check); \
	done

seq-force:

# PE ARRAY SMOKE TEST
# From the repository root: make -f dv/unit/match/array_smoke.mk test-match-array-smoke

ifndef sim_run
include tools/sim.mk
endif

ARRAY_SMOKE_DIR := dv/unit/match
ARRAY_SMOKE_BUILD_DIR ?= $(or $(BUILD),build)/unit/match_array_smoke
ARRAY_SMOKE_LIST := $(ARRAY_SMOKE_DIR)/tb_skr_match_array_smoke.f
ARRAY_SMOKE_SEEDS ?= 1 2

# Builds are named NUM_PE x NUM_SLOTS: the shipped build, the small build that
# is tested as well, the smallest, and one with a slot count that is not a
# power of two.
ARRAY_SMOKE_BUILDS ?= 64x8 8x2 2x1 4x3

# Every seed runs from unknown flops. One more run of each build starts every
# flop of the array at a random value, so a missing reset shows up.
ARRAY_SMOKE_RUNS := $(foreach build,$(ARRAY_SMOKE_BUILDS), \
  $(ARRAY_SMOKE_SEEDS:%=$(build)_four_state_%) $(build)_random_start_$(firstword $(ARRAY_SMOKE_SEEDS)))

array_smoke_word = $(word $(2),$(subst _, ,$(1)))
array_smoke_pe = $(word 1,$(subst x, ,$(call array_smoke_word,$(1),1)))
array_smoke_slots = $(word 2,$(subst x, ,$(call array_smoke_word,$(1),1)))
array_smoke_seed = $(lastword $(subst _, ,$(1)))
array_smoke_flags = $(call sim_param,NUM_PE,$(call array_smoke_pe,$(1))) \
  $(call sim_param,NUM_SLOTS,$(call array_smoke_slots,$(1))) \
  $(if $(findstring random_start,$(1)),$(call sim_random_start,$(call array_smoke_seed,$(1)),skr_match_array))

.PHONY: test-match-array-smoke array-smoke-force

test-match-array-smoke: $(ARRAY_SMOKE_RUNS:%=$(ARRAY_SMOKE_BUILD_DIR)/%.pass)

# A run passes when it exits 0 and its summary line counts results and no failure.
$(ARRAY_SMOKE_BUILD_DIR)/%.pass: array-smoke-force
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(ARRAY_SMOKE_LIST),$(call array_smoke_flags,$*),tb_skr_match_array_smoke,$(call array_smoke_seed,$*),+seed=$(call array_smoke_seed,$*),$(@D)/$*.log) \
	  || status=$$?; \
	echo "test-match-array-smoke $*: exit $$status after $$(( $$(date +%s) - start ))s"; \
	test $$status -eq 0 || { tail -30 $(@D)/$*.log; exit 1; }
	@grep -q -E "^tb_skr_match_array_smoke: [1-9][0-9]* passed, 0 failed" $(@D)/$*.log \
	  || { tail -30 $(@D)/$*.log; echo "test-match-array-smoke $*: FAILED, see $(@D)/$*.log"; exit 1; }
	@grep -h -E "^tb_skr_match_array_smoke: |^full pass" $(@D)/$*.log | sed "s/^/$*: /"
	@touch $@

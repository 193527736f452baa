# DESCRIPTOR MATCHER
MATCH_DIR := $(ROOT)/dv/match
MATCH_BUILD ?= $(BUILD)/match

# MODEL
MATCH_MODEL_DIR := $(MATCH_DIR)/model
MATCH_MODEL_OUT := $(MATCH_BUILD)/model
MATCH_MODEL_CFLAGS := $(MODEL_CFLAGS) -I$(MATCH_MODEL_DIR)
MATCH_MODEL_SRCS := $(MATCH_MODEL_DIR)/skr_match_model.c $(MODEL_MEM_SRC)
MATCH_MODEL_HDRS := $(MATCH_MODEL_DIR)/skr_match_model.h $(MODEL_DIR)/skr_model.h
MATCH_MODEL_LIB := $(MATCH_MODEL_OUT)/libskr_match_model.so
MATCH_MODEL_CLI := $(MATCH_MODEL_OUT)/skr_match_model_cli
MATCH_MODEL_ARCHIVE := $(MATCH_MODEL_OUT)/libskr_match_model.a

$(MATCH_MODEL_LIB): $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -shared -o $@ $(MATCH_MODEL_SRCS)

$(MATCH_MODEL_CLI): $(MATCH_MODEL_DIR)/skr_match_model_cli.c $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -o $@ $(MATCH_MODEL_DIR)/skr_match_model_cli.c $(MATCH_MODEL_SRCS)

$(MATCH_MODEL_ARCHIVE): $(MATCH_MODEL_SRCS) $(MATCH_MODEL_HDRS)
	@mkdir -p $(MATCH_MODEL_OUT)/obj
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -c -o $(MATCH_MODEL_OUT)/obj/skr_match_model.o $(MATCH_MODEL_DIR)/skr_match_model.c
	$(MODEL_CC) $(MATCH_MODEL_CFLAGS) -c -o $(MATCH_MODEL_OUT)/obj/skr_mem.o $(MODEL_MEM_SRC)
	rm -f $@
	ar rcs $@ $(MATCH_MODEL_OUT)/obj/skr_match_model.o $(MATCH_MODEL_OUT)/obj/skr_mem.o

# TEST SETS
# Generated from the engine's model on the committed scenes and from fixed
# seeds, so every build gives the same bytes.
MATCH_SETS_DIR := $(MATCH_BUILD)/sets
MATCH_SETS_STAMP := $(MATCH_SETS_DIR)/sets.txt

$(MATCH_SETS_STAMP): $(MATCH_MODEL_DIR)/match_sets.py $(MODEL_LIB) $(wildcard $(TOP_CASES)/mixed*.pgm)
	@mkdir -p $(@D)
	$(PYTHON) $(MATCH_MODEL_DIR)/match_sets.py --out $(MATCH_SETS_DIR) --model-lib $(MODEL_LIB)

.PHONY: match-sets check-match-model
match-sets: $(MATCH_SETS_STAMP)

# The C model against the brute force, byte for byte, on every set and in three builds.
check-match-model: $(MATCH_SETS_STAMP) $(MATCH_MODEL_CLI) $(MATCH_MODEL_LIB)
	$(PYTHON) $(MATCH_MODEL_DIR)/match_brute.py --cli $(MATCH_MODEL_CLI) --lib $(MATCH_MODEL_LIB) \
	  --sets $(MATCH_SETS_DIR)

# TOP-LEVEL TESTS
MATCH_LISTS := $(ROOT)/rtl/skr_match.f $(ROOT)/rtl/macros/macros.f $(MATCH_DIR)/tb/tb.f
MATCH_SEED ?= 1
MATCH_VERILATOR ?= $(TOP_VERILATOR)

# Builds: the shipped 64 x 8 and the small 8 x 2.
MATCH_PARAMS.ship := NUM_PE=64 NUM_SLOTS=8
MATCH_PARAMS.small := NUM_PE=8 NUM_SLOTS=2

# Every test is a name, its plusargs and its build; names ending in _s use the small build.
match_build_of = $(if $(filter %_s,$(1)),small,ship)

MATCH_STOPS := stop_load stop_run stop_drain stop_write
MATCH_RESETS := reset_load reset_run reset_drain reset_write reset_busy_1 reset_busy_4_s
MATCH_TESTS := regs irq refuse sets_edges sets_pass sets_multi sets_sift sets_planted sets_planted_harsh \
  sets_ratio sets_ties sets_pages sets_top_end sets_n3000 back_to_back \
  read_error_query_p0 read_error_map_p0 read_error_query_p1 read_error_map_p1 read_error_ahead \
  write_error_first write_error_middle write_error_last $(MATCH_STOPS) end_start start_busy \
  start_stop staged stop_checking start_checking meet_end_stop meet_end_w1c meet_end_stop_minus1 \
  meet_end_stop_minus2 counters_at_end stop_with_error $(MATCH_RESETS) \
  multipass_slow random random_harsh random_upsets aw_waits_for_w aw_waits_for_w_stop \
  regs_s refuse_s sets_edges_s sets_multi_s sets_planted_s sets_planted_harsh_s sets_ratio_s \
  sets_pages_s read_error_map_p1_s read_error_ahead_s write_error_middle_s stop_run_s stop_drain_s end_start_s \
  reset_write_s multipass_slow_s random_s random_upsets_s

MATCH_ARGS.regs := +TEST=regs
MATCH_ARGS.irq := +TEST=irq
MATCH_ARGS.refuse := +TEST=refuse +SETS=rand_q9_n257
MATCH_ARGS.sets_edges := +TEST=sets +SETS=rand_q1_n2,rand_q63_n257,rand_q64_n257,rand_q65_n257,extremes
MATCH_ARGS.sets_pass := +TEST=sets +SETS=rand_q512_n257,rand_q513_n257 +TRAFFIC=harsh
MATCH_ARGS.sets_multi := +TEST=sets +SETS=rand_q1100_n257
MATCH_ARGS.sets_sift := +TEST=sets +SETS=sift_rot30,sift_zoom125
MATCH_ARGS.sets_planted := +TEST=sets +SETS=planted,ratio_zero
MATCH_ARGS.sets_planted_harsh := +TEST=sets +SETS=planted,ratio_zero +TRAFFIC=harsh
MATCH_ARGS.sets_ratio := +TEST=sets +SETS=ratio_equal,ratio_max
MATCH_ARGS.sets_ties := +TEST=sets +SETS=ties,extremes +TRAFFIC=fast
MATCH_ARGS.sets_pages := +TEST=sets +SETS=pages +TRAFFIC=harsh
MATCH_ARGS.sets_top_end := +TEST=sets +SETS=top_end_query,top_end_map,top_end_result
MATCH_ARGS.sets_n3000 := +TEST=sets +SETS=rand_q24_n3000
# Jobs of other sizes, strides and addresses one after the other.
MATCH_ARGS.back_to_back := +TEST=sets +SETS=rand_q65_n257,ties,rand_q9_n257,pages,rand_q1_n2,planted \
  +TRAFFIC=fast
MATCH_ARGS.read_error_query_p0 := +TEST=read_error +SETS=rand_q576_n257 +WHERE=query +PASS=0
MATCH_ARGS.read_error_map_p0 := +TEST=read_error +SETS=rand_q576_n257 +WHERE=map +PASS=0
MATCH_ARGS.read_error_query_p1 := +TEST=read_error +SETS=rand_q576_n257 +WHERE=query +PASS=1
MATCH_ARGS.read_error_map_p1 := +TEST=read_error +SETS=rand_q576_n257 +WHERE=map +PASS=1
# Sweeps of a two-entry map run ahead of the loads, and the error hits sweep 4.
MATCH_ARGS.read_error_ahead := +TEST=read_error +SETS=rand_q4096_n2 +WHERE=map +PASS=4
MATCH_ARGS.write_error_first := +TEST=write_error +SETS=planted +WHICH=first
MATCH_ARGS.write_error_middle := +TEST=write_error +SETS=rand_q513_n257 +WHICH=middle +TRAFFIC=harsh
MATCH_ARGS.write_error_last := +TEST=write_error +SETS=planted +WHICH=last
$(foreach phase,load run drain write,$(eval MATCH_ARGS.stop_$(phase) := +TEST=stop +SETS=rand_q512_n257 +PHASE=$(phase)))
$(foreach phase,load run drain write,$(eval MATCH_ARGS.reset_$(phase) := +TEST=reset +SETS=rand_q512_n257 +PHASE=$(phase)))
# Resets of one and of four clocks in the run and in the drain of a job, each
# followed by a job of several passes programmed from the first clock after it.
MATCH_ARGS.reset_busy_1 := +TEST=reset_busy +SETS=rand_q512_n257 +NEXT_SETS=rand_q576_n257 \
  +RESET_CLOCKS=1
MATCH_ARGS.reset_busy_4_s := +TEST=reset_busy +SETS=rand_q40_n257 +NEXT_SETS=rand_q65_n257 \
  +RESET_CLOCKS=4 +TRAFFIC=harsh
MATCH_ARGS.end_start := +TEST=end_start +SETS=rand_q64_n257
MATCH_ARGS.start_busy := +TEST=start_busy +SETS=rand_q64_n257
MATCH_ARGS.start_stop := +TEST=start_stop +SETS=rand_q64_n257
MATCH_ARGS.staged := +TEST=staged +SETS=rand_q64_n257
MATCH_ARGS.stop_checking := +TEST=stop_checking +SETS=rand_q64_n257
MATCH_ARGS.start_checking := +TEST=start_checking +SETS=rand_q64_n257
# Jobs of random size, stride, ratio and bases, drawn from the seed.
MATCH_ARGS.random := +TEST=random +JOBS=6
MATCH_ARGS.random_harsh := +TEST=random +JOBS=4 +TRAFFIC=harsh
MATCH_ARGS.random_s := +TEST=random +JOBS=6
# One upset each: a read error, a write error or a stop, in jobs of up to six passes.
MATCH_ARGS.random_upsets := +TEST=random_upsets +JOBS=6
MATCH_ARGS.random_upsets_s := +TEST=random_upsets +JOBS=8
MATCH_ARGS.meet_end_stop := +TEST=meet_end +SETS=rand_q64_n257 +WHICH=stop
MATCH_ARGS.meet_end_w1c := +TEST=meet_end +SETS=rand_q64_n257 +WHICH=w1c
MATCH_ARGS.meet_end_stop_minus1 := +TEST=meet_end +SETS=rand_q64_n257 +WHICH=stop_minus1
MATCH_ARGS.meet_end_stop_minus2 := +TEST=meet_end +SETS=rand_q64_n257 +WHICH=stop_minus2
MATCH_ARGS.counters_at_end := +TEST=counters_at_end +SETS=rand_q64_n257
MATCH_ARGS.stop_with_error := +TEST=stop_with_error +SETS=rand_q64_n257
# Passes of U = 8 and U = 1 behind slow memory, under the cycle watchdog.
MATCH_ARGS.multipass_slow := +TEST=sets +SETS=rand_q576_n257 +TRAFFIC=slow
# A memory whose AWREADY waits for WVALID, with a job run to its end and
# one stopped in its first write burst.
MATCH_ARGS.aw_waits_for_w := +TEST=aw_waits +SETS=rand_q100_n40 +TRAFFIC=fast +WHICH=complete
MATCH_ARGS.aw_waits_for_w_stop := +TEST=aw_waits +SETS=rand_q100_n40 +TRAFFIC=fast +WHICH=stop

MATCH_ARGS.regs_s := +TEST=regs
MATCH_ARGS.refuse_s := +TEST=refuse +SETS=rand_q9_n257
MATCH_ARGS.sets_edges_s := +TEST=sets +SETS=rand_q1_n2,rand_q7_n257,rand_q8_n257,rand_q9_n257
MATCH_ARGS.sets_multi_s := +TEST=sets +SETS=rand_q40_n257 +TRAFFIC=harsh
MATCH_ARGS.sets_planted_s := +TEST=sets +SETS=planted,ratio_zero
MATCH_ARGS.sets_planted_harsh_s := +TEST=sets +SETS=planted,ratio_zero +TRAFFIC=harsh
MATCH_ARGS.sets_ratio_s := +TEST=sets +SETS=ratio_equal,ratio_max,ties
MATCH_ARGS.sets_pages_s := +TEST=sets +SETS=pages
MATCH_ARGS.read_error_map_p1_s := +TEST=read_error +SETS=rand_q40_n257 +WHERE=map +PASS=1
MATCH_ARGS.read_error_ahead_s := +TEST=read_error +SETS=rand_q128_n2 +WHERE=map +PASS=4
MATCH_ARGS.write_error_middle_s := +TEST=write_error +SETS=rand_q40_n257 +WHICH=middle
MATCH_ARGS.stop_run_s := +TEST=stop +SETS=rand_q65_n257 +PHASE=run
MATCH_ARGS.stop_drain_s := +TEST=stop +SETS=rand_q65_n257 +PHASE=drain
MATCH_ARGS.end_start_s := +TEST=end_start +SETS=rand_q9_n257
MATCH_ARGS.reset_write_s := +TEST=reset +SETS=rand_q40_n257 +PHASE=write
MATCH_ARGS.multipass_slow_s := +TEST=sets +SETS=rand_q40_n257 +TRAFFIC=slow

# Longer jobs, in make regress-match only.
MATCH_LONG_TESTS := sets_n131071 sets_n131071_s sets_multi_long_s sets_sift_s sets_large
MATCH_ARGS.sets_n131071 := +TEST=sets +SETS=rand_q3_n131071
MATCH_ARGS.sets_n131071_s := +TEST=sets +SETS=rand_q3_n131071
MATCH_ARGS.sets_multi_long_s := +TEST=sets +SETS=rand_q1100_n257
MATCH_ARGS.sets_sift_s := +TEST=sets +SETS=sift_rot30,sift_zoom125
MATCH_ARGS.sets_large := +TEST=sets +SETS=rand_q520_n4096 +TRAFFIC=harsh

MATCH_ARGS.perf_u8 := +TEST=perf +SETS=rand_q1024_n4096 +LABEL=U=8
MATCH_ARGS.perf_u1 := +TEST=perf +SETS=rand_q64_n4096 +LABEL=U=1

# These tests start from unknown flops, the rest from random ones.
MATCH_FOUR_STATE := regs regs_s sets_edges sets_edges_s reset_run

match_plusargs = +SETS_DIR=$(MATCH_SETS_DIR) +SEED=$(2) $(MATCH_ARGS.$(1))
# $(call match_sim_flags,TEST,SEED)
match_sim_flags = $(call sim_timescale,1ns/1ps) \
  $(if $(filter $(1),$(MATCH_FOUR_STATE)),,$(call sim_random_start,$(2),skr_match)) \
  $(foreach param,$(MATCH_PARAMS.$(call match_build_of,$(1))),$(call sim_param,$(word 1,$(subst =, ,$(param))),$(word 2,$(subst =, ,$(param)))))
MATCH_SIM_LIB = $(call sim_dpi_lib,$(basename $(MATCH_MODEL_LIB)))

.PHONY: test-match test-match-verilator regress-match perf-match match-force

# SIMULATOR
test-match: $(MATCH_TESTS:%=$(MATCH_BUILD)/sim/%.result)
	@$(call top_summary,$^,test-match)

# $(call match_sim,TEST,SEED,OUT,LABEL)
match_sim = start=$$(date +%s); status=0; \
  $(call sim_run,$(MATCH_LISTS),$(call match_sim_flags,$(1),$(2)) $(MATCH_SIM_LIB),tb_skr_match,$(2),$(call match_plusargs,$(1),$(2)),$(3).log) || status=$$?; \
  $(call top_result,$(4),$(3).log,$(3).result)

$(MATCH_BUILD)/sim/%.result: $(MATCH_MODEL_LIB) $(MATCH_SETS_STAMP) match-force
	@mkdir -p $(@D)
	@$(call match_sim,$*,$(MATCH_SEED),$(MATCH_BUILD)/sim/$*,$*)

perf-match: $(MATCH_BUILD)/sim/perf_u8.result $(MATCH_BUILD)/sim/perf_u1.result
	@grep -h "^perf-match" $(MATCH_BUILD)/sim/perf_u8.log $(MATCH_BUILD)/sim/perf_u1.log
	@$(call top_summary,$^,perf-match)

# VERILATOR
# One build of each set of parameters, with line and branch coverage; each
# run writes its coverage data next to its result.
MATCH_VERILATOR_DIR = $(MATCH_BUILD)/verilator-$(1)
MATCH_VERILATOR_DEPS := $(MATCH_MODEL_ARCHIVE) $(MATCH_DIR)/tb/main.cpp $(ROOT)/dv/verilator/main.cpp \
  $(ROOT)/dv/verilator/verilator.f
MATCH_VERILATOR_RESULTS := $(foreach test,$(MATCH_TESTS),$(call MATCH_VERILATOR_DIR,$(call match_build_of,$(test)))/$(test).result)

test-match-verilator: $(MATCH_VERILATOR_RESULTS)
	@$(call top_summary,$^,test-match-verilator)

# $(call match_verilator_run,BUILD,TEST,SEED,OUT,LABEL)
match_verilator_run = start=$$(date +%s); status=0; rm -f $(4).dat; \
  $(call MATCH_VERILATOR_DIR,$(1))/Vtb_skr_match +verilator+seed+$(3) \
    $(if $(filter $(2),$(MATCH_FOUR_STATE)),,+verilator+rand+reset+2) \
    +COVERAGE_FILE=$(4).dat $(call match_plusargs,$(2),$(3)) > $(4).log 2>&1 || status=$$?; \
  $(call top_result,$(5),$(4).log,$(4).result)

define match_verilator_rules
$(call MATCH_VERILATOR_DIR,$(1))/Vtb_skr_match: $(MATCH_VERILATOR_DEPS) match-force
	@mkdir -p $$(@D)
	$(MATCH_VERILATOR) --cc --exe --build -j 2 -F $(ROOT)/dv/verilator/verilator.f \
	  -MAKEFLAGS "$(TOP_VERILATOR_OPT) $(UNIT_OBJCACHE)" $(foreach param,$(MATCH_PARAMS.$(1)),-G$(param)) \
	  --Mdir $$(@D)/obj --top-module tb_skr_match -o $$@ $(foreach list,$(MATCH_LISTS),-F $(list)) \
	  $(MATCH_DIR)/tb/main.cpp $(MATCH_MODEL_ARCHIVE) > $$(@D)/build.log 2>&1 || (tail -30 $$(@D)/build.log; exit 1)

$(call MATCH_VERILATOR_DIR,$(1))/%.result: $(call MATCH_VERILATOR_DIR,$(1))/Vtb_skr_match $(MATCH_SETS_STAMP) match-force
	@$$(call match_verilator_run,$(1),$$*,$(MATCH_SEED),$$(@D)/$$*,$$*)
endef
$(foreach build,ship small,$(eval $(call match_verilator_rules,$(build))))

# SEEDS
# Every test and the longer jobs on seeds SEED_FIRST to SEEDS in both simulators.
MATCH_REGRESS_TESTS ?= $(MATCH_TESTS) $(MATCH_LONG_TESTS)
MATCH_REGRESS_DIR := $(MATCH_BUILD)/regress
MATCH_REGRESS_RESULTS = $(foreach seed,$(call regress_seed_list,$(SEEDS)),\
  $(MATCH_REGRESS_TESTS:%=$(MATCH_REGRESS_DIR)/sim/%.$(seed).result) \
  $(MATCH_REGRESS_TESTS:%=$(MATCH_REGRESS_DIR)/verilator/%.$(seed).result))

regress-match: $(MATCH_REGRESS_RESULTS)
	@$(call regress_summary,$^,regress-match on seeds $(SEED_FIRST) to $(SEEDS))

$(MATCH_REGRESS_DIR)/sim/%.result: $(MATCH_MODEL_LIB) $(MATCH_SETS_STAMP) match-force
	@mkdir -p $(@D)
	@$(call match_sim,$(call regress_test,$*),$(call regress_seed,$*),$(@D)/$*,$(call regress_test,$*) seed $(call regress_seed,$*) in the simulator)

# Coverage of these runs is not kept.
define match_regress_verilator
$(MATCH_REGRESS_DIR)/verilator/$(1).%.result: $(call MATCH_VERILATOR_DIR,$(call match_build_of,$(1)))/Vtb_skr_match $(MATCH_SETS_STAMP) match-force
	@mkdir -p $$(@D)
	@$$(call match_verilator_run,$(call match_build_of,$(1)),$(1),$$*,$$(@D)/$(1).$$*,$(1) seed $$* in Verilator); rm -f $$(@D)/$(1).$$*.dat
endef
$(foreach test,$(MATCH_TESTS) $(MATCH_LONG_TESTS),$(eval $(call match_regress_verilator,$(test))))

match-force:

# A single run can be named by its path below the work tree, and its result
# is kept.
.NOTINTERMEDIATE: $(MATCH_BUILD)/%.result
ifneq ($(patsubst $(ROOT)/%,%,$(MATCH_BUILD)),$(MATCH_BUILD))
$(patsubst $(ROOT)/%,%,$(MATCH_BUILD))/%.result: $(MATCH_BUILD)/%.result ;
endif

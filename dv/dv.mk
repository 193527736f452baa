# TOP-LEVEL TESTS
TOP_BUILD ?= $(BUILD)/top
TOP_CASES ?= $(ROOT)/dv/tests/cases
TOP_SEED ?= 1
TOP_LISTS := $(ROOT)/rtl/skr_sift.f $(ROOT)/rtl/macros/macros.f $(ROOT)/dv/tb/tb.f $(ROOT)/dv/formal/props.f
TOP_VERILATOR ?= verilator

# The same scene at every legal stripe width, each against the model's single order.
TOP_WIDTHS := 64 128 192 256 320 384 448 512
TOP_WIDTH_TESTS := $(TOP_WIDTHS:%=frame_border_w%)
$(foreach width,$(TOP_WIDTHS),$(eval TOP_ARGS.frame_border_w$(width) := +TEST=frame +SCENE=border_640x64 +STRIPE=$(width)))

# Record merge: stripe widths, staging overflow, ring full, stops in both phases, overlaps.
TOP_MERGE_STOPS := merge_stop_stage_write merge_stop_stage_write_decerr merge_stop_stage_read \
  merge_stop_stage_read_decerr merge_stop_ring_write merge_stop_ring_write_decerr \
  merge_stop_abort_staging merge_stop_abort_merge merge_stop_abort_merge_pass1 \
  merge_stop_ring_full_abort
TOP_MERGE_TESTS := frame_widths frame_merge_cloud_1024x256 frame_merge_cloud10_1024x256_octaves2 \
  frame_merge_mixed_256x256_octaves2 frame_merge_noise10_128x128 frame_merge_header \
  stage_full_s128 stage_full_s512 ring_full_merge stage_overlap stage_overlap_header \
  $(TOP_MERGE_STOPS)

# Every test is a name and its plusargs.
TOP_TESTS := regs staged reset reset_keypoint_1 reset_keypoint_4 \
  frame_checker_64x64 frame_checker10_128x64 frame_blobs_208x128 frame_border_256x64 \
  frame_noise10_128x128 frame_mixed_240x240 frame_adjacent_128x64_s64 \
  frame_adjacent_128x64_s128 frame_cloud_1024x256 frame_cloud10_1024x256 frame_dense_ring_full \
  frame_noise_128x128_octaves2 frame_adjacent_128x64_header \
  stop_abort stop_abort_held stop_read stop_read_decerr stop_read_id stop_write stop_write_split \
  stop_write_decerr stop_abort_dense abort_mid_record ring_shrink ring_shrink_wait meet_done_w1c \
  meet_ring_rd ring_rd_visible meet_frame_begin copies_held_ring_full frame_flat_64x64 frame_dense_budget4 frame_dense1024_budget4 frame_mixed_budget4_octaves2 \
  $(TOP_WIDTH_TESTS) \
  frame_blobs_128x72_octaves4_s64 frame_blobs_128x72_octaves4_s128 frame_blobs_128x88_octaves4 \
  frame_pyramid_384x216_s64 frame_pyramid_384x216_s256 frame_checker_64x64_octaves4_s64 \
  frame_checker_64x64_octaves4_s512 frame_checker10_128x64_octaves2 frame_checker10_128x64_octaves4 \
  frame_pyramid_208x216_s64 frame_pyramid_208x216_s128 \
  peaks_ring_full_checker peaks_ring_full_blobs budget_off_dense_128x64 budget_off_dense_1024x88 \
  frame_dense_1024x88_s512 frame_dense_1024x88_s128 \
  $(TOP_MERGE_TESTS)

TOP_ARGS.regs := +TEST=regs
TOP_ARGS.staged := +TEST=staged
TOP_ARGS.reset := +TEST=reset
# Resets of one and of four clocks while the keypoint path reads the window
# memory, during the fetch and after it, each followed by a frame programmed
# from the first clock after the reset.
TOP_ARGS.reset_keypoint_1 := +TEST=reset_keypoint +RESET_CLOCKS=1
TOP_ARGS.reset_keypoint_4 := +TEST=reset_keypoint +RESET_CLOCKS=4 +TRAFFIC=harsh \
  +CUT_STRIPE=128 +NEXT_SCENE=noise_128x128 +NEXT_SETTINGS=standard \
  +NEXT_STRIPE=64 +NEXT_OCTAVES=2
TOP_ARGS.frame_checker_64x64 := +TEST=frame +SCENE=checker_64x64 +STRIPE=64 +TRAFFIC=calm
TOP_ARGS.frame_checker10_128x64 := +TEST=frame +SCENE=checker10_128x64 +FMT10=1 +STRIPE=64 +TRAFFIC=harsh
TOP_ARGS.frame_blobs_208x128 := +TEST=frame +SCENE=blobs_256x128 +CROP_W=208 +STRIPE=64
TOP_ARGS.frame_border_256x64 := +TEST=frame +SCENE=border_256x64 +STRIPE=128 +TRAFFIC=harsh
TOP_ARGS.frame_noise10_128x128 := +TEST=frame +SCENE=noise10_128x128 +FMT10=1 +STRIPE=512
TOP_ARGS.frame_mixed_240x240 := +TEST=frame +SCENE=mixed_zoom125_240x240 +STRIPE=64 +RING=24 \
  +HOST_DELAY=20 +HOST_BATCH=64
TOP_ARGS.frame_adjacent_128x64_s64 := +TEST=frame +SCENE=adjacent_128x64 +STRIPE=64
TOP_ARGS.frame_adjacent_128x64_s128 := +TEST=frame +SCENE=adjacent_128x64 +STRIPE=128 +TRAFFIC=harsh
TOP_ARGS.frame_cloud_1024x256 := +TEST=frame +SCENE=cloud_1024x256 +STRIPE=512
TOP_ARGS.frame_cloud10_1024x256 := +TEST=frame +SCENE=cloud10_1024x256 +FMT10=1 +STRIPE=256
TOP_ARGS.frame_dense_ring_full := +TEST=frame +SCENE=dense_128x64 +STRIPE=128 +RING=6 \
  +RING_MAY_FILL +HOST_DELAY=3000
TOP_ARGS.frame_noise_128x128_octaves2 := +TEST=frame +SCENE=noise_128x128 +SETTINGS=standard \
  +OCTAVES=2 +STRIPE=64
TOP_ARGS.frame_adjacent_128x64_header := +TEST=frame +SCENE=adjacent_128x64 +STRIPE=128
TOP_PARAMS.frame_adjacent_128x64_header := DESC_EN=0
TOP_ARGS.stop_abort := +TEST=stop +STOP=abort
TOP_ARGS.stop_abort_held := +TEST=stop +STOP=abort +HELD
TOP_ARGS.stop_read := +TEST=stop +STOP=read
TOP_ARGS.stop_read_decerr := +TEST=stop +STOP=decerr_read +HELD
TOP_ARGS.stop_read_id := +TEST=stop +STOP=bad_id
TOP_ARGS.stop_write := +TEST=stop +STOP=write
TOP_ARGS.stop_write_split := +TEST=stop +STOP=write_split
TOP_ARGS.stop_write_decerr := +TEST=stop +STOP=decerr_write
# An abort while the candidate queue is full and the write channel is slow.
TOP_ARGS.stop_abort_dense := +TEST=stop +STOP=abort +STOP_SCENE=dense_1024x256 \
  +STOP_SETTINGS=low_contrast +STOP_TRAFFIC=harsh
# Ring and stop cases that the design review asked for.
TOP_ARGS.abort_mid_record := +TEST=abort_mid_record
TOP_ARGS.ring_shrink := +TEST=ring_shrink
TOP_ARGS.ring_shrink_wait := +TEST=ring_shrink +NO_DRAIN
TOP_ARGS.meet_done_w1c := +TEST=meet_done
TOP_ARGS.meet_ring_rd := +TEST=meet_ring_rd
TOP_ARGS.ring_rd_visible := +TEST=ring_rd_visible
TOP_ARGS.meet_frame_begin := +TEST=meet_begin
# Frame-end copies of a frame with ring-full drops, read after its DONE while
# a held frame runs.
TOP_ARGS.copies_held_ring_full := +TEST=copies +SCENE=dense_128x64 +STRIPE=64 +RING=6
# A flat frame, where every gradient is zero and no record comes out.
TOP_ARGS.frame_flat_64x64 := +TEST=frame +SCENE=flat_64x64 +STRIPE=64
# The budget selector against the model, on dense tiles.
TOP_ARGS.frame_dense_budget4 := +TEST=frame +SCENE=dense_128x64 +SETTINGS=budget4 +OCTAVES=1 \
  +STRIPE=64
TOP_ARGS.frame_dense1024_budget4 := +TEST=frame +SCENE=dense_1024x256 +SETTINGS=budget4 \
  +OCTAVES=2 +STRIPE=256 +TRAFFIC=harsh
TOP_ARGS.frame_mixed_budget4_octaves2 := +TEST=frame +SCENE=mixed_256x256 +SETTINGS=budget4 \
  +OCTAVES=2 +STRIPE=128
TOP_ARGS.perf := +TEST=perf
# Four octaves. The last octave is 16x9, where no candidate fits the border
# rule, 16x11, 48x27 and 8x8.
TOP_ARGS.frame_blobs_128x72_octaves4_s64 := +TEST=frame +SCENE=blobs_128x72 +SETTINGS=standard \
  +STRIPE=64
TOP_ARGS.frame_blobs_128x72_octaves4_s128 := +TEST=frame +SCENE=blobs_128x72 +SETTINGS=standard \
  +STRIPE=128 +TRAFFIC=harsh
TOP_ARGS.frame_blobs_128x88_octaves4 := +TEST=frame +SCENE=blobs_128x88 +SETTINGS=standard +STRIPE=64
TOP_ARGS.frame_pyramid_384x216_s64 := +TEST=frame +SCENE=pyramid_384x216 +SETTINGS=standard \
  +STRIPE=64
TOP_ARGS.frame_pyramid_384x216_s256 := +TEST=frame +SCENE=pyramid_384x216 +SETTINGS=standard \
  +STRIPE=256 +TRAFFIC=harsh
TOP_ARGS.frame_checker_64x64_octaves4_s64 := +TEST=frame +SCENE=checker_64x64 +SETTINGS=standard \
  +STRIPE=64
TOP_ARGS.frame_checker_64x64_octaves4_s512 := +TEST=frame +SCENE=checker_64x64 +SETTINGS=standard \
  +STRIPE=512 +TRAFFIC=harsh
# Rows with an odd pair count, which the filter bank ends in its side
# register. A stripe of w columns gives rows of (w + 112) / 2 pairs, so the
# count is odd when w / 2 is. Cropped to 208 columns, the pyramid gives
# octave 0 (208) 88, 88, 88 and 64 pairs at 64 and 120 and 96 at 128,
# octave 1 (104) 88 and 76 at 64 and 108 at 128, octave 2 (52) 82 and
# octave 3 (26) 69, with 9 of its 13 records. Only octave 3 is odd, which
# +ODD_PAIRS checks.
TOP_ARGS.frame_pyramid_208x216_s64 := +TEST=frame +SCENE=pyramid_384x216 +CROP_W=208 \
  +SETTINGS=standard +STRIPE=64 +ODD_PAIRS=3
TOP_ARGS.frame_pyramid_208x216_s128 := +TEST=frame +SCENE=pyramid_384x216 +CROP_W=208 \
  +SETTINGS=standard +STRIPE=128 +TRAFFIC=harsh +ODD_PAIRS=3
# The full-range 10-bit checkerboard over several octaves.
TOP_ARGS.frame_checker10_128x64_octaves2 := +TEST=frame +SCENE=checker10_128x64 +FMT10=1 \
  +SETTINGS=standard +OCTAVES=2 +STRIPE=64 +TRAFFIC=harsh
TOP_ARGS.frame_checker10_128x64_octaves4 := +TEST=frame +SCENE=checker10_128x64 +FMT10=1 \
  +SETTINGS=standard +STRIPE=128
# A keypoint of four peaks whose first record takes the last free slot.
TOP_ARGS.peaks_ring_full_checker := +TEST=peaks_ring_full +SCENE=checker_64x64 +SETTINGS=one_octave \
  +STRIPE=64 +LAST_KEYPOINT
TOP_ARGS.peaks_ring_full_blobs := +TEST=peaks_ring_full +SCENE=blobs_256x128 +SETTINGS=standard \
  +OCTAVES=2 +STRIPE=128 +TRAFFIC=harsh
# The build without the budget selector, with BUDGET 4.
TOP_ARGS.budget_off_dense_128x64 := +TEST=budget_off +SCENE=dense_128x64 +SETTINGS=budget4 \
  +OCTAVES=1 +STRIPE=64
TOP_PARAMS.budget_off_dense_128x64 := BUDGET_EN=0
TOP_ARGS.budget_off_dense_1024x88 := +TEST=budget_off +SCENE=dense_1024x88 +SETTINGS=budget4 \
  +OCTAVES=2 +STRIPE=256 +TRAFFIC=harsh
TOP_PARAMS.budget_off_dense_1024x88 := BUDGET_EN=0
# Dense keypoints across the short last tile row of each stripe, 24 rows in
# octave 0 and 12 in octave 1.
TOP_ARGS.frame_dense_1024x88_s512 := +TEST=frame +SCENE=dense_1024x88 +SETTINGS=low_contrast \
  +OCTAVES=2 +STRIPE=512
TOP_ARGS.frame_dense_1024x88_s128 := +TEST=frame +SCENE=dense_1024x88 +SETTINGS=low_contrast \
  +OCTAVES=2 +STRIPE=128 +TRAFFIC=harsh
# Keypoint path cost on a keypoint-bound and on a budget-bound 1024x256 pass.
TOP_ARGS.perf_kp := +TEST=perf_kp +SCENE=dense_1024x256 +SETTINGS=one_octave +STRIPE=512 \
  +LABEL=perf-kp
TOP_ARGS.perf_budget := +TEST=perf_kp +SCENE=dense_1024x256 +SETTINGS=budget4 +OCTAVES=1 \
  +STRIPE=512 +LABEL=perf-budget

TOP_ARGS.frame_widths := +TEST=widths
TOP_ARGS.frame_merge_cloud_1024x256 := +TEST=frame +SCENE=cloud_1024x256 +SETTINGS=low_contrast \
  +OCTAVES=1 +STRIPE=192 +TRAFFIC=harsh
TOP_ARGS.frame_merge_cloud10_1024x256_octaves2 := +TEST=frame +SCENE=cloud10_1024x256 +FMT10=1 \
  +SETTINGS=low_contrast +OCTAVES=2 +STRIPE=128
TOP_ARGS.frame_merge_mixed_256x256_octaves2 := +TEST=frame +SCENE=mixed_256x256 \
  +SETTINGS=low_contrast +OCTAVES=2 +STRIPE=64 +TRAFFIC=harsh
TOP_ARGS.frame_merge_noise10_128x128 := +TEST=frame +SCENE=noise10_128x128 +FMT10=1 +STRIPE=64 \
  +TRAFFIC=harsh
TOP_ARGS.frame_merge_header := +TEST=frame +SCENE=mixed_256x256 +SETTINGS=low_contrast +OCTAVES=2 \
  +STRIPE=64
TOP_PARAMS.frame_merge_header := DESC_EN=0
TOP_ARGS.stage_full_s128 := +TEST=stage_full +STRIPE=128
TOP_ARGS.stage_full_s512 := +TEST=stage_full +STRIPE=512 +TRAFFIC=harsh
TOP_ARGS.ring_full_merge := +TEST=ring_full_merge +RING=64 +HOST_DELAY=400 +HOST_BATCH=8
TOP_ARGS.stage_overlap := +TEST=stage_overlap
TOP_ARGS.stage_overlap_header := +TEST=stage_overlap
TOP_PARAMS.stage_overlap_header := DESC_EN=0
TOP_ARGS.merge_stop_stage_write := +TEST=merge_stop +STOP=stage_write +PASS=1
TOP_ARGS.merge_stop_stage_write_decerr := +TEST=merge_stop +STOP=stage_write +RESP=decerr +PASS=0
TOP_ARGS.merge_stop_stage_read := +TEST=merge_stop +STOP=stage_read +PASS=0
TOP_ARGS.merge_stop_stage_read_decerr := +TEST=merge_stop +STOP=stage_read +RESP=decerr +PASS=1
TOP_ARGS.merge_stop_ring_write := +TEST=merge_stop +STOP=ring_write +PASS=1
TOP_ARGS.merge_stop_ring_write_decerr := +TEST=merge_stop +STOP=ring_write +RESP=decerr +PASS=0
TOP_ARGS.merge_stop_abort_staging := +TEST=merge_stop +STOP=abort +PHASE=staging +PASS=1
TOP_ARGS.merge_stop_abort_merge := +TEST=merge_stop +STOP=abort +PHASE=merge +PASS=0
TOP_ARGS.merge_stop_abort_merge_pass1 := +TEST=merge_stop +STOP=abort +PHASE=merge +PASS=1
TOP_ARGS.merge_stop_ring_full_abort := +TEST=merge_stop +STOP=abort +PHASE=merge +PASS=0 +RING=16 \
  +NO_HOST
TOP_ARGS.perf_merge := +TEST=perf_merge

# Every test expects the full records of the keypoint path.
# $(call top_plusargs,TEST,SEED)
top_plusargs = +CASES=$(TOP_CASES) +SEED=$(2) +FULL_RECORDS $(TOP_ARGS.$(1))

# These tests start from unknown flops, the rest from random ones.
TOP_FOUR_STATE := regs reset frame_checker_64x64 frame_adjacent_128x64_s64
# $(call top_sim_flags,TEST,SEED)
top_sim_flags = $(call sim_timescale,1ns/1ps) \
  $(if $(filter $(1),$(TOP_FOUR_STATE)),,$(call sim_random_start,$(2),skr_sift)) \
  $(foreach param,$(TOP_PARAMS.$(1)),$(call sim_param,$(word 1,$(subst =, ,$(param))),$(word 2,$(subst =, ,$(param)))))

# A run passes when it exits 0 and its log holds its own pass line. A failed
# run ends the make at once when TOP_FAIL_FAST is set, as a mutant needs only
# one failure to be killed.
TOP_FAIL_FAST ?=
top_result = if [ $$status -eq 0 ] && grep -q "^TEST PASSED: " $(2); then \
    echo "PASS $(1) $$(( $$(date +%s) - start ))s" > $(3); \
  else echo "FAIL $(1) $$(( $$(date +%s) - start ))s, see $(2)" > $(3); fi; cat $(3) \
  $(if $(TOP_FAIL_FAST),; grep -q '^PASS' $(3))

top_summary = passed=$$(cat $(1) | grep -c '^PASS'); failed=$$(cat $(1) | grep -c -v '^PASS'); \
  echo "$(2): $$passed passed, $$failed failed"; test $$failed -eq 0 && test $$passed -gt 0

.PHONY: test-top test-top-verilator perf-front perf-kp perf-budget perf-merge accuracy-rtl

# SIMULATOR
# The longest tests run in Verilator alone in make test, to keep the checks
# within CI's time, and in both simulators in make regress. The README lists
# them with their times.
TOP_VERILATOR_ONLY ?= ring_shrink ring_shrink_wait stop_abort_dense merge_stop_ring_write \
  stage_full_s128 merge_stop_stage_write merge_stop_abort_merge stage_full_s512 \
  merge_stop_stage_read_decerr merge_stop_ring_write_decerr frame_dense1024_budget4 \
  frame_merge_cloud10_1024x256_octaves2 merge_stop_ring_full_abort merge_stop_abort_staging \
  merge_stop_stage_read merge_stop_abort_merge_pass1 frame_widths ring_full_merge \
  merge_stop_stage_write_decerr frame_merge_cloud_1024x256 frame_dense_1024x88_s512 \
  frame_dense_1024x88_s128
TOP_SIM_TESTS := $(filter-out $(TOP_VERILATOR_ONLY),$(TOP_TESTS))

test-top: $(TOP_SIM_TESTS:%=$(TOP_BUILD)/sim/%.result)
	@$(call top_summary,$^,test-top)

$(TOP_BUILD)/sim/%.result: $(MODEL_LIB) top-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(TOP_LISTS),$(call top_sim_flags,$*,$(TOP_SEED)) $(MODEL_SIM_LIB),tb_skr_sift,$(TOP_SEED),$(call top_plusargs,$*,$(TOP_SEED)),$(TOP_BUILD)/sim/$*.log) || status=$$?; \
	$(call top_result,$*,$(TOP_BUILD)/sim/$*.log,$@)

# A single test can be named by its path below the work tree.
ifneq ($(patsubst $(ROOT)/%,%,$(TOP_BUILD)),$(TOP_BUILD))
$(patsubst $(ROOT)/%,%,$(TOP_BUILD))/sim/%.result: $(TOP_BUILD)/sim/%.result ;
$(patsubst $(ROOT)/%,%,$(TOP_BUILD))/verilator/%.result: $(TOP_BUILD)/verilator/%.result ;
endif

perf-front: $(TOP_BUILD)/sim/perf.result
	@grep "^perf-front" $(TOP_BUILD)/sim/perf.log
	@$(call top_summary,$^,perf-front)

perf: perf-kp perf-budget

perf-kp perf-budget: perf-%: $(TOP_BUILD)/sim/perf_%.result
	@grep "^perf-$*" $(TOP_BUILD)/sim/perf_$*.log
	@$(call top_summary,$<,perf-$*)

# ACCURACY OF THE RING
# Every scene of the accuracy script runs at the script's settings, and the
# records that the host takes are compared with the double model.
ACCURACY_RTL_DIR := $(TOP_BUILD)/accuracy
ACCURACY_RTL_SCENES ?= $(sort $(basename $(notdir $(wildcard $(TOP_CASES)/*.pgm))))

accuracy: accuracy-rtl

accuracy-rtl: $(ACCURACY_RTL_SCENES:%=$(ACCURACY_RTL_DIR)/%.result)
	@$(call top_summary,$^,accuracy-rtl frames)
	$(PYTHON) $(PY_DIR)/accuracy.py --dumps $(ACCURACY_RTL_DIR) \
	  $(ACCURACY_RTL_SCENES:%=$(TOP_CASES)/%.pgm)

accuracy_plusargs = +CASES=$(TOP_CASES) +SEED=$(TOP_SEED) +FULL_RECORDS +TEST=dump +SCENE=$(1) \
  +SETTINGS=standard +STRIPE=256 +DUMP=$(ACCURACY_RTL_DIR)/$(1).hex

$(ACCURACY_RTL_DIR)/%.result: $(MODEL_LIB) top-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; rm -f $(@D)/$*.hex; \
	$(call sim_run,$(TOP_LISTS),$(call top_sim_flags,dump,$(TOP_SEED)) $(MODEL_SIM_LIB),tb_skr_sift,$(TOP_SEED),$(call accuracy_plusargs,$*),$(@D)/$*.log) || status=$$?; \
	$(call top_result,$*,$(@D)/$*.log,$@)

perf-merge: $(TOP_BUILD)/sim/perf_merge.result
	@grep "^perf-merge" $(TOP_BUILD)/sim/perf_merge.log
	@$(call top_summary,$^,perf-merge)

# VERILATOR
# One build of default parameters runs every test that needs no other. Each
# other set of parameters gets a build of its own, in a folder named after
# it (verilator-BUDGET_EN0). The builds carry the cover points of the test
# plan, bound into the RTL. Verilator's default -Os runs these tests at half
# the speed of -O1, and -O2 builds far longer than -O1 to gain a seventh, so
# the units' -O1 serves here too.
# The other builds run five tests between them, so their model is compiled
# without optimization. At -O1 each took about 11 CPU-minutes to compile and
# at -O0 about 4.
TOP_VERILATOR_DIR := $(TOP_BUILD)/verilator
TOP_VERILATOR_BIN := $(TOP_VERILATOR_DIR)/Vtb_skr_sift
TOP_VERILATOR_OPT ?= $(UNIT_VERILATOR_OPT)
TOP_PARAM_VERILATOR_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TOP_VERILATOR_TESTS := $(foreach test,$(TOP_TESTS),$(if $(TOP_PARAMS.$(test)),,$(test)))
TOP_PARAM_TESTS := $(foreach test,$(TOP_TESTS),$(if $(TOP_PARAMS.$(test)),$(test)))
top_space := $() $()
top_param_dir = $(TOP_VERILATOR_DIR)-$(subst $(top_space),-,$(subst =,,$(strip $(TOP_PARAMS.$(1)))))
TOP_VERILATOR_RESULTS := $(TOP_VERILATOR_TESTS:%=$(TOP_VERILATOR_DIR)/%.result) \
  $(foreach test,$(TOP_PARAM_TESTS),$(call top_param_dir,$(test))/$(test).result)
TOP_COVERAGE := $(TOP_VERILATOR_RESULTS:%.result=%.dat)

test-top-verilator: $(TOP_VERILATOR_RESULTS)
	@$(call top_summary,$^,test-top-verilator)

# $(call top_verilator_build,DIR,PARAMS,OPTIMIZATION)
top_verilator_build = $(TOP_VERILATOR) --cc --exe --build -j 2 -F $(ROOT)/dv/verilator/verilator.f \
  -MAKEFLAGS "$(3) $(UNIT_OBJCACHE)" $(foreach param,$(2),-G$(param)) --Mdir $(1)/obj \
  --top-module tb_skr_sift -o $(1)/Vtb_skr_sift $(foreach list,$(TOP_LISTS),-F $(list)) \
  -F $(ROOT)/dv/coverage/coverage.f $(ROOT)/dv/verilator/main.cpp $(MODEL_ARCHIVE) \
  > $(1)/build.log 2>&1 || (tail -30 $(1)/build.log; exit 1)

# $(call top_verilator_run,DIR,TEST,SEED,OUT[,LABEL]) runs the build in DIR
# and writes OUT.log, OUT.dat and OUT.result, whose line names LABEL.
top_verilator_run = start=$$(date +%s); status=0; rm -f $(4).dat; \
  $(1)/Vtb_skr_sift +verilator+seed+$(3) +verilator+rand+reset+2 \
    +COVERAGE_FILE=$(4).dat $(call top_plusargs,$(2),$(3)) > $(4).log 2>&1 || status=$$?; \
  $(call top_result,$(or $(5),$(2)),$(4).log,$(4).result)

TOP_VERILATOR_DEPS := $(MODEL_ARCHIVE) $(ROOT)/dv/verilator/main.cpp $(ROOT)/dv/verilator/verilator.f \
  $(ROOT)/dv/coverage/coverage.f

$(TOP_VERILATOR_BIN): $(TOP_VERILATOR_DEPS) top-force
	@mkdir -p $(@D)
	$(call top_verilator_build,$(TOP_VERILATOR_DIR),,$(TOP_VERILATOR_OPT))

$(TOP_VERILATOR_DIR)/%.result: $(TOP_VERILATOR_BIN) top-force
	@$(call top_verilator_run,$(TOP_VERILATOR_DIR),$*,$(TOP_SEED),$(TOP_VERILATOR_DIR)/$*)

define top_param_rules
$(1)/Vtb_skr_sift: $(TOP_VERILATOR_DEPS) top-force
	@mkdir -p $(1)
	$$(call top_verilator_build,$(1),$(2),$(TOP_PARAM_VERILATOR_OPT))

$(1)/%.result: $(1)/Vtb_skr_sift top-force
	@$$(call top_verilator_run,$(1),$$*,$(TOP_SEED),$(1)/$$*)
endef
top_param_seen :=
$(foreach test,$(TOP_PARAM_TESTS),$(if $(filter $(call top_param_dir,$(test)),$(top_param_seen)),,\
  $(eval top_param_seen += $(call top_param_dir,$(test)))\
  $(eval $(call top_param_rules,$(call top_param_dir,$(test)),$(TOP_PARAMS.$(test))))))

# Every build of the top, which make test starts first because each takes
# far longer than any single run.
TOP_VERILATOR_BUILDS := $(TOP_VERILATOR_BIN) $(top_param_seen:%=%/Vtb_skr_sift)

top-force:

# SEEDS
# Every top-level test draws its bus traffic, host pauses and APB fill from
# its seed, and so does the random start state of every test outside
# TOP_FOUR_STATE. No test is therefore run on one seed only: make regress
# runs the list on seeds SEED_FIRST (1 unless given) to SEEDS in both
# simulators. REGRESS_TESTS can narrow the list. Each run is a file TEST.SEED.result below
# $(REGRESS_DIR), and the summary counts a run without one as failed.
SEEDS ?= 20
REGRESS_TESTS ?= $(TOP_TESTS)
REGRESS_DIR := $(TOP_BUILD)/regress
SEED_FIRST ?= 1
regress_seed_list = $(shell seq $(SEED_FIRST) $(1))
regress_sim_results = $(foreach seed,$(1),$(2:%=$(REGRESS_DIR)/sim/%.$(seed).result))
regress_verilator_results = $(foreach seed,$(1),$(2:%=$(REGRESS_DIR)/verilator/%.$(seed).result))
regress_test = $(basename $(1))
regress_seed = $(patsubst .%,%,$(suffix $(1)))

# $(call regress_summary,RESULTS,LABEL) prints the counts and every failed run.
regress_summary = passed=0; failed=0; \
  for result in $(1); do \
    if [ -f $$result ] && grep -q '^PASS' $$result; then passed=$$((passed + 1)); \
    else failed=$$((failed + 1)); \
      if [ -f $$result ]; then sed 's/^/  /' $$result; else echo "  FAIL $$result: no result"; fi; fi; \
  done; \
  echo "$(2): $$passed passed, $$failed failed"; test $$failed -eq 0 && test $$passed -gt 0

.PHONY: regress

regress: $(foreach seed,$(call regress_seed_list,$(SEEDS)),\
  $(call regress_sim_results,$(seed),$(REGRESS_TESTS)) \
  $(call regress_verilator_results,$(seed),$(REGRESS_TESTS)))
	@$(call regress_summary,$^,regress on seeds $(SEED_FIRST) to $(SEEDS))

$(REGRESS_DIR)/sim/%.result: $(MODEL_LIB) top-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(TOP_LISTS),$(call top_sim_flags,$(call regress_test,$*),$(call regress_seed,$*)) $(MODEL_SIM_LIB),tb_skr_sift,$(call regress_seed,$*),$(call top_plusargs,$(call regress_test,$*),$(call regress_seed,$*)),$(@D)/$*.log) || status=$$?; \
	$(call top_result,$(call regress_test,$*) seed $(call regress_seed,$*) in the simulator,$(@D)/$*.log,$@)

# Coverage of these runs is not kept.
$(REGRESS_DIR)/verilator/%.result: $(TOP_VERILATOR_BIN) top-force
	@mkdir -p $(@D)
	@$(call top_verilator_run,$(TOP_VERILATOR_DIR),$(call regress_test,$*),$(call regress_seed,$*),$(@D)/$*,$(call regress_test,$*) seed $(call regress_seed,$*) in Verilator); rm -f $(@D)/$*.dat

define regress_param_rules
$(REGRESS_DIR)/verilator/$(1).%.result: $(2)/Vtb_skr_sift top-force
	@mkdir -p $$(@D)
	@$$(call top_verilator_run,$(2),$(1),$$*,$$(@D)/$(1).$$*,$(1) seed $$* in Verilator); rm -f $$(@D)/$(1).$$*.dat
endef
$(foreach test,$(TOP_PARAM_TESTS),$(eval $(call regress_param_rules,$(test),$(call top_param_dir,$(test)))))

# TOP-LEVEL TESTS
TOP_BUILD ?= $(BUILD)/top
TOP_CASES ?= $(ROOT)/dv/tests/cases
TOP_SEED ?= 1
TOP_LISTS := $(ROOT)/rtl/skr_sift.f $(ROOT)/rtl/macros/macros.f $(ROOT)/dv/tb/tb.f
TOP_C := $(abspath $(MODEL_SRCS))
TOP_VERILATOR ?= verilator
TOP_VERILATOR_COVERAGE ?= verilator_coverage
TOP_CFLAGS := -O2 -std=c11 -fPIC -I$(ROOT)/dv/model/c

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
TOP_TESTS := regs staged reset \
  frame_checker_64x64 frame_checker10_128x64 frame_blobs_208x128 frame_border_256x64 \
  frame_noise10_128x128 frame_mixed_240x240 frame_adjacent_128x64_s64 \
  frame_adjacent_128x64_s128 frame_cloud_1024x256 frame_cloud10_1024x256 frame_dense_ring_full \
  frame_noise_128x128_octaves2 frame_adjacent_128x64_header \
  stop_abort stop_abort_held stop_read stop_read_decerr stop_read_id stop_write stop_write_split \
  stop_write_decerr stop_abort_dense abort_mid_record ring_shrink ring_shrink_wait meet_done_w1c \
  meet_ring_rd frame_flat_64x64 frame_dense_budget4 frame_dense1024_budget4 frame_mixed_budget4_octaves2 \
  $(TOP_WIDTH_TESTS) $(TOP_MERGE_TESTS)

TOP_ARGS.regs := +TEST=regs
TOP_ARGS.staged := +TEST=staged
TOP_ARGS.reset := +TEST=reset
TOP_ARGS.frame_checker_64x64 := +TEST=frame +SCENE=checker_64x64 +STRIPE=64 +TRAFFIC=calm
TOP_ARGS.frame_checker10_128x64 := +TEST=frame +SCENE=checker10_128x64 +FMT10=1 +STRIPE=64 +TRAFFIC=harsh
TOP_ARGS.frame_blobs_208x128 := +TEST=frame +SCENE=blobs_256x128 +CROP_W=208 +STRIPE=64
TOP_ARGS.frame_border_256x64 := +TEST=frame +SCENE=border_256x64 +STRIPE=128 +TRAFFIC=harsh
TOP_ARGS.frame_noise10_128x128 := +TEST=frame +SCENE=noise10_128x128 +FMT10=1 +STRIPE=512
TOP_ARGS.frame_mixed_240x240 := +TEST=frame +SCENE=mixed_zoom125_240x240 +STRIPE=64 +RING=16 \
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
top_plusargs = +CASES=$(TOP_CASES) +SEED=$(TOP_SEED) +FULL_RECORDS $(TOP_ARGS.$(1))

# These tests start from unknown flops, the rest from random ones.
TOP_FOUR_STATE := regs reset frame_checker_64x64 frame_adjacent_128x64_s64
top_sim_flags = $(call sim_timescale,1ns/1ps) \
  $(if $(filter $(1),$(TOP_FOUR_STATE)),,$(call sim_random_start,$(TOP_SEED),skr_sift)) \
  $(foreach param,$(TOP_PARAMS.$(1)),$(call sim_param,$(word 1,$(subst =, ,$(param))),$(word 2,$(subst =, ,$(param)))))

# A run passes when it exits 0 and its log holds its own pass line.
top_result = if [ $$status -eq 0 ] && grep -q "^TEST PASSED: " $(2); then \
    echo "PASS $(1) $$(( $$(date +%s) - start ))s" > $(3); \
  else echo "FAIL $(1) $$(( $$(date +%s) - start ))s, see $(2)" > $(3); fi; cat $(3)

top_summary = passed=$$(cat $(1) | grep -c '^PASS'); failed=$$(cat $(1) | grep -c -v '^PASS'); \
  echo "$(2): $$passed passed, $$failed failed"; test $$failed -eq 0 && test $$passed -gt 0

.PHONY: test-top test-top-verilator perf-front perf-merge

# SIMULATOR
test-top: $(TOP_TESTS:%=$(TOP_BUILD)/sim/%.result)
	@$(call top_summary,$^,test-top)

$(TOP_BUILD)/sim/%.result: top-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call sim_run,$(TOP_LISTS),$(call top_sim_flags,$*) $(TOP_C),tb_skr_sift,$(TOP_SEED),$(call top_plusargs,$*),$(TOP_BUILD)/sim/$*.log) || status=$$?; \
	$(call top_result,$*,$(TOP_BUILD)/sim/$*.log,$@)

perf-front: $(TOP_BUILD)/sim/perf.result
	@grep "^perf-front" $(TOP_BUILD)/sim/perf.log
	@$(call top_summary,$^,perf-front)

perf-merge: $(TOP_BUILD)/sim/perf_merge.result
	@grep "^perf-merge" $(TOP_BUILD)/sim/perf_merge.log
	@$(call top_summary,$^,perf-merge)

# VERILATOR
TOP_VERILATOR_DIR := $(TOP_BUILD)/verilator
TOP_VERILATOR_BIN := $(TOP_VERILATOR_DIR)/Vtb_skr_sift

# One build of default parameters runs every test that needs no other.
TOP_VERILATOR_TESTS := $(foreach test,$(TOP_TESTS),$(if $(TOP_PARAMS.$(test)),,$(test)))

test-top-verilator: $(TOP_VERILATOR_TESTS:%=$(TOP_VERILATOR_DIR)/%.result)
	@$(TOP_VERILATOR_COVERAGE) -write $(TOP_VERILATOR_DIR)/coverage.dat \
	  $(wildcard $(TOP_VERILATOR_TESTS:%=$(TOP_VERILATOR_DIR)/%.dat)) > /dev/null
	@$(call top_summary,$^,test-top-verilator)

$(TOP_VERILATOR_DIR)/libskr_dpi.a: $(TOP_C) $(ROOT)/dv/model/c/skr_model.h
	@mkdir -p $(@D)/dpi
	cd $(@D)/dpi && $(MODEL_CC) $(TOP_CFLAGS) -c $(TOP_C)
	rm -f $@ && ar rcs $@ $(@D)/dpi/*.o

$(TOP_VERILATOR_BIN): $(TOP_VERILATOR_DIR)/libskr_dpi.a $(ROOT)/dv/verilator/main.cpp \
    $(ROOT)/dv/verilator/verilator.f top-force
	$(TOP_VERILATOR) --cc --exe --build -j 4 -F $(ROOT)/dv/verilator/verilator.f \
	  --Mdir $(TOP_VERILATOR_DIR)/obj --top-module tb_skr_sift -o $@ \
	  $(foreach list,$(TOP_LISTS),-F $(list)) $(ROOT)/dv/verilator/main.cpp \
	  $(TOP_VERILATOR_DIR)/libskr_dpi.a > $(TOP_VERILATOR_DIR)/build.log 2>&1 \
	  || (tail -30 $(TOP_VERILATOR_DIR)/build.log; exit 1)

$(TOP_VERILATOR_DIR)/%.result: $(TOP_VERILATOR_BIN) top-force
	@start=$$(date +%s); status=0; \
	$(TOP_VERILATOR_BIN) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 \
	  +COVERAGE_FILE=$(TOP_VERILATOR_DIR)/$*.dat $(call top_plusargs,$*) \
	  > $(TOP_VERILATOR_DIR)/$*.log 2>&1 || status=$$?; \
	$(call top_result,$*,$(TOP_VERILATOR_DIR)/$*.log,$@)

top-force:

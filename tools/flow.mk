# SYNTHESIS TOOLS
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
SYN_THREADS ?= 2
EQ_WALL_S ?= 1800

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# The slow corner is the WC corner of the layout flow, RVT cells only.
SYN_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macro names come from the simulation models, which are never synthesized.
SYN_MACROS := $(basename $(notdir $(shell grep -v '^\s*\(\#\|//\|$$\)' $(ROOT)/rtl/macros/macros.f)))
SYN_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_MACRO_MODELS := $(addprefix $(ROOT)/rtl/macros/,$(addsuffix .sv,$(SYN_MACROS)))

syn_comma := ,
syn_space := $() $()

SYN_SDC := $(ROOT)/syn/skr_sift.sdc
SYN_DIR := $(BUILD)/syn

# SHIPPED BUILDS
# A build name carries DESC_EN and BUDGET_EN, so desc0_budget1 is the detector-only build.
SHIPPED_BUILDS := desc1_budget1 desc0_budget1 desc1_budget0
build_params = $(patsubst desc%,DESC_EN=%,$(word 1,$(subst _, ,$(1)))) \
               $(patsubst budget%,BUDGET_EN=%,$(word 2,$(subst _, ,$(1))))

# MATCHER BUILDS
# A matcher build name carries NUM_PE and NUM_SLOTS, so pe8_slots2 is the small build.
MATCH_BUILDS := pe64_slots8 pe8_slots2
match_build_params = $(patsubst pe%,NUM_PE=%,$(word 1,$(subst _, ,$(1)))) \
                     $(patsubst slots%,NUM_SLOTS=%,$(word 2,$(subst _, ,$(1))))
SYN_MATCH_SDC := $(ROOT)/syn/skr_match.sdc

# UNITS
ELAB_UNITS := fetch filter detect seq
SYN_UNITS := filter detect
SYN_TOP_filter := skr_filter_bank
SYN_TOP_detect := skr_detect
SYN_COMMON_LISTS := $(ROOT)/rtl/common/common.f
SYN_PKG := $(ROOT)/rtl/pkg/skr_pkg.sv

.PHONY: elab elab-units synth synth-crossing synth-unit $(addprefix elab-,$(SHIPPED_BUILDS)) $(addprefix synth-,$(SYN_UNITS)) \
        $(addprefix elab-match-,$(MATCH_BUILDS)) synth-match \
        synth-top synth-match-run equiv-unit $(addprefix equiv-,$(SYN_UNITS)) $(addprefix elab-unit-,$(ELAB_UNITS))

# ELABORATION CHECK
# Latches, loops, undriven and multiply driven nets are refused. Macros stay
# black boxes, and their models are read only for their ports.
ELAB_MACRO_ARGS := $(foreach model,$(SYN_MACRO_MODELS),--ours $(model)) \
                   $(foreach macro,$(SYN_MACROS),--blackbox $(macro))

elab: $(addprefix elab-,$(SHIPPED_BUILDS)) $(addprefix elab-match-,$(MATCH_BUILDS))

$(addprefix elab-,$(SHIPPED_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@$(GATESYN) lint --top skr_sift --rules chip --no-latches --portable \
	  $(foreach param,$(call build_params,$*),-G $(param)) $(ELAB_MACRO_ARGS) \
	  -F $(ROOT)/rtl/skr_sift.f > $(BUILD)/elab/$*.log 2>&1; \
	  status=$$?; grep -v -e '^generated-by' -e 'BASE-00' $(BUILD)/elab/$*.log; \
	  if [ $$status -ne 0 ]; then echo "elab $*: FAILED (exit $$status)"; exit 1; fi; \
	  echo "elab $*: clean"

$(addprefix elab-match-,$(MATCH_BUILDS)): elab-match-%:
	@mkdir -p $(BUILD)/elab
	@$(GATESYN) lint --top skr_match --rules chip --no-latches --portable \
	  $(foreach param,$(call match_build_params,$*),-G $(param)) $(ELAB_MACRO_ARGS) \
	  -F $(ROOT)/rtl/skr_match.f > $(BUILD)/elab/match_$*.log 2>&1; \
	  status=$$?; grep -v -e '^generated-by' -e 'BASE-00' $(BUILD)/elab/match_$*.log; \
	  if [ $$status -ne 0 ]; then echo "elab match_$*: FAILED (exit $$status)"; exit 1; fi; \
	  echo "elab match_$*: clean"

# Units are checked by their own tops until the top is complete. A unit top is
# a module that no other file of the unit names.
elab_files = $(addprefix $(ROOT)/rtl/$(1)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(ROOT)/rtl/$(1)/$(1).f 2>/dev/null))
elab_unit_tops = for file in $(filter-out %_pkg.sv,$(call elab_files,$(1))); do \
    module=$$(basename $$file .sv); \
    grep -l -w $$module $(call elab_files,$(1)) | grep -q -v -x "$$file" || echo $$module; \
  done

elab-units: $(addprefix elab-unit-,$(ELAB_UNITS))

$(addprefix elab-unit-,$(ELAB_UNITS)): elab-unit-%:
	@mkdir -p $(BUILD)/elab
	@if [ ! -s $(ROOT)/rtl/$*/$*.f ]; then echo "elab $*: FAILED, no file list rtl/$*/$*.f"; exit 1; fi
	@status=0; for module in $$($(call elab_unit_tops,$*)); do \
	  $(GATESYN) lint --top $$module --rules chip --no-latches --portable $(ELAB_MACRO_ARGS) \
	    $(SYN_PKG) -F $(SYN_COMMON_LISTS) -F $(ROOT)/rtl/$*/$*.f > $(BUILD)/elab/$*.$$module.log 2>&1 \
	    && echo "elab $*.$$module: clean" \
	    || { grep -v -e '^generated-by' -e 'BASE-00' $(BUILD)/elab/$*.$$module.log; \
	         echo "elab $*.$$module: FAILED"; status=1; }; \
	done; exit $$status

# SYNTHESIS
# $(call syn_run,TOP,OUT,LISTS,SOURCES,PARAMS[,SDC]), the engine's constraints unless SDC is given
syn_run = $(GATESYN) $(ROOT)/tools/synth.tcl top=$(1) out=$(2) sdc=$(or $(6),$(SYN_SDC)) \
  "lists=$(3)" "sources=$(4)" "libs=$(SYN_SLOW_LIBS)" "macro_libs=$(SYN_MACRO_LIBS)" \
  "dont_use=$(SYN_DONT_USE)" "params=$(5)" threads=$(SYN_THREADS) > $(2).log 2>&1

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_DIR)
	@echo "synthesis of $(SYN_TOP_$*)"
	@rm -rf $(SYN_DIR)/$*
	@$(call syn_run,$(SYN_TOP_$*),$(SYN_DIR)/$*,$(SYN_COMMON_LISTS) $(ROOT)/rtl/$*/$*.f,$(SYN_PKG),) \
	  || { tail -n 30 $(SYN_DIR)/$*.log; echo "synthesis of $(SYN_TOP_$*) FAILED"; exit 1; }
	@$(call syn_note,$(SYN_DIR)/$*)
	@grep -h 'FLOW-04[0-2]' $(SYN_DIR)/$*.log || true

synth-top:
	@mkdir -p $(SYN_DIR)
	@echo "synthesis of skr_sift"
	@rm -rf $(SYN_DIR)/top
	@$(call syn_run,skr_sift,$(SYN_DIR)/top,$(ROOT)/rtl/skr_sift.f,,$(call build_params,desc1_budget1)) \
	  || { tail -n 30 $(SYN_DIR)/top.log; echo "synthesis of skr_sift FAILED"; exit 1; }
	@$(call syn_note,$(SYN_DIR)/top)
	@grep -h 'FLOW-04[0-2]' $(SYN_DIR)/top.log || true

# The closing note of a run gives its slack by the layout estimate, the lower of
# that estimate and a timing of the whole. It is added to the run's summary,
# and a note that does not parse leaves no figure, which fails the check.
syn_note = sed -n -e 's/.*FLOW-040.* is met with \([0-9.]*\) ps.*/estimate_slack_ps \1/p' \
  -e 's/.*FLOW-040.* is missed by \([0-9.]*\) ps.*/estimate_slack_ps -\1/p' $(1).log >> $(1)/summary.txt

# $(call syn_summary,NAMES,REPORT) tabulates the runs and fails where one left
# no figures or missed the clock.
syn_summary = status=0; \
  printf '%-18s %8s %7s %12s %12s %12s\n' top cells macros estimate_ps checks_ps tns_ps > $(2); \
  for name in $(1); do \
    summary=$(SYN_DIR)/$$name/summary.txt; \
    if [ ! -s $$summary ]; then echo "$$name: no summary" >> $(2); status=1; continue; fi; \
    awk '{ value[$$1] = $$2 } END { \
      if (!("estimate_slack_ps" in value) || !("worst_slack_ps" in value) || value["worst_slack_ps"] > 1e29) { \
        printf "%-18s no timed path or no slack figure\n", value["top"]; exit 1 } \
      printf "%-18s %8d %7d %12.1f %12.1f %12.1f\n", value["top"], value["cells"], value["macros"], \
        value["estimate_slack_ps"], value["worst_slack_ps"], value["total_negative_slack_ps"]; \
      exit (value["estimate_slack_ps"] < 0) }' $$summary >> $(2) || status=1; \
  done; \
  for name in $(1); do \
    echo >> $(2); echo "closing notes of $$name" >> $(2); \
    grep -h -E '^Note: \[FLOW-04[026]\]' $(SYN_DIR)/$$name.log | cut -c1-400 >> $(2); \
    echo "worst endpoints of $$name by the checks" >> $(2); \
    grep -A1 '^Endpoint' $(SYN_DIR)/$$name/paths.rpt | grep -v '^--' | head -n 10 >> $(2); \
    echo "latest paths of $$name by the estimate" >> $(2); \
    grep '^Path from' $(SYN_DIR)/$$name/estimate.rpt | head -n 6 >> $(2); \
  done; \
  cat $(2); \
  if [ $$status -ne 0 ]; then echo "synthesis check FAILED: a run is missing or misses the clock"; fi; \
  exit $$status

# The whole matcher in its shipped build, under its own constraints.
synth-match-run:
	@mkdir -p $(SYN_DIR)
	@echo "synthesis of skr_match"
	@rm -rf $(SYN_DIR)/match
	@$(call syn_run,skr_match,$(SYN_DIR)/match,$(ROOT)/rtl/skr_match.f,,$(call match_build_params,pe64_slots8),$(SYN_MATCH_SDC)) \
	  || { tail -n 30 $(SYN_DIR)/match.log; echo "synthesis of skr_match FAILED"; exit 1; }
	@$(call syn_note,$(SYN_DIR)/match)

synth-match: synth-match-run
	@$(call syn_summary,match,$(SYN_DIR)/match.txt)

synth-unit: $(addprefix synth-,$(SYN_UNITS))
	@$(call syn_summary,$(SYN_UNITS),$(SYN_DIR)/units.txt)

# Both blocks at full size. A failed run still leaves the other to run, and
# the summary then fails on the missing figures.
synth:
	@mkdir -p $(SYN_DIR); $(MAKE) --no-print-directory -k synth-top synth-match-run; \
	  $(call syn_summary,top match,$(SYN_DIR)/synth.txt)

# Failing flop-to-flop paths of the whole engine by unit, from the netlist of
# the last make synth, timed by OpenSTA without wires. Each unit's registers
# are timed to those of every other unit, and the target fails on any of
# those paths that misses the clock.
STA ?= sta
synth-crossing:
	@if [ ! -s $(SYN_DIR)/top/skr_sift.v ]; then echo "unit crossing: FAILED, no netlist (run make synth first)"; exit 1; fi
	@CROSSING_LIBS="$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)" CROSSING_NETLIST=$(SYN_DIR)/top/skr_sift.v \
	  CROSSING_REPORT=$(SYN_DIR)/crossing.rpt $(STA) -no_init -exit $(ROOT)/syn/unit_crossing.tcl \
	  > $(SYN_DIR)/crossing.log 2>&1 || { tail -n 5 $(SYN_DIR)/crossing.log; echo "unit crossing: FAILED"; exit 1; }
	@status=0; python3 $(ROOT)/syn/unit_crossing.py $(SYN_DIR)/crossing.rpt > $(SYN_DIR)/crossing.txt || status=$$?; \
	  cat $(SYN_DIR)/crossing.txt; \
	  if [ $$status -ne 0 ]; then echo "unit crossing: FAILED"; exit 1; fi

# EQUIVALENCE
# The netlist of the last synthesis run is proved against a word-level
# reference of its RTL, so run synth-unit first. Where the reference holds an
# x (a read past the end of an array, for example), any value of the netlist
# is accepted there.
$(addprefix equiv-,$(SYN_UNITS)): equiv-%:
	@if [ ! -s $(SYN_DIR)/$*/$(SYN_TOP_$*).v ]; then echo "equivalence of $(SYN_TOP_$*): FAILED, no netlist"; exit 1; fi
	@rm -rf $(SYN_DIR)/eq_$* && mkdir -p $(SYN_DIR)/eq_$*/in
	@cp $(SYN_DIR)/$*/$(SYN_TOP_$*).v $(SYN_DIR)/eq_$*/in/net.v
	@cp -r $(SYN_DIR)/$*/stages $(SYN_DIR)/eq_$*/in/stages
	@$(GATESYN) ref --top $(SYN_TOP_$*) --ignore-assertions \
	  $(foreach macro,$(SYN_MACROS),--blackbox $(macro)) \
	  --findings $(SYN_DIR)/eq_$*/in/findings.txt -o $(SYN_DIR)/eq_$*/in/ref.v \
	  $(SYN_MACRO_MODELS) -f $(SYN_DIR)/$*/sources.f \
	  > $(SYN_DIR)/eq_$*/ref.log 2>&1 || { cat $(SYN_DIR)/eq_$*/ref.log; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v']" \
	  "  - ['in/net.v']" \
	  "verilog_design1_top: '$(SYN_TOP_$*)'" \
	  "verilog_design2_top: '$(SYN_TOP_$*)'" \
	  "liberty_files: [$(subst $(syn_space),$(syn_comma) ,$(strip $(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: $$(if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(SYN_DIR)/eq_$*/in/findings.txt; then echo dont_care; else echo free; fi)" \
	  "coarse_cells: true" \
	  "clock: ['i_clk']" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "report_json: 'report.json'" > $(SYN_DIR)/eq_$*/job.yaml
	@cd $(SYN_DIR)/eq_$* && $(EQCHECK) --config job.yaml > eq.log 2>&1; status=$$?; \
	  tail -n 5 eq.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence of $(SYN_TOP_$*): FAILED (exit $$status)"; exit 1; fi; \
	  echo "equivalence of $(SYN_TOP_$*): proved"

equiv-unit: $(addprefix equiv-,$(SYN_UNITS))

# LAYOUT
# Each unit is synthesized on its own and laid out by laypnr under the stock
# flow, from syn/config.mk with its module as the top.
LAYPNR ?= laypnr
PNR_CORES ?= 3
PNR_DIR := $(BUILD)/pnr
# Each macro keeps its whole halo, so two macros are never closer than 4 um:
# with shared halos the detector's queue macros faced their pins across 2 um
# gaps that the router could not enter.
PNR_MACRO_PLACER_ARGS := -use_full_halo
# The record merge's clock tree is held to 60 ps of skew. Left free, it
# clocked the copy buffer macros about 250 ps ahead of the flops, and every
# input then needed that much hold padding against the earliest clock pin,
# past the hold repair's buffer limit. CTS_ARGS replaces the flow's whole
# list, so the flow's two options come first.
PNR_CTS_ARGS_merge := -sink_clustering_enable -repair_clock_nets -max_skew 60
PNR_ENGINE_BLOCKS := axi_wr_arb base_writer ring_writer fetch filter_bank detect select kp_queue window \
  orient desc merge regs seq refine
# The matcher's units at its shipped size (64 x 8), the defaults of their parameters.
PNR_MATCH_BLOCKS := match_regs match_seq match_rd match_qload match_map match_array match_out
PNR_BLOCKS := $(PNR_ENGINE_BLOCKS) $(PNR_MATCH_BLOCKS)
# Layouts that run at once in make pnr, each on PNR_CORES threads.
PNR_JOBS ?= 3
# A block's units read its own file list and constraints.
pnr_block = $(if $(filter match_%,$(1)),match,sift)
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/skr_$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/asap7/skr_$(1)/base
# The databases of the stages before routing and the copies of the routed
# one are removed once a unit is laid out, to save disk space. With every
# stage kept, the PE array's folder took 11 GB.
PNR_STAGE_FILES := 1_synth.odb 2_*.odb 3_*.odb 4_*.odb 5_1_grt.odb 5_2_route.odb 5_3_fillcell.odb \
  6_1_fill.odb 6_1_merged.gds route.guide

.PHONY: pnr pnr-report pnr-equiv $(addprefix pnr-,$(PNR_BLOCKS)) $(addprefix pnr-equiv-,$(PNR_BLOCKS)) \
        $(addprefix pnr-hold-,$(PNR_BLOCKS))

# Every unit is laid out, PNR_JOBS at a time, even where one fails, and the
# release checks close with the synthesis of both blocks and the gate-level
# runs. Synthesis writes its netlist even where it misses the clock, so the
# rest go on and the target still fails.
pnr:
	@status=0; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_BLOCKS)) || status=1; \
	  $(MAKE) --no-print-directory -k pnr-report || status=1; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-equiv || status=1; \
	  $(MAKE) --no-print-directory -k synth gate || status=1; \
	  if [ $$status -ne 0 ]; then echo "make pnr: FAILED"; fi; \
	  exit $$status

# The table is written to a file first, as a pipe into tee would end with
# the status of tee.
pnr-report:
	@mkdir -p $(PNR_DIR)
	@status=0; python3 $(ROOT)/syn/pnr_figures.py $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)) \
	  > $(PNR_DIR)/figures.txt || status=$$?; \
	  cat $(PNR_DIR)/figures.txt; \
	  if [ $$status -ne 0 ]; then echo "layout figures: FAILED"; fi; \
	  exit $$status

# The stock flow runs its stages one at a time: under make pnr's jobs it
# looked for the constraint files of stages that had not yet run.
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "layout of skr_$*: synthesis"
	@date +%s > $(PNR_DIR)/$*/start.txt
	@$(call syn_run,skr_$*,$(PNR_DIR)/$*/syn,$(ROOT)/rtl/skr_$(call pnr_block,$*).f,,,$(ROOT)/syn/skr_$(call pnr_block,$*).sdc) \
	  || { tail -n 30 $(PNR_DIR)/$*/syn.log; echo "layout of skr_$*: synthesis FAILED"; exit 1; }
	@echo "layout of skr_$*: place and route"
	@$(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  SKR_TOP=skr_$* WORK_HOME=$(PNR_DIR)/$*/flow FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	  SKR_MACRO_PLACER_ARGS="$(PNR_MACRO_PLACER_ARGS)" \
	  $(if $(PNR_CTS_ARGS_$*),CTS_ARGS="$(PNR_CTS_ARGS_$*)") \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/syn/skr_$*.v finish > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "layout of skr_$*: FAILED"; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start.txt) )) > $(PNR_DIR)/$*/seconds.txt
	@cd $(call pnr_results,$*) && rm -f $(PNR_STAGE_FILES)
	@python3 $(ROOT)/syn/pnr_figures.py $(PNR_DIR)/$*

# The hold buffers of a routed unit, charged to the endpoints they pad, with
# what each endpoint missed without them (syn/hold_causes.tcl).
$(addprefix pnr-hold-,$(PNR_BLOCKS)): pnr-hold-%:
	@if [ ! -s $(call pnr_results,$*)/6_final.odb ]; then echo "hold causes of skr_$*: FAILED, no routed database"; exit 1; fi
	@$(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  SKR_TOP=skr_$* WORK_HOME=$(PNR_DIR)/$*/flow FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(ROOT)/syn/hold_causes.tcl RUN_LOG_NAME_STEM=6_hold_causes run \
	  > $(PNR_DIR)/$*/hold_causes.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$*/hold_causes.log; echo "hold causes of skr_$*: FAILED"; exit 1; }
	@cat $(call pnr_reports,$*)/6_hold_causes.rpt

# The routed netlist is proved against a reference of the sources that its
# synthesis read, with that synthesis' stages as hints. Physical-only cells
# (taps, fillers, decaps) have no logic and are taken out first.

$(addprefix pnr-equiv-,$(PNR_BLOCKS)): pnr-equiv-%:
	@if [ ! -s $(call pnr_results,$*)/6_final.v ]; then echo "equivalence of routed skr_$*: FAILED, no netlist"; exit 1; fi
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@awk '/^ *(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]* +[^ ]+ *\(/ { skip = 1 } \
	  !skip { print } skip && /\);/ { skip = 0 }' $(call pnr_results,$*)/6_final.v > $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/syn/stages $(PNR_DIR)/$*/eq/in/stages
	@$(GATESYN) ref --top skr_$* --ignore-assertions \
	  $(foreach macro,$(SYN_MACROS),--blackbox $(macro)) \
	  --findings $(PNR_DIR)/$*/eq/in/findings.txt -o $(PNR_DIR)/$*/eq/in/ref.v \
	  $(SYN_MACRO_MODELS) -f $(PNR_DIR)/$*/syn/sources.f \
	  > $(PNR_DIR)/$*/eq/ref.log 2>&1 || { cat $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v']" \
	  "  - ['in/net.v']" \
	  "verilog_design1_top: 'skr_$*'" \
	  "verilog_design2_top: 'skr_$*'" \
	  "liberty_files: [$(subst $(syn_space),$(syn_comma) ,$(strip $(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: $$(if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/in/findings.txt; then echo dont_care; else echo free; fi)" \
	  "coarse_cells: true" \
	  "clock: ['i_clk']" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "report_json: 'report.json'" > $(PNR_DIR)/$*/eq/job.yaml
	@cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; status=$$?; \
	  tail -n 3 eq.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence of routed skr_$*: FAILED (exit $$status)"; exit 1; fi; \
	  echo "equivalence of routed skr_$*: proved"

pnr-equiv: $(addprefix pnr-equiv-,$(PNR_BLOCKS))

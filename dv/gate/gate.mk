# GATE-LEVEL TESTS
# The netlists of make synth replace the RTL of the engine (DESC_EN=1
# BUDGET_EN=1) and of the matcher (64 x 8). Each top is renamed, and a
# parameter shell of the block's name holds it, so the testbenches
# instantiate it as they do the RTL. Assertions inside the RTL are gone with
# it, and the cover points bound into the Verilator builds are not part of
# these runs.
GATE_BUILD := $(BUILD)/gate
GATE_THREADS ?= 3
GATE_TIMEOUT ?= 3600

# ENGINE
GATE_NETLIST ?= $(BUILD)/syn/top/skr_sift.v
GATE_TESTS ?= regs frame_checker_64x64
GATE_TOP := skr_sift
GATE_LIST := $(ROOT)/dv/gate/gate.f
GATE_RTL_LIST := $(ROOT)/rtl/skr_sift.f
GATE_TB_LIST := $(ROOT)/dv/tb/tb.f
GATE_TB := tb_skr_sift
GATE_XRESET_DEFINES :=
GATE_MODEL := $(MODEL_LIB)
GATE_SIM_LIB = $(MODEL_SIM_LIB)
GATE_SEED = $(TOP_SEED)
GATE_LABEL := gate
GATE_RTL_LABEL := rtl
# $(call GATE_PLUSARGS,TEST), and $(call GATE_OTHER_BUILD,TEST) gives the
# parameters of a test that needs a build other than the netlist's.
GATE_PLUSARGS = $(call top_plusargs,$(1),$(TOP_SEED))
GATE_OTHER_BUILD = $(TOP_PARAMS.$(1))

# MATCHER
GATE_MATCH_BUILD := $(GATE_BUILD)/match
GATE_MATCH_NETLIST ?= $(BUILD)/syn/match/skr_match.v
GATE_MATCH_TESTS ?= regs sets_edges
GATE_MATCH_TOP := skr_match
GATE_MATCH_LIST := $(ROOT)/dv/gate/match_gate.f
GATE_MATCH_RTL_LIST := $(ROOT)/rtl/skr_match.f
GATE_MATCH_TB_LIST := $(ROOT)/dv/match/tb/tb.f
GATE_MATCH_TB := tb_skr_match
GATE_MATCH_XRESET_DEFINES := $(call sim_define,SKR_XRESET_MATCH)
GATE_MATCH_MODEL := $(MATCH_MODEL_LIB) $(MATCH_SETS_STAMP)
GATE_MATCH_SIM_LIB = $(MATCH_SIM_LIB)
GATE_MATCH_SEED = $(MATCH_SEED)
GATE_MATCH_LABEL := gate match
GATE_MATCH_RTL_LABEL := rtl match
GATE_MATCH_PLUSARGS = $(call match_plusargs,$(1),$(MATCH_SEED))
GATE_MATCH_OTHER_BUILD = $(if $(filter small,$(call match_build_of,$(1))),$(MATCH_PARAMS.small))

# The reset check must catch a control flop that leaves reset unknown. A copy
# of the netlist whose flop PLANT_FLOP has its next state computed with the
# reset inactive runs the same testbench, and the planted target passes only
# when that run fails on the flop's output PLANT_OUTPUT.
GATE_PLANT_FLOP ?= u_wr_arb\.u_core\.awvalid_r\$$
GATE_PLANT_OUTPUT ?= o_axi_awvalid
GATE_MATCH_PLANT_FLOP ?= u_rd\.arvalid_r\$$
GATE_MATCH_PLANT_OUTPUT ?= o_axi_arvalid

.PHONY: gate gate-force

gate: gate-xreset gate-xreset-planted gate-top gate-match-xreset gate-match-xreset-planted gate-match-top

# RECIPES
# Each takes the variable prefix of its block (GATE or GATE_MATCH).
gate_rtl_files = $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(1))

# A netlist whose copied sources differ from the RTL of the work tree is out
# of date, and every run refuses it.
# $(call gate_current,PREFIX)
gate_current = stale=0; for file in $(call gate_rtl_files,$($(1)_RTL_LIST)); do \
    cmp -s $(dir $($(1)_RTL_LIST))$$file $($(1)_SOURCES)/$$(basename $$file) \
      || { echo "gate: $$file differs from the synthesized copy"; stale=1; }; \
  done; \
  if [ $$stale -ne 0 ]; then echo "gate: FAILED, the netlist is out of date (run make synth)"; exit 1; fi

# $(call gate_rename,PREFIX)
gate_rename = mkdir -p $(@D); \
  sed -e 's/^\(\s*module\s\+\)$($(1)_TOP)\b/\1$($(1)_TOP)_netlist/' $< > $@.tmp; \
  count=$$(grep -c '^\s*module\s\+$($(1)_TOP)_netlist\b' $@.tmp); \
  if [ "$$count" -ne 1 ]; then rm -f $@.tmp; echo "gate: FAILED, $$count tops named $($(1)_TOP) in $<"; exit 1; fi; \
  mv $@.tmp $@

# $(call gate_planted,PREFIX,TARGET)
gate_planted = rm -rf $($(1)_PLANT_DIR) && mkdir -p $($(1)_PLANT_DIR); \
  python3 $(ROOT)/dv/gate/plant_reset_fault.py $($(1)_NETLIST) $($(1)_PLANT_DIR)/netlist.v \
    --flop '$($(1)_PLANT_FLOP)' > $($(1)_PLANT_DIR)/plant.txt 2>&1; planted=$$?; \
  cat $($(1)_PLANT_DIR)/plant.txt; \
  if [ $$planted -ne 0 ]; then echo "$(2)-xreset-planted: FAILED, no fault planted"; exit 1; fi; \
  $(MAKE) --no-print-directory $(2)-xreset $(1)_BUILD=$($(1)_PLANT_DIR) \
    $(1)_NETLIST=$($(1)_PLANT_DIR)/netlist.v $(1)_SOURCES=$($(1)_SOURCES) > $($(1)_PLANT_DIR)/run.txt 2>&1; \
  status=$$?; cat $($(1)_PLANT_DIR)/run.txt; \
  if [ $$status -ne 0 ] && grep -q '^xreset: $($(1)_PLANT_OUTPUT) unknown on' $($(1)_PLANT_DIR)/xreset.log; then \
    echo "$(2)-xreset-planted: the fault is caught"; \
  else echo "$(2)-xreset-planted: FAILED, the fault is not caught"; exit 1; fi

# A run that exceeds GATE_TIMEOUT seconds is ended and fails.
# $(call gate_run,LISTS,SOURCES,TOP,SEED,PLUSARGS,LOG)
gate_run = timeout $(GATE_TIMEOUT) $(call sim_run,$(1),$(2),$(3),$(4),$(5),$(6))

gate_netlist_sources = $($(1)_RENAMED) $(call sim_netlist) $(call sim_threads,$(GATE_THREADS))

# $(call gate_top,PREFIX,TEST)
gate_top = if [ -n "$(call $(1)_OTHER_BUILD,$(2))" ]; then \
    echo "FAIL $($(1)_LABEL) $(2): it needs the build $(call $(1)_OTHER_BUILD,$(2))" | tee $@; exit 1; fi; \
  start=$$(date +%s); status=0; \
  $(call gate_run,$($(1)_LIST) $(ROOT)/rtl/macros/macros.f $($(1)_TB_LIST),$(ROOT)/dv/gate/skr_gate_clocks.sv \
    $(call sim_extra_top,skr_gate_clocks) $(call gate_netlist_sources,$(1)) $(call sim_timescale,1ns/1ps) \
    $($(1)_SIM_LIB),$($(1)_TB),$($(1)_SEED),$(call $(1)_PLUSARGS,$(2)),$($(1)_BUILD)/top_$(2).log) \
    || status=$$?; \
  $(call top_result,$($(1)_LABEL) $(2),$($(1)_BUILD)/top_$(2).log,$@); \
  grep -h '^gate: .* clocks simulated' $($(1)_BUILD)/top_$(2).log || true

# $(call gate_xreset,PREFIX,LISTS,SOURCES,NAME,LABEL)
gate_xreset = start=$$(date +%s); status=0; \
  $(call gate_run,$(2) $(ROOT)/rtl/macros/macros.f,$(ROOT)/dv/gate/tb_skr_xreset.sv $($(1)_XRESET_DEFINES) $(3) \
    $(call sim_timescale,1ns/1ps),tb_skr_xreset,$($(1)_SEED),,$($(1)_BUILD)/$(4).log) \
    || status=$$?; \
  $(call top_result,$(5),$($(1)_BUILD)/$(4).log,$@); \
  grep -h '^xreset: ' $($(1)_BUILD)/$(4).log || true

# TARGETS
# $(call gate_rules,PREFIX,TARGET) gives a block TARGET-top, TARGET-xreset,
# TARGET-xreset-rtl (the reset check on the RTL, where it should pass as
# well, and not part of make gate), TARGET-xreset-planted and TARGET-current.
define gate_rules
$(1)_RENAMED := $$($(1)_BUILD)/$$($(1)_TOP)_netlist.v
$(1)_SOURCES := $$(dir $$($(1)_NETLIST))rtl
$(1)_PLANT_DIR := $$($(1)_BUILD)/planted

.PHONY: $(2)-top $(2)-xreset $(2)-xreset-rtl $(2)-xreset-planted $(2)-current

$(2)-top: $$($(1)_TESTS:%=$$($(1)_BUILD)/top_%.result)
	@$$(call top_summary,$$^,$(2)-top)

$(2)-xreset: $$($(1)_BUILD)/xreset.result
	@$$(call top_summary,$$^,$(2)-xreset)

$(2)-xreset-rtl: $$($(1)_BUILD)/xreset_rtl.result
	@$$(call top_summary,$$^,$(2)-xreset-rtl)

$(2)-xreset-planted: $$($(1)_NETLIST) $(2)-current
	@$$(call gate_planted,$(1),$(2))

$(2)-current: $$($(1)_NETLIST)
	@$$(call gate_current,$(1))

$$($(1)_RENAMED): $$($(1)_NETLIST) $(2)-current
	@$$(call gate_rename,$(1))

$$($(1)_NETLIST):
	@echo "gate: FAILED, no netlist $$@ (run make synth first)"; exit 1

$$($(1)_BUILD)/top_%.result: $$($(1)_RENAMED) $$($(1)_MODEL) gate-force
	@$$(call gate_top,$(1),$$*)

$$($(1)_BUILD)/xreset.result: $$($(1)_RENAMED) gate-force
	@$$(call gate_xreset,$(1),$$($(1)_LIST),$$(call gate_netlist_sources,$(1)),xreset,$$($(1)_LABEL) xreset)

$$($(1)_BUILD)/xreset_rtl.result: gate-force
	@mkdir -p $$(@D)
	@$$(call gate_xreset,$(1),$$($(1)_RTL_LIST),,xreset_rtl,$$($(1)_RTL_LABEL) xreset)
endef
$(eval $(call gate_rules,GATE,gate))
$(eval $(call gate_rules,GATE_MATCH,gate-match))

gate-force:

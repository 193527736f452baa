# GATE-LEVEL TESTS
# The netlist of make synth (DESC_EN=1 BUDGET_EN=1) replaces the RTL of the
# engine. Its top is renamed, and a parameter shell of the engine's name holds
# it, so the testbenches instantiate it as they do the RTL. Assertions inside
# the RTL are gone with it, and the cover points bound into the Verilator
# builds are not part of these runs.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/top/skr_sift.v
GATE_TESTS ?= regs frame_checker_64x64
GATE_THREADS ?= 3
GATE_TIMEOUT ?= 3600
GATE_LIST := $(ROOT)/dv/gate/gate.f
GATE_RENAMED := $(GATE_BUILD)/skr_sift_netlist.v

.PHONY: gate gate-top gate-xreset gate-xreset-rtl gate-xreset-planted gate-current gate-force

gate: gate-xreset gate-xreset-planted gate-top

gate-top: $(GATE_TESTS:%=$(GATE_BUILD)/top_%.result)
	@$(call top_summary,$^,gate-top)

gate-xreset: $(GATE_BUILD)/xreset.result
	@$(call top_summary,$^,gate-xreset)

# The same reset check on the RTL, where it should pass as well.
gate-xreset-rtl: $(GATE_BUILD)/xreset_rtl.result
	@$(call top_summary,$^,gate-xreset-rtl)

# The reset check must catch a control flop that leaves reset unknown. A copy
# of the netlist with the reset of GATE_PLANT_FLOP removed runs the same
# testbench, and this target passes only when that run fails on the flop's
# output.
GATE_PLANT_FLOP ?= u_wr_arb\.u_core\.awvalid_r\$$
GATE_PLANT_OUTPUT ?= o_axi_awvalid
GATE_PLANT_DIR := $(GATE_BUILD)/planted

gate-xreset-planted: $(GATE_NETLIST) gate-current
	@mkdir -p $(GATE_PLANT_DIR)
	@python3 $(ROOT)/dv/gate/plant_reset_fault.py $(GATE_NETLIST) $(GATE_PLANT_DIR)/netlist.v \
	  --flop '$(GATE_PLANT_FLOP)' | tee $(GATE_PLANT_DIR)/plant.txt
	@$(MAKE) --no-print-directory gate-xreset GATE_BUILD=$(GATE_PLANT_DIR) \
	  GATE_NETLIST=$(GATE_PLANT_DIR)/netlist.v GATE_SOURCES=$(GATE_SOURCES) > $(GATE_PLANT_DIR)/run.txt 2>&1; status=$$?; \
	  cat $(GATE_PLANT_DIR)/run.txt; \
	  if [ $$status -ne 0 ] && grep -q '^xreset: $(GATE_PLANT_OUTPUT) unknown on' $(GATE_PLANT_DIR)/xreset.log; then \
	    echo "gate-xreset-planted: the fault is caught"; \
	  else echo "gate-xreset-planted: FAILED, the fault is not caught"; exit 1; fi

# A netlist whose copied sources differ from the RTL of the work tree is out
# of date, and every run refuses it.
GATE_SOURCES := $(dir $(GATE_NETLIST))rtl
gate_rtl_files = $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(ROOT)/rtl/skr_sift.f)

gate-current: $(GATE_NETLIST)
	@stale=0; for file in $(gate_rtl_files); do \
	  cmp -s $(ROOT)/rtl/$$file $(GATE_SOURCES)/$$(basename $$file) || { echo "gate: $$file differs from the synthesized copy"; stale=1; }; \
	done; \
	if [ $$stale -ne 0 ]; then echo "gate: FAILED, the netlist is out of date (run make synth)"; exit 1; fi

$(GATE_RENAMED): $(GATE_NETLIST) gate-current
	@mkdir -p $(@D)
	@sed -e 's/^\(\s*module\s\+\)skr_sift\b/\1skr_sift_netlist/' $< > $@.tmp
	@count=$$(grep -c '^\s*module\s\+skr_sift_netlist\b' $@.tmp); \
	  if [ "$$count" -ne 1 ]; then rm -f $@.tmp; echo "gate: FAILED, $$count tops named skr_sift in $<"; exit 1; fi
	@mv $@.tmp $@

$(GATE_NETLIST):
	@echo "gate: FAILED, no netlist $@ (run make synth first)"; exit 1

# A run that exceeds GATE_TIMEOUT seconds is ended and fails.
# $(call gate_run,LISTS,SOURCES,TOP,PLUSARGS,LOG)
gate_run = timeout $(GATE_TIMEOUT) $(call sim_run,$(1),$(2),$(3),$(TOP_SEED),$(4),$(5))

gate_netlist_sources = $(GATE_RENAMED) $(call sim_netlist) $(call sim_threads,$(GATE_THREADS))

$(GATE_BUILD)/top_%.result: $(GATE_RENAMED) $(MODEL_LIB) gate-force
	@if [ -n "$(TOP_PARAMS.$*)" ]; then echo "FAIL gate $*: it needs the build $(TOP_PARAMS.$*)" | tee $@; exit 1; fi
	@start=$$(date +%s); status=0; \
	$(call gate_run,$(GATE_LIST) $(ROOT)/rtl/macros/macros.f $(ROOT)/dv/tb/tb.f,$(ROOT)/dv/gate/skr_gate_clocks.sv \
	  $(call sim_extra_top,skr_gate_clocks) $(gate_netlist_sources) $(call sim_timescale,1ns/1ps) $(MODEL_SIM_LIB),tb_skr_sift,$(call top_plusargs,$*),$(GATE_BUILD)/top_$*.log) \
	  || status=$$?; \
	$(call top_result,gate $*,$(GATE_BUILD)/top_$*.log,$@); \
	grep -h '^gate: .* clocks simulated' $(GATE_BUILD)/top_$*.log || true

$(GATE_BUILD)/xreset.result: $(GATE_RENAMED) gate-force
	@start=$$(date +%s); status=0; \
	$(call gate_run,$(GATE_LIST) $(ROOT)/rtl/macros/macros.f,$(ROOT)/dv/gate/tb_skr_xreset.sv \
	  $(gate_netlist_sources) $(call sim_timescale,1ns/1ps),tb_skr_xreset,,$(GATE_BUILD)/xreset.log) \
	  || status=$$?; \
	$(call top_result,gate xreset,$(GATE_BUILD)/xreset.log,$@); \
	grep -h '^xreset: ' $(GATE_BUILD)/xreset.log || true

$(GATE_BUILD)/xreset_rtl.result: gate-force
	@mkdir -p $(@D)
	@start=$$(date +%s); status=0; \
	$(call gate_run,$(ROOT)/rtl/skr_sift.f $(ROOT)/rtl/macros/macros.f,$(ROOT)/dv/gate/tb_skr_xreset.sv \
	  $(call sim_timescale,1ns/1ps),tb_skr_xreset,,$(GATE_BUILD)/xreset_rtl.log) \
	  || status=$$?; \
	$(call top_result,rtl xreset,$(GATE_BUILD)/xreset_rtl.log,$@); \
	grep -h '^xreset: ' $(GATE_BUILD)/xreset_rtl.log || true

gate-force:

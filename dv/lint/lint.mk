# LINT
VERILATOR ?= verilator
SLANG ?= slang
LINT_DIR := $(BUILD)/lint
LINT_RTL := $(ROOT)/rtl

# A build name carries DESC_EN and BUDGET_EN, so desc0_budget1 is the detector-only build.
LINT_BUILDS := desc1_budget1 desc0_budget1 desc1_budget0
lint_params = $(patsubst desc%,DESC_EN=%,$(word 1,$(subst _, ,$(1)))) \
              $(patsubst budget%,BUDGET_EN=%,$(word 2,$(subst _, ,$(1))))

# A matcher build name carries NUM_PE and NUM_SLOTS, so pe8_slots2 is the small build.
LINT_MATCH_BUILDS := pe64_slots8 pe8_slots2
lint_match_params = $(patsubst pe%,NUM_PE=%,$(word 1,$(subst _, ,$(1)))) \
                    $(patsubst slots%,NUM_SLOTS=%,$(word 2,$(subst _, ,$(1))))

# Units are linted by their own tops while the top is not yet complete. One
# module per file lets a file name give the module, and a unit top is a module
# that no other file of the unit names. Every module of common is its own top.
LINT_UNITS := common fetch filter detect seq refine arith orient desc window select kppath merge match
# Units that import another unit's packages or modules list it here.
LINT_DEPS.arith := refine
LINT_DEPS.orient := refine arith
LINT_DEPS.desc := refine arith
LINT_DEPS.kppath := refine arith window orient desc select seq
LINT_DEPS.select := refine seq
lint_files = $(addprefix $(LINT_RTL)/$(1)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(LINT_RTL)/$(1)/$(1).f 2>/dev/null))
lint_unit_tops = for file in $(filter-out %_pkg.sv,$(call lint_files,$(1))); do \
    module=$$(basename $$file .sv); \
    $(if $(filter common,$(1)),echo $$module; continue;) \
    grep -l -w $$module $(call lint_files,$(1)) | grep -q -v -x "$$file" || echo $$module; \
  done
lint_unit_lists = -F $(LINT_RTL)/common/common.f $(foreach dep,$(LINT_DEPS.$(1)),-F $(LINT_RTL)/$(dep)/$(dep).f) \
  $(if $(filter common,$(1)),,-F $(LINT_RTL)/$(1)/$(1).f)

LINT_VERILATOR_ARGS = --lint-only -Wall $(ROOT)/dv/lint/verilator.vlt
LINT_SLANG_ARGS = -Werror --error-limit 0 $(addprefix -f ,$(wildcard $(ROOT)/dv/lint/slang.args))

# $(call lint_run,NAME,TOP,PARAMS,SOURCES) runs both tools and fails on either.
lint_run = mkdir -p $(LINT_DIR); status=0; \
  $(VERILATOR) $(LINT_VERILATOR_ARGS) --top-module $(2) $(foreach param,$(3),-G$(param)) $(4) \
    > $(LINT_DIR)/$(1).verilator.log 2>&1 || status=1; \
  $(SLANG) --top $(2) $(foreach param,$(3),-G $(param)) $(LINT_SLANG_ARGS) $(4) \
    > $(LINT_DIR)/$(1).slang.log 2>&1 || status=1; \
  grep -h -E '^%|error|warning' $(LINT_DIR)/$(1).verilator.log $(LINT_DIR)/$(1).slang.log | grep -v 'Build succeeded'; \
  if [ $$status -ne 0 ]; then echo "lint $(1): FAILED"; else echo "lint $(1): clean"; fi; \
  exit $$status

.PHONY: lint lint-units $(addprefix lint-,$(LINT_BUILDS)) $(addprefix lint-match-,$(LINT_MATCH_BUILDS)) \
        $(addprefix lint-unit-,$(LINT_UNITS))

lint: $(addprefix lint-,$(LINT_BUILDS)) $(addprefix lint-match-,$(LINT_MATCH_BUILDS))

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@$(call lint_run,$*,skr_sift,$(call lint_params,$*),-F $(LINT_RTL)/skr_sift.f -F $(LINT_RTL)/macros/macros.f)

$(addprefix lint-match-,$(LINT_MATCH_BUILDS)): lint-match-%:
	@$(call lint_run,match_$*,skr_match,$(call lint_match_params,$*),-F $(LINT_RTL)/skr_match.f -F $(LINT_RTL)/macros/macros.f)

lint-units: $(addprefix lint-unit-,$(LINT_UNITS))

$(addprefix lint-unit-,$(LINT_UNITS)): lint-unit-%:
	@if [ ! -s $(LINT_RTL)/$*/$*.f ]; then echo "lint $*: FAILED, no file list $(LINT_RTL)/$*/$*.f"; exit 1; fi
	@status=0; for module in $$($(call lint_unit_tops,$*)); do \
	  ( $(call lint_run,$*.$$module,$$module,,$(LINT_RTL)/pkg/skr_pkg.sv $(call lint_unit_lists,$*) -F $(LINT_RTL)/macros/macros.f) ) \
	    || status=1; \
	done; exit $$status

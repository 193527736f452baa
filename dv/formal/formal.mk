# FORMAL PROOFS
FORMAL_DIR := $(ROOT)/dv/formal
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_SBY ?= sby
FORMAL_TIMEOUT ?= 600

# Each .sby file here lists its tasks. A proof is named by file and task, and cover
# tasks show that what the properties check is reachable.
FORMAL_FILES := fifo wr_arb ring_writer freeze merge_pick
FORMAL_TASKS.fifo := flop3 flop4 ram4 ram5 halves4 halves5 flop4_cover ram4_cover halves4_cover
FORMAL_TASKS.wr_arb := prove cover
FORMAL_TASKS.ring_writer := desc1 desc0 desc1_cover
FORMAL_TASKS.freeze := prove cover
FORMAL_TASKS.merge_pick := prove cover
FORMAL_FILES += stage_write base_writer window kp_queue
FORMAL_TASKS.stage_write := desc1_shape desc1_order desc0_shape desc0_order desc1_cover
FORMAL_TASKS.base_writer := prove cover
FORMAL_TASKS.window := banks banks_cover read read_cover
FORMAL_TASKS.kp_queue := cap cap_cover bound bound_cover
FORMAL_FILES += skid
FORMAL_TASKS.skid := prove cover
$(foreach file,$(FORMAL_FILES),$(foreach task,$(FORMAL_TASKS.$(file)), \
  $(eval FORMAL_SOURCE.$(file)_$(task) := $(FORMAL_DIR)/$(file).sby) \
  $(eval FORMAL_TASK.$(file)_$(task) := $(task))))

# The detector's capture proof has its own folder.
FORMAL_SOURCE.capture_ctrl := $(ROOT)/dv/unit/detect/formal/capture_ctrl.sby

FORMAL_PROOFS := $(foreach file,$(FORMAL_FILES),$(addprefix $(file)_,$(FORMAL_TASKS.$(file)))) \
  capture_ctrl

.PHONY: formal formal-force

formal: $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.result)
	@cat $^
	@passed=$$(cat $^ | grep -c '^PASS'); failed=$$(cat $^ | grep -c -v '^PASS'); \
	  echo "formal: $$passed passed, $$failed failed"; test $$failed -eq 0 && test $$passed -gt 0

# A proof that fails, runs out of time or cannot start leaves a FAIL line.
$(FORMAL_BUILD)/%.result: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	cd $(dir $(FORMAL_SOURCE.$*)) && timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f \
	  -d $(FORMAL_BUILD)/$* $(notdir $(FORMAL_SOURCE.$*)) $(FORMAL_TASK.$*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	$(FORMAL_DIR)/proof_result.sh $(FORMAL_BUILD)/$* $* $$(( $$(date +%s) - start )) > $@

formal-force:

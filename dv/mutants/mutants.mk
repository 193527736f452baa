# MUTANTS
MUTANT_TABLE := $(ROOT)/dv/mutants/mutants.tsv
MUTANT_WAIVERS := $(ROOT)/dv/mutants/waivers.tsv
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 900

# Rows of a unit join the run once that unit's own tests pass. MUTANT_IDS
# picks single rows. A waiver is a line of waivers.tsv with the row's id, a tab
# and the reason, and at most two are allowed.
MUTANT_UNITS ?=
MUTANT_IDS ?=

.PHONY: mutants mutants-draw

# Made in one make with test, the mutants wait for the simulator's unit and
# top-level tests, whose passes serve as their baseline instead of running
# again. They need no Verilator run, so they overlap the Verilator tests.
MUTANT_AFTER_TEST := $(filter test,$(MAKECMDGOALS))
MUTANT_PASSED = $(if $(MUTANT_AFTER_TEST),$(UNIT_TEST_TARGETS:%=%-sim) test-top)

mutants: $(MUTANT_PASSED)
	python3 -B $(ROOT)/dv/mutants/run.py --root $(ROOT) --table $(MUTANT_TABLE) \
	  --waivers $(MUTANT_WAIVERS) --build $(MUTANT_DIR) --timeout $(MUTANT_TIMEOUT) \
	  --units "$(MUTANT_UNITS)" --ids "$(MUTANT_IDS)" --passed "$(MUTANT_PASSED)" \
	  $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Draws only the rows that the table lacks, so an existing row never changes.
# DRAW_CONTROL and DRAW_DATA count the rows of each class over the whole table.
# DRAW_FILES narrows the draw to single sources, and DRAW_TESTS takes
# unit=target or file=target pairs.
mutants-draw:
	python3 -B $(ROOT)/dv/mutants/draw.py --root $(ROOT) --table $(MUTANT_TABLE) \
	  --units "$(DRAW_UNITS)" --files "$(DRAW_FILES)" --tests "$(DRAW_TESTS)" \
	  $(if $(DRAW_SEED),--seed $(DRAW_SEED)) $(if $(DRAW_CONTROL),--control $(DRAW_CONTROL)) \
	  $(if $(DRAW_DATA),--data $(DRAW_DATA))

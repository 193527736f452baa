# SIMULATOR
POPPY ?= poppy

# $(call sim_run,FILELISTS,EXTRA_SOURCES,TOP,SEED,PLUSARGS,LOG)
# Compiles and runs in one step. File lists take paths relative to themselves.
sim_run = $(POPPY) sim $(foreach list,$(1),-F $(list)) $(2) --top $(3) --seed $(4) $(5) > $(6) 2>&1

# Options that go with the sources of sim_run.
# $(call sim_timescale,UNIT/PRECISION) for sources that set none.
sim_timescale = --timescale $(1)
# $(call sim_random_start,SEED,MODULE) starts every flop below MODULE at a
# random value, so a missing reset shows up as a mismatch.
sim_random_start = --two-state=random:$(1) --two-state-module $(2)
# $(call sim_param,NAME,VALUE) sets a parameter of the top.
sim_param = -G$(1)=$(2)

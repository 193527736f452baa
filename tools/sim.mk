# SIMULATOR
POPPY ?= poppy

# $(call sim_run,FILELISTS,EXTRA_SOURCES,TOP,SEED,PLUSARGS,LOG)
# Compiles and runs in one step. File lists take paths relative to themselves.
sim_run = $(POPPY) sim $(foreach list,$(1),-F $(list)) $(2) --top $(3) --seed $(4) $(5) > $(6) 2>&1

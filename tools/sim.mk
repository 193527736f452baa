# SIMULATOR
POPPY ?= poppy

# Compiled designs are kept here and reused by every run of the same sources,
# parameters and options. The simulator checks the sources again before it
# reuses one, so an edited file is compiled anew.
SIM_CACHE ?= $(abspath $(or $(BUILD),build)/sim-cache)

# $(call sim_run,FILELISTS,EXTRA_SOURCES,TOP,SEED,PLUSARGS,LOG)
# Compiles and runs in one step. File lists take paths relative to themselves.
sim_run = $(POPPY) sim --cache $(SIM_CACHE) $(foreach list,$(1),-F $(list)) $(2) --top $(3) --seed $(4) $(5) > $(6) 2>&1

# Options that go with the sources of sim_run.
# $(call sim_timescale,UNIT/PRECISION) for sources that set none.
sim_timescale = --timescale $(1)
# $(call sim_random_start,SEED,MODULE) starts every flop below MODULE at a
# random value, so a missing reset shows up as a mismatch.
sim_random_start = --two-state=random:$(1) --two-state-module $(2)
# $(call sim_param,NAME,VALUE) sets a parameter of the top.
sim_param = -G$(1)=$(2)
# $(call sim_define,NAME) defines a macro for every file of the run.
sim_define = -D$(1)
# $(call sim_dpi_lib,PATH) loads PATH.so for the DPI imports. C sources given
# to sim_run instead are compiled on every run. A design with DPI imports is
# never kept in the cache.
sim_dpi_lib = -sv_lib $(1)

# GATE LEVEL
# The platform's behavioural cell models, RVT only, with the empty models of
# the tap, fill and decap cells. Their specify blocks are left out, so a
# netlist runs with zero delays and its flops start unknown.
SIM_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SIM_CELL_MODELS = $(sort $(wildcard $(SIM_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(SIM_CELL_DIR)/empty.v
# $(call sim_netlist) goes with the sources of a netlist run.
sim_netlist = -nospecify $(SIM_CELL_MODELS)
# $(call sim_threads,N) lets one run simulate on N threads.
sim_threads = --threads $(1)
# $(call sim_extra_top,MODULE) adds a second root, such as a module that reports at the end.
sim_extra_top = --top $(1)

SKR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
# SKR_UNIT picks the block: top (skr_sift) or one unit folder under rtl/.
# SKR_TOP can name another module of the whole design as the block.
SKR_UNIT ?= top
SKR_TOP_top := skr_sift
SKR_TOP_fetch := skr_fetch
SKR_TOP_filter := skr_filter_bank
SKR_TOP_detect := skr_detect
SKR_TOP_refine := skr_refine
SKR_TOP_select := skr_select
SKR_TOP_window := skr_window
SKR_TOP_orient := skr_orient
SKR_TOP_desc := skr_desc
SKR_TOP_merge := skr_merge
SKR_TOP_seq := skr_seq

export PLATFORM = asap7
export DESIGN_NAME = $(or $(SKR_TOP),$(SKR_TOP_$(SKR_UNIT)))
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Units use arithmetic of other folders, so every unit reads the whole list
# of its block, the engine (skr_sift) or the matcher (skr_match), and the
# block's constraints.
SKR_BLOCK := $(if $(filter skr_match%,$(DESIGN_NAME)),skr_match,skr_sift)
skr_list = $(addprefix $(dir $(1)),$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(1)))
export VERILOG_FILES = $(call skr_list,$(SKR_ROOT)/rtl/$(SKR_BLOCK).f)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(SKR_ROOT)/syn/$(SKR_BLOCK).sdc

# MACROS
# Every macro with a simulation model is offered to the flow; unused ones are ignored.
SKR_MACROS := $(basename $(notdir $(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' $(SKR_ROOT)/rtl/macros/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(SKR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SKR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Options of the macro placer beyond the halo come from the tool's make include.
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
  -target_util $(PLACE_DENSITY) $(SKR_MACRO_PLACER_ARGS)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The DoG line buffer and candidate queue macros take most of the detector's
# die, and at 45% the wires to them could not cross the macros in global routing.
SKR_UTILIZATION_skr_detect := 30

# The register file (5,202 ports) and the sequencer (1,432 ports) are small
# for their port counts, and at 45% their edges had too few pin places.
SKR_UTILIZATION_skr_regs := 30
SKR_UTILIZATION_skr_seq := 15

export CORE_UTILIZATION ?= $(or $(SKR_UTILIZATION_$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# TIMING REPAIR
# The write arbiter's register slices hold a few hundred one-gate paths
# between flops. At 10 ps one of them missed hold at BC by 5 ps after
# routing, so its repair aims higher.
SKR_HOLD_MARGIN_skr_axi_wr_arb := 25

# The merge's min tree missed hold at BC by 0.02 ps at 10 ps. At 15 ps it
# missed by 11.9 ps after routing, from i_rec_row[7] into wd_in[31] of the
# key macros, where one buffer drives three macros through 35 fF of load.
SKR_HOLD_MARGIN_skr_merge := 30

# At 10 ps the window memory missed hold at BC by 1.0 ps after routing, from
# i_frame_w[1] into u_read.r2_x_r[25]. The extracted wires and the insertion
# measured on them took about 11 ps off what the repair had left.
SKR_HOLD_MARGIN_skr_window := 20

# At 10 ps the filter bank missed hold at BC by 11.4 ps after routing, from
# i_pix[20] into u_vert.in_pix_r[20], where global routing had left 10 ps.
# Its pixel and kernel inputs lost up to 21 ps to the extracted wires.
SKR_HOLD_MARGIN_skr_filter_bank := 30

# The register file's counter increment inputs missed hold at BC by 1.6 ps
# once the insertion was measured on the extracted wires, 12.7 ps earlier
# than at clock tree synthesis, where the repair had aimed at 10 ps.
SKR_HOLD_MARGIN_skr_regs := 25

# At 10 ps the matcher's PE array missed hold at BC by 0.8 ps after routing,
# from i_bcast[8] into bcast_r[8], where global routing had left at least
# 10 ps. The inputs of its root register and the store words into the query
# macros lose the most to the extracted wires and the insertion measured on them.
SKR_HOLD_MARGIN_skr_match_array := 20

# The write arbiter pads about half as many buffers as it has cells for
# hold, mostly in register slices whose flops feed themselves through a
# mux. The repairs at clock tree synthesis and at global routing both
# stopped at their cap of 20% of the cells, and one slice flop then missed
# hold at BC by 0.2 ps after routing. The repair after clock tree synthesis
# may therefore add up to 60%.
SKR_HOLD_BUFFER_PERCENT_skr_axi_wr_arb := 60

# The window memory's reset reaches thousands of flops clocked 339 ps or
# more into its tree at BC, so the hold repair pads the reset net, and the
# padded paths lose up to 70 ps between global and detailed routing. With no
# setup repair margin they missed setup at WC by 38.4 ps after routing, and
# with 60 ps by 10.8 ps. At 150 ps the routed window meets setup at WC with
# 164.9 ps to spare (175.7 ps on reset paths).
SKR_SETUP_MARGIN_skr_window := 150

export SETUP_SLACK_MARGIN ?= $(or $(SKR_SETUP_MARGIN_$(DESIGN_NAME)),0)
export HOLD_SLACK_MARGIN ?= $(or $(SKR_HOLD_MARGIN_$(DESIGN_NAME)),10)
export SKR_HOLD_BUFFER_PERCENT ?= $(SKR_HOLD_BUFFER_PERCENT_$(DESIGN_NAME))
export TNS_END_PERCENT ?= 100

# HOOKS
# Unit ports are timed against this unit's own clock insertion once the tree
# is built. The flow repairs timing before its POST_CTS hook, so that repair is
# skipped and syn/port_latency.tcl runs it after setting the port delays.
export PRE_CTS_TCL = $(SKR_ROOT)/syn/time_reset.tcl
export POST_CTS_TCL = $(SKR_ROOT)/syn/port_latency.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_FINAL_REPORT_TCL = $(SKR_ROOT)/syn/final_figures.tcl

# OpenROAD flow settings for kite_lockstep on sky130hd; run through
# `make synth-kite_lockstep`, which sets KG_ROOT to the repository.
export DESIGN_NAME = kite_lockstep
export DESIGN_NICKNAME = kite_lockstep
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(KG_ROOT)/,$(shell cat $(KG_ROOT)/rtl/kite_lockstep/kite_lockstep.f))
export VERILOG_INCLUDE_DIRS = $(KG_ROOT)/rtl/kite_lockstep $(KG_ROOT)/rtl/common
export SDC_FILE = $(KG_ROOT)/flow/kite_lockstep/constraint.sdc

# DELAY 2, the default, is what an integrator gets and what is timed by
# default; KL_SYNTH_DELAY=0 times the build in which pri_in reaches shd_in as
# a wire and the primary's outputs enter the compare straight from the ports.
KL_SYNTH_DELAY ?= 2
export VERILOG_TOP_PARAMS = DELAY $(KL_SYNTH_DELAY)

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the platform's adders become slow ripple chains.
export SYNTH_ARGS = -noabc

# The two compare units stay apart: each is synthesized as a hierarchy of its own,
# so no gate or flop of one is shared with, or removed for, the other. Every other
# module is flattened (no module reaches the size threshold). The names are the
# front end's names of the two instances' modules; a name that is not found stops
# synthesis.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES = kl_unit_a$$kite_lockstep.u_unit_a kl_unit_b$$kite_lockstep.u_unit_b
# After floorplan, each unit's cells and flops are printed; a unit missing or empty
# stops the flow.
export POST_FLOORPLAN_TCL = $(KG_ROOT)/flow/kite_lockstep/unit_cells.tcl

# Slow and fast sign-off corners.
export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

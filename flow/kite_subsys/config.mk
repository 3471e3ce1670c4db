# OpenROAD flow settings for kite_subsys on sky130hd; run through `make synth-kite_subsys`,
# which sets KG_ROOT to the repository and WORK_HOME to its build folder.
export DESIGN_NAME = kite_subsys
export DESIGN_NICKNAME = kite_subsys
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(KG_ROOT)/,$(shell cat $(KG_ROOT)/rtl/kite_subsys/kite_subsys.f))
export VERILOG_INCLUDE_DIRS = $(KG_ROOT)/rtl $(KG_ROOT)/rtl/kite_scrub $(KG_ROOT)/rtl/kite_jtag \
	$(KG_ROOT)/rtl/kite_lockstep $(KG_ROOT)/rtl/kite_irqmon $(KG_ROOT)/rtl/kite_subsys
export SDC_FILE = $(KG_ROOT)/flow/kite_subsys/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the platform's adders become slow ripple chains.
export SYNTH_ARGS = -noabc

# kite_lockstep's two compare units stay apart, as in the lockstep's own flow: each is
# synthesized as a hierarchy of its own, so no gate or flop of one is shared with, or
# removed for, the other. Every other module is flattened (none reaches the size
# threshold). A name that is not found stops synthesis.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES = kl_unit_a$$kite_subsys.u_lockstep.u_unit_a \
	kl_unit_b$$kite_subsys.u_lockstep.u_unit_b

# Slow and fast sign-off corners.
export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

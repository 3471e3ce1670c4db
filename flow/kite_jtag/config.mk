# OpenROAD flow settings for kite_jtag on sky130hd; run through `make synth-kite_jtag`,
# which sets KG_ROOT to the repository and WORK_HOME to its build folder.
export DESIGN_NAME = kite_jtag
export DESIGN_NICKNAME = kite_jtag
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(KG_ROOT)/,$(shell cat $(KG_ROOT)/rtl/kite_jtag/kite_jtag.f))
export VERILOG_INCLUDE_DIRS = $(KG_ROOT)/rtl/kite_jtag
export SDC_FILE = $(KG_ROOT)/flow/kite_jtag/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the platform's adders become slow ripple chains.
export SYNTH_ARGS = -noabc

# Slow and fast sign-off corners.
export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

# About 330 flops: a fixed die keeps the power grid clear of the small-core
# limit of the platform.
export DIE_AREA = 0 0 260 260
export CORE_AREA = 10 10 250 250
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

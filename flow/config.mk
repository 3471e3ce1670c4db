# OpenROAD flow settings for kite_guard on sky130hd; run through `make pnr`,
# which sets KG_ROOT to the repository and WORK_HOME to $(BUILD)/pnr.
export DESIGN_NAME = kite_guard
export DESIGN_NICKNAME = kite_guard
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(KG_ROOT)/,$(shell cat $(KG_ROOT)/rtl/kite_guard.f))
export VERILOG_INCLUDE_DIRS = $(KG_ROOT)/rtl
export SDC_FILE = $(KG_ROOT)/flow/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the platform's adders become slow ripple chains.
export SYNTH_ARGS = -noabc

# Slow and fast sign-off corners.
export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

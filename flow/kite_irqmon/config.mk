# OpenROAD flow settings for kite_irqmon on sky130hd; run through `make synth-kite_irqmon`,
# which sets KG_ROOT to the repository and WORK_HOME to the block's build folder.
export DESIGN_NAME = kite_irqmon
export DESIGN_NICKNAME = kite_irqmon
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(KG_ROOT)/,$(shell cat $(KG_ROOT)/rtl/kite_irqmon/kite_irqmon.f))
export VERILOG_INCLUDE_DIRS = $(KG_ROOT)/rtl/kite_irqmon $(KG_ROOT)/rtl/common
export SDC_FILE = $(KG_ROOT)/flow/kite_irqmon/constraint.sdc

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

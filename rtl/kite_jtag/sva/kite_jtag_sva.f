rtl/kite_jtag/sva/kj_tap_ctrl_sva.sv
rtl/kite_jtag/sva/kj_ir_sva.sv
rtl/kite_jtag/sva/kj_dr_sva.sv
rtl/kite_jtag/sva/kj_sysctl_sva.sv
rtl/kite_jtag/sva/kj_clk_master_sva.sv
rtl/kite_jtag/sva/kite_jtag_sva.sv
rtl/kite_jtag/sva/kj_formal_twins_sva.sv

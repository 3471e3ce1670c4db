rtl/kite_jtag/kj_reset_sync.v
rtl/kite_jtag/kj_sync2.v
rtl/kite_jtag/kj_sync2_noreset.v
rtl/kite_jtag/kj_tck_sync2.v
rtl/kite_jtag/kj_tap_ctrl.v
rtl/kite_jtag/kj_ir.v
rtl/kite_jtag/kj_dr.v
rtl/kite_jtag/kj_tck_req.v
rtl/kite_jtag/kj_sysctl.v
rtl/kite_jtag/kj_clk_master.v
rtl/kite_jtag/kite_jtag.v

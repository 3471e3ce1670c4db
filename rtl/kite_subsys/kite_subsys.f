rtl/kg_sync2.v
rtl/kg_req_classify.v
rtl/kg_req_check.v
rtl/kg_watchdog.v
rtl/kg_arbiter.v
rtl/kg_dbg_port.v
rtl/kg_trace_store.v
rtl/kg_trace.v
rtl/kg_watch.v
rtl/kg_counters.v
rtl/kg_regs.v
rtl/kite_guard.v
rtl/kite_scrub/ks_secded_enc.v
rtl/kite_scrub/ks_secded_dec.v
rtl/kite_scrub/ks_datapath.v
rtl/kite_scrub/ks_engine.v
rtl/kite_scrub/ks_regs.v
rtl/kite_scrub/kite_scrub.v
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
rtl/kite_lockstep/kl_delay_line.v
rtl/kite_lockstep/kl_compare.v
rtl/kite_lockstep/kl_compare_inv.v
rtl/kite_lockstep/kl_unit_a.v
rtl/kite_lockstep/kl_unit_b.v
rtl/kite_lockstep/kl_regs.v
rtl/kite_lockstep/kite_lockstep.v
rtl/kite_irqmon/ki_line.v
rtl/kite_irqmon/ki_stats.v
rtl/kite_irqmon/ki_regs.v
rtl/kite_irqmon/kite_irqmon.v
rtl/kite_subsys/kss_decode.v
rtl/kite_subsys/kss_apb_bridge.v
rtl/kite_subsys/kss_regs.v
rtl/kite_subsys/kss_reset.v
rtl/kite_subsys/kss_mon_pipe.v
rtl/kite_subsys/kite_subsys.v

rtl/sva/kg_core_hold_model.sv
rtl/sva/kg_req_classify_sva.sv
rtl/sva/kg_req_check_sva.sv
rtl/sva/kg_watchdog_sva.sv
rtl/sva/kg_arbiter_sva.sv
rtl/sva/kg_dbg_port_sva.sv
rtl/sva/kg_trace_sva.sv
rtl/sva/kg_watch_sva.sv
rtl/sva/kg_counters_sva.sv
rtl/sva/kg_regs_sva.sv
rtl/sva/kite_guard_sva.sv
rtl/sva/kg_cover.sv
rtl/sva/kg_formal_twins_sva.sv
rtl/sva/kg_programmed_sva.sv
rtl/kite_scrub/sva/ks_mem_port_sva.sv
rtl/kite_scrub/sva/ks_apb_sva.sv
rtl/kite_scrub/sva/ks_engine_sva.sv
rtl/kite_jtag/sva/kj_tap_ctrl_sva.sv
rtl/kite_jtag/sva/kj_ir_sva.sv
rtl/kite_jtag/sva/kj_dr_sva.sv
rtl/kite_jtag/sva/kj_sysctl_sva.sv
rtl/kite_jtag/sva/kj_clk_master_sva.sv
rtl/kite_jtag/sva/kite_jtag_sva.sv
rtl/kite_jtag/sva/kj_formal_twins_sva.sv
rtl/kite_lockstep/sva/kl_delay_line_sva.sv
rtl/kite_lockstep/sva/kl_regs_sva.sv
rtl/kite_lockstep/sva/kite_lockstep_sva.sv
rtl/kite_irqmon/sva/ki_line_sva.sv
rtl/kite_irqmon/sva/ki_stats_sva.sv
rtl/kite_irqmon/sva/ki_regs_sva.sv
rtl/kite_irqmon/sva/kite_irqmon_sva.sv
rtl/kite_subsys/sva/kss_decode_sva.sv
rtl/kite_subsys/sva/kss_apb_bridge_sva.sv
rtl/kite_subsys/sva/kss_reset_sva.sv
rtl/kite_subsys/sva/kite_subsys_sva.sv

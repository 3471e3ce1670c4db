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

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

# Unit proofs of the key properties local to one unit, at default parameters
# (PROTECT_TOP = 64 where it applies); watchdog_min and trace_min repeat the
# watchdog at the smallest legal TIMEOUT and the trace at the smallest legal
# TRACE_DEPTH (there also the frozen trace's read-out held). Every input of the unit is free after the first reset. watchdog_limit and
# watchdog_limit_small (TIMEOUT = 5) prove the run-time timeout limit (writes free, the port request low in
# the abort cycle as the arbiter drives it).
[tasks]
watchdog
watchdog_min
watchdog_limit
watchdog_limit_small
arbiter
dbg_port
trace
trace_min
regs

[options]
mode prove
timeout 420

[engines]
abc pdr

[script]
watchdog: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watchdog_props.sv --top kg_watchdog_props
watchdog_min: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watchdog_props.sv --top kg_watchdog_props -G TIMEOUT=2
watchdog_limit: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watchdog_limit_props.sv --top kg_watchdog_limit_props
watchdog_limit_small: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watchdog_limit_props.sv --top kg_watchdog_limit_props -G TIMEOUT=5
arbiter: read_slang -I rtl -f rtl/kite_guard.f formal/kg_arbiter_props.sv --top kg_arbiter_props
dbg_port: read_slang -I rtl -f rtl/kite_guard.f formal/kg_dbg_port_props.sv --top kg_dbg_port_props
trace: read_slang -I rtl -f rtl/kite_guard.f formal/kg_trace_props.sv --top kg_trace_props
trace_min: read_slang -I rtl -f rtl/kite_guard.f formal/kg_trace_props.sv --top kg_trace_props -G TRACE_DEPTH=2 -G READOUT_HELD=1
regs: read_slang -I rtl -f rtl/kite_guard.f formal/kg_regs_props.sv --top kg_regs_props
prep -auto-top

[files]
rtl rtl
formal formal

# Top-level proofs of the properties that span units. Default parameters with
# PROTECT_TOP = 64 so that the protected-write rule is live; safe_default repeats
# the safety group at the shipping PROTECT_TOP = 0, and the *_small tasks at the
# smallest widths, TIMEOUT = 2, TRACE_DEPTH = 2 and the whole RAM protected. hold
# and hold_small prove the data part of the core's hold rule.
# latency and cost add the bring-up environment (zero-wait memory, host
# handshake), and cover_bringup shows their conditions reachable under it at the
# same parameters. Each prove task keeps the assertions of its own group (label
# prefix); the cover tasks show the proved conditions are reachable. Release 1.1: window
# and window_small prove the write-protect window rule; the abort group states the run-time
# limit (from the register access; abort_port_small, at TIMEOUT = 4, from the bring-up port's
# own writes); watch_mid (the widths, TIMEOUT and PROTECT_TOP of the top-level small build)
# and watch_small prove on two copies of the guard that the watch registers never change the
# memory port (two copies at the default parameters took about 5 minutes once and ran past
# the 420 s timeout once, on a loaded machine);
# cover_1_1 (TIMEOUT = 4, so that a limit below it exists) reaches the release 1.1
# conditions and watch_cover two copies that hit differently.
[tasks]
safe: full prove safe_group
safe_default: shipping prove safe_group
pause: full prove pause_group
abort: full prove abort_group
stable: full prove stable_group
hold: full prove hold_group
idle: full prove idle_group
latency: full_bringup prove latency_group
cost: full_bringup prove cost_group
safe_small: small prove safe_group
abort_small: small prove abort_group
stable_small: small prove stable_group
hold_small: small prove hold_group
cover_small: small cover
cover_bringup: full_bringup cover
abort_port_small: small11_port prove abort_group
window: full prove window_group
window_small: small prove window_group
watch_small: pair_small prove
watch_mid: pair_mid prove
cover_1_1: small11 cover
watch_cover: pair_small cover

[options]
prove: mode prove
cover: mode cover
cover_small: depth 24
cover_bringup: depth 8
cover_1_1: depth 16
watch_cover: depth 12
timeout 420

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
full: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props
shipping: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G PROTECT_TOP=0
full_bringup: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G BRINGUP_ENV=1
small: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G ADDR_W=12 -G RAM_BYTES_LOG2=4 -G TIMEOUT=2 -G TRACE_DEPTH=2 -G PROTECT_TOP=4
small11: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G ADDR_W=12 -G RAM_BYTES_LOG2=4 -G TIMEOUT=4 -G TRACE_DEPTH=2 -G PROTECT_TOP=4
small11_port: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G ADDR_W=12 -G RAM_BYTES_LOG2=4 -G TIMEOUT=4 -G TRACE_DEPTH=2 -G PROTECT_TOP=4 -G LIMIT_FROM_PORT=1
pair_mid: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watch_pair_props.sv --top kg_watch_pair_props -G ADDR_W=16 -G RAM_BYTES_LOG2=10 -G TIMEOUT=17 -G TRACE_DEPTH=4 -G PROTECT_TOP=32
pair_small: read_slang -I rtl -f rtl/kite_guard.f formal/kg_watch_pair_props.sv --top kg_watch_pair_props -G ADDR_W=12 -G RAM_BYTES_LOG2=4 -G TIMEOUT=2 -G TRACE_DEPTH=2 -G PROTECT_TOP=4
prep -auto-top
safe_group: chformal -assert -remove c:* c:safe_* %d
pause_group: chformal -assert -remove c:* c:pause_* %d
abort_group: chformal -assert -remove c:* c:abort_* %d
stable_group: chformal -assert -remove c:* c:stable_* %d
hold_group: chformal -assert -remove c:* c:hold_* %d
idle_group: chformal -assert -remove c:* c:idle_* %d
latency_group: chformal -assert -remove c:* c:latency_* %d
cost_group: chformal -assert -remove c:* c:cost_* %d
window_group: chformal -assert -remove c:* c:window_* %d
prove: chformal -cover -remove
cover: chformal -assert -remove
cover_small: chformal -cover -remove c:cover11_*
cover_bringup: chformal -cover -remove c:* c:cover_bu_* %d
cover_1_1: chformal -cover -remove c:* c:cover11_* %d

[files]
rtl rtl
formal formal

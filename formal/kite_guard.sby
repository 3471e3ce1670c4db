# Top-level proofs of the properties that span units. Default parameters with
# PROTECT_TOP = 64 so that the protected-write rule is live; the *_small tasks
# repeat them at the smallest widths, TIMEOUT = 2, TRACE_DEPTH = 2 and the
# whole RAM protected. Each prove task keeps the assertions of its own group
# (label prefix); cover_small shows the proved conditions are reachable.
[tasks]
safe: full prove safe_group
pause: full prove pause_group
abort: full prove abort_group
stable: full prove stable_group
safe_small: small prove safe_group
abort_small: small prove abort_group
stable_small: small prove stable_group
cover_small: small

[options]
prove: mode prove
cover_small: mode cover
cover_small: depth 24
timeout 420

[engines]
prove: abc pdr
cover_small: smtbmc yices

[script]
full: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props
small: read_slang -I rtl -f rtl/kite_guard.f formal/kite_guard_props.sv --top kite_guard_props -G ADDR_W=12 -G RAM_BYTES_LOG2=4 -G TIMEOUT=2 -G TRACE_DEPTH=2 -G PROTECT_TOP=4
prep -top kite_guard_props
safe_group: chformal -assert -remove c:* c:safe_* %d
pause_group: chformal -assert -remove c:* c:pause_* %d
abort_group: chformal -assert -remove c:* c:abort_* %d
stable_group: chformal -assert -remove c:* c:stable_* %d
prove: chformal -cover -remove
cover_small: chformal -assert -remove

[files]
rtl rtl
formal formal

# Known issues

Each line: what is missing, unmet or weak, and why.

- The gate-level harness test builds the netlist with Verilator's inlining off (`-fno-inline`): with inlining, Verilator 5.052 simulates the kit's flop primitives as blocking updates in one clocked block and neighbouring flops race; the workaround rests on tests, not on a documented Verilator guarantee.
- `make pnr` extracts one parasitics file and uses it at both corners; KLayout DRC and LVS are not run (the router's DRC count is the layout check).
- The arbiter's rule that lets the core go first after a bring-up cycle cannot act at the top level (one bring-up access outstanding never presents two cycles in a row); only the arbiter unit test exercises it.
- The trace's block of its array write in a re-arm cycle is not observable (the re-arm empties the trace), so no test can detect its removal.
- The watchdog's hold at TIMEOUT (instead of wrapping) is unreachable at the top level, where the abort drops the request; only the watchdog unit test and its unit proof cover it.
- `kg_sync2` has no bound checker; its unit test covers its two-cycle latency and reset.
- The four companion blocks (kite-scrub, kite-jtag, kite-lockstep, kite-irqmon) are at version 0.1: they run in `make lint`, `make test` and `make elab` only. Their sign-off targets (formal proofs, coverage, mutants, `make pnr`) are not written; each block was synthesized and timed through floorplan only (`make synth-<block>`), not placed and routed.
- The formal bring-up proof shows at most one response per accepted request and grant only with nothing outstanding, not that every accepted request is eventually answered (no liveness proof); simulation checks the answer.
- Coverage measures Verilator expression points without a target (the requirements set none); Verilator 5.052 gives no point to the arms of a `?:` (the arbiter's choice term), to single-term expressions or to vector bitwise terms, and counts an `if` condition after its body, so the maximum-wait update in `kg_regs` shows a hit branch as a missed expression; no toggle coverage is measured.
- The mutant table has one waiver, M15: a changed reset value of the bring-up slot's response code in `kg_dbg_port`; no output can show it (the slot is empty after reset and every accept reloads the code). eqy cannot prove it, as it compares each register's next state with its reset branch, and no sequential equivalence proof from reset is run.
- The release draw's candidate grep was run once on the working tree before the control and data definitions were written, and its first five lines were seen then; the release draw gave the same five lines, classed data by the written rule. The selection otherwise followed the committed rule.
- Each mutant runs against the default top-level build only (the `PROTECT_TOP` and small builds run only for mutants of `kite_guard.v`, through `test-top`); most die in the first top-level test (19 of 30 in `gcd_lat0` or `gcd_dbg_lat0`), so 29 killed at the top level says more about reach than about the depth of the suite.
- Cover points count their event expression only; a weakened expression still counts as hit (shown by weakening one in a copy), so the cover table shows reach, not that each expression means what its name says.
- `make test` and `make coverage` build the same models twice. On 8 idle cores the six CI targets took 18 minutes (lint 6 s, test 312 s, elab 1 s, formal 194 s, coverage 198 s, mutants 373 s); `make test` now includes the four companion blocks, and `make mutants` builds the top-level harness once per mutant (about 38 CPU-minutes), so on a 2-core CI machine the six are estimated beyond the half hour.
- The bound trace checker checks the frozen trace's newest entry only in cycles where the register block's read index points at it; a fault there is caught through a read-out, not in the freeze cycle.
- A trace re-arm and a reported refused bring-up fault in the same cycle cannot occur at the top level (one bring-up access outstanding); only the trace unit test exercises that rule.
- The formal bring-up latency and core-cost proofs assume a zero-wait memory and a host that holds its request until `s_dbg_grant` and issues the next no earlier than the previous response; a request first presented in reset or outstanding across a reset is outside them, the latency with memory wait states is not proved (simulation measures it), and the bring-up grant's wait for the data phase is proved only by the bring-up port's unit proof.
- At the shipping `PROTECT_TOP` 0 the formal protected-write proof is constant true; the rule is proved at `PROTECT_TOP` 64 and in the small configuration.
- kite-scrub forwards a paused master's changed request to the RAM as it is, as its specification says (the guard above reports it as a hold break, enables zero): the scrubber does not hold a master's own request against the master, and its checker counts such a change as a cover point only.
- kite-scrub's bound newer-data checker covers master writes only; that an init write is never overwritten by a stale write-back is checked by the harness's shadow RAM alone.
- kite-scrub at `RAM_BYTES_LOG2` 4 and 18 is elaborated by `make test` but not simulated (the block harness assumes at least 16 words).
- kite-irqmon is not simulated together with the guard's RTL: its system runs put the guard's port timing on the instruction-set model through a C++ memory model; `IRQ_W` 1 is elaborated but not simulated.
- kite-lockstep has no unit tests of its delay line and register block; both are tested at block level only.
- kite-jtag's resets in mid-access are tested at block level, not with the guard; a metastable synchronizer flop (the one-cycle-later cases of its specification's latency table) cannot be produced in simulation; `busy` is decoded from the master's state register, so a system that uses it asynchronously must register it first.

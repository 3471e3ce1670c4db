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
- The mutant selection rule (the first drawn line of each RTL file, then drawn order until each class has 15) was fixed after seeing the draw, and the draw was taken on an earlier commit, so lines added since cannot be drawn; "control" there counts the register block's status flags and counters, a broad reading (about 10 of the 30 are handshake, owner, lock, abort or state-transition lines); no mutant falls on the hold/continuation logic, the owner choice or the abort compare; several faults die within a few cycles; only one mutant runs against the top-level harness. 30 of 30 killed says little about the suite as a whole.
- Cover points count their event expression only; a weakened expression still counts as hit (shown by weakening one in a copy), so the cover table shows reach, not that each expression means what its name says.
- `make test` and `make coverage` build the same models twice; on a 2-core CI machine the six targets are estimated at about 21 minutes, within the half hour with little margin.
- The bound trace checker checks the frozen trace's newest entry only in cycles where the register block's read index points at it; a fault there is caught through a read-out, not in the freeze cycle.
- A trace re-arm and a reported refused bring-up fault in the same cycle cannot occur at the top level (one bring-up access outstanding); only the trace unit test exercises that rule.
- The formal bring-up latency and core-cost proofs assume a zero-wait memory and a host that holds its request until `s_dbg_grant` and issues the next no earlier than the previous response; a request first presented in reset or outstanding across a reset is outside them, the latency with memory wait states is not proved (simulation measures it), and the bring-up grant's wait for the data phase is proved only by the bring-up port's unit proof.
- At the shipping `PROTECT_TOP` 0 the formal protected-write proof is constant true; the rule is proved at `PROTECT_TOP` 64 and in the small configuration.

# Known issues

Each line: what is missing, unmet or weak, and why.

## Continuous integration and release targets

- CI runs `make lint`, `make test`, `make elab`, `make formal`, `make coverage` and `make formal-<block>` of the companion blocks, measured at 33 minutes under `taskset -c 0,1` on commit 8beba11 (README). Release targets outside CI, with the commit each last ran on in the README: each companion block's `coverage-<block>` and `mutants-<block>` and every layout (`make pnr`, `pnr-<block>`) do not fit the 60 minutes on two cores; the guard's `make mutants` is estimated to bring CI to about 53 minutes there but was not measured on two cores, and is kept outside until it is.
- Coverage of the companion blocks' tests is compiled in only for `coverage-<block>` (`COV_BLOCKS`): in `make test` their binaries are built without it, since it slows their long simulations about four times. One coverage-instrumented `test-kite_jtag` run writes about 23,000 coverage files (2.2 GB): its harness builds one model per sweep point.
- Hold is met with thin margins at the fast corner once the port paths are timed (every input may change at the edge, every output must stay 0.1 ns after it): +0.010 ns on the guard (`make pnr`), +0.022 ns on kite_irqmon, +0.027 ns on kite_scrub, +0.032 ns on kite_lockstep, each on a port-to-flop path; the flow repairs hold to a margin of 0, from the one parasitics file used at both corners. A layout with a hold margin (`HOLD_SLACK_MARGIN`) has not been run.

## kite-guard

- The gate-level tests build the netlist with Verilator's inlining and gate optimization off (`-fno-inline -fno-gate`): with inlining, Verilator 5.052 simulates the kit's flop primitives as blocking updates in one clocked block and neighbouring flops race, and with `-fno-inline` alone a direct chain of two `dfxtp`, `dfrtp` or `dfstp` cells still skips a stage (seen on a two-cell netlist and in kite_jtag's synchronizers); the workaround rests on tests, not on a documented Verilator guarantee.
- `make pnr` extracts one parasitics file and uses it at both corners; KLayout DRC and LVS are not run (the router's DRC count is the layout check).
- The core path is timed two ways that differ widely: at floorplan (`make synth-kite_guard`, no wire delay and no buffering) `s_core_*` to `m_mem_we` is 4.113 ns, after routing (`make pnr`) it is several nanoseconds longer (7.533 ns on release 1.1, against 8 ns less the 0.25 ns setup uncertainty); the floorplan figure shows logic depth only.
- The flop count grew with release 1.1 from 3,422 to 4,026 (synthesized, `make synth-kite_guard`): watchpoints, counters, windows, the trace's landing entry and the timeout limit; the specification's expectation is now "about 3,300 plus about 630". The largest single array, the trace, stays at 3,072 bits, below the flow's 4,096-bit memory limit, but the total state is no longer well below 4,096 bits.
- `make mutants` has not been run on the release 1.1 RTL: a run started near the session's end did not finish, so the release 1.0 figure (29 killed, 1 waived) is the last measured one; six of its rows were re-based onto the release 1.1 lines that hold their logic and have not been run there.
- The release mutant table (30 faults) was drawn on the release 1.0 RTL; the release 1.1 logic (windows, watchpoints, filter and post-trigger, timeout limit, counters) has no mutant of its own. Its tests were checked by planted faults on copies only (unit and formal: eleven; model harness: 22), which is not a drawn mutant set.
- The bound check `a_top_abort_at_timeout` now checks the abort at count >= limit only, since the limit may change while a request waits; the exact abort at a held limit is `a_prog_abort_exact` and the formal `abort_exact` proof.
- The formal watch non-interference proof (two copies of the guard whose watch-register writes differ) runs at the small build's parameters (`watch_mid`, `watch_small`); at the default parameters it passed once in about five minutes and once ran past its time, so it is not in the list. Its concurrent twin `a_twin_watch_port_unchanged` is weaker (one copy: the port as the arbiter's function of the checked request).
- The default-parameter formal abort proofs take the run-time limit from the register access (`reg_valid`, `reg_wdata`); only `abort_port_small` (TIMEOUT 4) tracks it from the bring-up port itself.
- Event-counter saturation is reached only by the `kg_counters` unit test, which loads a counter near its top through VPI; the top-level tests cannot reach 2^32 events. A timeout-limit change while a bring-up access waits cannot occur at the top level (one bring-up access outstanding); only the watchdog unit test and proofs cover it.
- Watch-register and `FAULT_MASK` writes landing exactly in a hit record's cycle or the next are exercised by the model's self-test and the unit tests, not by a top-level test against the RTL.
- The arbiter's rule that lets the core go first after a bring-up cycle cannot act at the top level (one bring-up access outstanding never presents two cycles in a row); only the arbiter unit test exercises it.
- The trace's block of its array write in a re-arm cycle is not observable (the re-arm empties the trace), so no test can detect its removal.
- The watchdog's hold at its limit (instead of wrapping) is unreachable at the top level, where the abort drops the request; only the watchdog unit test and its unit proof cover it.
- `kg_sync2` has no bound checker; its unit test covers its two-cycle latency and reset.
- The formal bring-up proof shows at most one response per accepted request and grant only with nothing outstanding, not that every accepted request is eventually answered (no liveness proof); simulation checks the answer.
- Coverage measures Verilator expression points without a target (the requirements set none); Verilator 5.052 gives no point to the arms of a `?:`, to single-term expressions or to vector bitwise terms, and counts an `if` condition after its body; no toggle coverage is measured. Verilator 5.052 stops with an internal error on a `?:` in an assertion's action block under `--coverage-expr`; the checkers avoid that form.
- The mutant table has one waiver, M15: a changed reset value of the bring-up slot's response code in `kg_dbg_port`; no output can show it (the slot is empty after reset and every accept reloads the code). eqy cannot prove it, as it compares each register's next state with its reset branch, and no sequential equivalence proof from reset is run.
- The release draw's candidate grep was run once on the working tree before the control and data definitions were written, and its first five lines were seen then; the release draw gave the same five lines, classed data by the written rule. The selection otherwise followed the committed rule.
- Each mutant runs against the default top-level build only (the `PROTECT_TOP` and small builds run only for mutants of `kite_guard.v`, through `test-top`); most die in the first top-level test, so the kill count says more about reach than about the depth of the suite.
- Cover points count their event expression only; a weakened expression still counts as hit, so the cover table shows reach, not that each expression means what its name says.
- The bound trace checker checks the frozen trace's newest entry only in cycles where the register block's read index points at it; a fault there is caught through a read-out, not in the freeze cycle.
- A trace re-arm and a reported refused bring-up fault in the same cycle cannot occur at the top level (one bring-up access outstanding); only the trace unit test exercises that rule.
- The formal bring-up latency and core-cost proofs assume a zero-wait memory and a host that holds its request until `s_dbg_grant` and issues the next no earlier than the previous response; a request first presented in reset or outstanding across a reset is outside them, the latency with memory wait states is not proved (simulation measures it), and the bring-up grant's wait for the data phase is proved only by the bring-up port's unit proof.
- At the shipping `PROTECT_TOP` 0 the formal protected-write proof is constant true; the rule is proved at `PROTECT_TOP` 64 and in the small configuration.

## kite-scrub

- The proof that an idle-cycle scrub read never pauses the master decides only with four harness invariants that tie the harness's shadow counters to the engine's own registers (each asserted and proved too); those read engine internals beyond the specification's unit interfaces.
- The newer-data rule (init writes included) and the scrub-address range are proved at `RAM_BYTES_LOG2` 4 only; at 13 they are checked by the harness's shadow RAM and the concurrent twins.
- The mutant table's verdicts (19 killed, M02 waived: the write-back slot's lanes are held while the slot is empty and never read then) come from runs of each mutant against the default block build's tests; `make mutants-kite_scrub` has not been run as a whole (at 7 to 10 minutes of builds per copy it did not fit the session).
- The layout's gate-level test (`make test-kite_scrub-gate` in `pnr-kite_scrub`) runs one test (`random_seeds`) at the default parameters without the bound checkers.
- kite-scrub forwards a paused master's changed request to the RAM as it is, as its specification says (the guard above reports it as a hold break, enables zero): the scrubber does not hold a master's own request against the master, and its checker counts such a change as a cover point only.
- At `RAM_BYTES_LOG2` 4 twelve block tests are left out (fixed word addresses, the GCD program's size) and at 18 two (a full pass at the defaults is 16.8 million cycles); the fragment names each with its reason.

## kite-jtag

- The mutant table has one waiver, M12 (a TRST* branch that Test-Logic-Reset overrides before anything can observe it); its eqy proof (`tests/kite_jtag/eqy_M12.eqy`) proved 90 of 105 partitions, none failing, and was stopped unfinished. M02 and M16 are proved equivalent by eqy, but under load M16's proof took 1,210 s, beyond the runner's 600 s step limit, so `make mutants-kite_jtag` as it stands reports it as a failed proof. The table's verdicts come from runs against the default block build, stopping at the first failure; the TAP unit, small, wide and guard builds were not run per mutant, and `make mutants-kite_jtag` was not run whole.
- The gate-level block test runs one test (`random_ops_rand`) at the default parameters, without the crossing probe, so the response-hold check does not run on the netlist.
- A metastable synchronizer flop (the one-cycle-later cases of the specification's latency tables) cannot be produced in simulation; with the guard, Test-Logic-Reset falls at least three TCKs after a launch and cannot meet the master in ISSUE or RESYNC, which are swept with TRST* and `rst`; the whole-block formal cover run frees the TAP state, the instruction and the data shift register, since a real scan is too deep for it.
- `core_rst_req` leaves through a synchronizer without reset (`kj_sync2_noreset`), a stated exception to "all control state reset": `rst` must not drop the request. A board must hold TRST* low at power-up, at least two `clk` cycles before `rst` is released; with TRST* tied high and no probe the request starts unknown.
- Specification wording found loose by the proofs, the design being right: one request per launch holds "with no request left in the synchronizer" (a TRST* within a `clk` cycle of a launch still issues it once); `rst` in WAIT_RESP means "accepted once, written at most once" with the guard (the guard's reset may drop the accepted access); only TRST*, not Test-Logic-Reset, clears the `sys_status` synchronizers.

## kite-lockstep

- The delay lines, the warm-up counter and `CTRL` are single and feed both compare units; a fault there shows as a failed self-test, not as a comparator fault. A comparator fault is recorded only in its status bit; `CHECK` shows the current results only.
- The layout's figures (`make pnr-kite_lockstep`) come from one run at the default `DELAY` 2 only; the gate-level block test runs one test (`lockstep_flip`) on one seed.
- `make mutants-kite_lockstep` has not been run as a whole: the table's 20 verdicts (all killed) come from two runs of the runner (M01 to M16, then M10 and M17 to M20); M01 to M16 were measured before the register block's unit test was strengthened, and were not rerun. M18 (in `kite_lockstep.v`) is missed by the unit tests and killed by the block harness only.
- Proofs run at the default parameters with `DELAY` 0 and 2 only; `kl_compare_inv`, `kl_unit_a` and `kl_unit_b` have no unit tests of their own (they are tested in the block and by the single-unit self-tests).
- The slow-corner setup slack at floorplan fell from +3.458 ns to +0.640 ns with the second unit (the first-mismatch record's enable net, unbuffered at floorplan); it is positive, and the layout's figure is in the README.

## kite-irqmon

- The cell cost of each statistic in the specification comes from one synthesis per statistic removed; shared logic belongs to no single statistic, so the figures do not add up to the block's total.
- The proofs run at `CNT_W` 4 and `IRQ_W` 2 on the units (at the default width 16 the line properties did not finish in 10 minutes); the histogram-sum property is proved by k-induction (depth 12), not pdr; the register path (LIMIT, LINE_EN, LINE_THRESHOLD) is free in the proofs and checked in simulation only.
- The layout's gate-level test (`make test-kite_irqmon-gate` in `pnr-kite_irqmon`) runs `irq_random_1` without the test probe, so without the per-cycle event comparison.
- `ki_line`, `ki_stats` and `ki_regs` have no unit-level Verilator tests; they are tested by the block harness and the formal harnesses.
- The mutant table has two waivers, by written reason and not proved by eqy: M07 (the bin-edge function's unreachable default arm) and M11 (a loop default of the alarm line, overwritten for every line before use).

## kite-subsys

- The stack's core-to-RAM path is measured at floorplan only (`make synth-kite_subsys`, no wire delay and no buffering), where it fits 8 ns (6.633 ns slow on commit e08f0a2; between 6.087 and 6.936 ns on earlier commits, whose mapping differed); the subsystem is not placed or routed. The guard alone grows by several nanoseconds from floorplan to routing, so after routing the stack (guard, decode, scrubber) is expected beyond 8 ns; this is not measured.
- The subsystem's worst setup slack at floorplan is thin: +0.121 ns at the slow corner on commit e08f0a2 (`make synth-kite_subsys`), from `s_core_addr_next` to the enable of the guard's first-fault record, a 67-pin enable net left unbuffered at floorplan; it was +0.388 ns and +0.585 ns on earlier commits with other mappings of the same logic.
- The decode is not wholly off the enable path: the enables pass through untouched, but kite_scrub chooses its owner from the qualified request, and that choice selects `m_ram_we`, so the window term and the request gate (about 0.7 ns at floorplan) sit in series on that branch.
- At a guard run-time limit of 2 every APB access is aborted in its ACCESS cycle; for a write to slots 0..3 the bridge withholds the ACCESS so that the aborted write reaches no register, and the block's completer then sees a SETUP without its ACCESS, which its own APB checker flags. The subsystem requires TIMEOUT of at least 3, and software keeps the run-time limit at 3 or more; no system test runs at limit 2 (the bridge's unit test does).
- At a guard limit of exactly 3 (the subsystem's smallest TIMEOUT, or the run-time limit set to 3), the core's next APB write after a hold break that left the window in SETUP waits one extra cycle behind the old transfer's ACCESS and is aborted in its own ACCESS: the write is lost with a TIMEOUT fault. Found by a bounded formal cover on a reduced subsystem (guard, decode, scrubber, reset and bridge; run outside the project's targets); it needs bad core input, and no project test runs it. At limit 4 or more that write is granted in its ACCESS; longer chains of hold breaks were not analysed.
- After a core hold break that keeps its request in the APB window during SETUP, the changed request is completed with the transfer already in flight (the first request's read data, or the first request's write performed), as the specification's hold-break rule says; the guard flags PROTOCOL, but the changed request itself is not served as presented. A core that drops a paused write to slots 0..3 in its ACCESS cycle still has that write performed (the ACCESS follows its SETUP, the result discarded).
- After a core hold break that moves a write of kite_scrub CTRL.INIT out of the APB window after its SETUP, the write is still performed and, if the moved request is paused, the init's start withdraws it at the guard (the specification's one exception to "the subsystem never withdraws a paused request", which the bound check `a_paused_request_kept` exempts). No test presents it with the moved request paused: `loader_init_write_moved` moves the write to a RAM read that the zero-wait RAM grants at once.
- A core reset due while the core's access is paused waits for that access to be granted or aborted, so `core_rst` can follow the loader's request or a software init by up to the guard's limit (256 cycles at the defaults) instead of one cycle.
- kite_irqmon watches its inputs through a one-cycle register stage (`kss_mon_pipe`): latencies are unchanged, its alarm comes one cycle later than with the block alone. Two harness mutants of that stage's reset values survived and are believed equivalent, not proved.
- Plasma's external-memory window (byte 0x1000_0000) lies inside the guard's RAM window and is reported as ALIAS there; the core cannot clear the guard-fault interrupt source (only the bring-up port can).
- The system harness composes the blocks' models: the read data of APB slots 0 to 2 is taken from the design and checked for the values the tests read; TDO is compared with the model in ACCESS and STREAM scans only (SYSCTL and STATUS at transaction level); `irq_pass` is never raised (one-pass mode is not started); the bound checkers are off for about 7 cycles of the power-up sequence (a simulated asynchronous TAP reset acts on an edge only).

# kite-guard

Release 1.1 of the guard, its four companion blocks for the same memory port
at release 1.0, and `kite_subsys`, a reference integration that joins all five.

A memory-port guard and bring-up monitor for a small MIPS-I-class core with a
single von Neumann memory port (Plasma style: a 30-bit word address and 4-bit
byte enables one cycle ahead, pause = request without grant), placed between
the core and its byte-banked 8 KB RAM. Hand-written, synthesizable
Verilog-2005 for sky130hd at one 50 MHz clock.

What it does, with no cycle added to a granted core access:

- checks every core request in the cycle it is presented and turns a bad write
  into a read in that same cycle: illegal byte-enable patterns (only the four
  single bytes, the two aligned halves and the full word are legal), aliased
  RAM addresses (flagged, passed as reads), writes into the write-protected
  low words once `boot_done` has risen (`PROTECT_TOP`), and a core that
  changes its address, its enables or a write's data, or drops its request,
  while paused (PROTOCOL);
- aborts any memory access left un-granted for `TIMEOUT` cycles (256): the
  port is released, the owner is completed, a read returns zero;
- gives a bring-up host (such as the `kite_jtag` loader below) cycle-stolen
  access to RAM and a register window while the core runs;
- keeps a 32-entry flop trace of memory-port transactions that freezes on the
  first enabled fault, with a fault record, sticky status and counters, all
  read through the bring-up port; `fault` is a sticky, registered interrupt
  level;
- since release 1.1, through the bring-up port's register window: two
  programmable write-protect windows checked on the zero-latency core path
  (a write into an enabled window is blocked in the same cycle, as a write
  below `PROTECT_TOP` is), two watchpoints on the transaction record (fault
  code WATCH; they never change the access), a trace capture filter with a
  post-trigger count, a run-time timeout limit (2 to `TIMEOUT`) and five
  saturating 32-bit event counters.

The specification, *kite-guard memory-port guard: specification* (in `doc/`),
gives the ports, cycle rules, check and fault codes, arbitration, watchdog,
register map, trace format, reset and the targets with the make target that
measures each.

## The guard, release 1.1

Release 1.1 is release 1.0 (the request checker with the hold rule on address,
enables and a paused write's data, the pause watchdog, the two-master arbiter
with the bring-up port, the trace with its fault logger and register window,
and the top level `kite_guard`) plus the release 1.1 features above, each in
the specification first, in the reference model, in unit and top-level tests,
with bound checkers and formal proofs. The ports are those of release 1.0; the
ID register reads `0x4B470101` (version 1.1). The core path was restructured
for the windows and for the subsystem's stack: the write permit is a flat AND
of terms computed in parallel from the request and registered state, and the
arbiter AND-ORs two owner selects with each master's enables (specification,
"Timing and implementation"). What is unmet or weak is in `KNOWN_ISSUES.md`; it
lists no data corruption and no hang.

`make test` runs for the guard:

- a unit test for every unit (`tests/unit/<unit>/`, `kg_watch` and
  `kg_counters` new in release 1.1), each with its own model written from the
  specification, directed and random on fixed seeds, with reset in operation
  and random initial state, and parameter variants;
- the reference model's self-test (`tests/model/`);
- the top-level C++ Verilator harness (`tests/top/`), with every bound
  checker of `rtl/sva/` compiled in (`--assert`): a cycle-accurate reference
  model compared with every output in every cycle, a four-bank memory model
  with programmable and stuck grants and a peripheral region, a small MIPS-I
  instruction-set model running a hand-assembled GCD routine
  (`tests/cases/gcd.lst`), random core and bring-up traffic on the seeds of
  `tests/cases/seeds.txt`, the named corner cases, the release 1.1 tests
  (window boundaries, overlaps, locks, a window change while a write is
  paused, bring-up writes into windows; watchpoint kinds, owners, masks and
  reports; every capture filter and post-trigger counts 0, 1 and
  TRACE_DEPTH-1; programmed timeouts; the event counters against the
  harness's own count), and the measured targets below. It runs in three
  builds: the default parameters; `PROTECT_TOP` 64; and `ADDR_W` 16,
  `RAM_BYTES_LOG2` 10, `TIMEOUT` 17, `TRACE_DEPTH` 4, `PROTECT_TOP` 32.

Figures measured by `make test` (top-level tests; each fails the run when
missed):

| target | figure |
|---|---|
| illegal enable patterns blocked, 200,000+ random core requests, counted per request | 100% |
| aborts at exactly TIMEOUT un-granted cycles | every abort at 256 (at 17 in the small build) |
| aborts at a programmed timeout limit, random legal limits | every abort at its programmed limit |
| event counters read under random traffic against the harness's own count of the events | all equal |
| idle after reset from random initial state, 100 seeds | within 4 cycles (bound checker on the design's state); 1 cycle on the design's outputs with the model's state |
| bring-up latency, full core load, zero-wait memory, 10,000+ accesses | at most 3 cycles |
| core pause cycles per bring-up RAM access, same conditions | at most 1 |
| bring-up latency / core cost with RAM wait states 1, 3 and random 0..4 (3,000 accesses each) | exactly 3 + *R* + *W* / 1 + *W* per access, as specified: at most 5/2, 9/4, 11/5 |

Besides `make test`, CI runs two sign-off targets of the guard, each failing
on a miss:

- `make formal`: 31 SymbiYosys runs, all PASS: proofs (abc pdr, unbounded) of
  the key control properties: no illegal pattern and no write on an aliased or
  protected address on `m_mem_we`; no write into a write-protect window, as
  the window stood when the request was first checked, for either owner; no
  memory enables without a request; `m_mem_req` low in the abort cycle; the
  pause rule; the abort at the run-time limit in force, exactly at the
  programmed count when it is held through the wait (at 256, 2 and 4); the
  watch registers never change the access (two copies of the guard, at the
  small build's parameters); the port request stable while un-granted; the
  hold rule on a paused write's data; ownership locked; the bring-up grant and
  response rules; the trace count and frozen write; the sticky fault; idle
  after reset; bring-up latency at most 3 cycles and core cost at most 1 pause
  cycle per bring-up RAM access with a zero-wait memory; the safety group also
  at the shipping `PROTECT_TOP` 0; plus bounded cover runs that show the
  conditions reachable. Each property is also a concurrent property bound in
  every simulation; the mapping is at the top of `formal/formal.mk`.
- `make coverage`: merges the counts that `make test` wrote (every guard model
  is built once, with coverage): 100% of the RTL's line points (535 of 535)
  and branch points (218 of 218), with no exclusion (the list,
  `tests/coverage/exclusions.txt`, is empty; minimum 90%), and all 64 cover
  points of the test plan (*kite-guard: test plan*, in `doc/`) hit by their
  named tests; expression coverage is printed as a measured figure (99.7%,
  648 of 650), with its missed terms, and has no target.

`make mutants` (the 30 one-line faults of `tests/mutants/mutants.tsv`, drawn
with `shuf` on the release 1.0 RTL, each on its own copy against its unit test
and the whole default top-level harness; six rows re-based onto the release
1.1 lines that hold their logic, as the table's header says) is a release
target outside CI. It was last run whole on the release 1.0 RTL: 29 killed by
the unit test and 29 by the top-level harness, 1 waived with its reason (a
reset value no output can show), none surviving. It has not been run on the
release 1.1 RTL (known issues).

## Companion blocks (release 1.0)

Four blocks for the same memory port, each a block of its own: its own top,
file list, specification, reference model, tests, sign-off targets and flow
settings. Each builds, lints and tests without the guard; `kite_subsys` below
joins them with it. Release 1.0 of each adds:

- `kite_scrub`: a scrub range [`SCRUB_START`, `SCRUB_END`] (reset: the whole
  RAM) and a one-pass mode with a pass-done status and the maskable `irq_pass`
  interrupt; the newer-data checker covers init writes; the harness runs the
  parameter ends `RAM_BYTES_LOG2` 4 and 18; ID version 1.0.
- `kite_jtag`: a SYSCTL instruction with a core-reset request that leaves as
  `core_rst_req` (a registered `clk`-domain level that `rst` never clears,
  so it survives the reset it causes; TRST* and Test-Logic-Reset clear it),
  `sys_status` inputs synchronized into SYSCTL and STATUS, `busy` from a flop;
  IDCODE version 1.0.
- `kite_lockstep`: two compare units in separate hierarchies, one comparing
  the vectors and the other their complements, cross-checked every cycle (a
  disagreement is a comparator fault with its own status bit); the error
  leaves as an alternating two-rail pair `lockstep_error_p`/`_n`; single-unit
  self-tests and a boot self-test sequence; unit tests of the delay line and
  the register block; ID 1.0.
- `kite_irqmon`: a per-line enable and a per-line latency threshold, a
  per-line alarm status (which line, which kind); the harness runs at
  `IRQ_W` 1 and 8; the cell cost of each statistic is in its specification;
  ID 1.0.

| block | specification (in `doc/`) | what it does |
|---|---|---|
| `kite_scrub` | *kite-scrub memory scrubber: specification* | sits between the guard's memory port and four 13-bit RAM banks: SECDED (13,8) per byte lane with zero added cycles, a scrub engine that steals idle cycles (forced after a programmable starvation time), write-back of corrected lanes, an init engine, APB registers and three interrupts |
| `kite_jtag` | *kite-jtag JTAG loader: specification* | an IEEE 1149.1 debug TAP (not a boundary-scan TAP) whose ACCESS, STREAM and STATUS registers drive the guard's bring-up port across a four-phase handshake between TCK and `clk`; TRST* is the project's one asynchronous reset |
| `kite_lockstep` | *kite-lockstep lockstep comparator: specification* | delays a primary core's inputs by `DELAY` (0 to 3) cycles for a shadow core and compares the two cores' qualified outputs, with a first-mismatch record, a saturating count and a self-test, over APB |
| `kite_irqmon` | *kite-irqmon interrupt-latency monitor: specification* | watches the core's memory port and interrupt lines: per-line latency to the vector fetch and service time, withdrawn and unanswered counts, statistics, an eight-bin histogram and an alarm, over APB |

Figures measured by `make test` (each block's `make test-<block>`; each
fails the run when missed):

| block | target | figure |
|---|---|---|
| `kite_scrub` | added cycles on master accesses, cycle-exact against pass-through timing, continuous and one-pass mode | 0 |
| | master pause cycles per forced scrub read / per idle-cycle scrub read, zero-wait RAM | at most 1 / 0 |
| | full pass under full master load within the specification's bound, seven settings per build | every pass within its bound (524,288 cycles at the defaults, the bound itself) |
| | one pass in one-pass mode under full master load within the specification's bound T_one | 524,290 cycles at the defaults, T_one itself |
| | injected errors | every single-bit error corrected and counted; every double-bit error reported, none miscorrected |
| | encoder and decoder, exhaustive | 256 data values; every single-bit error corrected; every double-bit error detected |
| | write-back drops under three error rates | measured; every dropped word written back on a later pass |
| | parameter ends `RAM_BYTES_LOG2` 4 and 18 | simulated (tests left out there named in the fragment with their reasons) |
| | with the guard: GCD and bring-up traffic with single-bit errors | results correct, every error corrected |
| `kite_jtag` | 2,048-word STREAM load and read-back at TCK `clk`/4, /5, /8 and a random ratio and phase, two Run-Test/Idle cycles, port answering in 3 cycles | no overrun, every word correct |
| | words per second at TCK 12.5 MHz | 284,090 |
| | core-reset request set and cleared across TCK ratios, held through TRST* and Test-Logic-Reset and through `rst` | latency within the specification's two-edge rule; never dropped by `rst` |
| | with the guard: GCD loaded with the core held by the loader's own core-reset request, then run; TRST*, Test-Logic-Reset and `rst` swept over every master state | results correct; no phantom and no repeated access |
| `kite_lockstep` | false alarms over identical runs, idle outputs differing at random, DELAY 0 to 3 | 0, over 2,000,000 or more compared cycles per build |
| | single flipped shadow bits in compared fields (10,000 per build) | all flagged within 2 cycles, group and fields right |
| | self-test of every compared bit, both units and each unit alone | both: a mismatch; one unit: a comparator fault |
| | two-rail pair against the specification's table, every cycle | equal throughout |
| `kite_irqmon` | latency and service time against the harness's own event log, zero-wait and random-wait memory, `IRQ_W` 1, 4 and 8 | all equal |
| | histogram totals / alarm above each line's threshold | equal to the count / raised exactly above it |
| | a line disabled while waiting, served or overdue | measurement dropped, nothing raised |

Sign-off of the companion blocks (`make formal-<block>` runs in CI; the others
are release targets, below):

| block | `formal-<block>` | `coverage-<block>` (lines, branches; cover points) | `mutants-<block>` (10 control, 10 data) |
|---|---|---|---|
| `kite_scrub` | 10 tasks PASS (abc pdr; the newer-data and address-range proofs at `RAM_BYTES_LOG2` 4 only) | 100%, 100%; 22 of 22 | 19 killed, 1 waived (M02) (per mutant against the default block build) |
| `kite_jtag` | 9 tasks PASS (multiclock where both clocks are needed) | 100%, 100%; 31 of 31 | 17 killed, 2 proved equivalent by eqy (M02, M16), 1 waived (M12) (per mutant against the default block build) |
| `kite_lockstep` | 6 tasks PASS (DELAY 0 and 2) | 100%, 100%; 14 of 14 | 20 killed (the runner, in two runs) |
| `kite_irqmon` | 5 tasks PASS (`CNT_W` 4, `IRQ_W` 2; histogram sum by k-induction) | 100%, 100%; 19 of 19 | 18 killed, 2 waived (M07, M11) (`make mutants-kite_irqmon`) |

Layouts of the companion blocks (`make pnr-<block>`: the stock flow to the
end, then the guard's layout checks at both corners with each block's sign-off
constraints, every port with a maximum and a minimum delay so that hold is
timed on the port paths too, and the routed netlist in one block test with the
kit's cell models), one run each on a copy of the tree at commit 357e70c (the
release 1.0 RTL of the blocks with the port hold constraints):

| block | router DRC, unrouted nets, ports without a maximum / a minimum delay | setup slack slow / fast | hold slack slow / fast (all paths) | hold slack from inputs / to outputs, fast | feed-through, slow (budget 8 ns) | routed logic cells, flops | routed netlist in a block test |
|---|---|---|---|---|---|---|---|
| `kite_jtag` | 0, 0, 0 / 0 | +4.087 ns / +3.941 ns | +0.363 ns / +0.110 ns | +0.143 ns / +0.497 ns | none | 1,451, 367 | `random_ops_rand`: pass |
| `kite_lockstep` (`DELAY` 2; both compare units kept: 274 and 272 cells) | 0, 0, 0 / 0 | +1.741 ns / +5.806 ns | +0.460 ns / +0.032 ns | +0.032 ns / +0.237 ns | 6.009 ns, ending at `s_apb_prdata` | 2,682, 417 | `lockstep_flip`: pass |
| `kite_scrub` | 0, 0, 0 / 0 | +1.385 ns / +5.603 ns | +0.517 ns / +0.027 ns | +0.027 ns / +0.360 ns | 6.365 ns, ending at `s_mem_rdata` | 3,264, 375 | `random_seeds`: pass |
| `kite_irqmon` | 0, 0, 0 / 0 | +1.890 ns / +10.107 ns | +0.474 ns / +0.022 ns | +0.022 ns / +0.665 ns | none | 7,987, 779 | `irq_random_1`: pass |

Each ran as `make pnr-<block>` (flow, `pnr-check-<block>`, then the block's
gate-level test `make test-<block>-gate` on the routed netlist).

Figures of `make synth-<block>` on the release 1.0 RTL (the stock flow through
floorplan, timed at both corners on the floorplan database; 20 ns clock, the guard's port budget
and environment; `kite_lockstep` at its default `DELAY` 2, and at `DELAY` 0 with
`KL_SYNTH_DELAY=0`):

| block | setup worst slack, slow / fast | feed-through path, slow (budget 8 ns) | cells, flops |
|---|---|---|---|
| `kite_scrub` | +3.831 ns / +6.505 ns | 3.919 ns | 2,842, 375 |
| `kite_jtag` (TCK 80 ns; crossing paths bounded at 10 ns) | +3.492 ns / +3.688 ns (a `sys_status` input at 6 ns into its first synchronizer flop, under the 10 ns crossing bound) | none | 1,145, 367 (38 on the falling edge of `tck`; every flop cell counted, measured on commit 71ca095) |
| `kite_lockstep`, `DELAY` 2 | +0.640 ns / +6.480 ns | 4.247 ns | 2,199, 417 (compare units 274 and 272 cells, 11 flops each) |
| `kite_lockstep`, `DELAY` 0 | +0.844 ns / +6.593 ns | 3.360 ns | 1,746, 197 |
| `kite_irqmon` | +4.522 ns / +10.976 ns | none | 7,583, 779 (target under 10,000 cells) |

## Subsystem `kite_subsys` (reference integration)

`kite_subsys` (specification: *kite-subsys reference integration:
specification*, in `doc/`) is one top that a customer drops between a
Plasma-class core with its lockstep shadow and the four RAM banks. It holds
the guard and the four companion blocks, instantiated unchanged, and its own
units: `kss_decode` (the guard's memory port routed by window to kite_scrub,
the APB bridge or the external system port `m_sys_*`, read-data select
registered at the grant), `kss_apb_bridge` (one memory-port request to one
AMBA 3 APB transfer, bus from flops; PSLVERR, an unmapped slot or a sub-word
write completes with zero data and a sticky bus error; the guard's abort ends
slot 4's transfer in the abort cycle, while every SETUP of the blocks' own
completers gets its ACCESS except an aborted write's), `kss_regs` (ID, a
Plasma-compatible interrupt controller, the bus-error record and the system
status), `kss_reset` (the core's reset: system reset, the loader's
`core_rst_req`, or the scrubber's init still running, raised only at an access
boundary so that a paused access ends first; and the masters' hold: the core's
request reaches the guard only while the core runs and the init is done, the
loader's request and grant only once the init is done and while no write of
kite_scrub CTRL.INIT is in flight, so that the init never pauses a loader
access the guard has accepted) and `kss_mon_pipe` (the
register stage in front of kite_irqmon). The lockstep error leaves as the two-rail pair.

Address map (byte addresses):

| address | target |
|---|---|
| 0x0000_0000 .. 0x1FFF_FFFF | RAM window: kite_scrub and the four banks (aliases as the guard defines them) |
| 0x2000_0010, 0x2000_0020 | Plasma IRQ mask and IRQ status words (APB slot 3) |
| 0x2001_0000, 0x2001_1000, 0x2001_2000 | APB slots 0, 1, 2: kite_scrub, kite_lockstep, kite_irqmon registers |
| 0x2001_3000 | APB slot 3: `kss_regs` |
| 0x2001_4000 | APB slot 4: `m_apb_*`, an external APB completer |
| 0x2001_5000 .. 0x2001_FFFF | slots 5 to 15: unmapped (bus error) |
| everything else | `m_sys_*` (UART, GPIO, counter and the rest of the system) |

`make test-kite_subsys` runs unit tests of `kss_reset` and `kss_apb_bridge`
(each against its own model from the specification, every table row directed,
random stimulus on three seeds, with its bound checker) and a C++ Verilator
system harness (`tests/kite_subsys/`)
with every block's bound checkers and the subsystem's own: two instruction-set
core copies (the shadow through the lockstep delay line), the four 13-bit banks
with random latency and bit flips, a peripheral on `m_sys_*` and an APB
completer on slot 4 with wait states and stuck modes, and a JTAG host, checked
every cycle against the blocks' reference models composed with a model of the
subsystem's units, in three builds (defaults; `DELAY` 0 with one external
line; `RAM_BYTES_LOG2` 10, `TIMEOUT` 17, eight external lines). Figures of
the default build (each fails the run when missed):

| scenario | figure |
|---|---|
| the host holds the core through the loader's core-reset request, loads GCD through STREAM, reads it back, releases the core | 72 words equal, core in reset in every load cycle, 12 GCD results correct |
| GCD with the host reading the guard's registers and trace under full core load | 172 reads, all as the guard answers; core requesting every cycle |
| interrupts from the external lines, handler at the Plasma vector | `core_irq` one cycle after a line rises; kite_irqmon's count, sum, minimum, maximum, last latency, withdrawn count and service times equal to the harness's event log |
| single-bit RAM errors while the core runs; a double-bit error | every error corrected and counted (CE_COUNT equal to the bench's count); the double-bit error raises `core_irq` through the controller |
| a flipped shadow output | 4 of 4 flagged on the two-rail pair within 2 cycles; 0 false alarms over the clean cycles |
| a stuck peripheral on `m_sys_*`, a stuck APB completer (`PREADY` low) | every abort at exactly the guard's limit, nothing performed, `PSEL` low in the abort cycle, bridge and decode idle in the next cycle |
| an unmapped APB slot or a sub-word write to the APB window | error completion with a bus error, 1 core pause cycle |
| `PSLVERR` from the slot 4 completer after W wait states, W = 0, 1, 3 (`apb_pause_figures`) | bus error; 2 + W core pause cycles (2, 3, 5) |
| a zero-wait APB access | 2 core pause cycles |
| a software init (kite_scrub CTRL.INIT) with the core's next access (RAM or APB) waiting, the core dropping or keeping its request in reset; the loader's core-reset request while the core's system-port or APB read is paused (13 due points swept); a held core requesting through the reset init | no fault, trace armed; `core_rst` rising in the cycle after the paused access's grant; no guard abort during the init; no SETUP without its ACCESS |
| a loader read and write presented during the reset init | each waits for the init, then performed: response OKAY, no fault |
| a loader write whose request reaches the guard in cycle 0, 1 or 2 of the core's write of kite_scrub CTRL.INIT, and in the SETUP or ACCESS of such a write that a core hold break moved (`loader_init_write`, `loader_init_write_moved`) | held through the write and the init, accepted in the first cycle with `init_done` high (cycle 2,051), performed, response OKAY, the word written; no abort, no TIMEOUT fault |
| a core hold break after a block's SETUP (the moved request granted elsewhere, then an idle port or another request), and the core's next APB request after it | PROTOCOL flagged; the ACCESS follows its SETUP; the next request captured anew and performed (IRQ_MASK written and read back, ID read) |
| RAM accesses through the subsystem against the guard above kite_scrub alone | 0 cycles added |
| random traffic on the fixed seeds, all of the above mixed | 221,486 cycles, every output equal to the composed model |
| idle after one reset cycle from random initial state | 40 of 40 |

Figures of `make synth-kite_subsys` on commit e08f0a2 (the stock flow through
floorplan, both corners, the guard's port budget and sign-off environment;
passed):

| check | figure |
|---|---|
| combinational path `s_core_*` to `m_ram_*` (guard, decode, scrubber in series), slow / fast (budget 8 ns) | 6.633 ns / 2.000 ns, ending at `m_ram_wdata` |
| worst feed-through of any input to any output, slow / fast (budget 8 ns) | the same path |
| setup worst slack at 20 ns, slow / fast | +0.121 ns / +5.750 ns |
| synthesized cells, flops (every flop cell counted, 38 of them on the falling edge of `tck`) | 29,516, 6,462 |

These are floorplan figures, with no wire delay and no buffering; the
subsystem is not placed or routed (known issues). The core's request passes one
gate of `kss_reset` in front of the guard (its other inputs flops), which
synthesis merges into the guard's first request gate; the worst path starts at
the address. Earlier runs gave 6.087 ns (commit 5049f53), 6.472 ns (commit
9f334f5, the RTL before the loader's hold during a CTRL.INIT write) and
6.936 ns (commit 088f9c2) on address-to-`m_ram_wdata` paths that none of the
changes between them touches: the floorplan figure moves by up to about
0.9 ns with the netlist's mapping. The worst setup path at the slow corner
runs from `s_core_addr_next` to the enable of the guard's first-fault record,
an enable net of 67 pins that the floorplan leaves unbuffered (+0.388 ns on
9f334f5, +0.585 ns on 5049f53). The compare of the loader's hold during a
CTRL.INIT write adds register paths from the core port to the guard's
bring-up slot and to the loader; they are not the worst.

## Continuous integration and release targets

CI (`.ci/run`, on a clean clone with an empty HOME) runs `make lint`,
`make test`, `make elab`, `make formal`, `make coverage` and `make formal-<block>`
of the companion blocks in `CI_FORMAL_BLOCKS`; every check in it fails the run
on a miss. Measured with `.ci/run` on a clean clone with an empty HOME under
`taskset -c 0,1` (two cores to itself, every other process kept off them), on
commit 8beba11: all 9 targets passed in 1,999 s (33 minutes): lint 17 s, test
1,732 s, elab 4 s, formal 89 s, coverage 19 s (it merges the counts of `make
test`), formal-kite_jtag 87 s, formal-kite_lockstep 9 s, formal-kite_scrub
18 s, formal-kite_irqmon 24 s.

These sign-off targets are release targets outside CI, each run by hand on a
release. A block's `mutants-<block>` rebuilds and reruns every test binary of
the block per mutant (an hour or more on two cores), `coverage-<block>`
rebuilds the block's binaries with coverage (about four times slower runs),
and a layout takes longer than CI itself. The guard's `make mutants` is
estimated at about 20 minutes on two cores from its CPU time, which would
bring the run to about 53 of its 60 minutes; it was not measured there, and
its unmutated top-level run under coverage timed out on a loaded machine, so it
stays outside until a two-core run shows it fits. The last run of each:

| target | last run | result |
|---|---|---|
| `make mutants` (the guard) | ef3e9bf (release 1.0) | PASS: 29 killed, 1 waived; not run on the release 1.1 RTL |
| `make pnr` (the guard) | 357e70c (the release 1.1 RTL) | see the layout table below |
| `make pnr-<block>` (flow and `pnr-check-<block>`; gate-level block test) | 357e70c | see the companion layout table above |
| `make coverage-kite_scrub` | 62c1083 | PASS: lines 100%, branches 100%, 22 of 22 cover points; one exclusion with its reason (the encoder has no coverage point) |
| `make coverage-kite_jtag` | 62c1083 | PASS: lines 100%, branches 100%, 31 of 31 cover points; one exclusion with its reason |
| `make coverage-kite_lockstep` | 6020251 | PASS: lines 100%, branches 100%, 14 of 14 cover points |
| `make coverage-kite_irqmon` | 228f1fa | PASS: lines 100% (373), branches 100% (122), 19 of 19 cover points; one exclusion with its reason |
| `make mutants-kite_scrub` | not run as a whole | the table's verdicts come from a run of each mutant against the default block build's tests (1970411): 19 killed, M02 waived |
| `make mutants-kite_jtag` | not run as a whole | verdicts from runs against the default block build (efd7fea); M02 and M16 proved equivalent by eqy (9edd15b), M12 waived |
| `make mutants-kite_lockstep` | not run as a whole | the runner on M01 to M16, then on M10 and M17 to M20 (bff6714): 20 of 20 killed |
| `make mutants-kite_irqmon` | ebde2d0 | PASS: 18 killed, 2 waived |

## Commands

    make lint     # Verilator -Wall and slang on RTL and checkers, Verible format check (every block)
    make test     # unit tests, model self-test, top-level harness, every block's tests, known-issue tests
    make elab     # Yosys read_slang; fails on a latch, loop, undriven or multiply driven net (every block)
    make formal   # the guard's SymbiYosys proofs, a PASS/FAIL line each
    make coverage # the guard's line, branch, expression and cover-point figures from the counts of make test
    make mutants  # the guard's mutant table, each fault on its own copy (release target, outside CI)
    make pnr      # the guard's layout and its sign-off checks (release target, outside CI)
    .ci/run       # what CI runs: installs what is missing, then the CI targets below

`make test` builds every simulation model once, with coverage compiled into the
guard's models; `make coverage` merges the counts of that run and rebuilds
nothing that `make test` built (it reruns a run whose counts are missing).

Blocks (`kite_scrub`, `kite_jtag`, `kite_lockstep`, `kite_irqmon`,
`kite_subsys`): `make lint-<block>`, `make test-<block>`, `make elab-<block>`,
`make synth-<block>` (the stock flow through floorplan and both corners; also
`make synth-kite_guard`). Sign-off of a companion block: `make formal-<block>`,
`make coverage-<block>`, `make mutants-<block>` (`make mutants-draw-<block>`
prints its draw), `make pnr-<block>` (`make pnr-check-<block>` reruns the layout
checks); the header of `blocks.mk` lists what a block provides for each.

Single tests: `make test-<unit>` (for example `make test-kg_arbiter`),
`make test-model`, `make test-top`. Build output goes to `build/`
(`BUILD=...` moves it); `JOBS=N` sets parallel jobs.

`make pnr` takes the block through the OpenROAD flow (`$FLOW_HOME`) with
`flow/config.mk` and `flow/constraint.sdc` (the port budget as maximum delays,
minimum delays for hold: an input may change right at the edge, an output must
stay 0.1 ns after it, a `sky130_fd_sc_hd__buf_2` driving every input, 0.02 pF
on every output, clock uncertainty 0.25 ns for setup and 0.10 ns for hold, each
with its reason in the file), then checks from the final layout
that every net is routed, the router reports no DRC violation, setup and hold
slack are non-negative at the slow and fast corners (hold on the port paths
too, reported on their own), the combinational core path fits its 8 ns and
every port has a maximum and a minimum delay; then it runs the routed netlist with
the kit's cell models in one top-level harness test (Verilator) and from X
through reset (Icarus Verilog). It is a release step, outside CI;
`make pnr-check`, `make pnr-gate-top` and `make pnr-gate-x` rerun the checks on
an existing layout.

Figures of `make pnr` on the release 1.1 RTL, one call on a copy of the tree at
commit 357e70c (the port hold constraints; the guard's RTL as at c69ff3d),
77 minutes on a shared 8-core machine beside the four block layouts; passed:

| check | figure |
|---|---|
| router DRC violations, unrouted nets, ports without a maximum / a minimum delay | 0, 0, 0 / 0 |
| setup worst slack at 20 ns, slow / fast corner | +0.217 ns / +5.246 ns |
| hold worst slack, slow / fast corner (every path) | +0.503 ns / +0.010 ns |
| hold worst slack from the inputs / to the outputs, fast corner | +0.010 ns (into the trace's landing entry) / +0.575 ns |
| combinational core path (budget 8 ns, less 0.25 ns setup uncertainty), slow / fast | 7.533 ns / 2.504 ns, ending at `m_mem_we` |
| cells after routing, flops | 11,407 (target well under 15,000), 4,026 |
| logic cell area, die area | 185,880 um2, 408,852 um2 |
| routed netlist in the top-level harness (`gcd_dbg_latrand`), and from X through reset | pass, pass |

`make synth-kite_guard` gives the release 1.1 floorplan figures: setup slack
+1.582 ns / +6.157 ns, `s_core_*` to `m_mem_we` 4.113 ns against the
specification's 5.5 ns floorplan target, 9,739 cells, 4,026 flops.

Tools: Verilator 5.052 (with `verilator_coverage`), slang, Yosys with
`read_slang` and `yosys-abc`, SymbiYosys with Yices, Verible, g++ (C++17),
Python 3, GNU make; OpenROAD flow scripts, the sky130A kit and Icarus Verilog
for `make pnr`.

## Repository layout

| path | content |
|---|---|
| `rtl/` | one module per file, `kite_guard.f` file list, `kg_defs.vh` shared constants |
| `rtl/sva/` | bound SystemVerilog checkers, one per unit and the top (`kg_sva.f`) |
| `tests/unit/` | unit tests, one folder per unit with its make fragment |
| `tests/model/` | C++ reference model of the guard and its self-test |
| `tests/top/` | top-level harness, memory model, instruction-set model, traffic |
| `tests/cases/` | GCD listing, input pairs, fixed seeds, the interrupt handler and vector-load listings, the subsystem's boot stub and handler |
| `tests/fixtures/` | inputs taken from elsewhere (none at present) |
| `tests/coverage/` | coverage target, figures script, exclusion list |
| `tests/mutants/` | mutant table, its make fragment and runner |
| `tests/gate/` | gate-level start-from-X testbench |
| `formal/` | SymbiYosys proofs and their property harnesses |
| `flow/` | OpenROAD flow settings, timing constraints, layout sign-off of the guard; `floorplan_sta.tcl` for the companion blocks |
| `scripts/` | the elaboration check |
| `doc/` | the guard's specification and test plan; a specification and a test plan per companion block; the subsystem's specification |
| `rtl/<block>/`, `rtl/<block>/sva/` | a companion block's or the subsystem's RTL with its file list and shared header, and its bound checkers |
| `tests/<block>/` | a block's reference model, unit and block tests, make fragment, coverage exclusions and mutant table |
| `formal/<block>/` | a companion block's SymbiYosys proofs, property harnesses and property-to-proof map |
| `flow/<block>/` | a block's flow settings and constraints |
| `blocks.mk` | lint, elaboration, floorplan-timing, sign-off and layout rules of the blocks |

## Integration

Instantiate `kite_guard` between the core and the memory system; connect the
core's memory pause input to `s_core_pause`. `rst` is synchronous and active
high, already synchronized to `clk`; `boot_done` may be asynchronous, a level:
once high it stays high for at least two `clk` periods (a shorter pulse may be
missed). The
memory must ignore `m_mem_grant` while `m_mem_req` is low. If the core's next
address depends combinationally on its pause input, the memory's grant must not
depend combinationally on `m_mem_addr` or `m_mem_we`, or a loop forms outside
the guard. Parameters and their
legal ranges are in the specification; an illegal value stops elaboration with
a module name such as `kite_guard_TIMEOUT_out_of_range`.

`kite_subsys` shows the blocks joined: its specification states the rule the
decode's address-dependent grant puts on the core (the core's next address
must not depend combinationally on `s_core_pause` in the same cycle), the
reset rules (TRST* low at power-up; the core held while the scrubber
initializes the RAM or the loader requests it) and the interrupt wiring.

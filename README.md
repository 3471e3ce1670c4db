# kite-guard

Release 1.0 of the guard, and four companion blocks at version 0.1 for the same
memory port.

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
  level.

The specification, *kite-guard memory-port guard: specification* (in `doc/`),
gives the ports, cycle rules, check and fault codes, arbitration, watchdog,
register map, trace format, reset and the targets with the make target that
measures each.

## Release 1.0

Release 1.0 is the guard as the specification describes it: the request
checker (with the hold rule on address, enables and a paused write's data), the
pause watchdog, the two-master arbiter with the bring-up port, the trace with
its fault logger and register window, and the top level `kite_guard`. The ID
register reads `0x4B470100` (version 1.0). What is unmet or weak is in
`KNOWN_ISSUES.md`; it lists no data corruption and no hang.

`make test` runs for the guard:

- a unit test for every unit (`tests/unit/<unit>/`), each with its own model
  written from the specification, directed and random on fixed seeds, with
  reset in operation and random initial state, and parameter variants;
- the reference model's self-test (`tests/model/`);
- the top-level C++ Verilator harness (`tests/top/`), with every bound
  checker of `rtl/sva/` compiled in (`--assert`): a cycle-accurate reference
  model compared with every output in every cycle, a four-bank memory model
  with programmable and stuck grants and a peripheral region, a small MIPS-I
  instruction-set model running a hand-assembled GCD routine
  (`tests/cases/gcd.lst`), random core and bring-up traffic on the seeds of
  `tests/cases/seeds.txt`, the named corner cases, and the measured targets
  below. It runs in three builds: the default parameters; `PROTECT_TOP` 64;
  and `ADDR_W` 16, `RAM_BYTES_LOG2` 10, `TIMEOUT` 17, `TRACE_DEPTH` 4,
  `PROTECT_TOP` 32.

Figures measured by `make test` (top-level tests; each fails the run when
missed):

| target | figure |
|---|---|
| illegal enable patterns blocked, 200,000+ random core requests, counted per request | 100% |
| aborts at exactly TIMEOUT un-granted cycles | every abort at 256 (at 17 in the small build) |
| idle after reset from random initial state, 100 seeds | within 4 cycles (bound checker on the design's state); 1 cycle on the design's outputs with the model's state |
| bring-up latency, full core load, zero-wait memory, 10,000+ accesses | at most 3 cycles |
| core pause cycles per bring-up RAM access, same conditions | at most 1 |
| bring-up latency / core cost with RAM wait states 1, 3 and random 0..4 (3,000 accesses each) | exactly 3 + *R* + *W* / 1 + *W* per access, as specified: at most 5/2, 9/4, 11/5 |

Besides `make test`, CI runs three sign-off targets, each failing on a miss:

- `make formal`: 22 SymbiYosys runs, all PASS: proofs (abc pdr, unbounded) of
  the key control properties: no illegal pattern and no write on an aliased or protected
  address on `m_mem_we`, no memory enables without a request, `m_mem_req` low in
  the abort cycle, the pause rule, the abort exactly at TIMEOUT (at 256 and at
  2), the port request stable while un-granted (the hold break modelled from
  the core port), the hold rule on a paused write's data (a change forwarded
  with enables zero and charged once; a paused read's data not compared),
  ownership locked, the bring-up
  grant and response rules, the trace count and frozen write, the sticky fault;
  idle after reset (within 4 cycles of a reset's first edge, and until the
  first request); bring-up latency at most 3 cycles and core cost at most 1
  pause cycle per bring-up RAM access with a zero-wait memory; the safety group
  also at the shipping `PROTECT_TOP` 0; unbounded proofs plus two bounded cover
  runs that show their conditions are reachable, each property also written as a concurrent property bound in
  every simulation (the mapping is at the top of `formal/formal.mk`);
- `make coverage`: all unit and top-level tests rebuilt with Verilator
  coverage; 100% of the RTL's line points and 100% of its branch points, with
  no exclusion (the list, `tests/coverage/exclusions.txt`, is empty; minimum
  90%), and all 44 cover points of the test plan (*kite-guard: test plan*, in
  `doc/`) hit by their named tests; expression coverage of the RTL is printed
  as a measured figure (99.1% at present), with its missed terms, and has no
  target;
- `make mutants`: 30 one-line RTL faults drawn once with `shuf` on the release
  RTL, 15 in control logic and 15 in data by the rule written in the header of
  `tests/mutants/mutants.tsv` before the draw, each applied to its own copy and
  run against its unit test and against the whole default top-level harness:
  29 killed by the unit test and 29 by the top-level harness, 1 waived with its
  reason (a reset value no output can show), none surviving; 373 s on 8 idle
  cores.

What is not done yet is in the known-issues list, `KNOWN_ISSUES.md`.

## Companion blocks (version 0.1)

Four blocks for the same memory port, each a block of its own: its own top,
file list, specification, reference model, tests and flow settings. Each builds,
lints and tests without the guard; none is wired into it. They run in
`make lint`, `make test` and `make elab`; their sign-off targets (formal,
coverage, mutants, layout) come with their release.

| block | specification (in `doc/`) | what it does |
|---|---|---|
| `kite_scrub` | *kite-scrub memory scrubber: specification* | sits between the guard's memory port and four 13-bit RAM banks: SECDED (13,8) per byte lane with zero added cycles, a scrub engine that steals idle cycles (forced after a programmable starvation time), write-back of corrected lanes, an init engine, APB registers and two interrupts |
| `kite_jtag` | *kite-jtag JTAG loader: specification* | an IEEE 1149.1 debug TAP (not a boundary-scan TAP) whose ACCESS, STREAM and STATUS registers drive the guard's bring-up port across a four-phase handshake between TCK and `clk`; TRST* is the project's one asynchronous reset |
| `kite_lockstep` | *kite-lockstep lockstep comparator: specification* | delays a primary core's inputs by `DELAY` (0 to 3) cycles for a shadow core and compares the two cores' qualified outputs, with a first-mismatch record, a saturating count and a self-test, over APB |
| `kite_irqmon` | *kite-irqmon interrupt-latency monitor: specification* | watches the core's memory port and interrupt lines: per-line latency to the vector fetch and service time, withdrawn and unanswered counts, statistics, an eight-bin histogram and an alarm, over APB |

Figures measured by `make test` (each block's `make test-<block>`; each
fails the run when missed):

| block | target | figure |
|---|---|---|
| `kite_scrub` | added cycles on master accesses, cycle-exact against pass-through timing | 0 of 124,312 |
| | master pause cycles per forced scrub read / per idle-cycle scrub read, zero-wait RAM | at most 1 / 0 |
| | full pass under full master load within the specification's bound | 524,288 cycles at the defaults, the bound itself; 6 other settings in the default build, 7 in the small one |
| | injected errors (107,966 injections, 102,783 of them read) | 72,013 single-bit errors, all corrected and counted; 30,770 double-bit errors reported, none miscorrected |
| | encoder and decoder, exhaustive | 256 data values; 3,328 single-bit errors corrected; 19,968 double-bit errors detected |
| | with the guard: GCD and bring-up traffic with single-bit errors | results correct, every error corrected |
| `kite_jtag` | 2,048-word STREAM load and read-back at TCK `clk`/4, /5, /8 and a random ratio and phase, two Run-Test/Idle cycles, port answering in 3 cycles | no overrun, every word correct |
| | words per second at TCK 12.5 MHz | 284,090 |
| | with the guard: GCD loaded with the core held, then run; a load under full core load | results correct; no overrun, at most 1 core pause cycle per bring-up access |
| `kite_lockstep` | false alarms over identical runs, idle outputs differing at random, DELAY 0 to 3 | 0, over 2,005,102 to 2,051,347 compared cycles per build |
| | single flipped shadow bits in compared fields (10,000 per build) | all flagged within 2 cycles, group and fields right |
| | self-test of every compared bit | all flagged |
| `kite_irqmon` | latency and service time against the harness's own event log, 10,000 interrupts, zero-wait and random-wait memory | all equal |
| | histogram totals / alarm above the threshold | equal to the count / raised exactly above it |

Figures of `make synth-<block>` (the stock flow through floorplan, timed at
both corners on the floorplan database; 20 ns clock, the guard's port budget
and environment; `kite_lockstep` at its default `DELAY` 2, and at `DELAY` 0 with
`KL_SYNTH_DELAY=0`):

| block | setup worst slack, slow / fast | feed-through path, slow (budget 8 ns) | cells, flops |
|---|---|---|---|
| `kite_scrub` | +3.467 ns / +6.375 ns | 4.151 ns | 2,594, 347 |
| `kite_jtag` (TCK 80 ns; crossing paths bounded at 10 ns) | +7.372 ns / +9.276 ns | none | 1,152, 315 |
| `kite_lockstep`, `DELAY` 2 | +3.458 ns / +6.340 ns | 4.292 ns | 1,624, 395 |
| `kite_lockstep`, `DELAY` 0 | +3.642 ns / +6.494 ns | 4.108 ns | 1,227, 175 |
| `kite_irqmon` | +5.008 ns / +11.144 ns | none | 7,144, 703 |

## Commands

    make lint     # Verilator -Wall and slang on RTL and checkers, Verible format check
    make test     # unit tests, model self-test, top-level harness, known-issue tests
    make elab     # Yosys read_slang; fails on a latch, loop, undriven or multiply driven net
    make formal   # SymbiYosys proofs of the key control properties, a PASS/FAIL line each
    make coverage # line, branch, expression and cover-point figures; fails below 90% lines or branches
    make mutants  # the mutant table, each fault on its own copy against its unit test and the top-level harness
    .ci/run       # what CI runs: installs what is missing, then all six targets

Companion blocks: `make lint-<block>`, `make test-<block>`, `make elab-<block>`
and `make synth-<block>` (for example `make test-kite_scrub`).

Single tests: `make test-<unit>` (for example `make test-kg_arbiter`),
`make test-model`, `make test-top`. Build output goes to `build/`
(`BUILD=...` moves it); `JOBS=N` sets parallel jobs.

`make pnr` takes the block through the OpenROAD flow (`$FLOW_HOME`) with
`flow/config.mk` and `flow/constraint.sdc` (the port budget, a
`sky130_fd_sc_hd__buf_2` driving every input, 0.02 pF on every output, clock
uncertainty 0.25 ns for setup and 0.10 ns for hold, each with its reason in the
file), then checks from the final layout
that every net is routed, the router reports no DRC violation, setup and hold
slack are non-negative at the slow and fast corners, the combinational core path
fits its 8 ns and every port has a delay; then it runs the routed netlist with
the kit's cell models in one top-level harness test (Verilator) and from X
through reset (Icarus Verilog). It is a release step, outside CI;
`make pnr-check`, `make pnr-gate-top` and `make pnr-gate-x` rerun the checks on
an existing layout.

Figures of `make pnr` on the release 1.0 RTL, with the constraints above (one
call, 46 minutes on a shared 8-core machine; passed):

| check | figure |
|---|---|
| router DRC violations, unrouted nets, ports without a delay | 0, 0, 0 |
| setup worst slack at 20 ns, slow / fast corner | +0.337 ns / +5.349 ns |
| hold worst slack, slow / fast corner | +0.761 ns / +0.175 ns |
| combinational core path (budget 8 ns, less 0.25 ns setup uncertainty), slow / fast | 7.413 ns / 2.401 ns, ending at `m_mem_we` |
| cells after routing, flops | 7,420 (target well under 15,000), 3,422 |
| logic cell area, die area | 151,216 um2, 338,067 um2 |
| routed netlist in the top-level harness (`gcd_dbg_latrand`), and from X through reset | pass, pass |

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
| `tests/cases/` | GCD listing, input pairs, fixed seeds, the interrupt handler and vector-load listings |
| `tests/fixtures/` | inputs taken from elsewhere (none at present) |
| `tests/coverage/` | coverage target, figures script, exclusion list |
| `tests/mutants/` | mutant table, its make fragment and runner |
| `tests/gate/` | gate-level start-from-X testbench |
| `formal/` | SymbiYosys proofs and their property harnesses |
| `flow/` | OpenROAD flow settings, timing constraints, layout sign-off of the guard; `floorplan_sta.tcl` for the companion blocks |
| `scripts/` | the elaboration check |
| `doc/` | the guard's specification and test plan; one specification per companion block |
| `rtl/<block>/`, `rtl/<block>/sva/` | a companion block's RTL with its file list and shared header, and its bound checkers |
| `tests/<block>/` | a companion block's reference model, unit and block tests, make fragment |
| `flow/<block>/` | a companion block's flow settings and constraints |
| `blocks.mk` | lint, elaboration and floorplan-timing rules of the companion blocks |

## Integration

Instantiate `kite_guard` between the core and the memory system; connect the
core's memory pause input to `s_core_pause`. `rst` is synchronous and active
high, already synchronized to `clk`; `boot_done` may be asynchronous. The
memory must ignore `m_mem_grant` while `m_mem_req` is low. If the core's next
address depends combinationally on its pause input, the memory's grant must not
depend combinationally on `m_mem_addr` or `m_mem_we`, or a loop forms outside
the guard. Parameters and their
legal ranges are in the specification; an illegal value stops elaboration with
a module name such as `kite_guard_TIMEOUT_out_of_range`.

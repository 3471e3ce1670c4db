# kite-guard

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
  changes or drops its request while paused (PROTOCOL);
- aborts any memory access left un-granted for `TIMEOUT` cycles (256): the
  port is released, the owner is completed, a read returns zero;
- gives a bring-up host (the later JTAG loader) cycle-stolen access to RAM and
  a register window while the core runs;
- keeps a 32-entry flop trace of memory-port transactions that freezes on the
  first enabled fault, with a fault record, sticky status and counters, all
  read through the bring-up port; `fault` is a sticky, registered interrupt
  level.

The specification, *kite-guard memory-port guard: specification* (in `doc/`),
gives the ports, cycle rules, check and fault codes, arbitration, watchdog,
register map, trace format, reset and the targets with the make target that
measures each.

## What works today

All five first-release units are built and run together at the top level:
request checker, pause watchdog, two-master arbiter with the bring-up port,
trace with fault logger and register window, and the top level. `make test`
runs:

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

What is not done yet is in the known-issues list, `KNOWN_ISSUES.md`.

## Commands

    make lint     # Verilator -Wall and slang on RTL and checkers, Verible format check
    make test     # unit tests, model self-test, top-level harness, known-issue tests
    make elab     # Yosys read_slang; fails on a latch, loop, undriven or multiply driven net
    .ci/run       # what CI runs: installs what is missing, then lint, test and elab

Single tests: `make test-<unit>` (for example `make test-kg_arbiter`),
`make test-model`, `make test-top`. Build output goes to `build/`
(`BUILD=...` moves it); `JOBS=N` sets parallel jobs.

`make pnr` takes the block through the OpenROAD flow (`$FLOW_HOME`) with
`flow/config.mk` and `flow/constraint.sdc`; it is a release step, outside CI.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Verible, g++ (C++17),
GNU make; OpenROAD flow scripts and the sky130A kit for `make pnr`.

## Repository layout

| path | content |
|---|---|
| `rtl/` | one module per file, `kite_guard.f` file list, `kg_defs.vh` shared constants |
| `rtl/sva/` | bound SystemVerilog checkers, one per unit and the top (`kg_sva.f`) |
| `tests/unit/` | unit tests, one folder per unit with its make fragment |
| `tests/model/` | C++ reference model of the guard and its self-test |
| `tests/top/` | top-level harness, memory model, instruction-set model, traffic |
| `tests/cases/` | GCD listing, input pairs, fixed seeds |
| `tests/fixtures/` | inputs taken from elsewhere (none at present) |
| `flow/` | OpenROAD flow settings and timing constraints |
| `scripts/` | the elaboration check |
| `doc/` | specification |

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

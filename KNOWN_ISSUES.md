# Known issues

Each line: what is missing, unmet or weak, and why.

- Coverage, formal and mutant CI targets (`make coverage`, `make formal`, `make mutants`) do not exist yet: they are the next CI additions now that every unit runs at the top level.
- `make pnr` sign-off is not scripted: the flow runs, but the checks for routed nets, router DRC, setup and hold slack at both corners, the netlist top-level test and the start-from-X check are not automated yet, so no layout figure is claimed.
- The arbiter's rule that lets the core go first after a bring-up cycle cannot act at the top level (one bring-up access outstanding never presents two cycles in a row); only the arbiter unit test exercises it.
- The trace's block of its array write in a re-arm cycle is not observable (the re-arm empties the trace), so no test can detect its removal.
- The watchdog's hold at TIMEOUT (instead of wrapping) is unreachable at the top level, where the abort drops the request; only the reasoning in the RTL comment covers it.
- `kg_sync2` has no bound checker; its unit test covers its two-cycle latency and reset.
- The companion blocks (lockstep comparator, JTAG-to-request/grant loader, memory scrubber, interrupt-latency monitor) are not built; they are later work, each its own block.

=========================
kite-scrub: test plan
=========================

.. contents::
   :local:
   :depth: 1

What is tested where
====================

The tests are written from *kite-scrub memory scrubber: specification*; expected values come
from the block's reference model (``tests/kite_scrub/ks_model.cpp``), the bench's shadow copy of
the intended RAM data and the specification's figures, never from the design.

.. list-table::
   :header-rows: 1

   * - level
     - what it shows
     - make target
   * - SECDED unit tests
     - encoder and decoder against an independent model of the code: 256 data values, every
       single- and double-bit error of 13 bits, every received word against the decode table
     - ``make test-kite_scrub``
   * - block harness, four builds (defaults; ``RAM_BYTES_LOG2`` 6 with ``INIT_ON_RESET`` 0;
       ``RAM_BYTES_LOG2`` 4 and 18, the ends of the range)
     - every output compared with the reference model in every cycle, the port rules checked
       from the specification, the shadow RAM, directed corner cases, random traffic on the
       fixed seeds, reset in operation, random initial state, the measured targets (section
       "Targets and the make targets that measure them"); the tests left out of the builds at
       the ends of the range are named with their reasons in ``tests/kite_scrub/test.mk``
     - ``make test-kite_scrub``
   * - with the guard
     - ``kite_guard`` above the scrubber: GCD and bring-up traffic with single-bit errors
     - ``make test-kite_scrub``
   * - bound checkers (``rtl/kite_scrub/sva/``)
     - handshakes and invariants, and the concurrent twins of the formal properties, in every
       simulation
     - ``make test-kite_scrub``
   * - formal proofs
     - the properties of section "Verification plan for release 1.0", mapping in
       ``formal/kite_scrub/proofs.txt``
     - ``make formal-kite_scrub``
   * - coverage
     - lines and branches of ``rtl/kite_scrub/`` (90% each) and the cover points below
     - ``make coverage-kite_scrub``
   * - mutants
     - 20 one-line faults, ``tests/kite_scrub/mutants.tsv``
     - ``make mutants-kite_scrub``

Release 1.0 tests
=================

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``scrub_range``
     - nine ranges (START below, equal to and above END, one word, through word ``N-1``): the
       reads visit exactly the range's words in order; PASS_COUNT equals the grants of END;
       SCRUB_ADDR the next word; high bits of SCRUB_START ignored
   * - ``range_writes``
     - range writes at random against every row of the restart table, counted per row: the
       first new scrub read after a write is of START, every new read lies in the range as
       written, a locked read keeps its address
   * - ``one_pass_mode``
     - the timing diagram of section "One-pass mode" cycle by cycle, PASS_DONE and PASS_BUSY,
       ``irq_pass`` with and without PASS_IRQ_EN, W1C of PASS_DONE in the cycle it sets, a
       command during a pass, ONE_PASS and SCRUB_EN cleared during a pass, init and reset
       during a pass, PASS_START with ONE_PASS 0
   * - ``one_pass_time``
     - full master load, zero-wait RAM: command to PASS_DONE within ``T_one`` (and with *K*
       write-backs within ``T_one + K x (FORCE_AFTER + 1)``), reads exactly ``S`` apart, at
       most one pause per forced read; a FIGURE line per setting
   * - ``one_pass_zero_latency``
     - one-pass mode with commands and range writes at random: no cycle added to a master
       access (RAM wait states 0 to 3), and with a zero-wait RAM no pause behind an
       idle-cycle scrub read and at most one per forced steal
   * - ``wb_drop_rate``
     - write-back drops per write-back found under three flip rates (a FIGURE line each); every
       dropped word is found again and written back (no single-bit lane left after three
       quiet passes)
   * - ``random_one_pass``
     - random traffic with one-pass commands, range writes, control changes, PASS_DONE clears,
       init commands, flips and resets on the fixed seeds, against the model
   * - ``starvation_saturates``
     - the starvation count saturates at 65535: a master read locked un-granted for 70,000
       cycles with a scrub read due, FORCE_AFTER 65535; the steal is forced as soon as the RAM
       answers
   * - ``regs_identity``
     - ID ``0x4B530100``, CTRL bits 4, 5 and 9, STATUS bits 4 and 10, SCRUB_START and
       SCRUB_END reset values and ignored high bits, unmapped offsets from 0x04C

Cover points
============

Each cover point of the bound checkers, its event, and a test that hits it (read from the
per-test coverage data of ``make coverage-kite_scrub``).

.. list-table::
   :header-rows: 1

   * - cover point
     - meaning
     - test that hits it

   * - ``c_master_hold_break``
     - a paused master changes its request
     - ``master_hold_break``
   * - ``c_forced_steal``
     - a scrub read or write-back granted while the master requests
     - ``pause_accounting``
   * - ``c_master_withdraws_locked``
     - a locked master withdraws its request
     - ``withdraw_behind_scrub``
   * - ``c_master_waits_behind_scrub``
     - a master request paused behind a locked scrub read
     - ``withdraw_behind_scrub``
   * - ``c_wb_granted``
     - a write-back granted
     - ``wb_drop_rate``
   * - ``c_wb_after_newer_lane``
     - a write-back granted after a master write removed one of its lanes
     - ``wb_master_write``
   * - ``c_init_locked_out``
     - init active but the port locked to another owner
     - ``init_vs_locked_writeback``
   * - ``c_wb_refused_slot_full``
     - a write-back found while the slot is pending (dropped)
     - ``ce_read_while_pending``
   * - ``c_wb_found_in_init``
     - correctable lanes in a data phase while init is active (dropped)
     - ``init_while_scrub_ungranted``
   * - ``c_wb_cancelled_by_init``
     - a pending write-back cancelled by an init command
     - ``init_vs_writeback``
   * - ``c_range_write_idle``
     - a range write with no scrub read due and none on the port
     - ``range_writes``
   * - ``c_range_write_wanted``
     - a range write while a scrub read is due and not issued
     - ``range_writes``
   * - ``c_range_write_granted``
     - a range write in the cycle a scrub read is granted
     - ``range_writes``
   * - ``c_range_write_locked``
     - a range write while a scrub read is on the port un-granted
     - ``range_writes``
   * - ``c_restart_at_locked_grant``
     - a locked scrub read granted at a restart (no pass counted)
     - ``range_writes``
   * - ``c_range_wrap_through_top``
     - a scrub read of word N-1 granted inside a range with START above END
     - ``scrub_range``
   * - ``c_range_one_word``
     - a pass of a one-word range (START equal to END) completes
     - ``scrub_range``
   * - ``c_one_pass_done``
     - a one-pass pass ends
     - ``one_pass_mode``
   * - ``c_one_pass_forced``
     - a forced scrub read during a one-pass pass
     - ``one_pass_time``
   * - ``c_pass_cmd_while_active``
     - a pass command during an active pass
     - ``one_pass_mode``
   * - ``c_one_pass_cleared``
     - ONE_PASS cleared while a pass is active
     - ``one_pass_mode``
   * - ``c_irq_pass``
     - irq_pass rises
     - ``one_pass_mode``

The counts come from the default, small and end-of-range builds of ``make coverage-kite_scrub``
(the test with the guard is built without coverage, see ``tests/kite_scrub/test.mk``). A cover
point counts its event expression only, so the table shows reach, not that each expression
means what its name says.

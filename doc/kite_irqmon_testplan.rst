=================================================
kite-irqmon interrupt-latency monitor: test plan
=================================================

.. contents::
   :local:
   :depth: 1

What is tested where
====================

The plan follows *kite-irqmon interrupt-latency monitor: specification*, section
"Verification".

.. list-table::
   :header-rows: 1

   * - level
     - what it shows
     - make target
   * - block harness (``tests/kite_irqmon/``)
     - the reference model beside the design, ``alarm_irq``, ``s_apb_prdata``,
       ``s_apb_pready`` and ``s_apb_pslverr`` compared in every cycle after the first reset,
       from random initial state; directed tests, random traffic on fixed seeds and the GCD
       system runs on the MIPS-I model with the harness's own event log; four builds: the
       defaults, ``IRQ_W`` 8 with ``CNT_W`` 20, ``IRQ_W`` 3 with ``CNT_W`` 4, ``ADDR_W`` 12
       and ``VECTOR_ADDR`` 5, and ``IRQ_W`` 1
     - ``make test-kite_irqmon``
   * - parameter checks
     - each out-of-range parameter stops elaboration naming its module; each bound elaborates
     - ``make test-kite_irqmon``
   * - bound checkers (``rtl/kite_irqmon/sva/``)
     - the units' handshakes and invariants, and the concurrent twins of the formal
       properties (``ki_formal_twins_sva``), in every simulation of the four builds
     - ``make test-kite_irqmon``
   * - formal (``formal/kite_irqmon/``)
     - the sign-off properties on ``ki_line`` and ``ki_stats`` at ``CNT_W`` 4 and ``IRQ_W``
       2, unbounded (pdr; k-induction for the histogram sum), a cover run each;
       ``formal/kite_irqmon/proofs.txt`` maps property, task and twin
     - ``make formal-kite_irqmon``
   * - coverage
     - lines and branches of ``rtl/kite_irqmon/`` over the four builds, and the cover points
       below
     - ``make coverage-kite_irqmon``
   * - mutants
     - one-line faults of ``tests/kite_irqmon/mutants.tsv`` against the block's tests
     - ``make mutants-kite_irqmon``

Which builds run which tests: every test runs in every build except where it needs more:
``irq_two_lines_together`` and ``irq_alarm_mixed_kinds`` need two lines (not in the
``IRQ_W`` 1 build); ``irq_clear_stats``, ``irq_alarm_threshold`` and ``irq_histogram`` need
counters wider than 6 bits and ``irq_saturation`` needs 6 bits or fewer; the GCD runs need
``VECTOR_ADDR`` 15 and ``CNT_W`` of at least 12 (all but the small build).

Release 1.0 tests
=================

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``irq_line_enable``
     - every line disabled: a rise, a wait, a fetch, a service, a wait past LIMIT and a
       one-cycle pulse give no event, no statistic, no status, no LINE_ALARM bit, no pending
       bit and no ``alarm_irq``; enabled while high: not pending, not answered by a fetch, not
       unanswered past LIMIT, and measured from the next rise; enabled while low: measured
       from the rise; a fetch in the access phase of the disabling write still answers; a rise
       in the access phase of the enabling write is not seen; bits of lines ``IRQ_W`` .. 7
       read zero
   * - ``irq_line_disable_mid``
     - disabled in WAIT (pending read in the first disabled cycle and clear in the next),
       in SERVE (service time dropped) and in OVERDUE, each followed by a fetch and a fall:
       COUNT, WITHDRAWN, UNANSWERED, SERVICE_LAST, SERVICE_MAX, SUM, LINE_ALARM and
       FIRST_INFO unchanged, no ``alarm_irq``; another line measured meanwhile; re-enabled and
       measured again; disabled so that its first disabled cycle is ``r + LIMIT`` (it raises
       nothing), and the same timing without the disable (unanswered)
   * - ``irq_line_threshold``
     - a different LINE_THRESHOLD per line: each line at its threshold raises nothing, one
       above sets LATENCY and its LINE_ALARM bit; the record holds line 0, its kind, latency
       and stamp; THRESHOLD keeps its own value; LINE_ALARM bits cleared one at a time without
       touching STATUS and the reverse; the unanswered kind at bit 8 + *i* with the record's
       line and kind; a THRESHOLD write copied to every line, a later LINE_THRESHOLD write to
       one line only; a LINE_ALARM bit written one in the cycle of its event stays set; a
       LINE_THRESHOLD write in the fetch cycle does not apply to that fetch
   * - ``irq_random_1``, ``irq_random_2``
     - random inputs, resets and register traffic against the model, now with writes of
       LINE_EN (mostly keeping lines enabled), LINE_ALARM and LINE_THRESHOLD and reads of
       0x100 .. 0x13C; each run reports its accesses of the new offsets (over 1,000 required)
   * - ``irq_gcd_zero_wait``, ``irq_gcd_random_wait``
     - as in version 0.1, with LINE_THRESHOLD[i] = THRESHOLD + *i*, the highest line disabled
       and re-enabled through LINE_EN at random round starts, LINE_ALARM read against the
       event log and cleared every round; the event log leaves a dropped measurement out and
       the run requires at least one dropped measurement
   * - ``irq_reset_values``, ``irq_apb_map``, ``irq_apb_sequences``
     - ID ``0x4B490100``; LINE_EN, LINE_ALARM and LINE_THRESHOLD at their reset values
       after arbitrary activity that writes them; PSLVERR exactly on 0x054 .. 0x05C, 0x0C0 ..
       0x0FC, 0x108 .. 0x11C and 0x140 .. 0xFFC
   * - ``irq_unanswered``
     - at ``IRQ_W`` 1 its last step (LIMIT lowered under a running wait) lets line 0 fall
       for a cycle first, so the step starts from a rise on the only line

Cover points
============

Counts are summed over the four builds of ``make test-kite_irqmon``; the test named is one
whose run hits the point (other tests hit most points too).

.. list-table::
   :header-rows: 1

   * - cover point
     - meaning
     - test that hits it
   * - ``c_line_answered``
     - a line answered by a vector fetch
     - ``irq_same_cycle_fetch``
   * - ``c_line_answered_at_limit``
     - a line answered by a fetch exactly LIMIT cycles after its rise
     - ``irq_unanswered``
   * - ``c_line_withdrawn``
     - a pending line falls before a fetch
     - ``irq_withdrawn``
   * - ``c_line_withdrawn_at_fetch``
     - a pending line low in the cycle of a fetch (withdrawn, not answered)
     - ``irq_withdrawn``
   * - ``c_line_unanswered``
     - a line unanswered at its limit
     - ``irq_unanswered``
   * - ``c_line_unanswered_limit_zero``
     - a rise with LIMIT 0, unanswered in its own cycle
     - ``irq_unanswered``
   * - ``c_line_disabled_in_wait``
     - a line disabled while it waits
     - ``irq_line_disable_mid``
   * - ``c_line_disabled_in_serve``
     - a line disabled while it is served
     - ``irq_line_disable_mid``, ``irq_line_enable``
   * - ``c_line_disabled_in_overdue``
     - a line disabled while overdue
     - ``irq_line_disable_mid``
   * - ``c_line_enabled_while_high``
     - a line enabled while it is high
     - ``irq_line_enable``
   * - ``c_stats_two_answered``
     - two lines answered by one fetch
     - ``irq_two_lines_together``
   * - ``c_stats_open_bin``
     - a latency in the open bin 7
     - ``irq_histogram``
   * - ``c_stats_latency_at_threshold``
     - an answered latency equal to its line's threshold
     - ``irq_alarm_threshold``, ``irq_line_threshold``
   * - ``c_stats_latency_above_threshold``
     - an answered latency above its line's threshold
     - ``irq_alarm_threshold``, ``irq_line_threshold``
   * - ``c_stats_record_clear_with_event``
     - the record cleared in the cycle of a new alarm event
     - ``irq_alarm_threshold``
   * - ``c_regs_line_alarm_set_wins``
     - a LINE_ALARM bit written one in the cycle of its event
     - ``irq_line_threshold``
   * - ``c_regs_threshold_write``
     - a THRESHOLD write
     - ``irq_line_threshold``
   * - ``c_apb_unmapped``
     - PSLVERR on an unmapped offset
     - ``irq_apb_map``
   * - ``c_vector_paused_then_granted``
     - a paused vector fetch granted in the next cycle
     - ``irq_vector_load_core``

Coverage figures
================

``make coverage-kite_irqmon`` on the four builds of ``make test-kite_irqmon``: lines 373 of
373 (100%) and branches 122 of 122 (100%) after the exclusions of
``tests/kite_irqmon/coverage_exclusions.txt`` (the default arm of the histogram's bin-edge
function, called only with the multiples 1 to 7: one line and one branch point); all 19
cover points hit. Expressions, measured without a target: 293 of 297; not hit are the top
bit of two per-cycle totals set (``ki_stats.v`` lines 158 and 168) and one term combination
each of two comparisons between lines (lines 221 and 223).

Not tested
==========

The 32-bit stamp wrapping (2\ :sup:`32` cycles), as the specification says.

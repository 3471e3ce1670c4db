=====================
kite-guard: test plan
=====================

.. contents::
   :local:
   :depth: 1

What is tested where
====================

.. list-table::
   :header-rows: 1

   * - level
     - what it shows
     - make target
   * - unit tests (``tests/unit/``)
     - each unit against its own model from the specification, directed and random on fixed
       seeds, reset in operation, random initial state, parameter variants
     - ``make test``
   * - top-level harness (``tests/top/``)
     - every output compared with the reference model in every cycle; GCD routine, random
       traffic, the named corner cases and the measured targets of the specification's
       *Targets* section
     - ``make test``
   * - bound checkers (``rtl/sva/``)
     - handshakes and invariants of every unit and the top, in every simulation
     - ``make test``
   * - coverage
     - the tests above reach the RTL and the cover points below
     - ``make coverage``

Coverage goals
==============

``make coverage`` rebuilds every unit test and every top-level build (default parameters,
``PROTECT_TOP`` = 64, and the small-parameter build) with Verilator's line, expression
(``--coverage-expr``) and cover-property coverage, runs them with the same arguments as
``make test``, merges the counts with ``verilator_coverage`` and counts the RTL (``rtl/*.v``)
only; checkers and testbenches are not counted. It fails when:

* fewer than 90% of the RTL's lines are hit;
* fewer than 90% of the RTL's branches are hit;
* a cover point of the table below is never hit, or is not hit by the test named beside it;
* an exclusion is stale (its line moved, it matches no point, or its point is hit);
* a test fails, or a run writes no coverage data;
* the merged data holds no expression point of the RTL.

The requirements set a target for lines and branches only. The expression figure is measured
and printed, per file and in total, with every expression point not hit (file, line and term);
no target is set for it and it never fails the target by its value.

How the figures are counted:

* **Line**: a source line of ``rtl/*.v`` that carries a Verilator line-coverage point, as
  listed in the ``DA`` records of ``verilator_coverage --write-info``; hit when counted in any
  instance, build or test. Verilator places these points on procedural statements and on
  lines with a ``?:``; a continuous assignment without ``?:`` has no point and is not counted.
* **Branch**: every arm point Verilator places in ``rtl/*.v``: each ``if`` arm and its
  ``else`` (also where the source has no ``else``), each ``else if``, each ``case`` item
  including ``default``, and both arms of every ``?:``. Points are keyed by file, line,
  column and arm, so the two classifier instances and all parameter builds count as one.
* **Expression**: every point of type ``expr`` that Verilator writes for ``rtl/*.v``. For each
  boolean expression of two or more terms (continuous assignments included, also ``if`` and
  ``?:`` conditions) Verilator places one point per minimal combination of term values that
  decides the result, named like ``(paused_reg==1 && continuation==0) => 1``. Points are keyed
  by file, line, column and that text, summed over instances, builds and tests; a point whose
  text differs between parameter builds (a wider alias field has more terms) counts once per
  text.

What the expression figure does not see, from the Verilator 5.052 used here:

* an expression of a single term, such as a lone compare, has no point: ``abort_now`` in
  ``kg_watchdog``, ``in_ram`` and ``in_regs`` in ``kg_req_classify``, ``slot_is_read`` in
  ``kg_dbg_port`` and ``rd_index_valid`` in ``kg_trace``; their uses as terms of larger
  expressions are counted;
* the arms of a ``?:`` get no point, only its condition: the arbiter's choice term
  ``dreq_valid & ~(creq_valid & owner_dbg_reg)``, the else arm of ``owner_dbg``, is not
  measured;
* bitwise operations on vectors are not broken into terms;
* the point of an ``if`` condition is counted after the statements it guards have run, with
  their new values: where those statements assign a term of the condition, the counts are
  wrong. In ``kg_regs`` the maximum-wait update (``rec_wait > max_wait_next``, whose body
  assigns ``max_wait_next``) shows its true combination as never hit although its branch is
  hit;
* the unused-signal sinks (``&{1'b0, ...}``) carry a constant zero term, so their all-ones
  combination cannot occur.

Exclusions live in ``tests/coverage/exclusions.txt``, one line each with the quoted source and
the reason. The elaboration-time parameter checks in ``kite_guard`` and ``kg_watchdog`` are
generate blocks that a legal build never instantiates; Verilator gives them no coverage point,
so they need no exclusion. The list holds no entry at present: the watchdog's wait field is its
count zero-extended, with no saturation arm left to exclude.

Cover points
============

Each cover point is a ``cover property`` in ``rtl/sva/kg_cover.sv``, bound to ``kite_guard``.
The test named is a top-level test (``tests/top/tests.cpp``) that hits the point on its own;
other tests, the random ones above all, usually hit it too.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover property
     - what it shows
     - hit by
   * - ``cp_core_illegal_be_blocked``
     - a granted core write with illegal enables went to memory as a read, recorded ILLEGAL_BE
     - ``random_core``
   * - ``cp_core_be0110_blocked``
     - the same for enables ``0110`` on a halfword store
     - ``be0110_halfword``
   * - ``cp_core_alias_read_flagged``
     - a core read of an aliased RAM address went to memory and was granted, recorded ALIAS
       (flagged, not blocked)
     - ``fault_alias_core``
   * - ``cp_core_alias_write_blocked``
     - a legal core write to an aliased RAM address went out as a read, recorded ALIAS
     - ``random_core``
   * - ``cp_core_protected_write_blocked``
     - a legal core write below ``PROTECT_TOP`` after arming went out as a read, recorded
       PROTECTED
     - ``fault_protected_core``
   * - ``cp_protect_arms``
     - protection armed from the synchronized ``boot_done``
     - ``fault_protected_core``
   * - ``cp_core_hold_addr_change``
     - the paused core changed its address
     - ``hold_addr_change``
   * - ``cp_core_hold_we_change``
     - the paused core kept its address and changed its enables
     - ``hold_we_change``
   * - ``cp_core_hold_drop``
     - the paused core dropped its request
     - ``hold_drop``
   * - ``cp_core_hold_data_word``
     - the paused core kept address and enables of a word store and changed its write data; the
       changed store went out with enables zero
     - ``hold_data_word``
   * - ``cp_core_hold_data_half``
     - the same for a halfword store
     - ``hold_data_half``
   * - ``cp_core_hold_data_byte``
     - the same for a byte store
     - ``hold_data_byte``
   * - ``cp_core_hold_read_data_ignored``
     - the paused core kept address and enables of a read, changed its write data and was still
       paused: not compared, a continuation (the bound checkers and the model check that no hold
       break follows)
     - ``hold_data_read``
   * - ``cp_dbg_steals_core_cycle``
     - a bring-up access was granted the memory cycle (not aborted) while the core was paused
       for it
     - ``gcd_dbg_lat0``
   * - ``cp_same_word_write``
     - core and bring-up writes to the same word in one cycle: the core's write reaches memory
       with nonzero enables, and the bring-up write accepted in that cycle is in the RAM window
       and passes the request checks, so it is performed
     - ``same_word_write``
   * - ``cp_dbg_behind_core_wait``
     - a bring-up request waited while the core's access sat in memory wait states, until
       memory granted it (not aborted)
     - ``gcd_dbg_lat1``
   * - ``cp_dbg_latency_3``
     - a bring-up RAM read or write answered OKAY 3 cycles after its accept, core requesting
     - ``dbg_latency_random``
   * - ``cp_dbg_back_to_back``
     - a new bring-up request accepted in the cycle of the previous response
     - ``dbg_back_to_back``
   * - ``cp_core_grant_before_timeout``
     - memory grant to the core in cycle TIMEOUT-1
     - ``timeout_core_m1``
   * - ``cp_core_abort_with_grant``
     - core abort with the grant arriving in the abort cycle
     - ``timeout_core_eq``
   * - ``cp_core_grant_after_abort``
     - core abort followed by a grant in cycle TIMEOUT+1
     - ``timeout_core_p1``
   * - ``cp_dbg_grant_before_timeout``
     - memory grant to the bring-up access in cycle TIMEOUT-1
     - ``timeout_dbg_m1``
   * - ``cp_dbg_abort_with_grant``
     - bring-up abort with the grant arriving in the abort cycle
     - ``timeout_dbg_eq``
   * - ``cp_dbg_grant_after_abort``
     - bring-up abort followed by a grant in cycle TIMEOUT+1
     - ``timeout_dbg_p1``
   * - ``cp_core_abort_dbg_pending``
     - core abort while a bring-up request waited
     - ``timeout_core_dbg_pending_eq``
   * - ``cp_core_hold_break_abort``
     - the paused core changed its address in the abort cycle; the new request is completed by
       the abort
     - ``hold_break_abort_write``
   * - ``cp_core_hold_data_abort``
     - the paused core changed a store's write data in the abort cycle; the changed store is
       completed by the abort with enables zero
     - ``hold_data_abort_write``
   * - ``cp_dbg_resp_okay``
     - bring-up response OKAY
     - ``gcd_dbg_lat0``
   * - ``cp_dbg_resp_decode``
     - bring-up response DECODE
     - ``fault_alias_dbg``
   * - ``cp_dbg_resp_blocked``
     - bring-up response BLOCKED
     - ``fault_illegal_be_dbg``
   * - ``cp_dbg_resp_timeout``
     - bring-up response TIMEOUT
     - ``timeout_dbg_eq``
   * - ``cp_dbg_register_write``
     - a register-window write to a mapped register
     - ``masked_codes``
   * - ``cp_fault_protocol``
     - first fault PROTOCOL
     - ``fault_protocol_core``
   * - ``cp_fault_illegal_be``
     - first fault ILLEGAL_BE
     - ``fault_illegal_be_core``
   * - ``cp_fault_alias``
     - first fault ALIAS
     - ``fault_alias_core``
   * - ``cp_fault_protected``
     - first fault PROTECTED
     - ``fault_protected_core``
   * - ``cp_fault_timeout``
     - first fault TIMEOUT
     - ``fault_timeout_core``
   * - ``cp_fault_masked``
     - a record with a fault code masked in ``FAULT_MASK``
     - ``masked_codes``
   * - ``cp_trace_freeze``
     - the trace froze
     - ``fault_illegal_be_core``
   * - ``cp_trace_rearm``
     - the trace was re-armed
     - ``rearm_second_fault``
   * - ``cp_trace_wrap``
     - a record written into a full trace (oldest entry overwritten)
     - ``gcd_lat0``
   * - ``cp_reset_mid_pause``
     - reset while the core was paused
     - ``reset_mid_pause``
   * - ``cp_reset_mid_dbg``
     - reset while a bring-up access was in the arbiter
     - ``reset_mid_dbg``
   * - ``cp_idle_after_reset``
     - idle in the first cycle after reset
     - ``idle_after_reset``
   * - ``cp_win_core_blocked``
     - a legal core write into an enabled write-protect window went out as a read, recorded
       PROTECTED
     - ``win_bounds``
   * - ``cp_win_dbg_blocked``
     - a bring-up write into an enabled window was refused with BLOCKED and a PROTECTED event
     - ``win_bounds``
   * - ``cp_win_enabled_while_paused``
     - a window was enabled while a core write to it was paused; the write kept its first
       cycle's result
     - ``win_enabled_while_paused``
   * - ``cp_win_locked_write``
     - a register write to a locked window was ignored
     - ``win_lock``
   * - ``cp_watch_hit_reported``
     - a watchpoint hit reported as a WATCH fault (``FAULT_MASK`` bit 6 set)
     - ``watch_report_core``
   * - ``cp_watch_hit_masked``
     - a watchpoint hit with ``FAULT_MASK`` bit 6 clear: status only
     - ``watch_kinds``
   * - ``cp_watch_with_code``
     - a watchpoint hit on a record with a check code: two fault events in consecutive
       cycles, the check code in the record's cycle, WATCH in the next
     - ``watch_report_core``
   * - ``cp_trace_filter_drop``
     - a record not stored because the capture filter dropped it
     - ``trace_filter_modes``
   * - ``cp_trace_post_trigger``
     - the trace entered the post-trigger phase (*N* above zero)
     - ``trace_post_1``
   * - ``cp_trace_post_freeze``
     - the trace froze from the post-trigger phase
     - ``trace_post_control``
   * - ``cp_trace_trigger_filtered``
     - a trigger the filter would drop was stored
     - ``trace_trigger_filtered``
   * - ``cp_timeout_programmed``
     - an abort at a programmed limit other than TIMEOUT
     - ``timeout_programmed``
   * - ``cp_timeout_changed_while_waiting``
     - the timeout limit changed while a memory-port request waited
     - ``timeout_change_waiting``
   * - ``cp_timeout_write_ignored``
     - a ``TIMEOUT_LIMIT`` write outside 2 .. TIMEOUT was ignored
     - ``timeout_illegal_writes``
   * - ``cp_counter_clear_with_event``
     - an event counter cleared in a cycle with its event (count 1 after the edge)
     - ``counters_random``
   * - ``cp_counter_core_grant``
     - ``CNT_CORE_GRANT`` incremented
     - ``counters_random``
   * - ``cp_counter_core_pause``
     - ``CNT_CORE_PAUSE`` incremented
     - ``counters_random``
   * - ``cp_counter_dbg_access``
     - ``CNT_DBG_ACCESS`` incremented
     - ``counters_random``
   * - ``cp_counter_abort``
     - ``CNT_ABORT`` incremented
     - ``counters_random``
   * - ``cp_counter_blocked``
     - ``CNT_BLOCKED`` incremented
     - ``counters_random``

Release 1.1 at the top level
============================

Each test below runs with the model compared in every cycle; its own expected values come
from the harness, which follows the specification's rules from what it sees at the ports and
from the register writes it issues (window bounds and lock, the timeout limit, the watch
settings, the trace filter and post-trigger count).

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - what it checks
     - builds
   * - ``win_bounds``
     - core and bring-up writes at base - 1, base, limit - 1 and limit of two overlapping
       windows, an empty window, the top word; reads unaffected; RAM content and first fault
     - default, small
   * - ``win_lock``
     - the locking write performed in full, later writes ignored, reset clears the lock
     - default
   * - ``win_enabled_while_paused``, ``win_disabled_while_paused``
     - a window change while a core write is paused: the write keeps its first cycle's result
     - default
   * - ``win_protect_top``
     - windows with ``PROTECT_TOP``, before and after arming
     - ``PROTECT_TOP``, small
   * - ``random_core``, ``random_core_protect``, ``random_small``
     - random window settings (moves, enables, locks) mixed into the random traffic; blocked
       core writes and refused bring-up writes by a window alone counted as figures
     - all three
   * - ``watch_kinds``
     - each kind and owner on each watchpoint, address mask, data value and mask, disabled;
       ``WATCH_STATUS`` against the harness's hit table; hits masked at reset
     - default, small
   * - ``watch_report_core``, ``watch_report_dbg``
     - a reported hit: WATCH fault in the cycle after the record, trace frozen with the hit as
       newest entry; both watchpoints on one record give one event; a hit on a record with a
       check code gives two
     - default
   * - ``trace_watch_trigger``
     - a reported watch hit as the trigger under each filter mode, *N* 0 and 1, core and
       bring-up hits; the hit record kept only if it passes the filter, against the harness's
       trace
     - default, small
   * - ``watch_back_to_back``
     - records in consecutive cycles around a reported hit: the frozen trace ends with the hit
       and the next record; WATCH before the next record's check code; a check code with a hit
       gives the code, then WATCH
     - default, small
   * - ``trace_filter_modes``
     - each filter mode against the harness's trace, partly filled and wrapped
     - default, small
   * - ``trace_trigger_filtered``
     - a trigger the writes filter and the bring-up-only filter would drop, stored as the
       newest entry
     - default, small
   * - ``trace_post_0``, ``trace_post_1``, ``trace_post_depth_m1``
     - *N* = 0, 1 and TRACE_DEPTH - 1 with three filters; faults during the count logged, never
       a new trigger
     - default, small
   * - ``trace_post_control``
     - freeze-now and re-arm in the post-trigger phase, a new phase after the re-arm
     - default, small
   * - ``timeout_programmed``
     - every abort of either owner at its programmed limit over random legal values (figure)
     - default, small
   * - ``timeout_illegal_writes``, ``timeout_change_waiting``
     - writes outside 2 .. TIMEOUT ignored; the limit lowered below and above the count and
       raised while a request waits, abort cycle from the rule
     - default, small
   * - ``counters_random``
     - all five counters read and cleared at random under random traffic, each read against
       the harness's own count of the events
     - default, small

Not covered at the top level
============================

These behaviours cannot be reached or observed through the top-level ports, or not within the
simulation time of ``make test``, so no cover point above names them (see the known-issues
list):

* the arbiter's rule that lets the core go first after a bring-up cycle (one bring-up access
  outstanding never presents two cycles in a row); the arbiter unit test exercises it;
* the trace's block of its array write in a re-arm cycle (the re-arm empties the trace, so no
  test can observe it);
* the watchdog's hold at TIMEOUT (the abort drops the request first); the watchdog unit test
  reaches it, the top-level tests do not;
* a timeout-limit change while a bring-up access waits: the write comes through the same
  bring-up port, which has one access outstanding, so only a waiting core request sees a change;
* the saturation of the 32-bit event counters: at most one event per cycle needs 2\ :sup:`32`
  cycles, beyond the simulation time of ``make test``; the specification leaves it to the unit
  test of ``kg_counters``.

The first two are terms inside continuous-assignment expressions, finer than any Verilator line
or branch point: the line and branch figures say nothing about them. The expression figure
counts the trace's term (``rearm`` in ``store_wr_en``) but not the arbiter's, which sits in an
arm of a ``?:`` (see above).

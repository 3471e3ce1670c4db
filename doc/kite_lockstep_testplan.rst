==============================================
kite-lockstep lockstep comparator: test plan
==============================================

.. contents::
   :local:
   :depth: 1

What is tested where
====================

The plan follows *kite-lockstep lockstep comparator: specification*, section
"Verification".

.. list-table::
   :header-rows: 1

   * - level
     - what it shows
     - make target
   * - ``kl_compare`` unit test (``tests/kite_lockstep/unit_compare.cpp``)
     - the compare rules of every field, with and without a qualified self-test bit, against
       the reference model's rules
     - ``make test-kite_lockstep``
   * - ``kl_delay_line`` unit tests (``tests/kite_lockstep/unit_delay_line.cpp``), Verilator
       tops, ``DEPTH`` 0 to 3 at ``WIDTH`` 35 and 75
     - ``dout`` is ``din`` of ``DEPTH`` cycles earlier or the reset value where that cycle was
       before the last reset edge, a wire at ``DEPTH`` 0; random ``din``, resets in operation,
       random initial state
     - ``make test-kite_lockstep``
   * - ``kl_regs`` unit tests (``tests/kite_lockstep/unit_regs.cpp``), Verilator tops, default
       parameters and ``DELAY`` 0 with ``ADDR_W`` 16, ``AUX_W`` 32, ``COUNT_W`` 3
     - every output in every cycle against a model of the register block, its compare inputs
       from a model of the two units with results that disagree (one unit's result bit wrong
       for a cycle) and real fields that differ between the units (one unit's event path
       wrong for a cycle, with or without an error recorded), the pair's error state then
       apart from ``STATUS.ERROR`` until a clear; the APB map and every offset's ``PSLVERR``, write-one-to-clear bit by
       bit, the self-test control (unit bits, both unit bits ignored, out-of-range index,
       cancel), ``COUNT`` saturation, random traffic with resets in operation
     - ``make test-kite_lockstep``
   * - block harness (``tests/kite_lockstep/``, two instruction-set-model cores), builds at
       ``DELAY`` 0 to 3 (``DELAY`` 1 with every other parameter away from its default)
     - the reference model beside the design, every output compared in every cycle after the
       first reset edge; the two-rail pair checked against its table in every cycle; the
       tests below
     - ``make test-kite_lockstep``
   * - bound checkers (``rtl/kite_lockstep/sva/``)
     - the invariants of section "Bound checkers" and the concurrent twins of the formal
       properties, in every simulation
     - ``make test-kite_lockstep``
   * - formal (``formal/kite_lockstep/``)
     - the properties of the verification plan at ``DELAY`` 0 and 2, unbounded, with a cover
       run each; ``formal/kite_lockstep/proofs.txt`` maps property, task and twin
     - ``make formal-kite_lockstep``
   * - coverage
     - lines and branches of ``rtl/kite_lockstep/``, and the cover points below
     - ``make coverage-kite_lockstep``
   * - mutants (``tests/kite_lockstep/mutants.tsv``)
     - 20 one-line faults, 10 control and 10 data, each against the unit tests and the whole
       block suite
     - ``make mutants-kite_lockstep``

Release 1.0 tests
=================

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``lockstep_single_unit_selftest``
     - a self-test of every compared bit in unit A only and in unit B only, ``INJ_ERR``
       alternating: ``mismatch`` with the field only for unit A, ``STATUS`` = ``INJECTED`` |
       ``CMP_FAULT`` (| ``ERROR`` with ``INJ_ERR``), the error outputs and the pair only with
       ``INJ_ERR``, ``COUNT`` and ``FIRST_INFO`` zero, ``INJECT`` with the unit bit, ``CHECK``
       idle after
   * - ``lockstep_boot_selftest``
     - the six steps of section "Boot self-test", on the GCD routine and on random programs,
       every expected value read
   * - ``lockstep_inject_races``
     - ``INJECT`` with both unit bits ignored; a clear of ``STATUS.CMP_FAULT`` and
       ``STATUS.ERROR`` in the cycle of a comparator fault loses to the event; ``CHECK`` read
       in the cycle the results of a self-test show (unit A, unit B, both)
   * - ``lockstep_selftest``
     - both-unit self-tests of every compared bit, several rounds, with and without
       ``INJ_ERR``
   * - every block test
     - the two-rail pair in every cycle: (0, 1) after a reset edge, ``lockstep_error_p``
       inverting at every other edge, equal exactly while ``STATUS.ERROR`` is set
   * - ``lockstep_false_alarm``, ``lockstep_flip``
     - the no-false-alarm figure (at least 2,000,000 compared cycles, counted from the first
       reset edge on) and the within-two-cycles figure (at least 10,000 flips)

Not done in this release's tests: the planted faults of the specification's verification plan
(result flop stuck, field difference stuck, rail stuck, each in a copy of the RTL); the mutant
table stands in for faults of that kind only where its draw reached them. ``kl_compare_inv``,
``kl_unit_a`` and ``kl_unit_b`` have no unit test of their own; they are tested in the block.

Cover points
============

Each cover point of the bound checkers, the test named beside it hits it (counted per test by
``make coverage-kite_lockstep``).

.. list-table::
   :header-rows: 1

   * - cover point
     - meaning
     - test that hits it
   * - ``c_lockstep_real_event``
     - a real event
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_lockstep_inj_event``
     - an injected event
     - ``lockstep_directed_selftest``, ``lockstep_selftest``
   * - ``c_lockstep_equal_write``
     - an armed cycle in which both cores write and every field is equal
     - ``lockstep_false_alarm``, ``lockstep_directed_compare``
   * - ``c_lockstep_diff_req``
     - an armed, enabled, qualified difference of the request
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_lockstep_diff_addr``
     - the same, of the address
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_lockstep_diff_we``
     - the same, of the byte enables
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_lockstep_diff_wdata``
     - the same, of the write data
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_lockstep_diff_aux``
     - the same, of the auxiliary outputs
     - ``lockstep_directed_compare``, ``lockstep_flip``
   * - ``c_regs_cmp_fault_only_a``
     - a comparator fault after a self-test of unit A only
     - ``lockstep_single_unit_selftest``, ``lockstep_boot_selftest``
   * - ``c_regs_cmp_fault_only_b``
     - a comparator fault after a self-test of unit B only
     - ``lockstep_single_unit_selftest``, ``lockstep_boot_selftest``
   * - ``c_regs_cmp_fault_error``
     - a comparator fault that sets ``STATUS.ERROR``
     - ``lockstep_single_unit_selftest``, ``lockstep_boot_selftest``
   * - ``c_regs_pair_equal``
     - the two-rail pair equal
     - ``lockstep_boot_selftest``, ``lockstep_flip``
   * - ``c_regs_pair_cleared``
     - the pair complementary again after a clearing write
     - ``lockstep_boot_selftest``, ``lockstep_flip``
   * - ``c_regs_count_saturated``
     - ``COUNT`` at its maximum
     - ``lockstep_count_saturation``

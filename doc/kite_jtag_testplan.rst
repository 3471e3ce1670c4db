=====================================
kite-jtag JTAG loader: test plan
=====================================

.. contents::
   :local:
   :depth: 1

What is tested where
====================

The plan follows *kite-jtag JTAG loader: specification*, section "Verification".

.. list-table::
   :header-rows: 1

   * - level
     - what it shows
     - make target
   * - TAP unit test (``tests/kite_jtag/tap_unit.cpp``)
     - every arc of the controller table from every state, five TMS-high edges from a random
       state, a long random walk, the asynchronous reset
     - ``make test-kite_jtag``
   * - block harness (``tests/kite_jtag/``, bring-up port model)
     - the reference model beside the design, TDO, ``tdo_oe``, the master port, ``busy`` and
       ``core_rst_req`` compared on every edge, ``sys_status`` driven at random in every test;
       transaction checks of every access at the port's log; builds at the default
       parameters, at ``ADDR_W`` 16 with ``SYS_STATUS_W`` 1 and another ``IDCODE``, and at
       ``SYS_STATUS_W`` 8
     - ``make test-kite_jtag``
   * - with the guard (``jtag_guard_top``)
     - GCD loaded and run, the guard's registers and frozen trace read, loads under full core
       load, the core held by ``core_rst_req``, resets swept over the master states with the
       core running
     - ``make test-kite_jtag``
   * - bound checkers (``rtl/kite_jtag/sva/``)
     - handshakes and invariants of every unit, and the concurrent twins of the formal
       properties, in every simulation
     - ``make test-kite_jtag``
   * - formal (``formal/kite_jtag/``)
     - the properties of the verification plan, unbounded, with a cover run each;
       ``formal/kite_jtag/proofs.txt`` maps property, task and twin
     - ``make formal-kite_jtag``
   * - coverage
     - lines and branches of ``rtl/kite_jtag/``, and the cover points below
     - ``make coverage-kite_jtag``

Release 1.0 tests
=================

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``sysctl_set_clear_r4``, ``_r5``, ``_r8``, ``_rand``
     - 60 SYSCTL scans with every combination of the two bits (all ones among them) and random
       ignored bits, ACCESS reads between them: the capture shows the request, ``core_rst_req``
       equals the request at the clk edge before at every edge (latency more than 1 and at
       most 2 clk periods), the reads are untouched
   * - ``sysctl_trst_held_r4``, ``_rand``
     - TRST* with TCK stopped and with TCK running while the core is held and a write is in
       flight: the request and ``core_rst_req`` clear within the latency table, ``tap_reset``
       sets, the access reads NONE and was written at most once
   * - ``sysctl_tlr_held_r4``, ``_rand``
     - the same with Test-Logic-Reset by five TMS-high edges
   * - ``sysctl_rst_sweep``
     - ``rst`` pulses met in every master state, with the request held and with it clear:
       ``core_rst_req`` never changes
   * - ``sysctl_into_rst``
     - ``rst`` driven from ``core_rst_req``: the clk side stays in reset, no access reaches the
       port; clearing the request releases it through 16 cycles of FLUSH and RESYNC, the
       waiting access is LOST, the next one DONE
   * - ``sys_status_r4``, ``_rand``
     - ``sys_status`` changed from the clk domain and at tck edges: 240 SYSCTL and STATUS
       captures each equal the levels stable before rising edge *m* - 2 (*m* the capture
       edge), zero above ``SYS_STATUS_W`` (also run at ``SYS_STATUS_W`` 1 and 8)
   * - ``busy_timing_r4``, ``_rand``
     - ``busy`` rises at the edge that raises ``m_dbg_req``, is high with it and after every
       ``rst`` edge, and returns low
   * - ``stream_no_template_r4``, ``_rand``
     - a STREAM Update with no template since the TAP reset (after the first TRST*, after
       TRST* and after Test-Logic-Reset that follow an ACCESS write) launches nothing and
       sets no flag
   * - ``jtag_param_kite_jtag_SYS_STATUS_W_out_of_range``
     - ``SYS_STATUS_W`` 0 and 9 stop elaboration with the rule's name
   * - ``guard_gcd_core_reset``
     - with the guard: the core's reset is ``rst`` or ``core_rst_req``; the host sets the
       request while ``rst`` holds the system, loads GCD, reads the core held (bit 0, alone)
       in SYSCTL and STATUS, clears the request; the results match ``std::gcd``
   * - ``guard_rst_sweep``, ``guard_trst_sweep``
     - with the guard and the core running: ``rst`` or TRST* in every master state, at
       every cycle of FLUSH, RESYNC, IDLE, ISSUE and WAIT_RESP and the first twelve of ACK
       and LOST (FLUSH, RESYNC and LOST after a first ``rst`` in WAIT_RESP), TCK stopped and
       running; the guard's bring-up accepts and memory writes show the launched write at most
       once (once where the reset table says performed, never where it says none), the next
       write once, nothing else; the host sees LOST, DONE or ``tap_reset`` as the table says
   * - ``guard_tlr_sweep``
     - the same with Test-Logic-Reset 0 to 29 TCKs after the launch, zero-wait and slow RAM

Cover points
============

Each cover point of the bound checkers, and the tests whose coverage data shows it hit
(per-test counts of ``make test-kite_jtag`` built with coverage).

.. list-table::
   :header-rows: 1

   * - checker
     - cover point
     - meaning
     - hit by
   * - ``kj_tap_ctrl_sva``
     - ``c_tap_tlr_by_tms``
     - Test-Logic-Reset entered from Select-IR-Scan with tap_rst low
     - ``tlr_mid_access_r4``, ``sysctl_tlr_held_r4``
   * - ``kj_tap_ctrl_sva``
     - ``c_tap_exit2_dr_shift``
     - Exit2-DR to Shift-DR (a scan resumed after Pause-DR)
     - ``sys_status_r4``, ``tap_walk_r4``
   * - ``kj_tap_ctrl_sva``
     - ``c_tap_exit2_ir_shift``
     - Exit2-IR to Shift-IR
     - ``tap_walk_r4``
   * - ``kj_tap_ctrl_sva``
     - ``c_tap_update_dr_select``
     - Update-DR straight to Select-DR-Scan
     - ``stream_load_r4``, ``overrun_stream``
   * - ``kj_ir_sva``
     - ``c_ir_unlisted_code``
     - Update-IR loads a code that is not listed
     - ``bypass_all_codes``
   * - ``kj_ir_sva``
     - ``c_ir_update_sysctl``
     - Update-IR loads SYSCTL
     - ``sysctl_set_clear_r4``, ``sys_status_r4``
   * - ``kj_dr_sva``
     - ``c_dr_capture_idcode``
     - Capture-DR with IDCODE selected
     - ``idcode_random_state``
   * - ``kj_dr_sva``
     - ``c_dr_capture_access``
     - Capture-DR with ACCESS selected
     - ``access_basic_r4``
   * - ``kj_dr_sva``
     - ``c_dr_capture_stream``
     - Capture-DR with STREAM selected
     - ``stream_load_r4``
   * - ``kj_dr_sva``
     - ``c_dr_capture_status``
     - Capture-DR with STATUS selected
     - ``sys_status_r4``, ``access_basic_r4``
   * - ``kj_dr_sva``
     - ``c_dr_capture_sysctl``
     - Capture-DR with SYSCTL selected
     - ``sysctl_set_clear_r4``, ``sys_status_r4``
   * - ``kj_dr_sva``
     - ``c_dr_capture_bypass``
     - Capture-DR with BYPASS selected
     - ``bypass``
   * - ``kj_clk_master_sva``
     - ``c_mst_grant_wait``
     - m_dbg_req high and not granted
     - ``access_basic_r4``
   * - ``kj_clk_master_sva``
     - ``c_mst_ack``
     - ack rises
     - ``access_basic_r4``
   * - ``kj_clk_master_sva``
     - ``c_mst_non_okay``
     - a response with a code other than OKAY is loaded
     - ``access_basic_r4``
   * - ``kj_clk_master_sva``
     - ``c_mst_lost``
     - lost rises (RESYNC found a request)
     - ``rst_in_wait_r4``, ``sysctl_into_rst``
   * - ``kj_clk_master_sva``
     - ``c_mst_abandoned``
     - WAIT_RESP returns to IDLE at a response without raising ack
     - ``trst_mid_access_r4``, ``sysctl_trst_held_r4``
   * - ``kj_clk_master_sva``
     - ``c_mst_rst_issue``
     - rst in ISSUE
     - ``rst_in_issue_r4``, ``sysctl_rst_sweep``
   * - ``kj_clk_master_sva``
     - ``c_mst_rst_wait_resp``
     - rst in WAIT_RESP
     - ``rst_in_wait_r4``, ``sysctl_rst_sweep``
   * - ``kj_clk_master_sva``
     - ``c_mst_rst_ack``
     - rst in ACK
     - ``rst_in_ack_r4``, ``sysctl_rst_sweep``
   * - ``kj_clk_master_sva``
     - ``c_mst_busy_fall``
     - busy falls
     - ``busy_timing_r4``
   * - ``kj_sysctl_sva``
     - ``c_core_reset_set``
     - the request rises at an Update-DR
     - ``sysctl_set_clear_r4``
   * - ``kj_sysctl_sva``
     - ``c_core_reset_clear``
     - the request falls at an Update-DR
     - ``sysctl_set_clear_r4``, ``sysctl_into_rst``
   * - ``kj_sysctl_sva``
     - ``c_core_reset_both_ignored``
     - an Update-DR of SYSCTL with both bits set while the request is held
     - ``sysctl_set_clear_r4``
   * - ``kj_sysctl_sva``
     - ``c_core_reset_tap_clear``
     - the request falls at a TAP reset
     - ``sysctl_trst_held_r4``, ``sysctl_tlr_held_r4``
   * - ``kite_jtag_sva``
     - ``c_xing_done``
     - req_level falls with ack_sync high
     - ``access_basic_r4``
   * - ``kite_jtag_sva``
     - ``c_xing_lost_taken``
     - req_level falls with lost_sync high and ack_sync low
     - ``rst_in_wait_r4``, ``sysctl_into_rst``
   * - ``kite_jtag_sva``
     - ``c_xing_tap_reset_in_flight``
     - a TAP reset lowers req_level
     - ``tlr_mid_access_r4``, ``sysctl_trst_held_r4``
   * - ``kite_jtag_sva``
     - ``c_core_reset_through_rst``
     - rst high while core_rst_req is high
     - ``sysctl_rst_sweep``, ``sysctl_into_rst``
   * - ``kite_jtag_sva``
     - ``c_core_reset_with_access``
     - m_dbg_req high while core_rst_req is high
     - ``sysctl_set_clear_r4``, ``sysctl_trst_held_r4``
   * - ``kite_jtag_sva``
     - ``c_sys_status_change``
     - a synchronized sys_status bit changes
     - ``sys_status_r4``, ``sys_status_rand``

Coverage
========

Lines and branches of ``rtl/kite_jtag/*.v`` over the block builds' tests: 279 of 280 lines
and 294 of 294 branches. The one line not hit is the default arm of the controller's
complete case (all sixteen state codes are listed); it is excluded with that reason in
``tests/kite_jtag/coverage_exclusions.txt``. These figures and the hits of the cover-point
table count the runs of the three block builds only (Verilator line, branch and
cover-property counts of each run, merged); the runs of the guard build are not in them.
``make coverage-kite_jtag`` measures them.

Limits of the plan
==================

* Test-Logic-Reset falls at least three TCKs after a launch, when the guard has long
  granted: the guard sweep meets ISSUE and RESYNC with ``rst`` and TRST* only.
* The formal cover run of the whole block frees the TAP state, the instruction and the data
  shift register; that the crossing's cover points are reached through real scans is shown
  by the tests above.
* No simulation produces a metastable synchronizer flop (the one-cycle-later cases of the
  specification's latency tables).

=====================================
kite-jtag JTAG loader: specification
=====================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-jtag connects a JTAG probe to the guard's bring-up port. It is a debug
test access port (TAP): the IEEE 1149.1 sixteen-state controller, a 5-bit
instruction register and six data registers, through which a host reads and
writes any word the bring-up port reaches (RAM, the guard's register window)
and streams a program into RAM at one word per short scan.

Beside the bring-up path the TAP gives a host what a debug module gives: a
core-reset request (``core_rst_req``, a system-reset request for the core
alone, held until the host clears it) so that a program is loaded with the
core held and then released, and the system's status levels (``sys_status``:
in the subsystem the core held in reset, the guard's fault, its frozen trace,
the lockstep error) read with no memory access.

It is not a boundary-scan TAP: there is no boundary register, no EXTEST or
SAMPLE, and no compliance claim. Only the controller, the instruction-register
capture value, BYPASS, IDCODE and the TDO timing follow the standard.

The master port ``m_dbg_*`` has exactly the guard's bring-up protocol, seen
from the master side (*kite-guard memory-port guard: specification*, section
"Bring-up port"): a request held until grant, one access outstanding, and one
response strobe per request with data and a 2-bit code (OKAY 0, DECODE 1,
BLOCKED 2, TIMEOUT 3).

The block has two clock domains. The TAP runs on ``tck``, asynchronous to
``clk`` and at most a quarter of its frequency; the master port runs on
``clk``. An access crosses as a request held stable in ``tck``-domain registers
and announced by a four-phase level handshake through two-flop synchronizers;
the response comes back held stable in ``clk``-domain registers.

Block diagram
=============

::

        tck domain (tap_rst: TRST* or Test-Logic-Reset)          |           clk domain (rst)
                                                                  |
   trst_n -> kj_reset_sync --> tap_rst (async assert, release     |
              (2 flops, tck)   at the 2nd rising tck edge)        |
                                                                  |
   tms ---> kj_tap_ctrl (state, posedge)                          |
               | state decodes                                    |
   tdi ---> kj_ir (shift posedge, instruction negedge)            |
   tdi ---> kj_dr (BYPASS, IDCODE, ACCESS, STREAM, STATUS, SYSCTL |
               |   capture and shift on posedge)                  |
               | dr_value               ^ cap_access/stream/status|
               v                        |                         |
           kj_tck_req (negedge): request holder, STREAM address,  |
               STATUS flags and count, last response              |
               |                                                  |
               | req_level --------------------------------------(1)--> kj_sync2 ---> req_sync --+
               | req_addr, req_we, req_wdata (held) -------------(2)------------------------+   |
               |                                                  |                          v   v
               |                                                  |   kj_clk_master (FSM, m_dbg_* registers,
               |                                                  |     response registers)  --> m_dbg_req/addr/we/wdata
               | ack_sync <-- kj_tck_sync2 <---------------------(3)-- ack                       <-- m_dbg_grant
               | lost_sync <- kj_tck_sync2 <---------------------(4)-- lost                      <-- m_dbg_rvalid/rdata/rresp
               | resp_rdata, resp_code (held) <------------------(5)-- response registers
               v                                                  |                              --> busy
   tdo, tdo_oe <-- falling-edge flops in kite_jtag               |

The core-reset request and the system status cross outside the handshake
(groups 6 and 7 below); the diagram leaves them out:

::

   tck domain                                                |  clk domain
   kj_sysctl (negedge): core_reset --------------------------(6)--> kj_sync2_noreset --> core_rst_req
        ^ status_sync[i] <-- kj_tck_sync2 (one per bit) <-----(7)-- sys_status[i] (from the system)

Seven signal groups cross between the domains, and only these:

1. ``req_level``, one bit, through ``kj_sync2`` (two ``clk`` flops);
2. the request payload ``req_addr``, ``req_we``, ``req_wdata``: not
   synchronized, held stable by the ``tck`` side from before ``req_level``
   rises until the handshake has returned to idle, and sampled by the ``clk``
   side only after it has seen ``req_level`` high through its synchronizer;
3. ``ack``, one bit, through ``kj_tck_sync2`` (two ``tck`` flops): "the
   response registers hold the answer to the request you announce";
4. ``lost``, one bit, through its own ``kj_tck_sync2``: "the request you
   announce is lost" (raised only after a reset of the ``clk`` side, and
   carrying no data);
5. the response ``resp_rdata``, ``resp_code``: not synchronized, written by the
   ``clk`` side only at the edge that raises ``ack`` for a request it issued
   since its last reset, and sampled by the ``tck`` side only while it sees
   ``ack`` high through its synchronizer;
6. ``core_reset``, one bit from a falling-edge ``tck`` flop, through
   ``kj_sync2_noreset`` (two ``clk`` flops without a reset) to
   ``core_rst_req``;
7. ``sys_status``, ``SYS_STATUS_W`` independent levels from the system, each
   through its own ``kj_tck_sync2`` (two rising-edge ``tck`` flops). The bits
   are separate flags, not one value: a capture may show one bit's change a
   ``tck`` edge before another's.

No other signal passes between the domains. ``trst_n`` enters only through
``kj_reset_sync``.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal range
     - meaning
   * - ``IDCODE``
     - ``32'h44B4_A001``
     - any 32-bit value with bit 0 set
     - value captured by the IDCODE register (version 1.0, part ``0x4B4A``
       "KJ", manufacturer field zero: this is not a registered JEDEC code)
   * - ``ADDR_W``
     - 30
     - 12 .. 30
     - word-address width of ``m_dbg_addr``, the same as the guard's
       ``ADDR_W``
   * - ``SYS_STATUS_W``
     - 4
     - 1 .. 8
     - number of ``sys_status`` levels

A parameter outside its range stops elaboration in ``kite_jtag``: the check
instantiates a module that does not exist, named after the broken rule,
``kite_jtag_IDCODE_bit0_clear``, ``kite_jtag_ADDR_W_out_of_range`` or
``kite_jtag_SYS_STATUS_W_out_of_range``, so every tool stops with that name in
its message (the guard's style).

Version. The block's version is the IDCODE version field, bits 31:28, as
major (bits 31:30) and minor (bits 29:28): release 1.0 is ``4'b0100``, so the
default IDCODE is ``32'h44B4_A001``. An integrator who sets ``IDCODE`` to a
code of its own sets the version field too; the block has no other ID
register.

.. list-table:: IDCODE fields (default)
   :header-rows: 1

   * - bits
     - field
     - default
   * - 31:30
     - version, major
     - 1
   * - 29:28
     - version, minor
     - 0
   * - 27:12
     - part number
     - ``0x4B4A`` ("KJ")
   * - 11:1
     - manufacturer
     - 0 (not a JEDEC code)
   * - 0
     - fixed
     - 1

The address field of the ACCESS register is 30 bits whatever ``ADDR_W`` is, so
a host uses one register layout for every build; bits ``29:ADDR_W`` of a
shifted address are ignored and read back as zero.

Top-level ports
===============

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - domain
     - meaning
   * - ``tck``
     - in
     - 1
     - tck
     - test clock, at most ``clk``/4 (see "Clock crossing")
   * - ``tms``
     - in
     - 1
     - tck
     - test mode select, sampled on the rising edge of ``tck``
   * - ``tdi``
     - in
     - 1
     - tck
     - test data in, sampled on the rising edge of ``tck``
   * - ``tdo``
     - out
     - 1
     - tck
     - test data out, from a flop on the falling edge of ``tck``; zero
       whenever ``tdo_oe`` is low
   * - ``tdo_oe``
     - out
     - 1
     - tck
     - output enable of the TDO pad, from a falling-edge flop: high from the
       falling edge in Shift-IR or Shift-DR to the falling edge in the
       following Exit1 state
   * - ``trst_n``
     - in
     - 1
     - async
     - TAP reset, active low; asserts asynchronously, releases synchronously
       to ``tck``; must be low at power-up (section "Reset")
   * - ``sys_status``
     - in
     - ``SYS_STATUS_W``
     - async
     - status levels from the system (from the ``clk`` domain or anywhere),
       synchronized into ``tck`` inside the block and read in SYSCTL and
       STATUS; in the subsystem {lockstep error, guard ``trace_frozen``,
       guard ``fault``, core held in reset}, bit 0 the core in reset
   * - ``clk``
     - in
     - 1
     - clk
     - system clock, 50 MHz
   * - ``rst``
     - in
     - 1
     - clk
     - synchronous reset of the ``clk`` side, active high
   * - ``m_dbg_req``
     - out
     - 1
     - clk
     - bring-up request, registered, held until ``m_dbg_grant``
   * - ``m_dbg_addr``
     - out
     - ``ADDR_W``
     - clk
     - word address, registered, stable while ``m_dbg_req`` is high
   * - ``m_dbg_we``
     - out
     - 4
     - clk
     - byte enables, ``0000`` for a read; registered
   * - ``m_dbg_wdata``
     - out
     - 32
     - clk
     - write data; registered
   * - ``m_dbg_grant``
     - in
     - 1
     - clk
     - the request is accepted at the edge ending this cycle
   * - ``m_dbg_rvalid``
     - in
     - 1
     - clk
     - one-cycle response strobe
   * - ``m_dbg_rdata``
     - in
     - 32
     - clk
     - response data (read data of an OKAY read, else zero)
   * - ``m_dbg_rresp``
     - in
     - 2
     - clk
     - response code: OKAY 0, DECODE 1, BLOCKED 2, TIMEOUT 3
   * - ``busy``
     - out
     - 1
     - clk
     - registered: high while the ``clk`` side is not idle (leaving reset,
       issuing, waiting for a response, or holding a response for the ``tck``
       side); a system may use it, in any domain, to keep a clock request or
       a low-power mode off
   * - ``core_rst_req``
     - out
     - 1
     - clk
     - registered level: the host's core-reset request (section "SYSCTL"),
       high to hold the core in reset; unaffected by ``rst``

``m_dbg_addr``, ``m_dbg_we`` and ``m_dbg_wdata`` keep the last request's
values while ``m_dbg_req`` is low; they are data registers without reset and
carry no meaning then.

``busy`` comes from its own flop, loaded at every ``clk`` edge with "the next
master state is not IDLE" (and set by ``rst``): it changes at the same edge as
the master's state, so it rises at the edge that raises ``m_dbg_req`` (2 to 4
*C* after a launch) and falls at the edge at which the master returns to IDLE;
no cycle is added, and no decode of several flops reaches the port.

Master-port protocol
--------------------

The ``clk`` side issues at most one request at a time and never a second one
before the first has been answered:

* ``m_dbg_req`` rises with a new address, enables and data, and stays high
  with them unchanged until the cycle in which ``m_dbg_grant`` is high; it is
  low from the edge ending that cycle;
* the response is the first cycle with ``m_dbg_rvalid`` high *after* the
  grant edge; an ``m_dbg_rvalid`` in the grant cycle itself or in a cycle with
  no granted request waiting (after a reset of the ``clk`` side) belongs to an
  older access and is ignored;
* ``m_dbg_req`` is low in every cycle that follows a reset edge, until the
  master has left reset (section "Reset"). A reset of the ``clk`` side while
  a request is not yet granted withdraws it: the slave has not accepted it, so
  no access happens. This is the only way ``m_dbg_req`` falls without a grant;
  in a system ``rst`` of the loader is the guard's ``rst``, and the guard's own
  reset clears its accept slot at the same edge.

The TAP
=======

Controller
----------

``kj_tap_ctrl`` is the IEEE 1149.1 controller: sixteen states, advanced on the
rising edge of ``tck`` by ``tms``, reset asynchronously to Test-Logic-Reset by
``tap_rst``. Five rising edges with ``tms`` high reach Test-Logic-Reset from
any state. State register encodings (``KJ_TAP_*`` in the shared header) are the
customary ones of the standard's state-assignment example:

.. list-table::
   :header-rows: 1

   * - state
     - code
     - next, ``tms`` = 0
     - next, ``tms`` = 1
   * - Test-Logic-Reset
     - ``4'hF``
     - Run-Test/Idle
     - Test-Logic-Reset
   * - Run-Test/Idle
     - ``4'hC``
     - Run-Test/Idle
     - Select-DR-Scan
   * - Select-DR-Scan
     - ``4'h7``
     - Capture-DR
     - Select-IR-Scan
   * - Capture-DR
     - ``4'h6``
     - Shift-DR
     - Exit1-DR
   * - Shift-DR
     - ``4'h2``
     - Shift-DR
     - Exit1-DR
   * - Exit1-DR
     - ``4'h1``
     - Pause-DR
     - Update-DR
   * - Pause-DR
     - ``4'h3``
     - Pause-DR
     - Exit2-DR
   * - Exit2-DR
     - ``4'h0``
     - Shift-DR
     - Update-DR
   * - Update-DR
     - ``4'h5``
     - Run-Test/Idle
     - Select-DR-Scan
   * - Select-IR-Scan
     - ``4'h4``
     - Capture-IR
     - Test-Logic-Reset
   * - Capture-IR
     - ``4'hE``
     - Shift-IR
     - Exit1-IR
   * - Shift-IR
     - ``4'hA``
     - Shift-IR
     - Exit1-IR
   * - Exit1-IR
     - ``4'h9``
     - Pause-IR
     - Update-IR
   * - Pause-IR
     - ``4'hB``
     - Pause-IR
     - Exit2-IR
   * - Exit2-IR
     - ``4'h8``
     - Shift-IR
     - Update-IR
   * - Update-IR
     - ``4'hD``
     - Run-Test/Idle
     - Select-DR-Scan

Edges, as in the standard: Capture and Shift act on the rising edge of ``tck``
that leaves the Capture or Shift state; Update acts on the falling edge of
``tck`` in the Update state; TDO and ``tdo_oe`` change only on falling edges.

Instruction register
--------------------

5 bits. Capture-IR loads ``5'b00001`` (the standard's ``...01`` in the two low
bits, zeros above). Shift-IR shifts toward TDO, least significant bit first
(TDI enters bit 4, bit 0 drives TDO). The instruction is loaded from the shift
register on the falling edge in Update-IR, and set to IDCODE on every falling
edge in Test-Logic-Reset and asynchronously by ``tap_rst``.

.. list-table:: Instructions
   :header-rows: 1

   * - instruction
     - code
     - data register
     - length
   * - IDCODE
     - ``5'b00001``
     - IDCODE
     - 32
   * - ACCESS
     - ``5'b01000``
     - ACCESS
     - 68
   * - STREAM
     - ``5'b01001``
     - STREAM
     - 38
   * - STATUS
     - ``5'b01010``
     - STATUS
     - 32
   * - SYSCTL
     - ``5'b01011``
     - SYSCTL
     - 16
   * - BYPASS
     - ``5'b11111`` and every other code, ``5'b00000`` included
     - BYPASS
     - 1

TDO
---

On every falling edge of ``tck``: in Shift-IR ``tdo`` takes bit 0 of the
instruction shift register, in Shift-DR bit 0 of the selected data register,
and ``tdo_oe`` is high; in every other state both are zero. ``tap_rst`` clears
both flops. A host samples TDO on the rising edge, so the first bit of a scan is
the captured bit 0 and the last is bit *L*-1 of a register of length *L*.

Data registers
==============

Every data register shifts least significant bit first: on each rising edge in
Shift-DR, TDI enters bit *L*-1 and bit 0 leaves on TDO. Capture-DR loads the
value listed below; Update-DR acts on what was shifted in. A scan that leaves
Shift-DR early or late shifts fewer or more bits; Update acts on the register
as it then stands.

BYPASS and IDCODE
-----------------

BYPASS: one bit, captures 0; TDO shows TDI delayed by one ``tck``. IDCODE: 32
bits, captures the ``IDCODE`` parameter; Update does nothing for either.

Capture status
--------------

ACCESS and STREAM capture the same 6-bit status of the *previous access*, the
last one launched since the TAP reset (a refused Update launches nothing and
does not change it):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     - ``state``
     - NONE 0: no access launched since the TAP reset; DONE 1: answered by
       the bring-up port; BUSY 2: in flight, no response yet; LOST 3: answered
       as lost by a reset of the ``clk`` side (section "Reset")
   * - 3:2
     - ``resp``
     - response code of a DONE access; zero otherwise
   * - 4
     - ``overrun``
     - the STATUS overrun flag
   * - 5
     - ``error``
     - the STATUS error flag

ACCESS (68 bits)
----------------

.. list-table::
   :header-rows: 1

   * - bits
     - shifted in (Update)
     - captured
   * - 1:0
     - ``op``: 0 none, 1 read, 2 write, 3 none
     - ``state``
   * - 5:2
     - ``we``: byte enables of a write
     - ``resp``, ``overrun``, ``error``
   * - 35:6
     - ``addr``: word address (bits ``29:ADDR_W`` ignored)
     - address of the previous access (zero-extended; zero while ``state``
       is NONE)
   * - 67:36
     - ``wdata``: write data
     - response data of the previous access while ``state`` is DONE; zero
       otherwise

Update-DR with ``op`` read or write launches one access: a read sends enables
``0000`` (the ``we`` field is ignored), a write sends the ``we`` field
unchanged (``0000`` is then a read for the bring-up port). Update-DR with
``op`` none launches nothing: a host polls the previous access this way. The
access's direction, enables and address become the STREAM template.

STREAM (38 bits)
----------------

.. list-table::
   :header-rows: 1

   * - bits
     - shifted in (Update)
     - captured
   * - 5:0
     - ignored (shift zeros)
     - capture status
   * - 37:6
     - ``wdata``: write data of the next word
     - response data of the previous access while ``state`` is DONE; zero
       otherwise

Update-DR launches the next access of the template: the address of the
previous access plus one (modulo 2\ :sup:`ADDR_W`), the direction and
enables of the last launched ACCESS, and for a write the shifted ``wdata``
(for a read the shifted data goes out on ``m_dbg_wdata`` and is ignored by the
port). With no template since the TAP reset (no ACCESS read or write launched)
it launches nothing and sets no flag.

A STREAM load is one ACCESS that writes the first word, then one STREAM scan per
further word; a read-back is one ACCESS read of the first word, then one STREAM
scan per further word, each returning the word the previous scan launched, and
a last ACCESS with ``op`` none (or a STREAM scan whose extra read is ignored) to
collect the final word.

Capture-DR of STREAM while the previous access is BUSY is an overrun (below):
a stream has no way to poll, so a capture that would lose the previous
access's status or read data stops the stream instead.

STATUS (32 bits)
----------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - access
     - meaning
   * - 0
     - ``overrun``
     - W1C
     - sticky: an access was dropped or a STREAM capture found the previous
       access in flight
   * - 1
     - ``error``
     - W1C
     - sticky: a DONE response had a code other than OKAY
   * - 3:2
     - ``error_code``
     - RO
     - code of the last non-OKAY response; zero while ``error`` is clear;
       cleared with ``error``
   * - 4
     - ``lost``
     - W1C
     - sticky: an access was answered LOST
   * - 5
     - ``tap_reset``
     - W1C
     - set by every TAP reset (TRST* or Test-Logic-Reset); every access the
       host had not seen DONE before it is lost
   * - 6
     - ``busy``
     - RO
     - an access is in flight (``tck`` view, below)
   * - 7
     - ``count_clear``
     - W1
     - write 1 to clear ``count``; reads 0
   * - 23:8
     - ``count``
     - RO
     - DONE responses since the TAP reset or the last clear, modulo 65,536
       (it wraps, so a host checks a load of any length against its own count)
   * - 31:24
     - ``sys_status``
     - RO
     - the synchronized ``sys_status`` levels (section "SYSCTL"), zero above
       ``SYS_STATUS_W``

A STATUS scan clears: Update-DR of STATUS clears each W1C flag whose bit was
shifted in as 1, and ``count`` if bit 7 was 1; bits shifted in as 0 change
nothing, so a scan of zeros only reads. An event at the same falling edge as
the clear wins: a flag set by it stays set, and a response counted at that
edge makes the count 1.

SYSCTL (16 bits): core-reset request and system status
-------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - shifted in (Update)
     - captured
   * - 0
     - ``core_reset_set``: 1 sets the request
     - ``core_reset``: the request as the ``tck`` side holds it
   * - 1
     - ``core_reset_clear``: 1 clears the request
     - zero
   * - 7:2
     - ignored (shift zeros)
     - zero
   * - 15:8
     - ignored (shift zeros)
     - ``sys_status``, synchronized, zero above ``SYS_STATUS_W``

Update-DR of SYSCTL acts on the two low bits, and on nothing else:

.. list-table::
   :header-rows: 1

   * - ``core_reset_clear``, ``core_reset_set``
     - request after the Update
   * - 0, 0
     - unchanged (a scan of zeros only reads)
   * - 0, 1
     - set
   * - 1, 0
     - cleared
   * - 1, 1
     - unchanged: a disconnected TDI, pulled up as IEEE 1149.1 asks, shifts
       all ones, and must neither hold nor release the core

The request is a falling-edge ``tck`` flop in ``kj_sysctl``, written only at
an Update-DR of SYSCTL and cleared by every TAP reset (TRST* asynchronously,
and each falling edge in Test-Logic-Reset). It is independent of the access
path: no overrun, refusal or access state changes it, and it changes none of
them. It leaves the block as ``core_rst_req`` through ``kj_sync2_noreset``
(section "Core-reset request"), so a host that sets it, loads a program
through ACCESS and STREAM and clears it has run the program from reset.

A host reads back whether the request has taken effect from the system's
status: in the subsystem ``sys_status`` bit 0 is the core held in reset, and
it is in both SYSCTL and STATUS, so the same scan that ends a load shows it.

Core-reset request
------------------

Rule: ``rst`` never changes ``core_rst_req``. The two ``clk`` flops that
carry the request have no reset at all; at every ``clk`` edge, ``rst`` high or
low, they shift the ``tck`` side's request along. Their value is the TAP
reset's: the TAP reset clears the source, and two ``clk`` edges later the
flops show it. So:

* a system that wires ``core_rst_req`` into the core's reset, and into nothing
  else, holds the core for exactly as long as the host asks;
* a system reset (``rst``) while the core is held neither releases the core
  nor disturbs the request; the ``clk`` side of the loader restarts through
  FLUSH and RESYNC (section "Reset") while ``core_rst_req`` stays high;
* even a system that also drives ``rst`` from ``core_rst_req`` stays held
  until the host clears the request, and then leaves reset: the request's
  path passes through no flop that ``rst`` resets.

A TAP reset releases the core. Test-Logic-Reset is the state in which the
test logic leaves the system to run normally (IEEE 1149.1), and it is where
the TAP goes at power-up, when a probe asserts TRST* on detach, or when TMS
floats high with TCK running: in each of these a held core must run. A host
that holds the core therefore never passes through Test-Logic-Reset until it
means to release it.

.. list-table:: Latency of ``core_rst_req`` (*C* the ``clk`` period)
   :header-rows: 1

   * - event
     - ``core_rst_req`` follows
   * - Update-DR of SYSCTL (set or clear), falling ``tck`` edge
     - at the second ``clk`` edge after that falling edge (the third if the
       first flop goes metastable): more than 1 *C*, at most 2 *C* plus the
       crossing delay (3 *C* plus it if metastable; the delay is bounded to
       half a *C*, section "Timing and implementation")
   * - TRST* low (no ``tck`` needed)
     - as above, counted from ``trst_n`` falling (plus the reset's own
       propagation through ``kj_reset_sync``)
   * - Test-Logic-Reset
     - as above, counted from the first falling ``tck`` edge in
       Test-Logic-Reset
   * - ``rst``
     - no effect

Power-up. The ``clk`` flops start unknown and show the ``tck`` side's request
from the second ``clk`` edge on; the ``tck`` side's request is defined from
the first TAP reset. IEEE 1149.1 asks for a TAP reset at power-up, and this
block needs one: ``trst_n`` must be low at power-up, asserted at least two
``clk`` cycles before ``rst`` is released (for example TRST* driven low by the
power-on reset as well as by the probe), so that ``core_rst_req`` is known
when the system leaves reset. A board that ties TRST* high and has no probe
attached would leave the request unknown, possibly holding the core for ever;
five TCKs with TMS high reach Test-Logic-Reset too, but no TCK runs without a
probe. A system whose core reset is "``rst`` or ``core_rst_req``" is held by
``rst`` in the meantime.

System status
-------------

Each ``sys_status`` bit passes through its own ``kj_tck_sync2`` (rising
``tck`` edges, cleared by the TAP reset). A level that is stable before a rising
``tck`` edge *k* is in the synchronizer's output after edge *k* + 1 and is
captured by a Capture-DR of SYSCTL or STATUS at edge *k* + 2 or later (*k* +
3 if the first flop goes metastable). With TCK stopped the synchronizers stop
too; the first captures after a restart may show levels up to two edges old.
A level that pulses between captures may be missed: ``sys_status`` carries
levels (sticky ones, in the subsystem, except the core-in-reset bit), not
events.

Request holder and events
=========================

``kj_tck_req`` holds the request, the STREAM template, the last response and the
STATUS flags. It acts on the falling edge of ``tck`` (like the standard's Update
registers), in this order on each edge:

1. *TAP reset*: ``tap_rst`` (asynchronous) or the controller in
   Test-Logic-Reset: ``req_level`` low, ``state`` NONE, template none, all
   flags clear except ``tap_reset`` set, count zero. Nothing else happens on
   that edge.
2. *Response*: if ``req_level`` and ``ack_sync`` are both high, the response is
   taken: ``req_level`` falls, ``state`` becomes DONE with ``resp_code`` and
   ``resp_rdata``, ``count`` increments, and a non-OKAY code sets ``error`` and
   ``error_code``. Otherwise, if ``req_level`` and ``lost_sync`` are both high,
   the access is taken as lost: ``req_level`` falls, ``state`` becomes LOST
   (code and data zero) and ``lost`` sets.
3. *STREAM capture*: in Capture-DR with instruction STREAM, if ``state`` is
   BUSY after step 2, ``overrun`` sets.
4. *Update*: in Update-DR, for STATUS the clears of the shifted value; for an
   ACCESS read or write, or a STREAM with a template, a *launch request*:

   * refused if ``overrun`` is set or the handshake is in flight; an in-flight
     refusal sets ``overrun``. A refused request launches nothing and changes
     neither the previous access nor the template;
   * otherwise launched: payload loaded, ``req_level`` rises, ``state`` BUSY.

*In flight* (the ``tck`` view, STATUS ``busy``): ``req_level``, ``ack_sync``
or ``lost_sync`` high, or an answer taken at the previous falling edge (a
one-cycle *answer-taken* flag, reset with the holder; see "Reset in
mid-access" for why). It lasts from the launch until the handshake has returned to
idle, about two ``tck`` cycles after the response has been taken. The STREAM
capture rule of step 3 looks at ``state`` BUSY, the shorter *pending* interval
from the launch to the taking of the response.

Overrun
-------

An Update that asks for an access while one is in flight drops that access: it
is not queued and never reaches the bus. The sticky ``overrun`` flag sets, and
from then on every launch request is refused until a STATUS scan clears the
flag. The access that was in flight completes normally and is reported as
usual. The same holds after a STREAM capture that found the previous access
BUSY: that access completes, the stream's next Update is refused. A host that
checks ``overrun`` and ``count`` once at the end of a load knows whether every
word went out.

Clock crossing
==============

Handshake
---------

Four-phase, levels only:

::

   tck side   req_level  ___/^^^^^^^^^^^^^^^^^^^^^^^^^\_________________
              payload    ===X held stable ...........................X== (next launch)
   clk side   req_sync   _____/^^^^^^^^^^^^^^^^^^^^^^^^^^^^\____________
              m_dbg_req  _______/^^^\_______________________________
              ack        ___________________/^^^^^^^^^^^^^^^^^^^^\_____
              response   ==================X held stable ...........
   tck side   ack_sync   _______________________/^^^^^^^^^^^^^^^^^^^^\__
                                                ^ response taken, req_level falls

* The ``tck`` side loads the payload and raises ``req_level`` on the same
  falling edge (the launch) and keeps both until it takes the response; it
  launches again only when ``ack_sync`` and ``lost_sync`` are low (not in
  flight).
* ``kj_clk_master`` (``clk`` side), in IDLE, sees ``req_sync`` high, copies the
  payload into the ``m_dbg_*`` registers and raises ``m_dbg_req`` at the same
  edge; after the grant it waits for the response, writes ``resp_rdata`` and
  ``resp_code`` (``m_dbg_rdata``, ``m_dbg_rresp``) and raises ``ack`` at the
  same edge; it lowers ``ack`` when it sees ``req_sync``
  low, and only then returns to IDLE.
* The ``tck`` side takes the response on the falling edge after ``ack_sync`` is
  high (step 2 above) and lowers ``req_level``.

Stability rules: the payload changes only at a launch, which happens only when
``req_level``, ``ack_sync`` and ``lost_sync`` are low (so the ``clk`` side is in
IDLE and not looking at it). The response registers are data registers without
reset and change only at the edge that raises ``ack`` for a request issued since
the last reset of the ``clk`` side. That request was launched while the ``tck``
side saw neither ``ack`` nor ``lost`` (so no old ``ack`` is in its
synchronizer), and ``ack`` has been low since, so the ``tck`` side is not
sampling them then. A reset of the ``clk`` side lowers ``ack`` but leaves the
registers as they are: a ``tck`` side whose synchronizer still shows the old
``ack`` takes the old, complete answer. A request the ``clk`` side cannot vouch
for after its reset is answered on the ``lost`` line, which carries no data, so
the response registers are never rewritten while the ``tck`` side may take
them.

Synchronizers and latency
-------------------------

``kj_sync2`` (``clk``) and ``kj_tck_sync2`` (``tck``, rising edge) are two flops
each. With the launch at time 0 on a falling ``tck`` edge, a ``clk`` period
*C* and a ``tck`` period *T* (at most *C*/4 in frequency):

.. list-table::
   :header-rows: 1

   * - step
     - latency
   * - ``req_level`` rise to ``m_dbg_req`` high
     - the third ``clk`` edge after the launch (the fourth if the first
       synchronizer flop goes metastable): 2 to 4 *C*
   * - ``m_dbg_req`` to ``ack`` high
     - *L* + 1 ``clk`` edges, where the port answers in cycle *L* counted
       from the first cycle of ``m_dbg_req`` (*L* = 3 for the guard under full
       core load with a zero-wait memory)
   * - ``ack`` rise to response taken
     - the falling edge after the second rising ``tck`` edge that sees
       ``ack`` (one more if metastable): 1.5 to 3.5 *T*
   * - return to idle (``req_level`` low to ``ack_sync`` low)
     - 2 to 4 *C* to lower ``ack``, then 2 to 3 *T*

Worst case, launch to ``ack`` high: 4 + *L* + 1 = *L* + 5 ``clk`` cycles, 8 for
the guard, plus the wire and logic delay of the two synchronizer inputs
(``req_level`` into the ``clk`` side, ``ack`` into the ``tck`` side), which the
constraints bound to half a ``clk`` period each (section "Timing and
implementation"): *L* + 6 cycles in all, 9 for the guard.

TCK limits: period at least 4 ``clk`` periods (12.5 MHz at ``clk`` = 50 MHz),
high and low times at least 2 ``clk`` periods each, any phase to ``clk``.

Reset
=====

Two reset domains:

* ``tck`` side: ``tap_rst`` from ``kj_reset_sync``. TRST* (``trst_n`` low)
  asserts it asynchronously: the controller goes to Test-Logic-Reset and every
  ``tck``-domain control flop resets without ``tck`` running, as IEEE 1149.1
  asks of a TAP reset. Its release is synchronous: ``tap_rst`` falls after the
  second rising ``tck`` edge with ``trst_n`` high (the third if ``trst_n`` rose
  close to an edge), so the controller stays in Test-Logic-Reset for those
  edges. This is the project's one asynchronous reset. Test-Logic-Reset itself
  resets the holder (step 1 above) and the instruction on its falling edges.
* ``clk`` side: ``rst``, synchronous, as in every other block. The ``clk``
  flops of the request synchronizer (``kj_sync2``) reset with it; the two
  flops of ``kj_sync2_noreset`` that carry the core-reset request do not, by
  the rule of section "Core-reset request".

What each reset does to the new outputs: a TAP reset clears the core-reset
request (``core_rst_req`` falls two to three ``clk`` edges later, section
"Core-reset request") and the ``sys_status`` synchronizers; ``rst`` sets
``busy`` (the master is in FLUSH) and leaves ``core_rst_req`` alone.

The data and instruction shift registers hold data only and have no reset:
Capture-DR and Capture-IR load them before a scan shifts them out.

Reset in mid-access
-------------------

No reset issues a bus access that no Update launched (phantom), and no access
is issued twice (replay). An access in flight at a reset is reported to the
host as lost.

``kj_clk_master`` states (``KJ_MST_*``): FLUSH, RESYNC, IDLE, ISSUE, WAIT_RESP,
ACK, LOST.

* After ``rst`` the master is in FLUSH for ``KJ_FLUSH_CYCLES`` = 16 cycles,
  with ``m_dbg_req``, ``ack`` and ``lost`` low. 16 cycles are more than the
  synchronizer depth on the ``clk`` side (3 cycles at most), so RESYNC then
  sees the level the ``tck`` side really drives.
* RESYNC, one cycle: ``req_sync`` high means a request is waiting whose fate
  the master has forgotten (it may have been issued, and even answered, before
  the reset): ``lost`` rises, without any bus access and without touching the
  response registers, and the master goes to LOST. ``req_sync`` low: IDLE.
* LOST: the master lowers ``lost`` when it sees ``req_sync`` low, and only then
  returns to IDLE. The ``tck`` side takes the access as lost, or, if its
  synchronizer still showed the ``ack`` that the reset lowered, takes the old
  answer that is still in the response registers (DONE); either way it lowers
  ``req_level`` once, and it launches nothing new until it sees both ``ack``
  and ``lost`` low. A TCK that runs slowly or stops at any point leaves this
  correct: the ``tck`` side acts on the levels only at its own edges.
* RESYNC may still see a request that the ``tck`` side has just answered (the
  ``clk`` side's view of ``req_level`` lags by up to 3.5 *C*), and then raises
  ``lost`` for a request that no longer waits. That pulse starts no earlier
  than the take at falling edge *f* and ends by *f* + 5 *C* (LOST lowers it as
  soon as ``req_sync`` shows the fall), 5.5 *C* at the first synchronizer flop
  with the constrained crossing delay. With TCK high and low times of at least
  2 *C*, only the first rising edge after *f* (at *f* + 2 *C* or later) can
  catch it, and the second (at *f* + 6 *C* or later) shows it as ``lost_sync``.
  The holder therefore counts the ``tck`` cycle after a take as in flight (the
  answer-taken flag): the earliest launch after a take is at the second falling
  edge, which sees such a pulse and waits for it to pass, so it can never
  answer the next access.
* A ``tck``-side reset lowers ``req_level`` at once. A master in ISSUE or
  WAIT_RESP that sees ``req_sync`` low marks the access abandoned: it still
  completes it (the request stays until granted, the response is taken) and
  then returns to IDLE without raising ``ack``. In ACK it lowers ``ack`` as
  usual. A ``tck``-side reset keeps ``req_level`` low for at least five
  ``tck`` cycles (the host needs them to reach the next Update), longer than
  the master needs to see it, so a later ``req_level`` high is always a new
  request.

.. list-table:: Outcome of an access in flight at a reset
   :header-rows: 1

   * - reset
     - master state at the reset
     - bus access
     - host sees
   * - ``rst``
     - IDLE (request not yet seen) or FLUSH
     - none
     - LOST
   * - ``rst``
     - ISSUE, not yet granted
     - none (request withdrawn)
     - LOST
   * - ``rst``
     - WAIT_RESP (granted)
     - performed once, response ignored
     - LOST
   * - ``rst``
     - ACK, response not yet taken
     - performed once
     - DONE if the ``tck`` side's synchronizer had caught ``ack`` (it then
       takes the unchanged response, however late), else LOST
   * - TRST* or Test-Logic-Reset
     - any
     - at most once (performed if the master had seen the request)
     - ``tap_reset`` set, ``state`` NONE: the access is lost

LOST and ``tap_reset`` both mean "performed at most once": the host rereads or
rewrites the word if it needs to know.

Throughput
==========

A STREAM scan from one Update-DR to the next passes Update-DR, *N* cycles of
Run-Test/Idle, Select-DR-Scan, Capture-DR, 38 cycles of Shift-DR and Exit1-DR:
42 + *N* ``tck`` cycles (with *N* = 0 the host goes from Update-DR straight to
Select-DR-Scan).

Rule: **a host inserts N = 2 Run-Test/Idle cycles after every Update-DR that
launches an access, before the next Capture-DR of STREAM**, for every TCK up
to ``clk``/4 (ACCESS and STATUS scans need none; a host polls ACCESS instead).

Derivation. The launch is the falling edge in Update-DR, at time 0. The next
STREAM capture is the rising edge leaving Capture-DR, at *t*\ :sub:`low` +
(*N* + 2) *T*, where *t*\ :sub:`low` is the remaining low time of that cycle;
the holder must have taken the response at the falling edge before it, which
needs ``ack`` at the first ``tck`` synchronizer flop before the rising edge at
*t*\ :sub:`low` + *N* *T* (two synchronizer edges, then a falling edge). It is
there at the latest *L* + 6 ``clk`` cycles after the launch (section
"Synchronizers and latency", with the synchronizer inputs' delays as the
constraints bound them). So the condition is

   (*L* + 6) *C* < *t*\ :sub:`low` + *N* *T*

With the guard's *L* = 3, *T* = 4 *C* and *t*\ :sub:`low` = 2 *C*: 9 *C* <
2 *C* + 4 *N* *C*, so *N* = 2 holds with one ``clk`` cycle (20 ns) of margin,
enough that the first ``tck`` synchronizer flop never sees ``ack`` change near
its edge, and *N* = 1 fails (9 *C* is not below 6 *C*). A port answering in
*L* = 4 meets the rule only when the synchronizer inputs' delays stay below
the bound by one ``clk`` cycle in total (the simulation has no such delay);
slower TCK only adds margin.

Words per second at TCK = 12.5 MHz with *N* = 2: 12.5 MHz / 44 = **284,090
words/s** (one 32-bit word every 3.52 us). With *N* = 0 at ``clk``/4, the
STREAM capture right after a STREAM launch always overruns, which the tests
use.

Units
=====

Every ``tck``-domain unit takes ``tck`` and the asynchronous reset ``tap_rst``
(active high). Widths: ``AW = ADDR_W``.

``kj_reset_sync``: ``tck``, ``trst_n``; output ``tap_rst``. Two rising-edge
flops, asynchronously set by ``trst_n`` low; ``tap_rst`` is high while
``trst_n`` is low and until the second rising edge after it rises.

``kj_tap_ctrl``: ``tck``, ``tap_rst``, ``tms``; outputs ``state`` [4] (encoding
above) and the decodes ``test_logic_reset``, ``capture_dr``, ``shift_dr``,
``update_dr``, ``capture_ir``, ``shift_ir``, ``update_ir`` (high while the
controller is in that state).

``kj_ir``: ``tck``, ``tap_rst``, ``tdi``, ``test_logic_reset``,
``capture_ir``, ``shift_ir``, ``update_ir``; outputs ``instruction`` [5]
(falling-edge register, IDCODE after reset) and ``ir_tdo`` (bit 0 of the
shift register).

``kj_dr`` (``IDCODE``): ``tck``, ``tdi``, ``instruction`` [5], ``capture_dr``,
``shift_dr``, ``cap_access`` [68], ``cap_stream`` [38], ``cap_status`` [32],
``cap_sysctl`` [16];
outputs ``dr_tdo`` (bit 0 of the selected register) and ``dr_value`` [68] (the
shift register; bits *L*-1..0 of the selected register hold what was shifted
in). BYPASS and IDCODE are inside.

``kj_tck_req`` (``ADDR_W``): ``tck``, ``tap_rst``, ``test_logic_reset``,
``capture_dr``, ``update_dr``, ``instruction`` [5], ``dr_value`` [68],
``ack_sync``, ``lost_sync``, ``resp_rdata`` [32], ``resp_code`` [2]; outputs
``req_level``, ``req_addr`` [AW], ``req_we`` [4], ``req_wdata`` [32],
``cap_access`` [68], ``cap_stream`` [38], ``cap_status`` [24] (STATUS bits
23:0; the top level adds ``status_field`` above them). All its flops are on
the falling edge.

``kj_sync2``: ``clk``, ``rst``, ``async_in``, ``sync_out`` (two flops,
synchronous reset to 0).

``kj_sync2_noreset``: ``clk``, ``async_in``, ``sync_out`` (two flops, no
reset: for a level whose source is reset in its own domain and which a reset
of the ``clk`` side must not change; the core-reset request).

``kj_sysctl`` (``SYS_STATUS_W``): ``tck``, ``tap_rst``, ``test_logic_reset``,
``update_dr``, ``instruction`` [5], ``dr_value`` [2] (the two low bits of the
shift register), ``status_sync`` [``SYS_STATUS_W``]; outputs ``core_reset``
(the request, a falling-edge flop, cleared by the TAP reset), ``cap_sysctl``
[16] and ``status_field`` [8] (``status_sync`` zero-extended, for STATUS).

``kj_tck_sync2``: ``tck``, ``tap_rst``, ``async_in``, ``sync_out`` (two
rising-edge flops, asynchronous reset to 0).

``kj_clk_master`` (``ADDR_W``): ``clk``, ``rst``, ``req_sync``, ``req_addr``
[AW], ``req_we`` [4], ``req_wdata`` [32], ``m_dbg_grant``, ``m_dbg_rvalid``,
``m_dbg_rdata`` [32], ``m_dbg_rresp`` [2]; outputs ``m_dbg_req``,
``m_dbg_addr`` [AW], ``m_dbg_we`` [4], ``m_dbg_wdata`` [32], ``ack``,
``lost``, ``resp_rdata`` [32], ``resp_code`` [2], ``busy`` (its own flop,
``busy_reg``).

``kite_jtag`` (``IDCODE``, ``ADDR_W``, ``SYS_STATUS_W``): the parameter
checks, the instances and the two falling-edge flops of ``tdo`` and
``tdo_oe``. Instance names (the bound checkers refer to them):
``u_reset_sync``, ``u_tap``, ``u_ir``, ``u_dr``, ``u_tck_req``, ``u_sysctl``,
``u_sync_req``, ``u_sync_ack``, ``u_sync_lost``, ``u_sync_core_reset``,
``g_status[i].u_sync_status``, ``u_master``. Top-level nets: ``tap_rst``,
``req_level``, ``req_sync``, ``ack``, ``ack_sync``, ``lost``, ``lost_sync``,
``core_reset``, ``status_sync``, ``cap_status`` [32].

The file list ``rtl/kite_jtag/kite_jtag.f`` names these files, leaves first;
the block uses no file of the guard. Every constant (state codes, instruction
codes, lengths, field positions, op, state and response codes, master states,
``KJ_FLUSH_CYCLES``, the SYSCTL fields, the version) is in
``rtl/kite_jtag/kj_defs.vh``, included inside every module after its port
list.

Bound checkers
==============

In ``rtl/kite_jtag/sva/`` (list ``kite_jtag_sva.f``), bound into the units,
on under ``--assert`` in every simulation:

* controller: the next state is the table's for the state and ``tms`` (every
  one of the 32 transitions), Test-Logic-Reset while ``tap_rst``, and each
  state decode equals its state;
* lengths: after a rising edge in Shift-IR bit 4 of the instruction shift
  register is the TDI of that edge; after a rising edge in Shift-DR bit
  *L*-1 of ``dr_value`` is that TDI, with *L* the selected register's length
  (1, 32, 68, 38, 32, 16); the instruction is one of the codes or is treated as
  BYPASS;
* master port: ``m_dbg_req`` high and not granted is followed by
  ``m_dbg_req`` high with ``m_dbg_addr``, ``m_dbg_we``, ``m_dbg_wdata``
  unchanged (outside reset); no ``m_dbg_req`` while a granted request has
  no response yet; the response registers load only in WAIT_RESP, once per
  granted request;
* crossing: while ``req_level`` is high the payload is unchanged
  (``tck`` checker); ``req_level`` rises only while ``ack_sync`` and
  ``lost_sync`` are low; the response the ``tck`` side takes has not changed
  since its previous falling edge; while ``ack`` is high ``resp_rdata`` and
  ``resp_code`` are unchanged, and they change only at an edge that raises
  ``ack`` (``clk`` checker); ``ack`` rises only with ``req_sync`` high, ``lost``
  rises only in RESYNC with ``req_sync`` high, and each falls only with
  ``req_sync`` low or at a reset;
* core-reset request (``kj_sysctl`` checker): the request changes only at an
  Update-DR of SYSCTL by the table of section "SYSCTL", or to zero at a TAP
  reset; it is zero while ``tap_rst`` is high and after every falling edge in
  Test-Logic-Reset; the SYSCTL capture value is the request and the
  synchronized status; (top checker) ``core_rst_req`` is the ``tck`` side's
  request two ``clk`` edges earlier at every ``clk`` edge, ``rst`` high or
  low, once the ``tck`` side has been reset;
* ``busy`` is high exactly when the master's state is not IDLE, after the
  first reset edge.

Cover points (``cover property``, names ``c_*``), each to be hit by the test
named in the verification plan:

.. list-table::
   :header-rows: 1

   * - checker
     - cover point
     - event
   * - ``kj_tap_ctrl_sva``
     - ``c_tap_tlr_by_tms``
     - Test-Logic-Reset entered from Select-IR-Scan with ``tap_rst`` low
   * -
     - ``c_tap_exit2_dr_shift``
     - Exit2-DR to Shift-DR (a scan resumed after Pause-DR)
   * -
     - ``c_tap_exit2_ir_shift``
     - Exit2-IR to Shift-IR
   * -
     - ``c_tap_update_dr_select``
     - Update-DR straight to Select-DR-Scan (no Run-Test/Idle)
   * - ``kj_ir_sva``
     - ``c_ir_unlisted_code``
     - Update-IR loads a code that is not listed (BYPASS by default)
   * -
     - ``c_ir_update_sysctl``
     - Update-IR loads SYSCTL
   * - ``kj_dr_sva``
     - ``c_dr_capture_idcode``, ``c_dr_capture_access``,
       ``c_dr_capture_stream``, ``c_dr_capture_status``,
       ``c_dr_capture_sysctl``, ``c_dr_capture_bypass``
     - Capture-DR with that register selected
   * - ``kj_clk_master_sva``
     - ``c_mst_grant_wait``
     - ``m_dbg_req`` high and not granted
   * -
     - ``c_mst_ack``
     - ``ack`` rises
   * -
     - ``c_mst_non_okay``
     - a response with a code other than OKAY is loaded
   * -
     - ``c_mst_lost``
     - ``lost`` rises (RESYNC found a request)
   * -
     - ``c_mst_abandoned``
     - WAIT_RESP returns to IDLE at a response without raising ``ack``
   * -
     - ``c_mst_rst_issue``, ``c_mst_rst_wait_resp``, ``c_mst_rst_ack``
     - ``rst`` in ISSUE, WAIT_RESP, ACK
   * -
     - ``c_mst_busy_fall``
     - ``busy`` falls
   * - ``kj_sysctl_sva``
     - ``c_core_reset_set``
     - the request rises at an Update-DR
   * -
     - ``c_core_reset_clear``
     - the request falls at an Update-DR
   * -
     - ``c_core_reset_both_ignored``
     - an Update-DR of SYSCTL with both bits set while the request is held
   * -
     - ``c_core_reset_tap_clear``
     - the request falls at a TAP reset (TRST* or Test-Logic-Reset)
   * - ``kite_jtag_sva``
     - ``c_xing_done``
     - ``req_level`` falls with ``ack_sync`` high (a response taken)
   * -
     - ``c_xing_lost_taken``
     - ``req_level`` falls with ``lost_sync`` high and ``ack_sync`` low
   * -
     - ``c_xing_tap_reset_in_flight``
     - a TAP reset lowers ``req_level`` (neither ``ack_sync`` nor
       ``lost_sync`` high)
   * -
     - ``c_core_reset_through_rst``
     - ``rst`` high while ``core_rst_req`` is high
   * -
     - ``c_core_reset_with_access``
     - ``m_dbg_req`` high while ``core_rst_req`` is high (a load with the
       core held)
   * -
     - ``c_sys_status_change``
     - a synchronized ``sys_status`` bit changes

Timing and implementation
=========================

sky130hd. ``clk`` 50 MHz (20 ns); ``tck`` constrained at its limit, 12.5 MHz
(80 ns). ``clk``-side ports have the guard's budget: inputs arrive 6 ns after
the ``clk`` edge, outputs are needed 6 ns before it; for hold, an input may
change right at the edge (minimum 0 ns) and an output must stay until 0.1 ns
after it (the receiving flop's hold). ``tck``-side ports: the
probe drives ``tms`` and ``tdi`` on the falling edge and samples ``tdo`` on the
rising edge, so ``tms`` and ``tdi`` arrive 20 ns after the falling edge and
``tdo``, ``tdo_oe`` are needed 20 ns before the rising edge, leaving 20 ns of
each half period to the chip and 20 ns to the cable and probe; for hold,
``tms`` and ``tdi`` may change right at the falling edge and ``tdo`` must stay
until 0.1 ns after the rising one.

The SDC of the flow (``flow/kite_jtag/constraint.sdc``), with the guard's
environment (driving cell, load, uncertainty, clock transition) for both
clocks:

::

   create_clock -name clk -period 20.0 [get_ports clk]
   create_clock -name tck -period 80.0 [get_ports tck]
   set_input_delay -max 6.0 -clock clk {rst m_dbg_grant m_dbg_rvalid m_dbg_rdata m_dbg_rresp sys_status}
   set_input_delay -min 0.0 -clock clk {rst m_dbg_grant m_dbg_rvalid m_dbg_rdata m_dbg_rresp sys_status}
   set_output_delay -max 6.0 -clock clk {m_dbg_req m_dbg_addr m_dbg_we m_dbg_wdata busy core_rst_req}
   set_output_delay -min -0.1 -clock clk {m_dbg_req m_dbg_addr m_dbg_we m_dbg_wdata busy core_rst_req}
   set_input_delay -max 20.0 -clock tck -clock_fall {tms tdi}
   set_input_delay -min 0.0 -clock tck -clock_fall {tms tdi}
   set_output_delay -max 20.0 -clock tck {tdo tdo_oe}
   set_output_delay -min -0.1 -clock tck {tdo tdo_oe}
   # TRST* asserts asynchronously; its release is retimed by kj_reset_sync.
   set_false_path -from [get_ports trst_n]
   # tck and clk are asynchronous: no edge relation. Every crossing path is
   # bounded instead, and hold is not checked across.
   set_max_delay 10.0 -from [get_clocks tck] -to [get_clocks clk]
   set_max_delay 10.0 -from [get_clocks clk] -to [get_clocks tck]
   set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
   set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]

The crossing is not declared with ``set_clock_groups -asynchronous``, which
would remove the paths that ``set_max_delay`` must bound. The bound is half a
``clk`` period, 10 ns: the payload is sampled at least two ``clk`` periods
after ``req_level`` can first be caught and the response 1.5 ``tck`` periods
after ``ack`` can, far more than 10 ns; and the two synchronizer inputs that
set the handshake's latency add at most one ``clk`` cycle between them, which
the throughput derivation counts. The ``tck`` side's recovery and removal
checks of ``tap_rst`` are timed against ``tck`` as ordinary paths.

The other two crossings fall under the same bounds. ``sys_status`` is timed
as a ``clk``-domain input (6 ns after the ``clk`` edge, as it is in the
subsystem), so the ``clk``-to-``tck`` bound covers its path to the first
synchronizer flop; a source in another domain meets the same bound at the
block's edge. The core-reset request's path from its falling-edge ``tck``
flop to the first ``kj_sync2_noreset`` flop is a ``tck``-to-``clk`` path
bounded at 10 ns, which the latency table counts. ``core_rst_req`` and
``busy`` leave from flops with the output budget.

All state is in flops, about 370, 38 of them on the falling edge of ``tck``
(367 synthesized, ``make synth-kite_jtag``; the 68-bit shift register, the 5-bit IR, the
holder with its 66-bit payload and 32-bit response, the master's 68 bits of
request and 35 of response, ``busy``, the core-reset request with its two
synchronizer flops, and two flops per ``sys_status`` bit). No RAM.

Targets and the make targets that measure them
==============================================

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - TAP transitions against the table
     - all 32, from every state
     - ``make test-kite_jtag`` (TAP unit test)
   * - IDCODE after five TMS-high TCKs from a random state
     - IDCODE value, every seed
     - ``make test-kite_jtag``
   * - STREAM load and read-back of 2,048 words, TCK = ``clk``/4, *N* = 2,
       bring-up port answering in 3 cycles
     - no overrun, every word correct; 284,090 words/s at TCK = 12.5 MHz
     - ``make test-kite_jtag`` (FIGURE line)
   * - the same with the guard under full core load
     - no overrun, program loaded and run correctly
     - ``make test-kite_jtag`` (guard test)
   * - reset of either side in mid-access
     - no phantom, no replay, reported LOST or ``tap_reset``
     - ``make test-kite_jtag``
   * - ``core_rst_req`` latency after a SYSCTL Update, TRST* and
       Test-Logic-Reset, TCK ``clk``/4 to ``clk``/8 and random
     - the second ``clk`` edge after the event, every request and clear
     - ``make test-kite_jtag``
   * - ``core_rst_req`` across ``rst`` in every master state
     - never changes
     - ``make test-kite_jtag``
   * - GCD loaded with the core held by ``core_rst_req``, then released
     - program runs correctly; the host sees the core held in ``sys_status``
     - ``make test-kite_jtag`` (guard test)
   * - reset sweeps with the guard (TRST*, Test-Logic-Reset, ``rst`` in every
       master state)
     - the guard sees no phantom and no repeated bring-up access
     - ``make test-kite_jtag`` (guard test)
   * - formal properties of the verification plan
     - every proof PASS, every cover reached
     - ``make formal-kite_jtag``
   * - cover points of the bound checkers
     - each hit at least once
     - ``make coverage-kite_jtag``
   * - lint, elaboration clean
     - no warning unwaived
     - ``make lint-kite_jtag``, ``make elab-kite_jtag``
   * - floorplan timing, slow and fast corners
     - no negative setup slack at 20 ns and 80 ns
     - ``make synth-kite_jtag``

Verification
============

A C++ Verilator harness drives ``tck`` and ``clk`` from C++, each edge
evaluated in time order, with TCK at ratios of ``clk``/4, ``clk``/5,
``clk``/8 and a random ratio and phase; no ``tck`` edge falls on a ``clk``
edge, so the order of any two edges is defined. A host driver bit-bangs TMS
and TDI (changing them on falling edges, sampling TDO before rising ones) and
stops TCK when it has nothing to send. A reference model of the controller,
the registers, the holder, both synchronizers and the master, written from
this specification, runs beside the design: simulation has no metastability,
so the model follows each crossing edge by edge, and TDO, ``tdo_oe``, the
master port and ``busy`` are compared on every edge. On top of that, each test
checks what it did at transaction level: the accesses a C++ model of the
guard's bring-up port logged (no phantom, no replay, in order, with their
payload), the captured status and data against the port's memory, and the
STATUS flags and count.

The port model has programmable and random grant and response latency and
answers DECODE, BLOCKED and TIMEOUT by address window; it checks the master
side of the protocol (request held until grant, no second request while one is
outstanding, except after a master reset). Tests with the guard itself load
and run the GCD routine through the bring-up port, read the guard's ID, fault
registers and frozen trace (matched against the memory port's transfers), and
load 2,048 words while the core runs the routine.

Resets of the ``clk`` side are swept over every master state and over the
cycle within it, with TCK running at several ratios and phases, stopped after
the launch and restarted at a range of delays, and parked in Pause-DR so that
the next Update follows the restart closely; at each point the host must see
DONE with the right data only if its synchronizer had caught ``ack``, LOST
otherwise, never an answer to another access, and the port's log no phantom and
no replay. A probe makes the crossing nets visible to the bench, which checks
that the response registers change only at an edge that raises ``ack``, that
``ack`` and ``lost`` are never high together, and that no response is taken
while it changes.

The bound checkers are on in every simulation once both sides have been reset:
before that, their first samples would see the random initial state of flops
whose asynchronous reset, asserted from time zero, has had no edge. A checker
must also not fire on a controller that leaves its random power-up state by
five TMS-high edges without TRST*.

Verification plan for release 1.0
----------------------------------

The release adds the core-reset request, the system status, the registered
``busy`` and the sign-off below. Existing tests keep their meaning; those that
depend on a changed layout follow it: every STATUS scan is 32 bits long, the
default IDCODE reads ``32'h44B4_A001``, and the model's ``busy`` is the
registered one (the same edges as before, from a flop).

Tests (C++ harness, ``make test-kite_jtag``):

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``sysctl_set_clear_r4``, ``_r5``, ``_r8``, ``_rand``
     - requests and clears across TCK ratios and phases: ``core_rst_req``
       follows at the second ``clk`` edge after each Update-DR (the model
       follows the synchronizer edge by edge); a scan of zeros and a scan of
       all ones change nothing; the capture shows the request
   * - ``sysctl_trst_held``, ``sysctl_tlr_held``
     - TRST* (with TCK stopped, and running) and Test-Logic-Reset by five TMS
       edges while the core is held: the request clears, ``core_rst_req``
       falls within the latency table, ``tap_reset`` is set, an access in
       flight is lost as for any TAP reset
   * - ``sysctl_rst_sweep``
     - ``rst`` pulses in every master state and at random while the request
       is held and while it is clear: ``core_rst_req`` never changes
   * - ``sysctl_into_rst``
     - the bench also drives ``rst`` from ``core_rst_req``: the request
       holds, the ``clk`` side stays in reset, and clearing the request
       releases it; the master then leaves reset through FLUSH and RESYNC
   * - ``sys_status_r4``, ``sys_status_rand``
     - ``sys_status`` changed at random times, asynchronously: SYSCTL and
       STATUS captures equal the model's synchronizer (edge *k* + 2 rule);
       block builds at ``SYS_STATUS_W`` 1 and 8 besides the default 4
   * - ``busy`` and ``core_rst_req`` on every edge
     - the model's registered ``busy`` and its ``core_rst_req`` (the request
       through two ``clk`` flops that ``rst`` does not touch) compared with
       the ports on every ``clk`` edge in every test, with ``sys_status``
       driven by every block test
   * - ``guard_gcd_core_reset``
     - with the guard: the harness wires the core's reset to ``rst`` or
       ``core_rst_req`` and no longer holds the core itself; the host sets
       the request, loads GCD by ACCESS and STREAM, reads ``sys_status``
       bit 0 (core held) in SYSCTL and STATUS, clears the request and checks
       the routine's result in RAM
   * - ``guard_trst_sweep``, ``guard_tlr_sweep``, ``guard_rst_sweep``
     - with the guard: TRST*, Test-Logic-Reset and ``rst`` in every master
       state (and in every cycle of the short ones), with the core running;
       the guard's bring-up accepts and its memory-port transfers, matched
       with the host's launches, show no phantom and no repeated access;
       the host sees DONE, LOST or ``tap_reset`` as the reset table says
   * - parameter checks
     - ``SYS_STATUS_W`` 0 and 9 stop elaboration with
       ``kite_jtag_SYS_STATUS_W_out_of_range``

Formal properties (SymbiYosys, ``make formal-kite_jtag``; each also a
concurrent property in a bound checker, and each with a cover run showing its
condition reached). Where both domains are involved the proof uses
``multiclock on``, with ``tck`` and ``clk`` free and these assumptions: every
``tck`` high and every ``tck`` low phase holds at least two rising ``clk``
edges (TCK at most ``clk``/4, high and low times at least 2 *C*), ``trst_n``
and ``rst`` free, the bring-up port's grant and response free except that
``m_dbg_rvalid`` comes only in a cycle after a grant (the guard's protocol).
The initial state is unconstrained except that both resets are asserted in
the first step where the property says "after reset".

.. list-table::
   :header-rows: 1

   * - property
     - exact meaning
   * - ``f_tap_transition``
     - (``kj_tap_ctrl``, one clock) for each of the sixteen states and each
       value of ``tms``, the state after a rising ``tck`` edge with
       ``tap_rst`` low is the one the table of section "Controller" gives:
       all 32 arcs, one assertion each or one over the table, and a cover of
       each arc
   * - ``f_tap_reset_five``
     - from any state, five consecutive rising edges with ``tms`` high and
       ``tap_rst`` low end in Test-Logic-Reset (and it stays there while
       ``tms`` is high); cover: Test-Logic-Reset reached from Shift-DR and
       from Pause-IR this way
   * - ``f_idcode_after_reset``
     - after ``tap_rst`` or a falling edge in Test-Logic-Reset, the
       instruction is IDCODE, and it stays IDCODE until the falling edge in
       the next Update-IR; a Capture-DR in that time loads the ``IDCODE``
       parameter into bits 31:0
   * - ``f_ir_capture``
     - after a rising edge in Capture-IR the instruction shift register is
       ``5'b00001``, so the first two bits shifted out are 1 then 0
   * - ``f_one_request_per_launch``
     - (whole block, multiclock) between two launches of the holder (a rise
       of ``req_level``) ``m_dbg_req`` rises at most once; ``m_dbg_req``
       never rises before the first launch; after an ``rst`` edge it does not
       rise until a launch later than that edge; after a TAP reset it does
       not rise once the master has sampled ``req_sync`` low, until a new
       launch (the request still in the synchronizer may be issued, once,
       as the reset table says)
   * - ``f_handshake_order``
     - (whole block, multiclock) the four phases in order: ``req_level``
       rises only while ``ack_sync``, ``lost_sync`` and the answer-taken flag
       are low; ``ack`` rises only with ``req_sync`` high; ``req_level``
       falls only with ``ack_sync`` or ``lost_sync`` high or at a TAP reset;
       ``ack`` and ``lost`` fall only with ``req_sync`` low or at ``rst``;
       ``ack`` and ``lost`` are never high together; cover: one full
       handshake answered DONE and one answered LOST
   * - ``f_payload_stable``
     - (whole block, multiclock) while ``req_level`` is high, ``req_addr``,
       ``req_we`` and ``req_wdata`` do not change at any step (either clock);
       while ``m_dbg_req`` is high and not granted, ``m_dbg_addr``,
       ``m_dbg_we`` and ``m_dbg_wdata`` do not change; cover: a request held
       over a ``tck`` edge and over a ``clk`` edge
   * - ``f_core_reset_update``
     - (``kj_sysctl``) the request changes only at a falling edge in
       Update-DR with SYSCTL selected, to the value of the table of section
       "SYSCTL", or to zero at a TAP reset; cover: set, clear, both bits
       ignored
   * - ``f_core_reset_rst``
     - (whole block, multiclock) ``core_rst_req`` after each ``clk`` edge
       equals the ``tck`` side's request two ``clk`` edges earlier, whatever
       ``rst`` does; cover: ``rst`` high while ``core_rst_req`` is high
   * - ``f_busy_registered``
     - (``kj_clk_master``) after the first ``rst`` edge, ``busy`` equals
       "state not IDLE" at every ``clk`` edge

Cover points: the ``c_*`` list of section "Bound checkers", each hit by the
tests above or by the existing ones (the reset sweeps hit the master's reset
cover points, the GCD test ``c_core_reset_with_access``, the status tests
``c_sys_status_change``).

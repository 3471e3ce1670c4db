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
instruction register and five data registers, through which a host reads and
writes any word the bring-up port reaches (RAM, the guard's register window)
and streams a program into RAM at one word per short scan.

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
   tdi ---> kj_dr (BYPASS, IDCODE, ACCESS, STREAM, STATUS shift,  |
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

Five signal groups cross between the domains, and only these:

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
   ``ack`` high through its synchronizer.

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
     - ``32'h04B4_A001``
     - any 32-bit value with bit 0 set
     - value captured by the IDCODE register (version 0, part ``0x4B4A``
       "KJ", manufacturer field zero: this is not a registered JEDEC code)
   * - ``ADDR_W``
     - 30
     - 12 .. 30
     - word-address width of ``m_dbg_addr``, the same as the guard's
       ``ADDR_W``

A parameter outside its range stops elaboration in ``kite_jtag``: the check
instantiates a module that does not exist, named after the broken rule,
``kite_jtag_IDCODE_bit0_clear`` or ``kite_jtag_ADDR_W_out_of_range``, so every
tool stops with that name in its message (the guard's style).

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
       to ``tck``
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
     - decoded from the master's state register alone: high while the
       ``clk`` side is not idle (leaving reset, issuing, waiting for a
       response, or holding a response for the ``tck`` side); a system may use
       it to keep a clock request or a low-power mode off

``m_dbg_addr``, ``m_dbg_we`` and ``m_dbg_wdata`` keep the last request's
values while ``m_dbg_req`` is low; they are data registers without reset and
carry no meaning then.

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
     - 24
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

STATUS (24 bits)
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

A STATUS scan clears: Update-DR of STATUS clears each W1C flag whose bit was
shifted in as 1, and ``count`` if bit 7 was 1; bits shifted in as 0 change
nothing, so a scan of zeros only reads. An event at the same falling edge as
the clear wins: a flag set by it stays set, and a response counted at that
edge makes the count 1.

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
  flops of the synchronizers reset with it.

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
words/s** (one 32-bit word every 3.52 us). A host with *N* = 0 at ``clk``/4
always overruns on its first STREAM capture, which the tests use.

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
``shift_dr``, ``cap_access`` [68], ``cap_stream`` [38], ``cap_status`` [24];
outputs ``dr_tdo`` (bit 0 of the selected register) and ``dr_value`` [68] (the
shift register; bits *L*-1..0 of the selected register hold what was shifted
in). BYPASS and IDCODE are inside.

``kj_tck_req`` (``ADDR_W``): ``tck``, ``tap_rst``, ``test_logic_reset``,
``capture_dr``, ``update_dr``, ``instruction`` [5], ``dr_value`` [68],
``ack_sync``, ``lost_sync``, ``resp_rdata`` [32], ``resp_code`` [2]; outputs
``req_level``, ``req_addr`` [AW], ``req_we`` [4], ``req_wdata`` [32],
``cap_access`` [68], ``cap_stream`` [38], ``cap_status`` [24]. All its flops
are on the falling edge.

``kj_sync2``: ``clk``, ``rst``, ``async_in``, ``sync_out`` (two flops,
synchronous reset to 0).

``kj_tck_sync2``: ``tck``, ``tap_rst``, ``async_in``, ``sync_out`` (two
rising-edge flops, asynchronous reset to 0).

``kj_clk_master`` (``ADDR_W``): ``clk``, ``rst``, ``req_sync``, ``req_addr``
[AW], ``req_we`` [4], ``req_wdata`` [32], ``m_dbg_grant``, ``m_dbg_rvalid``,
``m_dbg_rdata`` [32], ``m_dbg_rresp`` [2]; outputs ``m_dbg_req``,
``m_dbg_addr`` [AW], ``m_dbg_we`` [4], ``m_dbg_wdata`` [32], ``ack``,
``lost``, ``resp_rdata`` [32], ``resp_code`` [2], ``busy``.

``kite_jtag`` (``IDCODE``, ``ADDR_W``): the parameter checks, the instances
and the two falling-edge flops of ``tdo`` and ``tdo_oe``. Instance names (the
bound checkers refer to them): ``u_reset_sync``, ``u_tap``, ``u_ir``, ``u_dr``,
``u_tck_req``, ``u_sync_req``, ``u_sync_ack``, ``u_sync_lost``, ``u_master``.
Top-level nets: ``tap_rst``, ``req_level``, ``req_sync``, ``ack``, ``ack_sync``,
``lost``, ``lost_sync``.

The file list ``rtl/kite_jtag/kite_jtag.f`` names these files, leaves first;
the block uses no file of the guard. Every constant (state codes, instruction
codes, lengths, field positions, op, state and response codes, master states,
``KJ_FLUSH_CYCLES``) is in ``rtl/kite_jtag/kj_defs.vh``, included inside every
module after its port list.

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
  (1, 32, 68, 38, 24); the instruction is one of the codes or is treated as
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
  ``req_sync`` low or at a reset.

Timing and implementation
=========================

sky130hd. ``clk`` 50 MHz (20 ns); ``tck`` constrained at its limit, 12.5 MHz
(80 ns). ``clk``-side ports have the guard's budget: inputs arrive 6 ns after
the ``clk`` edge, outputs are needed 6 ns before it. ``tck``-side ports: the
probe drives ``tms`` and ``tdi`` on the falling edge and samples ``tdo`` on the
rising edge, so ``tms`` and ``tdi`` arrive 20 ns after the falling edge and
``tdo``, ``tdo_oe`` are needed 20 ns before the rising edge, leaving 20 ns of
each half period to the chip and 20 ns to the cable and probe.

The SDC of the flow (``flow/kite_jtag/constraint.sdc``), with the guard's
environment (driving cell, load, uncertainty, clock transition) for both
clocks:

::

   create_clock -name clk -period 20.0 [get_ports clk]
   create_clock -name tck -period 80.0 [get_ports tck]
   set_input_delay 6.0 -clock clk {rst m_dbg_grant m_dbg_rvalid m_dbg_rdata m_dbg_rresp}
   set_output_delay 6.0 -clock clk {m_dbg_req m_dbg_addr m_dbg_we m_dbg_wdata busy}
   set_input_delay 20.0 -clock tck -clock_fall {tms tdi}
   set_output_delay 20.0 -clock tck {tdo tdo_oe}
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
the throughput derivation counts. The ``tck`` side's recovery and removal checks of ``tap_rst`` are timed
against ``tck`` as ordinary paths.

All state is in flops, about 330 (the 68-bit shift register, the 5-bit IR, the
holder with its 66-bit payload and 32-bit response, the master's 68 bits of
request and 35 of response). No RAM.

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

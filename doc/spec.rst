===========================================
kite-guard memory-port guard: specification
===========================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-guard sits on the unified memory port of a small MIPS-I-class core
(Plasma style), between the core and its byte-banked RAM. It checks every core
request with no added cycle, blocks the illegal ones before they reach memory,
aborts any access that the memory leaves un-granted for too long, gives a
bring-up host cycle-stolen access to memory and keeps a flop trace of memory
transactions that freezes on the first fault.

The port it guards is the one described in *Plasma processor laboratory guide:
GCD experiment*, section 4.1 (module hierarchy: ``address_next`` and
``byte_we_next`` one cycle ahead, the top three address bits ``000`` selecting
the internal RAM, 13 real byte-address bits, ``mem_pause``) and section 4.2
(four identical byte-wide banks sharing one word address). The absence of
unaligned loads and stores, which limits the legal write enables to seven
patterns, is from *Integration of the Plasma soft-core with the OPB bus*,
section 2.5; the same work, sections 3.2.1 and 3.2.2, describes the address map
and a second RAM port for a bus master.

Block diagram
=============

::

                 +------------------------------- kite_guard ------------------------------+
   core          |                                                                         |
   s_core_req ---+--> kg_req_check --(checked request)--+                                  |
   s_core_addr_next  (kg_req_classify,                  |                                  |
   s_core_we_next     hold tracking)                    v                                  |
   s_core_wdata -------------------------------> kg_arbiter ---------------------------->--+--> m_mem_req/addr/we/wdata
   s_core_grant <-------------------------------   owner, lock, mux,   <----------------<--+--- m_mem_grant
   s_core_pause <-------------------------------   data-phase return   <----------------<--+--- m_mem_rdata
   s_core_rdata <-------------------------------        ^   |   ^                          |
                 |                                      |   |   |                          |
                 |                 (bring-up request)   |   |   +-- kg_watchdog (abort_now)|
   bring-up      |                                      |   | (transaction record)         |
   s_dbg_req ----+--> kg_dbg_port --------------------->+   v                              |
   s_dbg_addr/we/wdata (accept slot, window,        kg_trace --- kg_trace_store            |
   s_dbg_grant <-+     kg_req_classify,                 ^   (flop array)                   |
   s_dbg_rvalid <+     response)  <--> kg_regs ---------+                                  |
   s_dbg_rdata <-+                    (registers, fault logger)                            |
   s_dbg_rresp <-+                        |                                                |
                 |                        +--> fault, fault_code ------------------------->+--> fault, fault_code
   boot_done ----+--> kg_sync2 --> protect-armed latch                                     +--> trace_frozen
                 +-------------------------------------------------------------------------+

One clock, ``clk`` (50 MHz). One synchronous, active-high reset ``rst``, already
synchronous to ``clk``. ``boot_done`` is the only asynchronous input; it passes
through the two-flop synchronizer ``kg_sync2``. Data is 32 bits in four byte
lanes; enable bit ``we[3]`` is the lane of bits 31..24.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal range
     - meaning
   * - ``ADDR_W``
     - 30
     - 12 .. 30
     - word-address width of every port (byte-address bits 31..2)
   * - ``RAM_BYTES_LOG2``
     - 13
     - 4 .. ``ADDR_W`` - 2
     - internal RAM size; word-address bits ``RAM_BYTES_LOG2-3 .. 0`` are real
   * - ``TIMEOUT``
     - 256
     - 2 .. 511
     - un-granted memory-port cycles after which the access is aborted
   * - ``TRACE_DEPTH``
     - 32
     - 2, 4, 8, 16, 32
     - trace entries
   * - ``PROTECT_TOP``
     - 0
     - 0 .. 2\ :sup:`RAM_BYTES_LOG2-2`
     - RAM words ``0 .. PROTECT_TOP-1`` are write-protected once armed; 0
       disables protection

Derived names used below: ``RAM_WORDS_W = RAM_BYTES_LOG2 - 2`` (real word bits),
the *window* ``addr[ADDR_W-1:ADDR_W-3]``, the *alias field*
``addr[ADDR_W-4:RAM_WORDS_W]`` and the *RAM word index* ``addr[RAM_WORDS_W-1:0]``.

A parameter outside its range stops elaboration in ``kite_guard``: the check
instantiates a module that does not exist, named after the broken rule (for
example ``kite_guard_TIMEOUT_out_of_range``), so every tool stops with that name
in its message. Verilog-2005 has no elaboration-time error task; this is the
usual substitute.

Top-level ports
===============

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 50 MHz
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``boot_done``
     - in
     - 1
     - asynchronous; its first high arms write protection
   * - ``s_core_req``
     - in
     - 1
     - core requests an access this cycle
   * - ``s_core_addr_next``
     - in
     - ``ADDR_W``
     - word address of the access
   * - ``s_core_we_next``
     - in
     - 4
     - byte write enables; ``0000`` is a read
   * - ``s_core_wdata``
     - in
     - 32
     - write data
   * - ``s_core_grant``
     - out
     - 1
     - the access completes at the edge ending this cycle
   * - ``s_core_pause``
     - out
     - 1
     - ``s_core_req & ~s_core_grant``, for a Plasma ``mem_pause`` input
   * - ``s_core_rdata``
     - out
     - 32
     - read data, in the cycle after the grant
   * - ``s_dbg_req``
     - in
     - 1
     - bring-up request, held until ``s_dbg_grant``
   * - ``s_dbg_addr``
     - in
     - ``ADDR_W``
     - bring-up word address
   * - ``s_dbg_we``
     - in
     - 4
     - bring-up byte enables
   * - ``s_dbg_wdata``
     - in
     - 32
     - bring-up write data
   * - ``s_dbg_grant``
     - out
     - 1
     - request accepted at this edge (from registered state; low while ``rst``
       is high)
   * - ``s_dbg_rvalid``
     - out
     - 1
     - one-cycle response strobe
   * - ``s_dbg_rdata``
     - out
     - 32
     - response data; zero unless a read answered OKAY
   * - ``s_dbg_rresp``
     - out
     - 2
     - OKAY, DECODE, BLOCKED or TIMEOUT; zero when ``s_dbg_rvalid`` is low
   * - ``m_mem_req``
     - out
     - 1
     - memory-port request
   * - ``m_mem_addr``
     - out
     - ``ADDR_W``
     - memory-port word address
   * - ``m_mem_we``
     - out
     - 4
     - memory-port enables; zero whenever ``m_mem_req`` is low
   * - ``m_mem_wdata``
     - out
     - 32
     - memory-port write data
   * - ``m_mem_grant``
     - in
     - 1
     - memory accepts the request this cycle; ignored while ``m_mem_req`` is low
   * - ``m_mem_rdata``
     - in
     - 32
     - read data, in the cycle after the grant
   * - ``fault``
     - out
     - 1
     - sticky, registered: a reported fault is recorded (usable as an interrupt)
   * - ``fault_code``
     - out
     - 3
     - code of the first reported fault; zero while ``fault`` is low
   * - ``trace_frozen``
     - out
     - 1
     - the trace has frozen

``m_mem_addr`` and ``m_mem_wdata`` always show the current owner's request
(the core when the port is unlocked and the bring-up does not win), also in
cycles where ``m_mem_req`` is low.

Port protocols
==============

Core port
---------

In cycle *t* the core drives ``s_core_req``, ``s_core_addr_next``,
``s_core_we_next`` and ``s_core_wdata``. If ``s_core_grant`` is high in *t*
the access happens at the edge ending *t*, and read data is on
``s_core_rdata`` in *t+1*. While paused the core holds ``s_core_req``,
``s_core_addr_next`` and ``s_core_we_next``, and for a write (enables not zero)
``s_core_wdata`` too; breaking that is a PROTOCOL fault. The write data of a
paused read is not compared.
A Plasma-class core that accesses memory every cycle ties ``s_core_req`` high.

``s_core_rdata`` is ``m_mem_rdata`` in a cycle that follows a core access granted
by the memory while ``rst`` was low, and zero in every other cycle, including the
cycle after an abort or after a reset cycle. ``s_core_grant`` is low whenever ``s_core_req`` is low.

Memory port
-----------

The same protocol towards memory: an access happens at an edge where
``m_mem_req & m_mem_grant``; read data is on ``m_mem_rdata`` in the next cycle.
The guard keeps owner, address and enables stable while the request is
un-granted (a bring-up request's data too, from its slot; a core write's data
by the hold rule), with
exactly two exceptions outside reset:

* the abort cycle, in which ``m_mem_req`` is low;
* a core that breaks its hold rule while it owns the port: its changed request
  is forwarded with enables zero (or, if it dropped ``s_core_req``,
  ``m_mem_req`` goes low). The checker flags this in the same cycle
  (``creq_hold_break``, below).

Zero-latency core path
----------------------

The core path is combinational: ``s_core_*`` to ``m_mem_*``, ``m_mem_grant``
to ``s_core_grant`` and ``s_core_pause``, ``m_mem_rdata`` to ``s_core_rdata``.
The decision that suppresses a bad write is made in the same cycle from the
request and registered state only. Only ``s_core_grant`` and ``s_core_pause``
depend combinationally on ``m_mem_grant``; ``m_mem_req`` never does, so no loop
forms through a memory whose grant depends on its request. A system loop can
still form outside the guard if the core's next address depends combinationally
on ``s_core_pause`` and the memory's grant depends combinationally on
``m_mem_addr`` or ``m_mem_we``; an integrator must break one of the two.

Granted core access, zero-wait memory::

   cycle          0      1      2
   s_core_req    _/^^^^^^^^^^^^^^
   s_core_addr    < A0 >< A1 >< A2 >
   m_mem_req     _/^^^^^^^^^^^^^^
   m_mem_addr     < A0 >< A1 >< A2 >
   m_mem_grant   _/^^^^^^^^^^^^^^
   s_core_grant  _/^^^^^^^^^^^^^^
   s_core_rdata         < D0 >< D1 >

Paused access (memory grants in the third cycle)::

   cycle          0      1      2      3
   s_core_addr    < A0 >< A0 >< A0 >< A1 >
   m_mem_req     _/^^^^^^^^^^^^^^^^^^^^
   m_mem_grant   ______________/^^^^^^^
   s_core_pause  _/^^^^^^^^^^^^\_______
   watchdog cnt     0      1      2      0
   s_core_rdata                      < D0 >

Bring-up port
-------------

A request/accept channel and a response channel, one access outstanding. The
host drives ``s_dbg_req`` with ``s_dbg_addr``, ``s_dbg_we`` and ``s_dbg_wdata``
and holds them until ``s_dbg_grant``. ``s_dbg_grant`` comes from registered
state: it is high when the accept slot is empty and no bring-up data phase is
pending, and low while ``rst`` is high (nothing is accepted at a reset edge). It may be high in the cycle of a response, so a host can issue its
next request in the cycle it receives the previous response.

Every accepted request gets exactly one response, in order: a one-cycle
``s_dbg_rvalid`` with ``s_dbg_rdata`` and ``s_dbg_rresp``.

.. list-table:: Response codes
   :header-rows: 1

   * - code
     - value
     - meaning
   * - OKAY
     - 0
     - done; ``s_dbg_rdata`` holds read data (zero for a write)
   * - DECODE
     - 1
     - address in no window, aliased RAM address, unmapped register
   * - BLOCKED
     - 2
     - illegal RAM enables, protected write, register access with enables
       other than ``0000`` and ``1111``
   * - TIMEOUT
     - 3
     - memory did not grant within TIMEOUT cycles; data zero

Windows on this port, from ``s_dbg_addr[ADDR_W-1:ADDR_W-3]``: ``000`` is the
RAM window (through the arbiter to the memory port), ``111`` is the guard's
register window (served locally, never on the memory port), anything else is
DECODE. DECODE and BLOCKED requests never reach the memory port and cost the
core nothing. The JTAG loader companion block will drive this port.

The request is checked in its accept cycle (the cycle in which
``s_dbg_req & s_dbg_grant``), with the protection state of that cycle, and the
result is registered with it in the slot:

.. list-table:: Bring-up request decision (first matching row)
   :header-rows: 1

   * - window
     - condition
     - slot kind
     - response
     - fault event
   * - other
     - any
     - local
     - DECODE
     - none
   * - register
     - ``addr[ADDR_W-4:8]`` not zero
     - local
     - DECODE
     - none
   * - register
     - enables not ``0000`` or ``1111``
     - local
     - BLOCKED
     - none
   * - register
     - offset unmapped (answered by ``kg_regs``)
     - register
     - DECODE
     - none
   * - register
     - mapped offset
     - register
     - OKAY
     - none
   * - RAM
     - classifier code ILLEGAL_BE
     - local
     - BLOCKED
     - ILLEGAL_BE
   * - RAM
     - classifier code ALIAS
     - local
     - DECODE
     - ALIAS
   * - RAM
     - classifier code PROTECTED
     - local
     - BLOCKED
     - PROTECTED
   * - RAM
     - classifier code NONE
     - memory
     - OKAY or TIMEOUT
     - TIMEOUT on abort

Timing, counted from the accept cycle 0 (the slot holds the request from cycle
1):

* local and register kinds: served in cycle 1 (register writes take effect at
  the edge ending cycle 1); ``s_dbg_rvalid`` in cycle 2.
* memory kind: presented to the arbiter from cycle 1 until it completes (grant
  or abort) in cycle *c*; data phase in *c+1*; ``s_dbg_rvalid`` in *c+2*. With
  a zero-wait memory *c* = 1, so the response is in cycle 3.

The fault event of a refused RAM-window request (``fev_b``) is raised in cycle 1.

Bring-up cycle steal, core requesting every cycle, zero-wait memory::

   cycle          0      1      2      3
   s_dbg_req     _/^^^^^^\_____________
   s_dbg_grant   ^^^^^^^^\_____________/^^   (slot empty / busy)
   slot              -  < B  >
   m_mem_req     ^^^^^^^^^^^^^^^^^^^^^^^^^
   owner            core  dbg   core  core
   m_mem_addr     < C0 >< B  >< C1 >< C2 >
   s_core_addr    < C0 >< C1 >< C1 >< C2 >
   s_core_pause  ________/^^^^^^\_________  (one cycle)
   s_dbg_rvalid  ______________________/^^^^^^\
   s_dbg_rdata                         < DB >

Request checks
==============

``kg_req_classify`` classifies one request (address, enables, protection
armed), combinationally:

* *RAM window*: window is ``000``. *Alias*: RAM window and the alias field not
  zero. *Protected hit*: RAM window, enables not zero, protection armed and the
  RAM word index below ``PROTECT_TOP``.
* *Legal enables*: ``0000``, ``0001``, ``0010``, ``0100``, ``1000``, ``0011``,
  ``1100``, ``1111``. Anything else (for example ``0110`` on a halfword store)
  is illegal, in every window.

.. list-table:: Check faults, in priority order
   :header-rows: 1

   * - code
     - value
     - condition
     - action
   * - NONE
     - 0
     - none of the below
     - request passes unchanged
   * - PROTOCOL
     - 1
     - core only: the core's request differs from the one it held in a paused
       cycle (address, enables, or the write data of a write), or it was
       dropped while paused (charged to the next request)
     - enables forced to zero
   * - ILLEGAL_BE
     - 2
     - enables not legal
     - enables forced to zero (the access goes to memory as a read)
   * - ALIAS
     - 3
     - alias (reads are flagged too)
     - enables forced to zero; the address is passed unchanged
   * - PROTECTED
     - 4
     - protected hit
     - enables forced to zero
   * - TIMEOUT
     - 5
     - un-granted for TIMEOUT cycles
     - aborted (see Watchdog)

The action of several conditions is their union, always "no write"; the code
is the first in the table. A blocked core access still takes the memory's grant,
so a fault never adds a cycle. Addresses outside the RAM window go to the memory
port unchanged (peripherals, external memory), with the enable check applied.

Protection arms in the cycle after the synchronized ``boot_done`` is first seen
high and stays armed until reset; it applies to both masters. A request already
presented when protection arms keeps the check result of its first cycle (a
paused core request, or a bring-up request checked at accept), so that arming
never changes a request the memory may have seen; every request presented after
arming is checked against it. ``kg_sync2`` is
two flops, so with ``boot_done`` high before edge *e* the protection is armed
from the cycle after edge *e+2*.

Hold rule and once-per-request (``kg_req_check``)
-------------------------------------------------

``kg_req_check`` registers, at every edge where the core is paused
(``s_core_req & ~s_core_grant``), the held address, enables, write data and
check code, and a *paused* flag (cleared at every other edge). The held address,
enables, data and code are data registers (not reset): they are read only while
the paused flag is set, and every edge that sets it loads them. In cycle *t*:

* *continuation*: paused flag set, ``s_core_req`` high, address and enables
  equal to the held ones, and, if the held enables are not zero (a write,
  whatever the legality of its pattern), the write data equal to the held
  data. The write data of a paused read is not compared. The request keeps the
  held check code, so neither a change of the protection state nor anything
  else can change a paused request.
* *hold break*: paused flag set and the request is not a continuation (address,
  enables or a write's data changed, or ``s_core_req`` low).
  ``creq_hold_break`` is high in that cycle.
* *first cycle*: ``s_core_req`` high and not a continuation. The code is
  PROTOCOL if this cycle is a hold break or a drop is pending, otherwise the
  classifier's code.
* a hold break with ``s_core_req`` low sets a *drop pending* flag, which
  charges PROTOCOL to the next cycle with ``s_core_req`` high and is then
  cleared.

A change of a paused write's data is handled exactly like a change of its
address: the changed request is forwarded in that cycle with enables zero (so
the changed data never reaches a bank), it is the first cycle of a new request
whose code is PROTOCOL, and, if it is paused in turn, its continuation keeps
that code, so the break is charged once.

The data compare sits on the zero-latency core path beside the address compare;
both compare the port against registers, so the compare adds gate depth in
parallel with the address compare, not in series with it.

Each request is reported once, by its transaction record at completion (see
Trace); a request that stays paused is never reported again. A request that is
replaced by a hold break is not completed and leaves no record; its successor
carries the PROTOCOL code.

Arbiter
=======

``kg_arbiter`` owns the memory port. In cycle *t*:

1. **Lock.** If in *t-1* the port carried a request that was neither granted
   nor aborted (``m_mem_req & ~m_mem_grant``), the port is locked to the same
   owner in *t*. A locked core owner that breaks its hold rule keeps the port
   for that cycle (its changed request, or no request, goes out); the
   bring-up never preempts a request the memory has seen.
2. **Choice.** Unlocked: if both a bring-up memory request and a core request
   are present, the bring-up wins, unless the bring-up owned the port in
   cycle *t-1*; then the core goes first. If only one is present it wins. If
   none, the owner is the core.
3. **Cost.** The core, when it loses a cycle, is paused for exactly that cycle
   and presents the same request again (a continuation, not a fault).
4. **Same-cycle arrival.** A bring-up request first seen in cycle 0 is still in
   its accept slot in cycle 0, so the core's access in cycle 0 is performed
   first and the bring-up's from cycle 1. Two writes to the same word in one
   cycle therefore end with the bring-up's bytes, merged per lane over the
   core's.

With one bring-up access outstanding, the bring-up can never present two
consecutive cycles unless locked, so rule 2's exception does not act at
present; it bounds the core's loss if a deeper bring-up queue is added.

Outputs, with ``owner_dbg`` from rules 1 and 2 and ``abort_now`` from the
watchdog:

* ``m_mem_req = (owner_dbg ? dreq_valid : creq_valid) & ~abort_now``;
* ``m_mem_addr``, ``m_mem_wdata``: the owner's; ``m_mem_we``: the owner's
  sanitized enables while ``m_mem_req`` is high, zero otherwise;
* ``s_core_grant = ~owner_dbg & creq_valid & ((m_mem_req & m_mem_grant) | abort_now)``;
* bring-up completion ``dbg_done = owner_dbg & dreq_valid & ((m_mem_req & m_mem_grant) | abort_now)``;
* data phase: a core access granted by the memory in *t* returns
  ``m_mem_rdata`` to the core in *t+1*; a bring-up completion in *t* gives
  ``dbg_rdata_valid`` in *t+1* with ``dbg_rdata`` = ``m_mem_rdata`` (zero if it
  was aborted) and ``dbg_rdata_timeout`` = aborted.

Figures with a zero-wait memory and the core requesting every cycle: a
bring-up RAM access gives ``s_dbg_rvalid`` 3 cycles after the first cycle of its
``s_dbg_req`` (target: at most 3) and pauses the core for 1 cycle (target: at
most 1). Register-window and refused accesses cost the core nothing.

With memory wait states, a bring-up RAM access accepted in cycle *a* gives
``s_dbg_rvalid`` 3 + *R* + *W* cycles after the first cycle of its ``s_dbg_req``
and pauses the core for 1 + *W* cycles beyond the core's own wait states, where
*R* is the number of wait states still to come from cycle *a* of the core access
in progress (the lock keeps the port until its grant) and *W* the wait states of
the bring-up access itself. With at most *Lmax* wait states per access: latency
at most 3 + 2 *Lmax*, core cost at most 1 + *Lmax*. With a stuck memory the
bring-up waits for the abort.

Watchdog and abort
==================

``kg_watchdog`` counts consecutive un-granted memory-port cycles
(``m_mem_req & ~m_mem_grant``), whoever owns the port; the count clears on a
granted or idle cycle. Cycle 0 is the first un-granted cycle, and in cycle *k*
the registered count is *k*. When the registered count has reached TIMEOUT,
``abort_now`` is high: that cycle (cycle 256 by default) is the abort cycle.
``abort_now`` comes from the registered count alone.

In the abort cycle:

* ``m_mem_req`` is low, so nothing is transferred; a grant that arrives in this
  cycle is ignored and consumed by nobody;
* the owner is completed: ``s_core_grant`` is high (``s_core_pause`` was high
  for exactly TIMEOUT cycles), or the bring-up slot completes;
* the data phase after the abort returns zero to the owner; an aborted write
  never reaches memory;
* the transaction record of the owner's request carries the timed-out flag,
  and its code is TIMEOUT unless the request already had a check code.

A grant in cycle TIMEOUT-1 completes normally with no fault; a grant in cycle
TIMEOUT+1 belongs to whatever request is then on the port. The abort leaves no
state behind (the count is zero, the port unlocked): the next cycle is an
ordinary one. A core owner that drops its request in the abort cycle has
nothing left to abort; no record is made. A core owner that changes its request
in the abort cycle (a hold break) has the new request completed by the abort:
``s_core_grant`` is high, nothing reaches memory, the data phase returns zero,
and its record carries PROTOCOL with the timed-out flag. A request that replaces
a paused one by a hold break inherits the watchdog count, so it can be aborted
after fewer than TIMEOUT un-granted cycles of its own.

Abort with the grant arriving in the abort cycle (TIMEOUT = 256)::

   cycle          254    255    256    257
   m_mem_req     ^^^^^^^^^^^^^^\______/^^^^
   m_mem_grant   ______________/^^^^^^\____  (ignored in 256)
   watchdog cnt   254    255    256    0
   abort_now     ______________/^^^^^^\____
   s_core_grant  ______________/^^^^^^\____
   s_core_pause  ^^^^^^^^^^^^^^\______/^^^^  (next request, new count)
   s_core_rdata                       < 0  >

Internal buses
==============

Checked request (``kg_req_check`` to ``kg_arbiter``), separate wires:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``creq_valid``
     - 1
     - ``s_core_req``
   * - ``creq_addr``
     - ``ADDR_W``
     - ``s_core_addr_next``
   * - ``creq_we``
     - 4
     - sanitized enables: ``creq_we_orig`` if the code is NONE, else zero
   * - ``creq_we_orig``
     - 4
     - ``s_core_we_next``
   * - ``creq_wdata``
     - 32
     - ``s_core_wdata``
   * - ``creq_code``
     - 3
     - check code of this request
   * - ``creq_first``
     - 1
     - first cycle of this request
   * - ``creq_hold_break``
     - 1
     - the core broke its hold rule in this cycle

Transaction record, 96 bits (``rec_data``, with ``rec_valid``), emitted by the
arbiter once per memory-port request at its completion (grant or abort). It is
also the trace entry format. Bits and the three 32-bit read-out words:

.. list-table::
   :header-rows: 1

   * - bits
     - word.bits
     - field
   * - 29:0
     - 0.29:0
     - word address, zero-extended from ``ADDR_W``
   * - 30
     - 0.30
     - timed out (aborted)
   * - 31
     - 0.31
     - owner: 0 core, 1 bring-up
   * - 63:32
     - 1.31:0
     - write data as presented on the memory port
   * - 67:64
     - 2.3:0
     - requested (original) enables
   * - 70:68
     - 2.6:4
     - fault code (check code; TIMEOUT if aborted without one)
   * - 79:71
     - 2.15:7
     - wait cycles: watchdog count at completion (at most TIMEOUT, which the
       parameter range keeps within the field's 511)
   * - 95:80
     - 2.31:16
     - timestamp: cycle counter bits 15:0 at completion

Fault event, 39 bits (``fev_*``):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - enables
   * - 33:4
     - word address, zero-extended
   * - 34
     - owner: 0 core, 1 bring-up
   * - 37:35
     - fault code (non-zero when valid)
   * - 38
     - valid

All fields of a fault event are zero while it is not valid. Two fault events
can occur in one cycle: ``fev_a``, built in the top level from
a transaction record with a non-zero code, and ``fev_b``, from a refused
bring-up request. They are taken in that order.

Field positions, codes and register offsets are named once, as localparams, in
``rtl/kg_defs.vh``, which every module includes inside its body.

Trace, fault logger and registers
=================================

Trace (``kg_trace``, ``kg_trace_store``)
----------------------------------------

The trace records every memory-port transaction record, core and bring-up, in
the cycle of its completion. Register-window and refused bring-up accesses are
not memory-port transactions and are not recorded; a refused one is still a
fault event (``fev_b``, below) and, when reported, freezes the trace like any
other first fault. TRACE_DEPTH entries of 96 bits live in ``kg_trace_store``, a
flop array with no reset; only the write pointer, the entry count and the frozen
flag are reset, and no entry is read before it is written.

At the edge ending cycle *t*, in this order:

1. a re-arm write (``TRACE_CTRL`` bit 0) empties the trace and arms it; the
   record of cycle *t* is discarded with the old content;
2. otherwise, if the trace is armed and ``rec_valid``: the record is written as
   the newest entry (pointer +1, count +1 up to TRACE_DEPTH, oldest entry
   overwritten when full); if its code is non-zero and enabled in the fault
   mask, the trace freezes;
3. otherwise (no re-arm), if the trace is armed and ``fev_b`` is valid with its
   code enabled in the fault mask, the trace freezes, after writing the cycle's
   record if there is one (``fev_a`` comes before ``fev_b``);
4. a freeze-now write (``TRACE_CTRL`` bit 1) freezes the trace.

A trace frozen by a memory-port fault holds that transaction as its newest
entry; one frozen by a refused bring-up request holds the memory-port
transactions up to and including that cycle, and the fault record holds the
refused request. Entry *i* reads out
oldest first: *i* = 0 is the oldest; an index not below the count reads zero.

Fault logger (inside ``kg_regs``)
---------------------------------

A fault event is *reported* when its code's bit is set in ``FAULT_MASK`` as it
stands in that cycle (a mask write takes effect from the next cycle, for the
logger and the trace alike).
Masking stops reporting and freezing, never blocking or the response. At the
edge ending cycle *t*, writes of cycle *t* act first, then the cycle's reported
events (``fev_a`` before ``fev_b``):

* *first fault*: if ``fault`` is clear (after this cycle's clear), the first
  reported event is recorded: code, owner, address, enables, and the full
  cycle counter; ``fault`` sets and ``fault_code`` shows the code;
* *sticky status*: bit *code* sets for every reported event;
* *fault count*: adds the number of reported events, saturating at 65535;
* *longest wait*: the largest record wait field seen (every record, faulting or
  not).

``fault`` and ``fault_code`` are registered; they stay until a write-one-to-clear
of ``FAULT_STATUS`` bit 0 or reset.

Register window (``kg_regs``)
-----------------------------

Word offset ``off = s_dbg_addr[7:0]``. Reads of a mapped offset answer OKAY.
Writes are full-word (enables ``1111``); writes to read-only offsets are ignored
and answer OKAY. Unmapped offsets answer DECODE and have no effect.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - content
   * - 0x00
     - ``ID``
     - RO
     - ``0x4B470100``: [31:16] ``0x4B47`` ("KG"), [15:8] major version 1,
       [7:0] minor version 0 (release 1.0)
   * - 0x01
     - ``CONFIG0``
     - RO
     - [7:0] ADDR_W, [15:8] RAM_BYTES_LOG2, [31:16] TRACE_DEPTH
   * - 0x02
     - ``CONFIG1``
     - RO
     - [31:0] TIMEOUT
   * - 0x03
     - ``PROTECT``
     - RO
     - [30:0] PROTECT_TOP, [31] protection armed
   * - 0x04
     - ``FAULT_STATUS``
     - RW1C
     - [0] fault, [5:1] sticky bit per code 1..5; write 1 to clear
   * - 0x05
     - ``FAULT_INFO``
     - RO
     - first fault: [2:0] code, [3] owner, [7:4] enables; zero while fault clear
   * - 0x06
     - ``FAULT_ADDR``
     - RO
     - first fault: [29:0] word address; zero while fault clear
   * - 0x07
     - ``FAULT_TIME``
     - RO
     - first fault: cycle counter; zero while fault clear
   * - 0x08
     - ``FAULT_COUNT``
     - RW
     - [15:0] reported faults, saturating; any write clears
   * - 0x09
     - ``MAX_WAIT``
     - RW
     - [8:0] longest memory-port wait seen; any write clears
   * - 0x0A
     - ``FAULT_MASK``
     - RW
     - [5:1] report enable per code; reset ``0x3E``; other bits read zero
   * - 0x0B
     - ``TRACE_CTRL``
     - RW
     - write: [0] re-arm, [1] freeze now; read: [0] frozen, [15:8] count
   * - 0x0C
     - ``CYCLE``
     - RO
     - free-running cycle counter (reset to zero)
   * - 0x80 + 4\ *i* + *w*
     - ``TRACE``
     - RO
     - entry *i* (0 = oldest) word *w* (0..2; *w* = 3 reads zero), for
       *i* < TRACE_DEPTH; beyond that DECODE

Unit interfaces
===============

Every unit takes ``clk`` and ``rst`` (stateful units) and the parameters it
needs, with the same names and defaults as the top level. Widths:
``AW = ADDR_W``, ``TIW = $clog2(TRACE_DEPTH)``, ``TCW = $clog2(TRACE_DEPTH+1)``.

``kg_req_classify`` (``ADDR_W``, ``RAM_BYTES_LOG2``, ``PROTECT_TOP``),
combinational:

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``addr``
     - in
     - AW
     - word address
   * - ``we``
     - in
     - 4
     - enables
   * - ``protect_armed``
     - in
     - 1
     - protection armed
   * - ``in_ram``
     - out
     - 1
     - window ``000``
   * - ``in_regs``
     - out
     - 1
     - window ``111``
   * - ``code``
     - out
     - 3
     - ILLEGAL_BE, ALIAS, PROTECTED or NONE (in that priority)
   * - ``we_safe``
     - out
     - 4
     - ``we`` if code is NONE, else zero

``kg_req_check`` (``ADDR_W``, ``RAM_BYTES_LOG2``, ``PROTECT_TOP``): inputs
``s_core_req``, ``s_core_addr_next``, ``s_core_we_next``, ``s_core_wdata``,
``core_grant`` (the top's ``s_core_grant``, used only for registered state),
``protect_armed``; outputs the checked request ``creq_valid``, ``creq_addr``,
``creq_we``, ``creq_we_orig``, ``creq_wdata``, ``creq_code``, ``creq_first``,
``creq_hold_break``. No output depends on ``core_grant`` combinationally.

``kg_watchdog`` (``TIMEOUT``): inputs ``port_req`` (``m_mem_req`` as issued),
``port_grant`` (``m_mem_grant``); outputs ``abort_now`` and ``wait_count`` [8:0]
(the registered count, zero-extended; the TIMEOUT range keeps it within 511).

``kg_arbiter`` (``ADDR_W``): inputs the checked request (``creq_valid``,
``creq_addr``, ``creq_we``, ``creq_we_orig``, ``creq_wdata``, ``creq_code``),
the bring-up memory request ``dreq_valid``, ``dreq_addr`` [AW], ``dreq_we``
[4], ``dreq_wdata`` [32], ``abort_now``, ``wait_count`` [9], ``timestamp`` [16],
``m_mem_grant``, ``m_mem_rdata``; outputs ``m_mem_req``, ``m_mem_addr``,
``m_mem_we``, ``m_mem_wdata``, ``core_grant``, ``core_rdata`` [32],
``dbg_done``, ``dbg_rdata_valid``, ``dbg_rdata`` [32], ``dbg_rdata_timeout``,
``rec_valid``, ``rec_data`` [96].

``kg_dbg_port`` (``ADDR_W``, ``RAM_BYTES_LOG2``, ``PROTECT_TOP``): inputs
``s_dbg_req``, ``s_dbg_addr``, ``s_dbg_we``, ``s_dbg_wdata``,
``protect_armed``, ``dbg_done``, ``dbg_rdata_valid``, ``dbg_rdata`` [32],
``dbg_rdata_timeout``, ``reg_rdata`` [32], ``reg_decode_err``; outputs
``s_dbg_grant``, ``s_dbg_rvalid``, ``s_dbg_rdata``, ``s_dbg_rresp`` [2],
``dreq_valid``, ``dreq_addr``, ``dreq_we``, ``dreq_wdata``, ``reg_valid``
(register access this cycle), ``reg_write``, ``reg_offset`` [8],
``reg_wdata`` [32], ``fev_b`` [39].

``kg_regs`` (all five parameters): inputs ``reg_valid``, ``reg_write``,
``reg_offset`` [8], ``reg_wdata`` [32], ``fev_a`` [39], ``fev_b`` [39],
``rec_valid``, ``rec_wait`` [9], ``protect_armed``, ``cycle_count`` [32],
``trace_frozen``, ``trace_count`` [TCW], ``trace_rd_data`` [32]; outputs
``reg_rdata`` [32] and ``reg_decode_err`` (combinational, for the access of
this cycle), ``fault``, ``fault_code`` [3], ``fault_mask`` [8], ``trace_rearm``,
``trace_freeze`` (one-cycle strobes, combinational from the write of this
cycle), ``trace_rd_index`` [TIW], ``trace_rd_word`` [2].

``kg_trace`` (``TRACE_DEPTH``): inputs ``rec_valid``, ``rec_data`` [96],
``fev_b`` [39], ``fault_mask`` [8], ``rearm``, ``freeze``, ``rd_index`` [TIW], ``rd_word`` [2];
outputs ``frozen``, ``count`` [TCW], ``rd_data`` [32] (entry ``rd_index``,
oldest first, word ``rd_word``; zero for an index not below the count or word
3).

``kg_trace_store`` (``DEPTH``, ``WIDTH``): ``clk``, ``wr_en``, ``wr_addr``
[TIW], ``wr_data`` [WIDTH], ``rd_addr`` [TIW], ``rd_data`` [WIDTH]
(combinational read). No reset.

``kg_sync2``: ``clk``, ``rst``, ``async_in``, ``sync_out``.

Instance names in ``kite_guard`` (the bound checkers refer to them):
``u_sync_boot``, ``u_req_check``, ``u_arbiter``, ``u_watchdog``,
``u_dbg_port``, ``u_regs``, ``u_trace``; inside ``u_req_check`` the classifier
is ``u_classify``, inside ``u_dbg_port`` it is ``u_classify``, inside
``u_trace`` the array is ``u_store``. Top-level nets: ``protect_armed_reg``,
``cycle_count_reg``, ``fev_a``, ``rec_valid``, ``rec_data``.

``kite_guard`` holds, besides the instances: the protection-armed flop
(set when ``kg_sync2``'s output is high, cleared by reset), the 32-bit cycle
counter, ``s_core_pause`` and ``fev_a``.

Reset and idle
==============

Every control flop resets synchronously: the checker's paused and drop flags,
the arbiter's lock, owner and data-phase flags, the watchdog count, the
bring-up slot and response flags, the synchronizer, protection armed, the cycle
counter, the trace pointer, count and frozen flag, and every register and fault
flag. The trace array and the data fields of the held request, the slot and the
fault record are not reset; nothing reads them before they are written, and the
register window reads the fault record as zero while ``fault`` is clear.

The reset is an ordinary synchronous one: in the first cycle with ``rst`` high
the outputs still follow the state from before; from the first reset edge on
the state is the reset state. The combinational core path stays live during
reset (a request is checked and forwarded as from an empty state after the
first reset edge); nothing is recorded, and a bring-up request is not accepted
at a reset edge.

*Idle*: no memory request of the guard's own (bring-up slot empty), watchdog
count zero, no data phase pending, response empty, ``fault`` clear, trace empty
and armed. From any initial state the guard is idle at most 4 cycles after the
first edge at which ``rst`` is sampled high (target); by design it is idle after
that first edge.

Timing and implementation
=========================

sky130hd, 50 MHz (20 ns), slow (ss, 100 C, 1.60 V) and fast (ff, -40 C,
1.95 V) corners. Port budget: inputs arrive 6 ns after the edge, outputs are
required 6 ns before it, so the combinational core path has 8 ns; every
register-to-register path has the full period. All storage is flops (about
3,300), nothing maps to a memory macro, and the block is expected well under
15,000 cells.

Targets and the make targets that measure them
==============================================

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - illegal enable patterns blocked in 200,000 random requests
     - 100%
     - ``make test`` (top-level random test)
   * - every abort at exactly TIMEOUT un-granted cycles
     - one histogram bin, at 256
     - ``make test`` (top-level timeout tests)
   * - idle after reset from random initial state, at least 100 seeds
     - at most 4 cycles
     - ``make test`` (top-level reset test)
   * - bring-up latency, zero-wait memory, full core load, 10,000 accesses
     - at most 3 cycles
     - ``make test`` (top-level bring-up test)
   * - core pause cycles per bring-up RAM access, same conditions
     - at most 1
     - ``make test`` (top-level bring-up test)
   * - lint, elaboration clean
     - no warning unwaived
     - ``make lint``, ``make elab``
   * - RTL line and branch coverage; test-plan cover points
     - at least 90% each; every point hit
     - ``make coverage``
   * - key control properties
     - proved, unbounded
     - ``make formal``
   * - one-line RTL mutants
     - 30 killed, at most 2 waived
     - ``make mutants``
   * - layout at 20 ns, slow and fast corners
     - every net routed, no router DRC violation, no negative setup or hold
       slack, core path within 8 ns
     - ``make pnr``
   * - size
     - about 3,300 flops, well under 15,000 cells
     - ``make pnr``

Verification
============

* Top level: a C++ Verilator harness with the bound SystemVerilog checkers
  compiled in (``--assert``), a cycle-accurate C++ reference model of the guard
  written from this specification, a model of the four byte banks with
  programmable grant latency and stuck-grant modes plus a peripheral region, a
  small MIPS-I instruction-set model running a hand-assembled GCD routine, and
  random core and bring-up traffic on fixed seeds. Every DUT output is compared
  with the model every cycle after the first reset edge.
* Units: each unit has its own self-checking test with an independent model.
* Bound checkers (``rtl/sva/``): handshakes and invariants of every unit and the
  top, on under ``--assert`` in every simulation.
* Sign-off: SymbiYosys proofs of the key control properties, each also a
  concurrent property in the bound checkers; line, branch and cover-point
  coverage of all tests against the test plan (*kite-guard: test plan*); a table
  of one-line RTL mutants, each run against the test that must catch it; the
  layout with its per-corner timing and the netlist's gate-level tests.

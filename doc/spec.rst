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

Release 1.1 adds, all reached through the bring-up port's register window and
with the ports of release 1.0 unchanged: two programmable write-protect windows
checked on the zero-latency core path, two watchpoints on the transaction
record, a trace capture filter with a post-trigger count, a run-time timeout
limit and five event counters.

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
     - un-granted memory-port cycles after which the access is aborted: the
       reset value and the largest legal value of the run-time limit
       ``TIMEOUT_LIMIT``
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
     - asynchronous; its first high arms write protection; a level: once high it
       stays high for at least two ``clk`` periods (a shorter pulse may be missed)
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
* *Window hit*: RAM window, enables not zero, and for either write-protect
  window *n*: enabled, ``WINn_BASE`` <= RAM word index < ``WINn_LIMIT`` (see
  Write-protect windows). It gives the code PROTECTED, exactly as a protected
  hit does, and needs no protection arming.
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
     - protected hit or window hit
     - enables forced to zero
   * - TIMEOUT
     - 5
     - un-granted for the timeout limit's cycles
     - aborted (see Watchdog)
   * - WATCH
     - 6
     - a watchpoint matched a transaction record (not a check: see Watchpoints)
     - none: the access is neither blocked nor changed

The action of several conditions is their union, always "no write"; the code
is the first in the table. A blocked core access still takes the memory's grant,
so a fault never adds a cycle. Addresses outside the RAM window go to the memory
port unchanged (peripherals, external memory), with the enable check applied.

Protection arms in the cycle after the synchronized ``boot_done`` is first seen
high and stays armed until reset; it applies to both masters. The write-protect
windows follow the same rule for a change of their registers. A request already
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

Besides the held code, the checker registers the *held permit* (the request's
write permit, below, at the same edges) so that the enables of a continuation
need no compare of the held code.

Write-protect windows
=====================

Two windows over the RAM, each a range of RAM word indices
[``WINn_BASE``, ``WINn_LIMIT``) with an enable bit and a lock bit in
``WINn_CTRL`` (register map below). A write by either owner into an enabled
window is handled exactly as a write into the ``PROTECT_TOP`` region is for
that owner:

* core: the check code is PROTECTED and the enables are forced to zero in the
  same cycle (the access goes to memory as a read and is recorded with
  PROTECTED);
* bring-up: the request is refused at accept with BLOCKED and raises a
  PROTECTED fault event (``fev_b``); it never reaches the memory port;
* when reported (``FAULT_MASK`` bit 4), the fault is logged and freezes the
  trace like any PROTECTED fault.

Reads are never affected. A window with ``WINn_LIMIT`` <= ``WINn_BASE`` is
empty. The compare takes the RAM word index ``addr[RAM_WORDS_W-1:0]`` in the RAM
window (``000``); an aliased address is ALIAS, first in priority. Windows do
not depend on ``boot_done``: an enabled window protects from the cycle after its
register write.

.. list-table:: Window registers (n = 0, 1)
   :header-rows: 1

   * - register
     - bits
     - reset
     - meaning
   * - ``WINn_CTRL``
     - [0] enable, [1] lock
     - 0
     - lock, once written 1, makes ``WINn_CTRL``, ``WINn_BASE`` and
       ``WINn_LIMIT`` read-only until reset; the write that sets lock is
       itself performed in full (its enable bit included)
   * - ``WINn_BASE``
     - [``RAM_WORDS_W``:0]
     - 0
     - first protected RAM word index
   * - ``WINn_LIMIT``
     - [``RAM_WORDS_W``:0]
     - 0
     - first RAM word index above the window (``2**RAM_WORDS_W`` covers the top
       word)

Bits above ``RAM_WORDS_W`` of a base or limit write are ignored and read zero.
A write to a locked window's register is ignored and answers OKAY, like a write
to a read-only register.

**Timing of a change.** A window register write in cycle 1 of its register
slot takes effect at the edge ending that cycle: the window applies to every
request *first checked* from the next cycle on. A request already presented
keeps the check result of its first cycle, as with protection arming: a paused
core request keeps its held code and held permit (the continuation rule), and a
bring-up request is checked once, in its accept cycle. So enabling a window
never changes a request the memory may have seen, and disabling one never lets
a paused, already-blocked write through.

**The rule that formal and the checkers state.** No write into an enabled
window reaches ``m_mem_we``, read as: in a cycle where the memory port carries
a write request (requested enables not zero) of either owner whose RAM word
index lay inside a window as that window stood (enable, base, limit) in the
cycle the request was first checked (the core's first cycle of the request,
``creq_first``; the bring-up's accept cycle), ``m_mem_we`` is zero. A window enabled after that cycle does not apply to the request.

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
  sanitized enables while ``m_mem_req`` is high, zero otherwise, built as
  ``(core_sel & creq_valid & ~abort_now & creq_we) | (dbg_sel & ~abort_now &
  dreq_we)`` with the two selects of Timing and implementation
  (``core_sel & creq_valid`` is ``~owner_dbg & creq_valid``, ``dbg_sel`` is
  ``owner_dbg & dreq_valid``);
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
the registered count is *k*. When the registered count has reached the
registered timeout limit *L* (``TIMEOUT_LIMIT``, reset value TIMEOUT),
``abort_now`` is high: that cycle (cycle 256 by default) is the abort cycle.
``abort_now`` comes from the registered count and the registered limit alone
(``count >= L``), never from this cycle's grant or a register write of this
cycle. Below, TIMEOUT in the abort rules stands for *L*.

Run-time timeout limit
----------------------

``TIMEOUT_LIMIT`` holds *L* in [8:0]; legal values are 2 .. TIMEOUT (the
parameter is the largest limit the counter is built for). A write of a value
outside 2 .. TIMEOUT (bits 31:9 included) is ignored: *L* keeps its value and
the write answers OKAY. A legal write in cycle 1 of its register slot sets *L*
at the edge ending that cycle; the count is not touched.

A change while a request waits: in every cycle the abort decision compares the
count reached so far with the limit in force in that cycle. So a waiting
request is aborted in the first cycle in which its count is at least the limit
of that cycle. With count *k* in the first cycle that has the new limit *L'*:
if *k* < *L'* the abort comes at count *L'*; if *k* >= *L'*, that first cycle
is the abort cycle. Raising the limit lets the waiting request wait up to
*L'*. The record's wait field is the count at
completion, at most TIMEOUT.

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
   * - ``creq_permit``
     - 1
     - write permit: ``s_core_req`` high and the code NONE, built as the flat
       AND of Timing and implementation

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

All fields of a fault event are zero while it is not valid. Three fault
events can occur in one cycle: ``fev_w``, a watchpoint hit on the *previous*
cycle's transaction record (code WATCH, with that record's owner, address and
requested enables; registered, see Watchpoints); ``fev_a``, built in the top
level from this cycle's transaction record with a non-zero code; and
``fev_b``, from a refused bring-up request. They are taken in record order:
``fev_w``, then ``fev_a``, then ``fev_b``. A record that carries a check (or
TIMEOUT) code and also hits a watchpoint therefore gives two events in two
consecutive cycles, the check code first (``fev_a`` in the record's cycle,
``fev_w`` in the next): the first-fault record names the check code if it is
reported, both sticky bits set, and the fault count adds both.

Watchpoints
===========

Two watchpoints (``kg_watch``) watch the transaction record: every memory-port
record, core or bring-up, granted or aborted, with or without a check code.
Refused bring-up requests and register-window accesses make no record and are
not watched. A hit never blocks or changes the access; it is a fault event of
code WATCH (``fev_w``), reported through ``FAULT_MASK`` bit 6 like any fault
(first-fault record, sticky status, count, trace freeze, ``fault``). Bit 6 of
``FAULT_MASK`` is clear at reset, so watch hits are not reported until the
mask enables them.

Watchpoint *n* hits a record (``rec_valid``) when all of these hold:

.. list-table::
   :header-rows: 1

   * - term
     - from ``WATCHn_*``
     - holds when
   * - enabled
     - ``CTRL`` [0]
     - set
   * - kind
     - ``CTRL`` [1] reads, [2] writes
     - requested enables zero and [1] set, or requested enables not zero and
       [2] set (a write blocked to a read is still a write)
   * - owner
     - ``CTRL`` [3] core, [4] bring-up
     - the bit of the record's owner is set ([3] for a core record, [4] for a
       bring-up record)
   * - address
     - ``ADDR``, ``AMASK`` [``ADDR_W``-1:0]
     - ``(rec_addr ^ ADDR) & AMASK`` is zero (a mask bit of 1 compares that bit;
       ``AMASK`` zero matches every address)
   * - data
     - ``DATA``, ``DMASK`` [31:0]
     - ``DMASK`` is zero, or the record is a write (requested enables not zero)
       and ``(rec_wdata ^ DATA) & DMASK`` is zero

The watch compares the record in the record's own cycle, off the core path,
and registers the result: the hit flags and the hit record's owner, address
and requested enables are flops, and the WATCH event ``fev_w`` is valid in the
cycle *after* the record (cycle *t+1* for a record of cycle *t*), with the
watch registers as they stand in cycle *t* (compare) and ``FAULT_MASK`` as it
stands in *t+1* (reporting). The compare thus ends in flops and lengthens no
path of the trace or the fault logger. What the frozen trace then holds: the
hit record is stored in its own cycle if it passes the capture filter (a hit
does not make it pass); the trigger acts at the edge ending *t+1*, after that
cycle's record, if any, is stored under the filter; so with post-trigger count
0 the frozen trace ends with the hit record followed by at most one more record
(the one completed in *t+1*). With post-trigger count *N* the *N* records
stored after the trigger edge follow. Two watchpoints hitting one record give
one WATCH event; ``WATCH_STATUS`` [*n*] records which watchpoint hit (sticky,
set at the edge ending *t+1* whatever the mask, write one to clear; a clear in
*t+1* and the hit together leave the bit set). A watch register write takes
effect from the next cycle. A reset clears a pending hit.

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

The trace has three states: *armed* (recording, waiting for a trigger),
*post-trigger* (recording the last *N* records after a trigger) and *frozen*.
``trace_frozen`` is the frozen state; ``TRACE_CTRL`` reads the post-trigger
state in bit 1.

**Capture filter** (``TRACE_CFG`` [1:0], reset 0). A record *passes* the
filter when:

.. list-table::
   :header-rows: 1

   * - mode
     - name
     - a record passes when
   * - 0
     - all
     - always (release 1.0 behaviour)
   * - 1
     - writes
     - its requested enables are not zero
   * - 2
     - faults
     - its code field is not NONE (the fault mask is not consulted; a watch
       hit is known only in the next cycle and does not make a record pass)
   * - 3
     - owner
     - its owner bit equals ``TRACE_CFG`` [2] (0 core, 1 bring-up)

The filter decides only what is kept: every record still reaches the fault
logger, the watchpoints, ``MAX_WAIT`` and the event counters.

**Trigger.** A record is a *trigger* when its code is enabled in the fault
mask (``fev_a`` reported); a reported ``fev_w`` (a watch hit on the previous
cycle's record, bit 6 enabled) and a reported ``fev_b`` are triggers too, with
no record of their own in the cycle. Only the armed state takes triggers.

**Post-trigger count** *N* (``TRACE_CFG`` [``8+TIW-1``:8], 0 .. TRACE_DEPTH-1,
reset 0). *N* is taken from ``TRACE_CFG`` at the trigger edge; a later write of
``TRACE_CFG`` does not change a post-trigger phase in progress.

At the edge ending cycle *t*, in this order:

1. a re-arm write (``TRACE_CTRL`` bit 0) empties the trace and arms it; the
   record of cycle *t* is discarded with the old content;
2. otherwise, in the armed state, a record of cycle *t* is stored as the newest
   entry (pointer +1, count +1 up to TRACE_DEPTH, oldest entry overwritten when
   full) if it passes the filter *or is itself the trigger*: a record whose own
   code triggers is always stored, even when the filter would drop it. If cycle
   *t* has a trigger (the record, a reported ``fev_w`` or a reported ``fev_b``;
   the cycle's record is stored first if it passes), the trace freezes when
   *N* = 0 and otherwise enters the post-trigger state with *N* records left;
3. otherwise, in the post-trigger state, a record that passes the filter is
   stored; when it is the last of the *N*, the trace freezes. Faults in this
   state do not trigger again (they are still logged);
4. a freeze-now write (``TRACE_CTRL`` bit 1) freezes the trace, from the armed
   or the post-trigger state.

With *N* = 0 and filter mode 0 this is release 1.0's behaviour: a trace frozen by a memory-port
fault holds that transaction as its newest entry; one frozen by a refused
bring-up request holds the memory-port transactions up to and including that
cycle, and the fault record holds the refused request. With *N* > 0 the
triggering record is followed by the next *N* stored records, so the read-out
shows the records before and after the fault; the fault record still names the
first fault. Entry *i* reads out oldest first: *i* = 0 is the oldest; an index
not below the count reads zero.

Fault logger (inside ``kg_regs``)
---------------------------------

A fault event is *reported* when its code's bit is set in ``FAULT_MASK`` as it
stands in that cycle (a mask write takes effect from the next cycle, for the
logger and the trace alike).
Masking stops reporting and freezing, never blocking or the response. At the
edge ending cycle *t*, writes of cycle *t* act first, then the cycle's reported
events (``fev_w``, then ``fev_a``, then ``fev_b``):

* *first fault*: if ``fault`` is clear (after this cycle's clear), the first
  reported event is recorded: code, owner, address, enables, and the full
  cycle counter; ``fault`` sets and ``fault_code`` shows the code;
* *sticky status*: bit *code* sets for every reported event;
* *fault count*: adds the number of reported events (0 to 3), saturating at
  65535;
* *longest wait*: the largest record wait field seen (every record, faulting or
  not).

``fault`` and ``fault_code`` are registered; they stay until a write-one-to-clear
of ``FAULT_STATUS`` bit 0 or reset.

Event counters (``kg_counters``)
--------------------------------

Five 32-bit counters, each saturating at ``0xFFFFFFFF``, reset to zero and
cleared by any write to its offset. A clear and an event in the same cycle
leave the count at 1 (the write acts first, as for ``FAULT_COUNT``). Each
counts at the edge ending a cycle *t* with ``rst`` low in which:

.. list-table::
   :header-rows: 1

   * - counter
     - counts a cycle in which
   * - ``CNT_CORE_GRANT``
     - a core record is made and is not timed out: a core access granted by
       the memory (blocked writes included, since they take the grant)
   * - ``CNT_CORE_PAUSE``
     - ``s_core_pause`` is high (arbitration losses and memory wait states
       alike; the abort cycle is not a pause cycle)
   * - ``CNT_DBG_ACCESS``
     - a bring-up record is made (a bring-up memory access completed by a grant
       or an abort; register-window and refused requests are not memory
       accesses)
   * - ``CNT_ABORT``
     - a record is made with the timed-out flag (either owner; an abort whose
       core owner dropped its request makes no record and is not counted)
   * - ``CNT_BLOCKED``
     - a record is made whose requested enables are not zero and whose code is
       PROTOCOL, ILLEGAL_BE, ALIAS or PROTECTED: a write whose enables were
       forced to zero on the memory port (refused bring-up requests never
       reach the port and are not counted)

At most one record is made per cycle, so each counter adds at most 1.

Register window (``kg_regs``)
-----------------------------

Word offset ``off = s_dbg_addr[7:0]``. Reads of a mapped offset answer OKAY.
Writes are full-word (enables ``1111``); writes to read-only offsets are ignored
and answer OKAY. Unmapped offsets (0x26 .. 0x7F, and the trace beyond
TRACE_DEPTH) answer DECODE and have no effect. A register write takes effect
at the edge ending its slot cycle, so it governs the guard from the next cycle.
Register fields narrower than their word read zero above the field and ignore
the bits written there.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - content
   * - 0x00
     - ``ID``
     - RO
     - ``0x4B470101``: [31:16] ``0x4B47`` ("KG"), [15:8] major version 1,
       [7:0] minor version 1 (release 1.1)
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
     - [0] fault, [6:1] sticky bit per code 1..6; write 1 to clear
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
     - [6:1] report enable per code; reset ``0x3E`` (WATCH, bit 6, clear);
       other bits read zero
   * - 0x0B
     - ``TRACE_CTRL``
     - RW
     - write: [0] re-arm, [1] freeze now; read: [0] frozen, [1] post-trigger
       phase, [15:8] count
   * - 0x0C
     - ``CYCLE``
     - RO
     - free-running cycle counter (reset to zero)
   * - 0x0D
     - ``CONFIG2``
     - RO
     - ``0x00050202``: [3:0] write-protect windows (2), [7:4] watchpoints (2),
       [19:16] event counters (5)
   * - 0x0E
     - ``TIMEOUT_LIMIT``
     - RW
     - [8:0] timeout limit *L*, reset TIMEOUT; a write outside 2 .. TIMEOUT is
       ignored
   * - 0x0F
     - ``TRACE_CFG``
     - RW
     - [1:0] capture filter, [2] filter owner, [``8+TIW-1``:8] post-trigger
       count *N*; reset 0; other bits read zero
   * - 0x10, 0x13
     - ``WIN0_CTRL``, ``WIN1_CTRL``
     - RW
     - [0] enable, [1] lock; reset 0; read-only once locked
   * - 0x11, 0x14
     - ``WIN0_BASE``, ``WIN1_BASE``
     - RW
     - [``RAM_WORDS_W``:0] first RAM word index; reset 0; read-only once locked
   * - 0x12, 0x15
     - ``WIN0_LIMIT``, ``WIN1_LIMIT``
     - RW
     - [``RAM_WORDS_W``:0] RAM word index above the window; reset 0; read-only
       once locked
   * - 0x16, 0x1B
     - ``WATCH0_CTRL``, ``WATCH1_CTRL``
     - RW
     - [0] enable, [1] reads, [2] writes, [3] core, [4] bring-up; reset 0
   * - 0x17, 0x1C
     - ``WATCH0_ADDR``, ``WATCH1_ADDR``
     - RW
     - [``ADDR_W``-1:0] word address; reset 0
   * - 0x18, 0x1D
     - ``WATCH0_AMASK``, ``WATCH1_AMASK``
     - RW
     - [``ADDR_W``-1:0] address bits compared (1 = compared); reset 0
   * - 0x19, 0x1E
     - ``WATCH0_DATA``, ``WATCH1_DATA``
     - RW
     - [31:0] write-data value; reset 0
   * - 0x1A, 0x1F
     - ``WATCH0_DMASK``, ``WATCH1_DMASK``
     - RW
     - [31:0] data bits compared; zero: data not compared; reset 0
   * - 0x20
     - ``WATCH_STATUS``
     - RW1C
     - [1:0] sticky hit per watchpoint, set on every hit; write 1 to clear
   * - 0x21
     - ``CNT_CORE_GRANT``
     - RW
     - event counter (see Event counters); any write clears
   * - 0x22
     - ``CNT_CORE_PAUSE``
     - RW
     - event counter; any write clears
   * - 0x23
     - ``CNT_DBG_ACCESS``
     - RW
     - event counter; any write clears
   * - 0x24
     - ``CNT_ABORT``
     - RW
     - event counter; any write clears
   * - 0x25
     - ``CNT_BLOCKED``
     - RW
     - event counter; any write clears
   * - 0x80 + 4\ *i* + *w*
     - ``TRACE``
     - RO
     - entry *i* (0 = oldest) word *w* (0..2; *w* = 3 reads zero), for
       *i* < TRACE_DEPTH; beyond that DECODE

Unit interfaces
===============

Every unit takes ``clk`` and ``rst`` (stateful units) and the parameters it
needs, with the same names and defaults as the top level. Widths:
``AW = ADDR_W``, ``TIW = $clog2(TRACE_DEPTH)``, ``TCW = $clog2(TRACE_DEPTH+1)``,
``WBW = RAM_WORDS_W + 1`` (a window bound).

Window buses: ``win_enable`` [2] (bit *n* is window *n*), ``win_base`` and
``win_limit`` [2*WBW], window *n* in bits [*n*\*WBW +: WBW]. Watch buses, per
watchpoint *n*: ``watch_ctrl`` [10] (5 bits each, layout of ``WATCHn_CTRL``),
``watch_addr`` and ``watch_amask`` [2*AW], ``watch_data`` and ``watch_dmask``
[64], watchpoint *n* in bits [*n*\*width +: width]. Event counters:
``event_inc``, ``event_clear`` [5] and ``event_count`` [160], counter *k* in
bits [32\*k +: 32], in the order of the Event counters table (0 =
``CNT_CORE_GRANT`` .. 4 = ``CNT_BLOCKED``). An input of release 1.1 at zero
(windows and watchpoints disabled, filter 0, *N* 0, no write strobe) gives
release 1.0's behaviour of the unit.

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
   * - ``win_enable``, ``win_base``, ``win_limit``
     - in
     - 2, 2*WBW, 2*WBW
     - write-protect windows (registered state)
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
   * - ``check_ok``
     - out
     - 1
     - code is NONE, computed as a flat AND of the parallel terms (legal
       enables, no alias, no protected hit, no window hit), not from ``code``

``kg_req_check`` (``ADDR_W``, ``RAM_BYTES_LOG2``, ``PROTECT_TOP``): inputs
``s_core_req``, ``s_core_addr_next``, ``s_core_we_next``, ``s_core_wdata``,
``core_grant`` (the top's ``s_core_grant``, used only for registered state),
``protect_armed``, ``win_enable``, ``win_base``, ``win_limit``; outputs the
checked request ``creq_valid``, ``creq_addr``, ``creq_we``, ``creq_we_orig``,
``creq_wdata``, ``creq_code``, ``creq_first``, ``creq_hold_break``, and
``creq_permit`` (the write permit; ``creq_we = creq_we_orig`` when it is high,
else zero; it is high exactly when ``s_core_req`` is high and ``creq_code`` is
NONE). No output depends on ``core_grant`` combinationally.

``kg_watchdog`` (``TIMEOUT``): inputs ``port_req`` (``m_mem_req`` as issued),
``port_grant`` (``m_mem_grant``), ``limit_wr`` (a register write of
``TIMEOUT_LIMIT`` this cycle) and ``limit_wdata`` [32]; outputs ``abort_now``,
``wait_count`` [8:0] (the registered count, zero-extended; the TIMEOUT range
keeps it within 511) and ``limit`` [8:0] (the registered limit *L*, for
read-back). The limit register lives here, beside the count it is compared
with; it resets to TIMEOUT and ignores a write outside 2 .. TIMEOUT.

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
``protect_armed``, ``win_enable``, ``win_base``, ``win_limit`` (to its
classifier, at accept), ``dbg_done``, ``dbg_rdata_valid``, ``dbg_rdata`` [32],
``dbg_rdata_timeout``, ``reg_rdata`` [32], ``reg_decode_err``; outputs
``s_dbg_grant``, ``s_dbg_rvalid``, ``s_dbg_rdata``, ``s_dbg_rresp`` [2],
``dreq_valid``, ``dreq_addr``, ``dreq_we``, ``dreq_wdata``, ``reg_valid``
(register access this cycle), ``reg_write``, ``reg_offset`` [8],
``reg_wdata`` [32], ``fev_b`` [39].

``kg_regs`` (all five parameters): inputs ``reg_valid``, ``reg_write``,
``reg_offset`` [8], ``reg_wdata`` [32], ``fev_a`` [39], ``fev_w`` [39],
``fev_b`` [39], ``rec_valid``, ``rec_wait`` [9], ``protect_armed``,
``cycle_count`` [32], ``trace_frozen``, ``trace_triggered``, ``trace_count``
[TCW], ``trace_rd_data`` [32], ``watch_hit`` [2] (registered, from ``kg_watch``), ``timeout_limit`` [9],
``event_count`` [160]; outputs ``reg_rdata`` [32] and ``reg_decode_err``
(combinational, for the access of this cycle), ``fault``, ``fault_code`` [3],
``fault_mask`` [8], ``trace_rearm``, ``trace_freeze`` (one-cycle strobes,
combinational from the write of this cycle), ``trace_rd_index`` [TIW],
``trace_rd_word`` [2], ``trace_filter`` [3] (``TRACE_CFG`` [2:0]),
``trace_post`` [TIW], ``win_enable``, ``win_base``, ``win_limit``,
``watch_ctrl``, ``watch_addr``, ``watch_amask``, ``watch_data``,
``watch_dmask`` (registered), ``timeout_wr`` (strobe) and ``timeout_wdata``
[32], ``event_clear`` [5] (strobes).

``kg_trace`` (``TRACE_DEPTH``): inputs ``rec_valid``, ``rec_data`` [96],
``fev_w`` [39], ``fev_b`` [39], ``fault_mask`` [8], ``rearm``, ``freeze``,
``filter`` [3], ``post_count`` [TIW], ``rd_index`` [TIW], ``rd_word`` [2];
outputs ``frozen``, ``triggered`` (post-trigger state), ``count`` [TCW],
``rd_data`` [32] (entry ``rd_index``, oldest first, word ``rd_word``; zero for
an index not below the count or word 3).

``kg_watch`` (``ADDR_W``): inputs ``rec_valid``, ``rec_data`` [96],
``watch_ctrl``, ``watch_addr``, ``watch_amask``, ``watch_data``,
``watch_dmask``; outputs, registered, ``watch_hit`` [2] (per watchpoint, a hit
on the previous cycle's record) and ``fev_w`` [39] (zero unless a hit flag is
set). The hit flags reset; the hit record's fields are data.

``kg_counters``: inputs ``event_inc`` [5], ``event_clear`` [5]; output
``event_count`` [160], registered.

``kg_trace_store`` (``DEPTH``, ``WIDTH``): ``clk``, ``wr_en``, ``wr_addr``
[TIW], ``wr_data`` [WIDTH], ``rd_addr`` [TIW], ``rd_data`` [WIDTH]
(combinational read). No reset.

``kg_sync2``: ``clk``, ``rst``, ``async_in``, ``sync_out``.

Instance names in ``kite_guard`` (the bound checkers refer to them):
``u_sync_boot``, ``u_req_check``, ``u_arbiter``, ``u_watchdog``,
``u_dbg_port``, ``u_regs``, ``u_trace``, ``u_watch``, ``u_counters``; inside
``u_req_check`` the classifier is ``u_classify``, inside ``u_dbg_port`` it is
``u_classify``, inside ``u_trace`` the array is ``u_store``. Top-level nets:
``protect_armed_reg``, ``cycle_count_reg``, ``fev_a``, ``fev_w``,
``rec_valid``, ``rec_data``, ``event_inc``.

``kite_guard`` holds, besides the instances: the protection-armed flop
(set when ``kg_sync2``'s output is high, cleared by reset), the 32-bit cycle
counter, ``s_core_pause``, ``fev_a`` and the counters' event terms.

Reset and idle
==============

Every control flop resets synchronously: the checker's paused and drop flags,
the arbiter's lock, owner and data-phase flags, the watchdog count, the
bring-up slot and response flags, the synchronizer, protection armed, the cycle
counter, the trace pointer, count, frozen and post-trigger state, the timeout
limit, the window, watchpoint and trace configuration registers, the watch
status, the event counters, and every register and fault flag. The trace array and the data fields of the held request, the slot and the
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
register-to-register path has the full period. For hold, an input may change
right at the edge (minimum delay 0 ns) and an output must stay until 0.1 ns
after it (the receiving flop's hold), so hold is checked on every port path
too. All storage is flops, nothing
maps to a memory macro, and the block is expected well under 15,000 cells.
Release 1.0's features take about 3,300 flops (the trace array 3,072 of them);
release 1.1's registers add about 630 by their widths (windows 52, watchpoints
258 and their registered hit 37, event counters 160, the trace's landing entry
102, timeout limit, trace configuration and post-trigger state, watch status,
held permit and the code-6 status and mask bits 28), so about 3,950 to 4,060
in all.

In a system the guard sits in series with other logic on the core path (an
address decode, a scrubber's write mux), and the whole stack must fit the same
8 ns, so the guard's own ``s_core_*`` to ``m_mem_we`` path is kept short. Its
structure:

* **Write permit, a flat AND.** The core's write permit is an AND of terms
  computed in parallel, each from the request and registered state only:
  legal enables, no alias, no ``PROTECT_TOP`` hit, no hit in window 0, no hit
  in window 1 (each window a pair of compares of the RAM word index against
  registers), and the hold rule, selected by the registered paused flag: when
  not paused, no drop pending and the classifier terms above; when paused, the
  same-request compare (address, enables, a write's data, against the held
  registers) and the registered held permit. No priority-encoded code is
  compared with NONE on this path, and no term waits for another.
* **Owner selects in parallel.** The arbiter computes a core-owner select and
  a bring-up-owner select, each from registered state (lock, previous owner,
  bring-up slot) and ``s_core_req``, and ``m_mem_we`` is the AND-OR of each
  select with its master's enables and the registered abort term; the owner
  choice is not a mux in series with the core's enables.
* **The code stays off the path.** The priority-encoded check code feeds only
  the transaction record, the fault logger and the trace (all ending in flops);
  the watchpoints, the trace filter and the event counters likewise take the
  record and end in flops; the watch compare is registered before it acts,
  so it adds no depth to the trace's store enable or the fault logger.
* **Wide enables stay early.** A kept record is registered into a 96-bit
  *landing entry* at its edge, with its slot, and copied into the trace array at
  the next edge; the array's write enable (96 flops per entry) therefore comes
  from flops alone, never from a check code or the filter. While the copy is
  pending the read-out takes the landing entry for that slot, so the trace
  reads exactly as an array written at the record's edge (the behaviour of the
  Trace section). Each event counter takes its event as the adder's low
  operand bit, not as a 32-bit select.
* **Compares as plain gates.** The window and ``PROTECT_TOP`` compares on the
  core path are written as flat sums of products (a bit where the index is 0
  and the bound 1, with no higher bit where the index is 1 and the bound 0),
  with no per-bit equality, so synthesis maps them to parallel gates and
  extracts no adder cells (a subtractor's carry chain) on the core path.

Target: ``s_core_*`` to ``m_mem_we`` at most 5.5 ns at the slow corner in the
floorplan timing (``make synth-kite_guard``: the stock flow through floorplan
on ``flow/config.mk``, then ``flow/floorplan_sta.tcl``, as the companion
blocks' ``make synth-<block>`` runs it), inside the 8 ns port budget that
``make pnr`` signs off after routing. The floorplan figure has no wire delay
and no buffering: it shows the logic's depth, not the routed path.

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
     - about 3,300 flops for release 1.0's features plus about 630 for release
       1.1's; well under 15,000 cells
     - ``make pnr``
   * - core path ``s_core_*`` to ``m_mem_we``, floorplan, slow corner
     - at most 5.5 ns
     - ``make synth-kite_guard``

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
* Release 1.1 features, what each needs:

  - *write-protect windows*: reference model and top-level tests of core and
    bring-up writes inside, at and outside each bound, empty and full-RAM
    windows, a window enabled, moved and disabled while a core write is paused
    (the held code stands), lock (writes ignored after it, reset clears it), a
    window and ``PROTECT_TOP`` together; the unit tests of ``kg_req_classify``,
    ``kg_req_check`` and ``kg_dbg_port`` with windows; proof and bound twin of
    "no write into a window enabled when the request was first checked reaches
    ``m_mem_we``"; cover points ``cp_win_core_blocked``,
    ``cp_win_dbg_blocked``, ``cp_win_enabled_while_paused``, ``cp_win_locked_write``;
  - *watchpoints*: each term of the hit table alone and together, both owners,
    a hit on a record with a check code (two events, order), masked and
    reported hits, freeze on a hit; unit test of ``kg_watch``; cover points
    ``cp_watch_hit_reported``, ``cp_watch_hit_masked``, ``cp_watch_with_code``;
  - *trace filter and post-trigger*: each filter mode, a trigger the filter
    would drop, *N* = 0, 1 and TRACE_DEPTH-1, freeze-now and re-arm in the
    post-trigger state, faults during it; unit test of ``kg_trace``; bound
    checks of the post-trigger count; cover points ``cp_trace_filter_drop``,
    ``cp_trace_post_trigger``, ``cp_trace_post_freeze``,
    ``cp_trace_trigger_filtered``;
  - *timeout limit*: aborts at 2, at TIMEOUT and at values between, illegal
    writes ignored, the limit lowered and raised while a request waits; unit
    test of ``kg_watchdog``; proof and bound twin of "the abort comes exactly
    when the registered count reaches the registered limit"; cover points
    ``cp_timeout_programmed``, ``cp_timeout_changed_while_waiting``,
    ``cp_timeout_write_ignored``;
  - *event counters*: each counter against the model's count every cycle it is
    read, clear with an event in the same cycle, saturation (forced by a
    unit test of ``kg_counters``); cover points ``cp_counter_clear_with_event``
    and one per counter incrementing;
  - the floorplan timing of the core path against the 5.5 ns target.

* Sign-off: SymbiYosys proofs of the key control properties, each also a
  concurrent property in the bound checkers; line, branch and cover-point
  coverage of all tests against the test plan (*kite-guard: test plan*); a table
  of one-line RTL mutants, each run against the test that must catch it; the
  layout with its per-corner timing and the netlist's gate-level tests.

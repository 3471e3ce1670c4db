==========================================
kite-scrub memory scrubber: specification
==========================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-scrub sits between a Plasma-style memory master (the guard's memory port,
after the system's address decode has picked the RAM) and the four byte banks
of the RAM, which are 13 bits wide instead of 8. It stores five check bits
beside every data byte, a (13,8) single-error-correcting, double-error-detecting
(SECDED) code, corrects single-bit errors on every read and reports double-bit
errors. Its own engine walks the RAM, or a range of it, in cycles the master
leaves idle (a scrub read), writes corrected data back, and initialises the RAM
after reset. It scrubs continuously (the reset behaviour) or one pass per
command, with a pass-done interrupt.

The data path adds no cycle to any master access: check bits are encoded on the
way in and decoded on the way out combinationally, and because the code is per
byte a byte or halfword store is a single write with no read-modify-write. The
engine steals idle cycles and, when the master leaves none, forces one, which
bounds the time of a full pass.

The master port has exactly the guard's memory-port protocol (*kite-guard
memory-port guard: specification*, section "Port protocols"), so the guard's
``m_mem_*`` RAM-window requests connect to ``s_mem_*`` with the low word-address
bits.

Block diagram
=============

::

                  +---------------------------- kite_scrub -----------------------------+
   master         |                                                                     |
   s_mem_req -----+--+--------------------------------> ks_engine ---------------------+--> m_ram_req
   s_mem_addr ----+--+   (owner choice, lock, scrub     |  owner, m_ram addr/we ------>+--> m_ram_addr
   s_mem_we ------+--+    engine, write-back slot,      |                              +--> m_ram_we
   s_mem_grant <--+------ init engine, data phase) <----+-------------------------------+--- m_ram_grant
                  |            |  owner, wb_data       ^ rd_lane_ce, rd_data_fixed      |
                  |            v  inject_apply         |                                |
   s_mem_wdata ---+------> ks_datapath: 4 x ks_secded_enc (write) ----------------------+--> m_ram_wdata[51:0]
   s_mem_rdata <--+------- ks_datapath: 4 x ks_secded_dec (read)  <---------------------+--- m_ram_rdata[51:0]
   s_mem_rerr  <--+-------      |  rd_lane_ce/ue/syndrome                               |
                  |             v                                                       |
   s_apb_* <------+------> ks_regs (APB completer, control, scrub range, status, counts, |
                  |        records, error injection) -> irq_uncorrectable,              |
                  |                                     irq_correctable, irq_pass ------+--> interrupts
                  |                         -----> init_done (from ks_engine) ----------+--> init_done
                  +---------------------------------------------------------------------+

One clock, ``clk`` (50 MHz), one synchronous active-high reset ``rst``. There
is no asynchronous input. Data is 32 bits in four byte lanes; lane *i* is
``s_mem_wdata[8i+7:8i]``, enabled by ``s_mem_we[i]``, and is stored in RAM
lane *i*, ``m_ram_wdata[13i+12:13i]``.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal range
     - meaning
   * - ``RAM_BYTES_LOG2``
     - 13
     - 4 .. 18
     - RAM size in data bytes; the word address has ``AW = RAM_BYTES_LOG2 - 2``
       bits and the RAM ``N = 2^AW`` words
   * - ``INIT_ON_RESET``
     - 1
     - 0, 1
     - 1: the init engine runs after every reset

The upper limit keeps every word address inside the 16-bit register fields.
A parameter outside its range stops elaboration in ``kite_scrub``: the check
instantiates a module that does not exist, named after the broken rule
(``kite_scrub_RAM_BYTES_LOG2_out_of_range``,
``kite_scrub_INIT_ON_RESET_out_of_range``), so every tool stops with that name
in its message.

Counters, the interval and the starvation limit are 16 bits wide
(``KS_COUNT_W``), not parameters.

Top-level ports
===============

``AW = RAM_BYTES_LOG2 - 2``.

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
   * - ``s_mem_req``
     - in
     - 1
     - master requests an access this cycle
   * - ``s_mem_addr``
     - in
     - AW
     - word address of the access
   * - ``s_mem_we``
     - in
     - 4
     - byte write enables; ``0000`` is a read
   * - ``s_mem_wdata``
     - in
     - 32
     - write data
   * - ``s_mem_grant``
     - out
     - 1
     - the master's access completes at the edge ending this cycle; the master
       is paused when ``s_mem_req`` is high and ``s_mem_grant`` low
   * - ``s_mem_rdata``
     - out
     - 32
     - corrected read data, in the cycle after a granted master read; zero in
       every other cycle
   * - ``s_mem_rerr``
     - out
     - 4
     - one bit per lane: lane *i* of the read data is uncorrectable, in the
       same cycle as ``s_mem_rdata``; zero in every other cycle
   * - ``m_ram_req``
     - out
     - 1
     - RAM request
   * - ``m_ram_addr``
     - out
     - AW
     - RAM word address
   * - ``m_ram_we``
     - out
     - 4
     - RAM lane write enables; zero whenever ``m_ram_req`` is low
   * - ``m_ram_wdata``
     - out
     - 52
     - four 13-bit code words, lane *i* at bits ``13i+12 .. 13i``
   * - ``m_ram_grant``
     - in
     - 1
     - the RAM accepts the request this cycle; ignored while ``m_ram_req`` is
       low
   * - ``m_ram_rdata``
     - in
     - 52
     - four 13-bit code words, in the cycle after a granted read
   * - ``init_done``
     - out
     - 1
     - from a flop: no init is running (high after reset when
       ``INIT_ON_RESET`` is 0; rises after the last init write otherwise)
   * - ``irq_uncorrectable``
     - out
     - 1
     - from a flop: STATUS.UE and CTRL.UE_IRQ_EN, one cycle after them
   * - ``irq_correctable``
     - out
     - 1
     - from a flop: STATUS.CE_THRESHOLD and CTRL.CE_IRQ_EN, one cycle after
       them
   * - ``irq_pass``
     - out
     - 1
     - from a flop: STATUS.PASS_DONE (one-pass mode's pass-done status) and
       CTRL.PASS_IRQ_EN, one cycle after them
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB enable (access phase)
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 12
     - APB byte address; bits 1..0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data, from a flop
   * - ``s_apb_pready``
     - out
     - 1
     - tied high: zero wait states
   * - ``s_apb_pslverr``
     - out
     - 1
     - from a flop: the access phase of a transfer to an unmapped offset

Port protocols
==============

Both memory ports follow the guard's memory-port protocol. In cycle *t* the
requester drives ``req``, ``addr``, ``we`` and ``wdata``; if the grant is high
in *t* the access happens at the edge ending *t*, and read data is returned in
*t+1* (the *data phase*). A requester that is not granted keeps its request
stable. On ``s_mem_*`` the master may withdraw its request (the guard's abort
does so after its TIMEOUT); a master that changes its request while paused is
forwarded as it is (the guard upstream checks the hold rule, the scrubber does
not repair it).

On ``m_ram_*`` the scrubber keeps owner, address and enables of an un-granted
request stable until the grant, and for a write its write data too, with one
exception: when the master owns an un-granted request and withdraws it
(``s_mem_req`` low), ``m_ram_req`` is low in that same cycle and nothing else
is presented in it. A reset cancels whatever is un-granted. (The write data of
a read follows ``s_mem_wdata``, and an APB write of INJECT while a write is
un-granted changes the errors that write takes: software arms an injection
before the write.)

SECDED code
===========

Each byte lane is stored as a 13-bit code word: eight data bits ``d7..d0``,
four Hamming check bits ``c3..c0`` and an overall parity bit ``p``.

.. list-table:: Code-word layout (one lane, ``m_ram_wdata[13i+12:13i]``)
   :header-rows: 1

   * - lane bits
     - content
   * - 7 .. 0
     - data bits ``d7 .. d0`` (``d0`` is bit 0)
   * - 8
     - ``c0``
   * - 9
     - ``c1``
   * - 10
     - ``c2``
   * - 11
     - ``c3``
   * - 12
     - ``p``, overall parity

Hamming positions 1 to 12 (the position's binary value names the checks that
cover it): position 1 ``c0``, 2 ``c1``, 3 ``d0``, 4 ``c2``, 5 ``d1``, 6 ``d2``,
7 ``d3``, 8 ``c3``, 9 ``d4``, 10 ``d5``, 11 ``d6``, 12 ``d7``; ``p`` is
position 0.

Encoder (``ks_secded_enc``), with ``^`` for exclusive or::

   c0 = d0 ^ d1 ^ d3 ^ d4 ^ d6        (positions 3 5 7 9 11)
   c1 = d0 ^ d2 ^ d3 ^ d5 ^ d6        (positions 3 6 7 10 11)
   c2 = d1 ^ d2 ^ d3 ^ d7             (positions 5 6 7 12)
   c3 = d4 ^ d5 ^ d6 ^ d7             (positions 9 10 11 12)
   p  = d7 ^ .. ^ d0 ^ c3 ^ c2 ^ c1 ^ c0   (all 13 bits have even parity)

The data byte zero encodes to the all-zero code word. Each data bit lies in an
odd number of the five sums except ``d3`` and ``d6``, so equivalently
``p = d0 ^ d1 ^ d2 ^ d4 ^ d5 ^ d7``: every check bit is one flat exclusive-or
of five or six data bits, a balanced tree of three two-input levels.

Decoder (``ks_secded_dec``), from a received word with bits ``d'``, ``c'``,
``p'``::

   s0 = c0' ^ d0' ^ d1' ^ d3' ^ d4' ^ d6'
   s1 = c1' ^ d0' ^ d2' ^ d3' ^ d5' ^ d6'
   s2 = c2' ^ d1' ^ d2' ^ d3' ^ d7'
   s3 = c3' ^ d4' ^ d5' ^ d6' ^ d7'
   e  = exclusive or of all 13 received bits
   syndrome[4:0] = {e, s3, s2, s1, s0};  s = {s3, s2, s1, s0}

.. list-table:: Decode table
   :header-rows: 1

   * - ``e``
     - ``s``
     - class
     - data out
     - ``err_correctable``
     - ``err_uncorrectable``
   * - 0
     - 0
     - no error
     - received data
     - 0
     - 0
   * - 1
     - 0
     - single error in ``p`` (lane bit 12)
     - received data
     - 1
     - 0
   * - 1
     - 1, 2, 4, 8
     - single error in check bit ``c0``, ``c1``, ``c2``, ``c3``
     - received data
     - 1
     - 0
   * - 1
     - 3, 5, 6, 7, 9, 10, 11, 12
     - single error in the data bit at position ``s``
     - received data with that bit inverted
     - 1
     - 0
   * - 1
     - 13, 14, 15
     - no single-bit position: three or more errors
     - received data
     - 0
     - 1
   * - 0
     - not 0
     - double error
     - received data
     - 0
     - 1

A double error always has ``e`` = 0 and ``s`` not zero (two different
positions), so it is never corrected into wrong data. ``err_correctable`` and
``err_uncorrectable`` are never both high.

Unit ports (both combinational, no parameters):

.. list-table::
   :header-rows: 1

   * - module
     - port
     - dir
     - width
     - meaning
   * - ``ks_secded_enc``
     - ``data_in``
     - in
     - 8
     - data byte
   * - ``ks_secded_enc``
     - ``code_out``
     - out
     - 13
     - code word, layout above
   * - ``ks_secded_dec``
     - ``code_in``
     - in
     - 13
     - received code word
   * - ``ks_secded_dec``
     - ``data_out``
     - out
     - 8
     - corrected data byte (received data when uncorrectable)
   * - ``ks_secded_dec``
     - ``syndrome``
     - out
     - 5
     - ``{e, s3, s2, s1, s0}``
   * - ``ks_secded_dec``
     - ``err_correctable``
     - out
     - 1
     - a single-bit error was found (and corrected, if in data)
   * - ``ks_secded_dec``
     - ``err_uncorrectable``
     - out
     - 1
     - the word is uncorrectable

Data path
=========

The data path is combinational; it adds no cycle to a master access.

* Write: ``m_ram_wdata`` lane *i* is the code word of the selected data byte:
  ``s_mem_wdata`` lane *i* when the master or the scrub read owns the port,
  the write-back data when the write-back owns it, zero when the init engine
  owns it, each exclusive-or'ed with the injection mask when injection applies
  to that lane (section "Error injection"). ``m_ram_we`` equals ``s_mem_we``
  lane by lane when the master owns the port.
* Read: ``m_ram_rdata`` is decoded in every cycle, lane by lane. In the data
  phase of a master read, ``s_mem_rdata`` lane *i* is the decoder's data out
  and ``s_mem_rerr[i]`` its ``err_uncorrectable``; both are zero in every other
  cycle (also after a master write and after a scrub read).

A *data phase* is the cycle after an edge at which, with ``rst`` low, a read
was granted on ``m_ram_*``: a master read (``s_mem_we`` zero) or a scrub read.
Only data phases count errors.

Ownership and cycle rules
=========================

Four requesters share ``m_ram_*``; the owner in each cycle is one of:

.. list-table::
   :header-rows: 1

   * - owner
     - code
     - ``m_ram_req``
     - ``m_ram_addr``
     - ``m_ram_we``
     - write data
   * - MASTER
     - 0
     - ``s_mem_req``
     - ``s_mem_addr``
     - ``s_mem_we`` if ``s_mem_req``, else 0
     - ``s_mem_wdata``
   * - SCRUB
     - 1
     - 1
     - scrub address
     - 0
     - ``s_mem_wdata`` (not written)
   * - WRITEBACK
     - 2
     - 1
     - write-back address
     - write-back lanes
     - write-back data
   * - INIT
     - 3
     - 1
     - init address
     - ``1111``
     - zero

``s_mem_grant = (owner is MASTER) & s_mem_req & m_ram_grant``. The master is
paused in every cycle in which it requests and another requester owns the
port. ``m_ram_addr`` and ``m_ram_wdata`` follow the owner also when
``m_ram_req`` is low.

Owner in cycle *t*, from registered state and this cycle's ``s_mem_req``
(never from ``m_ram_grant``, so no loop forms through the RAM):

1. **Lock.** If in *t-1* ``m_ram_req`` was high and ``m_ram_grant`` low (and
   ``rst`` low), the owner is the owner of *t-1*. A locked master that drops
   ``s_mem_req`` has ``m_ram_req`` low in *t* (its request is withdrawn) and
   nothing else is issued in *t*.
2. **Init.** Otherwise, if the init engine is active, INIT.
3. **Steal.** Otherwise, if a steal is wanted and either ``s_mem_req`` is low
   (an idle cycle) or the steal is forced: WRITEBACK if a write-back is
   pending, else SCRUB.
4. **Master.** Otherwise MASTER.

*Steal wanted* = init not active and (write-back pending or scrub due).
*Forced* = steal wanted and the starvation count has reached FORCE_AFTER.

Scrub engine
============

Registers (all reset): the scrub address (the next word to read, reset 0), the
gap count (cycles since the last scrub read was granted, reset 0), the
starvation count (reset 0), both 16 bits and saturating at 65535, the restart
flag (reset 0) and the pass-active flag (reset 0).

Scrub range
-----------

SCRUB_START and SCRUB_END (reset 0 and ``N-1``: the whole RAM) name the first
and the last word the engine reads. The range is circular: it holds the words
START, START+1, ..., END counted modulo ``N``, so it has
``R = ((END - START) mod N) + 1`` words. START equal to END is a range of one
word; START above END is a range that runs through word ``N-1`` to word 0.

::

   N = 16, START 3, END 6:    . . . S x x E . . . . . . . . .   R = 4
   N = 16, START 13, END 2:   x x E . . . . . . . . . . S x x   R = 6

* *Scrub due* = CTRL.SCRUB_EN, the gap count at least TIMING.INTERVAL, the
  restart flag clear, and either CTRL.ONE_PASS clear or a pass active.
* At an edge where a scrub read is granted, the gap count becomes 1, otherwise
  it counts up by one. So with the master idle the reads are INTERVAL cycles
  apart; INTERVAL 0 and 1 both mean as fast as idle cycles allow (one read a
  cycle).
* At every edge the starvation count clears when no steal is wanted or the
  owner is SCRUB or WRITEBACK (the steal was issued), and counts up by one
  otherwise (a steal was wanted and not issued, including cycles where the
  port is locked to another owner).
* At the grant of a scrub read of word *a* the address becomes *a+1* modulo
  ``N``, or START when *a* is END: a pass is complete, PASS_COUNT counts it
  and STATUS.PASS sets. (Exception: a grant at a restart, below.)

A due scrub read in an idle cycle costs the master nothing with a zero-wait
RAM; a forced one pauses the master one cycle. Master requesting in every
cycle, zero-wait RAM, INTERVAL 0, FORCE_AFTER 2::

   cycle            0      1      2      3      4      5      6
   s_mem_req       ^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
   s_mem_addr       < M0 >< M0 >< M1 >< M2 >< M2 >< M3 >< M4 >
   starvation       2      0      1      2      0      1      2
   forced          ^^^^^^^\_____________/^^^^^^\_____________/^^
   owner            S      M      M      S      M      M      S
   m_ram_addr       < A  >< M0 >< M1 >< A+1>< M2 >< M3 >< A+2>
   s_mem_grant     _______/^^^^^^^^^^^^^\______/^^^^^^^^^^^^^\__

(The starvation count is the registered value in each cycle. A scrub read is
due again from the cycle after each grant and waits FORCE_AFTER cycles, so the
reads are 1 + FORCE_AFTER cycles apart; each pauses the master one cycle.)

A scrub read presented in an idle cycle to a RAM with wait states keeps the
port until granted (lock); a master request arriving meanwhile is paused for
those wait states.

Restart: writes of the range
----------------------------

An APB write of SCRUB_START or SCRUB_END, or a pass command (below), sets the
restart flag at the edge ending its access phase; the registers hold their new
values from the next cycle. While the flag is set no scrub read is due. The
flag clears at the first edge at which it is set and no scrub read is on the
port un-granted (owner SCRUB with ``m_ram_grant`` low); at that edge the scrub
address becomes SCRUB_START (its new value), and a scrub read granted at that
edge (one that was locked on the port) counts no pass. So the restart never
moves a request on the port, and the next scrub read is of START.

.. list-table:: A range write in its access phase (cycle *a*)
   :header-rows: 1

   * - state in cycle *a*
     - what follows
   * - no scrub read due, none on the port
     - the address becomes START at the edge ending *a+1*
   * - a scrub read due, waiting for an idle cycle or for its force
     - not issued in *a+1* (not due); the starvation count clears when no
       write-back waits; the address becomes START at the edge ending *a+1*
   * - a scrub read granted in *a*
     - it completes at its address (data phase, errors counted), advances the
       address and completes a pass of the old range if it read the old END;
       the address becomes START at the edge ending *a+1*
   * - a scrub read on the port, un-granted in *a* (RAM wait states)
     - it stays on the port, same address (lock), until its grant; its data
       phase and errors count; at its grant the address becomes START and no
       pass counts
   * - a write-back pending or on the port
     - unaffected: it writes the word it read

Whenever the restart flag is clear the scrub address lies in the range.

One-pass mode
-------------

CTRL.ONE_PASS 0 (the reset value) is continuous scrubbing as above. With
ONE_PASS 1 scrub reads are due only while a pass is active:

* *Pass command*: a CTRL write with PASS_START and ONE_PASS both 1. At the
  edge ending its access phase the pass becomes active and the restart flag
  sets, so the pass begins at START. A command during an active pass restarts
  it from START. A CTRL write with PASS_START 1 and ONE_PASS 0 is no command
  (it selects continuous mode).
* *Pass end*: at the grant of the scrub read of END while a pass is active,
  ONE_PASS is set and no restart happens at that edge: the pass-active flag
  clears, PASS_COUNT counts the pass, STATUS.PASS and STATUS.PASS_DONE set.
  No scrub read is issued until the next command; a pending write-back still
  is.
* The pass-active flag clears at every edge at which ONE_PASS is 0 (as
  registered) and no command is taken: clearing ONE_PASS ends a pass without
  PASS_DONE, and continuous scrubbing resumes from the current address.
* SCRUB_EN 0 pauses an active pass (no reads are due) without ending it; so
  does init. A reset ends it.
* STATUS.PASS_BUSY reads the pass-active flag. ``irq_pass`` in *t+1* =
  CTRL.PASS_IRQ_EN & STATUS.PASS_DONE as registered in *t*.

The owner rules are the same in both modes, so the starvation bound and the
zero added cycles hold in both.

::

   one-pass mode, START 4, END 5, master idle, INTERVAL 0, zero-wait RAM
   cycle            a      a+1    a+2    a+3    a+4    a+5
   CTRL write       <PASS>
   restart flag     _______/^^^^^^\___________________________
   pass active      _______/^^^^^^^^^^^^^^^^^^^^\_____________
   owner            M      M      S      S      M      M
   m_ram_addr                     < 4  >< 5  >
   STATUS.PASS_DONE ____________________________/^^^^^^^^^^^^^
   irq_pass         ___________________________________/^^^^^^

Full-pass bound (target)
------------------------

With the master requesting in every cycle, a zero-wait RAM and no write-back,
scrub reads are granted exactly ``S = max(INTERVAL, 1) + FORCE_AFTER`` cycles
apart. For a range of *R* words:

* continuous mode: two consecutive pass completions are at most
  ``T_pass = R x S`` cycles apart, and the first pass after the end of init
  completes within ``T_pass`` cycles;
* one-pass mode: with the pass command's access phase in cycle *a*, the read
  of END is granted in cycle ``a + 1 + R x S`` at the latest, so STATUS.PASS_DONE
  is set within ``T_one = R x S + 2`` cycles of *a* (from cycle *a + T_one* at
  the latest) and ``irq_pass`` one cycle later. The first read waits for the
  restart cycle *a+1*, then at most ``max(INTERVAL, 1) - 1`` cycles for the gap
  count and FORCE_AFTER cycles for its force.

Both hold with init not active, SCRUB_EN set and no range write or command
during the pass. Each write-back issued during the pass adds at most
``FORCE_AFTER + 1`` cycles: with *K* write-backs the bounds are
``T_pass + K x (FORCE_AFTER + 1)`` and ``T_one + K x (FORCE_AFTER + 1)``.
INTERVAL 0 or 1 with FORCE_AFTER 0 gives every cycle to the scrub engine and
none to the master; a system with a running master sets FORCE_AFTER at least 1
or INTERVAL at least 2. With the defaults (R = N = 2048, INTERVAL 0,
FORCE_AFTER 255) ``T_pass`` is 524,288 cycles (10.5 ms at 50 MHz) and ``T_one``
524,290, at a cost to the master of one cycle in 256.

Write-back engine
=================

One write-back slot: pending flag (reset), address, lane mask and the four
corrected data bytes (not reset; nothing reads them while not pending).

In a data phase (cycle *d*) with correctable lanes ``C`` (lanes whose decoder
raises ``err_correctable``), and CTRL.WB_EN set, a write-back is *found*. Its
lane set is ``L = C`` minus the lanes of a master write granted in *d* to the
same address. At the edge ending *d*:

* if the slot was empty in *d*, the init engine was not active in *d*, no init
  command is taken at this edge and ``L`` is not empty, the slot takes the
  address, ``L`` and the corrected bytes (the decoders' data out) and is
  pending from *d+1*;
* otherwise the write-back is counted in WB_DROPPED.

The data phase's address is the word address of the granted read.

While pending, at every edge where a master write to the slot's address is
granted, its enabled lanes are removed from the slot; when none is left the
slot empties and WB_DROPPED counts one. So newer master data is never
overwritten: a master write in the write-back cycle itself cannot happen
(the write-back owns the port, the master is paused and writes after it), and
one in the cycle before has removed its lanes already.

A pending write-back is issued like a scrub read (the Steal choice of the owner
rules above: in an idle cycle or
when forced) and before any due scrub read. It drives ``m_ram_we`` with the
slot's lanes and the freshly encoded corrected bytes on all four lanes. At its
grant the slot empties and WB_DONE counts one. Uncorrectable lanes are never
written back. Clearing CTRL.WB_EN stops new write-backs from being found; it
does not cancel a pending one.

Why one slot is enough: a write-back that is dropped loses no data. Its word
stays in RAM with the single-bit error, which the decoder corrects on every
read meanwhile, and the scrub engine reads the word again on its next pass
(continuous mode: within the full-pass bound; one-pass mode: the next
commanded pass) and finds it again, by then with the slot free, as the slot is
busy for at most ``FORCE_AFTER + 1`` cycles with a zero-wait RAM. Data is lost
only when a second upset hits the same lane before the engine returns, a
double error that any number of slots would leave uncorrectable too. A deeper
queue would add an address, four lanes and 32 data bits of flops per entry
and shorten no bound. WB_DROPPED counts every drop, so software sees how often
one happens.

Newer data includes init: no write-back is found while init is active or at
the edge where an init command is taken, and an init command cancels a
pending write-back unless the write-back owns the port (then it completes
first). So no init word is ever overwritten by a stale write-back.

Init engine
===========

Registers: init active (reset to ``INIT_ON_RESET``), init address (reset 0).
``init_done`` is the inverse of init active.

* Start: after reset when ``INIT_ON_RESET`` is 1 (init is active from the first
  reset edge), or by an APB write of CTRL with bit INIT set, which makes init
  active from the next cycle with the init address zero. A command while init
  is active is ignored.
* While active and not locked to another owner, INIT owns the port and writes
  word *init address* with enables ``1111`` and the all-zero code word (data
  zero, valid check bits), then the next word at every grant: one word a cycle
  with a zero-wait RAM. At the grant of word ``N-1`` init ends; ``init_done``
  is high from the next cycle. An init takes ``N`` cycles with a zero-wait RAM.
* The master is paused (``s_mem_grant`` low) in every cycle init owns the port.
  A master request locked un-granted when init starts completes first (lock),
  so does a scrub read or a write-back already on the port: init takes the port
  after its grant. A scrub read completed this way still has its data phase and
  its errors count; a write-back it finds is dropped (init is active).
* At the edge where the command is taken, a pending write-back is cancelled
  and counted in WB_DROPPED unless the write-back owns the port in that cycle:
  granted, it is done; un-granted, it stays pending (locked) until its grant.
* Scrub reads are not due while init is active; the scrub address, counts and
  records are kept.
* Reset during init restarts it from word 0 when ``INIT_ON_RESET`` is 1; with
  ``INIT_ON_RESET`` 0 it ends it (``init_done`` high, the RAM only partly
  cleared: software runs init again).

In reset cycles after the first reset edge with ``INIT_ON_RESET`` 1, INIT owns
the port and writes word 0; nothing advances until ``rst`` is low. The system
holds its masters with ``init_done`` (for example the core's reset) rather than
letting the guard abort a request paused for TIMEOUT cycles.

Errors, counts and records
==========================

In a data phase with ``rst`` low, lane by lane (all four lanes of every read):

* CE_COUNT adds the number of correctable lanes, UE_COUNT the number of
  uncorrectable lanes, each saturating at 65535;
* STATUS.CE sets if any lane is correctable, STATUS.UE if any is
  uncorrectable;
* first records: if STATUS.CE is clear (after this cycle's write), the
  correctable record takes the data phase's address, the lowest correctable
  lane, its syndrome and the source (1 scrub read, 0 master read); the same for
  the uncorrectable record with STATUS.UE;
* STATUS.CE_THRESHOLD sets when CE_COUNT reaches CE_THRESHOLD (as registered
  in that cycle): at an edge where the count before this cycle's events (zero
  if the count is written in this cycle) is below the threshold and the count
  after them is at or above it. A threshold of 0 never triggers.

At an edge, APB writes of the cycle act first, then the events: a status bit
cleared and set in the same cycle stays set, a count cleared in the cycle the
events add to it holds the events. The records read as zero while their status
bit is clear.

Interrupts: ``irq_uncorrectable`` in *t+1* = CTRL.UE_IRQ_EN & STATUS.UE as
registered in *t*; ``irq_correctable`` in *t+1* = CTRL.CE_IRQ_EN &
STATUS.CE_THRESHOLD in *t*; ``irq_pass`` in *t+1* = CTRL.PASS_IRQ_EN &
STATUS.PASS_DONE in *t*. Status bits set whether or not the interrupt is
enabled.

Error injection
===============

The INJECT register holds a 13-bit mask in the code-word layout, a lane and an
ARM bit. While ARM is set, the mask is exclusive-or'ed into lane LANE of
``m_ram_wdata`` whenever the port carries a write of that lane from the master
(owner MASTER, ``s_mem_req`` high, ``s_mem_we[LANE]`` set) or from the init
engine (owner INIT). At the edge where such a write is granted (``rst`` low),
ARM clears: one write takes the errors. Scrub reads and write-backs never take
it. An APB write of INJECT in the same cycle wins over the clear.

Register map
============

APB completer, zero wait states, timing as in the other companion blocks: in
the setup phase (cycle *s*, ``psel & ~penable``) the block registers
``s_apb_prdata`` (for a read: the addressed register's value in cycle *s*;
zero for a write or an unmapped offset) and ``s_apb_pslverr`` (the offset is
unmapped); both are zero in every cycle that does not follow a setup phase. In
the access phase (cycle *s+1*, ``psel & penable``) a write takes effect at the
edge ending that cycle, its value visible from *s+2*. ``s_apb_pready`` is
always high. Writes to unmapped offsets are ignored and answered with PSLVERR;
writes to read-only fields are ignored; bits outside the fields read zero.
``s_apb_paddr[1:0]`` are ignored. Address fields are the word address,
zero-extended to 16 bits.

::

   cycle          s      s+1    s+2
   s_apb_psel    _/^^^^^^^^^^^^^\____
   s_apb_penable ________/^^^^^^\____
   s_apb_prdata   0      < R(A,s)> 0
   s_apb_pslverr  0      <unmapped(A)> 0

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
     - reset
   * - 0x000
     - ID
     - RO
     - [31:16] block code ``0x4B53`` ("KS"), [15:8] major 1, [7:0] minor 0
       (version 1.0)
     - ``0x4B530100``
   * - 0x004
     - CONFIG
     - RO
     - [7:0] ``RAM_BYTES_LOG2``, [8] ``INIT_ON_RESET``
     - parameters
   * - 0x008
     - CTRL
     - RW
     - [0] SCRUB_EN, [1] WB_EN, [2] UE_IRQ_EN, [3] CE_IRQ_EN, [4] ONE_PASS,
       [5] PASS_IRQ_EN; [8] INIT (write 1 starts init, reads 0), [9]
       PASS_START (write 1 with ONE_PASS 1 starts a pass, reads 0)
     - ``0x0000000F``
   * - 0x00C
     - TIMING
     - RW
     - [15:0] INTERVAL, [31:16] FORCE_AFTER
     - ``0x00FF0000``
   * - 0x010
     - CE_THRESHOLD
     - RW
     - [15:0] correctable-count threshold (0: never)
     - 0
   * - 0x014
     - STATUS
     - W1C / RO
     - [0] UE, [1] CE, [2] CE_THRESHOLD, [3] PASS (any pass completed),
       [4] PASS_DONE (a one-pass pass ended) (W1C); [8] INIT_BUSY,
       [9] WB_PENDING, [10] PASS_BUSY (a one-pass pass is active) (RO)
     - 0, INIT_BUSY = ``INIT_ON_RESET``
   * - 0x018
     - CE_COUNT
     - RW
     - [15:0] correctable lanes, saturating; any write clears
     - 0
   * - 0x01C
     - UE_COUNT
     - RW
     - [15:0] uncorrectable lanes, saturating; any write clears
     - 0
   * - 0x020
     - CE_ADDR
     - RO
     - [15:0] first correctable record: word address
     - 0
   * - 0x024
     - CE_INFO
     - RO
     - first correctable record: [1:0] lane, [8:4] syndrome, [12] source
       (1 scrub, 0 master)
     - 0
   * - 0x028
     - UE_ADDR
     - RO
     - [15:0] first uncorrectable record: word address
     - 0
   * - 0x02C
     - UE_INFO
     - RO
     - first uncorrectable record: [1:0] lane, [8:4] syndrome, [12] source
     - 0
   * - 0x030
     - PASS_COUNT
     - RW
     - [15:0] completed passes, saturating; any write clears
     - 0
   * - 0x034
     - SCRUB_ADDR
     - RO
     - [15:0] next word the scrub engine reads
     - 0
   * - 0x038
     - WB_DONE
     - RW
     - [15:0] write-backs granted, saturating; any write clears
     - 0
   * - 0x03C
     - WB_DROPPED
     - RW
     - [15:0] write-backs found but not written, saturating; any write clears
     - 0
   * - 0x040
     - INJECT
     - RW
     - [12:0] MASK (code-word bits), [17:16] LANE, [31] ARM (cleared when a
       write takes the errors)
     - 0
   * - 0x044
     - SCRUB_START
     - RW
     - [15:0] first word of the scrub range (bits from ``AW`` up are ignored
       and read 0); a write restarts the pass
     - 0
   * - 0x048
     - SCRUB_END
     - RW
     - [15:0] last word of the scrub range (bits from ``AW`` up are ignored
       and read 0); a write restarts the pass
     - ``N-1``

Offsets 0x04C to 0xFFC are unmapped (PSLVERR, read data zero). WB_DROPPED
counts each write-back once: at one edge it adds one for a write-back found
and refused, and one for a pending write-back that ends unwritten (all its
lanes removed, or cancelled by an init command), so at most two.

Units
=====

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
     - function
   * - ``ks_secded_enc``
     - none
     - in: ``data_in`` [8]; out: ``code_out`` [13]
     - encoder
   * - ``ks_secded_dec``
     - none
     - in: ``code_in`` [13]; out: ``data_out`` [8], ``syndrome`` [5],
       ``err_correctable``, ``err_uncorrectable``
     - decoder
   * - ``ks_datapath``
     - none
     - in: ``s_mem_wdata`` [32], ``wb_data`` [32], ``wdata_master``,
       ``wdata_wb``, ``inject_master`` [4], ``inject_engine`` [4],
       ``inject_mask`` [13], ``m_ram_rdata`` [52], ``dphase_master``; out:
       ``m_ram_wdata`` [52], ``s_mem_rdata`` [32], ``s_mem_rerr`` [4],
       ``rd_data_fixed`` [32], ``rd_lane_ce`` [4], ``rd_lane_ue`` [4],
       ``rd_lane_syndrome`` [20] (lane *i* at ``5i+4 .. 5i``)
     - four encoders of the master's data and four of the write-back data,
       injection, a final select of the code word per lane, four decoders
       (instances ``g_lane[i].u_enc``, ``g_lane[i].u_enc_wb``,
       ``g_lane[i].u_dec``); ``rd_*`` are decoded in every cycle,
       ``s_mem_rdata`` and ``s_mem_rerr`` gated by ``dphase_master``
   * - ``ks_engine``
     - ``RAM_BYTES_LOG2``, ``INIT_ON_RESET``
     - in: ``clk``, ``rst``, ``s_mem_req``, ``s_mem_addr`` [AW],
       ``s_mem_we`` [4], ``m_ram_grant``, ``scrub_en``, ``wb_en``,
       ``interval`` [16], ``force_after`` [16], ``init_start``,
       ``scrub_start`` [AW], ``scrub_end`` [AW], ``range_write``,
       ``one_pass``, ``pass_start``, ``inject_armed``, ``inject_lane`` [2],
       ``rd_lane_ce`` [4], ``rd_data_fixed`` [32]; out: ``s_mem_grant``,
       ``m_ram_req``, ``m_ram_addr`` [AW], ``m_ram_we`` [4], ``owner`` [2],
       ``wdata_master``, ``wdata_wb``, ``wb_data`` [32], ``inject_master``
       [4], ``inject_engine`` [4], ``inject_apply`` [4], ``inject_taken``,
       ``dphase_valid``, ``dphase_master``, ``dphase_scrub``, ``dphase_addr``
       [AW], ``init_active``, ``wb_pending``, ``scrub_addr`` [AW],
       ``pass_active``, ``pass_done``, ``pass_end``, ``wb_done``,
       ``wb_dropped`` [2]
     - owner choice and lock, scrub engine with its range, restart and
       one-pass mode, write-back slot, init engine, data phase flags;
       ``pass_done``, ``pass_end``, ``wb_done``, ``wb_dropped`` (0 to 2) and
       ``inject_taken`` describe the edge ending this cycle
   * - ``ks_regs``
     - ``RAM_BYTES_LOG2``, ``INIT_ON_RESET``
     - in: ``clk``, ``rst``, APB inputs, ``dphase_valid``, ``dphase_scrub``,
       ``dphase_addr`` [AW], ``rd_lane_ce`` [4], ``rd_lane_ue`` [4],
       ``rd_lane_syndrome`` [20], ``init_active``, ``wb_pending``,
       ``scrub_addr`` [AW], ``pass_active``, ``pass_done``, ``pass_end``,
       ``wb_done``, ``wb_dropped`` [2], ``inject_taken``; out:
       ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``, ``scrub_en``,
       ``wb_en``, ``interval`` [16], ``force_after`` [16], ``init_start``,
       ``scrub_start`` [AW], ``scrub_end`` [AW], ``range_write``,
       ``one_pass``, ``pass_start``, ``inject_armed``, ``inject_lane`` [2],
       ``inject_mask`` [13], ``irq_uncorrectable``, ``irq_correctable``,
       ``irq_pass``
     - APB completer, control, scrub range, status, counts, records,
       injection register, interrupt flops; ``init_start`` is high in the
       access phase of a CTRL write with bit INIT set, ``pass_start`` in that
       of a pass command, ``range_write`` in that of a write of SCRUB_START or
       SCRUB_END
   * - ``kite_scrub``
     - all
     - the top-level ports
     - parameter checks, instances ``u_engine``, ``u_datapath``, ``u_regs``,
       ``init_done = ~init_active``

``dphase_valid = dphase_master | dphase_scrub``. ``inject_apply`` is the
one-hot lane mask where injection applies this cycle (zero when not armed or
no qualifying write is on the port), ``inject_master`` its part for a master
write and ``inject_engine`` its part for an init write. ``wdata_master`` is
high when the owner is MASTER or SCRUB (the code word of ``s_mem_wdata`` is on
the port), ``wdata_wb`` when it is WRITEBACK. ``pass_end`` is the
``pass_done`` that ends a one-pass pass. Internal port names may be refined by the
RTL; the top-level ports, module names and instance names may not. Constants
(offsets, field positions, owner codes, code-word layout, ID, parameter
bounds, reset values) are in ``rtl/kite_scrub/ks_defs.vh``, included in each
module after its port list.

Bound checkers
==============

Bound SystemVerilog checkers in ``rtl/kite_scrub/sva/`` (concurrent
properties, reset-qualified):

* RAM port: a request un-granted in *t-1* is in *t* the same request (address,
  enables, and for a write the write data unless INJECT was written) from the
  same owner, unless the owner is MASTER and
  ``s_mem_req`` is low in *t* (then ``m_ram_req`` is low) or the master broke
  its own hold rule; ``m_ram_we`` is zero whenever ``m_ram_req`` is low;
* master port: ``s_mem_grant`` implies ``s_mem_req`` and ``m_ram_grant`` and
  owner MASTER. A paused master normally holds its request, but a withdrawal
  and a changed request are both legal inputs (the guard forwards a core's
  hold break as a changed request with enables zero, and drops its request in
  an abort): the checkers count them as cover points and never fail on them;
* one owner per transfer: at most one of the master grant, a scrub-read grant,
  a write-back grant and an init grant in a cycle; ``m_ram_we`` is ``1111``
  under INIT, zero under SCRUB, the slot's lanes under WRITEBACK;
* no write-back over newer data: a shadow of the lanes written by granted
  master writes and init writes since the read that found the write-back; a
  granted write-back never enables one of them;
* init: ``s_mem_grant`` is low while init owns the port; init addresses advance
  by one per grant; ``init_done`` rises only after the grant of word ``N-1``;
* decoder: ``err_correctable`` and ``err_uncorrectable`` never both high;
* scrub engine: the concurrent twins of the formal properties below (section
  "Verification plan"), and the scrub address in the range while no restart is
  pending;
* APB: ``s_apb_pready`` high; ``s_apb_prdata`` and ``s_apb_pslverr`` zero
  outside an access phase; the requester keeps ``paddr``, ``pwrite`` and
  ``pwdata`` stable from setup to access phase (assumption on the environment).

Reset and idle
==============

Every control flop has a synchronous reset: owner lock, data-phase flags,
write-back pending, scrub address, gap and starvation counts, restart flag,
pass-active flag, init active and address, every register, count, status bit
and flag, and the APB and interrupt output flops. The write-back slot's
address, lanes and data, the data-phase address and the record fields are not
reset; nothing reads them before they are written, and the records read as
zero while their status bit is clear.

In the reset cycle itself the outputs follow the state from before; from the
first reset edge on they follow the reset state. The master path stays live
during reset (with ``INIT_ON_RESET`` 0 a master request passes; with 1 INIT
owns the port); the engines may present requests during reset (with the
defaults a scrub read of word 0 in an idle cycle, or the init write of word 0),
but nothing advances, is counted or recorded at a reset edge, and a grant at a
reset edge starts no data phase.

*Idle*: no lock, no data phase pending, no write-back pending, starvation count
zero, restart flag and pass-active flag clear, scrub address zero, init active
equal to ``INIT_ON_RESET`` with the init address zero. From any initial state
the block is idle after the first reset edge (target: within one cycle of
reset).

Timing and implementation
=========================

sky130hd, 50 MHz, slow and fast corners, the guard's port budget: inputs 6 ns
after the edge, outputs 6 ns before it; for hold, an input may change right at
the edge (minimum 0 ns) and an output must stay until 0.1 ns after it (the
receiving flop's hold). The combinational paths ``s_mem_*`` to
``m_ram_*`` (owner select, encoder, injection), ``m_ram_grant`` to
``s_mem_grant`` and ``m_ram_rdata`` to ``s_mem_rdata`` and ``s_mem_rerr``
(decoder and correction) have 8 ns at the slow corner. In a system the
scrubber sits in series with the guard and the address decode on the
core-to-RAM path, which must fit that 8 ns as a whole, so the master's path
through the block is kept as short as the function allows:

* The owner is computed twice from registered state alone, once for an idle
  and once for a requesting master, and ``s_mem_req`` picks one: it is ready
  in parallel with the master's address, enables and data, and never depends
  on ``m_ram_grant``.
* ``m_ram_we`` is ``s_mem_we`` through one select level (the other input is
  the engine's enables, from registers and ``s_mem_req``); likewise
  ``m_ram_addr`` from ``s_mem_addr``. ``m_ram_req`` is ``s_mem_req`` or the
  engine's request for an idle cycle, one gate; ``s_mem_grant`` is
  ``m_ram_grant`` through one gate.
* ``m_ram_wdata``: each lane's code word of ``s_mem_wdata`` is a flat XOR tree
  (section "SECDED code"), the injection mask enters by one XOR, and one select
  level picks it or the engine's code word (write-back or init, encoded from
  registers).

All state is flops (about 400 with the defaults); no block RAM.

Targets and the make targets that measure them
==============================================

*R* is the scrub range's length, ``S = max(INTERVAL, 1) + FORCE_AFTER``.

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - cycles added to master accesses (granted cycle and data phase against
       the pass-through timing), continuous and one-pass mode
     - 0
     - ``make test`` (block-level harness)
   * - master pause cycles, zero-wait RAM: per forced scrub read or
       write-back / per idle-cycle scrub read, both modes
     - at most 1 / 0
     - ``make test`` (block-level harness)
   * - full pass under full master load, zero-wait RAM, continuous mode, no
       write-back / *K* write-backs in the pass
     - at most ``T_pass = R x S`` cycles / that plus ``K x (FORCE_AFTER + 1)``
     - ``make test`` (block-level harness)
   * - one-pass mode under full master load, zero-wait RAM: pass command's
       access phase to STATUS.PASS_DONE set, no write-back / *K* write-backs
     - at most ``T_one = R x S + 2`` cycles / that plus
       ``K x (FORCE_AFTER + 1)``
     - ``make test`` (block-level harness)
   * - injected single-bit errors corrected and counted; double-bit errors
       reported, never miscorrected (100,000 injections or more)
     - 100%
     - ``make test`` (unit and block-level tests)
   * - encoder and decoder, exhaustive: 256 data values, every single- and
       double-bit error of 13 bits
     - 100%
     - ``make test`` (unit tests), ``make formal-kite_scrub``
   * - write-back over newer master or init data
     - never
     - ``make test`` (memory model shadow copy and bound checker),
       ``make formal-kite_scrub``
   * - idle after reset from random initial state
     - within 1 cycle
     - ``make test``
   * - ``RAM_BYTES_LOG2`` 4 and 18 simulated at block level
     - all block tests that fit the size pass
     - ``make test``
   * - lint, elaboration clean
     - no warning unwaived
     - ``make lint``, ``make elab``
   * - synthesis and floorplan timing at 20 ns, slow and fast corners
     - no negative slack, feed-through paths within 8 ns
     - ``make synth-kite_scrub``
   * - layout at 20 ns, slow and fast corners: every net routed, no router
       DRC violation, no negative setup or hold slack, feed-through within
       8 ns
     - pass
     - ``make pnr-kite_scrub``
   * - line and branch coverage of ``rtl/kite_scrub/``; cover points below
     - 90% each; every point hit
     - ``make coverage-kite_scrub``

Verification
============

* Units: exhaustive tests of ``ks_secded_enc`` and ``ks_secded_dec`` against
  an independent model of the code.
* Block level: a C++ Verilator harness with the bound checkers compiled in, a
  cycle-accurate C++ reference model written from this specification compared
  with every output in every cycle, a model of the four 13-bit banks with
  programmable, random and stuck grants, bit-flip injection and a shadow copy of
  the intended data, master traffic from the MIPS-I instruction-set model
  running the GCD routine and random traffic on fixed seeds, reset in
  operation, random initial state, and the corner cases: a master write to the
  lane under write-back in the write-back cycle and the cycle before, a
  correctable error on a master read while a write-back is pending, an init
  command while a scrub read is un-granted, reset during init, and a master's
  withdrawal while un-granted behind a scrub read.
* With the guard: ``kite_guard`` above ``kite_scrub``, the guard's RAM-window
  requests on ``s_mem_*``, the GCD routine and bring-up traffic with injected
  single-bit errors: the results are correct and every error is corrected.

Verification plan for release 1.0
---------------------------------

Block-level tests (C++ harness and reference model), in addition to the
above:

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - scrub range
     - the reset range is the whole RAM; ranges with START below, equal to and
       above END (through word ``N-1`` to 0): the reads visit exactly the
       range's words in order, SCRUB_ADDR and PASS_COUNT follow the model
   * - range writes
     - a write of SCRUB_START or SCRUB_END in each case of the table in
       section "Restart: writes of the range" (nothing wanted, a scrub read
       due and waiting, one granted in the access phase, one un-granted with
       RAM wait states, a write-back pending), and a write during init
   * - one-pass mode
     - command, pass end, STATUS.PASS_DONE and PASS_BUSY, ``irq_pass`` with
       and without PASS_IRQ_EN, W1C of PASS_DONE in the cycle it sets, a
       command during a pass, ONE_PASS cleared during a pass, SCRUB_EN
       cleared during a pass, init and reset during a pass, PASS_START with
       ONE_PASS 0
   * - one-pass time
     - under full master load, zero-wait RAM, the defaults and the small
       builds: command to PASS_DONE within ``T_one`` (and the *K* write-back
       bound), master pause cycles at most one per forced steal
   * - zero added cycles in both modes
     - master grant and data phase against the pass-through timing
   * - dropped write-back
     - a correctable word found while the slot is pending is counted in
       WB_DROPPED and is found and written back on a later pass
   * - stale write-back after init
     - an init command around a found write-back (slot pending, on the port,
       locked): no init word is overwritten, shown by the shadow RAM and by
       the bound checker
   * - ``RAM_BYTES_LOG2`` 4 and 18
     - the block harness built and run at both ends of the range
   * - registers
     - ID ``0x4B530100``, CTRL bits 4, 5 and 9, STATUS bits 4 and 10,
       SCRUB_START and SCRUB_END with their reset values and ignored high
       bits, unmapped offsets from 0x04C

Formal properties (SymbiYosys, ``make formal-kite_scrub``). Each is proved
unbounded (induction or PDR) where the engine allows and is otherwise a bounded
proof that says its depth; each has a concurrent twin of the same name in the
bound checkers, run in every simulation. "Zero-wait RAM" is an assumption
``m_ram_grant = m_ram_req`` in the proof; the twin states the same property
under the same condition observed in the cycle.

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - ``master_same_cycle``
     - zero added cycles: in every cycle in which the owner is MASTER and
       ``s_mem_req`` is high, ``s_mem_grant`` equals ``m_ram_grant``, and
       ``m_ram_req``, ``m_ram_addr`` and ``m_ram_we`` equal ``s_mem_req``,
       ``s_mem_addr`` and ``s_mem_we``
   * - ``owner_locked``
     - a request on ``m_ram_*`` un-granted in *t-1* (``rst`` low) has in *t*
       the same owner, and for an engine owner the same address and enables;
       a master owner keeps them unless the master withdraws (then
       ``m_ram_req`` is low) or changes its own request
   * - ``idle_steal_no_pause``
     - an idle-cycle scrub read never pauses the master: in a cycle with
       ``s_mem_req`` high, no lock and init not active, the owner is SCRUB or
       WRITEBACK only when the steal is forced; with a zero-wait RAM a master
       is paused only in a cycle owned by init or by a forced steal
   * - ``forced_steal_one_pause``
     - with a zero-wait RAM and FORCE_AFTER at least 1, a master paused by a
       granted scrub read or write-back in *t* that requests in *t+1*, with
       init not active in *t+1*, is granted in *t+1*
   * - ``wb_no_newer_data``
     - a granted write-back writes the word its read found and never enables
       a lane that a granted master write or a granted init write wrote since
       that read (the data phase cycle included)
   * - ``secded_correct``
     - for every data byte and every single-bit error of its code word (13
       positions), the decoder returns the byte, ``err_correctable`` high and
       ``err_uncorrectable`` low; with no error, the byte and both low; the
       encoder equals the specification function of section "SECDED code"
   * - ``secded_detect``
     - for every data byte and every double-bit error (78 pairs),
       ``err_uncorrectable`` is high and ``err_correctable`` low, so no double
       error is ever miscorrected
   * - ``scrub_addr_in_range``
     - while the restart flag is clear, the scrub address lies in the circular
       range [SCRUB_START, SCRUB_END]
   * - ``one_pass_stops``
     - with ONE_PASS set and no pass active, no scrub read is presented
       unless it is locked from an earlier cycle
   * - ``pass_end_at_end``
     - ``pass_done`` only at the grant of a scrub read of SCRUB_END, never at
       a restart; ``pass_end`` only with a pass active in one-pass mode
   * - covers
     - each of ``c_forced_steal``, ``c_wb_granted``,
       ``c_master_waits_behind_scrub``, ``c_range_write_locked``,
       ``c_one_pass_done`` and ``c_wb_refused_slot_full`` is reachable

Cover points of the test plan (``cover property`` in the bound checkers, each
hit at least once in ``make coverage-kite_scrub``):

.. list-table::
   :header-rows: 1

   * - cover point
     - event
   * - ``c_master_hold_break``
     - a paused master changes its request
   * - ``c_forced_steal``
     - a scrub read or write-back granted while the master requests
   * - ``c_master_withdraws_locked``
     - a locked master withdraws its request
   * - ``c_master_waits_behind_scrub``
     - a master request paused behind a locked scrub read
   * - ``c_wb_granted``
     - a write-back granted
   * - ``c_wb_after_newer_lane``
     - a write-back granted after a master write removed one of its lanes
   * - ``c_init_locked_out``
     - init active but the port locked to another owner
   * - ``c_wb_refused_slot_full``
     - a write-back found while the slot is pending (dropped)
   * - ``c_wb_found_in_init``
     - correctable lanes in a data phase while init is active (dropped)
   * - ``c_wb_cancelled_by_init``
     - a pending write-back cancelled by an init command
   * - ``c_range_write_idle``
     - a range write with no scrub read due and none on the port
   * - ``c_range_write_wanted``
     - a range write while a scrub read is due and not issued
   * - ``c_range_write_granted``
     - a range write in the cycle a scrub read is granted
   * - ``c_range_write_locked``
     - a range write while a scrub read is on the port un-granted
   * - ``c_restart_at_locked_grant``
     - a locked scrub read granted at a restart (no pass counted)
   * - ``c_range_wrap_through_top``
     - a scrub read of word ``N-1`` granted inside a range with START above
       END
   * - ``c_range_one_word``
     - a pass of a one-word range (START equal to END) completes
   * - ``c_one_pass_done``
     - a one-pass pass ends
   * - ``c_one_pass_forced``
     - a forced scrub read during a one-pass pass
   * - ``c_pass_cmd_while_active``
     - a pass command during an active pass
   * - ``c_one_pass_cleared``
     - ONE_PASS cleared while a pass is active
   * - ``c_irq_pass``
     - ``irq_pass`` rises

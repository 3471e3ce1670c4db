=====================================================
kite-irqmon interrupt-latency monitor: specification
=====================================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-irqmon sits beside a Plasma-class core and watches two things: the
core's interrupt lines and the core side of its memory port (the signals the
guard sees as ``s_core_req``, ``s_core_addr_next``, ``s_core_we_next`` and
``s_core_grant``). It drives nothing on that port. For every interrupt it
measures, to the cycle, how long the core took to answer and how long the
source stayed asserted after that, keeps per-line and global statistics with
a latency histogram, and raises an alarm when a latency exceeds the line's
threshold or a line is left unanswered. Each line can be disabled and has a
threshold of its own.

Release 1.0 (ID version 1.0) adds the per-line enable, the per-line latency
threshold and the per-line alarm status to version 0.1; the ports are
unchanged, the new controls are registers.

The Plasma core takes every interrupt at one vector, byte address ``0x3C``
(*Integration of the Plasma soft-core with the OPB bus*, section 2.5.2: the
interrupt controller invokes the handler at ``0x0000003C`` when the IRQ status
and mask registers share a set bit). The answer to an interrupt is therefore
the first granted read of word address ``VECTOR_ADDR`` (default 15) after the
line rose.

Block diagram
=============

::

                  +----------------------------- kite_irqmon ------------------------------+
                  |                                                                        |
   mon_req -------+--> vector-fetch decode --- vector_fetch ---+                           |
   mon_addr ------+    (req & grant & we == 0                  |                           |
   mon_we --------+     & addr == VECTOR_ADDR)                 v                           |
   mon_grant -----+                                 +--> ki_line [0] ---+                  |
                  |                                 +--> ki_line [1] ---+  line events     |
   irq[IRQ_W-1:0] +---------------------------------+--> ...            +--(answered,      |
                  |  limit, line enable              +--> ki_line [n-1] -+   withdrawn,     |
                  |          ^                                          |   unanswered,    |
                  |          |                                          v   served, times) |
                  |          |                      ki_stats (statistics, histogram,      |
                  |          |                        alarm events, first-alarm record,   |
                  |          |                        cycle stamp)                         |
                  |          |  line thresholds, bin width,   |   ^ status clear          |
                  |          |  clear                         |   |                        |
                  |          |                                v   |                        |
   s_apb_* <------+--------> ki_regs (APB completer, control, status, read mux) ---------+--> alarm_irq
                  +------------------------------------------------------------------------+

One clock, ``clk`` (50 MHz), one synchronous active-high reset ``rst``. All
inputs, the interrupt lines included, are synchronous to ``clk``: a source in
another clock domain passes through the system's synchronizer before it
reaches both the core and the monitor, so both see the same cycle.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal range
     - meaning
   * - ``IRQ_W``
     - 4
     - 1 .. 8
     - number of interrupt lines watched
   * - ``ADDR_W``
     - 30
     - 4 .. 30
     - width of ``mon_addr`` (word address, byte-address bits 31..2)
   * - ``VECTOR_ADDR``
     - 15
     - 0 .. 2\ :sup:`ADDR_W` - 1
     - word address of the interrupt vector (byte address ``0x3C``)
   * - ``CNT_W``
     - 16
     - 4 .. 24
     - width of every latency, service-time and event counter; they saturate

Derived widths: ``SUM_W = CNT_W + 8`` (latency sum), stamp 32 bits. The
largest counter value is ``CNT_MAX = 2``\ :sup:`CNT_W` ``- 1``.

A parameter outside its range stops elaboration in ``kite_irqmon``: the check
instantiates a module that does not exist, named after the parameter
(``kite_irqmon_IRQ_W_out_of_range``, ``kite_irqmon_ADDR_W_out_of_range``,
``kite_irqmon_VECTOR_ADDR_out_of_range``, ``kite_irqmon_CNT_W_out_of_range``),
so every tool stops with that name in its message. The bounds are named
constants of ``ki_defs.vh``.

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
   * - ``mon_req``
     - in
     - 1
     - core request (the guard's ``s_core_req``)
   * - ``mon_addr``
     - in
     - ``ADDR_W``
     - core word address (``s_core_addr_next``)
   * - ``mon_we``
     - in
     - 4
     - core byte enables (``s_core_we_next``); ``0000`` is a read
   * - ``mon_grant``
     - in
     - 1
     - the core's access completes at the edge ending this cycle
       (``s_core_grant``); ignored while ``mon_req`` is low
   * - ``irq``
     - in
     - ``IRQ_W``
     - interrupt lines, active high, synchronous to ``clk``
   * - ``alarm_irq``
     - out
     - 1
     - registered level: an enabled alarm status bit is set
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
     - APB read data, from a register
   * - ``s_apb_pready``
     - out
     - 1
     - tied high: zero wait states
   * - ``s_apb_pslverr``
     - out
     - 1
     - from a register: the access phase of a transfer to an unmapped offset

The ``mon_*`` inputs are observed only; the block has no output towards the
memory port.

Events
======

Cycles are numbered by the clock edge that ends them; an input "in cycle *t*"
is its value sampled at the edge ending *t*. Nothing is observed in a cycle
with ``rst`` high.

*Vector fetch*, cycle *f*:
``mon_req & mon_grant & (mon_we == 0) & (mon_addr == VECTOR_ADDR)``.
Only a granted read counts: a paused fetch counts in the cycle it is granted.

*Rise* of line *i*, cycle *r*: ``irq[i]`` is high in *r* and was low in
*r - 1*. The previous sample resets to low, so a line that is high in the
first cycle out of reset rises in that cycle.

*Fall* of line *i*, cycle *d*: ``irq[i]`` is low in *d* and was high in
*d - 1*.

A data load from the vector address (for example ``lw`` of byte address
``0x3C``) is a granted read of ``VECTOR_ADDR`` with enables zero: on this port
it cannot be told from an instruction fetch, and it ends pending measurements
exactly as a fetch does. Software that wants clean figures does not load from
the vector. Accesses of another master (the guard's bring-up port) are not on
the core side and are not seen.

Measurement
===========

Each line has one measurement state:

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - IDLE
     - no measurement; the line is low or rises in this cycle, or it is
       high but disabled or enabled while high (see Enable below)
   * - WAIT
     - the line rose and waits for a vector fetch: the line is *pending*
   * - SERVE
     - the fetch came; the service time runs until the line falls
   * - OVERDUE
     - the line waited past the limit; nothing more is measured until it falls

Latency. A line that rises in cycle *r* and is answered by a vector fetch in
cycle *f* has latency ``L = f - r``. A fetch in the cycle of the rise (*f* =
*r*) does not answer that line: the core could not have reacted to it; the
next fetch does. So ``L`` is at least 1. One fetch answers every pending line
at once, each with its own latency.

Service time. A line answered in cycle *f* that falls in cycle *d* has service
time ``S = d - f`` (at least 1), saturated at ``CNT_MAX``. A line held high
through further fetches stays in SERVE: later fetches do not restart its
service time.

Withdrawn. A pending line that falls before a fetch answers it is counted as
withdrawn; a line that is low in the cycle of a fetch has fallen in that
cycle and is withdrawn, not answered. A line that falls one cycle before the
fetch is therefore withdrawn and the fetch answers nothing for it.

Unanswered. ``LIMIT`` (register) bounds the wait. A line is unanswered in the
first cycle *t* in which it is still high, is not answered in *t*, and
``t - r >= LIMIT``; it is counted once in the UNANSWERED counter, raises the
UNANSWERED alarm with latency field ``t - r``, and moves to OVERDUE. A fetch
in cycle ``r + LIMIT`` still answers (``L = LIMIT``); with ``LIMIT`` 0 every
rise is unanswered in its own cycle. An OVERDUE line ignores fetches: no
latency and no service time are recorded for it; its fall returns it to IDLE
and counts nothing. Lowering ``LIMIT`` below a running wait makes that line
unanswered in the next cycle; a fetch in that cycle does not answer it, since
``t - r > LIMIT``.

Rises and restarts. A rise always follows a fall, and the fall has already
ended the line's previous measurement (withdrawn, served or overdue), so every
rise starts a new measurement; a line low for a single cycle between two
services gives two measurements.

Enable. Bit *i* of LINE_EN (register) enables line *i*; out of reset every
line is enabled. In a cycle *t* in which the bit is 0 the line has no event
of any kind and is IDLE in *t + 1*, whatever its state: a measurement in
flight (WAIT, SERVE or OVERDUE) is dropped and counted nowhere: not answered,
not withdrawn, not unanswered, not served, no alarm, no statistic. PENDING
shows the state register, so a line disabled in WAIT still reads pending in
the first cycle its bit is 0 and not from the next. Its previous sample still follows the line in every
cycle, so a line enabled while it is high does not rise: it is measured from
its next rise, never from the cycle of the enable (which is not the cycle the
source asserted). A write of LINE_EN takes effect at the edge ending its
access phase, so in the access-phase cycle itself the old value still
applies: a fetch in that cycle still answers a line being disabled, and a
rise in it is not seen by a line being enabled.

::

   cycle        r   r+1  ...  s   s+1  s+2  s+3
   irq[i]      _/^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^   (high throughout)
   APB                      <setup><access>         (write LINE_EN bit i = 0)
   LINE_EN[i]   1    1   ...  1    1    0    0
   state       IDLE WAIT ... WAIT WAIT WAIT IDLE
                                        ^ no event in s+2: the wait is dropped;
                                          a fetch in s+1 would still answer

Per line, in each cycle *t*, the first matching row applies:

.. list-table::
   :header-rows: 1

   * - state
     - condition in cycle *t*
     - event
     - next state
   * - any
     - LINE_EN bit *i* is 0
     - none (a measurement in flight is dropped)
     - IDLE
   * - IDLE
     - ``irq[i]`` high (a rise), ``LIMIT`` 0
     - unanswered, wait 0
     - OVERDUE
   * - IDLE
     - ``irq[i]`` high (a rise)
     - start, wait count 1 in *t + 1*
     - WAIT
   * - WAIT
     - ``irq[i]`` low
     - withdrawn
     - IDLE
   * - WAIT
     - vector fetch and ``t - r <= LIMIT``
     - answered, ``L = t - r``
     - SERVE
   * - WAIT
     - ``t - r >= LIMIT``
     - unanswered, wait ``t - r``
     - OVERDUE
   * - SERVE
     - ``irq[i]`` low
     - served, ``S = min(t - f, CNT_MAX)``
     - IDLE
   * - OVERDUE
     - ``irq[i]`` low
     - none
     - IDLE

The wait count ``t - r`` never exceeds ``LIMIT``, so it never saturates. The
service count saturates at ``CNT_MAX``. "A rise" in the IDLE rows is the
sample rule of the Events section: ``irq[i]`` high in *t* and the previous
sample low, the previous sample being taken in every cycle out of reset,
enabled or not.

Example: the line rises in cycle 10, the fetch of ``0x3C`` is paused in
cycle 14 and granted in cycle 15, the handler clears the source and the line
is low from cycle 40: ``L = 5``, ``S = 25``::

   cycle        9   10   11  ...  14   15   16  ...  39   40
   irq[i]      ____/^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^\____
   mon_addr                        <15 ><15 >
   mon_grant                       ____/^^^^\
   state       IDLE IDLE WAIT ... WAIT WAIT SERVE ... SERVE IDLE
   wait count             1   ...   4    5

Statistics
==========

Recorded at the edge ending the event cycle, visible from the next cycle.
Several lines answered by one fetch are recorded together; where a single
register takes one value (LAST, SERVICE_LAST), the highest-numbered line of
that cycle gives it.

.. list-table::
   :header-rows: 1

   * - statistic
     - width
     - update
     - reset / clear value
   * - LINE_COUNT[i]
     - ``CNT_W``
     - +1 per answered latency of line *i*, saturating at ``CNT_MAX``
     - 0
   * - LINE_MAX[i]
     - ``CNT_W``
     - largest latency of line *i*
     - 0
   * - LAST
     - ``CNT_W``
     - latency of the last answered line
     - 0
   * - MIN
     - ``CNT_W``
     - smallest latency
     - ``CNT_MAX`` (also while COUNT is 0)
   * - MAX
     - ``CNT_W``
     - largest latency
     - 0
   * - SUM
     - ``SUM_W``
     - + every latency, saturating at 2\ :sup:`SUM_W` - 1
     - 0
   * - COUNT
     - ``CNT_W``
     - + number of answered lines, saturating
     - 0
   * - SERVICE_LAST
     - ``CNT_W``
     - service time of the last served line
     - 0
   * - SERVICE_MAX
     - ``CNT_W``
     - largest service time
     - 0
   * - WITHDRAWN
     - ``CNT_W``
     - + number of withdrawn lines, saturating
     - 0
   * - UNANSWERED
     - ``CNT_W``
     - + number of unanswered lines, saturating
     - 0
   * - HIST[b], b = 0..7
     - ``CNT_W``
     - + number of answered latencies in bin *b*, saturating
     - 0

Histogram. With bin width ``W`` (register BIN_WIDTH), a latency ``L`` falls in
bin ``b`` = the number of *k* in 1..7 with ``L >= k * W``. So bin *b* < 7
covers ``b*W`` .. ``(b+1)*W - 1`` (bin 0 starts at latency 1 in practice),
bin 7 is open: ``7*W`` and above. ``W`` = 0 puts every latency in bin 7.
The products ``k * W`` are formed at full width (``CNT_W + 3`` bits), so no
edge wraps.
While nothing saturates, the bins add up to COUNT.

Clear. Writing 1 to CMD.CLEAR_STATS sets every statistic of the table to its
clear value at the edge ending that write's access phase; an event of that
same cycle is not recorded (the clear wins). It does not touch the line
states and wait or service counts (measurements in flight continue and are
recorded when they end), the control registers, STATUS, the first-alarm record
or the stamp.

Alarm
=====

Alarm events, per line and cycle:

* LATENCY: an answered latency of line *i* with ``L > LINE_THRESHOLD[i]``
  (strictly greater; a latency equal to the line's threshold raises nothing);
* UNANSWERED: the unanswered event above.

A disabled line has no events, so it raises neither kind.

Thresholds. Each line has its own LINE_THRESHOLD[i], ``CNT_W`` bits, reset to
``CNT_MAX``, the reset value of THRESHOLD. A write to THRESHOLD sets THRESHOLD
and every LINE_THRESHOLD[i] of lines 0 .. ``IRQ_W - 1`` to the written value at
the same edge, so software written for one global threshold sees the
behaviour of version 0.1; a later write to LINE_THRESHOLD[i] changes that line
alone. THRESHOLD reads the value last written to it (or its reset value), not
the lines' values. The alarm compares each line's latency with its
LINE_THRESHOLD as registered in the cycle of the fetch.

Status. An event sets its kind's bit in STATUS (LATENCY, UNANSWERED) and its
line's bit of that kind in LINE_ALARM (``LATENCY[i]`` at bit *i*,
``UNANSWERED[i]`` at bit 8 + *i*), so STATUS says which kinds occurred and
LINE_ALARM which line had which kind. All are sticky and write-one-to-clear,
each bit on its own: clearing LINE_ALARM bits does not clear STATUS, and the
reverse. If a bit is written one in the cycle its event recurs, the bit stays
set (set wins).

First-alarm record (FIRST_INFO, FIRST_LATENCY, FIRST_STAMP, and STATUS.RECORD
as its valid bit): captured by an alarm event while STATUS.RECORD is 0, or in
the cycle STATUS.RECORD is written one (the new event wins over the clear).
It holds the line number, the kind (latency or unanswered), the latency (``L``,
or the wait ``t - r`` of an unanswered line) and the cycle stamp of the event
cycle. Several lines with events in one cycle: the lowest-numbered line is
recorded. Writing one to STATUS.RECORD without a new event clears the record
to zero.

Cycle stamp: a free-running 32-bit counter, 0 in the first cycle out of reset,
+1 every cycle, wrapping (it is a clock, not a statistic). STAMP reads it.

``alarm_irq`` in cycle *t + 1* = CTRL.ALARM_EN and (STATUS.LATENCY or
STATUS.UNANSWERED), both as registered in cycle *t*: one flop after the status.
The status bits (STATUS and LINE_ALARM) are set whether or not ALARM_EN is
set, so software can poll. LINE_ALARM does not drive ``alarm_irq``.

Register map
============

APB completer, zero wait states. Transfer timing: in the setup phase (cycle
*s*, ``psel & ~penable``) the block registers ``s_apb_prdata`` (for a read: the
addressed register's value in cycle *s*; zero for a write) and
``s_apb_pslverr`` (the offset is unmapped); both are zero in every cycle that
does not follow a setup phase. In the access phase (cycle *s + 1*,
``psel & penable``) a write takes effect at the edge ending that cycle, and
its value is visible from *s + 2*; any cycle with ``psel & penable & pwrite``
and ``rst`` low writes. ``s_apb_pready`` is always high. Writes to
an unmapped offset are ignored and answered with PSLVERR; writes to read-only
fields and bits are ignored. Bits above a field's width read as zero.

::

   cycle          s      s+1    s+2
   s_apb_psel    _/^^^^^^^^^^^^^\____
   s_apb_penable ________/^^^^^^\____
   s_apb_paddr    < A    < A    >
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
     - [31:16] block code ``0x4B49`` ("KI"), [15:8] major 1, [7:0] minor 0
     - ``0x4B490100``
   * - 0x004
     - CONFIG
     - RO
     - [3:0] ``IRQ_W``, [12:8] ``CNT_W``
     - parameters
   * - 0x008
     - CTRL
     - RW
     - [0] ALARM_EN
     - 0
   * - 0x00C
     - STATUS
     - W1C / RO
     - [0] LATENCY (W1C), [1] UNANSWERED (W1C), [2] RECORD (W1C),
       [15:8] PENDING (RO: line *i* in WAIT, bit 8 + *i*)
     - 0
   * - 0x010
     - CMD
     - WO
     - [0] CLEAR_STATS: write 1 to clear the statistics; reads 0
     - 0
   * - 0x014
     - LIMIT
     - RW
     - [CNT_W-1:0] unanswered limit in cycles
     - ``CNT_MAX``
   * - 0x018
     - THRESHOLD
     - RW
     - [CNT_W-1:0] latency alarm threshold; a write also sets every
       LINE_THRESHOLD[i]
     - ``CNT_MAX``
   * - 0x01C
     - BIN_WIDTH
     - RW
     - [CNT_W-1:0] histogram bin width
     - 8
   * - 0x020
     - STAMP
     - RO
     - [31:0] cycle stamp
     - 0
   * - 0x024
     - LAST
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x028
     - MIN
     - RO
     - [CNT_W-1:0]
     - ``CNT_MAX``
   * - 0x02C
     - MAX
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x030
     - SUM
     - RO
     - [SUM_W-1:0]
     - 0
   * - 0x034
     - COUNT
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x038
     - SERVICE_LAST
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x03C
     - SERVICE_MAX
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x040
     - WITHDRAWN
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x044
     - UNANSWERED
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x048
     - FIRST_INFO
     - RO
     - [2:0] line, [8] kind (0 latency, 1 unanswered)
     - 0
   * - 0x04C
     - FIRST_LATENCY
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x050
     - FIRST_STAMP
     - RO
     - [31:0]
     - 0
   * - 0x060 + 4 *b*
     - HIST[b], b = 0..7
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x080 + 8 *i*
     - LINE_COUNT[i], i = 0..7
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x084 + 8 *i*
     - LINE_MAX[i], i = 0..7
     - RO
     - [CNT_W-1:0]
     - 0
   * - 0x100
     - LINE_EN
     - RW
     - [7:0] bit *i* enables line *i*
     - 2\ :sup:`IRQ_W` - 1 (every line enabled)
   * - 0x104
     - LINE_ALARM
     - W1C
     - [7:0] LATENCY[i] at bit *i*, [15:8] UNANSWERED[i] at bit 8 + *i*
     - 0
   * - 0x120 + 4 *i*
     - LINE_THRESHOLD[i], i = 0..7
     - RW
     - [CNT_W-1:0] latency alarm threshold of line *i*
     - ``CNT_MAX``

Offsets 0x054 to 0x05C, 0x0C0 to 0x0FC, 0x108 to 0x11C and 0x140 to 0xFFC are
unmapped (PSLVERR, read data zero). The per-line registers of lines ``IRQ_W``
.. 7 (LINE_COUNT, LINE_MAX, LINE_THRESHOLD) are mapped, read as zero and
ignore writes, and so do the bits of lines ``IRQ_W`` .. 7 in LINE_EN and
LINE_ALARM, so software has one map for every build. The statistics
registers (LAST .. UNANSWERED, HIST, LINE_COUNT, LINE_MAX) are read-only;
CMD.CLEAR_STATS clears them. LINE_EN, LINE_ALARM and LINE_THRESHOLD are not
statistics: the clear leaves them as they are.

Units
=====

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
     - function
   * - ``ki_line``
     - ``CNT_W``
     - in: ``clk``, ``rst``, ``irq_line``, ``line_enable``,
       ``vector_fetch``, ``limit`` [CNT_W]; out: ``pending``,
       ``ev_answered``, ``ev_withdrawn``,
       ``ev_unanswered``, ``ev_served``, ``ev_latency`` [CNT_W],
       ``ev_service`` [CNT_W], ``answer_ready``
     - one line: previous sample, state register, wait/service counter; the
       ``ev_*`` outputs describe this cycle's event (from the state and the
       inputs), ``ev_latency`` is ``L`` or the unanswered wait;
       ``answer_ready`` is the line's "a fetch now answers me", from its
       registers alone (``ev_answered = answer_ready & vector_fetch``)
   * - ``ki_stats``
     - ``IRQ_W``, ``CNT_W``
     - in: ``clk``, ``rst``, the ``ev_*`` vectors of all lines (latencies
       packed, line *i* at bits ``i*CNT_W``), ``answer_ready`` of all lines,
       ``vector_fetch``, ``line_threshold`` (packed like the latencies),
       ``bin_width``, ``clear_stats``, ``record_clear``; out: every
       statistic, the alarm events ``alarm_latency``, ``alarm_unanswered``
       and per line ``alarm_latency_lines`` [IRQ_W], the record fields and
       valid bit, the stamp
     - statistics, histogram, alarm events, first-alarm record, cycle stamp
   * - ``ki_regs``
     - ``IRQ_W``, ``CNT_W``
     - in: ``clk``, ``rst``, APB inputs, statistics, record, stamp, pending,
       alarm events (per kind, and per line: ``alarm_latency_lines`` and
       ``alarm_unanswered_lines``, the lines' ``ev_unanswered``); out: ``s_apb_prdata``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``limit``, ``line_enable`` [IRQ_W],
       ``line_threshold`` [IRQ_W*CNT_W], ``bin_width``, ``clear_stats``,
       ``record_clear``, ``alarm_irq``
     - APB completer, CTRL, STATUS, LINE_EN, LINE_ALARM and the thresholds,
       read multiplexer, ``alarm_irq`` flop
   * - ``kite_irqmon``
     - all
     - the top-level ports
     - parameter checks, vector-fetch decode, instances

Internal port names may be refined by the RTL; the top-level ports may not.

Timing structure of ``ki_stats``: the minimum, maximum and maximum service time
compare each line's value with the other lines' and with the statistic from
registers, and this cycle's events only pick the winner at the end; the sum and
each histogram bin are kept as a base register plus the previous cycle's total
still to be added, and read as the saturated sum of the two, which equals the
statistic as defined above in every cycle. The answered-latency sums are formed
from ``answer_ready`` while the address compare of the fetch settles; the fetch
gates them last. Each line's threshold compare is between registered values
(its wait count and its LINE_THRESHOLD); the fetch only gates the result.
Constants (offsets, field positions, state codes, ID, parameter bounds, reset
values) are in ``rtl/kite_irqmon/ki_defs.vh``, included in each module after
its port list.

Bound checkers
==============

Bound SystemVerilog checkers in ``rtl/kite_irqmon/sva/`` (concurrent
properties, reset-qualified):

* every pending line has a running measurement: a line in WAIT was high in
  the cycle before, its wait count is at least 1 and grows by one in every
  cycle it stays in WAIT;
* a measurement ends only at a vector fetch, a fall, the limit or a disable:
  WAIT to SERVE only with ``vector_fetch``, WAIT or SERVE or OVERDUE to IDLE
  only with the line low or disabled, WAIT to OVERDUE only with the wait at
  ``LIMIT`` or above; a disabled line has no event and is IDLE next;
* the line's events against a second, independent implementation in the
  checker (its own previous sample, an open-measurement flag and the age
  ``t - r`` of the rise): the answered, withdrawn and unanswered events
  and the latency, exactly as the Measurement section defines them (the
  concurrent twins of the sign-off properties below);
* counters never wrap: each statistic counter, SUM and the service counter
  are never followed by a smaller value except at reset or a clear;
* alarm: a latency alarm of a line exactly when its answered latency is above
  its LINE_THRESHOLD; ``alarm_irq`` high implies an alarm status bit was set
  in the cycle before; a LINE_ALARM bit is set by its line's event of its kind
  and falls only on a write of one; a THRESHOLD write sets every line's
  threshold; the first-alarm record never changes while valid except on its
  clear;
* WITHDRAWN and UNANSWERED grow by exactly the number of this cycle's
  withdrawn and unanswered lines, unless saturated or cleared;
* APB: ``s_apb_pready`` high; ``s_apb_prdata`` and ``s_apb_pslverr`` zero
  outside an access phase; the requester keeps ``paddr``, ``pwrite`` and
  ``pwdata`` stable from setup to access phase (checked as an assumption on
  the environment).

Reset, idle and timing
======================

Every flop has a synchronous reset: after one cycle with ``rst`` high every
register holds its reset value, every line is IDLE and the previous samples
are low, whatever the initial state. Outputs are flops: in the reset cycle
itself they still show their previous value, from the next cycle their reset
value (``alarm_irq`` 0, ``s_apb_prdata`` 0, ``s_apb_pslverr`` 0).

No output depends combinationally on an input (``s_apb_pready`` is a
constant), so the block adds no feed-through path; input-to-flop paths have
the 14 ns left after the 6 ns input delay at 50 MHz. Everything is in flops;
the Cell cost section gives the counts.

Cell cost
=========

Target: fewer than 10,000 cells at the default parameters (sky130hd, the
synthesis of ``make synth-kite_irqmon``). Version 0.1 was 7,144 cells with 703
flops, most of it statistics. The cost of each statistic is measured on the
release 1.0 RTL, from the synthesis report of the flow's synthesis step: the
whole block, and one build per statistic with that statistic's registers held
at their clear value (synthesis then removes its logic and its read-multiplexer
input).

Release 1.0 at the defaults (``make synth-kite_irqmon``): 7,583 cells, 779
flops, setup worst slack +4.522 ns at the slow corner and +10.976 ns at the
fast one, no feed-through path. The per-line enable, thresholds and alarm
bits cost 439 cells and 76 flops over version 0.1 (7,144 cells, 703 flops, by
the same target).

Cost of each statistic: the whole block's cells and flops less those of the
build without it (same flow step, the default parameters, four lines). Shared
logic (the per-cycle event sums, the read multiplexer's tree) falls to no
single statistic, so the rows do not add up to the block.

.. list-table::
   :header-rows: 1

   * - statistic
     - cells
     - flops
   * - HIST (eight bins, base and pending count each)
     - 2,314
     - 152
   * - SUM (base and pending total)
     - 610
     - 42
   * - LINE_MAX (four lines)
     - 534
     - 64
   * - LINE_COUNT (four lines)
     - 465
     - 64
   * - SERVICE_MAX
     - 361
     - 16
   * - MAX
     - 320
     - 16
   * - SERVICE_LAST
     - 281
     - 16
   * - MIN
     - 266
     - 16
   * - WITHDRAWN
     - 240
     - 16
   * - COUNT
     - 220
     - 16
   * - LAST
     - 209
     - 16
   * - UNANSWERED
     - 84
     - 16

The block fits its target with the release 1.0 additions, so every statistic
stays built in. Should a configuration not fit, the histogram is the one to
make a parameter option: it is 30% of the block, and the other statistics are
each below 10%.

Targets
=======

``make test-kite_irqmon`` measures these and fails when one is missed:

.. list-table::
   :header-rows: 1

   * - target
     - figure
   * - measured latency and service time equal to the harness's own event log
     - every interrupt, at least 10,000 interrupts
   * - histogram total
     - equals COUNT
   * - alarm
     - every latency above THRESHOLD raises it, none at or below
   * - reference model against the design
     - every output, every cycle
   * - reset from random initial state
     - reset values one cycle after ``rst``

``make synth-kite_irqmon`` reports the size, whose target is fewer than
10,000 cells at the default parameters (Cell cost section); it prints the
count and does not fail on it.

Verification
============

The reference model (``tests/kite_irqmon/ki_model.*``) is written from this
specification. The bench runs it beside the design on the same inputs and
compares ``alarm_irq``, ``s_apb_prdata``, ``s_apb_pready`` and
``s_apb_pslverr`` in every cycle after the first reset; every run starts from
random initial state. Four builds: the defaults; ``IRQ_W`` 8 (the largest) with
``CNT_W`` 20; ``IRQ_W`` 3, ``CNT_W`` 4, ``ADDR_W`` 12, ``VECTOR_ADDR`` 5,
whose counters saturate within a short test; and ``IRQ_W`` 1 (the smallest)
at the other defaults. Every test that applies to a build runs in it; a test
that needs two lines says so and is skipped only in the ``IRQ_W`` 1 build.

.. list-table::
   :header-rows: 1

   * - test
     - shows
   * - ``irq_reset_values``
     - every register at its reset value one cycle after reset, after
       arbitrary activity
   * - ``irq_apb_map``
     - PSLVERR exactly on the unmapped offsets, field widths, read-only
       registers, byte-address bits ignored
   * - ``irq_same_cycle_fetch``
     - a fetch in the cycle of the rise does not answer; the next does
   * - ``irq_two_lines_together``
     - one fetch answers several lines; LAST from the highest line
   * - ``irq_withdrawn``
     - falls one cycle before and in the cycle of the fetch, one-cycle
       pulses, a rise after a one-cycle gap
   * - ``irq_unanswered``
     - unanswered at the limit, ``alarm_irq`` timing, late fetch and fall
       ignored, fetch at the limit answers, ``LIMIT`` 0, ALARM_EN
   * - ``irq_vector_load``, ``irq_vector_load_core``
     - a granted read of the vector with enables zero answers, a load
       instruction included; a write, a paused read or another word does not
   * - ``irq_clear_stats``
     - the clear keeps measurements in flight, status and record; a clear
       together with a fetch wins
   * - ``irq_alarm_threshold``
     - at the threshold no alarm, above it an alarm and the record; set wins
       over a clear; lowest line recorded
   * - ``irq_histogram``
     - bin edges for widths 5, 0, 1 and the largest width
   * - ``irq_saturation``
     - every counter and SUM saturate (small build)
   * - ``irq_reset_in_operation``
     - reset while a line waits; a line high out of reset rises then
   * - ``irq_random_1``, ``irq_random_2``
     - random inputs, register traffic and resets against the model
   * - ``irq_gcd_zero_wait``, ``irq_gcd_random_wait``
     - the GCD routine on the MIPS-I model with interrupt entry, random
       interrupts on every line, zero-wait and random-wait memory: at least
       10,000 interrupts, each latency and service time equal to the
       harness's own event log; register reads against the log; histogram
       total equal to COUNT; the alarm status set in each read window with a
       latency above THRESHOLD and clear in each without; the line monitors'
       events and the alarm events (taken from the design through a bound
       test probe) equal to the event log in every cycle
   * - ``irq_stats_read_timing``
     - statistics, every bin and LINE_COUNT read in the cycle after a fetch;
       a clear before, in either phase of its write and before a fetch in the
       next read's setup; SUM and the open bin across saturation
   * - ``irq_alarm_mixed_kinds``
     - both alarm kinds in one cycle, the record from line 0 with its kind
   * - ``irq_apb_sequences``
     - an access without a setup phase writes, held and abandoned setup
       phases, PSLVERR on an unmapped write
   * - ``irq_gcd_masked``
     - the same with every line masked at the controller: unanswered lines
   * - ``irq_param_checks``
     - each out-of-range parameter stops elaboration with its module name;
       each bound elaborates
   * - ``irq_line_enable``
     - a disabled line rises, waits, is fetched and falls with no event, no
       statistic, not pending and no alarm of either kind; a line enabled
       while high is not measured until its next rise; a line enabled while
       low is measured from its rise; the access-phase cycle of a LINE_EN
       write still has the old value (a fetch in it answers, a rise in it is
       not seen by a line being enabled); bits of lines ``IRQ_W`` .. 7 read
       zero
   * - ``irq_line_disable_mid``
     - a line disabled in WAIT, in SERVE and in OVERDUE: dropped, counted
       nowhere (WITHDRAWN, UNANSWERED, COUNT, SERVICE_* and the histogram
       unchanged), no alarm, PENDING clear; re-enabled and measured again;
       other lines measured as usual meanwhile; a disable in the cycle a
       line would become unanswered raises nothing
   * - ``irq_line_threshold``
     - each line's alarm exactly above its own LINE_THRESHOLD, none at it;
       a THRESHOLD write sets every line's, a LINE_THRESHOLD write one line's,
       THRESHOLD reads its own last value; LINE_ALARM bits per line and kind,
       write-one-to-clear each on its own, set wins, STATUS unaffected by a
       LINE_ALARM clear and the reverse; the record's line and kind
   * - ``irq_random_1``, ``irq_random_2`` (extended)
     - as above, with writes of LINE_EN, LINE_ALARM and LINE_THRESHOLD in the
       random register traffic
   * - ``irq_gcd_zero_wait``, ``irq_gcd_random_wait`` (extended)
     - as above, with a different LINE_THRESHOLD per line and one line
       disabled and re-enabled at random times; the event log leaves a
       dropped measurement out

The MIPS-I model enters an interrupt as the Plasma core does (*Integration of
the Plasma soft-core with the OPB bus*, section 2.5.2: handler at ``0x3C``,
return to the interrupted instruction): the enable bit of the status register
clears, EPC takes the address of the next instruction outside a branch delay
slot, and the handler returns with ``jr`` to EPC, re-enabling interrupts in
the delay slot. The handler uses ``$k0`` and ``$k1``, the registers kept for
interrupts (*Plasma processor laboratory guide: GCD experiment*, section 2).
Not tested: the 32-bit stamp wrapping (2\ :sup:`32` cycles).

Existing tests that release 1.0 changes: ``irq_reset_values``,
``irq_apb_map`` and ``irq_apb_sequences`` (the ID reads ``0x4B490100``;
LINE_EN, LINE_ALARM and LINE_THRESHOLD are mapped, with their reset values),
and ``irq_random_1`` and ``irq_random_2`` (their random reads and writes reach
the new offsets, which the model must know). ``irq_unanswered`` uses line 0
and line ``IRQ_W - 1`` as two different lines, so at ``IRQ_W`` 1 its last step
needs another line choice.

Sign-off: formal properties
---------------------------

SymbiYosys proves each property below (immediate assertions, as Yosys reads
them), and each has a concurrent twin in the bound checkers, run in every
simulation under ``--assert``. "Age" is ``t - r``, counted by the property's
own harness from the line's rise (``irq[i]`` high after a low sample, line
enabled), not read from the design's wait count. Each proof comes with a
cover run that reaches its condition.

.. list-table::
   :header-rows: 1

   * - property
     - exact meaning
     - concurrent twin
     - cover
   * - answered latency
     - in every cycle in which line *i* is answered, ``ev_latency`` of line
       *i* equals the number of cycles from its rise to this vector fetch
       (``f - r``, at least 1, at most LIMIT); and line *i* is answered
       exactly when a measurement of it is open, the line is high and
       enabled, this cycle is a vector fetch, it is not the cycle of the
       rise, and the age is at most LIMIT
     - ``ki_line_sva`` ``a_line_latency_exact``, ``a_line_answered_rule``
     - ``c_line_answered``, ``c_line_answered_at_limit``
   * - withdrawn once, never measured
     - a line that falls while its measurement is open (and is enabled) is
       counted withdrawn in the cycle of the fall, exactly once for that rise,
       and has no answered, unanswered or served event and no latency before
       its next rise; WITHDRAWN grows by the number of withdrawn lines of the
       cycle (unless saturated or cleared)
     - ``ki_line_sva`` ``a_line_withdrawn_rule``, ``a_line_withdrawn_once``;
       ``ki_stats_sva`` ``a_stats_withdrawn_count``
     - ``c_line_withdrawn``, ``c_line_withdrawn_at_fetch``
   * - unanswered at its limit
     - an open, enabled, high, un-answered line is flagged unanswered in the
       first cycle its age reaches LIMIT, and only then: with LIMIT unchanged
       since the rise, in exactly cycle ``r + LIMIT``, with latency field
       equal to LIMIT; never for an answered, withdrawn or disabled line;
       UNANSWERED grows by the number of such lines
     - ``ki_line_sva`` ``a_line_unanswered_rule``,
       ``a_line_unanswered_at_limit``; ``ki_stats_sva``
       ``a_stats_unanswered_count``
     - ``c_line_unanswered``, ``c_line_unanswered_limit_zero``
   * - histogram sum
     - while COUNT is below ``CNT_MAX`` the eight bins add up to COUNT (bins
       and COUNT read as the registers give them)
     - ``ki_stats_sva`` ``a_stats_hist_total``
     - ``c_stats_two_answered``, ``c_stats_open_bin``
   * - alarm exactly above the threshold
     - a latency alarm event of line *i* in a cycle exactly when line *i* is
       answered with a latency above its LINE_THRESHOLD; ``alarm_latency`` is
       the OR over the lines; an answered latency equal to the threshold
       raises none
     - ``ki_stats_sva`` ``a_stats_alarm_above_threshold``
     - ``c_stats_latency_at_threshold``, ``c_stats_latency_above_threshold``
   * - disabled line quiet
     - a line whose LINE_EN bit is 0 has no event and is IDLE in the next
       cycle
     - ``ki_line_sva`` ``a_line_disabled_quiet``
     - ``c_line_disabled_in_wait``, ``c_line_disabled_in_serve``

The proofs run on ``ki_line`` (free inputs: the line, the enable, the fetch,
LIMIT) and on ``ki_stats`` (free line events constrained as ``ki_line`` gives
them: at most one event per line and cycle, answered only with a latency of
at least 1) at ``CNT_W`` 4 and ``IRQ_W`` 2; no property depends on a width
beyond its counters' range. Every assertion is proved unbounded (abc pdr, or
k-induction with smtbmc where pdr does not finish, as for the histogram sum,
whose invariant spans every bin's base and pending count) and every cover run
is bounded.

Cover points of the new features in the bound checkers, for the block tests
to hit in simulation: every ``c_*`` of the table above, and
``c_line_disabled_in_overdue``, ``c_line_enabled_while_high`` (a line enabled
while high), ``c_regs_line_alarm_set_wins`` (a LINE_ALARM bit written one in
the cycle of its event) and ``c_regs_threshold_write``.

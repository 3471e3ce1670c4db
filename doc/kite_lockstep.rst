==================================================
kite-lockstep lockstep comparator: specification
==================================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-lockstep sits beside two copies of a Plasma-class core, the *primary* and
the *shadow*, that run the same program. The primary drives the system; the
shadow's outputs go only to this block. The block feeds the shadow a copy of
the primary's inputs delayed by ``DELAY`` cycles (temporal diversity: a common
disturbance hits the two copies at different points of the program), delays the
primary's outputs by the same number of cycles and compares the two every cycle.
A difference in a compared, meaningful output raises ``mismatch`` one cycle
later and sets the sticky interrupt level ``lockstep_error``; the first
difference is recorded for software. A register command inverts one compared bit
for one cycle so that software can test the alarm path in the field.

The memory port of the cores is the one of *kite-guard memory-port guard:
specification*, section "Port protocols" (request, word address, byte write
enables, write data; a Plasma core's outputs carry no meaning while it does not
request). The register port is an AMBA 3 APB completer.

Block diagram
=============

::

                    +------------------------------ kite_lockstep -------------------------------+
   primary inputs   |                                                                            |
   pri_in ----------+--> u_in_delay (kl_delay_line, DELAY stages, reset: core reset set) ------->+--> shd_in
   (rdata, pause,   |                                                                            |   (to the shadow core)
    interrupt,      |                                                                            |
    core reset)     |                                                                            |
   primary outputs  |                                                                            |
   pri_req   ------>+--> pack --> u_out_delay (kl_delay_line, DELAY stages) --> pri_cmp -+        |
   pri_addr  ------>|                                                                    |        |
   pri_we    ------>|                                                                    v        |
   pri_wdata ------>|                                                          +-----------------+|
   pri_aux   ------>|                                                          | u_compare       ||
   shadow outputs   |                                                          | (kl_compare,    ||
   shd_req   ------>+--> pack -------------------------------------> shd_cmp ->|  qualify, diff, ||
   shd_addr  ------>|                                                          |  inversion)     ||
   shd_we    ------>|                                                          +-----------------+|
   shd_wdata ------>|                             inj_mask  ^        real_fields |  | test_fields  |
   shd_aux   ------>|                                       |       inj_qualified v  v             |
                    |                                  +----+----------------------------+         |
   s_apb_* <------->+--------------------------------->| u_regs (kl_regs): warm-up,      |-------->+--> mismatch
                    |                                  | registered compare result,      |-------->+--> mismatch_fields
                    |                                  | status, count, first record,    |-------->+--> lockstep_error
                    |                                  | self-test, cycle counter, APB   |         |
                    |                                  +---------------------------------+         |
                    +----------------------------------------------------------------------------+

One clock, ``clk`` (50 MHz). One synchronous, active-high reset ``rst``,
already synchronous to ``clk``. The block has no asynchronous input and no
synchronizer.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - legal range
     - meaning
   * - ``DELAY``
     - 2
     - 0 .. 3
     - cycles by which the shadow runs behind the primary
   * - ``IN_W``
     - 35
     - 35 .. 64
     - width of the core input bundle (layout below)
   * - ``ADDR_W``
     - 30
     - 12 .. 30
     - word-address width of the cores' memory port
   * - ``AUX_W``
     - 8
     - 1 .. 32
     - further core outputs compared every cycle
   * - ``COUNT_W``
     - 16
     - 2 .. 32
     - width of the saturating mismatch count

Derived widths: ``CMP_W = 37 + ADDR_W + AUX_W`` (bits of one compared output
vector, 75 by default). The cycle counter and the cycle stamp are 32 bits, not a
parameter.

A parameter outside its range stops elaboration in ``kite_lockstep``: the check
instantiates a module that does not exist, named after the broken rule
(``kite_lockstep_DELAY_out_of_range``, ``kite_lockstep_IN_W_out_of_range``,
``kite_lockstep_ADDR_W_out_of_range``, ``kite_lockstep_AUX_W_out_of_range``,
``kite_lockstep_COUNT_W_out_of_range``), so every tool stops with that name in
its message. Verilog-2005 has no elaboration-time error task; this is the usual
substitute.

Core input bundle
-----------------

``pri_in`` is what the primary core receives this cycle; ``shd_in`` is what the
shadow core receives. Bits (``KL_IN_*`` in the shared header):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - read data (``mem_data_r`` of a Plasma core)
   * - 32
     - pause (``mem_pause``)
   * - 33
     - interrupt
   * - 34
     - core reset, active high (the shadow's reset comes from this bit)
   * - ``IN_W-1`` .. 35
     - further core inputs (for example more interrupt lines), if ``IN_W`` > 35

The block reads only the layout's reset bit, for the reset value of the input
delay line; every bit is delayed alike.

Compared output vector
----------------------

The five output fields of each core are packed into one vector of ``CMP_W``
bits. The packing is used by the output delay line, the compare and the
self-test bit index:

.. list-table::
   :header-rows: 1

   * - bits
     - default (``ADDR_W`` 30, ``AUX_W`` 8)
     - field
     - field number
   * - 0
     - 0
     - request
     - 0 (``REQ``)
   * - ``ADDR_W`` .. 1
     - 30 .. 1
     - word address, bit *k* at vector bit *k* + 1
     - 1 (``ADDR``)
   * - ``ADDR_W+4`` .. ``ADDR_W+1``
     - 34 .. 31
     - byte write enables
     - 2 (``WE``)
   * - ``ADDR_W+36`` .. ``ADDR_W+5``
     - 66 .. 35
     - write data
     - 3 (``WDATA``)
   * - ``CMP_W-1`` .. ``ADDR_W+37``
     - 74 .. 67
     - auxiliary outputs
     - 4 (``AUX``)

A *fields* value is a 5-bit mask with bit *n* set for field number *n*. Fields
0 to 3 form the memory-request group (group bit 0, ``MEM``), field 4 the
auxiliary group (group bit 1, ``AUX``).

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
   * - ``pri_in``
     - in
     - ``IN_W``
     - the primary core's input bundle of this cycle
   * - ``shd_in``
     - out
     - ``IN_W``
     - the shadow core's input bundle: ``pri_in`` delayed by ``DELAY`` cycles
   * - ``pri_req``
     - in
     - 1
     - primary: memory request
   * - ``pri_addr``
     - in
     - ``ADDR_W``
     - primary: word address
   * - ``pri_we``
     - in
     - 4
     - primary: byte write enables, ``0000`` is a read
   * - ``pri_wdata``
     - in
     - 32
     - primary: write data
   * - ``pri_aux``
     - in
     - ``AUX_W``
     - primary: auxiliary outputs
   * - ``shd_req``, ``shd_addr``, ``shd_we``, ``shd_wdata``, ``shd_aux``
     - in
     - as ``pri_*``
     - the shadow's outputs, same meaning
   * - ``mismatch``
     - out
     - 1
     - registered: the compared cycle before this one differed
   * - ``mismatch_fields``
     - out
     - 5
     - registered: the fields that differed in that cycle; zero when
       ``mismatch`` is low
   * - ``lockstep_error``
     - out
     - 1
     - registered, sticky interrupt level (``STATUS.ERROR``)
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
     - APB byte address; bits 11:2 select the register, bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready``
     - out
     - 1
     - always high (zero wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response for an unmapped offset

Integration rule: a reset of the block resets both cores. The system drives the
primary's core-reset bit (``pri_in[34]``) high in every cycle in which ``rst``
is high (it may stay high longer). The block then holds the shadow in reset
while its delay line fills.

Delay lines
===========

``kl_delay_line`` is ``DEPTH`` register stages of ``WIDTH`` bits with no
enable: at every edge with ``rst`` low each stage takes the one before it
(the first takes ``din``), also while the cores are in reset; at every edge with
``rst`` high every stage takes ``RESET_VALUE``. ``dout`` is the last stage. With
``DEPTH`` 0 it is a wire: ``dout = din``, no flop.

* Input line ``u_in_delay`` (``WIDTH = IN_W``, ``DEPTH = DELAY``,
  ``RESET_VALUE`` = only the core-reset bit set): ``shd_in`` in cycle *t* is
  ``pri_in`` of cycle *t* - ``DELAY``, or the reset value where that cycle was
  before the last edge with ``rst`` high.
* Output line ``u_out_delay`` (``WIDTH = CMP_W``, ``DEPTH = DELAY``,
  ``RESET_VALUE`` = 0): ``pri_cmp`` in cycle *t* is the primary's packed
  output vector of cycle *t* - ``DELAY``.

With ``DELAY`` 0 both lines are wires: ``shd_in = pri_in`` and the primary's
outputs reach the compare in the same cycle.

In compare cycle *t*, the shadow's output of cycle *t* is compared with the
primary's output of cycle *t* - ``DELAY``: the shadow received in cycle *t*
what the primary received in cycle *t* - ``DELAY``, so in lockstep the two are
equal.

Compare start
-------------

Let cycle 0 be the first cycle with ``rst`` low after a reset. By the
integration rule the primary was reset at the edge ending cycle -1, so its
outputs are post-reset values from cycle 0 on. The shadow's reset input is high
in cycle -1 (``DELAY`` 0) or in cycles 0 .. ``DELAY``-1 (the input line's reset
value), so the shadow's outputs are post-reset values, in step with the
primary's, from cycle ``DELAY`` on; from that cycle on the output line also
holds the primary's post-reset outputs of cycle 0 and later. *Both pipelines
hold post-reset values* from cycle ``DELAY``.

The block is *armed* in cycles *t* >= ``DELAY``: a warm-up counter, reset to 0,
counts cycles with ``rst`` low up to ``DELAY`` and stops there; ``armed`` is
``count == DELAY``. Only armed cycles are compared. The first ``mismatch`` can be
high in cycle ``DELAY`` + 1; no alarm, status bit, count or record can change
before. A reset in operation restarts the warm-up.

Compare groups
==============

All compare logic works on the packed vectors ``pri_cmp`` (the delayed
primary) and ``shd_cmp`` (the shadow, this cycle). Qualification always uses the
un-inverted values of both sides. Let ``both_req = pri.req & shd.req`` and
``both_write = both_req & (pri.we != 0) & (shd.we != 0)``.

.. list-table::
   :header-rows: 1

   * - field
     - compared when
     - differs when
   * - request
     - every cycle
     - ``pri.req != shd.req``
   * - address
     - ``both_req``
     - ``pri.addr != shd.addr``
   * - enables
     - ``both_req``
     - ``pri.we != shd.we``
   * - write data
     - ``both_write``
     - ``pri.wdata != shd.wdata`` (all 32 bits)
   * - auxiliary
     - every cycle
     - ``pri.aux != shd.aux``

Both requests must be high to qualify the address and the enables: a request
seen on one side only is already a difference of the request field, and the
other side's address carries no meaning then, so the fields mask stays exact.
Write data is compared only when both sides request a write; a read's write
data carries no meaning on a Plasma core. An idle core's outputs, and the write
data of a read, may differ at random without any alarm.

*Real fields* ``D``: the fields that differ and are compared in this cycle.
*Test fields* ``I``: the same, with the pending self-test bit (if any) of
``pri_cmp`` inverted, qualification unchanged. ``I`` equals ``D`` in every
cycle without a self-test inversion.

Each group has its own enable, ``CTRL.MEM_EN`` (fields 0 .. 3) and
``CTRL.AUX_EN`` (field 4), both set at reset. The enabled masks are
``De = D & en`` and ``Ie = I & en``, ``en = {AUX_EN, MEM_EN, MEM_EN, MEM_EN,
MEM_EN}``, as the control register stands in that cycle (a write takes effect
from the next cycle). Nothing seen while a group is disabled is kept: a
difference that lasts past the re-enabling write is a difference of the cycles
compared after it, and it alarms from the cycle after the write's access cycle
on.

Detection
=========

The compare is registered. For every cycle *t*, with ``armed`` in *t*:

* ``mismatch_fields`` in *t* + 1 is ``De | Ie`` of cycle *t* (zero if *t* was
  not armed or ``rst`` was high in *t*); ``mismatch`` in *t* + 1 is
  ``mismatch_fields != 0``.
* ``mismatch`` therefore rises exactly one cycle after the shadow's divergent
  cycle (within two cycles: target), and stays high for one cycle per differing
  compared cycle: a divergence lasting *n* compared cycles gives *n* cycles of
  ``mismatch``. In primary cycles: a divergence of the primary's cycle *p* seen
  against the shadow's cycle *p* + ``DELAY`` raises ``mismatch`` in cycle
  *p* + ``DELAY`` + 1.
* A *real event* in cycle *t*: armed and ``De != 0``.
* An *injected event* in cycle *t*: the self-test is applied in *t* (below) and
  ``Ie`` has the chosen bit's field set.

Cycle by cycle, ``DELAY`` 2, the shadow's address differs in its cycle 5::

   cycle            3      4      5      6      7
   pri_addr       < A5 >< A6 >< A7 >< A8 >< A9 >
   pri_cmp addr   < A3 >< A4 >< A5 >< A6 >< A7 >
   shd_addr       < A3 >< A4 >< X5 >< A6 >< A7 >
   mismatch       __________________/^^^^^\_____
   mismatch_fields                  < 02 >
   lockstep_error __________________/^^^^^^^^^^^

``lockstep_error`` is ``STATUS.ERROR``: a registered, sticky level. It sets at
the edge ending a cycle with a real event, or with an injected event while
``CTRL.INJ_ERR`` is set, so it rises in the same cycle as ``mismatch``. Only a
write of one to ``STATUS.ERROR`` or ``rst`` clears it; an event in the cycle of
the clearing write sets it again.

First-mismatch record and count
===============================

At the edge ending cycle *t*, writes of cycle *t* act first, then the events of
cycle *t*:

* *first real mismatch*: if ``STATUS.MISMATCH`` is clear (after this cycle's
  write), a real event records ``De``, the groups of ``De`` (bit 0 if any of
  fields 0 .. 3, bit 1 if field 4), both request bits, the primary's (delayed,
  un-inverted) and the shadow's address of cycle *t* and the cycle stamp, and
  sets ``STATUS.MISMATCH``. The stamp is the value of the cycle counter in cycle
  *t*, the shadow's divergent cycle.
* a further real event while ``STATUS.MISMATCH`` is set leaves the record as it
  is; clearing ``STATUS.MISMATCH`` re-arms the record.
* *count*: every real event adds one to ``COUNT``, saturating at
  2\ :sup:`COUNT_W` - 1. A write to ``COUNT`` clears it; an event in the same
  cycle then counts from zero (the count is 1 after that edge).
* ``STATUS.ERROR`` as above.

An injected event changes neither the count nor the record: they describe real
losses of lockstep only, so a field self-test never hides the first real one.

The cycle counter is 32 bits, reset to zero at every edge with ``rst`` high (so
it reads 0 in cycle 0), incremented at every other edge, wrapping.

Self-test
=========

A write to ``INJECT`` with ``ARM`` set and an index below ``CMP_W`` makes a
self-test *pending* with that bit index of the compared vector (the numbering
of "Compared output vector"); a write with ``ARM`` clear cancels a pending one;
a write with ``ARM`` set and an index of ``CMP_W`` or more is ignored (nothing
changes). The write takes effect at the edge ending its access cycle.

A pending self-test is *applied* in the first cycle that is armed and in which
the chosen bit's field is compared (request and auxiliary: every armed cycle;
address and enables: ``both_req``; write data: ``both_write``). In that one
cycle the chosen bit of the primary's delayed vector ``pri_cmp`` is inverted at
the compare input only; neither core and nothing outside the block sees it.
Pending clears at the edge ending that cycle (a new ``INJECT`` write in the same
cycle wins: it sets or cancels pending for later cycles). The ``INJECT``
register keeps ``Ie`` of the applied cycle (``INJ_FIELDS``).

The compare in the applied cycle gives ``mismatch`` and ``mismatch_fields``
(``De | Ie``) one cycle later like any other, so the chosen bit's field appears
in ``mismatch_fields`` when its group is enabled. If it does (an injected
event), ``STATUS.INJECTED`` sets, and ``STATUS.ERROR`` only if ``CTRL.INJ_ERR``
is set. If its group is disabled the self-test is still applied and consumed,
``STATUS.INJECTED`` stays clear: software reads that as a failed alarm path. A
self-test waits for its field to be compared, so a write-data self-test waits
for the next write of both cores; software reads ``INJECT.PENDING`` to see that
it is done.

A real event in the applied cycle is a real event as in any cycle (from ``D``,
without the inversion).

Registers
=========

32-bit registers at word offsets; ``s_apb_paddr[11:2]`` selects, bits 1:0 are
ignored. Zero wait states: ``s_apb_pready`` is always high. An access phase is a
cycle with ``s_apb_psel & s_apb_penable``. A write takes effect at the edge
ending its access phase. ``s_apb_prdata`` is the addressed register in the access
phase of a read of a mapped offset and zero in every other cycle.
``s_apb_pslverr`` is high in the access phase of a read or write of an unmapped
offset and low in every other cycle; such an access has no effect and reads zero.
Reads have no side effects. Writes to read-only registers or read-only bits are
ignored. Bits not listed read zero.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x00
     - ``ID``
     - RO
     - ``0x4B4C0001``
     - [31:16] block code ``0x4B4C`` ("KL"), [15:8] major version 0, [7:0]
       minor version 1
   * - 0x04
     - ``CONFIG``
     - RO
     - parameters
     - [1:0] ``DELAY``, [15:8] ``AUX_W``, [23:16] ``ADDR_W``, [31:24]
       ``COUNT_W``
   * - 0x08
     - ``CTRL``
     - RW
     - ``0x3``
     - [0] ``MEM_EN``, [1] ``AUX_EN``, [2] ``INJ_ERR`` (an injected event sets
       ``STATUS.ERROR``)
   * - 0x0C
     - ``STATUS``
     - RW1C
     - 0
     - [0] ``MISMATCH`` (a real mismatch is recorded), [1] ``INJECTED`` (an
       injected mismatch was flagged), [2] ``ERROR`` (the ``lockstep_error``
       level); write 1 to clear
   * - 0x10
     - ``COUNT``
     - RW
     - 0
     - [``COUNT_W``-1:0] real mismatch cycles, saturating; any write clears
   * - 0x14
     - ``FIRST_INFO``
     - RO
     - 0
     - first real mismatch: [4:0] fields ``De``, [9:8] groups, [16] primary
       request, [17] shadow request; zero while ``STATUS.MISMATCH`` is clear
   * - 0x18
     - ``FIRST_STAMP``
     - RO
     - 0
     - first real mismatch: cycle counter of the compared cycle; zero while
       ``STATUS.MISMATCH`` is clear
   * - 0x1C
     - ``FIRST_PRI_ADDR``
     - RO
     - 0
     - first real mismatch: [``ADDR_W``-1:0] the primary's address; zero while
       ``STATUS.MISMATCH`` is clear
   * - 0x20
     - ``FIRST_SHD_ADDR``
     - RO
     - 0
     - first real mismatch: [``ADDR_W``-1:0] the shadow's address; zero while
       ``STATUS.MISMATCH`` is clear
   * - 0x24
     - ``INJECT``
     - RW
     - 0
     - write: [6:0] bit index, [8] ``ARM`` (1 arm, 0 cancel); read: [6:0] bit
       index of the last accepted self-test, [8] ``PENDING``, [20:16]
       ``INJ_FIELDS`` (``Ie`` of the last applied self-test)
   * - 0x28
     - ``CYCLE``
     - RO
     - 0
     - free-running cycle counter

Every other offset up to 0xFFC is unmapped. A write of ``INJECT`` with ``ARM``
clear only cancels: the index field keeps the last accepted index. A write with
``ARM`` set and an index out of range changes nothing.

Unit interfaces
===============

Every unit takes the parameters it needs, with the top level's names and
defaults. ``CMP_W = 37 + ADDR_W + AUX_W``. Every module includes the shared
header ``kl_defs.vh`` inside its body, after the port list.

``kl_delay_line`` (``WIDTH`` = 8, ``DEPTH`` = 0, ``RESET_VALUE`` [WIDTH] = 0):
``clk``, ``rst``, ``din`` [WIDTH], ``dout`` [WIDTH]. ``DEPTH`` 0: wire, ``clk``
and ``rst`` unused.

``kl_compare`` (``ADDR_W``, ``AUX_W``), combinational: inputs ``pri_cmp``
[CMP_W], ``shd_cmp`` [CMP_W], ``inj_mask`` [CMP_W] (one bit set, or zero);
outputs ``real_fields`` [5] (``D``), ``test_fields`` [5] (``I``, with
``pri_cmp ^ inj_mask``), ``inj_qualified`` (the field of the set ``inj_mask``
bit is compared in this cycle; low when ``inj_mask`` is zero). No enable or
armed gating inside.

``kl_regs`` (``DELAY``, ``ADDR_W``, ``AUX_W``, ``COUNT_W``): inputs ``clk``,
``rst``, the APB inputs, ``real_fields`` [5], ``test_fields`` [5],
``inj_qualified``, ``cmp_pri_req``, ``cmp_shd_req``, ``cmp_pri_addr`` [ADDR_W],
``cmp_shd_addr`` [ADDR_W] (from ``pri_cmp`` and ``shd_cmp``); outputs the APB
outputs, ``inj_mask`` [CMP_W] (one-hot of the index while pending, from
registered state only), ``armed``, ``mismatch``, ``mismatch_fields`` [5],
``lockstep_error``. It holds the warm-up counter, the registered compare
result, ``CTRL``, ``STATUS``, ``COUNT``, the record, the self-test state and the
cycle counter.

``kite_lockstep``: the parameter checks, the packing of both output vectors
and the three instances.

Instance names (the bound checkers refer to them): ``u_in_delay``,
``u_out_delay``, ``u_compare``, ``u_regs``. Top-level nets: ``pri_pack``
(the primary's vector before the delay), ``pri_cmp``, ``shd_cmp``,
``inj_mask``, ``armed``.

Bound checkers
==============

In ``rtl/kite_lockstep/sva/``, bound into the units and the top, on under
``--assert`` in every simulation:

* no alarm without cause: ``mismatch`` high in *t* + 1 only if cycle *t* was
  armed, ``rst`` low, and an enabled field differed in a qualified way in *t*
  (with the self-test inversion if applied); ``mismatch_fields`` is zero when
  ``mismatch`` is low;
* no miss: every enabled, qualified difference of armed cycle *t* with ``rst``
  low is in ``mismatch_fields`` of *t* + 1;
* no alarm before ``DELAY`` cycles after reset;
* ``lockstep_error`` holds until a clearing write of ``STATUS.ERROR`` or
  ``rst``, and rises only with a real event or an injected event with
  ``INJ_ERR``;
* ``COUNT`` never decreases except by a write or ``rst`` and never wraps;
* ``inj_mask`` has at most one bit set;
* APB: ``s_apb_pready`` high; ``s_apb_pslverr`` only in an access phase;
  ``s_apb_prdata`` zero outside the access phase of a read;
* with ``DELAY`` 0, ``shd_in == pri_in``; otherwise ``shd_in`` equals
  ``pri_in`` of ``DELAY`` cycles earlier once ``DELAY`` cycles have passed
  without reset.

Reset and idle
==============

Every flop resets synchronously: both delay lines (to their reset values), the
warm-up counter, the registered compare result, ``CTRL`` (to ``0x3``),
``STATUS``, ``COUNT``, the self-test pending flag, index and fields, and the
cycle counter. The record fields are not reset: nothing reads them before they
are written, and the registers read them as zero while ``STATUS.MISMATCH`` is
clear.

In the first cycle with ``rst`` high the outputs still follow the state from
before; from the first reset edge on the state is the reset state. Nothing is
compared or recorded in a cycle with ``rst`` high.

*Idle*: ``mismatch``, ``mismatch_fields`` and ``lockstep_error`` low, ``STATUS``
and ``COUNT`` zero, no self-test pending, ``CTRL`` at ``0x3``. From any initial
state the block is idle from the cycle after the first edge at which ``rst`` is
sampled high.

Timing and implementation
=========================

sky130hd, 50 MHz (20 ns), slow and fast corners, the guard's port budget:
inputs arrive 6 ns after the edge, outputs are required 6 ns before it, so a
combinational feed-through has 8 ns.

* Feed-through paths: ``pri_in`` to ``shd_in`` with ``DELAY`` 0 (a wire), and
  the APB read mux (``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``,
  ``s_apb_paddr`` to ``s_apb_prdata`` and ``s_apb_pslverr``). Both must fit
  8 ns.
* Input to register: the compare of ``shd_*`` (and ``pri_*`` with ``DELAY`` 0)
  against ``pri_cmp``, about 75 XOR gates and an OR tree per field, into the
  registered result; 14 ns available.
* Every output but ``shd_in`` (``DELAY`` 0) and the APB read path comes from a
  flop.

About 3 x (``IN_W`` + ``CMP_W``) flops for the delay lines at ``DELAY`` 3 plus
about 200 for the registers and record: under 600 flops.

Targets and the make targets that measure them
==============================================

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - false alarms in identical runs, idle cycles with random unqualified
       outputs, GCD routine and random programs, every ``DELAY`` 0 .. 3
     - zero in at least 2,000,000 cycles
     - ``make test-kite_lockstep``
   * - single flipped shadow bits in any compared field, random cycles
     - at least 10,000 flipped, every one flagged within two cycles with the
       right group and fields
     - ``make test-kite_lockstep``
   * - register self-test of every compared bit
     - every one flagged
     - ``make test-kite_lockstep``
   * - idle after reset from random initial state
     - the cycle after the first reset edge
     - ``make test-kite_lockstep``
   * - lint, elaboration clean
     - no warning unwaived
     - ``make lint-kite_lockstep``, ``make elab-kite_lockstep``
   * - floorplan timing, slow and fast corners
     - no negative slack, feed-throughs within 8 ns
     - ``make synth-kite_lockstep``

Verification
============

A C++ reference model written from this specification is compared with every
output of the design in every cycle after the first reset edge. The
block-level Verilator harness runs two instances of the MIPS-I instruction-set
model of the guard's harness, the shadow fed only through ``shd_in``, on the
GCD routine and on random instruction streams on fixed seeds (half of them with
interrupts enabled and a handler at the vector, so the interrupt bit steers both
copies), with random memory pauses, idle cycles whose unqualified outputs differ
at random, flipped shadow output bits, a perturbed shadow input, register
self-tests, register writes in the cycle of an event, group enables changed in
operation, resets in operation and a saturated count, at every ``DELAY`` from 0
to 3 (one build each; the ``DELAY`` 1 build has every other parameter away from
its default, a 3-bit ``COUNT_W`` among them), with the bound checkers compiled
in and a random initial state. ``kl_compare`` has a unit test of its own against
the model's compare rules, and every parameter value just outside its range is
checked to stop elaboration with its rule's name.

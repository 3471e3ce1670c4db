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

The comparator must not itself be a single point of failure: a stuck flop or
gate in one compare, or a stuck error wire, would silently turn the checker
off. The compare is therefore done twice, by two units built differently (one
on the vectors as they are, one on their complements), each with its own
qualification and registered result; the two results are cross-checked every
cycle, and a disagreement is a *comparator fault*, with its own status bit,
distinct from a core mismatch. The error leaves the block a second time as a
two-rail pair (``lockstep_error_p``, ``lockstep_error_n``) that alternates while
all is well, so a stuck-at on either wire is itself seen as an error.

The memory port of the cores is the one of *kite-guard memory-port guard:
specification*, section "Port protocols" (request, word address, byte write
enables, write data; a Plasma core's outputs carry no meaning while it does not
request). The register port is an AMBA 3 APB completer.

Block diagram
=============

::

                  +--------------------------------- kite_lockstep ----------------------------------+
   pri_in ------->+--> u_in_delay (kl_delay_line, DELAY stages, reset: core reset set) --------------->+--> shd_in
                  |                                                                                  |
   pri_req,  ---->+--> pack --> pri_pack --> u_out_delay (kl_delay_line) --> pri_cmp --+---------+   |
   pri_addr,      |                                                                    |   NOT   |   |
   pri_we,        |                                                                    |    |    |   |
   pri_wdata,     |                                                          +---------v-+  +-v---------+
   pri_aux        |                                                          | u_unit_a  |  | u_unit_b  |
                  |                                                          | kl_unit_a |  | kl_unit_b |
   shd_req,  ---->+--> pack --> shd_cmp ---------------------------------+-->| true      |  | comple-   |
   shd_addr,      |                                                      |   | vectors,  |  | ments,    |
   shd_we,        |                                                      +NOT| qualify,  |  | qualify,  |
   shd_wdata,     |                                                       |  | diff,     |  | diff,     |
   shd_aux        |                                                       +->| registered|  | registered|
                  |                                                          | result    |  | result    |
                  |          compare_on, field_en, inj_mask_a, inj_mask_b    | (fields)  |  | (fields_n)|
                  |         +----------------------------------------------->+-----------+  +-----------+
                  |         |              De, Ie, result_a (A)  |                 |  Ie, result_b_n (B)
                  |  +------+-------------------------------------v-----------------v--+               |
   s_apb_* <----->+->| u_regs (kl_regs): warm-up, CTRL, cross-check of the two results, |-------------->+--> mismatch, mismatch_fields
                  |  | STATUS (mismatch, injected, error, comparator fault), count,     |-------------->+--> lockstep_error
                  |  | first record, self-test, cycle counter, two-rail pair, APB       |-------------->+--> lockstep_error_p, _n
                  |  +------------------------------------------------------------------+               |
                  +----------------------------------------------------------------------------------+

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
   * - ``lockstep_error_p``
     - out
     - 1
     - registered, two-rail error pair, true rail: alternates every cycle
       out of reset (section "Two-rail error pair")
   * - ``lockstep_error_n``
     - out
     - 1
     - registered, two-rail error pair, complement rail: the inverse of
       ``lockstep_error_p`` while no error is recorded, equal to it while
       ``STATUS.ERROR`` is set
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
primary) and ``shd_cmp`` (the shadow, this cycle). Both compare units of
section "Redundant compare" apply the rules of this section, each on its own. Qualification always uses the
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

Redundant compare
=================

Two compare units, each a module and an instance of its own, apply the rules of
section "Compare groups" to the same cycle:

.. list-table::
   :header-rows: 1

   * - unit
     - inputs
     - built as
     - registered result (reset value)
   * - ``u_unit_a`` (``kl_unit_a``, with ``u_compare``, ``kl_compare``)
     - ``pri_cmp``, ``shd_cmp`` as they are
     - differences by XOR and an OR tree per field; request qualification by AND
     - ``result_a_fields`` [5], ``result_a_any`` and ``result_a_real`` [5],
       active high (0)
   * - ``u_unit_b`` (``kl_unit_b``, with ``u_compare_inv``, ``kl_compare_inv``)
     - ``~pri_cmp``, ``~shd_cmp``, inverted in the top level, outside the unit
     - equalities by XNOR and an AND tree per field; request qualification by
       NOR of the active-low request bits, a write by NAND of the active-low
       enables
     - ``result_b_fields_n`` [5], ``result_b_any_n`` and ``result_b_real_n``
       [5], active low: each flop holds the inverse of its unit-A twin (all
       ones)

Each unit takes the same ``compare_on`` (armed and ``rst`` low) and group
enables ``field_en`` from ``u_regs`` and its own self-test mask (``inj_mask_a``,
``inj_mask_b``, section "Self-test"), gates its real fields ``D`` and test
fields ``I`` itself (``De``, ``Ie``, zero while ``compare_on`` is low) and
registers ``De | Ie``, its OR and ``De`` alone at every edge with ``rst`` low
(to its reset value at every edge with ``rst`` high). Unit A's registered
``De | Ie`` and OR drive ``mismatch_fields`` and ``mismatch``; unit A's ``De``
and ``Ie`` drive the status, count, record and ``STATUS.ERROR`` (section
"Detection"); unit B's ``De`` drives the real events of the two-rail pair
(section "Two-rail error pair"), and unit B's ``Ie`` joins unit A's for
``STATUS.INJECTED`` and ``INJECT.INJ_FIELDS``.

Cross-check
-----------

In every cycle ``u_regs`` compares the two registered results: the units
*disagree* when any bit of ``result_a_fields``, ``result_a_any`` or
``result_a_real`` equals its active-low twin in unit B. A disagreement in a
cycle with ``rst`` low is a *comparator fault* event: it sets ``STATUS.CMP_FAULT`` at the edge ending that
cycle, and ``STATUS.ERROR`` too unless it is an injected one (below) while
``CTRL.INJ_ERR`` is clear. A disagreement of the results of compared cycle *t*
is seen in cycle *t* + 1, so ``STATUS.CMP_FAULT`` and the error outputs show it
in cycle *t* + 2. In a healthy block the units never disagree except after a
self-test applied to one unit only.

A comparator fault is *injected* when the cycle before was the applied cycle of
a self-test of one unit only; every other comparator fault is *real*. A
comparator fault changes neither ``COUNT`` nor the first-mismatch record, and
nothing in the block says which unit is wrong: software reads the two results
in ``CHECK`` and runs the self-test of section "Boot self-test".

What the redundancy covers: a stuck-at or a wrong gate anywhere in one unit's
compare, qualification, enable gating or result flops (either the other unit
flags a real difference alone, or a result flop disagrees with its twin). The
real fields are registered apart from ``De | Ie`` because a fault in a unit's
real path alone would otherwise be hidden by its test path, which gives the
same fields while no self-test is pending. ``STATUS.ERROR`` takes its real
events from unit A and the pair from unit B, so a fault in either unit's event
path leaves the other error output working in the cycle of the event, and the
comparator fault that follows a cycle later sets both. What it does not cover:
the delay lines, the warm-up counter and ``CTRL`` feed both units and are
single; a stuck enable or ``compare_on`` shows as a failed self-test, not as a
comparator fault.

Synthesis keeps both units: ``kl_unit_a`` and ``kl_unit_b`` carry the
``keep_hierarchy`` attribute, and the flow settings synthesize hierarchically
with the two module names kept (``SYNTH_HIERARCHICAL``, ``SYNTH_KEEP_MODULES``),
every other module flattened. Each unit is optimized alone, so nothing of one
is shared with or removed for the other; the complements are made outside unit
B, and its flops hold the inverse values, so even an optimizer that crossed the
boundary would find no two flops of the same value to merge. ``make
synth-kite_lockstep`` prints the cells of each kept unit and fails if either has
none or holds no flop.

Detection
=========

The compare is registered, in each unit (section "Redundant compare"); the
outputs ``mismatch`` and ``mismatch_fields`` are unit A's result flops. For every cycle *t*, with ``armed`` in *t*:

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
``CTRL.INJ_ERR`` is set, so it rises in the same cycle as ``mismatch``; and at
the edge ending a cycle with a real comparator fault, or an injected one while
``CTRL.INJ_ERR`` is set (section "Cross-check"). Only a write of one to
``STATUS.ERROR`` or ``rst`` clears it; an event in the cycle of the clearing
write sets it again.

Two-rail error pair
-------------------

``lockstep_error_p`` and ``lockstep_error_n`` are two flops of ``u_regs``:

.. list-table::
   :header-rows: 1

   * - state
     - ``lockstep_error_p``
     - ``lockstep_error_n``
   * - every edge with ``rst`` high (reset value)
     - 0
     - 1
   * - no error recorded (``STATUS.ERROR`` clear), ``rst`` low
     - inverts at every edge
     - ``~lockstep_error_p``
   * - error recorded (``STATUS.ERROR`` set)
     - inverts at every edge
     - ``lockstep_error_p``

So the pair is complementary in exactly the cycles in which ``STATUS.ERROR`` is
clear, and equal in exactly those in which it is set, from the cycle after the
first reset edge on. During the warm-up nothing can be recorded, so the pair is
complementary and alternates from cycle 0 on. Because ``lockstep_error_p``
alternates, a wire stuck at 0 or at 1, on either rail, makes the pair equal
within one cycle: the system's two-rail checker, sampling the pair at every
``clk`` edge, sees a stuck wire as an error whatever the error state. While
``rst`` is held the pair stands still at its complementary reset value.

The pair keeps its own copy of the error state: the error it shows in the next
cycle is set and cleared by the same terms as ``STATUS.ERROR``, except that its
real events are unit B's (``De`` of unit B non-zero) where ``STATUS.ERROR``'s
are unit A's, and it is held by the pair's own flops (*error now* is
``lockstep_error_p == lockstep_error_n``), not by the ``STATUS.ERROR`` flop. In a
healthy block the two units' ``De`` are equal, so the pair and ``STATUS.ERROR``
agree in every cycle; a stuck ``STATUS.ERROR`` flop or a fault in unit A's
event path does not silence the pair, and a stuck pair flop breaks the
complement rule.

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
* ``STATUS.ERROR`` as above; ``STATUS.CMP_FAULT`` as in section
  "Cross-check".

An injected event changes neither the count nor the record: they describe real
losses of lockstep only, so a field self-test never hides the first real one.
``De``, the requests and the addresses are unit A's.

The cycle counter is 32 bits, reset to zero at every edge with ``rst`` high (so
it reads 0 in cycle 0), incremented at every other edge, wrapping.

Self-test
=========

A write to ``INJECT`` with ``ARM`` set and an index below ``CMP_W`` makes a
self-test *pending* with that bit index of the compared vector (the numbering
of "Compared output vector") and the units chosen by ``ONLY_A`` and ``ONLY_B``;
a write with ``ARM`` clear cancels a pending one; a write with ``ARM`` set and
an index of ``CMP_W`` or more, or with both ``ONLY_A`` and ``ONLY_B`` set, is
ignored (nothing changes). The write takes effect at the edge ending its access
cycle.

.. list-table::
   :header-rows: 1

   * - ``ONLY_A``, ``ONLY_B``
     - inverted in
     - expected result (group enabled)
   * - 0, 0
     - both units (``inj_mask_a`` and ``inj_mask_b``)
     - injected event: ``mismatch`` with the field, ``STATUS.INJECTED``; no
       comparator fault
   * - 1, 0
     - unit A only (``inj_mask_a``; ``inj_mask_b`` zero)
     - injected event: ``mismatch`` with the field, ``STATUS.INJECTED``; the
       results disagree in the next cycle: ``STATUS.CMP_FAULT``
   * - 0, 1
     - unit B only (``inj_mask_b``; ``inj_mask_a`` zero)
     - injected event without ``mismatch`` (unit A saw nothing):
       ``STATUS.INJECTED``; the results disagree: ``STATUS.CMP_FAULT``

While a self-test is pending, a unit's mask is the one-hot of the index unless
the other unit alone is chosen, and zero otherwise; with nothing pending both
masks are zero. Both come from registered state only.

A pending self-test is *applied* in the first cycle that is armed and in which
the chosen bit's field is compared (request and auxiliary: every armed cycle;
address and enables: ``both_req``; write data: ``both_write``). In that one
cycle the chosen bit of the primary's delayed vector ``pri_cmp`` is inverted at
the compare input only; neither core and nothing outside the block sees it.
Pending clears at the edge ending that cycle (a new ``INJECT`` write in the same
cycle wins: it sets or cancels pending for later cycles). The ``INJECT``
register keeps ``Ie`` of the applied cycle (``INJ_FIELDS``).

The compare in the applied cycle gives ``mismatch`` and ``mismatch_fields``
(unit A's ``De | Ie``) one cycle later like any other, so the chosen bit's field
appears in ``mismatch_fields`` when unit A is inverted and the group is enabled.
If the field is in ``Ie`` of unit A or of unit B (an injected event),
``STATUS.INJECTED`` sets, and ``STATUS.ERROR`` only if ``CTRL.INJ_ERR`` is set.
``INJ_FIELDS`` keeps the OR of both units' ``Ie``. If its group is disabled the self-test is still applied and consumed,
``STATUS.INJECTED`` stays clear: software reads that as a failed alarm path. A
self-test waits for its field to be compared, so a write-data self-test waits
for the next write of both cores; software reads ``INJECT.PENDING`` to see that
it is done.

A real event in the applied cycle is a real event as in any cycle (from ``D``,
without the inversion).

Boot self-test
--------------

The sequence software runs at boot, with both cores running the same code in
lockstep, after the warm-up. It reaches both units, the cross-check, the status
and the error outputs; a step whose expected value is not read is a failed
self-test of the comparator, and the system treats the lockstep as lost.

.. list-table::
   :header-rows: 1

   * - step
     - write
     - then read (after ``INJECT.PENDING`` reads 0)
   * - 1
     - ``CTRL`` = 0x3, ``STATUS`` = 0xF
     - ``STATUS`` = 0, ``CHECK`` rails differ
   * - 2
     - per field, one bit of it: ``INJECT`` = ``ARM`` \| index (both units);
       a write-data bit waits for a store of both cores
     - ``STATUS`` = ``INJECTED``, ``INJ_FIELDS`` = that field; write
       ``STATUS`` = 0x2
   * - 3
     - ``INJECT`` = ``ARM`` \| ``ONLY_A`` \| an auxiliary bit index
     - ``STATUS`` = ``INJECTED`` \| ``CMP_FAULT``; write ``STATUS`` = 0xA
   * - 4
     - ``INJECT`` = ``ARM`` \| ``ONLY_B`` \| an auxiliary bit index
     - ``STATUS`` = ``INJECTED`` \| ``CMP_FAULT``; write ``STATUS`` = 0xA
   * - 5
     - ``CTRL`` = 0x7; ``INJECT`` = ``ARM`` \| ``ONLY_A`` \| an auxiliary bit
       index
     - ``STATUS`` has ``ERROR``, ``CHECK`` rails equal, the system's two-rail
       checker and interrupt saw the error; write ``STATUS`` = 0xF
   * - 6
     - ``CTRL`` = 0x3
     - ``STATUS`` = 0, ``COUNT`` = 0, ``CHECK`` rails differ

Step 2 tests the compare of each field in both units and the alarm path to
``STATUS``; steps 3 and 4 test each unit against the other and the
cross-check; step 5 tests the error set by a comparator fault, the two-rail
pair and the interrupt; step 6 shows the pair clears. An auxiliary bit is used
in steps 3 to 5 because the auxiliary field is compared in every armed cycle,
so the self-test is applied in the cycle after the write. An APB read takes two
cycles, so a read of ``STATUS`` issued after ``INJECT.PENDING`` reads 0 already
sees a comparator fault of the applied cycle.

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
     - ``0x4B4C0100``
     - [31:16] block code ``0x4B4C`` ("KL"), [15:8] major version 1, [7:0]
       minor version 0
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
       level), [3] ``CMP_FAULT`` (the two compare units' results disagreed);
       write 1 to clear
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
     - write: [6:0] bit index, [8] ``ARM`` (1 arm, 0 cancel), [12] ``ONLY_A``,
       [13] ``ONLY_B``; read: [6:0] bit index of the last accepted self-test,
       [8] ``PENDING``, [12] ``ONLY_A`` and [13] ``ONLY_B`` of the last accepted
       self-test, [20:16] ``INJ_FIELDS`` (``Ie`` of both units, ORed, of the
       last applied self-test)
   * - 0x28
     - ``CYCLE``
     - RO
     - 0
     - free-running cycle counter
   * - 0x2C
     - ``CHECK``
     - RO
     - see content
     - the two units' registered results and the pair as driven in the read's
       access cycle: [4:0] unit A's fields, [5] unit A's any, [12:8] unit B's
       fields, [13] unit B's any (both shown active high: 0 after reset), [16]
       ``lockstep_error_p``, [17] ``lockstep_error_n``

Every other offset up to 0xFFC is unmapped. A write of ``INJECT`` with ``ARM``
clear only cancels: the index and unit fields keep the last accepted ones. A write with
``ARM`` set and an index out of range, or with both unit bits set, changes
nothing.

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

``kl_compare_inv`` (``ADDR_W``, ``AUX_W``), combinational, the same rules on
complemented vectors: inputs ``pri_cmp_n`` [CMP_W] and ``shd_cmp_n`` [CMP_W]
(``~pri_cmp``, ``~shd_cmp``), ``inj_mask`` [CMP_W] (active high, inverts
``pri_cmp_n``); outputs ``real_fields``, ``test_fields``, ``inj_qualified``,
active high, equal to those of ``kl_compare`` on the un-inverted vectors.

``kl_unit_a`` (``ADDR_W``, ``AUX_W``): inputs ``clk``, ``rst``, ``compare_on``,
``field_en`` [5], ``pri_cmp``, ``shd_cmp``, ``inj_mask`` [CMP_W]; outputs
``real_enabled`` [5] (``De``), ``test_enabled`` [5] (``Ie``),
``inj_qualified``, ``result_fields`` [5], ``result_any``, ``result_real`` [5]
(registered). Holds ``u_compare``.

``kl_unit_b`` (``ADDR_W``, ``AUX_W``): inputs ``clk``, ``rst``, ``compare_on``,
``field_en`` [5], ``pri_cmp_n``, ``shd_cmp_n``, ``inj_mask`` [CMP_W]; outputs
``real_enabled`` [5] (``De``), ``test_enabled`` [5] (``Ie``),
``inj_qualified``, ``result_fields_n`` [5], ``result_any_n``,
``result_real_n`` [5] (registered, active low). Holds ``u_compare_inv``.

``kl_regs`` (``DELAY``, ``ADDR_W``, ``AUX_W``, ``COUNT_W``): inputs ``clk``,
``rst``, the APB inputs, from unit A ``real_fields_a`` [5] (``De``),
``test_fields_a`` [5] (``Ie``), ``inj_qualified_a``, ``result_a_fields`` [5],
``result_a_any``, ``result_a_real`` [5], from unit B ``real_fields_b`` [5],
``test_fields_b`` [5], ``inj_qualified_b``, ``result_b_fields_n`` [5],
``result_b_any_n``, ``result_b_real_n`` [5], and ``cmp_pri_req``,
``cmp_shd_req``, ``cmp_pri_addr`` [ADDR_W], ``cmp_shd_addr`` [ADDR_W] (from
``pri_cmp`` and ``shd_cmp``); outputs the APB outputs, ``compare_on``,
``field_en`` [5], ``inj_mask_a`` [CMP_W], ``inj_mask_b`` [CMP_W], ``armed``,
``mismatch``, ``mismatch_fields`` [5] (unit A's result, passed through),
``lockstep_error``, ``lockstep_error_p``, ``lockstep_error_n``. It holds the
warm-up counter, the cross-check, ``CTRL``, ``STATUS``, ``COUNT``, the record,
the self-test state, the cycle counter and the two-rail pair. It has no
hierarchical reference and no instance, so it builds alone as a Verilator top;
so does ``kl_delay_line`` at any ``WIDTH`` and ``DEPTH``, and each unit.

``kite_lockstep``: the parameter checks, the packing of both output vectors,
their complements for unit B and the five instances.

Instance names (the bound checkers refer to them): ``u_in_delay``,
``u_out_delay``, ``u_unit_a`` (holding ``u_compare``), ``u_unit_b`` (holding
``u_compare_inv``), ``u_regs``. Top-level nets: ``pri_pack`` (the primary's
vector before the delay), ``pri_cmp``, ``shd_cmp``, ``pri_cmp_n``,
``shd_cmp_n``, ``inj_mask_a``, ``inj_mask_b``, ``compare_on``, ``field_en``,
``result_a_fields``, ``result_a_any``, ``result_a_real``, ``real_fields_b``,
``result_b_fields_n``, ``result_b_any_n``, ``result_b_real_n``, ``armed``.

Bound checkers
==============

In ``rtl/kite_lockstep/sva/``, bound into the units and the top, on under
``--assert`` in every simulation:

* no alarm without cause: ``mismatch`` high in *t* + 1 only if cycle *t* was
  armed, ``rst`` low, and an enabled field differed in a qualified way in *t*
  (with unit A's self-test inversion if applied); ``mismatch_fields`` is zero
  when ``mismatch`` is low;
* no miss: every enabled, qualified difference of armed cycle *t* with ``rst``
  low is in ``mismatch_fields`` of *t* + 1;
* no alarm before ``DELAY`` cycles after reset;
* ``lockstep_error`` holds until a clearing write of ``STATUS.ERROR`` or
  ``rst``, and rises only with a real event, an injected event with
  ``INJ_ERR``, or a comparator fault (real, or injected with ``INJ_ERR``);
* the units agree: the two registered results disagree only in the cycle after
  a self-test applied to one unit only; each unit's result is its gated
  ``De | Ie`` and ``De`` of the cycle before (unit B's inverted);
* a disagreement with ``rst`` low sets ``STATUS.CMP_FAULT`` at the next edge;
  ``STATUS.CMP_FAULT`` holds until a clearing write or ``rst``;
* the two-rail pair: complementary exactly when ``STATUS.ERROR`` is clear (on
  the whole block in every cycle; in ``u_regs``' own checker after every cycle
  whose two units' real events agree, with the error states equal, a clearing
  write or ``rst``; a real event of unit B makes the pair equal, one of unit A
  sets ``STATUS.ERROR``), ``lockstep_error_p`` inverts at every edge with
  ``rst`` low, (0, 1) after an edge with ``rst`` high;
* ``COUNT`` never decreases except by a write or ``rst`` and never wraps;
* ``inj_mask_a`` and ``inj_mask_b`` have at most one bit set, and are the
  one-hot of the pending index for the chosen units and zero otherwise;
* APB: ``s_apb_pready`` high; ``s_apb_pslverr`` only in an access phase;
  ``s_apb_prdata`` zero outside the access phase of a read;
* with ``DELAY`` 0, ``shd_in == pri_in``; otherwise ``shd_in`` equals
  ``pri_in`` of ``DELAY`` cycles earlier once ``DELAY`` cycles have passed
  without reset.

Reset and idle
==============

Every flop resets synchronously: both delay lines (to their reset values), the
warm-up counter, both units' registered results (unit A's to zero, unit B's
to all ones), ``CTRL`` (to ``0x3``), ``STATUS``, ``COUNT``, the self-test
pending flag, index, unit bits and fields, the single-unit flag of the
cross-check, the cycle counter and the two-rail pair (to 0, 1). The record
fields are not reset: nothing reads them before they are written, and the
registers read them as zero while ``STATUS.MISMATCH`` is clear.

In the first cycle with ``rst`` high the outputs still follow the state from
before; from the first reset edge on the state is the reset state. Nothing is
compared or recorded in a cycle with ``rst`` high, and no comparator fault is
taken in such a cycle.

*Idle*: ``mismatch``, ``mismatch_fields`` and ``lockstep_error`` low, the pair
complementary, ``STATUS`` and ``COUNT`` zero, no self-test pending, ``CTRL`` at
``0x3``. From any initial state the block is idle from the cycle after the first
edge at which ``rst`` is sampled high.

Timing and implementation
=========================

sky130hd, 50 MHz (20 ns), slow and fast corners, the guard's port budget:
inputs arrive 6 ns after the edge, outputs are required 6 ns before it, so a
combinational feed-through has 8 ns; for hold, an input may change right at the
edge (minimum 0 ns) and an output must stay until 0.1 ns after it (the
receiving flop's hold).

* Feed-through paths: ``pri_in`` to ``shd_in`` with ``DELAY`` 0 (a wire), and
  the APB read mux (``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``,
  ``s_apb_paddr`` to ``s_apb_prdata`` and ``s_apb_pslverr``). Both must fit
  8 ns.
* Input to register: the compare of ``shd_*`` (and ``pri_*`` with ``DELAY`` 0)
  against ``pri_cmp``, about 75 XOR gates and an OR tree per field, into each
  unit's registered result and into the status, count and record; 14 ns
  available. Unit B adds an inverter level at its inputs.
* The cross-check is flop to flop (results to ``STATUS`` and the pair).
* Every output but ``shd_in`` (``DELAY`` 0) and the APB read path comes from a
  flop.

About 3 x (``IN_W`` + ``CMP_W``) flops for the delay lines at ``DELAY`` 3 plus
about 220 for the units, registers, record and pair: under 600 flops.

Synthesis (``flow/kite_lockstep``): hierarchical, with ``kl_unit_a`` and
``kl_unit_b`` kept and every other module flattened, so the netlist has the
two unit hierarchies ``u_unit_a`` and ``u_unit_b``. ``make synth-kite_lockstep``
prints each kept hierarchy's cells and flops, counted in the floorplan
database, and fails if either is missing, empty or without flops.

Targets and the make targets that measure them
==============================================

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - false alarms in identical runs, idle cycles with random unqualified
       outputs, GCD routine and random programs, every ``DELAY`` 0 .. 3
     - zero in at least 2,000,000 cycles, and no comparator fault
     - ``make test-kite_lockstep``
   * - single flipped shadow bits in any compared field, random cycles
     - at least 10,000 flipped, every one flagged within two cycles with the
       right group and fields
     - ``make test-kite_lockstep``
   * - register self-test of every compared bit, both units
     - every one flagged
     - ``make test-kite_lockstep``
   * - self-test of every compared bit in unit A only and in unit B only
     - every one raises ``STATUS.CMP_FAULT``, and the error outputs only with
       ``INJ_ERR``
     - ``make test-kite_lockstep``
   * - two-rail pair
     - complementary in every cycle without a recorded error, equal in every
       cycle with one, ``lockstep_error_p`` alternating out of reset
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
   * - both compare units in the synthesized netlist
     - each hierarchy listed with its cells and flops, none empty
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

Verification plan of release 1.0
--------------------------------

Tests (``make test-kite_lockstep``), written from this specification:

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - unit test of ``kl_delay_line``, Verilator top, ``DEPTH`` 0 to 3 and two
       widths, random ``din``, resets in operation, random initial state
     - ``dout`` is ``din`` of ``DEPTH`` cycles earlier, or the reset value
       where that cycle was before the last reset edge; a wire at ``DEPTH`` 0
   * - unit test of ``kl_regs``, Verilator top, its compare inputs driven from a
       model, including results of the two units that disagree (unreachable in
       the block), every ``CTRL``, ``STATUS`` and ``INJECT`` write, random
       initial state
     - status, count, record, self-test state, cross-check, ``STATUS.CMP_FAULT``,
       ``STATUS.ERROR`` and the pair as specified, every cycle, against the
       model
   * - unit test of ``kl_compare_inv`` and of each unit, Verilator tops
     - the same fields as ``kl_compare`` on the un-inverted vectors; each
       unit's registered result and gating
   * - boot self-test, at every ``DELAY``
     - the sequence of section "Boot self-test" reads every expected value
   * - single-unit self-tests of every compared bit, each unit, with and
       without ``INJ_ERR``
     - ``STATUS.CMP_FAULT`` at the specified cycle; ``STATUS.ERROR`` and the
       pair only with ``INJ_ERR``; ``mismatch`` only with unit A inverted;
       ``COUNT`` and the record unchanged
   * - ``INJECT`` with both unit bits, clears of ``STATUS.CMP_FAULT`` and
       ``STATUS.ERROR`` in the cycle of a comparator fault, ``CHECK`` reads
     - the write is ignored; the event wins over the clear; ``CHECK`` as
       specified
   * - two-rail pair in every test
     - the pair as specified in every cycle (model), reset value (0, 1),
       alternating in the warm-up
   * - planted faults, each in a copy of the RTL in the build folder: a result
       flop of one unit stuck at 0 and at 1, one unit's field difference stuck
       at 0, one rail stuck at each value
     - each is seen: a real comparator fault (``STATUS.CMP_FAULT``, error
       outputs) at the first real difference or the boot self-test, or an
       equal pair; the product has no switch for them

Formal properties (SymbiYosys, each with a concurrent twin bound in every
simulation), at ``DELAY`` 0 and 2, with a cover run for each:

.. list-table::
   :header-rows: 1

   * - property
     - exact meaning
   * - equal outputs, no alarm
     - in any cycle *t* after the first reset edge with no self-test pending,
       if every enabled field is equal where it is qualified (``De`` = 0 by the
       rules of section "Compare groups", computed in the proof from
       ``pri_cmp`` and ``shd_cmp``), then ``mismatch`` is low and
       ``mismatch_fields`` is zero in *t* + 1, and the two results agree in
       *t* + 1
   * - a difference is flagged with its fields
     - in any armed cycle *t* with ``rst`` low and no self-test pending, if a
       qualified field differs and its group is enabled, ``mismatch`` is high
       in *t* + 1 (within two cycles) and ``mismatch_fields`` in *t* + 1 equals
       the enabled, qualified differing fields of *t* exactly
   * - a disagreement of the units raises the comparator fault
     - if the two registered results disagree in a cycle *t* with ``rst`` low,
       ``STATUS.CMP_FAULT`` is set in *t* + 1, and ``STATUS.ERROR`` is set in
       *t* + 1 unless the cycle before *t* applied a single-unit self-test
       and ``CTRL.INJ_ERR`` was clear in *t*; proved on the design (the
       disagreement reached by a single-unit self-test) and with one unit's
       result flops left free (a faulty unit)
   * - the units agree
     - the two registered results disagree in cycle *t* only if cycle *t* - 1
       applied a self-test to one unit only
   * - two-rail pair
     - in every cycle after the first reset edge, ``lockstep_error_p !=
       lockstep_error_n`` exactly when ``STATUS.ERROR`` is clear;
       ``lockstep_error_p`` inverts at every edge with ``rst`` low

Cover points (``c_*``, in the bound checkers; each is also a cover run of the
proof harness):

.. list-table::
   :header-rows: 1

   * - cover point
     - event
   * - ``c_lockstep_real_event``, ``c_lockstep_inj_event``
     - a real event; an injected event
   * - ``c_lockstep_equal_write``
     - an armed cycle in which both cores write and every field is equal
   * - ``c_lockstep_diff_req``, ``c_lockstep_diff_addr``,
       ``c_lockstep_diff_we``, ``c_lockstep_diff_wdata``, ``c_lockstep_diff_aux``
     - an armed, enabled, qualified difference of that field
   * - ``c_regs_cmp_fault_only_a``, ``c_regs_cmp_fault_only_b``
     - a comparator fault after a self-test of unit A only, of unit B only
   * - ``c_regs_cmp_fault_error``
     - a comparator fault that sets ``STATUS.ERROR``
   * - ``c_regs_pair_equal``, ``c_regs_pair_cleared``
     - the pair equal; the pair complementary again after a clearing write
   * - ``c_regs_count_saturated``
     - ``COUNT`` at its maximum

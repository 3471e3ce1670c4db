=================================================
kite-subsys reference integration: specification
=================================================

.. contents::
   :local:
   :depth: 2

Purpose
=======

kite-subsys is the reference integration of the guard and its four companion
blocks: one top, ``kite_subsys``, that sits between a Plasma-class core (with
its lockstep shadow) and the four 13-bit RAM banks. It instantiates
``kite_guard``, ``kite_scrub``, ``kite_jtag``, ``kite_lockstep`` and
``kite_irqmon`` unchanged and adds what they need to work as one system: the
address decode of the guard's memory port, an AMBA 3 APB bridge to the blocks'
registers, a Plasma-compatible interrupt controller, an ID register and the
core's reset.

Each block keeps its own specification; this document gives only how they are
joined. The blocks are cited by title: *kite-guard memory-port guard:
specification*, *kite-scrub memory scrubber: specification*, *kite-jtag JTAG
loader: specification*, *kite-lockstep lockstep comparator: specification* and
*kite-irqmon interrupt-latency monitor: specification*.

Block diagram
=============

::

  primary core                 +---------------------------- kite_subsys ----------------------------+
  s_core_req/addr/we/wdata ----+-+-> kite_guard --m_mem_*--> kss_decode -+-> kite_scrub --m_ram_*-----+--> 4 RAM banks
  s_core_grant/pause/rdata <---+-|-- (core port)  ^ s_dbg_*              +-> kss_apb_bridge           |
                               | |                |                      |     |-- slot 0 kite_scrub  |
  tck tms tdi trst_n --------->+-|-> kite_jtag ---+                      |     |-- slot 1 kite_lockstep
  tdo tdo_oe <-----------------+-|--   | core_rst_req                    |     |-- slot 2 kite_irqmon |
                               | |     v                                 |     |-- slot 3 kss_regs    |
  core_rst <-------------------+-|-- kss_reset <-- rst, init_done        |     +-- slot 4 m_apb_* ----+--> APB completer
  core_irq <-------------------+-|-- kss_regs <-- fault, scrub and irqmon|                            |
  ext_irq -------------------->+-|-->   |         interrupts, bus error  +-> m_sys_* ----------------+--> system port
                               | |      v masked lines                                               |
                               | +-> kite_irqmon (core side of the guard)                            |
                               | +-> kite_lockstep <-- shadow's shd_req/addr/we/wdata/aux           |
  shadow core: shd_in <--------+---- (input delay line)  --> lockstep_error_p/_n ------------------+-->
                               +----------------------------------------------------------------------+

Units of the subsystem:

==================  =================================================================
unit                role
==================  =================================================================
``kss_decode``      routes the guard's memory port by address window to kite_scrub,
                    the APB bridge or ``m_sys_*``; grant and read-data return
``kss_apb_bridge``  one memory-port request to one AMBA 3 APB transfer on five slots;
                    bus errors
``kss_regs``        one module for the ID and configuration registers, the Plasma
                    interrupt controller with the core's interrupt flop, the bus-error
                    record and the system status word (APB slot 3)
``kss_reset``       the core's reset flop, raised at an access boundary, and the masters'
                    hold: the core's request to the guard while it is held, the
                    loader's request and grant while the RAM init runs or the write
                    that starts it is in flight
``kss_mon_pipe``    one register stage between the core port (and the masked interrupt
                    lines) and kite_irqmon
``kite_subsys``     parameters and their checks, the five blocks, the five units
==================  =================================================================

One clock ``clk`` (50 MHz) and the loader's ``tck``. One synchronous,
active-high reset ``rst``, already synchronous to ``clk``; ``trst_n`` stays the
loader's asynchronous TAP reset; ``boot_done`` is the guard's asynchronous pin.
Data is 32 bits in four byte lanes, as in the guard.

Parameters
==========

==================  =======  ============  =====================================================
parameter           default  legal range   meaning
==================  =======  ============  =====================================================
``ADDR_W``          30       30            word-address width; the address map is the Plasma
                                           core's 32-bit byte map, so no other width is legal
``RAM_BYTES_LOG2``  13       4 .. 18       RAM size, to kite_guard and kite_scrub (the scrubber's
                                           range is the narrower)
``TIMEOUT``         256      3 .. 511      to kite_guard; at least 3 because a zero-wait APB access is
                                           granted in its cycle 2
``PROTECT_TOP``     0        guard's       to kite_guard
``EXT_IRQ_W``       4        1 .. 8        external interrupt lines
``DELAY``           2        0 .. 3        to kite_lockstep (the shadow's delay)
``AUX_W``           8        1 .. 32       to kite_lockstep: further core outputs compared every
                                           cycle (tie ``s_core_aux`` and ``shd_aux`` to zero if
                                           the core has none)
==================  =======  ============  =====================================================

Fixed inside: the guard's ``TRACE_DEPTH`` 32, the scrubber's ``INIT_ON_RESET``
1 (the RAM powers up with random check bits), the loader's ``ADDR_W`` 30 and
``SYS_STATUS_W`` 4, the lockstep ``IN_W`` 35, the monitor's ``VECTOR_ADDR`` 15
(byte 0x3C, the Plasma interrupt vector), the monitor's ``CNT_W`` 16 and ``IRQ_W`` (section
"Registers and interrupt controller").

A parameter outside its range stops elaboration. ``kite_subsys`` checks its own
rules by instantiating a module that does not exist, named after the broken
rule (``kite_subsys_ADDR_W_out_of_range``,
``kite_subsys_TIMEOUT_out_of_range``, ``kite_subsys_EXT_IRQ_W_out_of_range``); a value a block refuses stops
elaboration in that block with the block's own module name.

Top-level ports
===============

``AW = RAM_BYTES_LOG2 - 2``. "Registered" means driven from a flop.

=====================  ===  =============  ===========================================================
port                   dir  width          meaning
=====================  ===  =============  ===========================================================
``clk``                in   1              clock, 50 MHz
``rst``                in   1              synchronous reset, active high
``boot_done``          in   1              to the guard (asynchronous; arms write protection)
``s_core_req``         in   1              core port of the guard (*kite-guard memory-port guard:
                                           specification*, section "Core port")
``s_core_addr_next``   in   ``ADDR_W``     core's word address, one cycle ahead
``s_core_we_next``     in   4              core's byte enables, ``0000`` a read
``s_core_wdata``       in   32             core's write data
``s_core_aux``         in   ``AUX_W``      further primary-core outputs, compared by the lockstep only
``s_core_grant``       out  1              the guard's grant to the core
``s_core_pause``       out  1              ``s_core_req & ~s_core_grant``, the core's ``mem_pause``
``s_core_rdata``       out  32             read data, the cycle after a granted read
``core_irq``           out  1              registered: the core's interrupt input
``core_rst``           out  1              registered: the core's reset, active high
``shd_in``             out  35             the shadow core's input bundle (section "Lockstep")
``shd_req``            in   1              shadow core's request
``shd_addr_next``      in   ``ADDR_W``     shadow core's word address
``shd_we_next``        in   4              shadow core's byte enables
``shd_wdata``          in   32             shadow core's write data
``shd_aux``            in   ``AUX_W``      shadow core's further outputs
``tck``                in   1              JTAG clock, at most ``clk``/4
``tms``, ``tdi``       in   1 each         JTAG inputs
``tdo``, ``tdo_oe``    out  1 each         JTAG output and its enable
``trst_n``             in   1              TAP reset, asynchronous, active low
``m_ram_req``          out  1              RAM port of kite_scrub (four 13-bit banks)
``m_ram_addr``         out  ``AW``         RAM word address
``m_ram_we``           out  4              RAM lane enables
``m_ram_wdata``        out  52             four 13-bit code words
``m_ram_grant``        in   1              RAM grant
``m_ram_rdata``        in   52             four 13-bit code words, the cycle after a granted read
``m_sys_req``          out  1              external system port: request (guard's memory-port
                                           protocol, section "System port")
``m_sys_addr``         out  ``ADDR_W``     word address (the guard's, unqualified)
``m_sys_we``           out  4              byte enables (the guard's, unqualified)
``m_sys_wdata``        out  32             write data (the guard's)
``m_sys_grant``        in   1              grant; ignored while ``m_sys_req`` is low
``m_sys_rdata``        in   32             read data, the cycle after a granted read
``m_apb_psel``         out  1              external APB completer (slot 4): select
``m_apb_penable``      out  1              access phase
``m_apb_pwrite``       out  1              write
``m_apb_paddr``        out  12             byte offset inside the slot
``m_apb_pwdata``       out  32             write data
``m_apb_prdata``       in   32             read data, sampled with ``m_apb_pready``
``m_apb_pready``       in   1              completer ready
``m_apb_pslverr``      in   1              completer error, sampled with ``m_apb_pready``
``ext_irq``            in   ``EXT_IRQ_W``  external interrupt levels, synchronous to ``clk`` (an
                                           asynchronous source passes the system's synchronizer)
``lockstep_error_p``   out  1              kite_lockstep's two-rail error pair: complementary when
``lockstep_error_n``   out  1              all is well, equal on an error
``fault``              out  1              the guard's sticky fault level
``fault_code``         out  3              the guard's first fault code
``trace_frozen``       out  1              the guard's trace is frozen
``init_done``          out  1              kite_scrub's init is not running
=====================  ===  =============  ===========================================================

Address map
===========

Byte addresses; the decode looks at the guard's word address ``m_mem_addr``
(byte address bits 31..2).

==========================  =================================  ==============================
byte address                target                             decode (word address bits)
==========================  =================================  ==============================
0x0000_0000 .. 0x1FFF_FFFF  RAM window: kite_scrub             [29:27] = 000
                            (aliases above the RAM size are
                            the guard's: flagged, read)
0x2000_0010                 Plasma IRQ mask word: bridge,      = 0x0800_0004
                            slot 3, offset 0x010
0x2000_0020                 Plasma IRQ status word: bridge,    = 0x0800_0008
                            slot 3, offset 0x020
0x2001_0000 .. 0x2001_0FFF  APB slot 0: kite_scrub registers   [29:14] = 0x2001, [13:10] = 0
0x2001_1000 .. 0x2001_1FFF  APB slot 1: kite_lockstep regs     [13:10] = 1
0x2001_2000 .. 0x2001_2FFF  APB slot 2: kite_irqmon registers  [13:10] = 2
0x2001_3000 .. 0x2001_3FFF  APB slot 3: ``kss_regs``           [13:10] = 3
0x2001_4000 .. 0x2001_4FFF  APB slot 4: ``m_apb_*``, external  [13:10] = 4
0x2001_5000 .. 0x2001_FFFF  APB slots 5 .. 15: unmapped        [13:10] = 5 .. 15
                            (bus error)
everything else             ``m_sys_*`` (UART, GPIO, counter
                            and the rest of the system)
==========================  =================================  ==============================

The two interrupt-controller words are where the Plasma memory map puts them
(*Integration of the Plasma soft-core with the OPB bus*, section 2.5.2, Table 1);
the other Plasma peripherals of that table (UART 0x2000_0000, GPIO, counter) go
out on ``m_sys_*``. The Plasma external-memory window of that table
(0x1000_0000) lies inside the guard's RAM window (top three bits 000), so there
it is an alias of the RAM, flagged and read by the guard as its specification
says; a system with external memory places it on ``m_sys_*`` at
0x4000_0000 or above, for example. Inside an APB slot, ``PADDR`` is byte address bits 11..0
(bits 1..0 zero).

Address decode (``kss_decode``)
===============================

Every cycle the decode computes three window terms from ``m_mem_addr`` alone,
exactly one of them high: ``ram_hit``, ``bridge_hit`` (APB window or one of
the two Plasma words) and ``sys_hit`` (neither). It qualifies the requests,
never the enables:

=====================  ==================================================================
signal                 value
=====================  ==================================================================
scrub ``s_mem_req``    ``m_mem_req & ram_hit``
scrub ``s_mem_addr``   ``m_mem_addr[AW-1:0]``
scrub ``s_mem_we``     ``m_mem_we`` (not qualified: the scrubber forwards enables only
                       with its request)
scrub ``s_mem_wdata``  ``m_mem_wdata``
bridge request         ``m_mem_req & bridge_hit``; address, enables, data as on the port
``m_sys_req``          ``m_mem_req & sys_hit``
``m_sys_addr``,        ``m_mem_addr``, ``m_mem_we``, ``m_mem_wdata``, not qualified
``m_sys_we``,
``m_sys_wdata``
``m_mem_grant``        ``scrub s_mem_grant | bridge grant | (m_sys_grant & m_sys_req)``;
                       each term is zero unless its own request is high
``m_mem_rdata``        the data-phase target's read data, zero when no data phase
=====================  ==================================================================

The enables reach ``m_ram_we`` through the scrubber with no gate of the
decode in series. The window term is one NOR of the three top address bits
and the qualification one AND; they are computed beside the guard's enable
logic, but kite_scrub's owner choice takes the qualified request and selects
``m_ram_we`` with it, so on the request's path to ``m_ram_we`` the decode's
two gates are in series after the guard's address (section "Timing and
implementation").

Read-data select. At every edge the decode registers which target was granted
in the cycle it ends (``dsel``: RAM, bridge, system or none; one-hot or none).
In the data phase ``m_mem_rdata`` is that target's read data (kite_scrub's
``s_mem_rdata``, the bridge's registered read data, ``m_sys_rdata``), and zero
in a cycle with no data phase. A write's data phase selects its target as
well; the guard ignores read data after a write. kite_scrub's ``s_mem_rerr``
is not used: an uncorrectable read reaches the core through the scrubber's
interrupt and status.

Requests that stay and requests that move. The target follows the address in
every cycle; the decode holds no request state. Because the guard keeps an
un-granted request stable, an un-granted request stays with its target until
it is granted or withdrawn:

* the guard's abort (``m_mem_req`` low in the abort cycle) withdraws it from
  whichever target holds it, in that cycle: kite_scrub drops ``m_ram_req`` in
  the same cycle (its withdrawal rule), the bridge ends its transfer in that
  cycle, whatever the slot (section "APB bridge"), ``m_sys_req`` is low. No grant can be taken
  (every target's grant term needs its request), so no data phase follows; the
  guard returns zero.
* a core hold break is forwarded by the guard with enables zero, possibly to
  another address. If the address stays in the same window the request stays
  with its target, which sees a changed request (kite_scrub forwards it as it
  is; the bridge keeps its transfer, below; the system port sees the change,
  one of the guard's two flagged exceptions). If the address moves to another
  window, the old target sees a withdrawal in that cycle (the bridge completes
  and discards an ACCESS of slots 0..3, section "APB bridge") and the new
  target a new request (a read). The guard flags PROTOCOL in that cycle.

After an abort no target is busy: kite_scrub has no master request locked, the
bridge is idle from the next cycle, ``m_sys_req`` is low in the abort cycle,
and ``dsel`` is none in the next cycle.

RAM access through the decode, zero-wait RAM::

   cycle          0      1      2
   m_mem_req     _/^^^^^^^^^^^^^^
   m_mem_addr     < R0 >< R1 >< S0 >     R: RAM window, S: system window
   s_mem_req     _/^^^^^^^^^^^^\____     (scrub)
   m_sys_req     ______________/^^^^
   m_mem_grant   _/^^^^^^^^^^^^^^^^^     (scrub, scrub, m_sys_grant)
   dsel                 < RAM >< RAM >< SYS >
   m_mem_rdata          < D0  >< D1  >< DS0 >

System port
===========

``m_sys_*`` has the guard's memory-port protocol (*kite-guard memory-port
guard: specification*, section "Memory port"): an access happens at an edge
where ``m_sys_req & m_sys_grant``; read data in the next cycle; the request is
stable while un-granted, with the guard's two exceptions (the abort cycle, a
hold break), both flagged by the guard. One difference: ``m_sys_addr``,
``m_sys_we`` and ``m_sys_wdata`` are the guard's port as it is and carry
meaning only while ``m_sys_req`` is high (in a RAM or APB write they show that
write's enables). A completer on ``m_sys_*`` ignores them, and its grant,
while ``m_sys_req`` is low. Its grant may depend combinationally on
``m_sys_req`` and ``m_sys_addr``; ``m_sys_req`` never depends on
``m_sys_grant``.

APB bridge (``kss_apb_bridge``)
===============================

One memory-port request becomes one AMBA 3 APB transfer. Five slots share
``PENABLE``, ``PWRITE``, ``PADDR`` and ``PWDATA``; each has its own ``PSEL``,
``PRDATA``, ``PREADY`` and ``PSLVERR``. The completers of slots 0..3 are the
blocks' own (zero wait states, ``PREADY`` high); slot 4 is ``m_apb_*``. The
bus comes from flops: the request's first cycle only captures it, SETUP is
its second cycle, so the blocks' register logic never waits for the core
port's late request and address.

States: IDLE, SETUP, ACCESS, ERROR. *Still requested* means the bridge
request is high in this cycle (``m_mem_req & bridge_hit``) and, in ACCESS, was
high in the SETUP cycle too (a flop, *kept*, loaded in SETUP): a request that
left the window in SETUP is not the transfer's any more, so a request in the
window in the ACCESS cycle after it (a new request after a moved one was
granted elsewhere, or a second hold break back into the window) is not
completed by that ACCESS; the bridge is idle in the next cycle and captures
it then as a new request. *Moved* means
``m_mem_req`` is high but the address has left the bridge's window (a core
hold break); *aborted* means ``m_mem_req`` is low (the guard's abort, or an
idle port).

=======  ======================  ====================================================  ==========
state    condition               this cycle                                            next
=======  ======================  ====================================================  ==========
IDLE     no request              nothing                                               IDLE
IDLE     request, mapped slot,   no APB phase; slot, ``PADDR``, direction, data and    SETUP
         read or ``we`` 1111     address captured at the edge
IDLE     request, unmapped slot  no APB phase; address, direction and kind captured    ERROR
         or sub-word write
SETUP    still requested; or     ``PSEL`` of the slot high, ``PENABLE`` low            ACCESS
         moved, slots 0..3
SETUP    aborted; or moved on    ``PSEL`` low: no transfer                             IDLE
         slot 4
ACCESS   still requested,        ``PSEL``, ``PENABLE`` high                            ACCESS
         ``PREADY`` low
ACCESS   still requested,        as above; grant; read data registered (zero for a     IDLE
         ``PREADY`` high         write or with ``PSLVERR``); ``PSLVERR`` is a bus
                                 error (kind PSLVERR)
ACCESS   slot 4: aborted or      ``PSEL`` and ``PENABLE`` low: the transfer ends, no   IDLE
         moved                   grant, no bus error
ACCESS   slots 0..3: a write     ``PSEL`` and ``PENABLE`` low: the aborted write        IDLE
         aborted                 reaches no register; no grant, no bus error
ACCESS   slots 0..3: not still   ``PSEL``, ``PENABLE`` high: the block's completer     IDLE
         requested, not an       answers (its ``PREADY`` is high); no grant, no bus
         aborted write           error, read data zero: the result is discarded
ERROR    still requested         grant; read data zero; bus error (kind UNMAPPED or    IDLE
                                 SUBWORD)
ERROR    not still requested     nothing                                               IDLE
=======  ======================  ====================================================  ==========

*Aborted write* means the transfer is a write, ``m_mem_req`` is low and the
core's request at the guard is high: the guard's abort, which completes the
core with ``m_mem_req`` low. Only the core reaches the bridge (the guard's
bring-up windows are its RAM and its own registers), and the guard forwards the
core's request whenever the core owns the port, so with the core still
requesting, a low ``m_mem_req`` is the abort; with the core's request low it
is a core that dropped its paused request (a hold break).

So ``PSEL`` and ``PENABLE`` are the registered phase qualified in the same
cycle: ``PSEL = (SETUP | ACCESS) & on``, ``PENABLE = ACCESS & on``. In SETUP
``on`` is ``m_mem_req`` (slots 0..3) or *still requested* (slot 4). In ACCESS
``on`` is *still requested* for slot 4, and for slots 0..3 it is high unless
the transfer is an aborted write, so that every SETUP of the blocks'
completers is followed by its ACCESS whatever becomes of the port's request (a
hold break, a moved request granted elsewhere, an idle port).
``PADDR``, ``PWRITE`` and ``PWDATA`` are the captured registers. The bridge's
grant output is ``ACCESS & on & PREADY & kept | ERROR``; the decode takes it only
with the bridge request (``m_mem_grant`` term ``bridge request & grant``), so
a moved request is never granted, and the window compare is not in series a
second time on the grant's feed-through path. The completion (read data, bus
error) needs the bridge request too. The read data of the data phase is a
register, zero in every other cycle.

``init_transfer`` is high in SETUP and ACCESS when the captured transfer is a
write of slot 0 (kite_scrub) at ``PADDR`` 0x008 (CTRL) with ``PWDATA`` bit 8
(INIT) set, the write that starts kite_scrub's init at the edge that ends its
ACCESS. It comes from the state and the captured registers only (also in a
SETUP whose ``PSEL`` the abort keeps low), and ``kss_reset`` holds the loader
with it (section "Core reset").

Rules:

* Timing. A zero-wait completer grants in cycle 2 of the request (capture in
  cycle 0, SETUP in cycle 1, ACCESS in cycle 2), so the core is paused for 2
  cycles; each ``PREADY`` wait cycle adds one. An error completion (unmapped
  slot, sub-word write) grants in cycle 1 (1 pause cycle). Back to back: a
  request presented in the cycle after a grant finds the bridge idle.
* Guard limit. The guard's TIMEOUT must be at least 3 (the subsystem's
  parameter check). The guard's run-time limit can be set as low as 2; with
  limit 2 every APB access is aborted in its ACCESS cycle (the grant would
  come in cycle 2, the abort cycle): a read of slots 0..3 still runs its
  ACCESS (a register read changes nothing) and its result is discarded, but a
  write's ACCESS is not sent, so the block's completer sees a SETUP without
  its ACCESS and the aborted write reaches no register. Software keeps the
  limit at 3 or more. At 3 or more an abort meets a write's ACCESS only after
  bad core input: a write's ACCESS is its cycle 2, and a request that a hold
  break moved into the window, the one kind that inherits an older watchdog
  count, is a read; but the core's next request after a hold break that left
  the window in SETUP waits one more cycle (the old transfer's ACCESS, not
  the new request's), so at limit 3 a write presented there is aborted in its
  ACCESS, which is not sent: the write is lost with a TIMEOUT fault. At limit
  4 or more that write is granted in its ACCESS (longer chains of hold
  breaks are not analysed here).
* Sub-word writes. APB3 has no write strobes, so a write with enables other
  than ``1111`` (a byte or halfword store that the guard passed as legal) is
  not sent: it completes as a bus error of kind SUBWORD, the write is ignored
  and nothing is changed. Registers of the blocks are written with full-word
  stores only. Reads are always full words (``PRDATA`` all 32 bits).
* Errors. ``PSLVERR`` or an unmapped slot (5..15) completes the access: read
  data zero, a write ignored, and a bus error event to ``kss_regs`` with the
  byte address, the direction and the kind (PSLVERR 0, UNMAPPED 1, SUBWORD 2).
  An unmapped offset inside slots 0..4 is the completer's ``PSLVERR``.
* Withdrawal. The guard's abort withdraws the request (``m_mem_req`` low in
  the abort cycle): ``PSEL`` and ``PENABLE`` are low in that same cycle, the
  bridge is idle in the next, nothing is granted and no bus error is recorded.
  A completer therefore never sees a cycle with ``PSEL``, ``PENABLE`` and
  ``PREADY`` high for an aborted write (nor, on slot 4, for any aborted
  request), so by APB3 no transfer took place: an aborted write reaches no
  register, as in the guard's abort rule.
  "Completed and its result discarded" was not chosen for the abort: a
  completer that holds ``PREADY`` low never completes, so the bridge would
  stay busy after the abort and every later APB access would time out behind
  it. The cost is that a completer on slot 4 must treat ``PSEL`` falling
  before ``PREADY`` as the end of the transfer, without performing it. The
  blocks' completers (slots 0..3) answer in the ACCESS cycle (cycle 2),
  earlier than any abort at a limit of 3 or more, so an abort reaches one of
  their transfers only at limit 2 or after a hold break has moved a read into
  the window with an inherited watchdog count (guard limit, above).
* Hold break. A changed request that stays in the bridge's window keeps the
  transfer in flight (captured address, direction and data); its completion
  grants the changed request with that transfer's read data (zero for a
  write). One that leaves the window ends slot 4's transfer as on an abort;
  a transfer of slots 0..3 runs its SETUP and ACCESS and its result is
  discarded (the blocks' completers keep the APB3 sequence, and their
  one-cycle ACCESS leaves nothing in flight), also when the moved request is
  granted elsewhere in the SETUP cycle and the port is idle or elsewhere in
  the ACCESS cycle, and when the core drops its paused request in the ACCESS
  cycle. One that leaves the window in the capture cycle
  has no transfer. The guard flags PROTOCOL in every case.
* The subsystem itself never withdraws a core request: the core's reset waits
  for a paused access to end (section "Core reset"), so a core reset cannot
  cut an APB transfer.
* One transfer per request: a request has exactly one SETUP, in the cycle
  after its first cycle with the bridge idle.

Zero-wait read of slot 0 (scrub registers)::

   cycle          0      1      2      3
   m_mem_req     _/^^^^^^^^^^^^^^^^^^^^\______
   m_mem_addr     < A  >< A  >< A  >
   state          IDLE  SETUP  ACCESS IDLE
   PSEL (slot 0) ________/^^^^^^^^^^^^^\______
   PENABLE       _______________/^^^^^^\______
   PREADY        ^^^^^^^^^^^^^^^^^^^^^^^^^^^^
   m_mem_grant   _______________/^^^^^^\______
   s_core_pause  _/^^^^^^^^^^^^^\_____________
   bridge rdata                       < PRDATA >

Slot 4 with two wait states and ``PSLVERR``::

   cycle          0      1      2      3      4      5
   state          IDLE  SETUP  ACCESS ACCESS ACCESS IDLE
   m_apb_psel    ________/^^^^^^^^^^^^^^^^^^^^^^^^^^\______
   m_apb_penable _______________/^^^^^^^^^^^^^^^^^^^\______
   m_apb_pready  _____________________________/^^^^^\______
   m_apb_pslverr _____________________________/^^^^^\______
   m_mem_grant   _____________________________/^^^^^\______
   bridge rdata                                     < 0  >
   BUSERR.ERROR  ___________________________________/^^^^^^  (kind PSLVERR)

Stuck completer on slot 4 (``PREADY`` held low), guard limit 256::

   cycle          0      1      2     ...    255    256    257
   m_mem_req     _/^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^\______/^^^  (next request)
   state          IDLE  SETUP  ACCESS ...   ACCESS ACCESS IDLE
   m_apb_psel    ________/^^^^^^^^^^^^^^^^^^^^^^^^^^^\______      (low in the abort cycle)
   m_apb_penable _______________/^^^^^^^^^^^^^^^^^^^^\______
   abort_now     ____________________________________/^^^^^\____  (guard)
   s_core_grant  ____________________________________/^^^^^\____  (the abort completes the core)
   s_core_rdata                                             < 0  >

The abort is the guard's: cycle 256 (the registered limit), exactly as
without the subsystem. The bridge is idle and the decode's ``dsel`` none in
cycle 257.

Unmapped slot (slot 7), error completion::

   cycle          0      1      2
   m_mem_req     _/^^^^^^^^^^^^\______
   state          IDLE  ERROR  IDLE
   PSEL (any)    _____________________
   m_mem_grant   ________/^^^^^\______
   bridge rdata                < 0  >
   BUSERR.ERROR  ______________/^^^^^^  (kind UNMAPPED)

Registers and interrupt controller (``kss_regs``)
=================================================

``kss_regs`` is one module: ID and configuration, the interrupt controller and
the core's interrupt flop, the bus-error record and the system status word. It
is the APB completer of slot 3: zero wait states (``PREADY`` high), 32-bit
registers at word offsets, ``PRDATA`` and ``PSLVERR`` in the ACCESS phase and
zero otherwise, ``PSLVERR`` on an unmapped offset, writes of read-only fields
ignored, status bits write-one-to-clear. A write takes effect at the edge that
ends its ACCESS cycle.

Register map (slot 3, byte 0x2001_3000 + offset):

======  ================  ====  ============================================================
offset  register          kind  fields (reset value)
======  ================  ====  ============================================================
0x000   ID                ro    0x4B59_0001: block code "KY", version 0.1
0x004   CONFIG            ro    [3:0] ``EXT_IRQ_W``, [5:4] ``DELAY``, [12:8]
                                ``RAM_BYTES_LOG2``, [24:16] ``TIMEOUT``
0x010   IRQ_MASK          rw    [N-1:0] mask, ``N = 8 + EXT_IRQ_W``; other bits read zero
                                (0); also at byte 0x2000_0010
0x020   IRQ_STATUS        ro    [N-1:0] the sources' levels this cycle; also at byte
                                0x2000_0020
0x024   IRQ_PENDING       ro    IRQ_STATUS & IRQ_MASK
0x030   BUSERR_STATUS     w1c   [0] ERROR, sticky (0); [1] WRITE, [3:2] KIND of the
                                recorded error (0)
0x034   BUSERR_ADDR       ro    byte address of the recorded error (0)
0x040   SYS_STATUS        ro    [0] core in reset (``core_rst``), [1] ``init_done``, [2]
                                guard ``fault``, [3] ``trace_frozen``, [4] lockstep error,
                                [5] the loader's core-reset request
======  ================  ====  ============================================================

Interrupt sources (IRQ_STATUS bits; every source is a registered level in its
block, except the external lines):

===  ===================  ======================================================  ===========
bit  source               cleared by                                              to irqmon
===  ===================  ======================================================  ===========
0    guard ``fault``      the guard's register window (bring-up port only)        no
1    scrub uncorrectable  kite_scrub STATUS.UE (APB slot 0)                       line 0
2    scrub correctable    kite_scrub STATUS.CE_THRESHOLD                          line 1
3    scrub ``irq_pass``   kite_scrub, its one-pass status                         line 2
4    irqmon alarm         kite_irqmon STATUS (APB slot 2)                         no
5    bus error            BUSERR_STATUS.ERROR                                     line 3
6,7  reserved, zero
8+i  ``ext_irq[i]``       the external source                                     line 4+i,
                                                                                  i < 4
===  ===================  ======================================================  ===========

The core's interrupt input is ``core_irq``, a flop: in cycle *t+1* it is
``|(IRQ_STATUS & IRQ_MASK)`` of cycle *t*. As in the Plasma controller, the
handler at the vector (byte 0x3C) reads IRQ_STATUS, serves the source and
clears it at the source; IRQ_MASK selects which levels interrupt. The
lockstep error is no source: the core is the suspect, and the error leaves on
the two-rail pair for the system's safety logic. The guard's ``fault`` is a
source, but the core cannot clear it (only the bring-up port can): a handler
that unmasks it masks it again once served.

kite_irqmon watches ``IRQ_W = 4 + min(EXT_IRQ_W, 4)`` lines, the masked status
bits of the table (IRQ_PENDING bits 1, 2, 3, 5, then 8 .. 8+min(EXT_IRQ_W,4)-1):
the sources that the core's own handler serves and clears. Not watched: the
guard's fault (the core cannot end its service), and the monitor's own alarm.
A masked line is low, so the monitor measures only enabled interrupts, from
the status rising (with the mask set) to the vector fetch.

Bus-error record: at the edge that ends the bridge's error completion, if
ERROR is clear, ERROR sets and WRITE, KIND and BUSERR_ADDR take the access's
direction, kind and byte address; if ERROR is set they keep the first error. A
write of one to bit 0 clears ERROR only (and cannot coincide with an error
event: both are bridge completions); WRITE, KIND and BUSERR_ADDR keep the
record until the next error replaces it. The interrupt (bit 5) follows ERROR.

Interrupt latency from a source, all flops: a source level that rises in cycle
*t* (its block's flop) is in IRQ_STATUS in *t* and raises ``core_irq`` in
*t+1*; a bus error completed in cycle *t* sets ERROR in *t+1* and ``core_irq``
in *t+2*.

Core reset (``kss_reset``)
==========================

``core_rst`` is a flop. A reset is *due* in a cycle in which ``core_rst_req |
~init_done`` is high (``core_rst_req`` is kite_jtag's registered request in the
``clk`` domain, ``init_done`` kite_scrub's flop). The core's reset rises only
at an access boundary of the core port, so that the guard never sees the held
core break its hold rule (*kite-guard memory-port guard: specification*,
section "Core port"):

=====================  ===================================================  ===========
``core_rst`` in *t*    condition in *t*                                     in *t+1*
=====================  ===================================================  ===========
any                    ``rst``                                              high
high                   a reset due                                          high
high                   no reset due                                         low
low                    a reset due, the core not paused at the guard        high
low                    a reset due, the core paused at the guard            low
low                    no reset due                                         low
=====================  ===================================================  ===========

*Paused at the guard* is the guard's own pause: the core's request as the
guard receives it, un-granted. A reset due while the core's access is paused
therefore waits until that access is granted, or aborted by the guard at its
limit, and ``core_rst`` rises in the cycle after; the access ends as it would
without the reset (a write is performed, a read's data is returned in the data
phase, which the core may ignore). Otherwise the latency is one cycle, both
ways.

The masters' hold. A core held in reset may keep requesting (a Plasma-class
core ties ``s_core_req`` high), and a request to the RAM during the init would
be paused for the whole init, longer than any legal TIMEOUT, and aborted by
the guard. So ``kss_reset`` holds the masters' requests, not only the core:

=========================  =====================================================
guard input                value
=========================  =====================================================
core ``s_core_req``        ``s_core_req & ~core_rst & init_done``
bring-up ``s_dbg_req``     the loader's ``m_dbg_req & init_done & ~init_write``
=========================  =====================================================

and the loader's ``m_dbg_grant`` is the guard's ``s_dbg_grant & init_done &
~init_write`` (the guard's grant comes from its empty slot, not from the
request, so the loader's grant is held with the request). The core's
``s_core_pause`` is ``s_core_req & ~s_core_grant`` with the core's own
request, so a held core sees its request paused, never granted. The core's
gate needs no state of its own: ``init_done`` falls only with ``rst`` or at
the edge that ends the core's own granted write of kite_scrub CTRL.INIT (the
loader cannot reach the APB window), so it never falls while the core is
paused at the guard, and ``core_rst`` rises only at a boundary by the table
above. The one exception follows bad core input: a CTRL.INIT write whose
request a hold break moved out of the window after its SETUP is still
performed by its ACCESS (section "APB bridge"), and if the moved request is
then paused, the gate withdraws it when ``init_done`` falls; the guard has
flagged PROTOCOL already and charges the withdrawal to the core's next
request.

*A CTRL.INIT write in flight*, ``init_write``, is high in a cycle in which
either holds:

=====================  =================================================================
term                   condition in the cycle
=====================  =================================================================
the core's request     the core's request at the guard (``s_core_req & ~core_rst &
                       init_done``) with ``s_core_addr_next`` word 0x0800_4002 (byte
                       0x2001_0008, kite_scrub CTRL), ``s_core_we_next`` 1111 and
                       ``s_core_wdata`` bit 8 (INIT) set
the bridge's transfer  the bridge's ``init_transfer`` flag (section "APB bridge"): its
                       transfer in SETUP or ACCESS is that write, from its flops
=====================  =================================================================

Why the loader is held for the write too: the guard accepts a loader request
into its bring-up slot whenever the slot is empty, and an access accepted
while the core's CTRL.INIT write is on the memory port waits behind it (the
bring-up never preempts a request the memory has seen, *kite-guard
memory-port guard: specification*, section "Arbiter"). It would reach the RAM
only after the init had taken it, be paused for the whole init and be aborted
by the guard at its limit. Holding the request and the grant in every cycle
of the write (cycle 0, the core's request; SETUP and ACCESS, both terms) keeps
the slot empty up to the edge at which the init starts, and from there
``init_done`` holds them. *Cycle 0* is the first cycle in which the core
presents the write at the guard, whether or not the bridge can capture it
then (it may wait behind a bring-up access or behind the ACCESS of a transfer
that a hold break left); the core's term holds the loader in every cycle in
which the core presents it. An access already in the slot in cycle 0 goes to
the port before the write: either it holds the port already, or it is pending
and wins over the core's request, since the bring-up did not own the cycle
before (the guard fills its slot only when it is empty, and a bring-up access
that owns an un-granted cycle keeps the port locked), or the port is locked
to the core, which happens only when a hold break changed a paused request
into the write, and then the guard forwards it as a read (a PROTOCOL fault)
and no init follows.
The bridge's term covers a core that breaks its hold rule in the write's
SETUP (the write is still performed by its ACCESS). The core's term
is decided from the request as the core presents it, before the guard's
checks: a CTRL.INIT write that the guard turns into a read (a PROTOCOL fault)
holds the loader in every cycle in which the core presents it and starts no
init; the cost is the loader's acceptance in those cycles (at least three
with a zero-wait completer), nothing else. The term lies on no feed-through path: the
core's address, enables and data reach only the guard's bring-up slot and the
loader's grant (``clk``-domain flops of kite_jtag, which drives its request
from flops, so no loop forms).

The core's CTRL.INIT write (zero-wait completer) with the loader's request
rising in its cycle 0; *D* is the first cycle with ``init_done`` high again::

   cycle             0      1      2      3      4      ...    D      D+1
   bridge state      IDLE   SETUP  ACCESS IDLE
   m_core_req        ^^^^^^^^^^^^^^^^^^^^^\__________________________________  (the core's next request held)
   init_transfer     _______/^^^^^^^^^^^^^\__________________________________
   init_write        ^^^^^^^^^^^^^^^^^^^^^\__________________________________
   init_done         ^^^^^^^^^^^^^^^^^^^^^\___________________________/^^^^^^
   loader m_dbg_req  ^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^\______
   guard s_dbg_req   __________________________________________/^^^^^^\______
   loader grant      __________________________________________/^^^^^^\______
   core_rst          ____________________________/^^^^^^^^^^^^^^^^^^^^^\______  (unless the loader holds the core)

The access is accepted in cycle *D* and performed in the next free port
cycle, response OKAY.

* The core is held while kite_scrub's init runs: init pauses every master
  request for the whole init (2,048 cycles at the defaults). An init started
  by software (kite_scrub CTRL.INIT) resets the core too: the init erases the
  RAM the core runs from. The core's next request, in the cycle after its
  CTRL write, is not passed to the guard (``init_done`` is low), and
  ``core_rst`` rises one cycle later.
* A loader access presented during the init, or during the core's CTRL.INIT
  write, waits: the guard does not see the request, the loader sees no grant,
  and the access is accepted in the first cycle with ``init_done`` high and
  no CTRL.INIT write in flight, and then performed. The init therefore never
  pauses a loader access that the guard has accepted. Software that starts an
  init while a host is loading RAM still races the host in two ways: the init
  erases what the host has written, and a STREAM or ACCESS Update that the
  host scans during the write and the init finds the held access still in
  flight, an overrun (*kite-jtag JTAG loader: specification*, section "Request
  holder and events"), which refuses later accesses until the host clears it.
* The loader's request survives the reset it causes: ``core_rst`` resets only
  the core (and through the lockstep bundle its shadow); the guard, the
  scrubber, the loader and the monitors keep running, so a loader writes RAM
  with the core held and releases it. ``core_rst`` is never a reset of the
  subsystem.
* After a system reset with a zero-wait RAM: ``rst`` falls at cycle 0 (first
  cycle low); init writes words 0 .. N-1 in cycles 0 .. N-1 (``N = 2^AW``);
  ``init_done`` is high from cycle N; ``core_rst`` falls at cycle N+1 unless
  the loader requests it, and the guard sees the core's request from cycle
  N+1.

::

   cycle          -1     0      1    ...   N-1    N      N+1
   rst           ^^^^^^^\___________________________________
   init_done     _______________________________/^^^^^^^^^^^
   core_rst_req  ___________________________________________
   core_rst      ^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^\_____

Loader's core-reset request while the core reads the system port with three
wait states (the request in the ``clk`` domain rises in cycle 1)::

   cycle          0      1      2      3      4      5
   s_core_req    _/^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^  (held core keeps requesting)
   m_sys_req     _/^^^^^^^^^^^^^^^^^^^^^^^^^^\______________
   m_sys_grant   ____________________________/^^^^^^\_______  (cycle 3)
   core_rst_req  ________/^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
   s_core_pause  _/^^^^^^^^^^^^^^^^^^^^^\______/^^^^^^^^^^^^^
   core_rst      ____________________________________/^^^^^^^  (cycle 4, after the grant)

Lockstep
========

The shadow's input bundle is the primary's, in kite_lockstep's layout (IN_W
35, *kite-lockstep lockstep comparator: specification*, section "Core input
bundle"), through the block's input delay line to ``shd_in``:

======  =================================================
bits    primary's input
======  =================================================
31:0    ``s_core_rdata``
32      ``s_core_pause``
33      ``core_irq``
34      ``core_rst | rst``
======  =================================================

Bit 34 adds ``rst`` to the registered ``core_rst`` so that it is high in every
cycle in which ``rst`` is high, as the lockstep's integration rule requires
(``core_rst`` itself rises one cycle after ``rst``). The compared primary
outputs are the core's own, taken before the guard: ``pri_req``,
``pri_addr``, ``pri_we``, ``pri_wdata``, ``pri_aux`` are ``s_core_req``,
``s_core_addr_next``, ``s_core_we_next``, ``s_core_wdata``, ``s_core_aux``;
the shadow's come in on ``shd_*``. The lockstep adds nothing in series on the
core path. ``lockstep_error_p`` and ``lockstep_error_n`` leave the subsystem
as they are; the single ``lockstep_error`` level goes to the loader's status
and SYS_STATUS. ``mismatch`` and ``mismatch_fields`` are not used (the record
is in the lockstep's registers, slot 1).

Loader, monitor, guard connections
==================================

* kite_jtag drives the guard's bring-up port (``m_dbg_*`` to ``s_dbg_*``),
  its request and grant held during the init (section "Core reset");
  ``sys_status`` is ``{lockstep_error, trace_frozen, fault, core_rst}`` (bit 0
  the core in reset); ``busy`` is not used.
* kite_irqmon observes the core's request as the guard receives it (held
  low while the core is held, section "Core reset"), ``s_core_addr_next``,
  ``s_core_we_next`` and the guard's ``s_core_grant``, and the lines of section
  "Registers and interrupt controller", all through one register stage
  (``kss_mon_pipe``): the monitor sees cycle *t* of the core port and of the
  lines in cycle *t+1*. ``s_core_grant`` settles late in the cycle (it crosses
  the guard, the decode and a target), too late for the monitor's statistics
  in the same cycle; one stage on every observed signal keeps their relative
  timing, so every latency and service time (a difference of two cycle
  numbers) is as without the stage, and only the alarm, the records' cycle
  stamps and the monitor's interrupt (IRQ_STATUS bit 4) come one cycle later.
  The stage's control flops (request, grant, lines) reset to zero; address and
  enables are data.
* The guard's core port takes the core's address, enables and data as they
  are and its request through the hold of section "Core reset"; the guard's
  own ``s_core_pause`` is not used (the subsystem's is the core's request
  without the grant). The guard's memory port goes to the decode; ``fault``,
  ``fault_code``, ``trace_frozen`` are outputs and interrupt and status
  sources.

The core's rule: combinational loops
====================================

The decode's grant depends on the window, so ``m_mem_grant`` depends
combinationally on ``m_mem_addr`` and ``m_mem_req``, and through the guard
``s_core_grant`` and ``s_core_pause`` depend combinationally on
``s_core_addr_next`` and ``s_core_req`` (*kite-guard memory-port guard:
specification*, section "Zero-latency core path"). Therefore:

  **The core's ``s_core_req``, ``s_core_addr_next`` and ``s_core_we_next``
  must not depend combinationally on ``s_core_pause``, ``s_core_grant`` or
  ``s_core_rdata``.**

A core whose next address is chosen by its pause input in the same cycle (a
Plasma core's ``address_next`` multiplexer) forms a loop through the
subsystem; such a core must choose from registered state (the pause of the
previous cycle, or the address register it holds while paused). The
shadow's outputs feed only the comparator, so the rule does not bind them.
Inside the subsystem there is no loop: the scrubber's choice never depends on
``m_ram_grant``, the bridge's ``PSEL`` never on ``PREADY``, the system
completer's grant may depend on ``m_sys_req`` but not the reverse, and the
elaboration check shows it (``make elab-kite_subsys``).

Reset and idle
==============

Every control flop of the five units resets synchronously with ``rst``: the
decode's ``dsel`` to none, the bridge to IDLE with its read data zero and *kept* low, the
mask and the bus-error record to zero, ``core_irq`` to low, ``core_rst`` to
high, the monitor stage's request, grant and lines to zero. The bridge's
captured slot, address, direction and data are data registers, not reset;
nothing uses them outside SETUP, ACCESS and ERROR, which are entered only
from IDLE, whose every cycle loads them. Each block resets as
its specification says.

*Idle* of the subsystem's units: ``dsel`` none, bridge IDLE, no ``PSEL``,
``core_irq`` low, ``core_rst`` high. From any initial state they are idle at
the first reset edge (one cycle of ``rst``).

Timing and implementation
=========================

sky130hd, 50 MHz, slow and fast corners, the guard's sign-off environment
(``flow/kite_subsys/constraint.sdc``: inputs 6 ns after the edge, outputs 6 ns
before it, and for hold an input may change right at the edge and an output
must stay until 0.1 ns after it, ``sky130_fd_sc_hd__buf_2`` driving every input, 0.02 pF on every
output, clock uncertainty 0.25 ns setup and 0.10 ns hold); ``tck`` at 80 ns
as the loader's flow, the crossing paths bounded at 10 ns.

Feed-through paths, each with 8 ns at the slow corner:

* ``s_core_*`` to ``m_ram_*``: guard, decode and scrubber in series, the
  hardest path. The core's request passes one gate of ``kss_reset`` in front
  of the guard, whose other inputs are flops (``core_rst``, kite_scrub's
  ``init_done``). The enables go straight from ``m_mem_we`` into the
  scrubber; only the request is qualified, by a window term computed from
  the address in parallel with the guard's checks, and that request reaches
  ``m_ram_we`` through the scrubber's owner choice (two gates of the decode
  on that branch).
* ``s_core_*`` to ``s_core_grant``/``s_core_pause`` (the window in the grant);
  ``m_ram_grant``, ``m_sys_grant``, ``m_apb_pready`` to ``s_core_grant``;
  ``m_ram_rdata`` (the scrubber's decoder) and ``m_sys_rdata`` to
  ``s_core_rdata``; ``s_core_*`` to ``m_sys_*``, and to ``m_apb_psel`` and
  ``m_apb_penable`` through their one gate (the rest of ``m_apb_*`` comes
  from flops).
* With ``DELAY`` 0: the core port's return to ``shd_in`` (a wire in the
  lockstep).

One register path starts at the core port's late inputs outside the guard:
``s_core_req``, ``s_core_addr_next``, ``s_core_we_next`` and ``s_core_wdata``
through the compare of ``init_write`` (section "Core reset") to the guard's
bring-up slot and to kite_jtag's ``clk``-domain flops through the loader's
grant; it has the full period less the input delay.

All state is flops; no block has a RAM of its own. Size: the five blocks
plus about 160 flops of the subsystem's units.

Targets and the make targets that measure them
==============================================

=========================================================  ===========  ============================
target                                                     figure       measured by
=========================================================  ===========  ============================
``s_core_*`` to ``m_ram_*`` at the slow corner             <= 8 ns      ``make synth-kite_subsys``
every feed-through path, slow corner                       <= 8 ns      ``make synth-kite_subsys``
setup slack at 20 ns, slow and fast corners                >= 0         ``make synth-kite_subsys``
core pause cycles per zero-wait APB access / per error     2 / 1 /      ``make test-kite_subsys``
completion (unmapped slot, sub-word write) / per           2 + W
``PSLVERR`` answered after W wait states
a core reset or a software init meeting a paused access;   no fault,    ``make test-kite_subsys``
a core held in reset requesting through the init; a        every SETUP
loader access during the init or during the core's         with its
CTRL.INIT write                                            ACCESS, the
                                                           loader's
                                                           response
                                                           OKAY
stuck APB completer: abort at exactly the guard's limit,   every abort  ``make test-kite_subsys``
bridge and decode idle in the next cycle
RAM accesses through the subsystem: cycles added against   0            ``make test-kite_subsys``
the guard above kite_scrub alone
lint, elaboration clean (no latch, loop, undriven or       no warning   ``make lint-kite_subsys``,
multiply driven net)                                       unwaived     ``make elab-kite_subsys``
=========================================================  ===========  ============================

The measured figures are in the README, each with the make target that measured it.

Bound checkers
==============

In ``rtl/kite_subsys/sva/`` (file list ``kite_subsys_sva.f``), bound into the
units (the init's rule on the guard's bring-up port, which needs signals of
several units, into the top), each assertion also active from random initial
state after the first reset edge:

* decode: at most one target request per cycle and exactly one with
  ``m_mem_req``, the one its window names; ``m_mem_grant`` only from the
  selected target (no grant term of an unselected target); ``dsel`` matches
  the target granted in the cycle before; ``m_mem_rdata`` zero with no data
  phase; after a cycle with ``m_mem_req`` low, no target request is left:
  scrub request low, bridge idle, ``m_sys_req`` low, ``dsel`` none in the
  next cycle.
* bridge: APB3 sequence (``PENABLE`` only with ``PSEL``; a SETUP is followed
  by its ACCESS, or by the abort, or for slot 4 by a move; a waiting ACCESS
  goes on until ``PREADY`` or the end of the request; ``PSEL`` of one slot at
  most); ``PADDR``, ``PWRITE`` and ``PWDATA`` stable through ACCESS; one SETUP
  per request (no second SETUP before a grant or a withdrawal); grant only in
  ACCESS with ``PREADY`` or in ERROR (the decode's checker: never without the request); no
  ``PSEL`` in the abort cycle of slot 4 or of a write, and after a move only
  slots 0..3; every SETUP of slots 0..3 followed by its ACCESS unless the
  transfer is an aborted write; SETUP only in the cycle after a request;
  no sub-word write sent; bus error only with a completion; read data only in
  the data phase of a read; idle the cycle after a withdrawal.
* reset and hold: ``core_rst`` rises only in the cycle after one in which the
  core was not paused at the guard; the guard's core request is low while
  ``core_rst`` is high or ``init_done`` low, and never falls while the guard
  has the core paused unless the core's own request fell; no bring-up request
  reaches the guard and no grant reaches the loader while ``init_done`` is
  low or a CTRL.INIT write is in flight; in the cycle before ``init_done``
  falls (``rst`` low), the guard holds no accepted bring-up access that has
  not had its response, and accepts none.
* bridge flag: ``init_transfer`` as defined in section "APB bridge".

Verification plan
=================

A system harness in C++ Verilator (``tests/kite_subsys/``, written from this
specification by someone other than the designer), with every bound checker
of the five blocks and of the subsystem compiled in (``--assert``):

* two instruction-set core copies, the shadow fed from ``shd_in``; the four
  13-bit RAM banks with programmable grant latency and error injection; a
  JTAG host that holds the core in reset (``core_rst_req``), loads the GCD
  routine, releases it, and reads results back; an external peripheral on
  ``m_sys_*`` with wait states; an APB completer model on ``m_apb_*`` with
  wait states, ``PSLVERR`` and a stuck mode; interrupts from ``ext_irq``
  served by a handler at the Plasma vector that reads IRQ_STATUS at
  0x2000_0020 and writes IRQ_MASK at 0x2000_0010;
* the blocks' reference models composed into a model of the subsystem,
  checked every cycle at the subsystem's ports;
* directed cases: every window and slot, the two Plasma words, sub-word writes
  to the APB window, unmapped slots, ``PSLVERR``, a stuck completer aborted at
  TIMEOUT (and with the grant in the abort cycle, and one cycle earlier), a
  hold break that moves a paused request between windows, the loader's
  reset request across a system reset, a software init holding the core,
  a core reset (software init, the loader's request) arriving while the
  core's RAM, APB or system-port access is paused, a core held in reset that
  keeps requesting through the reset init, a loader access during the init,
  a loader request that reaches the guard in cycle 0, 1 or 2 of the core's
  CTRL.INIT write, and in the SETUP or ACCESS of a CTRL.INIT write that a
  hold break moved out of the window,
  a hold break granted elsewhere after an internal slot's SETUP,
  bus-error record and clear, the interrupt latency of every source, the
  lockstep pair on an injected shadow fault;
* random traffic on fixed seeds over all windows, reset in operation, random
  initial state; parameter builds: the defaults, ``DELAY`` 0 with
  ``EXT_IRQ_W`` 1, and a small RAM (``RAM_BYTES_LOG2`` 10) with ``TIMEOUT``
  17 and ``EXT_IRQ_W`` 8.

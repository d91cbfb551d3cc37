===================================================
Fribourg-LLC congestion-control engine interface
===================================================

The congestion-control engine paces the packets of a sender's transport over
up to four network paths per flow. The transport rings a doorbell when a flow
has bytes to send. The engine answers with grants, each of which lets the
transport send one packet of the flow and gives its path, its length and its
byte sequence. Every path is paced by a token bucket at its own rate, and in
DCQCN mode the engine adjusts each path's rate from the receiver's congestion
feedback, with the paths of one flow coupled so that together they stay
within the flow's maximum rate. A path that the transport reports as timed
out gets no packets until a hold-down time has passed.

The engine is a block of its own. It shares no state with the Fribourg-LLC
cache or the reduction engine and is used without them. This document
describes what you see at its ports and registers, and it is the reference
for the engine's reference model and tests. The internal structure is
described in *Fribourg-LLC congestion-control engine architecture*.

.. code-block:: text

    db ──► doorbell intake ─┐                      ┌─► grant FIFO ──► gr
                            ├─► event pipeline ────┤
    tick walker ────────────┤   flow state RAMs    └─► scheduler
    fb ──► feedback flags ──┘   rate datapath
    apb ─► registers ──► irq

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Signal
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - The only clock, 400 MHz. Every port is synchronous to its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset. It may be asserted asynchronously and must be
       deasserted synchronously to ``clk``.
   * - ``db_tvalid``, ``db_tready``
     - in, out
     - 1
     - AXI4-Stream handshake of the doorbell stream
   * - ``db_tdata``
     - in
     - 64
     - One doorbell
   * - ``fb_tvalid``, ``fb_tready``
     - in, out
     - 1
     - AXI4-Stream handshake of the feedback stream
   * - ``fb_tdata``
     - in
     - 16
     - One feedback
   * - ``gr_tvalid``, ``gr_tready``
     - out, in
     - 1
     - AXI4-Stream handshake of the grant stream
   * - ``gr_tdata``
     - out
     - 128
     - One grant
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32
     - Data
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - Completion and error
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high

The three streams follow the AXI4-Stream rules. Once ``gr_tvalid`` is high,
it stays high and ``gr_tdata`` stays unchanged until ``gr_tready`` is high.
``db_tready`` depends only on the engine's own state. ``fb_tready`` is high
in every cycle outside reset, so feedback is never stalled. ``gr_tready`` may
stay low for any time, and no grant is lost or changed while it does.

Time
====

The engine counts time in cycles of ``clk`` with a 32-bit time counter that
wraps at 2^32. The counter is zero after reset and advances by one at every
rising edge of ``clk`` at which ``rst_n`` is high. Cycle n is the clock
period in which the counter reads n, so the first cycle after reset ends is
cycle 0. A transfer is taken in cycle n when its handshake completes at the
rising edge that ends cycle n. Every time in this document is a cycle number
in this sense, and ``TIME`` returns the counter.

Stream fields
=============

Fields not named in the tables are ignored on input and zero on output.

Doorbell (``db_tdata``)
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``FLOW``
     - Flow, 0 to 63
   * - 63:32
     - ``BYTES``
     - Bytes added to the flow's unsent bytes, 1 to 2^32 - 1

Feedback (``fb_tdata``)
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``FLOW``
     - Flow, 0 to 63
   * - 9:8
     - ``PATH``
     - Path of the flow, 0 to K - 1
   * - 13:12
     - ``KIND``
     - 1 CNP, 2 LOSS, 3 TIMEOUT; 0 is reserved

Grant (``gr_tdata``)
--------------------

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``FLOW``
     - Flow
   * - 9:8
     - ``PATH``
     - Path on which the packet is sent
   * - 29:16
     - ``LENGTH``
     - Bytes of the packet, 1 to 9,216
   * - 63:32
     - ``SEQUENCE``
     - Byte sequence of the packet's first byte, modulo 2^32
   * - 95:64
     - ``TIME``
     - Decision time: the cycle at which the path's tokens were refilled and
       compared

Flows and grants
================

The engine has 64 flows. Each flow has a configuration that you set while it
is disabled: the path count K (1 to 4), the maximum segment size MSS (64 to
9,216 bytes), the maximum flow rate and the mode, DCQCN or fixed rate. Its
paths are numbered 0 to K - 1.

A flow treats its data as one byte stream. An enabled flow holds a count of
unsent bytes and a 32-bit byte sequence, both zero at enable. A doorbell adds
its ``BYTES`` to the unsent bytes. A grant takes L = min(MSS, unsent) bytes:
it carries the sequence as its ``SEQUENCE`` and L as its ``LENGTH``, then the
sequence advances by L modulo 2^32 and the unsent bytes fall by L. The
transport owns reliability, so a retransmission comes back as a new doorbell.

Rates and tokens
----------------

A rate is in bytes a cycle, unsigned with 8 integer and 12 fraction bits (20
bits, so one unit is 2^-12 bytes a cycle, about 0.78 Mb/s at 400 MHz). Every
path p of a flow has a current rate Rc, a target rate Rt and a token bucket.
Tokens are bytes with 12 fraction bits, signed, and lie from -9,216 bytes to
the burst size ``BURST``. Below, a token value x stands for x x 2^-12 bytes,
so a grant of L bytes subtracts L x 2^12.

A path is up or down. The tokens of an up path grow with time. Between two
times t0 and t1 with the rate unchanged, the tokens become::

    tokens(t1) = min(BURST x 2^12, tokens(t0) + Rc x (t1 - t0))

The product is exact and the burst size is a ceiling on a rising value, so
the tokens at a time do not depend on when they were refilled in between.
The tokens of a down path are zero and do not grow.

A path is eligible at time t when it is up and its tokens at t are zero or
more. A flow is ready when it is enabled, its unsent bytes are above zero and
it has an eligible path. The engine grants ready flows in round-robin order.
A grant decided at time t goes to the eligible path with the most tokens at
t, ties to the lowest path index. The grant subtracts L x 2^12 from that
path's tokens, so the tokens can fall to -MSS, and adds L to that path's byte
counter, which saturates at 2^26 - 1. ``TIME`` carries t.

Grant order
-----------

Grants leave in the order they were decided, and their ``TIME`` values rise
strictly from one grant to the next, whatever their flows. A grant's ``TIME``
lies before the cycle in which the grant first shows on ``gr_tvalid``. So
grants of one flow leave in sequence order, and every byte of a doorbell
that is applied is granted exactly once while the flow stays enabled. While
``gr_tready`` is high from a grant's ``TIME`` on, the grant shows on
``gr_tvalid`` at most 7 cycles after its ``TIME``.

Rate control
============

Feedback only records. Each path of each flow keeps the worst kind recorded
since the flow's last tick, TIMEOUT over LOSS over CNP. Every rate change
happens at a tick of the flow.

Tick schedule
-------------

The tick period T is 2^P cycles, where P is ``PERIOD`` (10 to 17). Flow f
has a tick in every cycle τ with τ mod T = f x T / 64, exactly on that cycle.
The period number of the tick is τ >> P. A tick of a flow that is disabled in
cycle τ does nothing. A tick applies the feedback taken in cycle τ - 2 or
earlier and not yet applied by an earlier tick. Feedback taken in cycle
τ - 1 or later is applied by the next tick.

At a tick each up path among 0 to K - 1 first has its tokens refilled to τ at
the old rate. Then every path among 0 to K - 1 takes exactly one row of the
following table, the first whose state matches, and its recorded feedback is
cleared. In DCQCN mode the paths are taken in the order s, s + 1, ..., s + K
- 1 modulo K, where s = (τ >> P) mod K. In fixed-rate mode the order does not
matter.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State at the tick
     - Action
   * - path up, TIMEOUT recorded
     - The path goes down. Tokens 0, hold count = ``HOLD_TICKS``, i = j = 0,
       byte counter 0. In DCQCN mode also Rt = Rc and Rc = ``RATE_MIN``.
       ``CNT_PATHS_DOWN`` counts it and ``IRQ_STATUS.PATH_DOWN`` is set.
   * - path down
     - Hold count - 1. When it reaches zero the path is up again with tokens
       0. Its rates are kept, so in DCQCN mode it comes back at
       ``RATE_MIN`` with its old Rt.
   * - LOSS recorded, DCQCN mode
     - alpha = 1, then the cut.
   * - CNP recorded, DCQCN mode
     - The cut.
   * - otherwise, DCQCN mode
     - The quiet step.
   * - otherwise, fixed-rate mode
     - Nothing changes.

The cut, with alpha before the update::

    Rt    = Rc
    Rc    = max(RATE_MIN, Rc - ((Rc x alpha) >> 17))
    alpha = alpha - (alpha >> G) + (65536 >> G)
    i = 0, j = 0, byte counter = 0

Every cut is counted in ``CNT_CUTS``. After a LOSS, alpha is 65,536 and Rc
becomes Rc - (Rc >> 1), so Rc halves, rounding up.

The quiet step::

    alpha = alpha - (alpha >> G)
    i = min(i + 1, 15)
    if byte counter >= 2^BYTE_SHIFT:
        j = min(j + 1, 15)
        byte counter = byte counter - 2^BYTE_SHIFT
    then the increase step

The increase step, with F = ``RECOVERY_STEPS``, the new i and j, and
LINE = ``LINE_RATE``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Step
   * - max(i, j) < F
     - Fast recovery: Rt unchanged
   * - i > F and j > F
     - Hyper increase: Rt = min(Rt + ``RATE_HAI``, LINE)
   * - otherwise
     - Additive increase: Rt = min(Rt + ``RATE_AI``, LINE)

In all three cases the new Rc is then A = (Rc + Rt) >> 1 with the new Rt,
limited by the coupled limit below.

Alpha is unsigned with 16 fraction bits (17 bits, 65,536 stands for 1) and
stays from 0 to 65,536. G is ``ALPHA_SHIFT``, so g = 2^-G.

Coupled limit
-------------

The increase step of each path is limited so that the up paths of a flow
together stay within the flow's maximum rate M. When path p takes its step,
let S be the sum of Rc over the paths among 0 to K - 1 that are up at that
moment, with the values left by the paths taken before it in the same tick,
p's own old Rc included. The headroom H = M - S is signed and taken as zero
when it is negative. The new Rc is::

    Rc = max(Rc_old, min(A, Rc_old + H))

The limit never lowers a rate, and cuts, time-outs and paths coming back are
never limited. A path that comes back up at ``RATE_MIN`` can take the sum
above M by at most (K - 1) x ``RATE_MIN``, and the excess shrinks as the
other paths are cut. Because the order starts at a path that rotates with the
period number, no path keeps the first claim on the headroom.

Rt never exceeds LINE, and Rc never exceeds Rt and is never below
``RATE_MIN``.

Fixed-rate mode
---------------

In fixed-rate mode every path runs at the flow's share, Rc = Rt = min(share,
LINE), and a tick changes no rate. Time-out, hold-down and coming back apply
as in the table, and a path comes back at its share. CNP and LOSS are
recorded and counted, and cleared by the tick without any effect.

The share of a maximum M over K paths is computed without a divider::

    share(M, 1) = M
    share(M, 2) = M >> 1
    share(M, 3) = (M x 699051) >> 21
    share(M, 4) = M >> 2

For every M below 2^20 this equals floor(M / K), so K x share(M, K) <= M,
and share(M, K) >= ``RATE_MIN`` whenever M >= K x ``RATE_MIN``.

Enable
------

Enable initializes the flow and its paths 0 to K - 1:

* unsent 0, sequence 0,
* every path up, tokens 0, hold count 0, byte counter 0, i = j = 0, alpha =
  65,536, recorded feedback cleared,
* in DCQCN mode Rc = Rt = min(max(``RATE_INIT``, ``RATE_MIN``), share(M, K),
  LINE),
* in fixed-rate mode Rc = Rt = min(share(M, K), LINE),
* paths K to 3 down, with every field of their state zero.

Let c be the cycle in which the enabling write completes. The tokens are
zero at cycle c, and the flow is enabled from cycle c + 1 on: its first grant
has a ``TIME`` after c, and its first tick is the first τ after c.

Eligibility time
----------------

The engine picks a flow for a grant attempt once its eligibility time has
come. That time is computed after every pass of the flow: for each up path
with negative tokens, the deficit (minus the tokens) times a reciprocal of
Rc, and the minimum over the paths, with zero for a path that is eligible.
The estimate is never later than the true time, so no grant waits for it,
and a flow picked early only takes a pipeline slot and is timed again. The
reciprocal is not visible at the ports. It is defined here so that the rate
datapath can be tested against an independent model.

For a rate R (1 to 2^20 - 1) let n be the index of its leading one (0 to
19) and k the eight bits below it, ``k = ((R << 8) >> n) & 255``. The
reciprocal is the table entry Q = floor(2^24 / (257 + k)) (16 bits) with the
exponent n. Since R < (257 + k) x 2^(n - 8), Q x 2^-(16 + n) is below 1 / R
by at most 1 part in 256. A deficit D (in token units) is estimated to take::

    wait = (D x Q + 2^(16 + n) - 1) >> (16 + n)

cycles, which is never more than ceil(D / R), the true number.

Errors and drops
================

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Action
   * - Doorbell with ``BYTES`` = 0, or for a flow that is disabled in the
       cycle it is taken
     - Dropped, counted in ``CNT_DOORBELL_DROPS``, ``IRQ_STATUS.DOORBELL_DROP``
       set
   * - Doorbell whose ``BYTES`` would take the flow's unsent bytes past 2^32
       - 1 when it is applied
     - Dropped, counted, interrupt as above; the unsent bytes are unchanged
   * - Feedback for a flow that is disabled in the cycle it is taken, with
       ``PATH`` at or above K, or with ``KIND`` = 0
     - Dropped, counted in ``CNT_FEEDBACK_DROPS``,
       ``IRQ_STATUS.FEEDBACK_DROP`` set
   * - APB access refused (section `APB4 accesses`_)
     - ``apb_pslverr`` set, nothing changes

Every doorbell taken is counted in ``CNT_DOORBELLS``, dropped or not. Every
feedback taken and not dropped is counted in ``CNT_CNPS``, ``CNT_LOSSES`` or
``CNT_TIMEOUTS`` by its kind, also when its path is down.

Meeting requests
================

Doorbell and grant
  A doorbell of flow f taken in cycle t is applied before every grant of f
  with a ``TIME`` of t + 8 or later. A grant of f with an earlier ``TIME`` may
  or may not see it, and that order is free. Doorbells of one flow are
  applied in the order taken. The overflow check is made with the unsent
  bytes at the moment of application.

Feedback and tick
  Feedback taken in cycle τ - 2 or earlier is applied by the tick at τ, and
  feedback taken later by the next tick of its flow. Within one period the
  order of feedback does not matter, since only the worst kind counts.

Tick and grant
  No grant of a flow has the ``TIME`` of one of its ticks. Grants with an
  earlier ``TIME`` use the state before the tick and grants with a later one
  the state after it.

Disable and grant
  Let c be the cycle in which a write that disables flow f completes. Every
  grant of f with a ``TIME`` of c - 4 or earlier leaves. A grant with a
  ``TIME`` from c - 3 to c may or may not be made. No grant of f has a later
  ``TIME``. A grant that is not made leaves its bytes unsent.

Enable, disable and the streams
  A doorbell or feedback is checked against the enable state of the cycle in
  which it is taken. With an enabling write completing in cycle c, it is
  dropped in cycle c or earlier and accepted from c + 1 on. With a disabling
  write completing in c, it is accepted in cycle c or earlier and dropped
  from c + 1 on. A doorbell accepted before a disable may be applied after
  it, which has no visible effect, since the flow is BUSY until the doorbell
  is applied and enable clears the unsent bytes.

Register access and tick
  A tick at τ uses the global parameters written by accesses that completed
  before τ. A read of a flow's state (section `Flow state reads`_) returns
  the state after every tick of the flow before the access's setup cycle,
  and a tick from the setup cycle to the completing cycle may be included or
  not.

Configuration and the flow's own traffic
  Configuration writes and enables are refused while the flow is enabled or
  BUSY, so they never meet its traffic. A change of a global parameter
  applies from the next tick of each flow, and a change of ``RATE_INIT``
  from the next enable.

Interrupt
  When a status event and a clearing write meet in one cycle, the bit stays
  set.

Reset
=====

``rst_n`` resets the whole engine. While it is low, ``db_tready``,
``fb_tready``, ``gr_tvalid`` and ``apb_pready`` are low, so no port accepts a
transfer, ``irq`` is low, every grant and doorbell inside the engine is lost,
and every register goes to its reset value. After reset every flow is
disabled with its reset configuration and zero state, and the time counter
starts at zero.

In cycle 0 ``db_tready`` and ``fb_tready`` are high and an APB access may
start. The engine then spends up to 80 cycles clearing its flow state.
Accesses to global registers complete without wait states meanwhile, and
doorbells and feedback are dropped because every flow is disabled. Accesses
that go through the event pipeline wait until the clearing is done.

Register map
============

APB4 accesses
-------------

Accesses to the registers of section `Flow registers`_ and `Flow state
reads`_ go through the engine's event pipeline and complete with wait states,
within 64 cycles of their setup cycle once the clearing after reset is done.
``FLOW_CONTROL`` with ``ENABLE`` = 0 is an exception and completes without
wait states. Every other access completes without wait states.

``apb_pready`` is low while ``rst_n`` is low. ``apb_prdata`` is zero except
in the completing cycle of a read, and ``apb_pslverr`` is low except in a
completing cycle. On a write, a byte whose ``apb_pstrb`` bit is low keeps its
old value, and the checks below are made on the merged value. A write that is
refused sets ``apb_pslverr`` and changes nothing. The cases are:

* an address that is not in the register map, which also reads zero with
  ``apb_pslverr`` set,
* a write to a read-only register,
* a write of an out-of-range value to a field,
* a write that the register's own rules refuse, as listed with each register.

Reserved bits read zero and ignore writes without an error.

Summary
-------

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 14 40

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x46524301
     - Block identifier
   * - 0x004
     - ``TIME``
     - RO
     - 0x00000000
     - Time counter in the setup cycle of the read
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - Sticky interrupt causes
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Interrupt enables
   * - 0x010
     - ``CNT_DOORBELLS``
     - RO
     - 0x00000000
     - Doorbells taken
   * - 0x014
     - ``CNT_DOORBELL_DROPS``
     - RO
     - 0x00000000
     - Doorbells dropped
   * - 0x018
     - ``CNT_GRANTS``
     - RO
     - 0x00000000
     - Grants taken on ``gr``
   * - 0x01C
     - ``CNT_GRANTED_BYTES``
     - RO
     - 0x00000000
     - Sum of ``LENGTH`` of the grants taken on ``gr``
   * - 0x020
     - ``CNT_CNPS``
     - RO
     - 0x00000000
     - CNP feedback accepted
   * - 0x024
     - ``CNT_LOSSES``
     - RO
     - 0x00000000
     - LOSS feedback accepted
   * - 0x028
     - ``CNT_TIMEOUTS``
     - RO
     - 0x00000000
     - TIMEOUT feedback accepted
   * - 0x02C
     - ``CNT_FEEDBACK_DROPS``
     - RO
     - 0x00000000
     - Feedback dropped
   * - 0x030
     - ``CNT_CUTS``
     - RO
     - 0x00000000
     - Cuts made at ticks
   * - 0x034
     - ``CNT_PATHS_DOWN``
     - RO
     - 0x00000000
     - Paths taken down at ticks
   * - 0x040
     - ``PERIOD``
     - RW
     - 0x0000000C
     - P in bits 4:0, the tick period 2^P cycles, 10 to 17
   * - 0x044
     - ``RATE_MIN``
     - RW
     - 0x00000100
     - Minimum rate in bits 19:0, 1 to ``LINE_RATE``
   * - 0x048
     - ``LINE_RATE``
     - RW
     - 0x000FFFFF
     - Line rate in bits 19:0, ``RATE_MIN`` to 2^20 - 1
   * - 0x04C
     - ``BURST``
     - RW
     - 0x00004000
     - Burst size in bytes in bits 15:0, 64 to 65,535
   * - 0x050
     - ``RATE_AI``
     - RW
     - 0x00000400
     - Additive increase step in bits 19:0, 0 to 2^20 - 1
   * - 0x054
     - ``RATE_HAI``
     - RW
     - 0x00002000
     - Hyper increase step in bits 19:0, 0 to 2^20 - 1
   * - 0x058
     - ``RATE_INIT``
     - RW
     - 0x000FFFFF
     - Rate at enable in DCQCN mode in bits 19:0, 1 to 2^20 - 1
   * - 0x05C
     - ``ALPHA_SHIFT``
     - RW
     - 0x00000004
     - G in bits 3:0, with g = 2^-G, 1 to 10
   * - 0x060
     - ``RECOVERY_STEPS``
     - RW
     - 0x00000005
     - F in bits 3:0, 1 to 14
   * - 0x064
     - ``BYTE_SHIFT``
     - RW
     - 0x00000011
     - ``BYTE_SHIFT`` in bits 4:0, B = 2^BYTE_SHIFT bytes, 6 to 24
   * - 0x068
     - ``HOLD_TICKS``
     - RW
     - 0x00000004
     - Ticks a timed-out path stays down in bits 7:0, 1 to 255
   * - 0x080
     - ``STATE_SELECT``
     - RW
     - 0x00000000
     - Flow and path that the state reads return
   * - 0x084 to 0x0A0
     - ``STATE_*``
     - RO
     - see below
     - State of the selected flow and path
   * - 0x400 + 16f
     - ``FLOW_CONFIGf``, f = 0 to 63
     - RW
     - 0x04000001
     - Paths, mode and MSS of flow f
   * - 0x404 + 16f
     - ``FLOW_MAX_RATEf``
     - RW
     - 0x000FFFFF
     - Maximum rate M of flow f
   * - 0x408 + 16f
     - ``FLOW_CONTROLf``
     - RW
     - 0x00000000
     - Enable of flow f
   * - 0x40C + 16f
     - ``FLOW_STATUSf``
     - RO
     - 0x00000000
     - State of flow f

Every other address in the 4 KiB space is unmapped.

Global parameters
-----------------

Each parameter register holds one field in its low bits, with the bits and
the range given in the summary. The range is checked on the field, and the
bits above it are reserved. A write outside the range is refused.

``PERIOD``, ``RATE_MIN``, ``LINE_RATE`` and ``BURST`` set the time base and
the limits that every enabled flow relies on, so a write to any of them is
refused while any flow is enabled. ``RATE_MIN`` must also stay at or below
``LINE_RATE``, so a write of ``RATE_MIN`` above ``LINE_RATE`` or of
``LINE_RATE`` below ``RATE_MIN`` is refused. The other parameters may be
written at any time and apply from the next tick of each flow
(``RATE_INIT`` from the next enable).

Counters
--------

The ten counters count modulo 2^32 and are cleared only by reset. They move
a few cycles after the event that they count, so compare them only while the
engine is idle. Each doorbell taken moves ``CNT_DOORBELLS`` and, if it is
dropped, ``CNT_DOORBELL_DROPS``. Each feedback taken moves exactly one of
``CNT_CNPS``, ``CNT_LOSSES``, ``CNT_TIMEOUTS`` and ``CNT_FEEDBACK_DROPS``.

IRQ_STATUS and IRQ_ENABLE
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``DOORBELL_DROP``
     - A doorbell is dropped
   * - 1
     - ``FEEDBACK_DROP``
     - A feedback is dropped
   * - 2
     - ``PATH_DOWN``
     - A tick takes a path down

A status bit is set by its event, whatever ``IRQ_ENABLE`` holds, and stays
set until you write one to it. ``irq`` is high while any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``.

Flow registers
--------------

``FLOW_CONFIGf``:

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``PATHS``
     - K, 1 to 4
   * - 4
     - ``FIXED``
     - 0 DCQCN, 1 fixed rate
   * - 29:16
     - ``MSS``
     - Maximum segment size in bytes, 64 to 9,216

``FLOW_MAX_RATEf`` holds M in bits 19:0.

A write to ``FLOW_CONFIGf`` or ``FLOW_MAX_RATEf`` is refused while flow f is
enabled or BUSY, with a field out of range, or when it would leave M below K
x ``RATE_MIN``.

``FLOW_CONTROLf`` holds ``ENABLE`` in bit 0:

* Writing 1 to a disabled flow enables it as section `Enable`_ describes.
  The write is refused when the flow is BUSY or when its M is below K x
  ``RATE_MIN``.
* Writing 1 to an enabled flow is refused.
* Writing 0 disables the flow at once. Its grant attempts stop, grants
  already decided still leave, and its doorbells and feedback are dropped
  from the next cycle on. Writing 0 to a disabled flow does nothing.

``FLOW_STATUSf``:

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLED``
     - The flow is enabled
   * - 1
     - ``BUSY``
     - A doorbell, pass or grant of the flow is inside the engine
   * - 11:8
     - ``PATHS_UP``
     - Bit p is set while path p is up

``BUSY`` is set from the cycle a doorbell of the flow is accepted, a grant
attempt, doorbell or enable of the flow enters the event pipeline, or a
grant of the flow is decided, until all of them have left: doorbells
applied or dropped, passes written back and grants taken on ``gr``. Once a
flow is disabled and its last grant is taken, ``BUSY`` falls within 32
cycles. A disabled flow's ticks do not make it BUSY.

Flow state reads
----------------

``STATE_SELECT`` holds the flow in bits 5:0 and the path in bits 9:8. The
registers below return the state of that flow and path as it stands when the
read passes through the event pipeline, which lies between the setup cycle
and the completing cycle of the read.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Address
     - Name
     - Content
   * - 0x084
     - ``STATE_UNSENT``
     - The flow's unsent bytes
   * - 0x088
     - ``STATE_SEQUENCE``
     - The flow's byte sequence
   * - 0x08C
     - ``STATE_RATE_CURRENT``
     - Rc in bits 19:0
   * - 0x090
     - ``STATE_RATE_TARGET``
     - Rt in bits 19:0
   * - 0x094
     - ``STATE_ALPHA``
     - alpha in bits 16:0
   * - 0x098
     - ``STATE_TOKENS``
     - Tokens refilled to the cycle of the read's pass, sign-extended to 32
       bits, 12 fraction bits
   * - 0x09C
     - ``STATE_PATH``
     - ``UP`` in bit 0, hold count in bits 15:8, i in bits 19:16, j in bits
       23:20
   * - 0x0A0
     - ``STATE_BYTES``
     - Byte counter in bits 25:0

After reset every flow's state reads zero. A flow keeps its state when it
is disabled, until it is enabled again. The tokens of its up paths go on
refilling at Rc up to ``BURST``.

Performance
===========

These figures hold at the engine's ports and are measured by its
performance tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Figure
   * - Grant rate, many flows
     - At least one grant every two cycles with sixteen or more ready flows
       in fixed-rate mode, rates at the top and MSS 64, while doorbells and
       feedback each arrive once every eight cycles
   * - Grant rate, one flow
     - At least one grant every eight cycles for one flow alone
   * - Pacing
     - In fixed-rate mode the bytes granted on each path over any interval
       of I cycles stay below Rc x I x 2^-12 + ``BURST`` + MSS, and over
       100,000 cycles reach at least 99% of Rc x I x 2^-12, for all 64 flows
       with four paths at mixed rates, each flow needing at most one grant
       every eight cycles and all together less than one every two cycles
   * - Grant latency
     - At most 24 cycles from a doorbell taken to its first grant on
       ``gr_tvalid``, with no doorbell, pass or grant of another flow in the
       engine, at any offset from the flow's own tick, and tokens available

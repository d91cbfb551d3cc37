=========================================
Fribourg-LLC reduction engine interface
=========================================

The reduction engine adds up vectors that several workers send over the
network, one chunk at a time. Every worker of a job sends its part of a chunk
as one packet. The engine adds the parts of the chunk element by element and,
once every worker's part has arrived, sends the reduced chunk back in one
RESULT packet that the switch pipeline replicates to every worker. Packets can
be lost in both directions, so the engine counts every part exactly once and
answers a worker that sends its part again after the chunk completed with a
RESEND packet that carries the same result.

The engine is a block of its own. It shares no state with the Fribourg-LLC
cache and is used without it. This document describes what you see at its
ports and registers, and it is the reference for the engine's reference model
and tests. The internal structure is described in *Fribourg-LLC reduction
engine architecture*.

.. code-block:: text

    in ──► ingress ──► slot table ──► accumulator ──► egress ──► out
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
   * - ``in_tvalid``, ``in_tready``
     - in, out
     - 1
     - AXI4-Stream handshake of the contribution stream
   * - ``in_tdata``
     - in
     - 256
     - Header or payload beat
   * - ``in_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``in_tuser``
     - in
     - 1
     - The beat is damaged
   * - ``out_tvalid``, ``out_tready``
     - out, in
     - 1
     - AXI4-Stream handshake of the result stream
   * - ``out_tdata``
     - out
     - 256
     - Header or payload beat
   * - ``out_tlast``
     - out
     - 1
     - Last beat of a packet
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

Both streams follow the AXI4-Stream rules. Once ``out_tvalid`` is high, it
stays high and ``out_tdata`` and ``out_tlast`` stay unchanged until
``out_tready`` is high. ``in_tready`` may depend on nothing but the engine's
own state, and the engine never waits for ``in_tvalid`` before raising it.
``out_tlast`` is low while ``out_tvalid`` is low.

Packets
=======

A packet is a header beat followed by payload beats. The header uses the low
34 bits of ``TDATA``:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``JOB``
     - Job number, 0 to 7
   * - 13:8
     - ``SLOT``
     - Slot within the job's range, counted from the job's first slot
   * - 16
     - ``VERSION``
     - Version of the slot, 0 or 1
   * - 28:24
     - ``RANK``
     - The worker's rank within the job, 0 to N-1
   * - 33:32
     - ``KIND``
     - In output packets: 1 for RESULT, 2 for RESEND. Ignored on input.

The engine reads only ``JOB``, ``SLOT``, ``VERSION`` and ``RANK`` of an input
header and ignores every other bit. Every header bit that the table does not
name is zero in an output header.

A contribution carries a worker's part of one chunk. It is a header beat
followed by exactly ``BEATS`` payload beats of 256 bits, where ``BEATS`` (P,
1 to 8) is set per job, and ``in_tlast`` is high on the last payload beat
only.

The engine sends two kinds of packet, each a header beat and P payload beats,
with ``out_tlast`` high on the last payload beat:

* a RESULT, sent once when the chunk completes, carrying the reduced chunk.
  ``SLOT``, ``VERSION`` and ``JOB`` name the chunk, and ``RANK`` is the rank of
  the worker whose part completed it. The switch pipeline sends it to every
  worker of the job.
* a RESEND, which carries the same data as the chunk's RESULT to the one
  worker named by ``RANK``.

Jobs and slots
==============

The engine has 64 slots, and each slot has two versions. Each of the eight
jobs owns a range of consecutive slots, from ``BASE`` to ``BASE + COUNT - 1``,
and has its own worker count N (``WORKERS``, 1 to 32), payload length P
(``BEATS``), operation and lane width. Slot s of a job's header is slot
``BASE + s`` of the engine.

A chunk lives in one version of one slot. Each slot version holds a seen mask
with one bit for each rank, a count of the parts taken for the chunk under
way (0 to N-1), and P beats of data. The two versions let a worker start its
next chunk on a slot while other workers are still waiting for the result of
the previous one.

Slot protocol
-------------

A contribution of job j with ``SLOT`` s, ``VERSION`` v and ``RANK`` r that
passes the checks of section `Errors`_ acts on version v of slot
``BASE + s``. Let ``seen[v]`` and ``count[v]`` be the state of that version
and ``!v`` the other version. The contribution does exactly one of the
following.

.. list-table::
   :header-rows: 1
   :widths: 15 12 73

   * - r in ``seen[v]``
     - ``count[v]``
     - Action
   * - no
     - 0
     - Set r in ``seen[v]`` and clear r in ``seen[!v]``. The payload becomes
       the stored data and the count becomes 1. If N = 1, the count stays 0
       and a RESULT is sent.
   * - no
     - above 0
     - Set r in ``seen[v]`` and clear r in ``seen[!v]``. Each payload element
       is combined with the stored element by the job's operation, and the
       count rises by one. When the count reaches N, it becomes 0 and a
       RESULT is sent.
   * - yes
     - 0
     - The chunk is complete. A RESEND of the stored data is sent to rank r.
       No state changes.
   * - yes
     - above 0
     - The part has already been taken. The packet is dropped and counted in
       ``CNT_DUPLICATES``. No state changes.

A RESULT carries the data as it stands after the completing part was
combined. The stored data of a version stays until the first part of the next
chunk on that version replaces it, so a RESEND can be answered until then.

Workers and network
-------------------

The protocol gives each worker its result exactly once per chunk, whatever
packets the network loses, as long as the workers and the network keep two
rules:

* A worker sends its part of the next chunk on a slot, with the other
  version, only after it has received the result (RESULT or RESEND) of the
  chunk it last sent on that slot. While it waits, it sends the same packet
  again whenever its own time-out expires.
* The network may drop any packet, but it delivers each worker's packets in
  the order that the worker sent them, and the RESULT and RESEND packets of a
  slot to each worker in the order that the engine sent them.

Under these rules a version is started again only after every worker has
moved to the other version, and so after every worker has had its result, and
no late copy of a part can arrive after its sender's next part. The engine
does not detect a break of either rule. Without the order rule, a copy of a
part that is delayed past its sender's part of the next chunk finds the
sender absent from ``seen[v]`` and a count of 0, and starts the completed
version again. The other workers' copies are then taken as duplicates, and a
worker whose RESULT was lost waits for ever.

Operations
----------

The payload and the stored data are vectors of lanes of 8, 16 or 32 bits,
set per job by ``LANE``. Lane i of a beat is ``TDATA[i*W+W-1:i*W]`` for lane
width W, so a beat holds 32, 16 or 8 lanes. No carry or borrow crosses a
lane.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - ``OP``
     - Name
     - Result of combining stored lane a with payload lane b
   * - 0
     - ``SUM``
     - ``(a + b) mod 2^W``
   * - 1
     - ``SUM_SAT``
     - ``min(a + b, 2^W - 1)``, both unsigned
   * - 2
     - ``MAX_S``
     - The larger of a and b as two's-complement numbers
   * - 3
     - ``MAX_U``
     - The larger of a and b as unsigned numbers
   * - 4
     - ``MIN_S``
     - The smaller of a and b as two's-complement numbers
   * - 5
     - ``MIN_U``
     - The smaller of a and b as unsigned numbers

Each operation is commutative and associative, so a chunk's result is the
same in any order of arrival, and losses and resends never change it. The
first part of a chunk is stored as it is. ``SUM_SAT`` sets the job's
``SATURATED`` flag when a combination clamps a lane, that is when ``a + b``
exceeds ``2^W - 1``. The flag is set for a chunk exactly when the exact sum of
some lane exceeds ``2^W - 1``, whatever the order of its parts. Signed
saturation is not offered because its result depends on the order (with
8-bit lanes, 100 + 100 - 100 gives 27 in one order and 100 in another).

Errors
======

The engine checks a contribution as it arrives and processes it only once
its last beat has arrived and every check has passed, so a dropped packet
changes no slot state. Each packet that is dropped is counted once:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - ``JOB`` names a job that is not enabled (disabled, or being cleared)
       when the header is taken
     - Dropped with every beat up to ``in_tlast``, counted in
       ``CNT_DISABLED``. No other check is made.
   * - ``SLOT`` is ``COUNT`` or more, or ``RANK`` is N or more
     - Dropped, counted in ``CNT_MALFORMED``
   * - ``in_tlast`` on the header or on a payload beat before beat P
     - Dropped at that beat, counted in ``CNT_MALFORMED``
   * - ``in_tlast`` low on payload beat P
     - Dropped, counted in ``CNT_MALFORMED``. The following beats up to and
       including the next beat with ``in_tlast`` high are taken and
       discarded.
   * - ``in_tuser`` high on any beat of the packet
     - Dropped, counted in ``CNT_MALFORMED``
   * - A register write listed as refused in section `Register map`_
     - ``apb_pslverr``, and nothing changes

A packet with several faults of the malformed kind is counted once. A
malformed drop sets ``IRQ_STATUS.MALFORMED``. The first beat after a beat
with ``in_tlast`` high is always taken as a header.

Ordering
========

Contributions are processed in the order that their headers were taken, and
each sees the slot state that every earlier contribution left. Output packets
leave in the order of the contributions that caused them, and their beats are
never interleaved.

An enable or disable takes effect at the end of the cycle in which its write
completes (the access phase with ``apb_pready`` high). A header taken in that
cycle or earlier is checked against the job's earlier state, and a header
taken in any later cycle against the new one. A disable does not stop a
packet whose header was taken before it: that packet is processed as usual,
and the job is ``BUSY`` until it has left the engine. A disable therefore
pauses a job. Its packets dropped meanwhile look like losses to the workers,
whose resends complete the chunks after the job is enabled again.

A job is ``BUSY`` from the cycle after the header of one of its packets is
taken while it is enabled until that packet has left the engine: dropped,
written into the slot state with no output packet, or sent with the last beat
of its output packet taken. ``BUSY`` clears within 16 cycles of the last such
event when nothing else of the job is in flight. A contribution that sends no
packet has left the engine, and the counters show it, within 84 cycles of the
later of its last beat and the departure of the packet ahead of it. A packet
of a job that is not enabled never makes it busy.

Register map
============

APB4 accesses
-------------

Every access completes without wait states. ``apb_pready`` is low while
``rst_n`` is low. ``apb_prdata`` is zero except in the access phase of a
read, and ``apb_pslverr`` is low except in an access phase. On a write, a byte whose ``apb_pstrb`` bit is low keeps its
old value, and the checks below are made on the merged value. A write that is
refused sets ``apb_pslverr`` and changes nothing at all. The cases are:

* an address that is not in the register map, which also reads zero with
  ``apb_pslverr`` set,
* a write to a read-only register,
* a write of a reserved encoding or an out-of-range value to a field,
* a write that the register's own rules refuse, as listed with each register.

The engine decodes an access in its setup phase. A write is checked against
the state in the setup cycle, which is also the state that a read returns,
and a write that is taken changes the state at the end of its access cycle.
Events of the setup and access cycles take effect after the check. Because ``BUSY`` and the end of a walk follow the
engine's internal timing, a write made while a job's ``BUSY`` or
``CLEARING`` may be about to fall can be taken or refused. The counters
move a few cycles after the packet that they count, and section Ordering
bounds that delay for a contribution that sends no packet. Compare them
only while the engine is idle.

Reserved bits read zero and ignore writes without an error. ``irq`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. A status bit is
set by its event and stays set until you write one to it. When an event and a
clearing write meet in one cycle, the bit stays set.

Summary
-------

.. list-table::
   :header-rows: 1
   :widths: 16 20 8 14 42

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x46525201
     - Block identifier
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
     - ``CNT_ACCEPTED``
     - RO
     - 0x00000000
     - Contributions that passed every check
   * - 0x014
     - ``CNT_RESULTS``
     - RO
     - 0x00000000
     - RESULT packets
   * - 0x018
     - ``CNT_RESENDS``
     - RO
     - 0x00000000
     - RESEND packets
   * - 0x01C
     - ``CNT_DUPLICATES``
     - RO
     - 0x00000000
     - Contributions dropped as duplicates
   * - 0x020
     - ``CNT_MALFORMED``
     - RO
     - 0x00000000
     - Packets dropped as malformed
   * - 0x024
     - ``CNT_DISABLED``
     - RO
     - 0x00000000
     - Packets dropped because their job was not enabled
   * - 0x100 + 16j
     - ``JOB_CFGj``, j = 0 to 7
     - RW
     - 0x01010100
     - Slot range, worker count and payload length of job j
   * - 0x104 + 16j
     - ``JOB_OPj``
     - RW
     - 0x00000000
     - Operation and lane width of job j
   * - 0x108 + 16j
     - ``JOB_CTRLj``
     - RW
     - 0x00000000
     - Enable and CLEAR of job j
   * - 0x10C + 16j
     - ``JOB_STATUSj``
     - RO, W1C
     - 0x00000000
     - State of job j

Every other address in the 4 KiB space is unmapped.

Counters
--------

The six counters count modulo 2^32 and are cleared only by reset. Each packet
taken on ``in_*`` moves exactly one of ``CNT_ACCEPTED``, ``CNT_MALFORMED`` and
``CNT_DISABLED``. Each accepted contribution then either is taken into its
chunk, or moves ``CNT_RESENDS`` or ``CNT_DUPLICATES``. ``CNT_RESULTS`` counts
the RESULT packets when they are decided, which may be before they are sent.
Once the engine is idle, ``CNT_ACCEPTED`` equals the parts taken plus
``CNT_RESENDS`` plus ``CNT_DUPLICATES``.

IRQ_STATUS and IRQ_ENABLE
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``MALFORMED``
     - A packet is dropped as malformed
   * - 1
     - ``SATURATED``
     - A ``SUM_SAT`` combination of any job clamps a lane
   * - 2
     - ``CLEAR_DONE``
     - A CLEAR walk ends

``IRQ_ENABLE`` has the same bits. Bits 31:3 of both are reserved.

JOB_CFGj
--------

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``BASE``
     - First slot of the job's range
   * - 14:8
     - ``COUNT``
     - Number of slots, 1 to 64
   * - 21:16
     - ``WORKERS``
     - Worker count N, 1 to 32
   * - 27:24
     - ``BEATS``
     - Payload beats P of every packet, 1 to 8

A write is refused when ``COUNT`` is 0 or above 64, ``BASE + COUNT`` is above
64, ``WORKERS`` is 0 or above 32, or ``BEATS`` is 0 or above 8. It is also
refused while the job is enabled, ``BUSY`` or ``CLEARING``. A write that is
taken clears the job's ``CLEAN`` bit, even when it writes the value that the
register already holds.

JOB_OPj
-------

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``OP``
     - Operation, 0 to 5, as in section `Operations`_
   * - 5:4
     - ``LANE``
     - Lane width: 0 for 8 bits, 1 for 16 bits, 2 for 32 bits

A write is refused when ``OP`` is above 5 or ``LANE`` is 3, and while the job
is enabled, ``BUSY`` or ``CLEARING``. A write that is taken clears the job's
``CLEAN`` bit.

JOB_CTRLj
---------

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - The job takes packets while this bit is one
   * - 1
     - ``CLEAR``
     - Write one to start a CLEAR walk of the job's slots. Reads zero.

Two jobs overlap when their ranges share a slot. A write is taken or refused
as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Write
     - Outcome
   * - ``ENABLE`` 1, ``CLEAR`` 1
     - Refused
   * - ``ENABLE`` 0, ``CLEAR`` 0
     - Taken. An enabled job is disabled (paused).
   * - ``ENABLE`` 1, ``CLEAR`` 0, job enabled
     - Taken, nothing changes
   * - ``ENABLE`` 1, ``CLEAR`` 0, job disabled
     - Refused while the job is not ``CLEAN``, is ``CLEARING``, or overlaps
       another job that is enabled, ``BUSY`` or ``CLEARING``. Otherwise the
       job is enabled. Its own ``BUSY`` does not refuse it.
   * - ``ENABLE`` 0, ``CLEAR`` 1
     - Refused while the job is enabled, ``BUSY`` or ``CLEARING``, or
       overlaps another job that is enabled, ``BUSY`` or ``CLEARING``.
       Otherwise the job becomes ``CLEARING`` and a walk is queued.

A CLEAR walk zeroes the seen masks and counts of both versions of every slot
in the job's range. It does not change the stored data, because the first
part of the next chunk replaces it. Walks run one at a time. A walk that is
queued while another runs waits for it, and walks waiting together start in
the order of their job numbers. A walk of C slots ends within C + 16 cycles
of its start when the engine holds no packet, and later when packets of other
jobs keep the slot table busy. At its end the job is ``CLEAN``, no longer
``CLEARING``, and ``IRQ_STATUS.CLEAR_DONE`` is set.

Enable and disable leave the slot state as it is. Only a CLEAR starts a job's
chunks afresh. A job is ``CLEAN`` while its slots hold no state but its own
and that of the walk that cleared them. It stops being ``CLEAN`` when a
configuration write to it is taken, and when an enable or a CLEAR of another
job whose range overlaps its own is taken, because that job may change the
shared slots. After reset every job is disabled and not ``CLEAN``, so a job
must be cleared once before it is enabled.

The overlap rule keeps a CLEAR walk and a newly enabled job away from the
slots of every packet still in flight. A job that is disabled with packets
queued behind a stalled output is ``BUSY``, so no other job can be enabled
or cleared on its slots until those packets have left.

JOB_STATUSj
-----------

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``ENABLED``
     - Copy of ``JOB_CTRLj.ENABLE``
   * - 1
     - ``CLEAN``
     - Set when a CLEAR walk of the job ends. Cleared by reset, by a
       configuration write to the job that is taken, and by an enable or
       CLEAR of an overlapping job that is taken
   * - 2
     - ``CLEARING``
     - A CLEAR walk of the job is queued or running
   * - 3
     - ``BUSY``
     - A packet of the job is in the engine, as section `Ordering`_ defines
   * - 4
     - ``SATURATED``
     - Sticky: a ``SUM_SAT`` combination of the job clamped a lane. Write one
       to clear it.

Bits 3:0 are read-only, and a write to them is ignored without an error.

Reset
=====

Reset disables every job and leaves it not ``CLEAN``, returns every register
to its reset value, zeroes the counters and the interrupt bits, and drops
every packet held in the engine, including a packet whose beats are still
arriving. The slot state and the stored data are not reset, and a CLEAR walk
makes the slot state valid again.

While ``rst_n`` is low, ``in_tready``, ``out_tvalid``, ``apb_pready`` and
``irq`` are low, so no port takes a transfer, and an APB manager must not
start an access. In the first cycle after reset ``in_tready`` and
``apb_pready`` are still low, and from the second cycle every port works. A
beat offered in the first cycle is taken in the second and is a header, and
an APB access whose setup phase is in the first cycle completes in its
access phase in the second, as usual.
A sender that was in the middle of a packet when reset came must start again
with a header. The engine has no other reset.

Performance
===========

With ``out_tready`` high, the engine takes one beat a cycle with
``in_tready`` never low, for every P and N, every operation and lane width,
with contributions back to back on one slot version or on different slots,
including N = 1, where every contribution produces a RESULT. ``in_tready``
goes low only when the engine's packet buffer, which holds 32 payload beats,
has no room for the beats already taken.

With the engine idle, the header of a RESULT appears on ``out_tvalid`` at
most 10 cycles after the cycle in which the last beat of the completing
contribution was taken.

==========================
Fribourg-LLC interface
==========================

Fribourg-LLC is a 2 MiB shared last-level cache for a network telemetry
processor. It is built from four slices, and every slice holds 512 sets of
16 ways of 64-byte lines. Two AXI5 subordinate ports carry the cores' reads,
writes and atomics. An AXI4 manager port reaches memory. A digest stream feeds
the sketch engine, which updates count-min or count-sketch counters in the
cache, and a stash stream writes sampled packet headers into a ring of cache
lines. You configure the block through APB4 registers, and it raises one level
interrupt.

This document describes what you see at the ports and registers. It is the
reference for the reference model and the tests. The internal structure is
described in *Fribourg-LLC architecture*.

.. code-block:: text

    s0_axi ──► ingress 0 ─┐                   ┌─ slice 0 ─┐
    s1_axi ──► ingress 1 ─┤                   ├─ slice 1 ─┤
    dig ─────► sketch ────┼──── crossbar ─────┤           ├── memory ──► m_axi
    stash ───► stash ─────┤                   ├─ slice 2 ─┤   interface
    apb ─────► registers ─┴─ maintenance      └─ slice 3 ─┘
                   │
                   └──► irq

Address mapping
===============

Addresses are byte addresses of 40 bits. The line address ``LA`` is
``addr[39:6]``. A line lives in exactly one slice, given by the XOR of the
seventeen 2-bit groups of ``LA``:

.. code-block:: text

    slice(LA) = LA[1:0] ^ LA[3:2] ^ LA[5:4] ^ ... ^ LA[33:32]

Within its slice the line maps to set ``LA[10:2]``. The four lines of an
aligned 256-byte group therefore fall in four different slices and in the same
set. Two lines compete for the same 16 ways only when they have the same slice
and the same set.

Every access carries a partition number from 0 to 7. A partition owns a way
mask (``PART_MASKp``) and a lane mode for atomics (``PART_MODEp``). A lookup
hits in any way of the set, whatever the masks are. A miss allocates only in
a way of its own partition's mask, as the mask stands when the access passes
the slice's tag lookup, and the line it installs is owned by that partition.
The allocation may evict a line owned by any partition, as long as the way
is in the allocating partition's mask. If you want partitions isolated, give
them disjoint masks.

Clock and reset
===============

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - The only clock. Every port is synchronous to its rising edge. The
       target frequency is 400 MHz.
   * - ``rst_n``
     - in
     - Active-low reset. It may be asserted asynchronously and must be
       deasserted synchronously to ``clk``.

The block has one clock domain and one reset, so every part of it is reset
together. Section `Reset`_ describes what reset clears and how the block
comes out of it.

AXI5 subordinate ports
======================

Signals
-------

The two ports ``s0_axi_*`` and ``s1_axi_*`` are identical. Each follows the
AXI5 handshake rules with the widths below. At the top level the names are in
lower case after the port prefix, for example ``s1_axi_awatop``. There are no
``WID``, ``BUSER``, ``RUSER``, ``AxREGION`` or ``WUSER`` signals.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Use
   * - ``AWID``, ``ARID``, ``BID``, ``RID``
     - 8
     - Transaction ID
   * - ``AWADDR``, ``ARADDR``
     - 40
     - Byte address
   * - ``AWLEN``, ``ARLEN``
     - 8
     - Burst length minus one
   * - ``AWSIZE``, ``ARSIZE``
     - 3
     - Bytes per beat, ``2^AxSIZE``, at most 32
   * - ``AWBURST``, ``ARBURST``
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - ``AWLOCK``, ``ARLOCK``
     - 1
     - Exclusive access
   * - ``AWCACHE``, ``ARCACHE``
     - 4
     - Ignored
   * - ``AWPROT``, ``ARPROT``
     - 3
     - Ignored
   * - ``AWQOS``, ``ARQOS``
     - 4
     - Ignored
   * - ``AWUSER``, ``ARUSER``
     - 3
     - Partition of the access
   * - ``AWATOP``
     - 6
     - Atomic operation, zero for a normal write
   * - ``WDATA``, ``RDATA``
     - 256
     - Data
   * - ``WSTRB``
     - 32
     - Byte strobes
   * - ``WLAST``, ``RLAST``
     - 1
     - Last beat of a burst
   * - ``BRESP``, ``RRESP``
     - 2
     - OKAY (0) or SLVERR (2)

The ports never return EXOKAY or DECERR.

Reads and writes
----------------

Every burst type is supported with every legal length and size:

* INCR with ``AxLEN`` from 0 to 255,
* WRAP with 2, 4, 8 or 16 beats and an address aligned to ``AxSIZE``,
* FIXED with 1 to 16 beats,
* ``AxSIZE`` from 0 (1 byte) to 5 (32 bytes).

Narrow and unaligned transfers follow the AXI rules. Each beat moves the bytes
of its own address on the byte lanes that the address selects. On a write,
only the strobed bytes within those lanes are written, and a strobe outside
them is ignored. On a read, the bytes outside the beat's lanes are
unspecified. Beats of a FIXED write land on the same bytes in beat order, so
the last strobed value of each byte wins.

Address arithmetic is modulo 2^40. An INCR burst that crosses a 4 KiB
boundary, which AXI forbids, is performed on the consecutive addresses.

A burst whose parameters AXI does not allow is refused as a whole. This covers
a burst type of 3, ``AxSIZE`` above 5, and a WRAP burst with a length other
than 2, 4, 8 or 16 or with an address not aligned to ``AxSIZE``. A refused
read returns ``ARLEN`` + 1 beats with SLVERR. A refused write consumes its W
beats, returns SLVERR on B and changes nothing.

The ``AxUSER`` value selects the partition of the access. It decides which
ways a miss may allocate and, for an atomic, which lane mode applies.
``AxCACHE`` is ignored and every access is cacheable.

Write data ahead of the address
-------------------------------

A port can accept W beats before their AW. A manager that follows the AXI
dependency rules, which forbid waiting for ``WREADY`` before asserting
``AWVALID``, never deadlocks against the port, whatever order it presents the
channels in. The port may also hold ``WREADY`` low until it has the AW.

Line visits
-----------

The block performs every burst as a sequence of line visits. A visit is a run
of consecutive beats that fall in one 64-byte line. A WRAP burst that leaves a
line and returns to it visits that line twice. Each visit is atomic with
respect to every other operation on its line: a read visit sees either all or
none of another write, atomic, stash record line or maintenance operation on
that line. A burst that spans several lines is not atomic as a whole, and
another access can change a line between two visits of one burst.

A read visit returns one state of its line. The operations on a line (write
visits, atomics, sketch row updates, stash record lines and the handling of the
line by a maintenance command) take effect one at a time, in a serial order
that the rules of `Ordering`_ and `Operations that meet`_ allow. The read
visit takes effect at one point in that order, after its AR handshake and
before its first R beat is sent, and every byte that it returns, in every one
of its beats, holds the value that the line held at that point. Two beats of
one visit therefore never show the line at two different points, and the
beats of a FIXED read that fall on the same bytes return the same values. The
two visits of a WRAP burst that returns to a line are two operations, for a
write as for a read. Bytes outside a beat's lanes and the data of a failed
visit remain unspecified.

Exclusive accesses
------------------

The block does not support exclusive access monitoring. An access with
``AxLOCK`` set is performed as a normal access and answered OKAY, never
EXOKAY. An exclusive write therefore always updates memory, and the manager
learns from the OKAY response that exclusives do not succeed here.

Atomic transactions
-------------------

An AW with ``AWATOP`` not zero is an atomic transaction. ``AWATOP`` is decoded
as in AXI5: bits 5:4 give the type, bit 3 the endianness of the data, and bits
2:0 the operation.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - ``AWATOP``
     - Transaction
     - Outcome
   * - 0x10
     - AtomicStore ADD
     - Performed, B only
   * - 0x14
     - AtomicStore SMAX
     - Performed, B only
   * - 0x16
     - AtomicStore UMAX
     - Performed, B only
   * - 0x20
     - AtomicLoad ADD
     - Performed, B and one R beat with the old value
   * - 0x24
     - AtomicLoad SMAX
     - Performed, B and one R beat with the old value
   * - 0x26
     - AtomicLoad UMAX
     - Performed, B and one R beat with the old value
   * - other 0x10 to 0x1F
     - AtomicStore CLR, EOR, SET, SMIN, UMIN, or big-endian
     - SLVERR on B, no change
   * - other 0x20 to 0x2F
     - AtomicLoad CLR, EOR, SET, SMIN, UMIN, or big-endian
     - SLVERR on B and on every R beat, no change
   * - 0x30
     - AtomicSwap
     - SLVERR on B and on every R beat, no change
   * - 0x31
     - AtomicCompare
     - SLVERR on B and on every R beat, no change
   * - 0x32 to 0x3F
     - Reserved
     - SLVERR on B and on every R beat, no change

A supported encoding is performed only if the transaction also has all of the
properties below. Otherwise it completes with SLVERR exactly as an unsupported
encoding does, and changes nothing.

* ``AWLEN`` is 0, so the operand is one beat.
* ``AWSIZE`` is 0 to 3, so the operand is 1, 2, 4 or 8 bytes.
* ``AWBURST`` is INCR.
* ``AWADDR`` is aligned to ``2^AWSIZE``.
* ``2^AWSIZE`` is at least the lane width of the partition in ``AWUSER``
  (see `Atomic and sketch arithmetic`_).

The operand sits on the byte lanes that ``AWADDR`` selects in the W beat, in
little-endian order. ``WSTRB`` is ignored for atomics. ``AWLOCK`` is ignored
for atomics.

An AtomicStore returns one B. An AtomicLoad, AtomicSwap or AtomicCompare
returns one B and R data with ``RID`` equal to ``AWID``. The number of R
beats is ``AWLEN`` + 1, except for AtomicCompare, which returns
ceil((``AWLEN`` + 1) / 2) beats, and ``RLAST`` is set on the last. For a
performed AtomicLoad, the R beat carries the value that the operand's bytes
held just before the operation, on the same byte lanes as the operand, and
the other bytes are unspecified. The data of an SLVERR beat is unspecified.
B and R of one atomic may come in either order.

As AXI requires, a manager must not use an atomic's ``AWID`` for another
outstanding read or write on the same port. If it does, the order of the
responses of that ID is unspecified.

Ordering
--------

Each port keeps the AXI ordering rules per ID:

* R bursts of one ID come back in AR order, and B responses of one ID come in
  AW order.
* Responses of different IDs may come in any order. R beats of different
  bursts may interleave at line-visit boundaries, and the beats of one burst
  stay in order.
* Reads and writes are not ordered against each other, even with the same ID.
  If you need a read to see a write, wait for the write's B.

Beyond AXI, the block gives these guarantees about the data:

* Writes and atomics of one port, of any ID, take effect in AW order on every
  byte they share.
* A B response is sent only after every line visit of the burst has taken
  effect. A read or write whose AR or AW handshake happens after that B, on
  either port, sees the write's data or newer data.
* An R beat is sent only after its visit has taken effect, so a write whose AW
  handshake happens after an R beat is never seen by that beat.
* Accesses that are not ordered by the rules above, such as a read on one
  port and a write on the other to the same line while both are outstanding,
  take effect in an order that the block chooses freely, one line visit at a
  time.

Outstanding transactions
------------------------

A port takes at least 32 read line visits and 16 write bursts before it
backpressures its AR or AW channel. An AtomicLoad, AtomicSwap or
AtomicCompare takes one read visit and one write burst.

Read hit latency
----------------

With the block idle and the line resident, the first R beat of a read is
valid no more than 14 cycles after its AR handshake. If the AR handshake
happens in cycle 0, ``RVALID`` must be high in some cycle up to and including
cycle 14.

Memory port
===========

Signals
-------

``m_axi_*`` is an AXI4 manager with 256-bit data, 40-bit addresses and 6-bit
IDs. It has no lock, QoS, region or user signals. Every transaction moves one
whole line in two beats.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``AxLEN``, ``AxSIZE``, ``AxBURST``
     - 1, 5 and INCR: two 32-byte beats
   * - ``AxADDR``
     - Line address times 64, so bits 5:0 are zero
   * - ``AxCACHE``, ``AxPROT``
     - 0b0011 and 0
   * - ``WSTRB``
     - All ones
   * - ``ARID``
     - ``{slice[1:0], miss entry[3:0]}``
   * - ``AWID``
     - ``{1'b0, slice[1:0], write-back entry[2:0]}``

The first beat carries bytes 0 to 31 of the line and the second bytes 32 to
63. The W beats of a write follow its AW without other W beats in between,
and the block never sends W before its AW.

What memory may do
------------------

Each ID has at most one transaction outstanding, so memory may answer
transactions of different IDs in any order and may interleave the R beats of
different IDs. It may apply any backpressure on AW, W and AR.

The block holds ``RREADY`` and ``BREADY`` high whenever ``rst_n`` is high.
They are low while ``rst_n`` is low.

A read response of SLVERR or DECERR on either beat makes the fill fail (see
`Errors`_). A write response of SLVERR or DECERR means the line's data was
lost. EXOKAY is treated as OKAY.

Ordering at the memory port
---------------------------

The block relies on memory only for the AXI rules and orders its own traffic:

* A write-back of a line is not sent while an older write-back of the same
  line is still waiting for its B.
* A read of a line is not sent while a write-back of that line is waiting for
  its B.
* A line is never read from memory for a write visit whose strobes cover
  the whole line, a stash line or a ZERO.

Memory must be reset together with the block, because the block reuses IDs
freely after reset and would take a late response for a new one.

Fill bandwidth is at most one 32-byte beat a cycle in each direction for the
whole block.

Digest stream
=============

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Width
     - Use
   * - ``dig_tvalid``, ``dig_tready``
     - 1
     - AXI4-Stream handshake
   * - ``dig_tdata``
     - 64
     - One digest a transfer

A digest is accepted in a cycle where ``dig_tvalid`` and ``dig_tready`` are
both high. Its fields are:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``flow``
     - Flow hash
   * - 47:32
     - ``bytes``
     - Byte count, unsigned
   * - 63:48
     - ``epoch``
     - Epoch number

Each accepted digest is either turned into four row updates, one per row of
the active sketch bank, or dropped and counted. Section `Sketch engine`_
gives the rules. ``dig_tready`` is low during reset and the tag walk, while a
bank swap waits for its new bank, and while the engine cannot take more
updates.

Stash stream
============

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Width
     - Use
   * - ``stash_tvalid``, ``stash_tready``
     - 1
     - AXI4-Stream handshake
   * - ``stash_tdata``
     - 256
     - One 32-byte beat of a header record
   * - ``stash_tlast``
     - 1
     - Last beat of a packet

A packet is a run of beats ending with ``stash_tlast``. Each packet becomes
one 128-byte record of four beats. Section `Stash engine`_ gives the framing
and the ring rules. ``stash_tready`` is low during reset and the tag walk,
while the ring's range is being zeroed after it is enabled, and while the
engine waits for the slices to accept a record's lines.

APB4 and interrupt
==================

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Width
     - Use
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 1
     - APB4 control
   * - ``apb_paddr``
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``apb_pwdata``, ``apb_prdata``
     - 32
     - Data
   * - ``apb_pstrb``
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - 3
     - Ignored
   * - ``apb_pready``, ``apb_pslverr``
     - 1
     - Completion and error
   * - ``irq``
     - 1
     - Level interrupt, active high

Every access completes without wait states, except an access to
``SLOT_DATA``, which may take wait states. APB accesses are served during the
tag walk that follows reset. ``apb_pready`` is low while ``rst_n`` is low.
An access reads, and a write is checked against, the state in the cycle in
which it completes.

On a write, a byte whose ``apb_pstrb`` bit is low keeps its old value. A
write that is refused sets ``apb_pslverr`` and changes nothing at all: no
byte is written, no counter moves and no command starts. The cases are:

* an address that is not in the register map, which also reads zero with
  ``apb_pslverr`` set,
* a write to a read-only register,
* a write of a reserved encoding to a field,
* a write to a resource that is busy, as listed with each register.

Reserved bits read zero and ignore writes without an error.

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. A status bit is set by its event and stays set until you
write one to it. When an event and a clearing write meet in one cycle, the
bit stays set.

Register map
============

Summary
-------

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 14 42

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x46524201
     - Block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x00000000
     - Initialization and engine status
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
   * - 0x020 + 4p
     - ``PART_MASKp``, p = 0 to 7
     - RW
     - 0x0000FFFF
     - Way mask of partition p
   * - 0x040 + 4p
     - ``PART_MODEp``, p = 0 to 7
     - RW
     - 0x00000002
     - Lane mode of partition p
   * - 0x080
     - ``SKETCH_CTRL``
     - RW
     - 0x00000000
     - Sketch engine enable
   * - 0x084
     - ``SKETCH_EPOCH``
     - RW
     - 0x00000000
     - Current epoch
   * - 0x088
     - ``SLOT_CMD``
     - WO
     - 0x00000000
     - Arm or retire a sketch slot; reads zero
   * - 0x08C
     - ``SLOT_STATUS``
     - RO
     - 0x00000000
     - States of the two sketch slots
   * - 0x090
     - ``SLOT_INDEX``
     - RW
     - 0x00000000
     - Slot and word for ``SLOT_DATA``
   * - 0x094
     - ``SLOT_DATA``
     - RW
     - see `Sketch slot configuration`_
     - Indirect access to slot configuration
   * - 0x0C0
     - ``STASH_CTRL``
     - RW
     - 0x00000000
     - Ring enable and partition
   * - 0x0C4
     - ``STASH_BASE_LO``
     - RW
     - 0x00000000
     - Ring base, address bits 31:7
   * - 0x0C8
     - ``STASH_BASE_HI``
     - RW
     - 0x00000000
     - Ring base, address bits 39:32
   * - 0x0CC
     - ``STASH_SIZE``
     - RW
     - 0x00000001
     - Ring size as a power of two
   * - 0x0D0
     - ``STASH_PROD``
     - RO
     - 0x00000000
     - Producer pointer
   * - 0x0D4
     - ``STASH_CONS``
     - RW
     - 0x00000000
     - Consumer pointer
   * - 0x0D8
     - ``STASH_DROP``
     - RO
     - 0x00000000
     - Dropped records
   * - 0x0DC
     - ``STASH_MALFORMED``
     - RO
     - 0x00000000
     - Malformed packets
   * - 0x100
     - ``MAINT_CMD``
     - RW
     - 0x00000000
     - Maintenance operation, scope and start
   * - 0x104
     - ``MAINT_START_LO``
     - RW
     - 0x00000000
     - Range start, address bits 31:6
   * - 0x108
     - ``MAINT_START_HI``
     - RW
     - 0x00000000
     - Range start, address bits 39:32
   * - 0x10C
     - ``MAINT_END_LO``
     - RW
     - 0x00000000
     - Range end, address bits 31:6
   * - 0x110
     - ``MAINT_END_HI``
     - RW
     - 0x00000000
     - Range end, address bits 40:32
   * - 0x114
     - ``MAINT_STATUS``
     - RO
     - 0x00000000
     - Maintenance progress
   * - 0x180
     - ``CNT_HIT``
     - RO
     - 0x00000000
     - Hits
   * - 0x184
     - ``CNT_MISS``
     - RO
     - 0x00000000
     - Misses
   * - 0x188
     - ``CNT_WB``
     - RO
     - 0x00000000
     - Write-backs completed
   * - 0x18C
     - ``CNT_WB_ERR``
     - RO
     - 0x00000000
     - Write-backs answered with an error
   * - 0x190
     - ``CNT_FILL_ERR``
     - RO
     - 0x00000000
     - Fills answered with an error
   * - 0x194
     - ``CNT_DIGEST_DROP``
     - RO
     - 0x00000000
     - Digests dropped
   * - 0x198
     - ``CNT_UPDATE_DROP``
     - RO
     - 0x00000000
     - Row updates dropped

Every other address in the 4 KiB space is unmapped. The event counters
``CNT_*``, ``STASH_DROP`` and ``STASH_MALFORMED`` are 32 bits wide, count
modulo 2^32 and are cleared only by reset. A counter that sees several
events in one cycle, for example from several slices, adds all of them.

ID
--

Reads 0x46524201 (the characters "FRB" and version 1).

STATUS
------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``INIT_DONE``
     - The tag walk after reset has ended in every slice
   * - 1
     - ``MAINT_BUSY``
     - Maintenance work of any origin is queued or running: a software
       command, a sketch slot clear or retire, or a ring zeroing
   * - 2
     - ``STASH_READY``
     - The ring is enabled and its zeroing has finished, so records are
       accepted

IRQ_STATUS and IRQ_ENABLE
-------------------------

Both registers have the bits below. Writing one to an ``IRQ_STATUS`` bit
clears it, and writing zero has no effect. ``IRQ_ENABLE`` is read-write.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set when
   * - 0
     - ``WB_ERR``
     - A write-back receives SLVERR or DECERR
   * - 1
     - ``FILL_ERR``
     - A fill receives SLVERR or DECERR
   * - 2
     - ``MAINT_DONE``
     - A maintenance command started through ``MAINT_CMD`` completes
   * - 3
     - ``STASH_DROP``
     - A stash record is dropped
   * - 4
     - ``DIGEST_DROP``
     - A digest is dropped
   * - 5
     - ``SLOT_IDLE``
     - A sketch slot finishes retiring and becomes IDLE
   * - 6
     - ``SLOT_READY``
     - A sketch slot finishes clearing and becomes READY
   * - 7
     - ``STASH_MALFORMED``
     - A stash packet is malformed
   * - 8
     - ``UPDATE_DROP``
     - A sketch row update is dropped

Bits 31:9 are reserved.

PART_MASKp
----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``WAYS``
     - Bit w set lets partition p allocate in way w

A new mask applies to allocations that reach the tag lookup after the write
completes. Lines already resident keep hitting wherever they are, so a line
in a way that you removed from the mask stays until it is evicted by a
partition that may use that way, or removed by maintenance. Operations that
are in flight during the write may use the old or the new mask.

A mask of zero is allowed. A miss in a partition with an empty mask cannot
allocate (see `Errors`_). The write is refused with PSLVERR when it would
leave one of these partitions with an empty mask:

* the stash ring's partition, while ``STASH_CTRL.ENABLE`` is set, while the
  zeroing of the ring's range started by an enable has not finished, or
  while a record accepted before a disable is still being written,
* the partition of a sketch slot (``GEOMETRY.PART``) whose state is not IDLE.

The block's own ZERO commands, which clear an armed bank or a newly enabled
ring, and the lines of an accepted stash record therefore always find a
partition that can allocate.

PART_MODEp
----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``LANE``
     - Lane width: 0 is 8 bits, 1 is 16 bits, 2 is 32 bits
   * - 3:2
     - ``ADD``
     - Add mode: 0 wrap, 1 unsigned saturate, 2 signed saturate

The reset value 0x2 selects 32-bit lanes with wrapping adds. A write with
``LANE`` or ``ADD`` equal to 3 is refused with PSLVERR.

An AXI atomic uses the mode of the partition in its ``AWUSER``. Change a
partition's mode only while none of its atomics is outstanding, because an
atomic in flight during the write may use either mode. A sketch slot takes a
copy of its partition's mode when it is armed, and later writes to
``PART_MODEp`` do not change an armed slot.

SKETCH_CTRL
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - Digests are processed. While it is clear, every digest is accepted and
       dropped. A digest accepted before a clear is still processed, except
       one that waits for slot ``NEXT``, which is dropped (section Digests).

Writes are always accepted.

SKETCH_EPOCH
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``EPOCH``
     - The current epoch. The engine updates it at every bank swap.

A write while ``SKETCH_CTRL.ENABLE`` is set is refused with PSLVERR. A write
applies to the digests accepted after it, and a digest accepted earlier keeps
the class and bank that it had when it was accepted.

SLOT_CMD
--------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``CMD``
     - 0 no operation, 1 ARM, 2 RETIRE; 3 is refused with PSLVERR
   * - 4
     - ``SLOT``
     - The slot the command applies to

The register reads zero. ARM is refused with PSLVERR unless the slot is IDLE,
the mask of the slot's partition is not zero, the slot's bank ends at or
below 2^40 (base plus bank size not above 2^40), and the slot is not a count-sketch slot on a partition whose add mode
is unsigned saturate. RETIRE is refused unless the slot is ACTIVE and
``SKETCH_CTRL.ENABLE`` is clear. Section `Epochs and slots`_ describes what
each command does.

SLOT_STATUS
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``STATE0``
     - State of slot 0: 0 IDLE, 1 CLEARING, 2 READY, 3 ACTIVE, 4 RETIRING
   * - 6:4
     - ``STATE1``
     - State of slot 1, encoded alike
   * - 8
     - ``NEXT``
     - The slot that the next bank swap makes ACTIVE
   * - 9
     - ``SWAP_WAIT``
     - A digest is held because the swap waits for slot ``NEXT`` to be READY

SLOT_INDEX
----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``WORD``
     - Word of the slot configuration that ``SLOT_DATA`` accesses
   * - 8
     - ``SLOT``
     - Slot whose configuration ``SLOT_DATA`` accesses

``WORD`` advances by one, modulo 64, after every ``SLOT_DATA`` access, read
or write, whether the access is refused or not. You can load a whole slot
with one ``SLOT_INDEX`` write followed by consecutive ``SLOT_DATA`` writes.

SLOT_DATA
---------

Reads and writes the configuration word selected by ``SLOT_INDEX``. Words are
readable in every slot state. A write is refused with PSLVERR when the
selected slot is not IDLE, when the word is reserved, or when it would set
``GEOMETRY.K`` outside 6 to 12. A read of a reserved word returns zero with
PSLVERR.

Sketch slot configuration
^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 22 14 52

   * - Word
     - Name
     - Reset
     - Content
   * - 0x00
     - ``BASE_LO``
     - 0x00000000
     - Bits 31:8 are address bits 31:8 of the bank base. Bits 7:0 read zero,
       so the base is aligned to 256 bytes.
   * - 0x01
     - ``BASE_HI``
     - 0x00000000
     - Bits 7:0 are address bits 39:32 of the bank base
   * - 0x02
     - ``GEOMETRY``
     - 0x00000006
     - Bits 3:0 ``K``, so each row has 2^K counters (6 to 12). Bit 4
       ``TYPE``: 0 count-min, 1 count-sketch. Bits 10:8 ``PART``, the
       partition of the bank. Bits 17:16 ``LANE`` and 19:18 ``ADD`` hold
       the mode copied from ``PART_MODE`` at the last ARM, and writes to
       them are ignored.
   * - 0x03
     - reserved
     -
     -
   * - 0x04 + r
     - ``SIGN_SEEDr``, r = 0 to 3
     - unknown
     - Sign seed of row r
   * - 0x08 to 0x0F
     - reserved
     -
     -
   * - 0x10 + 12r + w
     - ``H3_r_w``, r = 0 to 3, w = 0 to 11
     - unknown
     - Word w of the H3 matrix of row r
   * - 0x40 and above
     - not reachable
     -
     - ``WORD`` has six bits

The H3 matrix of row r is 32 entries ``Q[r][i]`` of 12 bits, for flow-hash bit
i from 0 to 31. The entries are packed into a 384-bit vector ``M`` with
``Q[r][i] = M[12i+11:12i]``, and word w holds ``M[32w+31:32w]``. The sign
seeds and H3 matrices are held in a RAM that reset does not clear, so you
must write all of them before you arm a slot.

STASH_CTRL
----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - The ring accepts records
   * - 6:4
     - ``PART``
     - Partition of the ring's lines

Setting ``ENABLE`` when it was clear sets ``STASH_PROD`` and ``STASH_CONS``
to zero and starts zeroing the ring's range, and records are accepted once
that is done (see `Stash engine`_). Clearing ``ENABLE`` is always accepted.
The write is refused with PSLVERR when it would:

* change ``PART`` while ``ENABLE`` is set and stays set,
* set ``ENABLE`` while the mask of the ring's partition is zero,
* set ``ENABLE`` while the zeroing of an earlier enable has not finished,
* set ``ENABLE`` while a record accepted before the last disable is still
  being written,
* set ``ENABLE`` for a ring that would extend past 2^40.

STASH_BASE_LO, STASH_BASE_HI and STASH_SIZE
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Meaning
   * - ``STASH_BASE_LO``
     - 31:7
     - Address bits 31:7 of the ring base; bits 6:0 read zero
   * - ``STASH_BASE_HI``
     - 7:0
     - Address bits 39:32 of the ring base
   * - ``STASH_SIZE``
     - 3:0
     - ``N``: the ring holds 2^N records of 128 bytes, N from 1 to 14

A write to any of them while ``STASH_CTRL.ENABLE`` is set is refused with
PSLVERR, and so is a write that sets ``N`` outside 1 to 14.

STASH_PROD and STASH_CONS
-------------------------

Both hold a 16-bit record count in bits 15:0. ``STASH_PROD`` counts the
records that have been written into the cache, and ``STASH_CONS`` is the
count of records that software has finished with. Record number i lives in
ring entry i modulo 2^N. A write to ``STASH_CONS`` is accepted only when

.. code-block:: text

    (new - STASH_CONS) mod 2^16  <=  (STASH_PROD - STASH_CONS) mod 2^16

and refused with PSLVERR otherwise. You may write it while the ring is
disabled.

STASH_DROP and STASH_MALFORMED
------------------------------

``STASH_DROP`` counts records dropped because the ring was full or disabled.
``STASH_MALFORMED`` counts packets that did not have exactly four beats.

MAINT_CMD
---------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``OP``
     - 0 CLEAN, 1 INVALIDATE, 2 CLEAN_INVALIDATE, 3 ZERO
   * - 4
     - ``SCOPE``
     - 0 partition, 1 address range
   * - 10:8
     - ``PART``
     - The partition for partition scope, and the allocating partition of a
       ZERO by range
   * - 31
     - ``START``
     - Writing one starts the command with the fields as written. Reads zero.

A write to ``MAINT_CMD``, ``MAINT_START_*`` or ``MAINT_END_*`` is refused with
PSLVERR while ``MAINT_STATUS.BUSY`` is set. Section `Maintenance`_ describes
the operations.

MAINT_START and MAINT_END
-------------------------

The range is [start, end) in bytes. ``MAINT_START_LO`` and ``MAINT_END_LO``
hold address bits 31:6 in their bits 31:6, and bits 5:0 read zero.
``MAINT_START_HI`` holds address bits 39:32 in bits 7:0. ``MAINT_END_HI``
holds address bits 40:32 in bits 8:0, so that a range can end at 2^40 and
cover the last line of the address space. When bit 8 is set the end is 2^40,
whatever the other end bits hold, and they read back as written.
A range with end not above start is empty, and a command on it completes at
once without touching a line.

MAINT_STATUS
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - A command started through ``MAINT_CMD`` is queued or running
   * - 1
     - ``DONE``
     - The last such command has completed. Cleared when a new one starts.
   * - 2
     - ``ERR``
     - The last such command was a ZERO by range and at least one line could
       not be allocated because the mask of ``PART`` was zero. Cleared when a
       new command starts.

Event counters
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Counts
   * - ``CNT_HIT``
     - READ, WRITE, ATOMIC, sketch and stash line operations that find their
       line resident with no fill pending, once each
   * - ``CNT_MISS``
     - The same operations that do not, once each: a miss that allocates, a
       miss merged into a pending fill, and a miss that fails for an empty
       mask
   * - ``CNT_WB``
     - Write-backs whose B has returned, with any response
   * - ``CNT_WB_ERR``
     - Write-backs whose B was SLVERR or DECERR
   * - ``CNT_FILL_ERR``
     - Fills that returned SLVERR or DECERR on either beat, once a fill
   * - ``CNT_DIGEST_DROP``
     - Digests dropped because they were late or the engine was disabled
   * - ``CNT_UPDATE_DROP``
     - Row updates dropped because the fill of their line failed

A line operation is one line visit of an AXI burst, one row update or one
stash record line. An operation that is retried inside the block is counted
once, on the pass that decides its outcome, and the replay of a parked
operation after its fill is not counted again. Maintenance operations are not
counted.

Atomic and sketch arithmetic
============================

Lanes
-----

Both AXI atomics and sketch updates work on packed lanes of 8, 16 or 32 bits,
stored little-endian. The lane width and add mode come from ``PART_MODEp``:
for an AXI atomic from the partition in ``AWUSER``, and for a sketch update
from the copy that its slot took when it was armed. No carry, borrow or
saturation ever crosses from one lane to the next.

An AXI atomic of ``S`` = ``2^AWSIZE`` bytes at address ``A`` covers ``S / L``
lanes of ``L`` bytes each, where lane j is bytes ``A + jL`` to
``A + jL + L - 1``. It must be at least one lane wide (``S >= L``), and a
narrower one is refused as described in `Atomic transactions`_. Each lane j
of the operand, ``a``, is combined with the old lane value, ``o``, and the
lane is written with the result. A sketch update changes exactly one lane,
its counter.

Operations
----------

With ``w`` = 8L bits a lane, the operations are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - New lane value
   * - ADD, wrap
     - ``(o + a) mod 2^w``
   * - ADD, unsigned saturate
     - ``o`` if ``o = 2^w - 1``, otherwise ``min(o + a, 2^w - 1)``, with
       ``o`` and ``a`` unsigned
   * - ADD, signed saturate
     - ``o`` if ``o`` is ``-2^(w-1)`` or ``2^(w-1) - 1``, otherwise ``o + a``
       clamped to ``[-2^(w-1), 2^(w-1) - 1]``, with ``o`` and ``a`` in two's
       complement
   * - SMAX
     - The larger of ``o`` and ``a`` as signed numbers, in every add mode
   * - UMAX
     - The larger of ``o`` and ``a`` as unsigned numbers, in every add mode
   * - Sketch update, wrap
     - ``(o + d) mod 2^w``
   * - Sketch update, unsigned saturate
     - ``o`` if ``o = 2^w - 1``, otherwise ``o + d`` clamped to
       ``[0, 2^w - 1]``, with ``o`` unsigned
   * - Sketch update, signed saturate
     - ``o`` if ``o`` is ``-2^(w-1)`` or ``2^(w-1) - 1``, otherwise ``o + d``
       clamped to ``[-2^(w-1), 2^(w-1) - 1]``, with ``o`` in two's
       complement

A sketch increment ``d`` is a signed number from -65535 to +65535 (17 bits).
Every sum is formed exactly, with the lane value extended to full precision
and the whole increment added to it, and only the sum is then saturated or
taken modulo the lane size. The increment is never clamped or truncated to the
lane's range before the addition.

Saturation is sticky. In a saturating mode a lane that holds its maximum
value, or in signed mode its minimum value, keeps it under every later ADD or
sketch update, whatever the sign of the operand. SMAX and UMAX are not adds
and are not affected. In unsigned mode the minimum is zero, the value a lane
is cleared to, so zero is not sticky. A count-sketch slot is never armed on
an unsigned saturating partition (see SLOT_CMD), because a negative increment
clamped at zero would leave a counter that is neither the exact sum nor a
saturation value. Every counter therefore holds the exact sum of what was
added to it or a saturation value of its lane.

Examples
--------

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 14 40

   * - Lane
     - Mode
     - Old
     - Increment
     - New
   * - 16 bits
     - signed saturate
     - -10000
     - +40000
     - 30000
   * - 16 bits
     - signed saturate
     - 0
     - +40000
     - 32767
   * - 16 bits
     - signed saturate
     - 32767
     - -40000
     - 32767, because the lane is saturated
   * - 8 bits
     - unsigned saturate
     - 0
     - +1500
     - 255
   * - 8 bits
     - wrap
     - 0
     - +1500
     - 220
   * - 16 bits
     - wrap
     - 65535
     - +1
     - 0, and the lane above is unchanged

An AtomicStore ADD of 4 bytes with operand 0x00000001 on 8-bit wrapping lanes
that hold 0x000000FF leaves 0x00000000: the low byte wraps and the byte above
it does not change. The same operation on 16-bit unsigned saturating lanes
holding 0x0000FFFF leaves 0x0000FFFF.

Sketch engine
=============

Banks and rows
--------------

A sketch bank is an array of counters in memory, cached in the slot's
partition. It has four rows of ``2^K`` counters of ``L`` bytes, where ``L`` is
the lane width copied at ARM. The bank occupies ``4 * L * 2^K`` bytes from its
base ``B``, which is aligned to 256 bytes. Counter c of every row lies in the
same aligned 256-byte group, and row r takes the line of that group that lives
in slice r. Every digest therefore sends exactly one update to each slice.

The byte address of counter c of row r is:

.. code-block:: text

    g    = (c * L) >> 6                  group of the counter
    o    = (c * L) & 63                  byte offset in its line
    LA0  = (B >> 6) + 4 * g              first line of the group
    s    = slice(LA0)                    see Address mapping
    addr = ((LA0 | (r ^ s)) << 6) + o

The line at ``LA0 | (r ^ s)`` has slice r, because only its two low bits
differ from ``LA0``. The function ``frb_sketch_counter_addr()`` in the
register header computes the same address.

Hashes
------

For each digest and each row r, the engine computes:

.. code-block:: text

    h[r] = XOR of Q[r][i] over every i in 0..31 with flow[i] = 1   (12 bits)
    c[r] = h[r] mod 2^K
    d[r] = +bytes                      for count-min
    d[r] = +bytes or -bytes            for count-sketch, negative when
                                       parity(flow & SIGN_SEEDr) = 1

``Q[r][i]`` are the H3 matrix entries of the active slot (see
`Sketch slot configuration`_). Counter ``c[r]`` of row r then receives the
update ``d[r]`` with the arithmetic of `Atomic and sketch arithmetic`_. A
byte count of zero gives an update that leaves the counter unchanged.

Each of the four row updates is applied exactly once. A row update whose line
is not resident allocates it in the bank's partition and fills it from
memory. If its fill fails, the update is dropped and counted in
``CNT_UPDATE_DROP``. A row update never meets an empty mask, because ARM is
refused on one and ``PART_MASKp`` refuses to empty the partition of a slot
that is not IDLE.

Epochs and slots
================

Slot states
-----------

The engine has two slots, 0 and 1. Each holds one bank configuration and
moves through these states:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - IDLE
     - Free. You may write the slot's configuration. Its last bank, if any,
       is in memory.
   * - CLEARING
     - Armed. The bank's range is being zeroed in the cache.
   * - READY
     - Every counter of the bank is zero, and the lines are resident as far
       as the partition's ways allow. Waiting to become active.
   * - ACTIVE
     - Receives the row updates of the current epoch. At most one slot is
       ACTIVE.
   * - RETIRING
     - The bank is being written back to memory and removed from the cache.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - From
     - To
     - When
   * - IDLE
     - CLEARING
     - ``SLOT_CMD`` ARM is accepted. The slot copies the mode of its
       partition and queues a ZERO by range of its bank in its partition.
   * - CLEARING
     - READY
     - The zeroing completes. ``IRQ_STATUS.SLOT_READY`` is set.
   * - READY
     - ACTIVE
     - A digest starts the slot's epoch, as described below.
   * - ACTIVE
     - RETIRING
     - The other slot becomes ACTIVE at a bank swap, or ``SLOT_CMD`` RETIRE
       is accepted.
   * - RETIRING
     - IDLE
     - The retire completes. ``IRQ_STATUS.SLOT_IDLE`` is set.

A retire works like a CLEAN_INVALIDATE by range over the bank. Before it
starts, every update of the retiring epoch that was accepted earlier has been
applied in its slice. It completes under the rule of
`Completion of maintenance`_, so when the slot is IDLE, memory holds the
epoch's final counters at the bank's base. Clearing happens at ARM rather than
at retire, so a retired bank stays in memory until you reuse its range.

Digests
-------

The engine compares a digest's epoch ``E`` with ``SKETCH_EPOCH`` (``C``) as
it is when the digest is accepted, in serial arithmetic on 16 bits. With ``D = (E - C) mod 2^16``, the digest is
current when ``D`` is 0, newer when ``D`` is 1 to 32767, and older when ``D``
is 32768 to 65535.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - ``SKETCH_CTRL.ENABLE`` clear when the digest is accepted
     - Accepted and dropped, ``CNT_DIGEST_DROP`` counts it and
       ``IRQ_STATUS.DIGEST_DROP`` is set
   * - Older
     - Dropped and counted the same way
   * - Current, a slot ACTIVE
     - Four row updates to the ACTIVE bank
   * - Newer, a slot ACTIVE
     - Bank swap, then four row updates to the new bank
   * - Current or newer, no slot ACTIVE
     - Bank start, then four row updates to the new bank

In a bank swap or start, the digest that starts it is accepted into the
engine and held there, and the port holds every later digest with
``dig_tready`` low. ``SLOT_STATUS.SWAP_WAIT`` is set until slot ``NEXT`` is
READY. Then, in one step, the ACTIVE slot (if any) becomes RETIRING and
queues its retire, slot ``NEXT`` becomes ACTIVE, ``NEXT`` toggles, and
``SKETCH_EPOCH`` takes ``E``. The held digest is then applied to the new bank,
and every later digest of epoch ``E`` goes to it too. The port stays held for
up to 64 cycles after slot ``NEXT`` becomes READY while the new bank's hash
seeds are loaded. The digest is taken before the decision, because comparing
its epoch between ``dig_tdata`` and ``dig_tready`` would leave too little of
the cycle for the port's input delay.

If ``NEXT`` is never armed, the port stays held. If you clear
``SKETCH_CTRL.ENABLE`` while a digest waits for slot ``NEXT`` to become
READY, that digest is dropped and counted.

Setting up and flushing
-----------------------

A typical sequence is:

#. Write slot 0's configuration through ``SLOT_INDEX`` and ``SLOT_DATA`` and
   arm it. Write ``SKETCH_EPOCH`` with the first epoch and set
   ``SKETCH_CTRL.ENABLE``.
#. Program and arm slot 1 while slot 0 is ACTIVE, so that it is READY when
   the next epoch starts.
#. When ``IRQ_STATUS.SLOT_IDLE`` reports that a slot has retired, read its
   counters from memory through AXI, then reprogram and arm it for a later
   epoch.
#. To flush the last epoch without starting a new one, clear
   ``SKETCH_CTRL.ENABLE``, read ``SLOT_STATUS`` and issue ``SLOT_CMD``
   RETIRE for the slot that it shows ACTIVE. A digest accepted before the
   clear may have started a bank swap, so the slot that was ACTIVE before
   may already be RETIRING.

The block refuses a ``PART_MASKp`` write that would empty the mask of a
slot's partition from ARM until the slot is IDLE again. Keep the two slots'
banks apart, and do not write a bank through AXI
between its ARM and the end of its retire. If you break these rules, every
operation still acts atomically on its line, but the bank's counters need not
hold the exact sums of their updates or a saturation value (see
`Atomic and sketch arithmetic`_).

Stash engine
============

Records
-------

Every packet on the stash stream becomes one record of four 32-byte beats.
Beat b of the record holds bytes ``32b`` to ``32b + 31``, with ``TDATA[7:0]``
at the lowest address.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Packet
     - Record
   * - Four beats, ``TLAST`` on the fourth
     - The four beats
   * - One to three beats
     - The beats followed by zero beats up to four. ``STASH_MALFORMED``
       counts the packet and ``IRQ_STATUS.STASH_MALFORMED`` is set.
   * - More than four beats
     - The first four beats. The rest, up to and including the ``TLAST``
       beat, are accepted and discarded, and the packet is counted as
       malformed.

Ring
----

The ring holds ``2^N`` records from its base ``R`` (``STASH_BASE``), so it
covers ``[R, R + 128 * 2^N)``. Record number i goes to ring entry
``i mod 2^N`` at address ``R + 128 * (i mod 2^N)``. Its first line holds
beats 0 and 1, and its second line beats 2 and 3.

When the first beat of a packet arrives, the engine decides the fate of the
whole record. It drops the record when the ring is disabled, or when it is
full:

.. code-block:: text

    (issued - STASH_CONS) mod 2^16 = 2^N

where ``issued`` is the number of records accepted into the ring since it was
enabled, including those still being written. A dropped record's beats are
accepted and discarded, ``STASH_DROP`` counts it and
``IRQ_STATUS.STASH_DROP`` is set. An accepted record takes number ``issued``.

Each of a record's two lines is written into the cache as a whole line in the
ring's partition, and the line is left DIRTY. A stash line never causes a
memory read. A line still resident from the previous lap of the ring is
overwritten in place. ``STASH_PROD`` advances by one for each record, in
record order, once both of its lines are in the cache, so when you read
``STASH_PROD`` equal to i + 1, record i can be read through AXI.

Enabling the ring
-----------------

When you set ``STASH_CTRL.ENABLE``, the block queues a ZERO by range of the
ring in its partition. Until that completes, ``stash_tready`` is low and
``STATUS.STASH_READY`` is clear. Every ring line is then resident and DIRTY
before the first record arrives, so the ring runs at full rate from its first
record.

The ring should fit in its partition's ways. A ring larger than that spills
dirty lines to memory, and the stream is then limited by write-back
bandwidth. The records are still correct.

When you clear ``ENABLE``, a record whose first beat has already arrived is
completed normally, and later records are dropped.

Maintenance
===========

Operations
----------

A maintenance command applies one operation to every line in its scope.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Effect on a resident line
   * - CLEAN
     - A DIRTY line is written back to memory and becomes CLEAN
   * - INVALIDATE
     - The line becomes INVALID. Dirty data is discarded.
   * - CLEAN_INVALIDATE
     - A DIRTY line is written back, and the line becomes INVALID
   * - ZERO
     - Every byte becomes zero and the line is DIRTY

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Scope
     - Lines
   * - Partition
     - Every resident line owned by ``MAINT_CMD.PART``. A ZERO acts only on
       resident lines.
   * - Range
     - Every line whose address lies in ``[start, end)``, whoever owns it. A
       ZERO allocates each missing line in ``MAINT_CMD.PART`` as a zero DIRTY
       line without reading memory.

A ZERO by range that meets a missing line while the mask of ``PART`` is zero
leaves that line unchanged and sets ``MAINT_STATUS.ERR``.

Commands
--------

You start a command by writing ``MAINT_CMD`` with ``START`` set. The block
also issues maintenance of its own: the clear of an armed sketch slot, the
retire of a sketch slot and the zeroing of a newly enabled ring. These share
one controller, which runs one command at a time in the order the commands
were issued. ``STATUS.MAINT_BUSY`` shows that any of them is queued or
running, and ``MAINT_STATUS.BUSY`` shows it for the software command.

Completion of maintenance
-------------------------

A command completes when every line in its scope has been handled and, in
addition, every write-back that was waiting in any slice when that slice
finished its part has received its B, whatever caused it. When a CLEAN or
CLEAN_INVALIDATE completes, the written-back data is therefore in memory.
A software command then sets ``MAINT_STATUS.DONE`` and
``IRQ_STATUS.MAINT_DONE``.

Maintenance beside traffic
--------------------------

Maintenance runs alongside normal traffic, sketch updates and stash records.
Each line in scope is handled at one moment between the start and the
completion of the command, and every other operation on that line takes
effect either before or after that moment, in an order the block chooses.
A line may be allocated again by traffic after it has been handled. The
guarantees at completion are:

* CLEAN and CLEAN_INVALIDATE: for every line in scope that was not written
  after the start, memory holds the line's latest data.
* INVALIDATE and CLEAN_INVALIDATE: every line in scope that was not accessed
  after the start is not resident.
* ZERO: every line in scope that was not written after the start reads as
  zero. For a partition scope this holds for the lines that were resident
  and owned by the partition at the start.

Operations that meet
====================

Every operation acts on one line at a time, and each operation on a line is
atomic with respect to every other operation on that line. Operations from one
source reach a line in the order that source issued them. The table gives the
outcome where operations from different sources meet.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Two ports access one line
     - Each line visit takes effect whole, in an order the block chooses,
       unless the AXI and B-response rules of `Ordering`_ fix it
   * - A read meets a stash overwrite of its line
     - The read returns the whole old line or the whole new one, never a mix
   * - An AXI atomic and a sketch update on one counter
     - Both are applied exactly once, in either order. In a saturating mode
       the two orders can give different results, and both are correct.
   * - An atomic or sketch update on a line being evicted or filled
     - Applied exactly once. An update that arrives during the eviction
       either lands before it and is written back, or finds the line missing
       and fills it again
   * - Maintenance beside traffic
     - See `Maintenance beside traffic`_
   * - A bank swap during a clear or a retire
     - The swap waits until slot ``NEXT`` is READY. The retire it causes is
       queued behind the running command and runs while the new bank takes
       updates.
   * - A ring lap overwrites a record that a core is reading
     - Each line read returns the old or the new record line whole. The
       consumer avoids this by advancing ``STASH_CONS`` only when done.
   * - A mask narrowed while the partition has lines in the removed ways
     - The lines keep hitting. New allocations use the new mask.
   * - A ``PART_MODEp`` write while atomics of p are in flight
     - Each such atomic uses the old or the new mode
   * - A ``STASH_CONS`` write while a record completes
     - The write is checked against ``STASH_PROD`` as it stands in the cycle
       of the write

Reset
=====

While ``rst_n`` is low, every valid and ready output is low: ``AWREADY``,
``WREADY``, ``ARREADY``, ``BVALID`` and ``RVALID`` of both subordinate ports,
``AWVALID``, ``WVALID``, ``ARVALID``, ``RREADY`` and ``BREADY`` of the memory
port, ``dig_tready``, ``stash_tready``, ``apb_pready`` and ``irq``.

Reset clears:

* every register to its reset value, including the counters,
  ``STASH_PROD``, ``STASH_CONS`` and ``SKETCH_EPOCH``,
* both sketch slots to IDLE with ``NEXT`` = 0, the sketch engine to disabled
  and the ring to disabled,
* every outstanding transaction on every port, which gets no response,
* the cache contents, so dirty data is lost and not written back,
* the maintenance queue.

It does not clear the sign seeds and H3 matrices of the slots.

After ``rst_n`` rises, every slice walks its sets to invalidate its tags and
clear its replacement state. ``STATUS.INIT_DONE`` is set when every slice has
finished, no more than 1,024 cycles after ``rst_n`` rises. Until then:

* ``AWREADY``, ``WREADY``, ``ARREADY``, ``dig_tready`` and ``stash_tready``
  stay low, and the memory port is idle,
* APB accesses are served normally,
* a maintenance command, a slot ARM or a ring enable written during the walk
  is accepted and waits, and starts when the walk ends.

A transfer presented in the first cycle after the walk ends is accepted
normally.

Memory must be reset together with the block. The block has only one clock
domain and one reset, so no part of it can be reset alone.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Read or write burst that AXI does not allow
     - SLVERR on every R beat or on B, no change
   * - Unsupported atomic, or a supported one with a wrong length, size,
       burst, alignment or lane width
     - SLVERR on B and on any R beats, no change, W beats consumed
   * - Miss in a partition whose mask is zero, on an AXI line visit
     - The visit fails: SLVERR on its R beats, or on the burst's B, and that
       line does not change. Other visits of the burst are performed.
   * - Miss in a partition whose mask is zero, on a sketch update
     - Unreachable while ARM and ``PART_MASKp`` refuse an empty mask for the
       partition of a slot that is not IDLE
   * - Fill answered with SLVERR or DECERR
     - The line is not installed. Every operation that was waiting for the
       fill completes with SLVERR (an AXI visit) or is dropped and counted (a
       sketch update), and changes nothing, until a stash line among them
       writes its whole line and makes it valid. A later access misses and
       reads memory again, unless a stash line made the line valid.
       ``CNT_FILL_ERR`` counts the fill and ``IRQ_STATUS.FILL_ERR`` is set.
   * - Write-back answered with SLVERR or DECERR
     - The line's data is lost. The block treats the write-back as done.
       ``CNT_WB_ERR`` counts it and ``IRQ_STATUS.WB_ERR`` is set.
   * - Digest with an older epoch, or while the engine is disabled
     - Dropped and counted in ``CNT_DIGEST_DROP``
   * - Stash record while the ring is full or disabled
     - Dropped and counted in ``STASH_DROP``
   * - Stash packet that is not four beats long
     - Padded or cut to four beats and counted in ``STASH_MALFORMED``
   * - ZERO by range that cannot allocate a line
     - The line is unchanged and ``MAINT_STATUS.ERR`` is set
   * - APB access to an unmapped address, write to a read-only register,
       reserved encoding or busy resource
     - PSLVERR, nothing changes, and an unmapped read returns zero

A failed AXI line visit within a burst makes the B of the whole burst SLVERR.
For a read, only the beats of the failed visit carry SLVERR, and the other
beats are OKAY with their data.

When a fill fails, the operations that were waiting for it are handled in
arrival order. Those ahead of the first stash line complete with SLVERR or are
dropped. A stash line writes its whole line and makes it valid and DIRTY, and
from then on the operations after it in that order, and every operation that
reaches the line later, are performed as hits on the stash data. If no stash
line was waiting, the line is invalid when the last operation is done.

Performance targets
===================

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Target
   * - Read hit latency, block idle, AR handshake to first ``RVALID``
     - At most 14 cycles
   * - Row updates a cycle per slice, uniform random counters, bank resident
     - At least 0.45
   * - Row updates a cycle per slice, Zipf 1.1 flow mix, bank resident
     - At least 0.8
   * - Stash stream with sketch updates at the rate above, ring with room
     - One beat a cycle with no drops

Every digest produces one row update in each slice, so 0.45 row updates a
cycle per slice is 0.45 digests a cycle. The sketch and stash rates are
measured from the first digest of a READY bank and the first record after the
ring's zeroing.

=============================
Fribourg-LLC architecture
=============================

Fribourg-LLC is built from four identical cache slices and a ring of shared
units around them. Each slice holds 512 KiB as 512 sets of 16 ways of 64-byte
lines and owns a quarter of the line addresses. The shared units are the two
AXI ingress units with their order trackers, a crossbar, the sketch engine,
the stash engine, the maintenance controller, the memory interface and the
register block. Everything runs on ``clk`` at 400 MHz and is reset by
``rst_n``.

This document is written for the designers of the block. What the block does
at its ports is specified in *Fribourg-LLC interface*, which decides wherever
the two differ.

.. code-block:: text

   s0_axi ─► ingress 0 ─ tracker 0 ─┐              ┌─ slice 0 ─┐
   s1_axi ─► ingress 1 ─ tracker 1 ─┤              ├─ slice 1 ─┤
   dig ────► sketch engine ─────────┼── crossbar ──┤           ├─ memory ─► m_axi
   stash ──► stash engine ──────────┤              ├─ slice 2 ─┤  interface
   apb ────► registers ─ maintenance┘              └─ slice 3 ─┘

   each slice: op pool ─► tag pipeline ─► data stage ─► responses
                              │   │            │
                            MSHRs └ coalescing buffer, atomic unit
                              │                │
                              └── write-back buffer ──► memory interface

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Module
     - Instances
     - Job
   * - ``frb_axi_ingress``
     - 2
     - Skid buffers, burst split into line visits, atomic decode and checks,
       slice hash, write-data gathering
   * - ``frb_order_tracker``
     - 2
     - Read slots and response data RAM, write-response entries, AXI order
       per ID
   * - ``frb_xbar``
     - 1
     - Requests from five sources to four slices, responses back
   * - ``frb_slice``
     - 4
     - One cache slice with the units below
   * - ``frb_op_pool``
     - 1 a slice
     - Source channels, 24 op entries, write-data RAM, per-source FIFOs,
       arbiter
   * - ``frb_tag_pipe``
     - 1 a slice
     - Tag SRAM, PLRU RAM, hit and victim choice, hazards; the slice's
       ordering point
   * - ``frb_mshr``
     - 1 a slice
     - 16 miss entries, parked-op lists, replay, fill requests
   * - ``frb_data_array``
     - 1 a slice
     - 32 macro pairs, their scheduler and the data stage; the only
       source of the slice's responses
   * - ``frb_atomic_unit``
     - 1 a slice
     - Lane ALU and the 8-line coalescing buffer
   * - ``frb_wbb``
     - 1 a slice
     - 8-entry write-back buffer and its data RAM
   * - ``frb_mem_if``
     - 1
     - Fills and write-backs of four slices onto ``m_axi``
   * - ``frb_sketch``
     - 1
     - Epoch control, H3 hashing, row updates, per-slice sketch queues
   * - ``frb_stash``
     - 1
     - Record framing, ring, producer and drop accounting
   * - ``frb_maint``
     - 1, with a walker a slice
     - Clean, invalidate and zero by partition or range; sketch clear and
       retire; ring zeroing
   * - ``frb_regs``
     - 1
     - APB4 registers, event counters, interrupt
   * - ``frb_ram_1p``, ``frb_ram_1r1w``
     - many
     - RAM wrappers that tile arrays onto the ASAP7 macros

Shared types and constants live in ``frb_pkg``.

Addresses
=========

The line address ``LA`` is ``addr[39:6]``. The slice is the XOR of the
seventeen 2-bit groups of ``LA``, the set is ``LA[10:2]`` and the tag is
``LA[33:11]``. ``LA[1:0]`` is rebuilt from the slice number and the other
fields, so it is not stored. The four lines of an aligned 256-byte group go to
four different slices in the same set, which the sketch bank layout relies on.

The slice takes its number of sets as a parameter. The slice placed for layout
has 64 sets (64 KiB) and a tag three bits wider.

Operations
==========

The ingress units and engines turn every request into line operations, each
addressed to one line in one slice.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Op
     - From
     - Flits
     - Action
   * - READ
     - ingress
     - 1
     - Return the whole line as two 256-bit beats
   * - WRITE
     - ingress
     - 2
     - Write the line under 64 byte strobes; FULL when every strobe is set
   * - ATOMIC
     - ingress
     - 1
     - ADD, SMAX or UMAX on 1, 2, 4 or 8 bytes; AtomicLoad returns the old
       value
   * - SKETCH
     - sketch engine
     - 1
     - Add a 17-bit signed increment to one lane
   * - STASH
     - stash engine
     - 2
     - Write a whole line
   * - MAINT
     - walker
     - 1
     - CLEAN, INVALIDATE, CLEAN_INVALIDATE or ZERO on one line, or on one
       way of one set for a partition
   * - EPOCH
     - sketch engine
     - 1
     - Marker that orders a bank retire behind the bank's updates

Every op carries its partition. A READ, ATOMIC, SKETCH or partial WRITE that
misses allocates a way and fills the line from memory. A FULL WRITE, STASH or
ZERO that misses allocates without a memory read and needs no MSHR. A WRITE,
ATOMIC, SKETCH, STASH or ZERO leaves the line DIRTY.

Slice
=====

Op pool and arbitration
-----------------------

Each of the five sources (ingress 0 and 1, sketch, stash, maintenance) has a
request channel into the op pool. The pool takes the first flit of at most
one new op a cycle, round-robin over the channels, and only when it has a free
entry and the source's FIFO has room. An op holds its pool entry from its
first flit until the data stage finishes it, so an op parked on an MSHR does
not hold up later ops of its source.

Write and stash data go into two 1R1W RAMs of 32 rows of 288 bits, with the
pool index as the row. A row holds 256 data bits and 32 strobes. Bank 0 takes
every first flit and bank 1 every second flit. A WRITE or STASH sends the
lower half of its line in its first flit and the upper half in its second, so
its halves land in banks 0 and 1. A one-flit op with data (an ATOMIC) keeps
its half in bank 0 even when it is the upper half. The data stage reads both
banks in one cycle and so gets the whole line and its 64 strobes at once. The
pool records which halves each entry holds and returns bank 0 as the upper
half when the entry holds no lower half.

The first flit's header goes into a third 1R1W RAM of 32 rows, read as the op
enters T0. While the tag pipeline holds T0, the row is read again in every
cycle, because the register files keep read data for one cycle only.

The pool takes a second flit into bank 1 in the same cycle as another op's
first flit into bank 0, because the banks have separate write ports. A
two-flit op thus costs its channel two cycles but takes only one arrival slot
from the other sources.

The pool's ready signals come from flops. At each edge the pool grants the
next cycle's first flit and second flit, round-robin over the sources that
will offer a flit then, with the free entries and per-source counts as they
will stand after this cycle. No source's valid therefore reaches another
source's ready in the same cycle. The grants need not know the next flits,
because each kind of flit has its own bank. Whenever a source has an open op
and another source offers a first flit, both are granted and both flits are
taken in the same cycle.

The crossbar gives each channel a hint of whether it will offer a flit next
cycle. For the ingress units, the sketch engine and maintenance, the hint is
the valid, because they hold a flit until it is taken, and the price is one
cycle for a source that was idle. The stash engine sends each line to its own
slice on one shared channel, so its valid would make the pool of the line it
has just finished grant it again, and the next line's pool would see it one
cycle late, giving two beats in three cycles. The engine therefore names the
slice of next cycle's flit (``stash_xbar_req_hint_slice``), worked out from
its output register, the crossbar's ready and the stream beat it takes this
cycle. Only that slice's pool grants the stash channel, and every STASH flit
is taken in the cycle it is offered when the slice has room. The stash
checker asserts that the hint names exactly the next cycle's flit.

Every op needs one of the first-flit slots, one a cycle, so the pool accepts
at most one op a cycle and at most two flits. Two sources that stream
two-flit writes reach two flits a cycle. With a third source of one-flit ops
beside them, the pool takes five flits every three cycles. The op pool tests
``op_pool_pair_rate_two`` and ``op_pool_pair_rate`` of ``make test`` measure
these two rates.

Each source has a FIFO of pool indices in arrival order, with a head (the
oldest op not yet past T2) and an issue pointer. T0 takes the op at a
source's issue pointer. When T2 retires an op, because it went to the data
stage or parked, the op leaves its FIFO head. When T2 cancels an op, that op
is its source's head. The issue pointer returns to the head at that clock
edge, and the tag pipeline kills the source's younger ops in T0 and T1, so
they are issued again in order.

A cancel names the resource that was missing, an MSHR or a write-back entry.
The source is blocked at the arbiter until that kind of resource frees, and a
free in the cycle of the cancel leaves it unblocked. The arbiter gives MSHR
replays first call, then goes round-robin over the sources that have an op
and are not blocked. Maintenance gets at least one slot in 16 cycles while it
has work and is not blocked, and at most one slot in eight while another
source has ops. Nothing issues before ``top_slc_issue_en``.

Tag pipeline
------------

The tag SRAM is single-ported. A set holds 16 entries of {tag, state, owner
partition} in 448 bits of two 256x256 macros. The state is INVALID, CLEAN or
DIRTY. A line whose fill is in flight is installed in the tags at allocation
and marked pending by its MSHR, not by the tag state. The PLRU state, 15 bits
a set, lives in a 1R1W RAM of 128 words of 64 bits with a bit mask, four sets
a word.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - Arbitrate; read the tag SRAM and the PLRU RAM
   * - T1
     - Compare 16 ways; pending ways of the set from the MSHRs;
       coalescing-buffer match; bypass from T2
   * - T2
     - Decide hit, merge, allocate, error completion or cancel; write tags
       and PLRU; hand the op to the data stage. This is the slice's ordering
       point.

One op enters a cycle. A tag write in T2 takes the port from the T0 read of
that cycle, which costs one bubble. Tags are written only for an allocation,
the first write to a CLEAN line, a maintenance state change, and the
invalidation after a failed fill. A hit on a DIRTY line writes nothing.

When T1 and T2 hold the same set, T1 takes from T2 the set contents being
written, the PLRU bits, the way just made pending, an MSHR just freed and the
coalescing-buffer change. The PLRU read in T0 gets the same bypass. T2 checks
the pending ways again against the live MSHR valid bits. No op decides on a
stale set this way, and two misses in one set never pick the same way.

When the data stage cannot take an op, T0 to T2 hold as a whole. The macros
keep read data for the cycle after a read only, so the tag SRAM and the PLRU
RAM read T1's set again in every held cycle, and T1 finds the set in the RAM
outputs when the hold ends. No tag or PLRU write happens while the pipeline
holds, so the read does not compete with one. "T2 never stalls" means that T2 never waits for
an MSHR, a way or a write-back entry: it cancels instead. A hold caused by the
data stage is allowed, because the data stage always drains.

Victim choice
-------------

The allowed ways are the partition's current mask less the ways that have a
pending fill. T2 takes the lowest invalid allowed way if there is one, and
otherwise walks the PLRU tree, turning at each node toward a subtree that holds
an allowed way. Hits are found in every way, whatever the masks, so a mask
change only steers later allocations. A hit or an allocation updates the PLRU
bits of its way.

T2 outcomes
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Outcome
     - When and what
   * - Hit
     - Line resident, no fill pending. The op goes to the data stage.
   * - Merge
     - Line pending. The op is appended to its MSHR's parked list. A MAINT
       op is cancelled instead and waits for an MSHR to free.
   * - Allocate with fill
     - Miss of a READ, ATOMIC, SKETCH or partial WRITE. Takes an MSHR and a
       victim way and installs the tag. The op itself is parked first on the
       new MSHR, so every list holds at least one op until its last replay. A
       victim-only dop goes to the data stage to read out a dirty victim.
   * - Allocate without fill
     - Miss of a FULL WRITE, STASH or ZERO. Takes a victim way that is not
       pending and no MSHR. The op goes to the data stage, which reads out a
       dirty victim before writing the new line.
   * - Error completion
     - Miss in a partition with an empty mask. The op goes to the data stage
       to be answered with SLVERR. A SKETCH op cannot reach this case, because
       its slot's partition mask cannot be emptied (see `Register block`_).
   * - Cancel
     - No free MSHR, every allowed way pending, a dirty victim or a CLEAN
       without a free write-back entry, or a MAINT op on a pending line.
       Replays never allocate, so they are never cancelled. A MAINT op that
       must write back a DIRTY line is cancelled like any other op when no
       entry is free.

Data stage and data array
-------------------------

The data array is 32 pairs of 256x256 single-port macros. A pair is selected
by ``{way ^ set[4:1], set[0]}`` and holds 256 lines, one half in each macro at
row ``set >> 1``. The way is XORed with set bits because a sketch bank or a
stash ring is zeroed into one way of consecutive sets. With ``{way, set[0]}``
all its lines would sit in two pairs, and half of the displacement writes would
hold the next update's read for a cycle. Two accesses to different pairs run in the same cycle. The
scheduler serves fill beats first and the op in the data stage second, so the
op waits only when a fill beat holds its pair. A fill beat is a whole half, so
it is written straight into its macro. A partial write within a half reads the
half, merges the strobed bytes and writes it back, because the macros have no
byte mask.

The data stage takes one ``dop_t`` a cycle from T2. In its first cycle it
reads the macros and the pool's write data, and in the second it merges,
writes, sends a line to the write-back buffer and queues the response. Every
op that leaves T2 without parking or cancelling passes through it, including
error completions, EPOCH markers and MAINT ops, so the data stage is the only
source of the slice's responses and the only place where a pool entry is
freed. A victim-only dop, whose op is parked, produces no response and frees
no entry.

An op in the second cycle may wait for the response queue, the write-back
buffer or a fill beat. The macros keep read data for the cycle after a read
only, so the data stage reads the op's row and the pool's write data again in
every cycle that the op waits. When a fill beat writes the pair in that cycle,
the row is read in the next cycle that no fill beat uses the pair, and the op
completes one cycle after that. This costs one flop and no data register.

An op on a buffered line takes the line from its coalescing-buffer entry
instead of the macros. The line source of the second cycle is therefore the
entry, the macro pair or zero, and its write goes to the entry or the pair:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Op
     - Line from
     - Written to
   * - READ, WRITE, STASH, ZERO on a buffered line
     - Entry
     - Entry
   * - ATOMIC or SKETCH on a buffered line
     - Entry
     - Entry, through the ALU
   * - ATOMIC or SKETCH that takes an entry
     - Macros
     - Entry, through the ALU; the displaced line to its own pair
   * - CLEAN of a dirty buffered line
     - Entry
     - Write-back buffer and its own pair
   * - CLEAN_INVALIDATE of a buffered line, or eviction of a dirty one
     - Entry
     - Write-back buffer; the entry is dropped
   * - Any other op
     - Macros
     - Macros

Coalescing buffer and atomic unit
---------------------------------

The coalescing buffer holds eight lines in flops, each with its set and way,
and owns the data of those lines. Every op on a buffered line is served from
the buffer: ATOMIC and SKETCH update it, READ returns it, WRITE, STASH and
ZERO overwrite it, CLEAN copies it to the write-back buffer, INVALIDATE drops
it, and an eviction takes the line's data from the buffer and frees the entry.

When T2 chooses a buffered way as a victim, for an allocation with or without
a fill, the entry is dropped. A dirty entry is first written back as the
victim, with the data stage taking the line from the buffer. A clean entry, for
example one that a CLEAN has copied out, has no data-stage pass, so T2 frees
it itself. The T2-to-T1 bypass carries the change in both cases. Otherwise the
buffer match in T1 would still hit the old line in the refilled way.

An ATOMIC or SKETCH on a hit that is not buffered takes the least recently
used entry. In its own data stage it writes the displaced line back to its set
and way and reads the new line, in one cycle unless both fall in one macro
pair. The displaced line is therefore back in the array before any younger op
reaches the data stage, and the T2-to-T1 bypass carries the buffer change to
the op behind. A uniform stream costs one line read and one line write per
update. A hot line costs one of each per residence.

The ALU works on one 64-bit word with lanes of 8, 16 or 32 bits. It adds with
wrap, unsigned saturation or signed saturation, and computes SMAX and UMAX,
lane by lane with no carry between lanes. A sketch increment is 17 bits
signed. The ALU adds it to the lane value extended to full precision and
saturates only the sum, or takes the sum modulo the lane size in wrap mode. It
never clamps the increment first. In a saturating mode a lane that holds a
sticky limit keeps it under every add, as *Fribourg-LLC interface* specifies
in section Atomic and sketch arithmetic.

The ALU sits in the second cycle of the data stage and writes its result into
the entry's flops at the end of that cycle, so the next op on the same word
reads the result straight from the entry. The unit thus takes one op a cycle,
including back-to-back ops on one word. Every op brings its lane width and add
mode in its argument: an AXI atomic the partition's mode that the ingress
checked it against, and a sketch update the mode of its slot. The slice never
reads ``PART_MODEp``, so an atomic uses one mode even when the register is
written while the atomic is in flight. The operand is read from the pool's write-data RAM, from the
bank of the half that holds it. An AtomicLoad answers with one beat, the old
256-bit half that holds its operand.

Each entry keeps its state twice. The tag side (valid, set, way and a 3-bit
recency rank) is written by T2, where the buffer's contents are decided in op
order. The data side (the line, its set and way, and a dirty bit that means
the macros hold an older copy) is written by the data stage. T1 compares its
registered set with the tag-side sets, with the entry that T2 changes in the
same cycle taken from T2, and registers the match. T2 combines the match with
the way found by the tag compare, so nothing is added after the compare in
T1. A free entry is taken before the least recently used one.

T2 uses a registered match only while the entry's live valid bit is set, so
an entry freed by the op ahead is never used, and the bypass of a freed entry
only keeps the registered match exact. The bypass of an entry that T2 takes is
needed. Without it, an op right behind an update of the same line would miss
the new entry and either take a second one or work on the array's older copy.

A CLEAN that copies a dirty entry out writes the line to its pair and clears
the entry's dirty bit in the same data-stage cycle. A clean entry that T2 frees
as a victim has no data-stage pass, and because its dirty bit is clear, the
update that next takes it writes nothing back. Its old way may hold another
line by then.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Buffer state
     - Flops a slice, counted from the RTL
   * - Line data, 8 x 512
     - 4,096
   * - Tag side, 8 x (valid, 9-bit set, way, rank)
     - 136
   * - Data side, 8 x (set, way, dirty)
     - 112

MSHRs
-----

Each of the 16 MSHRs holds a line address, its set and way, a fill state and
the head, tail and count of its parked list. The next pointers live in a
table indexed by pool entry. The MSHR sends its read only after the data stage
has read out its victim, and only while no write-back entry of the slice holds
the same line, because AXI does not order a read behind an earlier write.
Fill beats of different MSHRs may interleave, and each beat is written to the
data array as it arrives. After the second beat is written, the
parked ops replay in arrival order ahead of new ops. Ops that reach T2 for the
line while replays are in flight join the tail. The MSHR frees when the replay
of its last op passes T2.

When a fill returns an error, the line is not installed. Each parked op
replays with the error flag and completes with SLVERR without changing
anything, except a STASH, which writes its whole line and makes the way valid
and DIRTY. The MSHR then clears its error flag, so the rest of its list and
any op that joins the tail replay as hits on the stash data. Without a STASH,
the replay of the last op writes the way INVALID before the MSHR frees, and
the next access to the line misses and reads memory again.

Write-back buffer
-----------------

The write-back buffer has eight entries. Its data sits in a 1R1W RAM of 16
rows of 256 bits, two rows an entry. An entry holds the line address, sends
its AW only when no older entry holds the same line, sends its two W beats
after the AW, and is freed by its B. A W beat that waits for ``WREADY`` is
read from the RAM again in every cycle. A B with an error is counted and the
data is dropped. The buffer reports which entries are in use, for the maintenance
completion rule.

Memory interface
================

``frb_mem_if`` arbitrates round-robin over the slices, separately for reads
and writes, and sends the W beats of each write right after its AW. Read IDs
are {slice, MSHR} and write IDs are {0, slice, entry}, and no ID is reused
before its response returns, so memory may answer in any order. Responses are
routed by ID, and ``RREADY`` and ``BREADY`` stay high out of reset because the
slices always accept. The four slices share 32 bytes a cycle in each
direction, 12.8 GB/s each way at 400 MHz.

Ingress and order tracking
==========================

An ingress unit splits every AXI burst into line visits. A visit is a run of
consecutive beats in one line, so a WRAP burst that comes back to its first
line visits it twice. The unit sends each visit to its slice as one op, and it
works out the visit's slice when the visit is registered, which keeps the
slice hash off the crossbar's ready path.

AW and AR each wait in a one-entry buffer whose ready comes from a flop. The
write burst registers take an AW as the previous burst ends, so only one-beat
writes and atomics see a gap between bursts, and a one-beat write needs two
flits anyway. A read burst leaves its buffer with its last visit, and the gap
before the next costs no R bandwidth, because every READ brings two response
beats.

W beats pass through a one-beat register into a line image with 64 strobes.
The register is refilled in the cycle its beat is taken, so ``WREADY``
follows the image and the crossbar ready in that cycle and the port takes one
W beat a cycle. One W beat can be taken before its AW. Two visits share the
image. Once the first flit of a visit has left, the next visit may gather into
half 0 while half 1 waits for the second flit, whose header is held in a
register. A half can take a new beat in the cycle its flit leaves, because the
flit carries the old contents.

Atomics are decoded and checked when the AW is taken, against the lane width
of the partition in ``AWUSER``. The partition's mode read for that check is
kept with the burst and sent in the ATOMIC op's argument, and the slice
performs the atomic in that mode. A performed atomic becomes one ATOMIC flit in
the half that holds its operand, with the strobes of the operand's
``2^AWSIZE`` bytes whatever ``WSTRB`` holds. An AtomicLoad flit carries the
read slot on offer, as a READ flit does, and a refused read burst waits while
it is offered. A refused atomic drains its W beats and gets its SLVERR
responses without reaching a slice.

Each read visit takes one of 32 read slots. A slot records its ID, remaining
beats, offset, size, wrap mask, whether it ends its burst, and the slot it
waits for, the youngest older slot of the same ID. A wrap mask is always
``2^k - 1`` and is kept as k. Slices write response beats into the slot's
rows of a 64 x 256 1R1W data RAM, so a slice never waits for a port's
ordering. The R side sends beats from the oldest ready slot that waits for
nobody, and bypasses the RAM when that slot is first in line.

R leaves from one register. The register-file macros keep read data for the
cycle after the read only, so a beat read from the RAM that finds the R
register full is captured in a 256-bit beat register in that cycle and sent
from there. The R side thus keeps one beat a cycle, and ``RREADY`` reaches the
beat selection in the same cycle. The beat is not read again from the RAM,
because its slot may be freed and taken by a new visit while the beat waits.

Write bursts take one of 16 write entries, which count their visit
acknowledgements and send B in AW order per ID. An AtomicLoad takes a read slot
and a write entry, and its R beat carries ``AWID``. Its slot waits only for
the half that holds the operand. The slice answers with one beat, which the
tracker takes both as the slot's data and as the write entry's
acknowledgement, so B and R of one atomic leave in either order.

The crossbar routes requests combinationally to ``[slice][source]`` channels
and returns responses to their five destinations round-robin. A tracker's RAM
takes one beat a cycle, so when several slices answer one port in the same
cycle the crossbar passes one of them and the other slices' data stages wait.
A waiting data stage holds its slice's T0 to T2, and with them the slice's
sketch and stash ops. This cannot deadlock, because every beat has a row
reserved in the slot RAM when its visit takes a slot, so the tracker never
waits for the R side. The other destinations always accept.

Because the crossbar serves the slices of one port round-robin, each beat
waits at most three cycles, and a READ at most six. Every cycle a slice waits
is a slot lost to its sketch and stash ops. The loss grows with the read rate
of the ports and is largest when both ports stream read hits spread over all
four slices.

Sketch engine
=============

The engine hashes one digest a cycle and pushes one update into each slice's
sketch queue, and it accepts a digest only when all four queues have room. The
active slot's H3 matrices and sign seeds sit in flops. The seeds of both slots
are also held in a 64 x 64 register file written through APB, and a swap
copies the new slot's seeds from it into the flops while the digest port is
held.

Row r of a bank always lies in slice r: counter c of every row is in the same
aligned 256-byte group, and row r takes the line of the group that maps to
slice r. Every digest thus loads the four slices alike, whatever the flow mix.

``frb_sketch`` holds the digest pipeline and the four queues,
``frb_sketch_hash`` the active seeds and the hash trees, and
``frb_sketch_slots`` the registers, the slot states, the seed RAM and the two
maintenance origins.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Input
     - The digest register. Its epoch is compared with ``SKETCH_EPOCH`` in
       16-bit serial arithmetic, and the digest is dropped, moved on, or held
       for a swap.
   * - Hash
     - Four 12-bit H3 trees (an AND and five XOR levels for each bit) and four
       sign parities from the active seed flops. The counter is masked to K
       bits and shifted by the lane width into a group number and a byte
       offset, and the slot's base is copied along, so the next stage needs no
       slot multiplexer.
   * - Place
     - The group's first line is the base plus the group (a 32-bit add), its
       slice is the XOR fold of that line, and row r takes the line
       ``LA0 | (r ^ s)``. A count-sketch increment is negated here. The four
       updates are pushed into the four queues together.
   * - Queue
     - Four entries a slice of 59 bits (line, offset, increment, marker,
       bank). The head drives the slice's sketch channel, and its partition
       and mode are taken from the bank's slot, whose configuration cannot
       change before the slot is IDLE again.

A digest or a marker leaves the input stage only when every queue has room for
it and for the entry in the hash stage, so the hash stage never stalls. With
slices that take an update every cycle, each queue holds one entry and the
engine takes one digest a cycle (``sketch_rate``, run by ``make test``).
``dig_tready`` depends only on flops and on ``top_skt_en``, never on
``dig_tdata`` or on a slice's ready.

A SKETCH op carries the bank in ``rd_tag[0]``. An EPOCH marker carries the
retiring bank in ``rd_tag[0]`` and has ``wr_tag[0]`` set, so the engine tells
marker acknowledgements apart without counting the update acknowledgements.

Seed RAM
--------

The configuration words that software writes through ``SLOT_DATA`` sit in one
64 x 64 register file (``frb_ram_1r1w``, which maps it onto one
``fakeregfile_64x64``). Row ``{slot, WORD[5:1]}`` holds two words, the odd
word in the upper half, and a write uses the byte strobes as the bit mask, so
no read is needed. ``BASE_LO``, ``BASE_HI`` and ``GEOMETRY`` are kept in flops
for both slots. A ``SLOT_DATA`` read of a seed or H3 word takes one wait state
for the RAM, or more while a swap is loading seeds. Every other access is
answered in its first cycle.

Swap sequence
-------------

#. A digest that is newer than ``SKETCH_EPOCH``, or current while no slot is
   ACTIVE, stops in the input register. ``dig_tready`` is low from the next
   cycle, and ``SWAP_WAIT`` is set while slot ``NEXT`` is not READY.
#. When slot ``NEXT`` is READY, the ACTIVE slot becomes RETIRING and asks for
   a marker, slot ``NEXT`` becomes ACTIVE, ``NEXT`` toggles and
   ``SKETCH_EPOCH`` takes the digest's epoch, all in one cycle.
#. The marker enters the hash stage ahead of any digest, so it reaches every
   queue behind the last update of the old epoch. Meanwhile the 32 RAM rows
   of the new slot are read into the seed flops, one a cycle, which holds the
   digest for 34 cycles.
#. The held digest then goes on as a current one.
#. A slice acknowledges the marker once it has passed T2, so every older
   update there has been applied or parked ahead of any later op on its line.
   When all four slices have acknowledged it, the retire
   (CLEAN_INVALIDATE by range in the slot's partition) is handed to the
   maintenance controller on the slot's origin, and the slot becomes IDLE
   with its done pulse.

``SLOT_CMD`` RETIRE follows steps 3 and 5 for the ACTIVE slot. A digest of
the ACTIVE bank that is still in the input register when RETIRE or a
``SKETCH_EPOCH`` write is accepted keeps that bank, and the bank's marker
waits until the digest has entered the hash stage. ARM copies the
partition's mode into the slot, hands a ZERO by range over the bank to the
same origin and leaves the slot CLEARING until the done pulse. The range of a
bank is ``[B/64, B/64 + 4 * L * 2^K / 64)`` in lines.

The digest that starts a swap completes its handshake before it waits, as
*Fribourg-LLC interface*, section Digests, specifies. Deciding at the port
would put the 16-bit epoch compare on a path from ``dig_tdata`` to
``dig_tready``, and the port delays of the constraints leave no time for it.
The input register records ``ENABLE`` with the digest at its handshake. No
later digest passes the held one, and a digest that waits for slot ``NEXT``
is dropped and counted when you clear ``ENABLE``.

Flop count
----------

Counted from the structures above, the engine holds about 2,000 flops outside
its queues: 1,664 for the active seeds, 68 for the input register, 115 for
the hash stage and about 150 for the registers and slots. The four queues take
968 more (four entries of 59 bits and their pointers a slice), which the
flop table under `Budgets`_ counts with the engine.

Counter address in software
---------------------------

``frb_sketch_counter_addr()`` in ``sw/frb_regs.h`` must give the address
that the engine sends. For base B, lane width L bytes, row r and counter c it
computes ``g = (c * L) >> 6`` and ``o = (c * L) & 63``, then the group's first
line ``LA0 = (B >> 6) + 4 * g`` and its slice s as the XOR of the seventeen
2-bit groups of ``LA0``, and returns ``((LA0 | (r ^ s)) << 6) + o``. The slice
is taken from ``LA0``, not from the final line, and the OR is exact because
``LA0`` has its two low bits clear for a base aligned to 256 bytes. The
arithmetic must be done in 64 bits, because ``LA0 << 6`` needs 40.

Stash engine
============

The engine frames the stream into 128-byte records of four beats, padding a
short packet with zero beats and cutting a long one at four. At a record's
first beat it drops the record when the ring is disabled or full, and
otherwise sends the record's two lines to their slices as STASH ops as the
beats arrive. The producer pointer advances in record order when both lines of
a record have been acknowledged.

Every accepted beat goes into one output register of 256 bits, which drives
the crossbar flit. ``stash_tready`` follows the crossbar's ready for the beat
in that register, so the stream runs at one beat a cycle while the slices take
a flit a cycle, and no stream input reaches a slice in the cycle it arrives.
Padding beats are made in the same register while ``stash_tready`` is low. A
dropped record and the cut tail of a long packet are taken at full rate
without using the register.

Beside the flit, the engine tells the crossbar which slice next cycle's flit
goes to, as section Op pool and arbitration describes. The first slice of the
next record is kept in a two-bit register, because the record address step
would otherwise lie on the path to the op pools' grants.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Use
   * - ``wr_tag``
     - Record number modulo 16, the record's slot
   * - ``rd_tag[0]``
     - Line of the record: 0 for beats 0 and 1, 1 for beats 2 and 3
   * - Slots
     - 16 records between acceptance and ``STASH_PROD``, two acknowledgement
       bits each. A first beat waits while all 16 are in use, which covers
       about 64 cycles of slice round trip at full rate.
   * - Record address
     - A register stepped by one record at each accepted record and reloaded
       with the base at ring entry 0, so no adder on the ring offset is needed

The producer pointer takes at most one record a cycle and shows a record two
cycles after its second acknowledgement. The ring-full test and the
``STASH_CONS`` check are made combinationally from the pointers as they stand
in the cycle of the first beat or of the write. Whether the ring ends within
2^40 is kept in a flag that follows ``STASH_BASE`` and ``STASH_SIZE`` a cycle
later, which is always ahead of the ``STASH_CTRL`` write that enables.

When software enables the ring, the engine asks the maintenance controller
(origin ``ORG_STASH``) to ZERO the ring's range in its partition and holds
``stash_tready`` low until that is done. Every ring line is then resident and
DIRTY before the first record, so a STASH hits, writes no tag and costs no
bubble from the first record on. The command's range is held in the record
address register and a copy of ``STASH_SIZE``, so a disable and new settings
while the command waits do not change it. The command's end line has 35 bits,
so a ring that ends exactly at 2^40 is zeroed up to and including its last
line.

The engine keeps ``STASH_CTRL``, ``STASH_BASE_LO``, ``STASH_BASE_HI``,
``STASH_SIZE``, ``STASH_PROD``, ``STASH_CONS``, ``STASH_DROP`` and
``STASH_MALFORMED`` itself and answers its register window in the cycle of the
access. It sends one-cycle pulses to the register block for the two
interrupts.

Maintenance
===========

The controller, ``frb_maint``, runs one command at a time, in arrival order,
from four origins: software, the clear or retire of sketch slot 0, the same
for slot 1, and the ring zeroing. It holds one walker per slice
(``frb_maint_walker``), which issues the command's MAINT ops into that slice's
maintenance channel. Maintenance ops meet the coalescing buffer like any other
op, and one that meets a pending line is cancelled and re-issued by the slice
from its own source FIFO, so the walker never sees a cancel.

Command queue
-------------

An engine's command arrives when its ``org_mnt_cmd_valid`` rises, and the
software command arrives when ``MAINT_CMD`` is written with ``START`` set. The
queue is a pending bit per origin and a 4 x 4 age matrix that records which of
two queued origins came first. Commands that arrive in the same cycle queue in
origin order: slot 0, slot 1, stash, software.

An engine's command is accepted (``mnt_org_cmd_ready``) only when it starts,
so the controller keeps no copy of a queued command. The engine must hold
valid and the command stable until then, as the handshake requires. The
software command stays in the ``MAINT_*`` registers, which refuse writes
while ``MAINT_STATUS.BUSY`` is set.

The controller steps through four states. In IDLE it waits for a queued
command and for ``top_mnt_en``, so a command written during the reset walk
waits there. In LOAD it takes the oldest command from its origin, registers
its operation, scope, partition and last line (end minus one), and starts the
walkers. The end line of a command has 35 bits (``END_LA_W``), so a range can
end at 2^40, and the last line below 2^40 fits the 34-bit last line. Bit 8 of
``MAINT_END_HI`` is kept in a flop of its own, and a software end with it set
is taken as 2^40. An empty range goes from LOAD straight to DONE and touches no line.
RUN lasts until every walker is done. DONE pulses ``mnt_org_cmd_done`` of the
origin, or sets ``MAINT_STATUS.DONE`` and pulses ``mnt_regs_done`` for
software, and returns the walkers to idle.

Walkers
-------

In range scope a walker steps through the aligned groups of four lines, from
the group of the first line to the group of the last. Every group holds one
line of each slice, and the walker offers its own line, or skips it when it
lies outside the range at either end. In partition scope it steps through
every set and way, way fastest, with ``LA[1:0]`` chosen so that the line falls
in its slice. Each op is acted on only when the way is valid and owned by the
partition. A walker offers an op in every cycle that its slice accepts one,
and ``maint_rate`` (``make test``) measures 1.00 op a cycle in each slice over
a 4,096-line range with the slices always ready. A walker holds back while 31
of its ops are unacknowledged, more than the 16 that the slice queues for one
source.

A walker has finished when every op it issued has been acknowledged. At that
moment it takes a snapshot of its slice's ``slc_mnt_wbb_busy`` and waits until
every snapshotted entry has gone idle at least once. The command completes
when all four walkers have done so. This covers entries filled by ordinary
evictions, because an eviction just ahead of the walker leaves the line's only
copy in the write-back buffer. An entry is idle for at least one cycle
between a B and its next allocation, so a busy slice cannot hold a walker
indefinitely.

An acknowledgement with SLVERR sets ``MAINT_STATUS.ERR`` when the running
command is software's. The engines have no error input, so their commands
ignore it.

The unit holds about 333 flops. The controller has 137, most of them the
software range registers (69) and the registered last line (34). Each walker
has 49: a 32-bit position, a 5-bit acknowledgement counter, the 8-bit
snapshot, its state and the offer bit.

Write-back entries
------------------

No write-back entry is reserved for a MAINT op when it is issued. A CLEAN or
CLEAN_INVALIDATE of a DIRTY line, or a ZERO that evicts a dirty victim, is
cancelled in T2 when the slice has no free entry, and the maintenance source
is blocked until an entry frees. The maintenance ops behind it in T0 and T1
are killed and issued again in order. During a retire, when write-back entries
free slowly, each cancel costs slots that sketch updates could use (see
`Throughput`_). The arbiter caps maintenance at one slot in eight while
another source has ops (see `Op pool and arbitration`_).

Reset walk
==========

After reset each slice walks its sets, one a cycle, writing INVALID tags and
clearing the PLRU RAM, and then raises ``slc_top_init_done``. The top level
ANDs the four and registers the result into ``top_slc_issue_en``,
``top_ing_ready_en`` and ``top_regs_init_done``. Until then the AXI and
stream ports keep their ready signals low and no slice issues from any source.
APB is served at once, and a command written during the walk waits for it.

Register block
==============

``frb_regs`` decodes APB and keeps the identification, status, interrupt,
partition and counter registers. The sketch (0x080 to 0x0BF), stash (0x0C0
to 0x0FF) and maintenance (0x100 to 0x17F) windows are passed to their
engines: the access is loaded into a register in the setup phase, the valid is
high in every cycle of the access phase, and the engine answers ready, data
and error in the same cycle. ``apb_pready`` follows the engine's ready, which
only ``SLOT_DATA`` holds low. Events of the slices and engines are registered
once before they reach the counters and ``IRQ_STATUS``. The tag pipeline
registers its hit, miss and drop events once more, the MSHRs their fill
error event and the write-back buffer its write-back and write-back error
events, so that no T2 decision, fill beat or B response reaches an output of
the slice. These events are counted a cycle later.

A ``PART_MASKp`` write that would leave the mask empty is refused when an
engine's own maintenance command may still need the partition. The stash
engine reports the ring's partition while ``ENABLE`` is set and the
partition of its zeroing command until that command is done. The sketch
engine reports the partition of every slot that is not IDLE. These are flops
in the engines, and every change of them follows an APB write or a
maintenance completion, so the check in the access phase sees them current.

RAMs
====

.. list-table::
   :header-rows: 1
   :widths: 30 22 16 32

   * - Array
     - Shape
     - Wrapper
     - Per
   * - Data
     - 64 x 256x256
     - 1p
     - slice
   * - Tags
     - 512 sets x 448 bits in 4 x 256x256
     - 1p
     - slice
   * - PLRU
     - 128 x 64, bit mask
     - 1r1w
     - slice
   * - Write data and strobes
     - 2 x 32 x 288
     - 1r1w
     - slice
   * - Op headers
     - 32 x 128
     - 1r1w
     - slice
   * - Write-back data
     - 16 x 256
     - 1r1w
     - slice
   * - Read response data
     - 64 x 256
     - 1r1w
     - order tracker
   * - Sketch seeds
     - 64 x 64
     - 1r1w
     - block

A read gives its word in the cycle after the read enable only. The macros'
Liberty files promise nothing later, so every reader that needs the word
longer reads the same row again. The simulation models in ``rtl/sim`` and the
wrappers' flop arrays in simulation drive unknowns in the cycle after one
without a read, or the inverted word where the simulator runs in two states,
so that a reader that relies on held data fails its tests. A single-port
macro treats a write cycle as a cycle without a read.

Budgets
=======

Read hit latency
----------------

The limit is 14 cycles from the AR handshake to the first R beat with the
cache idle. The path takes eleven, because the read splitter registers each
line visit and the op pool grants an idle source one cycle after it asks.
The table places each step in its cycle from the registers of the RTL. Only
the total is measured, by ``top_hit_latency``.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 1
     - AR in the ingress input register
   * - 2
     - Split and slice hash into the visit register
   * - 3
     - Read slot, request offered to the slice
   * - 4
     - Op pool grant and flit accepted
   * - 5
     - Header read, source FIFO and arbiter
   * - 6 to 8
     - T0, T1, T2
   * - 9
     - Macro read
   * - 10
     - Response queue, response to the order tracker, bypass to R
   * - 11
     - ``RVALID``

Throughput
----------

A slice's tag pipeline takes one op a cycle, and every digest loads the four
slices equally. On uniform resident counters each update takes a buffer entry,
so it costs one line read and one displacement write in the data array. A
bank of 4,096 counters a row spreads even the Zipf 1.1 mix over 256 lines a
slice, more than the eight entries cover, so most Zipf updates cost the same.
The two accesses share a cycle when they fall in different pairs, which the
pair select of section Data stage and data array makes the common case (a
bank in one way meets a conflict on about one update in 32). The remaining
bubbles are those few pair conflicts and the one-cycle grant of a sketch queue
that ran empty.

The budget is counted in flits at the op pool and in slots at T0. The stash
stream at one beat a cycle sends each slice one two-flit STASH every eight
cycles. Beside Zipf updates at 0.8, a slice thus receives 1.05 flits a cycle,
of which 0.925 are first flits and 0.125 second flits. Because a second flit
goes into bank 1 in the same cycle as a first flit into bank 0, the pool needs
0.925 arrival slots a cycle, and T0 issues 0.925 ops a cycle. The ring's
zeroing at enable keeps STASH ops free of tag writes, and the stash engine's
hint of section Op pool and arbitration lets a line's first flit be taken in
the cycle it is offered.

These rates are measured by the ``top_perf_*`` tests of ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 46 22 16 16

   * - Case
     - Test
     - Target
     - Measured
   * - Row updates a cycle per slice, uniform resident counters
     - ``top_perf_uniform``
     - 0.45
     - 0.969
   * - Row updates a cycle per slice, Zipf 1.1 over 100,000 flows
     - ``top_perf_zipf``
     - 0.8
     - 0.968
   * - Stash beats a cycle, with no drops
     - ``top_perf_stash``
     - 1
     - 1.000
   * - Row updates a cycle per slice beside the stash
     - ``top_perf_stash``
     - 0.8
     - 0.824
   * - Digests a cycle while a dirty bank retires
     - ``top_perf_swap``
     - none
     - 0.738

AXI traffic, read-response waits at the crossbar and maintenance take slots
from the same budget. During the retire of a fully dirty bank, write-back
entries free at about 0.076 a cycle a slice. Each lets one CLEAN_INVALIDATE
through with its tag-write bubble, and the walker's next op is then cancelled
for want of an entry, about 0.3 of the slots as row R4 of *Fribourg-LLC
design review* works out.
Arming a slot costs up to one ZERO in eight slots plus its tag-write bubble,
about 0.25 of the slots. While either runs, the slots left are fewer than the
0.925 that Zipf updates at 0.8 and the stash need together, so the update rate
falls until the command ends (about 3,400 cycles for the retire of a fully
dirty bank of 256 lines a slice, and about 2,000 for an arm of that size).

Memory bandwidth
----------------

The 64 MSHRs are each held about 109 cycles on a 100-cycle memory, which
covers about 15 GB/s. The 256-bit read channel caps fills at 12.8 GB/s, and
that is the block's fill bandwidth.

Flops
-----

The limit is 12,000 flops a slice outside the macros, read both as each slice
instance and as the whole block divided by four. ``make synth`` reports both,
and the per-unit figures below come from its report (``build/synth/flops.txt``)
for the complete block. It gives 8,530 to 8,532 flops for the slice instances
and 11,615 for the whole block divided by four, both under the limit. The
slice lines give slice 0.

.. list-table::
   :header-rows: 1
   :widths: 56 22 22

   * - Where
     - Estimate
     - ``make synth``
   * - Coalescing buffer and lane ALU, 8 x (512 data + set, way, state)
     - 4,250
     - 4,344
   * - Tag pipeline, with the 448-bit set held for the tag write
     - 850
     - 815
   * - Data path registers and response queue
     - 900
     - 795
   * - MSHRs, 16 x 55 bits and 24 next pointers of 5 bits
     - 1,000
     - 1,518
   * - Op pool, 24 entries, strobes and late fields in RAM
     - 1,200
     - 387
   * - Write-back buffer and slice control
     - 1,650
     - 672
   * - Slice total
     - 9,850
     - 8,531
   * - Order trackers, 2 x (32 read slots, 16 write entries, R register
       and beat register)
     - 4,100
     - 4,692
   * - Ingress units, 2 x (shared line image, one-entry AW, AR and W
       buffers)
     - 2,050
     - 2,722
   * - Sketch engine, active H3 matrices and sign seeds (1,664), input and
       hash stages, slots, registers and the four slice queues (968)
     - 1,990
     - 2,961
   * - Registers and event counters
     - 700
     - 488
   * - Memory interface skid buffers
     - 600
     - 634
   * - Stash engine, output register and record framing
     - 350
     - 497
   * - Maintenance controller, queue, software registers and four walkers
     - 332
     - 333
   * - Crossbar and top level
     - 50
     - 9
   * - Shared units, block total
     - 10,172
     - 12,336
   * - Shared units, per slice
     - 2,543
     - 3,084
   * - Slice with its share of the shared units
     - 12,393
     - 11,615

The first plan counted the sketch queues and the walkers in the slice. They
are built in the sketch engine and the maintenance controller, so the slice's
last line holds only the write-back buffer. The MSHRs
exceed their estimate by 518 flops and have not been cut. An ingress unit holds more than its estimate,
chiefly the burst state of both channels, the visit register of the read
splitter and the held header of the second flit. The margin to the limit is
385 flops a slice. The cuts left for later are the read-slot fields used only
when R is sent, which can move into the slot RAM once the first beat of a slot
is issued a cycle after its fields are read, and the active H3 matrices, which
can be read from a RAM instead of flops.

Departures from the first plan
==============================

The design differs from its first plan in these points:

* The write-data RAM is two banks of 32 x 288, one for each line half, so the
  data stage reads a whole line and its strobes in one cycle.
* The op that allocates an MSHR is parked first on it, so every parked list is
  non-empty until its last replay.
* The data stage is the slice's only response source, including error
  completions and markers.
* A sketch increment is added at full precision and only the sum is
  saturated, where the plan clamped the increment first.
* A maintenance command waits for every write-back entry that was in use when
  a walker finished, not only for the write-backs the command caused.
* After a failed fill the last replay invalidates the way, and a parked STASH
  still writes its line.
* Enabling the ring zeroes its range first, so the stash and sketch targets
  hold from the first record rather than after the first lap.
* No write-back entry is reserved for a MAINT op at issue. The slice cancels
  a MAINT op that lacks an entry, as it does any other op.
* The walkers sit in the maintenance controller, one per slice, rather than
  in the slices.

The slice's message protocol and its pipeline were model-checked before the
RTL was written, and again with the coalescing buffer, updates parked on an
MSHR and maintenance of buffered lines once those were added.
*Fribourg-LLC protocol models* gives their scope, results and the rules they
settled.

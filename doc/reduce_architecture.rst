============================================
Fribourg-LLC reduction engine architecture
============================================

The engine is a five-stage chain on one clock. The ingress checks each packet
and stores its payload, the slot table decides what the packet does, the
accumulator reads, combines and writes the stored chunk, and the egress sends
the output packets. The registers hold the jobs and count events. Packets
move through the chain in the order that they arrived, and no unit reorders
them. What is seen at the ports is specified in *Fribourg-LLC reduction engine
interface*.

.. code-block:: text

              ┌──────────── registers (APB, jobs, busy, counters, irq) ──────────┐
              │ cfg, enabled          clear walks          retire, saturate      │
              ▼                          ▼                                        │
    in ─► skid ─► check ─► packet buffer    slot table      accumulator       egress ─► out
                   │       (32 beats)  ──►  (64 x 74 bits) ─► (4 banks,    ─► (4-beat
                   └► descriptor FIFO ─►    decide, bypass    write queue,     FIFO)
                      (32 entries)          clear walker      lane ALU)

Every unit is written against the types of ``frb_reduce_pkg``. The RAMs sit
behind the library wrappers ``frb_ram_1p`` and ``frb_ram_1r1w``, and the
FIFOs are ``frb_fifo``. These three modules are the only code shared with the
cache.

Units and interfaces
====================

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Job
   * - Ingress
     - ``frb_reduce_ingress``
     - Input skid buffer, header check, packet buffer, descriptor FIFO
   * - Slot table
     - ``frb_reduce_slots``
     - Seen masks and counts, the decision, the CLEAR walker
   * - Accumulator
     - ``frb_reduce_accum``
     - Data banks, write queue, bypasses, output beats
   * - Lane ALU
     - ``frb_reduce_alu``
     - Combines a stored beat with a payload beat, inside the accumulator
   * - Egress
     - ``frb_reduce_egress``
     - Header words, output FIFO
   * - Registers
     - ``frb_reduce_regs``
     - APB, job configuration and state, busy tracking, counters, interrupt

The units talk through these signals. A stream with ``valid`` and ``ready``
moves one item in each cycle in which both are high.

.. list-table::
   :header-rows: 1
   :widths: 38 16 46

   * - Signal
     - Type
     - Meaning
   * - ``ingress_slots_desc_*``
     - ``desc_t`` stream
     - A committed contribution: header fields and the buffer address of its
       first payload beat
   * - ``slots_accum_op_*``
     - ``slot_op_t`` stream
     - The decision for one contribution (``act``, ``result``), with the
       header, the engine slot number, the buffer address and the job's P,
       operation and lane width
   * - ``accum_ingress_read_en``, ``_addr``; ``ingress_accum_read_data``
     - RAM port
     - Read of one packet buffer beat; the data is valid in the next cycle
       only
   * - ``accum_ingress_release_valid``, ``_beats``
     - event
     - The oldest committed packet's P beats are free again
   * - ``accum_egress_valid``, ``accum_egress_beat``
     - ``out_beat_t``
     - One output beat, header or payload, pushed without a ready
   * - ``egress_accum_credit``
     - event
     - One output FIFO entry has left the engine
   * - ``regs_job_cfg``, ``regs_job_enabled``
     - per job
     - Configuration and enable bit, stable while a job's packet is in flight
   * - ``regs_slots_clear_*``, ``slots_regs_clear_done``
     - stream, event
     - Start of a CLEAR walk, and its end
   * - ``ingress_regs_take``
     - ``job_event_t``
     - A header of an enabled job was taken on ``in_*``
   * - ``ingress_regs_malformed``
     - ``job_event_t``
     - A taken packet was dropped as malformed
   * - ``accum_regs_retire``, ``egress_regs_retire``
     - ``job_event_t``
     - A packet left the engine with no output packet (raised at W of its
       last beat, or at W of its drop slot), or with the last beat of its
       output packet taken on ``out_*``
   * - ``accum_regs_write_jobs``
     - per job
     - The job has a beat waiting in the write queue
   * - ``accum_regs_saturate``
     - ``job_event_t``
     - A ``SUM_SAT`` combination clamped a lane
   * - ``ingress_regs_accepted``, ``_disabled``, ``slots_regs_result``,
       ``_resend``, ``_duplicate``
     - event
     - Counter increments

Ingress
=======

The input is a two-entry skid buffer, so ``in_tready`` comes from a flop. A
flop at the input tracks whether the next beat is a header. When a header is
taken, the enable bit of its job is sampled in the same cycle and stored with
the beat, and for an enabled job ``ingress_regs_take`` is raised. The job is
counted busy from the next cycle, before the header is checked, so a
configuration write that follows a disable cannot slip in while the packet
sits in the skid buffer.

The check stage takes beats from the skid buffer. At the header it decides
whether the packet is a disabled drop, is malformed by its slot or rank, or
may be accepted. Payload beats of a packet that may still be accepted are
written into the packet buffer at the write pointer. At the last beat the
packet is committed (a descriptor enters the FIFO) or dropped (the write
pointer returns to the packet's first beat). A packet whose beat P has no
``in_tlast`` is marked malformed, and the check stage discards beats without
writing them until ``in_tlast``.

The packet buffer is a 32 x 256 one-read one-write RAM, which the wrapper
builds from six ``fakeregfile_32x46`` register-file macros side by side. A payload beat moves
out of the skid buffer only when the buffer has a free row, and the buffer is
freed in order by the accumulator's release. The descriptor FIFO has 32
entries, one for each row, so it is never full while a row is free.

Slot table
==========

The table holds 74 bits a slot: for each version a 32-bit seen mask and a
5-bit count. It is a 64 x 74 one-read one-write RAM, which the wrapper builds from two
``fakeregfile_64x64`` register-file macros. A descriptor is read in
stage S0, and in S1 the state is decided and written back. When the slot in S1
is the slot that S1 wrote in the cycle before, S1 takes the written state by
bypass, because the RAM returns the old word for a read in the cycle of a
write. One register holds the last written slot and state.

The decision follows the slot protocol table of *Fribourg-LLC reduction
engine interface*, section Slot protocol, and gives ``act``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``act``
     - Accumulator work
   * - ``ACT_STORE``
     - Write the payload beats. With ``result`` set (N = 1), also send them
       as a RESULT.
   * - ``ACT_ADD``
     - Read, combine and write each beat. With ``result`` set, also send the
       combined beats as a RESULT.
   * - ``ACT_RESEND``
     - Read each beat and send it as a RESEND. The payload is not read.
   * - ``ACT_DROP``
     - Nothing but the release of the packet's buffer rows.

S0 starts a read only when the op FIFO (four entries) has room for every op
that S0 and S1 hold, so S1 never waits and no RAM read is lost. Because the
op in S1 is counted a cycle before it reaches the FIFO, the FIFO needs three
entries or more for S0 to take a descriptor every cycle while the
accumulator takes one-slot ops. With two it took two descriptors in three
cycles, and a backlog of P = 1 parts drained at that rate.

The CLEAR walker writes zero to one slot a cycle, in cycles when S1 does not
write, from ``BASE`` to ``BASE + COUNT - 1`` of the job it was given. It runs
one walk at a time. The registers refuse a CLEAR that overlaps a job with
packets in flight, so no packet reads a slot that the walker writes.

Accumulator
===========

The chunk data is 64 slots x 2 versions x 8 beats of 256 bits (32 KiB) in
four single-port 256 x 256 banks (``fakeram7_256x256``). Beat b of engine
slot s (``slot_index``) lies in bank ``(s + b) mod 4``, at row ``{s, version,
b / 4}`` (``bank_of`` and ``bank_row`` in ``frb_reduce_pkg``). The slot
number turns the bank sequence, so parts on neighbouring slots start on
different banks. A bank and a row together name exactly one beat: the row
gives the slot, the version and b / 4, and the bank then gives b mod 4.

Pipeline
--------

The accumulator has three stages:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - R
     - The sequencer issues one slot a cycle for the op at the head: a
       header slot first when the op sends a packet, then one slot for each
       of the P beats. A beat of ``ACT_ADD`` or ``ACT_RESEND`` reads its bank,
       and a beat of ``ACT_STORE`` or ``ACT_ADD`` reads its packet buffer row.
       ``ACT_DROP`` takes one slot. The op's P buffer rows are released in
       the cycle after its last slot, when the last read data has been
       taken.
   * - X
     - The stored operand is taken from the youngest of the W stage, the
       write queue (youngest entry first) and the bank's read data that
       holds the same bank row. The lane ALU combines it with the payload.
   * - W
     - The result is registered. An output beat is pushed to the egress. A
       beat of ``ACT_STORE`` or ``ACT_ADD`` is written to its bank, or enters
       the write queue.

W writes its bank directly unless R reads that bank in the same cycle or a
queued beat waits for that bank. Otherwise the beat enters the queue. The
oldest queue entry writes its bank in any cycle in which R does not read that
bank, and a full queue takes W's push in the cycle in which its oldest entry
writes. Two writes of one beat always go to one bank, so they land in order,
and the bypass always finds the newest value of a beat that is not yet in its
bank. The queue has two entries. R holds a slot that reads a bank only when
the queue is full, W pushes and the read falls in the bank of the oldest
entry, the one case in which the queue could not take the push. This hold is
exact for any contents of the queue. Parts on different slots start on
different banks, so the queue can hold beats of two banks, and then a beat of
the younger entry's bank in W must also hold a read of the oldest entry's
bank. A beat whose bank and row X or W is about to write skips its bank read,
so a stream of parts on one slot version does not fight its own writes for the
bank. When X holds the write, W supplies the operand in the next cycle. When W
holds it, W's beat enters the queue even if its bank is free, so that the
queue supplies it. R also works out the operand's source (W, a queue entry or
a bank) for the beat it issues and registers it, so the multiplexer in X
starts from flops. Slots that read no bank (a header, a beat of ``ACT_STORE``,
a drop) are never held back by the queue.

Reads never wait and the macros' read data is used in the cycle after the
read only, so no stalled read needs to be captured. The stall of the plan is
a credit count at R: an output slot is issued only while the egress FIFO has
a free entry for it, counting the beats in X and W. When ``out_tready`` is
low, the credits run out, the sequencer stops, the op FIFO and then the
descriptor FIFO fill, and at last the packet buffer fills and ``in_tready``
falls.

Bank budget
-----------

A contribution of P beats takes P + 1 input cycles. The beats of one part
step through the four banks from bank ``s mod 4``, so for P up to 4 each bank
serves at most one read and one write a packet, and for P from 5 to 8 at
most two of each. Within one op, the write of beat b (two cycles after its
read) and the read of beat b + 2 fall in different banks. Once an entry
waits, W pushes every writing beat of that bank behind it, and the oldest
entry drains in the same cycle unless R reads its bank. A write of one op
meets a read of the next op in one bank at most at the boundary between the
two, and the slot that R may lose there is covered by the cycle that every
packet spends on its header at the input. The banks therefore never limit the
rate at one beat a cycle.

Parts on neighbouring slots can still meet in a bank where one part ends and
the next begins: at P = 3 or 7 the write of the first part's second-last beat
falls in the bank of the next part's first read, and behind a RESULT header
the same happens at P = 2 or 6. The write queue takes these beats without a
lost slot.

P = 1 is the tight case. A part without output that combines (``ACT_ADD``)
then reads and writes bank ``s mod 4`` two cycles apart. A run of such parts
on slots s, s + 1, s + 2 and so on finds the bank of each write free of reads
and issues one part a cycle. Parts on different rows of one bank (the two
versions of a slot, or slots whose numbers differ by a multiple of four) back
to back need that bank for a read and a write each, so they take about two
cycles each, and a backlog of them on four slots of one bank drains at about
0.6 slots a cycle. The input brings a P = 1 packet every two cycles, so the
rate at the ports holds while ``out_tready`` is high. A backlog of such parts that
built up while the output was stalled drains only as fast as the input leaves
room.

Lane ALU
--------

The ALU is combinational and works the three lane widths in parallel. Its
longest path is a 32-bit add and compare, which fits in the X stage behind
the bypass multiplexer at 400 MHz.

Egress
======

The egress FIFO holds four beats of 256 bits with the last flag and the job.
The header word is built as the beat is pushed. A pop raises
``egress_accum_credit``, and the pop of a last beat raises
``egress_regs_retire``. Four entries cover the credit loop from R to the pop,
so the output runs at one beat a cycle while ``out_tready`` is high.

Registers
=========

The registers hold the eight jobs' configuration, enable, ``CLEAN``,
``CLEARING`` and ``SATURATED`` bits, a 7-bit in-flight count for each job and
the counters. The in-flight count rises on ``ingress_regs_take`` and falls on
``ingress_regs_malformed``, ``accum_regs_retire`` and ``egress_regs_retire``,
which may all come in one cycle. A job is ``BUSY`` while its count is not
zero or it has a beat in the write queue. The overlap checks of an enable or
CLEAR compare the written job's range with the seven other ranges in the
access cycle.

Pending CLEAR walks are kept as a mask and given to the slot table one at a
time, lowest job first.

Latency and rate
================

The RESULT header of an idle engine reaches ``out_tvalid`` in seven cycles
after the last beat is taken: skid buffer, check and commit, descriptor
FIFO, S0, S1 and op FIFO, R, X and W, egress FIFO. The target is 10.

At one beat a cycle each packet spends P + 1 cycles at the input, and the
accumulator spends P + 1 slots on a packet that sends an output packet, P on
one that does not and one on a drop. The output needs P + 1 cycles for each
output packet. No unit adds a cycle per packet, so the rate holds for every P
and N.

Flops
=====

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Unit
     - Estimate
     - Main items
   * - Ingress
     - 1,250
     - Skid buffer 2 x 260, descriptor FIFO 32 x 20, pointers
   * - Slot table
     - 250
     - Bypass word and S0 and S1 descriptors, op FIFO 4 x 38
   * - Accumulator
     - 900
     - W register, write queue 2 x 270, sequencer
   * - Egress
     - 1,050
     - FIFO 4 x 260
   * - Registers
     - 700
     - Job registers, in-flight counts, six 32-bit counters
   * - Total
     - 4,150
     - The limit is 5,000

==============================
Fribourg-LLC design review
==============================

The plan of the block was reviewed before design work began, by reviewers who
had only the requirements and the plan. They worked concrete cases through it,
recomputed its budgets, and reported each fault with the case that shows it.
A second pass over the fixed plan found five more cases, listed as A to E. The
table keeps every finding with its fix and the test or run that covers it.

A third pass took the design's departures from its first plan and worked cases
through them against *Fribourg-LLC interface* and *Fribourg-LLC
architecture*, on paper, without simulation or synthesis. It found seven more faults,
listed as R1 to R7. Several of their fixes landed with units that were written
after the review (the stash engine, the coalescing buffer and maintenance),
and the rows say which. Every unit is now built.
*Fribourg-LLC architecture* describes the design with all fixes applied.

A fourth pass took the changes made since the third and worked cases through
them on paper against the same two documents, reading the RTL only to see how
a case was built. The changes are the RAM rows read again while their reader
waits, with the order tracker's beat register, the refusal of a
``PART_MASKp`` write that would empty an engine's partition, ranges and banks
that end at 2^40, the extra register on the slice's events, and response and
last signals held low while their channel holds no beat. The pass found one
fault, listed as F1, which is fixed. The cases that passed are not in the table.

The "Covered by" column names the tests that exercise each failing case and
says in one sentence what they check. Every named test passed in the full run
of ``make test`` by ``.ci/run`` on a fresh clone of release 1.0, in the
simulator and in Verilator, except ``top_fill_bandwidth`` (row 15), a missed
figure. Where a part of a case is marked "not yet covered", no test exercises
that part, and the row says why.
``dv/top`` is the top-level testbench and ``dv/slice`` the slice testbench.
Every named test is run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An update displaces coalescing-buffer line Y in favour of line P.
       Y's write to the array waits at the lowest priority and outside the
       buffer's compare, so a READ, ATOMIC, eviction or retire of Y in that
       window reads the stale array copy. Updates are lost or stale data is
       returned.
     - high
     - The displacing op writes Y back in its own data stage, before any
       younger op gets there, in the same cycle as its read of P unless both
       use one macro pair. The T2-to-T1 bypass carries the buffer change.
     - ``slice_cb_displace``: with the buffer full, an update to a new line is
       followed at once by a READ, an ATOMIC and a CLEAN_INVALIDATE of the
       displaced line, with the new line in the displaced line's macro pair in
       two rounds and in another pair in two. ``slice_cb_random`` and its
       ``_err``, ``_reset`` and ``_press`` runs send random atomics, sketch
       updates and cleans over more lines than the buffer holds, against the
       reference. ``top_amo_displace`` and ``top_amo_displace_maint`` aim a
       displacement at eight lines in turn, with an AtomicLoad and a read of
       the line right behind it, and the second also a CLEAN_INVALIDATE after
       which the line must miss. The buffer checker asserts that no op reads a
       line from the macros while a dirty entry holds it.
   * - 2
     - A CLEAN puts version 1 of line X in write-back entry 0. A core writes
       version 2 and a miss evicts X into entry 1. Memory finishes entry 1
       first, and ends with version 1.
     - high
     - An entry sends its AW only when no older entry holds the same line.
     - ``slice_wb_order`` and ``top_wb_order``: memory that answers writes out
       of order, one line written, evicted, written and evicted again so that
       two entries hold it, then read back. ``top_maint_wb_order`` is the CLEAN
       variant: in 12 rounds a CLEAN puts version 1 in the write-back buffer
       and a miss evicts version 2 behind it, and memory must end with version
       2. It fails when no round leaves two write-backs of one line; in the
       last run all 12 did.
   * - 3
     - ZERO left lines CLEAN. A cleared counter line that no update touched
       is dropped at retire without a write-back, so memory keeps an older
       epoch's counts. A clean zero line evicted mid-epoch is refilled with
       old counts.
     - high
     - ZERO leaves the line DIRTY, on a hit or a miss, in both scopes.
     - ``top_maint_zero``: ZERO by range over eight dirty resident and eight
       missing lines reads no memory, every line then hits, and each line
       evicted afterwards is written back and reads zero in memory.
       ``top_sketch_zero``: two sparse epochs on one bank range, the second
       reusing it through the other slot, with every bank line evicted in
       mid-epoch. After each retire every counter of the bank, touched or not,
       is compared in memory with the model.
   * - 4
     - A WRAP read of four 32-byte beats from offset 32 of a 128-byte region
       goes to line A, then B, then A again. One slot per line either
       reorders the beats or hangs.
     - high
     - Bursts are split into line visits, runs of consecutive beats in one
       line, each with its own op and slot.
     - ``top_wrap_revisit`` (WRAP bursts that return to their first line),
       ``ports_directed`` and the random tests ``top_random_*`` and
       ``ports_random`` (every burst type, length and size against the model).
   * - 5
     - An INVALIDATE parks on a pending line ahead of an ATOMIC. At replay it
       drops the line and the ATOMIC misses: a second MSHR for one line, a
       livelock, or two parked writes reordered.
     - high
     - A maintenance op that meets a pending line is cancelled and re-issued,
       never parked.
     - ``slice_parked_writes`` and ``slice_pm_m2`` cover the two parked writes
       of one source. ``top_maint_pending``: in eight rounds a read miss waits
       300 cycles for its fill while an INVALIDATE or a CLEAN_INVALIDATE of the
       line runs and two writes of one ID reach it. Both writes must answer
       OKAY, the command must complete, and later reads of the line are checked
       against the model.
   * - 6
     - A sketch increment of 17 bits packed into a narrow lane: in a 16-bit
       signed saturating lane +40,000 becomes -25,536, and in an 8-bit
       unsigned lane 1,500 becomes 220 instead of 255.
     - medium
     - Superseded by row A: the whole increment is added at full precision
       and only the sum is saturated or wrapped.
     - ``top_sketch_flush_1`` to ``_3``: epochs in all nine lane modes between
       them, count-min and count-sketch, with increments of 30,000 to 65,535
       bytes beside increments of 0 to 9 in the same banks. After each retire
       every counter is compared in memory with the model.
       ``slice_amo_examples`` checks 0 + 1,500 in 8-bit unsigned saturating and
       wrapping lanes (255 and 220), and ``slice_sketch_lanes`` mixed-sign
       increments in every lane mode.
   * - 7
     - A miss sends its read at once while its dirty victim waits behind fill
       beats for a data-array read. A short-latency fill overwrites the
       victim before it is read out.
     - medium
     - The MSHR sends its read only after the data stage has read out its
       victim.
     - ``slice_random_short_lat``, ``top_short_latency_1`` and
       ``top_short_latency_2``: memory with short random latency and
       eviction-heavy traffic.
   * - 8
     - The ring-full test is an equality. A consumer pointer written behind
       its current value makes the difference exceed the ring size, and the
       ring overwrites unread records without counting a drop.
     - medium
     - A consumer write outside the range from the current consumer pointer
       to the producer pointer is refused with PSLVERR.
     - ``stash_cons`` in ``dv/unit/stash``: stale, future and wrapped consumer
       values refused, then the ring filled. ``top_stash_cons``: on a ring of
       four records, the stale values 0xFFFF and 1 and the future values 5,
       0x8002 and 7 are refused with PSLVERR, then the ring is filled again:
       two records fit, two are dropped, and the unread records read back
       intact.
   * - 9
     - Two back-to-back misses in one set of a two-way partition, one way
       already pending, both choose the free way, because T1 does not see
       the way that T2 has just made pending.
     - medium
     - The T2-to-T1 bypass also carries the newly pending way, and T2
       re-checks pending ways against the live MSHRs.
     - ``slice_two_way_pending``, ``top_two_miss_set`` and ``slice_pm_p147``,
       with the bound checkers for one MSHR per line and one way per line.
   * - 10
     - APB answers during the reset walk, so a maintenance start or a slot
       arm could issue ops against tags not yet initialized.
     - low
     - No slice issues from any source until every slice has finished its
       walk. Commands written meanwhile wait.
     - ``top_reset_access`` and ``slice_first_cycle`` check that nothing is
       accepted or issued before the walk ends and that an access in the first
       cycle after it is served. ``maint_directed`` and ``maint_reset`` check
       at unit level that a maintenance command written before the walk ends
       waits and issues nothing. ``top_maint_reset`` writes a ZERO, a slot ARM
       and a ring enable during the walk: ``MAINT_STATUS`` reads BUSY until the
       walk ends, and then the ZERO completes, the slot reaches READY and the
       ring is zeroed. ``top_sketch_reset`` and ``top_stash_reset`` check that
       a digest or a stash beat offered from reset is not taken while
       ``STATUS.INIT_DONE`` reads 0.
   * - 11
     - Under Zipf 1.1 the hottest flow carries about 10% of digests. Its four
       rows land unevenly on the slices, so the busiest slice holds the
       digest rate under 0.8, and lower still with the stash running.
     - high
     - Row r of a bank always lies in slice r, so every digest sends one
       update to each slice.
     - ``top_perf_zipf``: 20,000 digests of a Zipf 1.1 mix over 100,000 flows,
       measured at 0.968 row updates a cycle per slice (0.966 in Verilator)
       against 0.8. ``top_perf_stash``: the same mix beside the stash stream at
       full rate, 0.824 (0.827) against 0.8. ``top_perf_uniform`` measures
       0.969 (0.968) for uniform counters. The sketch unit tests
       (``sketch_modes`` and the others of ``dv/unit/sketch``) and the engine
       checker check that row r goes to slice r, and ``sketch_rate`` that the
       engine takes one digest a cycle when the slices do not hold it back.
   * - 12
     - Eight write-back entries held about 105 cycles each drain 0.076 lines a
       cycle a slice. A retire of 256 dirty lines a slice stalls T2 on every
       walker op, and sketch updates fall to about 0.08 a cycle for
       thousands of cycles.
     - high
     - T2 never waits for a resource. An op that lacks a write-back entry, an
       MSHR or a free way is cancelled and its source blocked until the
       resource frees. Partition scope issues one op per way.
     - ``top_perf_swap``: 12,000 uniform digests dirty a bank of 1,024 lines,
       then the swap retires it while the new bank takes digests. The new bank
       took 0.738 digests a cycle over the 3,809 cycles of the retire (0.719 in
       Verilator) and 0.942 over its epoch. The test prints these rates without
       a limit. It fails if a digest waits more than 5,000 cycles or if either
       bank differs from the model. ``maint_random_partition`` checks at unit
       level one op per set and way in every slice.
   * - 13
     - The op pool's 800 flops allow 33 bits an entry, but its fields need
       about 67 and the strobes 64 more. The block ends near 12,300 to 13,800
       flops a slice.
     - high
     - Strobes and fields used after T2 go in RAM. Only the active slot's
       seeds stay in flops, and the other slot's are copied from a register
       file at the swap.
     - ``make synth`` flop report on the complete block: 8,532 flops for the
       largest slice instance and 11,615 for the whole block divided by four,
       both under the limit of 12,000. The op pool takes 387.
   * - 14
     - With every MSHR busy, a cancelled ingress op re-issues on every
       round-robin turn for about 100 cycles and halves the sketch rate.
     - medium
     - A cancelled op's source is blocked at the arbiter until the resource
       it lacked frees.
     - ``top_retry_block`` checks the data and progress of hits on one port
       while the other port's misses hold every MSHR. It prints their time,
       2,176 cycles for 300 hits (2,107 in Verilator), but sets no limit on it,
       because the specification gives none. The sketch rate beside such misses
       is not yet covered: no test measures digests while misses hold every
       MSHR.
   * - 15
     - The 16 GB/s figure assumed MSHRs held 100 cycles. They are held about
       109, which covers about 15 GB/s, and the 256-bit read channel caps
       fills at 12.8 GB/s.
     - low
     - The figures are corrected. The read-channel cap follows from the
       required port width and is stated in *Fribourg-LLC architecture*.
     - ``top_fill_bandwidth``: streaming misses from both ports against a
       100-cycle memory. It measures 12.30 GB/s (12.32 GB/s in Verilator) and
       fails against the requirement's 16 GB/s, as this row predicts. It is
       listed in ``dv/known_failures.txt``.
   * - A
     - The plan clamped a sketch increment to the lane before adding. In a
       16-bit signed saturating lane holding -10,000, +40,000 is clamped to
       +32,767 and gives 22,767 instead of 30,000.
     - high
     - The increment is added in full to the lane value extended to full
       precision, and only the sum is saturated, or taken modulo the lane
       size in wrap mode.
     - ``slice_amo_examples`` checks the examples of *Fribourg-LLC interface*,
       section Atomic and sketch arithmetic, with their values written out, and
       ``slice_sketch_lanes`` every lane mode against the testbench's
       reference. ``top_sketch_flush_1`` to ``_3`` send increments of 30,000 to
       65,535 bytes in every lane mode and compare every counter with the
       model, which adds at full precision and saturates only the sum.
   * - B
     - A maintenance command waited only for the write-backs it caused. An
       eviction just ahead of a walker leaves the only copy of a dirty line
       in the write-back buffer, the walker finds the line missing, and the
       command or retire completes before memory has the data.
     - high
     - A command completes only after every write-back entry that was in use
       in a slice when that slice's walk ended has its response, whatever
       caused it.
     - At unit level every ``maint_*`` test checks that no command completes
       before the entries busy at each slice's last acknowledgement have gone
       idle. ``top_maint_ops_1`` and ``_2`` evict dirty lines of the scope just
       before each command, with write responses up to 600 cycles late, and
       check memory for every line in scope at completion. They fail unless
       some command starts with a write-back still waiting for its B.
       ``top_maint_wb_wait`` holds the B of the only copy of a line for 2,000
       cycles and checks that ``MAINT_STATUS.DONE`` comes later. For a retire,
       ``top_mixed_1`` to ``_3`` check each bank in memory when ``SLOT_IDLE``
       is seen, while traffic of a partition that shares the bank's ways runs
       against memory of 20 to 300 cycles. No test confirms that a bank line
       was still in the write-back buffer when a retire's walk ended, so the
       retire case is set up but not confirmed.
   * - C
     - After a failed fill the line stayed installed in the tags. When the
       MSHR freed, the next read hit and returned the error beats' data with
       OKAY.
     - high
     - Every parked op completes with SLVERR and changes nothing, and the
       last replay makes the way INVALID before the MSHR frees, so the next
       access misses again.
     - ``slice_fill_err`` and ``top_mem_read_error``: injected read error with
       several parked ops, then an access to the same line, which misses again.
   * - D
     - A ring enabled on a partition with an empty mask dropped its lines one
       by one, so a record could be half written while the producer pointer
       moved on. A STASH parked behind a read whose fill failed was dropped
       under the failed-fill rule, and its record was lost.
     - high
     - A write that leaves the ring's partition with an empty mask while the
       ring is enabled, its zeroing runs or a record is still being written,
       or that enables a ring on one, is refused with PSLVERR (row F1 extends
       this to records under way at a disable). A STASH parked on a failed
       fill still writes and validates its whole line.
     - ``regs_directed`` (the refused ``PART_MASK`` write) and ``stash_regs``
       (the refused enable) test the units. ``top_regs_map`` checks both
       refusals at the top level, and that the mask is kept.
       ``top_part_mask_engines`` checks the refusal while the ring is enabled
       and while its zeroing runs after a disable.
       ``slice_cb_fill_err`` parks two atomics and a sketch update, then a
       STASH, then an atomic, a sketch update and a READ on a line whose fill
       fails. The ops ahead of the STASH answer SLVERR, with the sketch update
       counted as a drop, the STASH and the ops behind it answer OKAY, and the
       read is checked exactly against the stash data.
   * - E
     - On the ring's first lap every STASH missed and wrote its tag, which
       costs a bubble each. The plan measured the stash and sketch targets
       only after the first lap, which the requirements do not allow.
     - medium
     - Enabling the ring zeroes its range first, with ``stash_tready`` low,
       so stash lines hit DIRTY lines from the first record, and the targets
       are measured from the first record.
     - ``stash_zero`` checks that the stream is held until the zeroing ends and
       taken right after it. Every top-level stash test checks that
       ``stash_tready`` stays low after the enable until ``STATUS.STASH_READY``
       reads 1. ``top_perf_stash`` measures from the first record after the
       zeroing of a 1,024-record ring: 900 records at 1.000 beat a cycle with
       no drop, Zipf 1.1 updates at 0.824 row updates a cycle per slice beside
       them, and no ring line read from memory.
   * - R1
     - Zipf 1.1 updates at 0.8 a cycle and the stash at one beat a cycle send
       a slice 0.8 one-flit SKETCH ops and one two-flit STASH every eight
       cycles, 1.05 flits a cycle. The pool took one flit a cycle and the
       budget counted ops, so the stash and sketch targets could not both be
       met.
     - high
     - The budget is counted in flits. The pool takes the second flit of a
       WRITE or STASH into write-data bank 1 in the same cycle as another
       op's first flit into bank 0, because the banks have separate write
       ports. The pool grants the pair whenever both flits are offered.
     - ``op_pool_pair_rate`` and ``op_pool_pair_rate_two``: the pool's flit
       rate with two-flit streams, 1.667 and 2.000 flits a cycle in the last
       run. ``top_perf_stash``: the stash at one beat a cycle with no drop and
       Zipf 1.1 updates at 0.824 row updates a cycle per slice together.
   * - R2
     - An update brings line X into a coalescing-buffer entry and a CLEAN
       leaves it there clean. A READ miss in X's set takes X's way as a
       clean victim, so no dop frees the entry, and the replayed READ
       matches the entry and returns X's data. A FULL WRITE, STASH or ZERO
       into the way has the same hole.
     - high
     - When T2 chooses a buffered way as a victim, the entry is dropped,
       after a write-back through the data stage if it is dirty, and the
       T2-to-T1 bypass carries the change. Lands with the coalescing buffer.
     - ``slice_cb_victim``: buffered line, CLEAN, then a conflicting miss;
       buffered dirty line evicted by a FULL WRITE, a STASH and a ZERO into its
       way, each followed by a read of the line. ``top_amo_victim`` and
       ``top_amo_victim_maint`` work the case through AXI in a one-way
       partition: a line held by an atomic, clean or dirty, loses the way to a
       read miss of another line, and later reads and atomics of the line are
       checked against the model. The second test also runs each round with a
       CLEAN of the line first. The clean case uses an atomic that leaves the
       data unchanged.
   * - R3
     - Two count-sketch flows of opposite sign, 40,000 bytes each, share a
       counter in a 16-bit signed saturating lane. The counter goes to 32,767
       and then to -7,233, which is neither the exact sum nor a saturation
       value.
     - medium
     - Saturation is sticky in both saturating modes. A lane at its maximum
       or minimum keeps it under every later add, so a counter holds the
       exact sum or a saturation value. In unsigned mode zero is the cleared
       value and cannot be sticky, so ARM refuses a count-sketch slot on an
       unsigned saturating partition, whose negative increments would clamp
       at zero.
     - ``slice_sketch_lanes`` and ``slice_amo_lanes``: mixed-sign sketch
       increments and atomic adds in every lane mode, and
       ``slice_amo_examples`` for the sticky limits. ``top_amo_arith`` checks
       hand-worked sticky cases of both signs through AXI, and a saturated
       16-bit lane beside counting lanes after 300 adds. The ARM refusal of a
       count-sketch slot on an unsigned saturating partition is checked by
       ``sketch_regs``, and at the top level by ``top_regs_map`` and
       ``top_sketch_flush_1`` to ``_3``.
   * - R4
     - While a fully dirty bank retires, each freed write-back entry lets one
       CLEAN_INVALIDATE through, the walker's next op is cancelled and the op
       behind it killed, about 0.3 of the slots for some 3,400 cycles. While
       a slot is armed, round-robin gives maintenance up to half the slots.
     - medium
     - A MAINT op that needs a write-back entry is issued only against an
       entry reserved for it at issue, so it is never cancelled for that
       reason. Maintenance takes at most one slot in eight while another
       source has ops, and still at least one in sixteen while it has work.
       The reservation was not built with maintenance. The slice cancels a
       MAINT op that lacks an entry and blocks the source until one frees,
       as *Fribourg-LLC architecture* describes under Maintenance. The slots left during a retire or an arm are
       still below what Zipf updates at 0.8 and the stash need, as
       *Fribourg-LLC architecture* states under Throughput.
     - ``top_perf_swap``: an epoch swap with a bank of 1,024 dirty lines
       retiring. The new bank took 0.738 digests a cycle during the retire
       (0.719 in Verilator). The rate is printed, not judged.
   * - R5
     - Counting the structures the documents name gives about 1,000 flops
       for the MSHRs, not 800, and about 2,500 a slice for the shared units,
       not 2,000. A slice with its share reaches about 12,300 against the
       limit.
     - medium
     - The budget has a line for every shared unit, and each line is
       checked against the synthesis report. The estimate was over the
       limit, and the ingress units and order trackers were cut.
     - ``make synth`` flop report per unit, given beside each estimate in
       *Fribourg-LLC architecture*, section Flops. The shared units take 3,084
       flops a slice, and a slice with its share 11,615.
   * - R6
     - A core READ misses a ring line and parks, a STASH merges behind it,
       and the fill fails. The STASH makes the line valid and
       ``STASH_PROD`` advances, but a read that arrives while the list
       replays joins it and gets SLVERR for a record that may be read.
     - low
     - Once a parked STASH has made the line valid, the rest of the MSHR's
       list and later arrivals are served as hits on the stash data. Lands
       with the stash engine.
     - ``slice_cb_fill_err`` parks an atomic, a sketch update and a READ behind
       a STASH on a line whose fill fails, and checks that they answer OKAY and
       that the read returns the stash data. Not yet covered: a core READ at
       the head of the list, and reads that arrive while the list replays,
       because no test parks a READ ahead of the STASH or sends an access to
       the line during the replays.
   * - R7
     - Four slices answer one port in the same cycle while its order
       tracker writes one beat a cycle. The documents claimed both that
       every destination accepts and that no slice waits for another.
     - low
     - A slice's data stage may wait for the crossbar when several slices
       answer one port in one cycle. This cannot deadlock, and its cost to
       sketch and stash ops is stated in *Fribourg-LLC architecture*.
     - ``top_random_*`` and ``top_hammer_*``: read traffic from both ports into
       every slice, checked for data and progress.
   * - F1
     - A record's first two beats arrive and its first line is written.
       Software clears ``STASH_CTRL.ENABLE`` and then writes zero to the ring
       partition's ``PART_MASKp``. The write is taken, because the ring is no
       longer enabled and its zeroing has finished. The record's second line
       was evicted earlier by another partition that shares its way, so its
       STASH misses with an empty mask and is answered with SLVERR. The engine
       takes the answer as an acknowledgement, ``STASH_PROD`` advances, and
       the record reads back with the old second line, where *Fribourg-LLC
       interface* says that a record under way at a disable completes
       normally.
     - medium
     - The stash engine holds the partition of a record in flight as well,
       so a ``PART_MASKp`` write that would empty it is refused while a
       record accepted before the disable is still being written, the
       condition that already refuses a new enable. *Fribourg-LLC interface*,
       section PART_MASKp, lists the case.
     - ``top_stash_disable_mask``: a ring of two records in a one-way
       partition, with the second line of record 0 evicted by a full write of
       another partition into that way. Two beats, the disable, the mask write
       and the last two beats follow, and then ``STASH_PROD`` must read 1 and
       the record must read back whole. The test takes the mask write refused
       or not, and expects it refused. It failed on the design before the fix,
       where beats 2 and 3 read zero, the evicted line as memory holds it.

Sketch flush change
-------------------

A digest taken while ``SKETCH_CTRL.ENABLE`` was set could be dropped by the
documented flush, because the input stage tested the live ``ENABLE`` while the
digest waited in its register and a RETIRE's marker could pass it. The repair
records ``ENABLE`` with the digest at its handshake and keeps a digest of the
retiring bank ahead of that bank's marker. It was given, with the
requirements and the two cache documents, to a reviewer who had no part in it
and who worked RETIRE against a digest waiting for room, for seed loading and
for slot ``NEXT``, ``ENABLE`` cleared and set again, ``SKETCH_EPOCH`` writes,
pending markers of both slots, the drop count and reset in each case. The
three findings are S1 to S3.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Slot 0 is ACTIVE at epoch 5 and slot 1 is READY. A digest of epoch 6
       starts the swap and waits while slot 1's seeds load. Software clears
       ``ENABLE`` and writes ``SKETCH_EPOCH`` = 7, which is legal while
       ``ENABLE`` is clear. The digest is now compared with 7, found older
       and dropped. Written lower (4), the epoch makes the digest look newer
       and it is dropped as waiting for ``NEXT``. A current digest held
       behind full row queues starts a swap that nobody asked for.
     - high
     - An accepted ``SKETCH_EPOCH`` write keeps the waiting digest on the
       bank that was ACTIVE, as a RETIRE does, so every digest is classified
       against the epoch at its acceptance. *Fribourg-LLC interface*,
       sections Digests and SKETCH_EPOCH, say so.
     - ``top_sketch_flush_epoch``: the three cases with the epoch write
       from 0 to 12 cycles after the clear, checking the drop count, the
       epoch, the slot states and every counter of each retired bank. It
       failed on the design before the fix in every case and offset.
   * - S2
     - A newer digest taken in the cycle in which the write that clears
       ``ENABLE`` completes still starts its swap, so the slot that software
       thought ACTIVE is already RETIRING and its RETIRE is refused.
     - low
     - None in the design, which follows the rule that ``ENABLE`` counts at
       the handshake. *Fribourg-LLC interface*, section Setting up and
       flushing, tells software to retire the slot that ``SLOT_STATUS``
       shows ACTIVE after the clear.
     - Not covered by a test. The model follows the same rule.
   * - S3
     - The sketch checker judged a drop as older against the live epoch, so
       it passed on S1.
     - medium
     - The checker captures the digest's class at its handshake and asserts
       the drop rule against it.
     - The sketch checker's assertions in every top-level test. With the
       fix removed from a copy of the RTL, they fire in cases A to C.

Reduction engine
================

The plan of the reduction engine was given, with the requirements, to one
reviewer who had no part in it, and who worked ordinary operation, limits,
mode changes and the budgets. Its four findings are E1 to E4. The budgets of
the plan (bank accesses a packet, the output rate at N = 1, the result
latency and the flops) were recomputed against the plan and held.

The specification and microarchitecture that were written from the fixed
plan (*Fribourg-LLC reduction engine interface* and *Fribourg-LLC reduction
engine architecture*) were reviewed in the same way before the RTL was
tested, on paper, by a reviewer who read only the requirements and those two
documents. Its findings are D1 to D5. The accumulator's protocol model found
D1 as well (*Fribourg-LLC reduction engine protocol models*). Every test
named below is in ``dv/reduce`` or ``dv/unit/reduce_accum`` and is run by
``make test`` in the simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - N = 2. Worker A sends its part of version 0, times out and resends,
       and the resend is delayed in the network. B's part completes the
       chunk, and the RESULT to B is lost. A receives the RESULT and sends
       its part of the next chunk on version 1, which clears A from the seen
       mask of version 0. The delayed resend then arrives, finds A absent
       and a count of 0, and starts version 0 again. B's resend of version 0
       is now a duplicate of a chunk under way and is dropped for ever.
     - high
     - The network must keep each worker's packets in order in both
       directions, while it may lose any of them. *Fribourg-LLC reduction
       engine interface*, section Workers and network, states the rule and
       the case that breaks without it.
     - ``reduce_r1_stale_resend``: the trace with the delayed resend
       delivered before A's next part, as the rule demands, and B's resend
       answered with a RESEND. ``reduce_unordered_restart``: the trace
       without the rule, checking the restart that the specification
       describes. ``reduce_random_*``: workers that lose and resend in both
       directions in order. The slot protocol model.
   * - E2
     - Job A (slots 0 to 7) has four packets queued behind a stalled output
       and is disabled, so it is busy. Job B is set on slots 0 to 7 and
       enabled. An overlap check against enabled jobs alone lets it through,
       the walker clears the slots, and A's queued packets then write stale
       seen bits and data into B's slots.
     - high
     - An enable or CLEAR is refused while the job's range overlaps a job
       that is enabled, busy or clearing. CLEAR is a command of its own,
       given only to a disabled and idle job.
     - ``reduce_r2_busy_overlap``: the output is stalled with packets of A
       queued, A is disabled, and an enable and a CLEAR of B are refused.
       Once the queue drains both are taken and B's results are checked in
       full.
   * - E3
     - N = 2. Version 1 completes, A receives the RESULT and B's copy is
       lost. A sends on version 0. Software disables and enables the job,
       and the enable clears the slots. B's resend of version 1 finds an
       empty seen mask and is stored as the first part of a new chunk
       without a RESEND, so B and the version 0 chunk wait for ever.
     - high
     - Enable and disable keep the slot state, so a disable is a pause. A
       configuration write leaves the job unclean, only CLEAR cleans it,
       and an enable is refused while the job is unclean.
     - ``reduce_r3_pause_clear``: a pause and resume after a lost RESULT,
       and the unclean, CLEAR and refused-enable sequence.
       ``reduce_random_*``: pauses and resumes in mid-traffic with losses.
   * - E4
     - 8-bit lanes with signed saturation, N = 3, parts +100, +100 and
       -100. In the order A, B, C the sum clamps at 127 and ends at 27. In
       the order A, C, B it ends at 100. Losses and resends change the
       order, so one chunk gives two results.
     - medium
     - Signed saturation is not offered. SUM wraps or saturates unsigned,
       MIN and MAX are exact, so every operation gives one result in any
       order. The sticky flag reports unsigned saturation only.
     - ``reduce_r4_sat_orders``: the same chunks delivered in shuffled
       orders with SUM_SAT, each checked against the exact result and the
       SATURATED flag.
   * - D1
     - N = 1, P = 8, contributions back to back, output ready. The
       accumulator issued a beat that writes only when the write queue had
       room for it and for every writing beat in X and W. With two writing
       beats in flight and a two-entry queue it held every third slot, so a
       packet took 12 slots against 9 input cycles, the packet buffer
       filled and ``in_tready`` fell for every P of 3 or more.
     - high
     - Only a slot that reads a bank is held back, and only when the queue
       is full, W pushes and the read would block the queue's oldest entry.
       A slot that reads the row which X is about to write skips the read,
       because the bypass from W supplies the operand.
     - ``reduce_perf_n1`` and ``reduce_perf_n32``: ``in_tready`` never low
       at every P with N = 1 and with back-to-back parts on one slot
       version. ``reduce_accum_rate`` measures the slot count of streams
       at every P, P = 1 included since the bank map turns by the slot
       index (row M2). The accumulator model checks that R never holds a
       slot with the queue empty.
   * - D2
     - The packet buffer and the slot table must be read and written in one
       cycle, and every ``fakeram7`` macro has one port, so the two RAMs
       would be built from about 12,900 flops.
     - none
     - Not a fault. The one-read one-write wrapper maps both RAMs onto the
       platform's ``fakeregfile`` register-file macros, six 32 x 46 for the
       buffer and two 64 x 64 for the table.
     - ``make synth-reduce``: the cell report lists four
       ``fakeram7_256x256``, six ``fakeregfile_32x46`` and two
       ``fakeregfile_64x64``, and the engine has 3,929 flops against 5,000.
   * - D3
     - Jobs 0 and 1 share slots and both are cleared. Job 1 is enabled,
       takes one part and is disabled. Job 0 is still clean and can be
       enabled, and its part is added to job 1's partial chunk. In a second
       case job 0 is paused mid-chunk and job 1 is cleared over the shared
       slots, so job 0's resends start new chunks after it resumes and it
       hangs.
     - high
     - An enable or CLEAR of a job that is taken clears the clean bit of
       every other job whose range overlaps it.
     - ``reduce_clean_overlap``: both cases, with the refused enable and
       the exact result after a CLEAR. ``reduce_registers``.
   * - D4
     - A configuration or control write arrives in the cycle in which a
       job's busy or clearing state falls, or a counter is read in the
       cycle of its event. The specification gave no outcome.
     - medium
     - Accesses are decoded in their setup phase and checked against the
       state of that cycle. An outcome near the fall of ``BUSY`` or
       ``CLEARING`` is free, and counters are compared while the engine is
       idle. *Fribourg-LLC reduction engine interface*, section APB4
       accesses.
     - ``reduce_registers`` and ``reduce_random_*``, whose model accepts
       either outcome only inside those windows.
   * - D5
     - The architecture did not say when the accumulator reports that a
       packet without output has left. Reported at the last R slot, the job
       would read idle for two cycles while its last beat was still in X
       and W.
     - low
     - The report is made at W of the last beat or of the drop slot, and a
       beat waiting in the write queue keeps its job busy.
     - ``reduce_r2_busy_overlap``; the registers' checker asserts that the
       in-flight counts never underflow.

Bank map change
---------------

At P = 1 every beat of the first plan lay in bank 0, so parts on different
slots back to back needed one single-port bank for a read and a write each,
and a backlog built behind a stalled output drained no faster than the input
refilled it. The map was changed so that beat b of slot s lies in bank
(s + b) mod 4, at the same row. The change was given, with the requirements,
the plan and the two engine documents, to a reviewer who had no part in it
and who worked the write queue, bypass and skip-read rules with ops on
slots s, s + 1, s + 2, s + 4 and s + 8 at P = 1, 2, 3, 4, 5 and 8, the bank
budget a packet, the rate, the CLEAR walker and reset. The reviewer found
that (bank, row) still names one beat of one slot version, that the writes
to one row stay in order, and that the budget of two accesses a bank a
packet for P up to 4, and four for P from 5 to 8, still holds. The three
faults found are M1 to M3. M4 was found by the new top-level drain test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - One job with P = 1. Slots 0, 4, 8, 12, 1, 5, 9 and 16 each hold a
       partial chunk, and a part to each waits behind a stalled output. When
       the output is released, the full write queue holds a beat of bank 0
       and a beat of bank 1, which the argument for waiving deliberate test
       bug 59 said could not happen. The design holds R for a cycle and is
       correct, but a hold that required both conditions would overflow the
       queue and lose a write, and no test made the queue hold two banks.
     - medium
     - No change to the design. The waiver of test bug 59 is withdrawn, and
       the accumulator model runs ops on slots whose bank sequences differ.
     - ``reduce_accum_two_bank_queue``: the case at four bank alignments and
       both versions, checking the release spacing and every beat. It fails
       on a copy of the RTL with the weakened hold, through the write
       queue's overflow assertion and data mismatches.
   * - M2
     - P = 1 parts on slots equal modulo 4, each on its own row (slots 33,
       37, 41 and 45 in turn), still need one read and one write of a
       single-port bank each, so a backlog of them drains at about 0.6
       slots a cycle, as with the first plan's map.
     - medium
     - None in the map. Only a bank arrangement that lets a read and a
       write meet would lift it. The limit is listed in the README's known
       issues with its figure.
     - ``reduce_accum_rate``: the stream is measured and printed, and its
       figure is not judged. Parts on two slots of one bank strictly in
       turn run at one slot a cycle, because each rereads the row that W
       holds.
   * - M3
     - The claim that parts on consecutive slots never meet in a bank is
       false at the boundary between two parts when P = 3 or 7, and behind a
       RESULT header when P = 2 or 6.
     - low
     - The write queue absorbs these meets at one slot a cycle. The claim is
       corrected in *Fribourg-LLC reduction engine architecture*, section
       Accumulator.
     - ``reduce_accum_rate``: consecutive-slot streams at P = 2, 3, 6 and 7,
       with and without RESULT headers, each judged at one slot a cycle.
   * - M4
     - A backlog of P = 1 parts on consecutive slots, built behind a stalled
       output, drained at about 1.5 cycles a part at the ports although the
       accumulator alone takes one slot a cycle. The slot table counts its
       S1 op against the two-entry op FIFO before the FIFO holds it, so the
       table took two descriptors in three cycles.
     - medium
     - The op FIFO has four entries, which lets the slot table take a
       descriptor every cycle.
     - ``reduce_backlog_drain``: 512 parts of eight workers on consecutive
       slots, a full packet buffer behind the stalled output, then the
       release. ``in_tready`` must be low for at most 10 cycles after it and
       the RESULT latency must be back within 10 cycles once the backlog is
       gone. On the two-entry FIFO it was back only after about 227 cycles.

Congestion-control engine
=========================

The plan of the congestion-control engine was given, with the requirements,
to one reviewer who had no part in it, and who worked the grant rate of one
flow, the pipeline's timing and flops, a doorbell meeting a grant, the coupled
limit with a path coming back, and a disable between a time-out and its tick.
Its five findings are C1 to C5. Each fix is written into *Fribourg-LLC
congestion-control engine interface* and *Fribourg-LLC congestion-control
engine architecture*. Every test named below is in ``dv/cc`` and is run by
``make test`` in the simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - One flow on its own with MSS 64 and rates at the top. The plan reads
       the flow's row at t and writes it at t + 4, so the row is read again
       at t + 5 at the earliest. The flow gets a grant every five cycles,
       not every four as planned, and a flow whose four paths ask for 0.4
       grants a cycle runs at about half its rate with its tokens stuck at
       the burst cap.
     - high
     - The one-flow target follows what a sender needs, one grant every
       eight cycles, which is 400 Gb/s for an MSS of 1,024 bytes or more.
       Each flow of the pacing target asks for no more than that. A
       doorbell's own pass may decide a grant, so a new doorbell does not
       wait for a grant attempt.
     - ``cc_perf_one``: one flow alone must get at least one grant every
       eight cycles. ``cc_perf_pacing``: 64 flows, each at the one-flow
       limit or below, each path within 99% of its rate.
   * - C2
     - A grant pass (refill product, 40-bit add, burst cap, compare of four
       paths, subtract, eligibility product and minimum) takes about 11 ns
       and a tick (cut, coupled limit over four paths, reciprocal) about
       20 ns. Four stages of 2.5 ns hold neither, and carrying a 600-bit row
       through nine stages costs about 5,400 flops.
     - high
     - The eligibility time is computed after the write. A tick's pass
       takes longer with its flow locked, and sends its paths one a cycle
       through a single shared rate datapath, since ticks use at most one
       slot in sixteen. The row is split so that a pass writes only what it
       changes and no stage carries all of it. The limit stays at 6,000
       flops.
     - ``make synth-cc``: flops outside the macros against the limit and the
       layout estimate at 400 MHz.
   * - C3
     - Flow 5 has MSS 1,500 and 100 unsent bytes. A doorbell of 4,000 bytes
       is taken at cycle 200 while a grant attempt has read the row at 199.
       One design grants 100 bytes, another applies the doorbell first and
       grants 1,500, and every later sequence differs. The ports alone do
       not tell a model which happened.
     - high
     - The specification fixes the window: a doorbell taken at t is applied
       before every grant of its flow with a decision time of t + 8 or
       later, and the order is free before that. The model tells from the
       granted length whether a doorbell inside the window was applied.
     - ``cc_doorbell_window``: the case itself, with the doorbell of 4,000
       bytes taken from 12 cycles before to 6 cycles after the decision of
       the grant of the last 100 bytes, requiring that both lengths occur. ``cc_random_*``: doorbells of random sizes close
       to grants of their flow, every grant checked by the model.
   * - C4
     - K = 2, flow maximum 1,000, Rmin 10. Path 1 times out and path 0
       climbs to 1,000. Path 1 comes back at Rmin and the sum is 1,010. An
       unsigned headroom wraps and lets both rates jump to the line rate,
       and designs differ on whether the limit pulls path 0 down.
     - medium
     - The headroom is signed and clamped at zero, a down path counts zero,
       the limit never lowers a rate, the increases start from a path that
       rotates with the period, and a flow's maximum must be at least K x
       Rmin. Rmin, the period, the line rate and the burst size are written
       only while every flow is disabled.
     - ``cc_coupled_limit``: the case itself, with Rc and Rt of both paths
       read and checked against the model after every tick.
       ``cc_random_*``: TIMEOUT storms with every rate read checked against
       the model.
   * - C5
     - Path 2 of flow 3 records a TIMEOUT, and the flow is disabled before
       its tick and enabled again. One design takes path 2 down at the next
       tick and another does not, and the byte counter's first step falls at
       another time.
     - medium
     - Enable clears the flow's feedback, byte counters and hold-down
       counts with the rest of its state.
     - ``cc_disable_timeout``: the sequence, with path 2 staying up and the
       rates checked after the next ticks. ``cc_random_*``: enable and
       disable in mid-traffic under feedback storms.

Grant latency beside the tick
-----------------------------

A doorbell taken from seven cycles before its flow's tick until the tick's
refresh pass waited for the tick's lock, path slots and refresh pass, and got
its first grant up to 36 cycles after it was taken, against 24. The refresh
pass now applies the doorbell at the queue's head when it is of the tick's
flow, and a doorbell or refresh pass counts as settled when no doorbell waits
behind the head. The change was given, with the requirements and the
engine's two documents, to a reviewer who had no part in it and who worked
doorbells queued behind the head, the doorbell window, overflow in the
refresh pass, disables and register accesses beside the refresh slot, the
grant FIFO's credit, reset, the turn between doorbells and attempts, and the
latency and grant-show budgets. The findings are G1 to G6.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - One flow, K = 1, tokens at the burst. Doorbells of 100 bytes are
       taken 7 and 6 cycles before its tick. The refresh pass applies the
       first, but the second waits behind it, so the pass is not settled and
       grants nothing. The first grant comes from the second doorbell's own
       pass, 26 cycles after the first doorbell (K + 25 in general).
     - medium
     - Fixed by the change in section Doorbell runs, whose pass applies the
       doorbells of its flow queued behind the head together with the head.
     - ``cc_latency_pair``: pairs of doorbells of one flow around its tick,
       each first grant within 24 cycles (worst 22).
   * - G2
     - The refresh pass applies a doorbell of exactly one MSS, is not
       settled because a second doorbell of 2^32 - 500 bytes waits behind it,
       and grants the whole MSS. The second doorbell is then checked against
       unsent bytes already reduced by that grant and is taken, where the
       window's order would drop it as an overflow.
     - low
     - Fixed by the change in section Doorbell window: an unsettled pass
       decides no grant, and every pass that takes the head applies or drops
       every doorbell of its flow in order.
     - ``cc_doorbell_window_split`` and ``cc_doorbell_runs_split``: near
       2^32 the later doorbell must be dropped before any grant.
   * - G3
     - A doorbell of another flow waiting behind the head makes the refresh
       pass unsettled, although only doorbells of the pass's own flow matter
       to its grant.
     - low
     - Fixed by the change in section Doorbell window: a refresh pass that
       takes no doorbell is settled when no doorbell of its own flow is
       queued.
     - ``cc_doorbell_runs_window``: a refresh pass with another flow's
       doorbell at the queue's head.
   * - G4
     - After the refresh pass takes a doorbell that was held, the held flag
       stays set for a cycle, so the next head gives up its turn to a grant
       attempt once.
     - low
     - None. It delays the next doorbell by one cycle and starves nothing.
     - Not covered.
   * - G5
     - The architecture said that a doorbell meeting its flow's tick is
       granted from the refresh pass within K + 18 cycles, which holds only
       for a doorbell alone in the queue.
     - low
     - *Fribourg-LLC congestion-control engine architecture*, sections
       Stages and Budgets, state the condition.
     - ``cc_latency``: one doorbell at every offset from the tick for K = 1
       to 4, each judged against 24 cycles.
   * - G6
     - The interface's grant-show bound did not say from when ``gr_tready``
       must be high.
     - low
     - *Fribourg-LLC congestion-control engine interface*, section Grant
       order, counts from the grant's ``TIME`` with ``gr_tready`` high from
       then on.
     - The grant checker's ``a_gr_show_bound`` in every test of the engine.

Doorbell runs
-------------

Doorbells of one flow that queued behind a head that could not enter at once
(the flow locked for its tick, or the slot taken by an age refresh, an
access or an attempt) each got a pass of their own, about seven cycles
apart, and every pass but the last was unsettled. The first grant of n such
doorbells came 22 + 7(n - 1) cycles after the first at K = 4, and a run of
64 took up to 463 cycles. The intake now reports the run of the head's flow
right behind the head, and the pass that takes the head applies the run with
it when no doorbell of the run can overflow. The plan of the change was
given, with the requirements and the engine's interface and architecture,
to a reviewer who had no part in it and did not read the RTL. The reviewer
worked the arithmetic of a run against one-by-one application, the doorbell
window for passes that apply a run and for those that do not, the run's
removal against pops, pushes, a full queue, the refresh pass, disables and
reset, the link bits, the pending flags and ``BUSY``, and the latency of runs
beside the tick and beside an age refresh. The findings are W1 to W4.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The unsent bytes (32 bits) plus a run's sum (34 bits) need 35 bits.
       With 2^31 unsent bytes and four doorbells of 0xF000_0000 bytes
       taken before the tick, a 34-bit sum wraps to 0x4000_0000, the run is
       applied, and four doorbells that must each be dropped are taken.
     - high
     - The pass adds the low 32 bits of the run's sum to the unsent bytes
       and applies the run only when neither the carry nor the sum's top
       bits are set. The change in section Doorbell window replaced the
       run's sum by in-order application, which the pipeline checker's
       ``a_apply_in_order`` checks with wide arithmetic.
     - ``cc_doorbell_runs_overflow``: runs whose sum with the backlog wraps
       34 bits must drop every doorbell. It fails on the 34-bit form.
   * - W2
     - A pass that does not apply every doorbell behind the head (the run
       would take the unsent bytes past 2^32 - 1, or another flow's
       doorbell splits it) is unsettled and may still grant a whole MSS.
       Such a grant can come before an older doorbell of its flow is
       applied, so that doorbell's overflow check and a ``STATE_UNSENT``
       read in flight can differ from the window's order.
     - low
     - Fixed by the change in section Doorbell window.
     - ``cc_doorbell_runs_split`` and ``cc_doorbell_window_split``: near
       2^32 a later doorbell must be dropped, and no read may show a grant
       without a doorbell that its window requires.
   * - W3
     - A doorbell taken while a pass of its own flow is in the pipeline,
       14 to 8 cycles before the flow's tick, can enter only after that
       pass writes back, when the flow is already locked for its tick. It
       waits for the refresh pass, and its first grant comes K + 24 cycles
       after it (K + 25 behind a register read of the flow).
     - medium
     - None. The lock and the pass length leave no free cycle, and only a
       bypass from a pass's write-back to the next read would close the
       gap. Listed in the README's known issues.
     - ``cc_latency_behind_pass``, listed as a known failure: 28 cycles
       behind a doorbell and 29 behind a read at K = 4.
   * - W4
     - The plan let only a doorbell pass remove the run, which leaves the
       refresh pass's case at 22 + 7(n - 1) cycles, and the architecture
       kept a doorbell pending until it entered the pipeline, which a
       doorbell of a run never does.
     - low
     - A doorbell pass and a refresh pass that takes the head both apply
       the run, and a doorbell is pending through the cycle it leaves the
       queue (*Fribourg-LLC congestion-control engine architecture*,
       sections Doorbell intake and Doorbell window).
     - ``cc_latency_runs``: runs of 2 to 8 and of 64 doorbells at every
       offset from the tick, worst first grant 22 cycles. Cover point
       ``c_run_popped``.

Doorbell window
---------------

A doorbell pass or a tick's refresh pass that left a later doorbell of its
flow in the queue, because the run would overflow or another flow's doorbell
lay between, could still decide a grant of a whole MSS. That grant's
``TIME`` could be 8 or more cycles after the later doorbell was taken, so
the doorbell was applied after the grant. Near 2^32 unsent bytes its
overflow check then saw the unsent bytes less the grant, and a
``STATE_UNSENT`` read between the two showed the grant without it. The
first plan of the repair removed the whole-MSS exception, took as the head's
run every doorbell of its flow wherever it sat in the queue, and settled a
refresh pass that takes no doorbell only when its flow had none queued. That
plan was given, with the requirements and the engine's interface and
architecture, to a reviewer who had no part in it and did not read the RTL.
The reviewer worked the settled rule for every kind of pass, the queue's
removal against pops, pushes, a full queue, reset and disables, the order
and counting of drops, progress near 2^32 and under backpressure, the
latency figures and the documents, partly with a cycle model of one flow
built from the documents. The findings are N1 to N10. N1 to N3 led to the
design that was built: the pass that takes the head applies or drops every
doorbell of its flow in arrival order and is always settled.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - One flow 3,001 bytes below 2^32 takes a 1,000-byte doorbell whenever
       ``db_tready`` is high. Every pass finds a run that does not fit,
       applies only its head and decides no grant, so the flow is not
       granted while the stream lasts.
     - high
     - The pass applies the head and then each doorbell of the run in
       arrival order against the room left below 2^32 - 1, drops one that
       does not fit, and is settled. The head and its run leave the queue
       together (*Fribourg-LLC congestion-control engine architecture*,
       section Doorbell window).
     - ``cc_doorbell_overflow_stream``: one grant every 7.07 to 7.38 cycles
       at K = 1 and 4, and drops and unsent bytes that match an in-order
       history. It failed on the design before the repair.
   * - N2
     - A of 2^32 - 100 bytes and B of 200 bytes of one flow taken 7 and 6
       cycles before its tick. The refresh pass applies A alone and decides
       no grant, and A's first grant comes from B's pass, 29 cycles after A
       at K = 4.
     - medium
     - As N1.
     - ``cc_latency_runs_overflow``: A at every offset from 12 cycles before
       to 8 after the tick, K = 1 to 4 in both modes, worst first grant 22
       cycles.
   * - N3
     - A flow near its top takes 5 to 8 doorbells that each overflow and is
       disabled. Each doorbell gets a pass of its own, and ``BUSY`` stays up
       past its 32-cycle bound.
     - medium
     - As N1. One pass handles every queued doorbell of the flow.
     - ``cc_doorbell_runs_split``, third case: no ``FLOW_STATUS`` read
       shows ``BUSY`` past the bound, where 14 of 60 did before.
   * - N4
     - The plan stated the latency target's condition in its own words,
       under which a doorbell behind another flow's doorbells would count.
     - medium
     - The architecture's Budgets row gives the condition of the
       interface's section Performance word for word.
     - Documents only.
   * - N5
     - A flow whose doorbells stay queued gets no grant attempt and is
       granted only from doorbell passes that find a grant credit. With
       ``gr_tready`` high one cycle in four, such a flow was granted 7 times
       in 20,000 cycles (61 before the repair).
     - medium
     - A doorbell pass that enters without a credit keeps the doorbells'
       turn, so the next credit goes to a doorbell pass. The flow then got
       243 grants in Verilator and 268 in the simulator, against 300 to 343
       for each of fifteen others. The order
       is still not round robin, which is listed in the README's known
       issues.
     - ``cc_doorbell_credit_share``, listed as a known failure because it
       requires round-robin order.
   * - N6
     - The plan's argument leaned on the tick's ownership of a flow where
       only the interlock protects it, and on pending flags that end at the
       pop where the entry leaves later.
     - low
     - In the built design the head and its run leave at the pop, so
       there are no marked entries. The top checker's
       ``a_doorbell_window`` judges every grant against its own copy of the
       queue with take cycles.
     - ``a_doorbell_window`` in every test of the engine. Deliberate test
       bugs 106 and 107 (refresh pass always settled, settled bit ignored)
       are killed by it and by ``cc_doorbell_runs_window``.
   * - N7
     - The queue's corners were untested: a full queue losing entries while
       one is appended, heads of two flows back to back, a push in the pop
       cycle, a disable behind another flow's doorbell and a reset with
       doorbells queued.
     - low
     - Tests added.
     - ``cc_doorbell_queue_corners``, 57 runs.
   * - N8
     - The run's fit check in S1 drove the removal from the queue, a new
       long path at a layout estimate of +5.2 ps.
     - low
     - In the built design nothing returns from S1 to the queue, and the
       chain of subtractions is split over S1 and S2.
     - ``make synth-cc``: layout estimate +14.4 ps, 5,743 flops.
   * - N9
     - The plan named no test, assertion, cover point or deliberate test
       bug.
     - medium
     - Seven tests, ``a_doorbell_window``, the in-order assertions of the
       pipeline checker, seven cover points and deliberate test bugs 103 to
       111 were added.
     - ``make test``, ``make coverage`` and ``make mutants``.
   * - N10
     - Sections Doorbell intake, Stages, Doorbell window, Ticks, Registers
       and Budgets of the architecture, and the test plan's checker and
       cover-point lists, described the run behind the head and the
       whole-MSS exception.
     - medium
     - Rewritten for the built design.
     - Documents only.


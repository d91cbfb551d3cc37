=============================
Fribourg-LLC protocol models
=============================

The slice's miss handling and its coalescing buffer are checked by two Murphi
models. The message model treats the tag pipeline's decision as one atomic
step and lets every message between the op pool, the MSHRs, the data array,
the write-back buffer and memory arrive in any order. The pipeline model steps
the tag pipeline, the MSHRs, the coalescing buffer and the data stage one clock
at a time, with the stage registers, the T2-to-T1 bypass, the tag-write bubble,
cancels and source blocking as the slice implements them. Both are checked
exhaustively by Rumur at the smallest sizes at which requests collide.

The models were first written for the slice without the coalescing buffer and
the engines, and were extended when those were added. Both now model ATOMIC
and SKETCH updates that take a buffer entry or are served from one, updates
parked on an MSHR and replayed, the displacement write-back, buffered victims,
and CLEAN, INVALIDATE and CLEAN_INVALIDATE meeting a buffered or a pending
line.

Running the models
------------------

Run ``make model`` from the top of the repository, or ``make -C model``. You
need the Debian package ``rumur``. The makefile stops with a failure at once
when ``rumur`` is not found. It generates each checker with Rumur
(``--deadlock-detection stuck``), compiles it with ``-O2 -mcx16`` and runs it.
A model passes only when its checker exits with status 0 and reports ``No error
found``. Any other result, including a checker that cannot be built, fails the
target and prints the error trace. The build folder is ``build/model`` (set
``BUILD`` to move it) and the thread count is set by ``THREADS`` (default 2).
Each run prints its state count and its run time.

Both models check the same properties:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Ownership
     - No line is valid in two ways, no two MSHRs hold one line, and the line
       of every MSHR stays installed in its reserved way until the MSHR frees.
       No line has two buffer entries, and every buffered line is resident in
       the way that its entry names.
   * - Data
     - Every read and every update sees the latest value in data-stage order,
       whether it takes the line from the array or from a buffer entry. When
       the slice is idle, every buffered line's entry matches the reference,
       the array matches it too unless the entry is dirty, every other cached
       line matches it in the array, and memory matches it for every clean or
       uncached line. A CLEAN or CLEAN_INVALIDATE leaves memory, or the
       write-back entry on its way there, holding the latest value. Every line
       starts with its own value, so a read of the wrong line shows.
   * - Nothing lost or duplicated
     - Every op completes exactly once, and an update is applied once, so a
       lost or repeated update shows in the line's value. The parked ops are
       exactly the ops on the MSHR lists, and an MSHR list is never empty
       before its last replay.
   * - Order
     - Replays leave an MSHR in the order their ops parked. The ops of one
       source complete in order on each line, and (pipeline model) leave T2 in
       source order.
   * - Unexpected messages
     - A victim-done pulse, a fill beat or a write response that the receiving
       entry does not expect is an error.
   * - Progress
     - From every reachable state all ops can still complete (a Rumur
       liveness property), and no state is stuck.

An update in the models adds one to the line's value, modulo a small number.
An INVALIDATE discards dirty data, so after it the reference takes the line's
value from the youngest write-back entry that holds the line, or else from
memory.

Message model
-------------

``model/frb_slice_msg.m`` holds one set of two ways, two lines, two MSHRs,
two write-back entries, two coalescing-buffer entries and two sources of two
ops each. Source 0 may allocate in both ways and source 1 only in way 1, so one
partition evicts while the other misses. Every script of op kinds and lines is
a start state. The kinds are READ, UPDATE (standing for ATOMIC and SKETCH),
CLEAN, INVALIDATE and CLEAN_INVALIDATE.

The data stage is a queue of two ops, and T2 holds while it is full. Fill
reads, fill responses, write-backs and write responses are messages that the
environment delivers in any order. Memory may answer any read with an error,
and applies a write only when its write response is sent. Victim choice takes
any allowed way, invalid ways first, in place of the PLRU walk. A write-back
entry sends its write only when no older entry holds the same line, and an
MSHR sends its read only when no write-back entry holds its line.

The buffer has a tag side, written by T2, and a data side (the line, its way
and a dirty bit), written by the data array in queue order. An update on a
line that is not buffered takes the lowest free entry, else the least recently
used one. Every op on a buffered line is served from its entry, and a buffered
victim or an invalidated line leaves the buffer in T2.

Pipeline model
--------------

``model/frb_slice_pipe.m`` fires one rule per clock for the slice and lets
the environment act between clocks. It holds one set of two ways, two lines,
two MSHRs with parked lists and a replay register, one write-back entry, one
coalescing-buffer entry, the T1 and T2 registers with their snapshot of the
set, the PLRU bit, the MSHR and buffer match vectors, the op register to the
data array and one data-stage register. Source 0 has one op and may use both
ways, and source 1 has two ops and may use way 1 only. Each op arrives at its
source at any cycle. The kinds are READ, FULL write, UPDATE, CLEAN, INVALIDATE
and CLEAN_INVALIDATE.

Each clock does the following, in the order of the RTL:

#. The fill register writes its beat, and the data-stage op runs unless the
   beat holds its way or the data stage is held (chosen freely each clock).
   The op takes its line from its buffer entry or from the array, and writes
   it to the entry or the array as the data stage table of *Fribourg-LLC
   architecture* gives. An update that takes an entry reads its own line from
   the array and, when the entry's data side is dirty, writes the displaced
   line back to that line's way in the same clock.
#. T2 decides on its own registers and the live MSHR, write-back and buffer
   state: replay, park, hit, maintenance, cancel or allocate. A way is
   buffered when the match registered in T1 and the live valid bit of an
   entry name it. The victim is the lowest invalid allowed way, else the PLRU
   way steered into the allowed ways.
#. T1 moves to T2 with the new set and PLRU bits when T2 writes the same
   set, with the MSHR match vectors taken from the previous edge plus the
   MSHR that T2 allocates in this cycle, and with the buffer match taken from
   the previous edge plus the entry that T2 takes or frees in this cycle.
#. T0 takes a replay first, then round robin over unblocked sources, unless
   T2 writes the tags. A T0 PLRU read of a set that T2 writes in the same cycle
   takes T2's bits.
#. A cancel rewinds its source, drops its younger ops in T0 and T1 and blocks
   the source, unless the matching free happens in the same cycle.
#. The MSHRs send a read, take a fill beat (two per fill, interleaved freely
   between MSHRs, each with or without an error) and load the replay register.
   A park appends after the replay pop of the same cycle.

Results
-------

The figures below were measured in the last run of ``make model``
(``THREADS=2``) on an 8-core build machine with no other job running. On the
same machine under heavy load from other jobs, the message model took 353 s,
so allow for the load when you read the times. The time includes Rumur's liveness proof, which
runs on one thread after the search.

.. list-table::
   :header-rows: 1
   :widths: 25 20 20 15 20

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``frb_slice_msg``
     - 6,948,976
     - 18,055,222
     - 150 s
     - no error
   * - ``frb_slice_pipe``
     - 4,352,336
     - 11,017,661
     - 158 s
     - no error

Both models were cut down to stay under five minutes. In an earlier run of a
copy of the extended message model with FULL writes among its kinds, it
explored 12,060,561 states in 342 seconds on two threads, with no error, so
FULL writes were taken out of it. The pipeline model keeps them.
Before the buffer was added, the message model with three lines had passed
eight million states after 100 seconds without finishing, and the pipeline
model with two ops on each source had passed 112 million states after ten
minutes without finishing, so they run with two lines and with one op on
source 0.

What the models leave out
-------------------------

The models leave out the atomic unit's arithmetic and lanes, the value that an
AtomicLoad returns, the sketch and stash engines, EPOCH markers, STASH and
ZERO, partial WRITEs, run-time changes of the partition masks, partitions with
an empty mask, write-response errors, maintenance by way, and more than one
set. With one set, the set match of the MSHRs and of the buffer reduces to
their valid bits. The pool is never full, because it has an entry for every
op. The PLRU tree is one bit wide.

Partial WRITEs stood for the updates in the models before the buffer was
added, and UPDATE now takes their place. On a buffered line a partial WRITE is
served from the entry like a FULL write, and on a line that is not buffered it
merges in the array, as the earlier models checked.

The message model has no FULL write, so a buffered victim of an allocation
without a fill is checked only by the pipeline model. The pipeline model has
one write-back entry and one buffer entry. The rule that a write-back entry
waits for an older entry of the same line, and the rule that a line never has
two buffer entries, are therefore checked only by the message model, and a
displacement happens only in the pipeline model, because the message model
has an entry for each of its lines. A clean buffered victim whose freed
entry is then taken for a third line needs three lines and five ops, which is
beyond both models, so ``slice_pm_cb_clean_victim`` covers that case.

The pipeline model's data stage is one register. It stands for the two cycles
of the RTL's data stage, in which an op reads its line in the first cycle and
writes in the second. The model's op reads its line before its own write of
the same clock, and the RTL gives the same result by holding an op's macro
read while the op ahead of it writes the same pair. The wait for a response slot, a write-back
entry or a fill beat, and the re-read after a fill beat, are a hold chosen
freely each clock. The ordering of requests across slices and ports is
outside both models.

Design rules checked by planted faults
--------------------------------------

Neither model found a counterexample against the slice rules as written. To
show that the checks can fail, each rule below was removed in a copy of a
model (these are deliberate test faults and never part of the design), and
the copy was checked. The trace that each copy produced is a counterexample
for the rule, and the directed tests in the next section follow from them.

These faults were planted in the extended models:

.. list-table::
   :header-rows: 1
   :widths: 6 44 14 36

   * - Case
     - Rule removed in the copy
     - Model
     - Result
   * - PC1
     - T1 does not take the buffer entry that T2 takes in the same cycle.
     - pipeline
     - buffered line not resident (an INVALIDATE right behind an update
       leaves the entry)
   * - PC3
     - An update that takes an entry does not write the displaced dirty line
       back to its way.
     - pipeline
     - memory and cache disagree when idle (the displaced update is lost)
   * - PC4
     - A CLEAN of a dirty buffered line does not write the line to its own
       pair.
     - pipeline
     - memory and cache disagree when idle (the array holds an older copy
       under a clean entry)
   * - PC5
     - An INVALIDATE does not drop the entry of a buffered line.
     - pipeline
     - buffered line not resident
   * - PC6
     - A maintenance op that meets a pending line parks instead of
       cancelling.
     - pipeline
     - pending line no longer installed in its way (a parked INVALIDATE
       replays and invalidates the way while a read is still parked)
   * - PC7
     - A dirty buffered victim is read from the array, not from its entry.
     - pipeline
     - memory and cache disagree when idle (the write-back carries the
       array's older copy)
   * - PC2
     - T1 does not clear the match of the entry that T2 frees in the same
       cycle.
     - pipeline
     - no error: T2 ANDs the registered match with the live valid bits, so
       the freed entry is never used
   * - PC8
     - A CLEAN of a buffered line does not clear the entry's dirty bit.
     - pipeline
     - no error at this size: the stale write-back needs a clean buffered
       victim whose freed entry is then taken for a third line, which takes
       five ops. ``slice_pm_cb_clean_victim`` covers it instead
   * - MC1
     - A dirty buffered victim is read from the array, not from its entry.
     - message
     - read does not return the latest write (the write-back of the evicted
       line carries the array's older copy, and the refill reads it)
   * - MC2
     - An update on a buffered line takes a new entry instead of using the
       line's own.
     - message
     - at most one buffer entry a line violated
   * - MC3
     - A maintenance op that meets a pending line parks instead of
       cancelling.
     - message
     - pending line no longer installed in its way (a parked INVALIDATE
       replays and invalidates the way while a read is still parked)
   * - MC4
     - A clean buffered victim keeps its entry.
     - message
     - buffered line not resident (the entry of the evicted line names a
       way that no longer holds it)

These faults were planted in the models before the buffer was added, and
were not planted again in the extended models:

.. list-table::
   :header-rows: 1
   :widths: 6 44 14 36

   * - Case
     - Rule removed in the copy
     - Model
     - Result
   * - M1
     - An MSHR sends its read although a write-back entry holds its line.
     - message
     - read does not return the latest write
   * - M2
     - A freed MSHR does not unblock the sources waiting for one.
     - message
     - deadlock
   * - M3
     - A maintenance op that meets a pending line parks instead of cancelling.
     - message
     - pending line no longer installed in its way
   * - P1
     - T1 does not take the set contents that T2 writes.
     - pipeline
     - pending line no longer installed in its way
   * - P3
     - A cancel does not drop the younger ops of its source in T0 and T1.
     - pipeline
     - op leaves T2 out of source order
   * - P4
     - T0 reads the tags in a cycle in which T2 writes them.
     - pipeline
     - pending line no longer installed in its way
   * - P7
     - T1 does not see the pending way of the MSHR that T2 allocates.
     - pipeline
     - pending line no longer installed in its way
   * - P9
     - T1 does not see the pending line of the MSHR that T2 allocates.
     - pipeline
     - read does not return the latest write
   * - P11
     - Every replay of a failed fill, not only the last, invalidates the way.
     - pipeline
     - pending line no longer installed in its way
   * - P2
     - T2 parks on a matched MSHR without checking that it is still valid.
     - pipeline
     - read of an idle MSHR's list (the op parks on a freed MSHR)
   * - P5
     - T2 counts a way as pending without checking that its MSHR is still
       valid.
     - pipeline
     - progress violated: the op is cancelled for a way that is no longer
       pending and waits for a free that has already happened
   * - P6
     - The T0 PLRU read does not take the bits that T2 writes in that cycle.
     - pipeline
     - no error: the PLRU only steers the victim, and every allowed victim is
       correct, so this rule matters for replacement quality only
   * - P10
     - A source cancelled for want of an MSHR stays blocked when an MSHR frees
       in the same cycle.
     - pipeline
     - no error: the cancel and the free both come from T2, which holds one
       op, so they never meet
   * - P12
     - A source cancelled for want of a write-back entry stays blocked when an
       entry frees in the same cycle.
     - pipeline
     - progress violated: the source waits for a free that has already
       happened

Directed tests
--------------

Each counterexample above becomes a directed slice test. Partition P1 below
has a way mask of a single way, and partition P0 has every way. Unless a case
says otherwise, the ops come from one source.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Case
     - Stimulus
     - Expected
   * - PC1, PC5 (``slice_pm_cb_inval``)
     - Write line A whole so that it is resident, dirty and not buffered.
       Send an ATOMIC to A, then after zero to three cycles an INVALIDATE of
       A, a read of A, an AtomicLoad to A and a read of A.
     - The INVALIDATE drops the ATOMIC's entry and the dirty line. The first
       read misses and returns memory's copy of A, and the later ops see the
       refilled line. A is filled once.
   * - PC3 (``slice_cb_displace``)
     - Fill the buffer with updates to eight lines, update a ninth line, and
       at once read, update, CLEAN_INVALIDATE and read the displaced line.
     - Every op on the displaced line sees its last update.
   * - PC4 (``slice_pm_cb_clean``)
     - Read A, update it and CLEAN it. When memory is idle, update eight other
       lines so that A is displaced, then read A. Repeat three times.
     - Memory holds A's latest value after each CLEAN, and the read of A from
       the array returns it. A is filled once.
   * - PC6, MC3, M3 (``slice_pm_cb_maint_pending``)
     - Hold the fills. Send an ATOMIC miss to A, then a CLEAN, a
       CLEAN_INVALIDATE or an INVALIDATE of A from maintenance and an
       AtomicLoad to A. Release the fill after 100 cycles.
     - The maintenance op is not answered while the fill is pending, and is
       answered after the fill. Both updates are applied once, and a later
       read of A returns the reference value.
   * - PC8, MC4 (``slice_pm_cb_clean_victim``, ``slice_cb_victim``)
     - From P1, update A and CLEAN it, then read B in the same set, which
       evicts A, update C in another set, and read B. Repeat three times.
     - The eviction drops A's entry. C takes A's freed entry and writes
       nothing back. The second read of B returns B's memory data.
       ``slice_cb_victim`` runs the shorter MC4 sequence (update A, CLEAN A,
       read B to evict A, then read and update A).
   * - PC7, MC1 (``slice_pm_cb_evict``)
     - From P1, read A and update it so that it is buffered and dirty, then
       after zero to two cycles read B in the same set, then read A.
     - B evicts A, whose write-back carries the update. The second read of A
       misses, fills after the write-back and returns the updated line.
   * - M1 (``slice_pm_m1``)
     - Write line A in P1 so it is dirty. Miss line B in the same set from P1,
       which evicts A to the write-back buffer, and hold the memory's write
       response for 200 cycles. Read A.
     - The fill read of A is not sent before the write response of A. The
       read returns the data written to A.
   * - M2 (``slice_pm_m2``)
     - Fill all 16 MSHRs with read misses to distinct lines, then send a read
       miss from another source.
     - The last read is cancelled, its source waits, and it completes after
       the first fill frees an MSHR.
   * - P1, P4, P7 (``slice_pm_p147``)
     - From P1, send read misses to A and then B, same set, different tags,
       in consecutive cycles, followed at once by a read of A.
     - B is cancelled while A's way is pending and completes after A's MSHR
       frees. No line sits in two ways, no two MSHRs hold one line, and both
       reads return their own lines' data.
   * - P3 (``slice_pm_p3``)
     - Fill the write-back buffer. From one source, send a miss with a dirty
       victim (cancelled for want of an entry), then a hit to another line,
       then a write to the first line.
     - The source's ops leave T2 in order after the entry frees. The hit does
       not complete before the cancelled op is re-issued.
   * - P9 (``slice_pm_p9``)
     - Read miss to A from source 0 and, in the next cycle, a read of A from
       source 1.
     - The second read parks and returns the filled data, not the victim's.
   * - P2 (``slice_pm_p2``)
     - Read miss to A. In each of the four cycles after the second fill beat,
       send a read of A from another source.
     - The reads that reach T2 after the last replay hit and are not parked.
       All return the filled data.
   * - P5 (``slice_pm_p5``)
     - From P1, read miss to A, then a read miss to B in the same set timed to
       reach T2 right after the last replay of A.
     - B evicts A in the partition's only way without waiting for a further
       MSHR free.
   * - P12 (``slice_pm_p12``)
     - Fill the write-back buffer. Send a miss with a dirty victim so that it
       reaches T2 in the cycle in which a write response returns, with no
       other traffic.
     - The op is cancelled, its source is not left blocked, and it completes.

The case P11 has no test of its own. The data of INVALIDATE lines
is checked by the slice testbench's exact reference, which takes memory's
copy of the line when the INVALIDATE is answered, so a test that invalidates
a line must not leave a write-back of it open.

The new tests pass in the simulator and in Verilator in the full run of
``make test`` by ``.ci/run`` on a fresh clone of release 1.0.
To show that each can fail, the rule of its case was removed in a copy of
``rtl/`` (a deliberate test fault, never part of the design), and the test
was run on the copy in the simulator:

.. list-table::
   :header-rows: 1
   :widths: 8 40 22 30

   * - Case
     - Rule removed in the copy of the RTL
     - Test
     - Result
   * - PC1
     - T1 ignores the entry that T2 takes in the same cycle.
     - ``slice_pm_cb_inval``
     - fails: T2 decides on a stale buffer match, a buffered line is not
       resident (tag pipeline checker)
   * - PC4
     - A CLEAN of a dirty buffered line does not write the line to its pair.
     - ``slice_pm_cb_clean``
     - fails: memory does not hold the cleaned line, and the read after the
       displacement returns old data
   * - PC5
     - An INVALIDATE does not drop the entry of a buffered line.
     - ``slice_pm_cb_inval``
     - fails: a buffered line is not resident (tag pipeline checker)
   * - PC6
     - Maintenance on a pending line is not cancelled.
     - ``slice_pm_cb_maint_pending``
     - fails: a write-back of the line is sent while its fill is in flight,
       and the maintenance op is answered before the fill
   * - PC7
     - A dirty buffered victim is not taken from its entry.
     - ``slice_pm_cb_evict``
     - fails: the buffer checker sees a stale read
   * - PC8
     - A CLEAN copy does not clear the entry's dirty bit.
     - ``slice_pm_cb_clean_victim``
     - fails: the read of B returns A's old line

Decisions taken while modelling
-------------------------------

* A READ miss installs its line CLEAN. A partial WRITE, ATOMIC or SKETCH miss
  installs it DIRTY at allocation, so its replay needs no tag write. A failed
  fill still ends with the line invalid.
* A replay never parks and is never cancelled. It is decided on its MSHR's
  reserved way, and a replay of a failed fill answers SLVERR. A replayed
  update takes a buffer entry like an update on a hit.
* A maintenance op never parks, so a replay is never a maintenance op.
* T1 takes the MSHR match vectors from the state of the previous edge and ORs
  in the MSHR that T2 allocates in the same cycle, both for the line and for
  the set. T2 keeps a match only while the MSHR is still valid, so an MSHR
  freed by the op ahead is neither parked on nor counted as a pending way.
* T1 takes the buffer match from the previous edge, with the entry that T2
  takes set and the entry that T2 frees cleared. T2 uses a match only while
  the entry is still valid. The take bypass is needed (PC1). The free bypass
  is not, because of the live check (PC2), and it is kept so that the
  registered match is exact.
* A clean buffered victim leaves the buffer in T2 with no data-stage pass.
  This is safe because the data stage works in T2 order: the CLEAN that made
  the entry clean has cleared its dirty bit before any later take of the
  entry reaches the data stage, so the take does not write the line back.
* The data stage reads an op's line before the op's own writes, and a take
  writes back only the displaced line. A take of a free entry whose dirty bit
  is clear writes nothing back.
* The tag RAM is not read in a cycle in which T2 writes it, so one level of
  bypass is enough for the tags. The PLRU RAM is read in every cycle, so a T0
  read of a set that T2 writes in the same cycle takes T2's bits.
* The MSHR free pulse is the retire of its last replay in T2, in the same
  cycle.
* A park and a replay pop on one MSHR in one cycle leave the parked op at the
  head when the pop empties the list.
* A maintenance op by way is cancelled only when it would act on the way (the
  way is valid and owned by the op's partition) and the way is pending.
* A fill read that finds its line in the write-back buffer goes back to
  waiting, and the next MSHR gets the request slot, so one blocked line does
  not hold up the other misses.
* An allocation that needs a fill sends the data array a victim-only op. It
  reads a dirty victim out, from its buffer entry when the victim is buffered,
  releases the MSHR's read, frees no pool entry and sends no response, because
  its op is parked.

Protocol models
===============

The slice's miss handling is checked by two Murphi models before and beside
its RTL. The message model treats the tag pipeline's decision as one atomic
step and lets every message between the op pool, the MSHRs, the data array,
the write-back buffer and memory arrive in any order. The pipeline model steps
the tag pipeline, the MSHRs and the data stage one clock at a time, with the
stage registers, the T2-to-T1 bypass, the tag-write bubble, cancels and source
blocking exactly as the slice implements them. Both are checked exhaustively
by Rumur at the smallest sizes at which requests collide.

Running the models
------------------

Run ``make model`` from the top of the repository, or ``make -C model``. The
makefile generates each checker with Rumur (``--deadlock-detection stuck``),
compiles it with ``-O2 -mcx16`` and runs it. A model passes only when its
checker exits with status 0 and reports ``No error found``. Any other result,
including a checker that cannot be built, fails the target and prints the
error trace. The build folder is ``build/model`` (set ``BUILD`` to move it)
and the thread count is set by ``THREADS`` (default 4).

Both models check the same properties:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Ownership
     - No line is valid in two ways, no two MSHRs hold one line, and the line
       of every MSHR stays installed in its reserved way until the MSHR frees.
   * - Data
     - Every read returns the latest write in data-stage order, a partial
       write merges into current data, and when the slice is idle every
       cached line matches the reference and memory matches it for every
       clean or uncached line. Every line starts with its own value, so a
       read of the wrong line shows.
   * - Nothing lost or duplicated
     - Every op completes exactly once. The parked ops are exactly the ops on
       the MSHR lists, and an MSHR list is never empty before its last replay.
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

Message model
-------------

``model/frb_slice_msg.m`` holds one set of two ways, two lines, two MSHRs,
two write-back entries and two sources of two ops each. Source 0 may allocate
in both ways and source 1 only in way 1, so one partition evicts while the
other misses. Every script of op kinds and lines is a start state. The kinds
are READ, partial WRITE (a read-modify-write, standing for ATOMIC and SKETCH
too), FULL write (standing for STASH and ZERO), CLEAN and CLEAN_INVALIDATE.

The data stage is a queue of two ops, and T2 holds while it is full. Fill
reads, fill responses, write-backs and write responses are messages that the
environment delivers in any order. Memory may answer any read with an error,
and applies a write only when its write response is sent. Victim choice takes
any allowed way, invalid ways first, in place of the PLRU walk. A write-back
entry sends its write only when no older entry holds the same line, and an
MSHR sends its read only when no write-back entry holds its line.

Pipeline model
--------------

``model/frb_slice_pipe.m`` fires one rule per clock for the slice and lets
the environment act between clocks. It holds one set of two ways, two lines,
two MSHRs with parked lists and a replay register, one write-back entry, the
T1 and T2 registers with their snapshot of the set, the PLRU bit, the MSHR
match vectors, the op register to the data array and one data-stage register.
Source 0 has one op and may use both ways, and source 1 has two ops and may
use way 1 only. Each op arrives at its source at any cycle. The kinds are
READ, partial WRITE, FULL write and CLEAN_INVALIDATE.

Each clock does the following, in the order of the RTL:

#. The fill register writes its beat, and the data-stage op runs unless the
   beat holds its way or the data stage is held (chosen freely each clock).
#. T2 decides on its own registers and the live MSHR and write-back state:
   replay, park, hit, cancel or allocate. The victim is the lowest invalid
   allowed way, else the PLRU way steered into the allowed ways.
#. T1 moves to T2 with the new set and PLRU bits when T2 writes the same
   set, and with the MSHR match vectors taken from the previous edge plus the
   MSHR that T2 allocates in this cycle.
#. T0 takes a replay first, then round robin over unblocked sources, unless
   T2 writes the tags. A T0 PLRU read of a set that T2 writes takes T2's bits.
#. A cancel rewinds its source, drops its younger ops in T0 and T1 and blocks
   the source, unless the matching free happens in the same cycle.
#. The MSHRs send a read, take a fill beat (two per fill, interleaved freely
   between MSHRs, each with or without an error) and load the replay register.
   A park appends after the replay pop of the same cycle.

Results
-------

The figures below were measured with ``make -C model THREADS=6`` on a shared
build machine. On the same machine under heavy load the message model took
566 seconds, so allow for the load when you read the times.

.. list-table::
   :header-rows: 1
   :widths: 25 20 20 15 20

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``frb_slice_msg``
     - 7,814,388
     - 20,162,861
     - 164 s
     - no error
   * - ``frb_slice_pipe``
     - 2,602,653
     - 6,559,344
     - 101 s
     - no error

Both models were cut down to stay under five minutes. With three lines the
message model had passed eight million states after 100 seconds without
finishing, so it runs with two lines. With two ops on each source the pipeline
model had passed 112 million states after ten minutes without finishing, so
source 0 issues one op.

What the models leave out
-------------------------

The models leave out the coalescing buffer, the atomic unit's arithmetic,
the sketch and stash engines and epoch markers, run-time changes of the
partition masks, partitions with an empty mask, write-response errors,
maintenance by way and ZERO, and more than one set. The pool is never full,
because it has an entry for every op. The PLRU tree is one bit wide. The
pipeline model has a single write-back entry, so the rule that an entry waits
for an older entry of the same line is checked only by the message model. The
ordering of requests across slices and ports is outside both models.

Design rules checked by planted faults
--------------------------------------

Neither model found a counterexample against the slice rules as written. To
show that the checks can fail, each rule below was removed in a copy of a
model (these are deliberate test faults and never part of the design), and
the copy was checked. The trace that each copy produced is a counterexample
for the rule, and the directed tests in the next section follow from them.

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
has a way mask of a single way, and partition P0 has every way.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Case
     - Stimulus
     - Expected
   * - M1
     - Write line A in P1 so it is dirty. Miss line B in the same set from P1,
       which evicts A to the write-back buffer, and hold the memory's write
       response for 200 cycles. Read A.
     - The fill read of A is not sent before the write response of A. The
       read returns the data written to A.
   * - M2
     - Fill all 16 MSHRs with read misses to distinct lines, then send a read
       miss from another source.
     - The last read is cancelled, its source waits, and it completes after
       the first fill frees an MSHR.
   * - M3
     - Read miss to A. Before the fill returns, send CLEAN_INVALIDATE of A from
       maintenance and two writes to A from one AXI source.
     - The maintenance op is cancelled and re-issued after the MSHR frees.
       Both writes apply in order, and a later read of A returns the second
       write's data (from memory if the line was invalidated).
   * - P1, P4, P7
     - From P1, send read misses to A and then B, same set, different tags,
       in consecutive cycles, followed at once by a read of A.
     - B is cancelled while A's way is pending and completes after A's MSHR
       frees. No line sits in two ways, no two MSHRs hold one line, and both
       reads return their own lines' data.
   * - P3
     - Fill the write-back buffer. From one source, send a miss with a dirty
       victim (cancelled for want of an entry), then a hit to another line,
       then a write to the first line.
     - The source's ops leave T2 in order after the entry frees. The hit does
       not complete before the cancelled op is re-issued.
   * - P9
     - Read miss to A from source 0 and, in the next cycle, a read of A from
       source 1.
     - The second read parks and returns the filled data, not the victim's.
   * - P2
     - Read miss to A. In each of the four cycles after the second fill beat,
       send a read of A from another source.
     - The reads that reach T2 after the last replay hit and are not parked.
       All return the filled data.
   * - P5
     - From P1, read miss to A, then a read miss to B in the same set timed to
       reach T2 right after the last replay of A.
     - B evicts A in the partition's only way without waiting for a further
       MSHR free.
   * - P12
     - Fill the write-back buffer. Send a miss with a dirty victim so that it
       reaches T2 in the cycle in which a write response returns, with no
       other traffic.
     - The op is cancelled, its source is not left blocked, and it completes.
   * - P11
     - Read miss to A with the fill answered SLVERR, with a read and a write
       to A parked behind it.
     - All three answer SLVERR and change nothing. The line is invalid
       afterwards, and a new read of A misses and fills.

Decisions taken while modelling
-------------------------------

* A READ miss installs its line CLEAN. A partial WRITE, ATOMIC or SKETCH miss
  installs it DIRTY at allocation, so its replay needs no tag write. A failed
  fill still ends with the line invalid.
* A replay never parks and is never cancelled. It is decided on its MSHR's
  reserved way, and a replay of a failed fill answers SLVERR.
* T1 takes the MSHR match vectors from the state of the previous edge and ORs
  in the MSHR that T2 allocates in the same cycle, both for the line and for
  the set. T2 keeps a match only while the MSHR is still valid, so an MSHR
  freed by the op ahead is neither parked on nor counted as a pending way.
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
  reads a dirty victim out, releases the MSHR's read, frees no pool entry and
  sends no response, because its op is parked.

==============================================
Fribourg-LLC reduction engine protocol models
==============================================

The reduction engine's slot protocol and its accumulator pipeline are checked
by two Murphi models. The slot model treats the engine's decision for one
contribution as one atomic step and lets lossy channels carry the parts and
the results between two workers and the engine. The accumulator model steps
the R, X and W stages, the write queue, the bypasses and the output credits
one clock at a time. Both are checked exhaustively by Rumur at the smallest
sizes at which their requests collide.

Running the models
------------------

Run ``make model`` from the top of the repository, or ``make -C model``. Both
models are in the ``MODELS`` list of ``model/Makefile`` next to the two models
of the cache, and are built and judged the same way, as *Fribourg-LLC protocol
models*, section Running the models, describes. To run one model, name it as
the target (``make -C model frb_reduce_slot``). A failed liveness property
prints the head of its trace like a failed invariant.

Slot model
----------

``model/frb_reduce_slot.m`` holds one slot with both versions, two workers
(N = 2) and three chunks for each worker. Chunk k uses version k mod 2. The
engine holds the seen mask and the count of each version and its stored data.
Each direction between each worker and the engine is a channel of three
messages. The network may lose any message in a channel, and the engine takes
a worker's parts in the order sent, as a worker takes its results. A worker
sends its part of its current chunk at any time while the channel has room,
so the first send and every resend are the same rule, and it moves to its
next chunk when it receives the result of its current one.

The engine follows the table of *Fribourg-LLC reduction engine interface*,
section Slot protocol. A RESULT goes to both workers, and a RESEND to the
sender only.

The part of worker w for chunk k is 2 to the power w * 3 + k, so the exact sum
of any two parts names the parts that made it. The stored data is that exact
sum.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Exact sum
     - Every result that a worker takes for its current chunk equals the sum
       of both workers' parts of that chunk. A result that a worker does not
       take (one of the other version, or one after its last chunk) must equal
       the result it took last. A result that reaches a worker before it has
       sent any part is an error.
   * - No part counts twice
     - A part that the engine takes into a chunk has not been taken before.
       When a version starts again, every worker has received the result of
       the chunk that last used it.
   * - Count
     - A nonzero count of a version equals the number of parts taken for a
       chunk of that version.
   * - No worker stranded
     - From every reachable state, a state in which both workers have their
       results of all three chunks can be reached (a Rumur liveness
       property). This is the fair-delivery form of progress: a run that
       keeps losing messages never ends, but from every point some delivery
       order completes every chunk. The final state, with every channel
       empty, fires a rule that changes nothing, and any other state with no
       enabled rule fails the stuck check.

These decisions were taken while writing the model:

* A worker treats a result of its current chunk's version as its result, and
  ignores every other result once it has checked it.
* A result or a RESEND that meets a full channel is lost, which the network is
  allowed to do.
* The engine starts from the state after a CLEAR walk, with its stored data
  undefined, so a RESEND before any STORE would read an undefined value and
  fail.
* The decision for a contribution is one step, because the ordering rule of
  *Fribourg-LLC reduction engine interface*, section Ordering, makes every
  contribution see the state that every earlier one left. The slot table's
  S1 bypass is not modelled.
* ``ORDERED`` at the head of the model selects the order rule. With it set to
  ``false``, both channels deliver their messages in any order.

Without the order rule
~~~~~~~~~~~~~~~~~~~~~~

With ``ORDERED`` set to ``false`` in a copy of the model, Rumur stops after
377 states with ``part counted twice``. The trace is the case that
*Fribourg-LLC reduction engine interface*, section Workers and network,
describes, in which a delayed copy of a part passes its sender's next part and
starts the completed version again.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Step
     - Event
     - Engine state after it
   * - 1
     - Worker 0 sends its part of chunk 0 (value 1) twice, and worker 1 sends
       its part (value 8) once.
     - unchanged
   * - 2
     - The engine takes the first copy from worker 0 (STORE).
     - version 0: seen {0}, count 1, data 1
   * - 3
     - The engine takes worker 1's part (ADD). The chunk completes and a
       RESULT of 9 goes to both workers.
     - version 0: seen {0, 1}, count 0, data 9
   * - 4
     - Worker 0 takes the RESULT and sends its part of chunk 1 (value 2) on
       version 1.
     - unchanged
   * - 5
     - The engine takes worker 0's chunk 1 part ahead of the second copy of
       its chunk 0 part. Worker 0 leaves ``seen[0]``.
     - version 0: seen {1}, count 0. Version 1: seen {0}, count 1, data 2
   * - 6
     - The engine takes the late copy of worker 0's chunk 0 part. Worker 0 is
       not in ``seen[0]`` and the count is 0, so the part is stored as the
       first part of a new chunk.
     - fails: part counted twice

From here worker 1's copies of its chunk 0 part are dropped as duplicates.
Had worker 1 lost its RESULT, it would wait for ever.

Accumulator model
-----------------

``model/frb_reduce_accum.m`` fires one rule per clock for the accumulator and
lets the slot table push ops and the egress pop beats between clocks. It holds
slots 0, 1 and 2 and four banks with the real mapping (beat b of slot s in
bank (s + b) mod 4, at row {s, version, b / 4}), the op FIFO's head, the
sequencer, the X and W registers, the two-entry write queue, the credit count
and the output FIFO's fill level. Every op carries its slot, so beat 0 of an
op lies in bank 0, 1 or 2, and two ops differ in their first bank by any
amount from 0 to 3. Slot 0 takes both versions, and slots 1 and 2 take version
0 only. The payload length P is one to five, one per start state, so beats 0
and 4 of one op fall in one bank in different rows. Ops of every kind
(``ACT_STORE`` and ``ACT_ADD`` with or without ``result``, ``ACT_RESEND``,
``ACT_DROP``) arrive in any order on any slot, and the egress pops whenever it
holds a beat.

Each clock does the following, in the order of the architecture:

#. R issues the next slot of the head op: a header slot first when the op
   sends a packet, then one slot a beat, or one slot for ``ACT_DROP``. An
   output slot needs a credit. A beat of ``ACT_ADD`` or ``ACT_RESEND`` reads
   its bank, unless X holds a write of the same bank and row, whose value W
   will then supply, or W, whose beat then enters the queue so that the queue
   can supply it. R holds a bank read only while the queue is full, W pushes
   and the read falls in the bank of the queue's head. The read data reaches X
   in the next cycle.
#. X takes the operand from W, else from the youngest queue entry of the same
   bank and row, else from the bank's read data, and computes the beat's
   value.
#. The queue head writes its bank unless R reads that bank.
#. W pushes an output beat to the egress. A writing beat writes its bank
   when no queued beat waits for that bank and R does not read it, and
   otherwise enters the queue behind any entry that stays. A full queue takes
   the push in a cycle in which its head writes its bank.

The rules of the model compare banks and rows only, as the RTL does, while the
checks follow the beat itself, so a map in which two beats shared a bank and
row would show as a wrong value. Only one beat carries data. It is chosen per
start state among the beats of version 0 of slot 0, and every other beat
carries its address only. The bypass and the queue treat every row alike, so a
wrong choice for any row shows when that row is the watched one. The two
versions are alike, and so are the slots once the banks are renamed, so the
watched beat is always in version 0 of slot 0. Each write of the watched row
stores its write count mod 4. ``ACT_ADD`` adds one to its operand, and
``ACT_STORE`` writes the next count, so a stale operand, or a write lost,
repeated or reordered, changes the value that the checks see.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Data
     - The operand of every ``ACT_ADD`` and ``ACT_RESEND`` beat at X equals
       the newest value written to its row in beat order.
   * - Write order
     - Every write that lands on the watched row, from W or from the queue,
       holds the value after the row's current one.
   * - Nothing lost
     - With no op, no stage and no queue entry left and the output FIFO empty,
       the bank holds the newest value of the watched row.
   * - Queue
     - The queue never holds more than two entries.
   * - Ports
     - No bank is written twice in one cycle, by the queue's head and by W.
   * - Rate
     - R never holds a slot while it has the credit that the slot needs and
       the queue is empty (``CHECK_RATE``).
   * - Output
     - The output FIFO never overflows, the credits plus the output beats in X,
       W and the FIFO are always four, every output packet is a header and
       then beats 0 to P-1, and packets leave in the order of their ops.
   * - No deadlock
     - From every reachable state, a state with the accumulator drained can be
       reached (a Rumur liveness property). The clock rule is always enabled,
       so the stuck check cannot fire, and the liveness property is the
       deadlock check.

These decisions were taken while writing the model:

* ``ACT_DROP`` takes one R slot and sends nothing down X and W.
* The read data at X is the bank's content in the cycle of the read. No write
  reaches a bank in a cycle in which R reads it, so the macro returns that
  content.
* A pop returns its credit at the same clock edge. A credit that comes a cycle
  later would only delay R.
* The output FIFO is kept as a fill level. Its order is the FIFO's own, and
  the order of the beats pushed into it is checked at W.
* The op FIFO is one entry deep. R looks only at its head, and an op can
  arrive between any two clocks, so a deeper FIFO adds states but no
  behaviour.
* The packet buffer is not modelled. The payload of an ``ACT_STORE`` is the
  next write count of the row.

The queue rule and the rate
---------------------------

The model was first written with the rule of the first version of *Fribourg-LLC
reduction engine architecture*: R issued a writing beat only when the queue
had room for it and for every writing beat in X and W. That rule caps writing
beats at two in any three cycles. X and W hold the beats of the two previous
cycles, so with both of them writing and the queue empty, the count is three
and R holds. A contribution of P beats arrives in P + 1 cycles, so a stream of
``ACT_STORE`` or ``ACT_ADD`` contributions with P of 3 or more falls behind the
input. With ``CHECK_RATE`` set, that model stopped after 5,288 states, with P
= 3: one ``ACT_STORE`` without ``result`` arrives, R issues beats 0 and 1 in
two clocks, and in the third clock R holds beat 2 with the queue empty and no
bank read in flight. The design review of the engine lists the case as D1.

The model now follows the rules of the design, which the architecture states:
R skips the bank read of a beat whose row X or W is writing, W writes its
bank directly unless R reads that bank, a queued beat waits for it or a
skipped read relies on W's beat, a push may
follow the head's write in the same cycle, and R holds only a bank read that
would block the head of a full queue while W pushes. It runs with
``CHECK_RATE`` set and finds no error.

Beats of two banks in the queue
-------------------------------

While every part started on bank 0, the write queue held beats of one bank
only. A copy of the earlier model with an invariant to that effect, with P up
to 8, found no error. Now that the bank sequence turns with the slot, the same
invariant fails after 476,991 states, in a copy with slots 0 to 3 in both
versions and P up to 8. Four parts of two beats run back to back:
``ACT_STORE`` and ``ACT_ADD`` on slot 0, then ``ACT_ADD`` on slot 1 in version
0 and in version 1. In the cycle in which the queue head of bank 1 drains, R
reads bank 2 for the last op while W writes bank 2, so W's beat enters the
queue behind a beat of bank 1.

The hold of R therefore has to cover a W beat of the younger entry's bank as
well as one of the read's own bank. Fault A7 drops the first case, and the
queue overflows. With P up to 8 and without the liveness property, the copy of
this model with fault A7 stops after 812,948 states at P = 1, on a run that
the slot table never issues (two ``ACT_STORE`` ops without ``result`` on one
slot version). The copy with slots 0 to 3 in both versions stops after
1,512,420 states on a run that the slot table can issue once slot s + 1 holds
parts in both versions, with P = 2 and no op sending a packet: ``ACT_STORE``
and ``ACT_ADD`` on slot s, ``ACT_ADD`` on slot s + 1 in version 0 and then in
version 1, ``ACT_STORE`` on slot s + 2 and ``ACT_ADD`` on slot s + 1 in
version 0, back to back at the accumulator. At the first beat of the last op,
the queue holds beats 0 and 1 of slot s + 1 in version 1 (banks s + 1 and s +
2), W holds beat 0 of slot s + 2 (bank s + 2), and R reads bank s + 1. The
design holds R in that cycle.

Deliberate test faults
----------------------

To show that the checks can fail, each fault below was planted in a copy of a
model. These are deliberate test faults, never part of the models in
``model/``.

.. list-table::
   :header-rows: 1
   :widths: 6 44 14 36

   * - Case
     - Change in the copy
     - Model
     - Result
   * - S1
     - A taken part does not clear its rank in the other version's seen mask.
     - slot
     - worker receives a wrong sum (the next chunk on that version answers a
       RESEND of old data)
   * - S2
     - A part already seen is answered with a RESEND while the count is above
       zero.
     - slot
     - worker receives a wrong sum (the partial sum)
   * - S3
     - A RESEND is never sent.
     - slot
     - liveness violated: a worker whose RESULT was lost waits for ever
   * - S4
     - The RESULT goes to the completing worker only.
     - slot
     - no error: the other worker resends and gets a RESEND, as after a
       lost RESULT
   * - A1
     - X takes no operand from W.
     - accumulator
     - read of an undefined operand: a beat whose read was skipped because X
       wrote its row gets no value
   * - A2
     - X takes no operand from the queue.
     - accumulator
     - read of an undefined operand: a beat whose read was skipped because W
       wrote its row finds no value in the queue
   * - A3
     - R issues output slots without a credit.
     - accumulator
     - the credit count falls below zero
   * - A4
     - X takes the oldest queue entry of the row, not the youngest.
     - accumulator
     - operand at X is not the newest value of its row
   * - A5
     - W writes its bank directly whenever R does not read that bank, even
       while a queued beat waits for it.
     - accumulator
     - two writes to one bank in one cycle
   * - A6
     - R never holds a bank read for a full queue.
     - accumulator
     - write queue overflow
   * - A7
     - R holds a bank read for a full queue only when a queued beat waits for
       W's bank and W's beat lies in the read's bank (the fault of row 59 of
       the engine's deliberate test bugs).
     - accumulator
     - write queue overflow: the queue holds beats of two banks, and W's beat
       lies in the bank of the younger entry

Results
-------

The figures below come from the last run of ``make model`` (``THREADS=2``) on
an 8-core machine shared with other jobs, that of ``frb_reduce_accum`` from
``make -C model frb_reduce_accum``. The time includes Rumur's liveness
proof, which runs on one thread after the search.

.. list-table::
   :header-rows: 1
   :widths: 25 20 20 15 20

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``frb_reduce_slot``
     - 26,827
     - 308,193
     - 1 s
     - no error
   * - ``frb_reduce_accum``
     - 3,598,928
     - 9,467,568
     - 121 s
     - no error

A copy of the slot model with three workers, three chunks and channels of
three explored 2,742,241 states in 253 seconds with no error. It is not part
of ``make model``.

What the models leave out
-------------------------

The slot model leaves out the CLEAR walk, enable and disable, dropped and
malformed packets, other slots and jobs, and N = 1. A dropped packet changes no
slot state and looks to the workers like a loss, and other slots share no
state with this one. The operation is a sum of distinct powers of two, which
stands for every operation because each is commutative and associative and
the check is on which parts were combined. The slot table's pipeline and its
S1 bypass are left to the slot table's own checker and tests.

The accumulator model leaves out the packet buffer and its release, the lane
ALU, header contents, the slot table's op FIFO gating and the order in which
the slot table may issue ops. It takes any op on any of its slots, including
runs that the slot table never issues, such as two ``ACT_STORE`` ops without
``result`` on one slot version back to back. It leaves out slot 3, version 1
of slots 1 and 2, and so two other rows on one bank sequence other than slot
0's. A copy with all four slots, slot 0 in both versions and slots 1 to 3 in
version 0, explored 9,281,856 states in 354 s with no error, over the limit of
five minutes. The rate check covers only a hold with the queue empty, not the
rate over a stream, which the engine's performance tests measure. P of 6 to
8, where two beats of one op share a bank in each of two banks, is not
modelled.

Directed tests
--------------

The two counterexamples are played by tests of the engine:
``reduce_unordered_restart`` runs the trace without the order rule and checks
the restart that the specification describes, and ``reduce_perf_n1`` and
``reduce_perf_n32`` send contributions back to back at every P from 1 to 8
and fail if ``in_tready`` falls. The cases of the planted faults are stimuli
that a test of the engine should contain, so that the same fault in the RTL
would be seen.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Case
     - Stimulus
     - Expected
   * - Without the order rule
     - With N = 2, send worker 0's part of chunk 0 twice and worker 1's part
       once, so that the chunk completes after the first copy. Then send
       worker 0's part of chunk 1 on the other version, then the held copy of
       its chunk 0 part, then worker 1's chunk 0 part again.
     - As the specification states for a break of the order rule: the late
       copy is accepted and taken as the first part of a new chunk on version
       0 (no RESEND), and worker 1's copy is counted in ``CNT_DUPLICATES``.
   * - Queue rule rate
     - With ``out_tready`` high and N = 2, send 200 contributions back to
       back, first parts of chunks on distinct slots and then their second
       parts, once each for P = 3, 5 and 8.
     - ``in_tready`` never falls, as *Fribourg-LLC reduction engine
       interface*, section Performance, requires. Under the first queue
       rule the packet buffer fills and it falls.
   * - S1
     - With N = 2, complete chunks 0, 1 and 2 on one slot (versions 0, 1 and
       0).
     - Every part is taken, no RESEND is sent, and each RESULT carries the
       reduction of its own chunk.
   * - S2
     - With N = 2, send worker 0's part of a chunk twice before worker 1's
       part.
     - The second copy is counted in ``CNT_DUPLICATES`` and sends nothing.
       The RESULT carries both parts once.
   * - A1, A2
     - With N = 4 and P = 1, then P = 2, send the four parts of a chunk back
       to back to one slot version, once with ``out_tready`` high and once
       with ``out_tready`` held low for 50 cycles and then raised, so that
       the accumulator issues the ops back to back. Then resend one part.
     - Every RESULT and RESEND carries the exact reduction.

==============================================
Fribourg-LLC reduction engine test plan
==============================================

The reduction engine is verified at its ports. The top-level testbench
``tb_reduce`` drives ``frb_reduce`` through the contribution stream, the result
stream and the APB port, and a C reference model predicts every output packet,
register read and interrupt level from the transfers that it sees. The model
and the tests are written from *Fribourg-LLC reduction engine interface* alone,
without the engine's internal structure. Every test is self-checking and is
listed with its seed in ``dv/reduce/tests.txt``, and ``make test`` runs all of
them in the simulator and in Verilator.

How the testbench works
=======================

Reference model
---------------

The model (``dv/model/frb_reduce_model.c``) is called once for every beat taken
on ``in_*`` and ``out_*``, for every completed APB access and for ``irq`` in
every cycle, in that order within a cycle. It holds the job registers, the seen
masks, counts and stored data of both versions of all 64 slots, the six
counters and the interrupt bits. A packet is decided when its last beat is
taken, against the job state of the cycle in which its header was taken, so an
enable or disable that completes in the same cycle as a header does not apply
to that header. A register access is checked against the state of its setup
cycle, the cycle before the access phase in which the model sees it, so a
header taken in the setup cycle of a read does not yet make its job ``BUSY``
for that read. A write that is taken changes the model's state at the end of
its access cycle. Accepted contributions act on the slot state as the table of
*Fribourg-LLC reduction engine interface*, section Slot protocol, gives, and
every RESULT and RESEND is queued with its header and payload. Each output
beat is compared with the head of that queue, word by word, and so is its
``out_tlast``.

Some states have an internal timing that the specification bounds but does
not fix. The model keeps these as yes, no or open:

* A job is ``BUSY`` for certain from the cycle after one of its headers was
  taken while it was enabled until its output packet has left, and while a
  packet with no fault so far is still arriving. It is not ``BUSY`` in the
  cycle in which the header is taken. It is not ``BUSY`` once 16
  cycles have passed since its last packet left. A packet with no output
  packet is taken to leave 10 cycles after its last beat, or 10 cycles after
  the packet ahead of it left, whichever is later. The specification gives no
  time for a slot write with no output packet, so this bound is taken from the
  result latency.
* A CLEAR walk is open from its write until the engine has held no packet for
  the sum of C + 16 cycles over every walk still open, counted from the last
  walk end that the engine showed, plus one cycle for the setup phase. It also
  ends when the engine shows that it ended (``CLEARING`` reads zero, or a
  write that a running walk would refuse is taken).
* A counter reads exactly once every packet has left and 16 cycles have
  passed, and otherwise anywhere between the counts of the packets known to
  have left and those of every packet taken.
* An interrupt bit is open while an event that sets it is in flight, and a
  write of one that meets an open event leaves the bit open until a read
  shows its value.

Where the answer to a register write depends on an open state, the model
accepts either answer, follows the engine's, and learns from a taken write
that no open condition refused it. Every answer that the specification decides
is checked. The model prints the number of checks it made and how many of them
accepted either answer.

After reset every slot is marked unknown, because a packet cut by reset may
or may not have written its slot. A CLEAR walk makes the job's range known
again, and a part that reaches an unknown slot is reported as an error.

Agents
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Agent
     - What it does
   * - Stream driver
     - Sends queued packets on ``in_*`` with random gaps, holds each beat
       until it is taken and drops the rest of a packet that reset cuts
   * - Output monitor
     - Drives ``out_tready`` always high, at random or in bursts of ready
       and stall, collects the output packets and hands them to the network
   * - APB driver
     - Runs one access at a time and reports ``apb_pslverr``. It starts no
       access while ``rst_n`` is low, and it can start a setup phase right
       after an access phase to poll as fast as APB allows
   * - Network
     - Drops, damages (``in_tuser``, short and long packets) or duplicates
       input packets, keeping each worker's order, and replicates a RESULT to
       every worker of its job and a RESEND to its one worker, with random
       losses
   * - Workers
     - One process per rank of each job, following section Workers and
       network of the specification
   * - Port checker
     - Assertions on the stream and APB rules, known outputs, quiet outputs
       in reset, and ``in_tready`` and ``apb_pready`` low in the first cycle
       after reset. Out of reset it also requires ``apb_prdata`` to be zero
       in every cycle that is not the access phase of a read, and
       ``apb_pslverr`` to be low in every cycle that is not an access phase

Each worker sends its part of chunk k of a slot on version k mod 2, waits for
the RESULT or RESEND and sends the same packet again when its time-out
expires. The time-out starts at a base that grows with N and P plus twice the
beats waiting in the input queue, and doubles with every resend. The workers
draw their parts from a hash of the job, slot, chunk, rank and beat, so every
worker knows every other worker's part. Each result that reaches a worker is
checked against the exact reduction of all parts of its chunk, computed by the
testbench's own lane arithmetic, and a late copy of the previous chunk's
result is checked against that chunk.

Start state, watchdog and verdict
---------------------------------

Every test starts the design's flops and memories from random values and
gives reset a falling edge before the first clock edge. The testbench stops a
test after 30,000 cycles with no output beat, completed chunk or register
access, after 3,000,000 cycles in all, or after more than 30 errors. At the
end of each test the engine is drained until the model knows it to be idle,
and every counter, ``IRQ_STATUS``, ``IRQ_ENABLE`` and every job's
``JOB_STATUS``, ``JOB_CTRL``, ``JOB_CFG`` and ``JOB_OP`` is read and checked
exactly. A test prints ``TEST PASSED`` only when no check failed and it made
at least as many checks as its floor: 20,000 for ``reduce_random_*``, 5,000
for ``reduce_perf_n1`` and ``reduce_perf_n32``, and 300 for every other test.
The model's checks of ``irq`` in every cycle count towards the floor.

What is tested where
====================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature or rule
     - Tests
   * - Slot protocol: store, combine, complete, RESEND, duplicate
     - ``reduce_smoke``, ``reduce_r1_stale_resend``, ``reduce_r3_pause_clear``,
       ``reduce_random_*``
   * - A delayed copy that keeps the order rule, no chunk stranded (R1)
     - ``reduce_r1_stale_resend``
   * - A job paused with results queued stays ``BUSY`` and keeps its slots
       from overlapping jobs (R2)
     - ``reduce_r2_busy_overlap``
   * - Pause and resume after a lost RESULT, CLEAR, unclean job (R3)
     - ``reduce_r3_pause_clear``, ``reduce_random_*``
   * - ``SUM_SAT`` result and ``SATURATED`` independent of order (R4)
     - ``reduce_r4_sat_orders``
   * - N = 1 and N = 32, P = 1 and P = 8
     - ``reduce_n1``, ``reduce_n32``, ``reduce_perf_n1``, ``reduce_perf_n32``
   * - Every operation at every lane width
     - ``reduce_ops``, ``reduce_perf_n1``, ``reduce_perf_n32``
   * - Ignored header bits
     - Every test with workers (random bits in every unnamed header field)
   * - Malformed packets: range, early and late ``in_tlast``, ``in_tuser``,
       several faults counted once, no slot change
     - ``reduce_malformed``, ``reduce_random_*``
   * - Disabled drop, with any packet shape
     - ``reduce_malformed``, ``reduce_r3_pause_clear``, ``reduce_random_*``
   * - Register reset values, unmapped and read-only addresses, values out of
       range, reserved bits, byte strobes
     - ``reduce_registers``, ``reduce_random_*``
   * - ``JOB_CTRL`` rules: CLEAN, CLEARING, overlap, BUSY, both bits
     - ``reduce_registers``, ``reduce_r2_busy_overlap``, ``reduce_r3_pause_clear``,
       ``reduce_clean_overlap``
   * - ``CLEAN`` cleared by a CLEAR of an overlapping job, for an idle job
       and for a job paused in mid-chunk, and its enable refused until its
       own CLEAR
     - ``reduce_clean_overlap``, ``reduce_registers``
   * - A copy delayed past its sender's next part (order rule broken): the
       version starts again, a later copy is a duplicate, no RESEND
     - ``reduce_unordered_restart``
   * - Walks queued together end in job order, each job ``CLEARING`` until
       its walk ends, walk end bound, ``CLEAR_DONE``
     - ``reduce_walk_order``, ``reduce_registers``, ``reduce_r2_busy_overlap``
   * - A walk and a walk queued behind it while another job streams at full
       rate: both end and leave their jobs ``CLEAN``, the stream is not
       slowed, its results are exact, and the cleared slots start afresh
     - ``reduce_walk_beside_traffic``
   * - Interrupt bits, ``irq`` level, write one to clear
     - ``reduce_malformed``, ``reduce_registers``, ``reduce_r4_sat_orders``,
       ``reduce_random_*``
   * - Counters against the model after every test
     - Every test
   * - Reset: outputs low, ``in_tready`` and ``apb_pready`` low in the first
       cycle after it, registers and counters back, packets dropped
     - ``reduce_reset``
   * - A beat offered in the first cycle after reset taken in the second as a
       header, and an APB read or write with its setup phase in the first
       cycle completed in the second
     - ``reduce_reset``
   * - Reset under traffic, then reconfiguration
     - ``reduce_random_*``
   * - Output backpressure, random and in bursts
     - ``reduce_n1``, ``reduce_n32``, ``reduce_ops``, ``reduce_r2_busy_overlap``,
       ``reduce_random_*``
   * - A backlog of P = 1 parts on consecutive slots, built while the output
       is stalled, drains once the output runs, and the input returns to one
       beat a cycle
     - ``reduce_backlog_drain``, ``reduce_accum_rate``
   * - Accumulator write queue and bypass: writes that meet a read of their
       bank, and reads of a bank while the queue holds another row of it,
       with STORE, ADD, RESEND, DROP and RESULT ops at every P, credit stalls
       and gaps
     - ``reduce_accum_random_*`` (in ``dv/unit/reduce_accum/tests.txt``).
       Nine in ten slot sets are drawn as bank groups, slots equal modulo 4
       mixed with slots one to three above them, with P = 1 and 2 drawn more
       often and half of the groups sent without gaps. From the cycle in
       which each beat reads its buffer row or is pushed, each test counts
       the bank reads issued up to two cycles after a write of another row
       of their bank, and the reads made while such a write still waits in
       the queue by the rules of *Fribourg-LLC reduction engine
       architecture*, section Accumulator. A test fails below 250 and 3 of
       them. Seeds 11, 12 and 13 gave 591, 501 and 699, and 33, 7 and 31, in
       the simulator (``make test``)
   * - Accumulator write queue full with beats of two banks: R is held for
       one cycle when it reads the bank of the older entry while W pushes a
       beat of the other bank
     - ``reduce_accum_two_bank_queue`` (in ``dv/unit/reduce_accum/tests.txt``).
       One job with P = 1 and N = 3 holds a partial chunk on slots 0, 4, 8,
       12, 1, 5, 9 and 16. A part to each slot in that order waits behind a
       RESULT that has no credit, and the parts run back to back once the
       credits return. The test checks that the parts are released one a
       cycle and the last one two cycles after the one before it, and then
       completes every chunk and compares each RESULT with the model. It
       repeats this with the slots shifted by 1, 2 and 3 and on slots 32 to
       51 with version 1, so every pair of neighbouring banks is used. On the
       product every run gave the spacing 1 1 1 1 1 1 2 (``make test``). On
       a copy of the RTL in which R is held only when W's bank is queued and
       equals R's bank (a deliberate test bug), the bound checker's
       ``a_wq_no_overflow`` fires in the first run. Verilator stops there.
       The simulator goes on, and the testbench reports the missing hold and
       a wrong RESULT in each of the eight runs
   * - Losses, duplicates and damage in the network
     - ``reduce_n1``, ``reduce_n32``, ``reduce_ops``, ``reduce_random_*``

The random tests run three rounds. Each round draws two to four jobs on
ranges apart from each other, with N from 1 to 31, P from 1 to 8, any
operation, lane width and data shape, and network, gap and backpressure
rates. Every job is configured, refused an enable while unclean, cleared and
enabled, and runs 3 to 6 chunks on up to four slots. Meanwhile jobs are
paused and resumed, packets that must be dropped are sent (a job that is
never enabled, ``SLOT`` 63, ``in_tuser``, ``in_tlast`` on the header), and
registers are read and written with values that must be refused. In one
round, drawn from the seed, the output is stalled for 300 to 800 cycles and
reset is applied in mid-traffic, and the round starts again.

``reduce_reset`` resets the engine three times: while it is idle, while a
packet is cut after its first payload beat, and while results wait behind a
stalled output. Each time it releases reset with a header on ``in_*`` and an
APB setup phase in the first cycle (a read of ``ID``, a write of ``JOB_CFG0``
and a read of ``JOB_STATUS0``), and it checks that both ports are still closed
in that cycle, that the header and the access are taken in the second, and
that the packet is then counted once in ``CNT_DISABLED`` and in no other
counter.

``reduce_clean_overlap`` gives job 0 slots 0 to 7 and job 1 slots 4 to 11.
Job 1 is cleared after job 0, takes one part on the shared slot and is
disabled, and job 0 must then read not ``CLEAN`` and have its enable refused
until its own CLEAR, after which its chunk on the shared slot is exact. In the
second half job 0 is paused with one part of its next chunk taken, job 1 is
cleared over the shared slots, and job 0 again stays unclean until its own
CLEAR, after which both versions start afresh.

``reduce_unordered_restart`` plays the counterexample of *Fribourg-LLC
reduction engine interface*, section Workers and network, with N = 2 at the
ports. The late copy of worker 0's chunk 0 part arrives after its chunk 1
part, starts version 0 again without any output, and worker 1's resend of
chunk 0 is then dropped as a duplicate. Chunk 1 still completes, and worker
0's resend of its chunk 1 part starts version 1 again instead of drawing a
RESEND. Every output, every counter after each step and the model's seen
mask and count are checked.

``reduce_walk_order`` gives CLEARs of disabled, idle jobs back to back while
the engine is idle and then polls ``JOB_STATUS`` of every job still
``CLEARING`` in turn, one access every two cycles. The first round clears
jobs 3 and 5 in that order. The second clears job 7 (40 slots) and then jobs
2, 1 and 0 (8 slots each), so the last three wait together and must end in
the order 0, 1, 2. Every queued job must read ``CLEARING`` at least once, no
job may read ``CLEARING`` after a later job in the order has read it clear,
and a walk may not read ``CLEARING`` later than C + 16 cycles after its start,
which is taken as its CLEAR for the first walk and as the read that showed the
previous walk ended for the others.

``reduce_walk_beside_traffic`` runs two walks while another job's traffic
flows at full rate. Job 1 (slots 16 to 55, N = 3, P = 2) and job 2 (slots 56
to 63, N = 2, P = 1) are cleared, left with parts taken on a few slots and
disabled. Job 0 (slots 0 to 7, N = 32, P = 1, ``SUM``) then sends 1,024 parts
back to back with the output always ready, 32 chunks each on one slot version
in turn, so a contribution arrives every two cycles and a RESULT leaves every
64 cycles. Once three chunks have been taken, jobs 1 and 2 are given CLEARs
back to back and polled in turn. Each walk must end within 10 cycles a slot,
counted from its CLEAR for job 1 and from the read that showed the end of job
1's walk for job 2. Job 2 must end after job 1, and job 0's stream must still
be running when job 2's walk is seen to end. Both jobs must then read
``CLEAN`` and not ``CLEARING``, ``in_tready`` must not have been low during
the stream, and all 32 RESULTs of job 0 are checked beat by beat. Finally both
jobs are enabled and run chunks on the slots that held parts, in rank orders
in which a part left over would be taken as a duplicate or would complete the
chunk early, and on one untouched slot. Each of these chunks is checked
exactly.

``reduce_backlog_drain`` builds a backlog behind a stalled output and lets it
go. Job 3 (slots 16 to 47, N = 8, P = 1, ``SUM`` of 16-bit lanes) has 64
chunks, chunk c on slot c mod 32 and version (c / 32) mod 2. The eight
workers send one part each in every round, worker r its part of chunk t - r
in round t, so parts that follow each other lie on consecutive slots and a
chunk completes with every part of worker 7. All 512 parts are queued with
no gap while ``out_tready`` is held low, and the output is released once
``in_tready`` has been low for 16 cycles in a row. From the first cycle with
``out_tready`` high the test counts the cycles with ``in_tready`` low, checks
that ``in_tready`` stays high in every cycle with ``in_tvalid`` high once it
has risen, and records when the last beat of each part is taken. Every RESULT
is checked beat by beat and by the model, and so are the counters.

The test also checks that the backlog drains. A RESULT whose completing part
is taken more than 95 cycles after the release must have its header on
``out_tvalid`` within 10 cycles of that part's last beat. At the release at
most 33 parts wait (32 in the packet buffer and one in the skid buffer). At
one accumulator slot a cycle the engine handles 8 parts in 9 cycles while the
input brings one part every two cycles, so the backlog shrinks by 8/9 - 1/2 =
7/18 of a part a cycle and is gone 85 cycles after the restart. The restart
takes at most 10 cycles (see the Performance section). With no backlog left,
a part meets the engine as an idle engine would, so the 10-cycle result
latency of *Fribourg-LLC reduction engine interface*, section Performance, is
taken to apply.

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Target
     - Limit
     - Test
   * - ``in_tready`` with ``out_tready`` high, N = 1, P = 1 to 8, back to
       back on one slot version and on different slots
     - never low
     - ``reduce_perf_n1``
   * - ``in_tready`` with ``out_tready`` high, N = 32, parts back to back on
       one slot version, P = 1 to 8
     - never low
     - ``reduce_perf_n32``
   * - ``in_tready`` with ``out_tready`` high, N = 32, P = 1, while two
       CLEAR walks of other jobs run
     - never low
     - ``reduce_walk_beside_traffic``
   * - Last beat of the completing contribution taken to the RESULT header on
       ``out_tvalid``, engine idle, N = 1 and 2, P = 1 to 8
     - at most 10 cycles
     - ``reduce_latency``
   * - ``in_tready`` low after ``out_tready`` rises on a backlog of P = 1
       parts, N = 8, on consecutive slots
     - at most 10 cycles in all, then never low
     - ``reduce_backlog_drain``
   * - RESULT latency of the chunks completed more than 95 cycles after
       ``out_tready`` rises on that backlog
     - at most 10 cycles
     - ``reduce_backlog_drain``
   * - Accumulator slots a cycle, ops offered back to back with the credits
       returned at once: a random stream at each P, an ADD chain at each P
       from 2 to 8, mixed P, and P = 1 parts on two slots of one bank in turn
     - one slot a cycle
     - ``reduce_accum_rate``
   * - Accumulator slots a cycle on a backlog of P = 1 parts of N = 8
       workers on consecutive slots, held by withheld credits and then let go,
       chunk by chunk and with the workers a slot apart
     - one slot a cycle from the first release on
     - ``reduce_accum_rate``
   * - Accumulator slots a cycle, parts in turn on eight consecutive slots at
       P = 2, 3, 6 and 7, where the last writes of an op meet the first reads
       of the next op in their banks, with N = 8 and with a RESULT on every
       ADD (N = 2)
     - one slot a cycle
     - ``reduce_accum_rate``

The performance tests count the cycles with ``in_tready`` low from the first
beat taken to the last, and fail on any. The latency test fails on a latency
above 10 cycles. Each prints its figures.

``reduce_backlog_drain`` bounds the cycles with ``in_tready`` low after the
release as follows, counted from the first cycle T with ``out_tready`` high.
The four beats in the egress leave in cycles T to T + 3 (4). The RESULT that
waits at the accumulator's head then takes its header and payload slots (2),
and its buffer row is freed in the cycle after its last slot (1). The ingress
writes the waiting payload beat into that row and raises its registered
``in_tready`` (2), and the first credit takes a cycle to reach the
accumulator (1). That gives 10 cycles. After that the accumulator frees 8
rows in 9 slots while the input fills one row in two cycles, so the packet
buffer cannot fill again and ``in_tready`` must stay high.

The unit test ``reduce_accum_rate`` (in ``dv/unit/reduce_accum/tests.txt``)
drives the accumulator alone. Each stream's ops are offered with no gap, and
the test prints each stream's slots, cycles and rate. A stream fails when
an op is released later than its own slots after the op before it, counted
from the first op for the plain streams and from the release of the credits
for the backlogs. The backlogs also require that the op at the head when the
credits return sends a packet and that more than half of the stream waited
behind it. A second stream on the two slots of one bank, with the parts in
random order, is measured and printed only, because it does not run at one
slot a cycle.

Two more groups of streams aim at the bank map. Parts on consecutive slots
meet a bank at the boundary between two ops when P = 3 or 7, and behind a
RESULT header when P = 2 or 6, and the write queue must absorb these meets.
Each of these P runs on slots 24 to 31 once with N = 8 (mostly ADDs without
output) and once with N = 2 (a RESULT on every ADD), each round of ranks
going over both versions of every slot in turn, and every stream is judged.
P = 1 parts in turn on slots 33, 37, 41 and 45 need one read and one write of
bank 1 for every ADD, so they cannot run at one slot a cycle. That stream
(N = 8, four chunks on each slot, 128 parts) is measured and printed only.

.. list-table::
   :header-rows: 1
   :widths: 40 18 30 12

   * - Measure
     - Limit
     - Result
     - Make target
   * - ``in_tready`` low after ``out_tready`` rises on the backlog
       (``reduce_backlog_drain``)
     - at most 10 cycles
     - 5 cycles, the first 5 after the release
     - ``make test``
   * - Input after ``in_tready`` rises (``reduce_backlog_drain``)
     - one beat a cycle
     - 855 beats in 855 cycles with ``in_tvalid`` high
     - ``make test``
   * - RESULT latency after the drain bound (``reduce_backlog_drain``)
     - at most 10 cycles after 95 cycles
     - 0 of 52 chunks over, worst 7 cycles; within 10 cycles from 51
       cycles after the release on
     - ``make test``
   * - Accumulator rate, every judged stream (``reduce_accum_rate``)
     - one slot a cycle
     - 1.000 in all 27 streams, 125 slots in 125 cycles for the P = 1
       random stream, 144 in 144 for P = 1 on two slots of one bank in turn
     - ``make test``
   * - Accumulator rate on consecutive slots, N = 8 (``reduce_accum_rate``)
     - one slot a cycle
     - 1.000 at every P: 272 slots in 272 cycles at P = 2, 400 in 400 at
       P = 3, 784 in 784 at P = 6 and 912 in 912 at P = 7
     - ``make test``
   * - Accumulator rate on consecutive slots, RESULT on every ADD
       (``reduce_accum_rate``)
     - one slot a cycle
     - 1.000 at every P: 240 slots in 240 cycles at P = 2, 336 in 336 at
       P = 3, 624 in 624 at P = 6 and 720 in 720 at P = 7
     - ``make test``
   * - Accumulator rate on the P = 1 backlogs (``reduce_accum_rate``)
     - one slot a cycle
     - 1.000 chunk by chunk (191 slots in 191 cycles) and with the workers a
       slot apart (163 in 163), each restarting 2 cycles after the credits
     - ``make test``
   * - Accumulator rate, P = 1 on two slots of one bank in random order
       (``reduce_accum_rate``)
     - none set
     - 0.900, 144 slots in 160 cycles with 10 slips
     - ``make test``
   * - Accumulator rate, P = 1 in turn on slots 33, 37, 41 and 45
       (``reduce_accum_rate``)
     - none set
     - 0.603, 144 slots in 239 cycles with 48 slips
     - ``make test``

Cover points
============

Each point below is a ``cover property`` with exactly this name in a bound
checker of ``rtl/reduce/chk``. The last column names the tests expected to hit
it.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Point
     - What it shows
     - Tests
   * - ``c_in_first_cycle_after_reset``
     - A beat is taken on ``in_*`` in the first cycle after reset
     - None can, because ``in_tready`` is low in that cycle (see Known
       issues). ``reduce_reset`` offers a beat in it
   * - ``c_in_buffer_full``
     - The packet buffer is full and ``in_tready`` is low
     - ``reduce_r2_busy_overlap``, ``reduce_random_*``,
       ``reduce_backlog_drain``
   * - ``c_malformed_early_last``
     - A packet dropped for ``in_tlast`` before beat P
     - ``reduce_malformed``, ``reduce_random_*``
   * - ``c_malformed_late_last``
     - A packet dropped for ``in_tlast`` low on beat P
     - ``reduce_malformed``, ``reduce_random_*``
   * - ``c_malformed_tuser``
     - A packet dropped for ``in_tuser``
     - ``reduce_malformed``, ``reduce_random_*``
   * - ``c_malformed_range``
     - A packet dropped for ``SLOT`` or ``RANK`` out of range
     - ``reduce_malformed``, ``reduce_random_*``
   * - ``c_disabled_drop``
     - A packet dropped because its job is not enabled
     - ``reduce_malformed``, ``reduce_r3_pause_clear``, ``reduce_reset``,
       ``reduce_random_*``
   * - ``c_out_stall_full``
     - Output packets wait behind a stalled ``out_tready`` with the egress
       full
     - ``reduce_r2_busy_overlap``, ``reduce_reset``, ``reduce_random_*``,
       ``reduce_backlog_drain``
   * - ``c_slot_bypass``
     - A contribution reads a slot state that the one before it has not yet
       written back
     - ``reduce_perf_n32``, ``reduce_perf_n1``
   * - ``c_walk_waits``
     - A CLEAR walk waits while packets of another job use the slot table
     - ``reduce_walk_beside_traffic``, ``reduce_r2_busy_overlap``
   * - ``c_n1_result``
     - A RESULT from a job with N = 1
     - ``reduce_n1``, ``reduce_perf_n1``
   * - ``c_n32_result``
     - A RESULT from a job with N = 32
     - ``reduce_n32``, ``reduce_perf_n32``
   * - ``c_resend``
     - A RESEND packet is decided
     - ``reduce_r1_stale_resend``, ``reduce_r3_pause_clear``, ``reduce_random_*``
   * - ``c_duplicate``
     - A contribution is dropped as a duplicate
     - ``reduce_r3_pause_clear``, ``reduce_unordered_restart``,
       ``reduce_random_*``
   * - ``c_pause_busy``
     - A job is disabled while it is ``BUSY``
     - ``reduce_r2_busy_overlap``, ``reduce_random_*``
   * - ``c_clear_refused_busy_overlap``
     - A CLEAR is refused because an overlapping job is ``BUSY``
     - ``reduce_r2_busy_overlap``
   * - ``c_clear_beside_busy``
     - A CLEAR is taken while a job apart from it is ``BUSY``
     - ``reduce_r2_busy_overlap``
   * - ``c_walks_queued``
     - A walk is queued while another runs
     - ``reduce_walk_order``, ``reduce_registers``
   * - ``c_b2b_same_version_p1``
     - Two parts back to back on one slot version with P = 1
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p2``
     - Two parts back to back on one slot version with P = 2
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p3``
     - Two parts back to back on one slot version with P = 3
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p4``
     - Two parts back to back on one slot version with P = 4
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p5``
     - Two parts back to back on one slot version with P = 5
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p6``
     - Two parts back to back on one slot version with P = 6
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p7``
     - Two parts back to back on one slot version with P = 7
     - ``reduce_perf_n32``
   * - ``c_b2b_same_version_p8``
     - Two parts back to back on one slot version with P = 8
     - ``reduce_perf_n32``
   * - ``c_bypass_w``
     - A chunk's stored data is read while a write of the same beats is
       still on its way to the banks
     - ``reduce_perf_n32``, ``reduce_perf_n1``
   * - ``c_bypass_queue``
     - Stored data is taken from the write queue rather than the banks
     - ``reduce_perf_n32``
   * - ``c_resend_meets_write``
     - A RESEND reads a slot version whose last write is still pending
     - ``reduce_r1_stale_resend``, ``reduce_random_*``
   * - ``c_wq_full``
     - The accumulator's write queue is full
     - ``reduce_perf_n32``, ``reduce_perf_n1``
   * - ``c_credit_stall``
     - The accumulator waits for room in the egress
     - ``reduce_r2_busy_overlap``, ``reduce_random_*``,
       ``reduce_backlog_drain``
   * - ``c_sat_clamp``
     - A ``SUM_SAT`` combination clamps a lane
     - ``reduce_r4_sat_orders``, ``reduce_ops``, ``reduce_random_*``

The points are declared by the checkers of the engine. The test names in the
last column are the ones whose traffic is meant to cause each event, and they
have not been checked against a coverage run.

Gate-level simulation
=====================

``make gls-reduce`` runs the tests of ``dv/reduce/tests_gls.txt`` on the
netlist that ``make synth-reduce`` writes (``build/synth/reduce/frb_reduce.v``),
with the macro models of ``rtl/sim/`` and the PDK's RVT cell models. The cells
have no delays and no timing checks, so the runs check function and reset,
not timing. The target synthesizes again first when the netlist is missing or
older than a file of ``rtl/frb_reduce.f``, the constraints or the synthesis
scripts, and it refuses a netlist whose synthesis run did not pass. The logs
are in ``build/gls/reduce/``.

The netlist variant of the testbench is compiled from
``dv/reduce/files_gls.f``, which defines ``FRB_GLS``. Under it ``tb_reduce``
instantiates the shell ``frb_reduce_tb_gls`` in place of the engine. The shell
holds the netlist and the known-output checker ``frb_reduce_tb_known_chk``,
and it delays every output by 1 ns, a tenth of the clock period. The
netlist's flops change the outputs within the time step of the clock edge at
which the agents sample them, and the delay keeps that sampling on the values
from before the edge, as in an RTL run. The bound checkers of
``rtl/reduce/chk/`` are left out, because they reach into the RTL's internals.
The port checker and the reference model stay. Every flop and memory word
starts at X, with no random start state.

The checker samples the netlist's outputs at every falling clock edge, from
the first one after reset is asserted to the end of the test. It checks them
in reset too, because *Fribourg-LLC reduction engine interface*, section
Reset, holds ``in_tready``, ``out_tvalid``, ``apb_pready`` and ``irq`` low
there, and section APB4 accesses holds ``apb_prdata`` at zero and
``apb_pslverr`` low outside an access.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Outputs
     - Checked
   * - ``in_tready``, ``out_tvalid``, ``out_tlast``, ``apb_pready``,
       ``apb_pslverr``, ``apb_prdata``, ``irq``
     - At every falling edge
   * - ``out_tdata``
     - While ``out_tvalid`` is high, because the specification does not say
       what it holds otherwise

A run with ``+known_outputs`` fails on the first unknown value of each
signal, naming it and the cycle, and fails when it has checked no cycle in
reset or fewer than 100 cycles after the last release of reset.
``make gls-reduce`` also fails a run with ``+known_outputs`` that prints no
summary of the check. If you leave the option out, the run prints the same summary
without judging it.

The list holds 21 tests of ``dv/reduce/tests.txt``, each at full length with
its own seed, so each netlist run gets the same stimulus as its RTL run. Every
one runs with ``+known_outputs``. ``gls_reduce_reset`` starts from X and
resets the engine three more times (alone, in mid-packet and with results
queued behind a stalled output), and ``gls_reduce_random_1`` to ``_3`` take
every unit through random traffic with losses, malformed packets, pauses,
CLEAR walks and a reset under traffic.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Netlist test
     - Cycles
     - Checks
     - Run time
   * - ``gls_reduce_smoke``
     - 251
     - 501
     - 2 s
   * - ``gls_reduce_reset``
     - 464
     - 753
     - 2 s
   * - ``gls_reduce_registers``
     - 689
     - 1,436
     - 1 s
   * - ``gls_reduce_malformed``
     - 463
     - 488
     - 1 s
   * - ``gls_reduce_r1_stale_resend``
     - 289
     - 485
     - 2 s
   * - ``gls_reduce_r2_busy_overlap``
     - 2,239
     - 2,961
     - 2 s
   * - ``gls_reduce_r3_pause_clear``
     - 374
     - 645
     - 1 s
   * - ``gls_reduce_r4_sat_orders``
     - 2,426
     - 3,557
     - 2 s
   * - ``gls_reduce_n1``
     - 4,059
     - 5,543
     - 1 s
   * - ``gls_reduce_n32``
     - 50,412
     - 52,906
     - 3 s
   * - ``gls_reduce_ops``
     - 9,974
     - 12,682
     - 3 s
   * - ``gls_reduce_perf_n1``
     - 3,457
     - 9,577
     - 1 s
   * - ``gls_reduce_perf_n32``
     - 7,937
     - 8,529
     - 2 s
   * - ``gls_reduce_latency``
     - 1,268
     - 1,988
     - 2 s
   * - ``gls_reduce_clean_overlap``
     - 497
     - 890
     - 1 s
   * - ``gls_reduce_unordered_restart``
     - 429
     - 691
     - 1 s
   * - ``gls_reduce_walk_order``
     - 270
     - 706
     - 2 s
   * - ``gls_reduce_walk_beside_traffic``
     - 10,368
     - 11,240
     - 2 s
   * - ``gls_reduce_random_1``
     - 58,454
     - 64,869
     - 6 s
   * - ``gls_reduce_random_2``
     - 215,860
     - 201,325
     - 15 s
   * - ``gls_reduce_random_3``
     - 71,338
     - 71,114
     - 7 s

Every test passed in the last ``make gls-reduce`` run, on a netlist of 23,624
cells (3,929 flops and 12 macros), in 31 s on two jobs after synthesis,
compile included. No output was unknown at any sampled edge of any run. Each
run ended in the same cycle, with the same number of checks, packets and APB
transfers, as an RTL run of the same test and seed in the simulator.

The netlist runs take the macro models as they are, so a macro gives read
data only in the cycle after a read and unknowns after a cycle without one.

Known issues
============

* ``c_in_first_cycle_after_reset`` cannot be hit, because *Fribourg-LLC
  reduction engine interface*, section Reset, now keeps ``in_tready`` low in
  the first cycle after reset. A beat offered then is taken in the second
  cycle, which ``reduce_reset`` checks, and the point would have to be
  redefined for that cycle to be of use.
* ``reduce_walk_order`` needs the 40-slot walk of its second round to run
  past the three CLEARs that follow it, about six cycles. The specification
  bounds a walk from above only, so a much faster engine would fail the test
  on that condition, and the test says so in its message.
* ``reduce_walk_order`` takes the start of a queued walk as the read that
  showed the previous walk ended. With up to four jobs polled in turn, that
  read can come up to eight cycles after the real end, so the C + 16 bound of
  a queued walk is checked that much more loosely than that of the first.
* An enable of a job clears ``CLEAN`` of the jobs that overlap it, but such an
  enable is taken only while the job is ``CLEAN``, and by then the CLEAR that
  made it so has already cleared ``CLEAN`` of every overlapping job. That half
  of the rule therefore cannot be seen at the ports and is not tested.
* The workers of the random tests always keep the order rule. A copy that
  overtakes its sender's next part is played only by
  ``reduce_unordered_restart``.
* The model's bound for a contribution with no output packet (10 cycles after
  its last beat) is not given by the specification. A slower engine would
  make the model expect ``BUSY`` to clear too early.
* The model does not check the order in which queued walks start. It only
  bounds the end of all walks open together, and ``reduce_walk_order``
  checks the order at the ports.
* The specification gives no bound for a walk while other jobs keep the slot
  table busy. ``reduce_walk_beside_traffic`` uses 10 cycles a slot, which is
  the test's own figure. The test sees at the ports that the walks ran while
  the stream was flowing, but not that a walk actually waited for the slot
  table, which only ``c_walk_waits`` in a coverage run can show.
* The model takes a packet with no output packet to leave 10 cycles after
  the packet ahead of it, so these bounds add up over a stream. After the
  1,024 parts of ``reduce_walk_beside_traffic`` the model needs about 8,000
  cycles before it knows the engine to be idle. Until then ``BUSY`` of the
  streaming job, the counters and the end of any open walk are accepted
  either way, and the test waits that long before its counter reads.
* A status event and a write of one in the same cycle are not aimed at by any
  test, so the rule that the bit stays set is not checked.
* The ``in_tready`` checks of ``reduce_backlog_drain`` do not depend on the
  accumulator's bank map. With beat b of every slot in bank b mod 4, applied
  to a copy of the RTL, an ADD on another row of the same bank takes two
  cycles, which matches the two cycles in which the input brings a P = 1
  part, so ``in_tready`` again stays low for 5 cycles and then high. Only
  the drain check tells the maps apart: on that copy the latency comes back
  within 10 cycles from 787 cycles after the release, and 44 of the 52
  judged chunks run over (worst 54 cycles).
* The specification gives its 10-cycle result latency for an idle engine.
  ``reduce_backlog_drain`` applies it to chunks that complete once the
  backlog is gone, which is the test's own reading.
* In ``reduce_accum_rate``, P = 1 parts on two slots of one bank strictly in
  turn run at one slot a cycle with either bank map, so that stream shows no
  bank conflict. The same parts in random order do conflict and run at 0.900
  slots a cycle, which is printed and not judged.
* P = 1 parts on slots equal modulo 4, each on its own row, need one read and
  one write of a single-port bank for every ADD. In ``reduce_accum_rate`` such
  parts in turn on slots 33, 37, 41 and 45 run at 0.603 slots a cycle. This
  is a limit of the bank map, and the figure is printed and not judged.
* No cover point shows a backlog draining at full rate. It would need a
  checker property, for example one that covers the packet buffer filling
  with ``out_tready`` low and the accumulator then issuing a slot in each of
  the next 16 cycles.

======================================================
Fribourg-LLC congestion-control engine architecture
======================================================

The engine is built around one event pipeline that owns the state of all 64
flows. Every change to a flow (a grant attempt, a doorbell, a tick, an enable
and every register access to the flow) is a pass through that pipeline, at
most one pass of a flow at a time. The units around it feed it events and
take its results: the doorbell intake and the feedback flags take the input
streams, the tick walker keeps the time and the tick schedule, the scheduler
chooses the flows to try for a grant, the rate datapath applies a tick's rate
table one path a cycle, the grant FIFO holds decided grants for ``gr``, and
the registers serve APB. What is seen at the ports is specified in
*Fribourg-LLC congestion-control engine interface*.

.. code-block:: text

    db ─► doorbell intake ──────┐ doorbells                 grants ┌─► grant FIFO ─► gr
          (queue of 4)          │                                  │   (8 entries,
                                ▼                                  │    credits)
    tick walker ─ ticks ─► issue ─► S1 ─ S2 ─ S3 ─ S4 ─ S5 ─ S6 ───┤
    (time, lock)            ▲        head, sequence and path RAMs   └─► scheduler
    scheduler ─ attempts ───┘        refill, decide, wait               (ready flows,
    registers ─ accesses ───┘        rate datapath (3 stages)            round robin)
    fb ─► feedback flags ─ kinds at the tick ─► S0
    apb ─► registers ─► irq

Every unit is written against the types of ``frb_cc_pkg``, and the pipeline's
internal types are in ``frb_cc_pipe_pkg``. The RAMs sit behind the library
wrapper ``frb_ram_1r1w`` and the FIFOs are ``frb_fifo``. These are the only
code shared with the cache and the reduction engine.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Unit
     - Module
     - Job
   * - Doorbell intake
     - ``frb_cc_doorbell``
     - Drops doorbells of zero bytes or of disabled flows, queues the rest,
       flags their flows as pending
   * - Feedback flags
     - ``frb_cc_feedback``
     - Checks feedback, keeps the worst kind of every path, hands a flow's
       kinds to its tick
   * - Tick walker
     - ``frb_cc_tick``
     - Time counter, tick schedule, rotation of the coupled limit, lock of
       the flow whose tick is next
   * - Scheduler
     - ``frb_cc_sched``
     - Enable state, readiness and eligibility time of every flow,
       round-robin pick, busy flows
   * - Event pipeline
     - ``frb_cc_pipe``, with ``frb_cc_pipe_issue``, ``frb_cc_pipe_access``,
       ``frb_cc_refill`` and ``frb_cc_wait``
     - Arbitration, flow-state RAMs, refill and grant decision, doorbells,
       register accesses, enable, eligibility wait
   * - Rate datapath
     - ``frb_cc_rate``, with ``frb_cc_recip``
     - Tick table, increase step, coupled limit, enable rates, reciprocal
   * - Grant FIFO
     - ``frb_cc_grant``
     - Eight decided grants, credits, flows with grants queued
   * - Registers
     - ``frb_cc_regs``
     - APB, global parameters, counters, interrupt, pipeline accesses

Time and the tick walker
========================

The tick walker holds the 32-bit time counter that stamps grants. It finds
the flow whose slot of T / 64 cycles comes next and registers the schedule a
cycle ahead, so ``tick_pipe_valid`` and the flow come from flops in the tick's
own cycle. A new ``PERIOD`` therefore takes effect a cycle late, which cannot
be seen because it is written only while every flow is disabled. The period
number modulo 3 and 4 is kept for every legal period, so that the pipeline can
pick the first path of the coupled limit without a divider.

The walker raises ``tick_lock_valid`` for the ``TICK_LEAD`` (six) cycles
before a tick and in the tick's cycle. New events of that flow stay out of the
pipeline meanwhile, so the flow has no pass in flight when its tick arrives,
and the tick always enters in its own cycle.

Feedback flags
==============

A feedback is checked against the enable state and the path count of its
flow in the cycle in which it is taken. The unit keeps the path counts (three
bits a flow) for this check, written by the pipeline's configuration writes.
An accepted feedback is registered and written into its path's two flag bits
in the next cycle, keeping the worse kind. In a tick's cycle the flow's eight
flag bits are read by the pipeline and cleared. A flag write that lands at the
same edge survives the clear, which gives the specification's window: feedback
taken two cycles before a tick or earlier is applied by it, later feedback by
the next tick. ``fb_tready`` follows ``rst_n`` directly, so it is high in
cycle 0. The path from ``rst_n`` to the port is not timed, like every other
path from the reset.

Doorbell intake
===============

A doorbell is dropped in the cycle it is taken when its byte count is zero or
its flow is disabled. The others are appended to a queue of
``DB_QUEUE_DEPTH`` (four) entries, and ``db_tready`` is high while the queue
has room. The queue holds its entries in arrival order, with the head in the
first slot.

Beside the head, the intake offers the pipeline the bytes of the head's run,
which is every other doorbell of the head's flow in the queue, wherever it
sits. The run's bytes go out by slot, so in arrival order, with zero in a
slot that is empty or holds a doorbell of another flow. When the pipeline
takes the head, the head and its run leave the queue together. The
remaining entries close up in order, and a doorbell taken in the same cycle
is appended after them, even when it is of the head's flow. Doorbells of one
flow are therefore applied in the order taken, while doorbells of different
flows can be applied out of arrival order, which the interface allows.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Signal
     - Bits
     - Meaning
   * - ``doorbell_pipe_valid``, ``doorbell_pipe_entry``
     - 1, 38
     - The head with its flow and bytes
   * - ``pipe_doorbell_ready``
     - 1
     - From the pipeline, which takes the head and its run
   * - ``doorbell_pipe_run_bytes``
     - 3 x 32
     - Bytes of the run in slots 1 to 3, zero in a slot of another flow or
       an empty slot
   * - ``doorbell_sched_pending``
     - 64
     - Flows with a doorbell queued, from the cycle after it is taken
       through the cycle it leaves. Read by the scheduler and by the
       pipeline's issue stage
   * - ``doorbell_regs_taken``, ``doorbell_regs_drop``
     - 1, 1
     - To the registers, one cycle after a doorbell is taken and after one
       is dropped at the intake

Scheduler
=========

For every flow the scheduler keeps the enable bit, whether the flow has
unsent bytes and an up path, and its eligibility time as the low 12 bits of
the cycle before the flow is due, with a registered due bit. A flow is due when
its stored cycle matches the time counter, so the wide comparison is made a
cycle ahead and the pick sees a single flop a flow. The pipeline sends an
update at the end of every pass of an enabled flow, with the wait in cycles
from the update, clamped to 4,095. A flow whose true wait is longer is picked
at the clamp and timed again.

A flow is ready when it is enabled, has work, is due, has no doorbell pending
or pass in the pipeline, and is not locked for its tick. The pick starts from
the flow after the last one picked and finds the first ready flow with a
log-depth prefix search over the request vector doubled, because a borrow
chain across 64 requesters does not fit the clock. An attempt is offered only
while the grant FIFO has a credit. ``sched_busy`` is the OR of the pending,
active and queued masks.

Event pipeline
==============

Issue
-----

One event enters a cycle, in this order of priority: a tick of an enabled
flow in its own cycle, the slots that a running tick or enable owns, a
register access, and then doorbells and grant attempts in turn. The
doorbell at the queue's head also enters in a tick's refresh slot when it is
of the tick's flow. A doorbell
whose flow was held in the last cycle gives up its turn, so the attempt's
ready signal comes from flops. Attempts are issued only with a grant credit,
while a doorbell enters without one, so a doorbell that enters without a
credit keeps the turn and the next credit goes to a doorbell pass. A flow
whose doorbells stay queued gets no attempt and is granted from its doorbell
passes, so without this it would rarely find a credit while the grant FIFO
is nearly full. An event of a flow that is in the pipeline or
locked for its tick waits. The interlock is a 64-bit mask of active flows,
set in the cycle after an event is taken and cleared when its pass writes
back.

The issue stage also sets the settled bit of every pass that may decide a
grant (section `Doorbell window`_). For a tick's refresh pass that takes no
doorbell, it reads the flow's bit of ``doorbell_sched_pending`` in the
pass's S0 cycle.

Flow-state RAMs
---------------

The state is split into three 1R1W RAMs of 64 rows by what each pass reads
first and what it writes. The wrapper maps them onto 13 register-file macros
of 64 x 64 bits.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - RAM
     - Bits a row
     - Contents
   * - Head
     - 310
     - Configuration (K, mode, MSS, maximum) and, for every path, up, Rc,
       tokens and the stamp of its last refill
   * - Sequence
     - 64
     - Unsent bytes and byte sequence
   * - Path
     - 400
     - For every path, Rt, alpha, i, j, hold count, reciprocal of Rc and
       byte counter

A grant writes the chosen path's tokens, stamp and byte counter and the
sequence row, through the wrapper's bit mask, and no other field. A tick writes
every path's rate fields. Each path keeps its own stamp, so a path whose
tokens were not rewritten keeps its exact token state. The 18-bit stamps
cover twice the longest period. Because a disabled flow has no tick, the
pipeline refreshes its stamps at its tick slot once in 2^17 cycles, so that a
read of a long-disabled flow's tokens still refills over the whole idle time.
After reset the pipeline writes every row with the reset configuration and
zero state, taking 64 cycles, and holds register accesses until it is done.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Take the event and read the head and sequence rows
   * - S1
     - Stamp the pass with the time, start the four refill products on the
       low bits of the elapsed time. In a pass that took a doorbell, apply
       the head and then the run's first slot, dropping each one that would
       overflow the unsent bytes
   * - S2
     - Apply the run's other two slots in the same way, finish the refill
       sums of tokens and products, read the path row, work out the grant
       length min(MSS, unsent) from the unsent bytes after the run
   * - S3
     - Clip at the burst and compare the four paths. Decide in a settled
       pass only, checking the enable two cycles after the stamp. Send a
       tick's or enable's path to the rate datapath and the pass's overflow
       drops to the registers
   * - S4
     - Push the grant into the grant FIFO with its time, write the sequence
       row, add the length to the path's byte counter, start the eligibility
       products
   * - S5, S6
     - Finish the eligibility wait, write the head and path rows back, update
       the scheduler, answer a register access

The decision time of a grant is its pass's S1 cycle, and the grant shows on
``gr_tvalid`` four cycles later at the earliest, and at most seven cycles
later while ``gr_tready`` is high from its decision on. A flow's row can be read
again the cycle after its pass writes back, seven cycles after its previous
read, which gives the one-flow grant rate. A doorbell's own pass decides a
grant when it reserved a credit, so an idle engine grants a new doorbell's
first packet without waiting for the scheduler. A doorbell of the tick's
flow that is at the queue's head in the tick's refresh slot is taken by the
refresh pass, together with its run, and is granted from that pass in the
same way.

Refill and decision
-------------------

``frb_cc_refill`` forms each path's product Rc x elapsed, with elapsed the
stamp's distance from the pass's time modulo 2^18. The product of the low six
bits of elapsed is formed in S1 and the rest in S2, and the stored tokens are
added inside the product's sum. The clipped value is min(burst, sum), and the
comparison of the four paths runs on the unclipped sums beside the clip. The
chosen path is the eligible one with the most tokens, ties to the lowest
index, and the grant's length is subtracted from its clipped tokens.

Doorbell window
---------------

A doorbell of a flow taken in cycle t must be applied before every grant of
the flow with a ``TIME`` of t + 8 or later. A pass whose S0 cycle is c has
the time c + 1, so when it decides a grant, every doorbell of its flow taken
in cycle c - 7 or earlier must be applied. Such a doorbell has been dropped
at the intake, or handled by an earlier pass of the flow that wrote back
before this pass read the rows, or it is still queued in cycle c. A pass
therefore decides a grant only when it is settled, which means that it
leaves no doorbell of its flow in the queue. An unsettled pass decides no
grant and releases its place in the grant FIFO.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pass
     - Settled when
   * - Grant attempt
     - Always
   * - Doorbell pass, or refresh pass that takes the head
     - Always
   * - Refresh pass that takes no doorbell
     - No doorbell of its flow is queued in its S0 cycle

The scheduler issues no attempt of a flow while a doorbell of the flow is
pending, so an attempt finds none queued. A pass that takes the head keeps
the rule because the head is the oldest doorbell in the queue, its run is
every other doorbell of its flow there, and all of them are applied or
dropped in the pass. A doorbell of the flow taken in cycle c or later stays
queued for a later pass, which the window allows. A refresh pass that takes
no doorbell finds an empty queue or the head of another flow, so it reads
its flow's pending bit instead. Doorbells of other flows never make a pass
unsettled.

The pass applies the head and then each doorbell of the run in arrival
order. It keeps the room left up to 2^32 - 1 unsent bytes, which is the
complement of the unsent bytes, and drops a doorbell that is larger than the
room. A dropped doorbell leaves the room unchanged, so a smaller one after
it can still fit, and the result equals applying them one by one as the
interface requires. A slot of
another flow carries zero bytes and changes nothing. The head and the run's
first slot are applied in S1 and the other two slots in S2, which keeps the
chain of subtractions at two a stage. One pass can drop up to four
doorbells.

A flow whose doorbells arrive between other flows' doorbells, or near 2^32
unsent bytes, is therefore granted from the pass that takes its oldest
queued doorbell as the head, because that pass is settled in every case. A
tick's refresh pass that finds a doorbell of its flow behind another flow's
head decides no grant, and the flow's grant comes from that later pass.

Ticks
-----

A tick takes one slot for each of its flow's paths in consecutive cycles, in
the rotated order, and a refresh pass after the last path is written. Each
path's slot reads the head and path rows, refills the path to the tick's
cycle, and hands it with the feedback kind captured in the tick's cycle to
the rate datapath, whose result is written back in S6. The refresh pass then
reads the new row, recomputes the eligibility time and may decide a grant.
When the doorbell at the queue's head is of the tick's flow, the refresh pass
takes it with its run and applies them as a doorbell pass does, and the pass
is settled. A refresh pass that takes no doorbell is settled only when no
doorbell of its flow is queued, and otherwise decides no grant. The slots of
a running tick are owned, so no other event takes them, and the parameters
that a tick reads are held in a copy in the registers until the tick is
done.

An enable takes four owned slots, one for each path, through the rate
datapath. It is taken only when its slots cannot meet a running tick or a
tick announced by the lock. Its first slot clears the sequence row, and every
slot writes its path's state with the stamp of the completing cycle. The last
slot's write-back is that cycle: the response goes to the registers, the
scheduler's enable bit is set and the flow's feedback flags are cleared.

Register accesses
-----------------

``frb_cc_pipe_access`` keeps the one register access in flight. It samples
the flow's enable and busy state as the access is taken, before the access
itself makes the flow active, merges a write's strobed bytes with the stored
fields, checks the ranges and the maximum against K x ``RATE_MIN``, and builds
the read data as the fields arrive. A read of the tokens returns them refilled
to the pass's time, without writing them back.

Eligibility wait
----------------

``frb_cc_wait`` multiplies each up path's deficit by its stored reciprocal in
S4 and S5, shifts by the exponent and rounds up by negating a floored
negative product, takes the smallest wait over the up paths, and subtracts
the cycles from the stamp to the update. The reciprocal Q = floor(2^24 / (257
+ k)) is a constant table of 256 entries built at elaboration by a package
function, so the estimate is never late and at most one part in 256 early.

Rate datapath
=============

``frb_cc_rate`` takes one path a cycle and answers three cycles later:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Decode
     - Pick the row of the tick table, step i, j and the byte counter,
       update alpha, raise Rt for an additive or hyper increase
   * - Multiply
     - Rc x alpha for a cut, or the maximum x 699,051 for the three-path
       share at enable, in the one 20 x 17 multiplier; the average (Rc + Rt)
       / 2
   * - Limit
     - Limit the increase by the headroom, carry the headroom M - S to the
       next path of the tick, clip at the line rate and ``RATE_MIN``
   * - Output
     - The reciprocal of the new Rc, from logic after the limit stage's
       flops

The headroom is kept as M - S in one register across the paths of a tick, so
the coupled limit costs one adder and a clamp at zero in the limit stage. A
path that comes back or goes down changes the headroom by its old share less
its new one. The cut and path-down pulses to the counters come with the
result.

Grant FIFO
==========

The grant FIFO holds eight grants of 86 bits and packs the head grant into
``gr_tdata``. A pass that may decide a grant reserves a place when it enters
the pipeline, and releases it if it decides none, so a push always finds
room and a decided grant never waits inside the pipeline. The flow of every
entry is kept beside the FIFO to give ``grant_sched_queued``.

Registers
=========

``frb_cc_regs`` decodes every register by its word address in the setup
phase and holds the result for the access phase. Global registers complete
without wait states. Accesses that go through the pipeline are offered to it
in the access phase, and ``apb_pready`` rises with the pipeline's response. A
write of ``ENABLE`` = 0 completes at once and clears the scheduler's enable
bit. The parameters that a tick reads are copied for the pipeline only while
no tick is running, so a write completes at once and a running tick never
sees a change. The ten counters and the interrupt take registered event
pulses. The pipeline hands over the overflow drops of one pass as a count
(``pipe_regs_overflow_drops``, up to four), and ``CNT_DOORBELL_DROPS`` adds
that count and a drop at the intake in the same cycle, so it can rise by up
to five. Any of these drops sets ``IRQ_STATUS.DOORBELL_DROP``.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Budget
     - Design figure
   * - One flow alone
     - One grant every seven cycles at most (read again the cycle after its
       write)
   * - Many flows
     - One event a cycle, doorbells and attempts in turn, ticks one slot in
       16 at the shortest period plus their paths and refresh pass
   * - Doorbell to ``gr_tvalid``, idle
     - The intake's queue, the doorbell's own pass to S4, and the FIFO.
       Beside the flow's tick, the lock, the tick's K path slots and the
       refresh pass to S4 and the FIFO, at most K + 18 cycles with no
       doorbell, pass or grant of another flow in the engine, at any offset
       from the flow's own tick, and tokens available. A doorbell taken while
       a pass of its own flow is in flight near the tick waits for the
       refresh pass and can take longer, as listed in *Fribourg-LLC
       congestion-control engine test plan*, section Known issues
   * - Flops
     - Under 6,000 outside the RAM macros, measured by ``make synth-cc``

==================================================
Fribourg-LLC congestion-control engine test plan
==================================================

The congestion-control engine is verified at its ports. The top-level
testbench ``tb_cc`` drives ``frb_cc`` through the doorbell, feedback and
grant streams and the APB port. A C reference model predicts every grant's
path and length and every register read from the transfers that it sees, and
the testbench adds checks of its own on the bytes of each flow, the pacing
bound, the counters and the port protocol. The model and the tests are
written from *Fribourg-LLC congestion-control engine interface* alone,
without the engine's internal structure. Every test is self-checking and is
listed with its seed in ``dv/cc/tests.txt``, and ``make test`` runs all of
them in the simulator and in Verilator.

How the testbench works
=======================

Time and the order of reports
-----------------------------

The testbench keeps the engine's time counter as the ports show it. The
counter is zero while ``rst_n`` is low and advances at every rising edge at
which ``rst_n`` is high, so a transfer whose handshake completes at the edge
that ends cycle n is taken in cycle n. Reset is asserted at a random point of
a cycle other than a rising edge and released a quarter of a cycle after a
rising edge. The agents
drive the inputs at falling edges and sample the handshakes at rising edges,
so stimulus queued during reset is presented in cycle 0.

At every rising edge out of reset the port observer reports, in this order,
the doorbell taken, the feedback taken, the APB access that completes (with
its setup cycle), and the grant taken on ``gr`` (with the cycle in which it
first showed on ``gr_tvalid``). It then reports the cycle itself, so that the
model can go ahead with checks that it holds back. The model is reset
whenever ``rst_n`` is seen low.

Reference model
---------------

The model (``dv/model/frb_cc_model.c``) holds every flow's configuration,
unsent bytes, sequence, tokens and rate state, the global registers, the
counters and the tick schedule. It checks each grant's flow, path, length
and sequence against the doorbells applied before its ``TIME``, each
register read and each ``apb_pslverr``. Inside the doorbell window D it
follows every set of applied doorbells that the grants seen so far allow.
``frb_cc_model_expected_rate`` returns Rc or Rt of a path as the model
holds it, and the tests compare the ``STATE_RATE_CURRENT`` and
``STATE_RATE_TARGET`` reads with it. At the end of each test the model is
told whether the engine was drained, and it then checks that no applied byte
of an enabled flow is left ungranted.

Checks of the testbench
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - What it requires
   * - Grant order
     - ``TIME`` rises strictly over all grants, lies before the cycle in
       which the grant first shows, is never a tick of the grant's flow, and
       lies after the enabling write and no later than the disabling write
       of the flow. ``PATH`` is below K and ``LENGTH`` is from 1 to MSS.
   * - Bytes of each flow
     - ``SEQUENCE`` equals the bytes granted since enable, modulo 2^32. A
       ``LENGTH`` below MSS must equal the doorbell bytes of some number of
       applied doorbells less the bytes granted, and a ``LENGTH`` of MSS
       needs at least MSS of them. Every doorbell taken 8 or more cycles
       before the grant's ``TIME`` counts as applied, and so does every
       doorbell that an earlier grant showed to be applied. When a test
       drains the engine, every byte of the accepted doorbells of each
       enabled flow must have been granted.
   * - Pacing bound
     - For every path of a fixed-rate flow and every pair of its grants at
       ``TIME`` t0 and t1, the bytes of the grants from t0 to t1 stay below
       Rc x (t1 - t0 + 1) x 2^-12 + ``BURST`` + MSS, with Rc = min(share(M,
       K), ``LINE_RATE``) from the registers as written. The check runs on
       every grant of every test. A path that comes back from a time-out
       starts again at zero tokens, which forgives its debt, so after an
       accepted TIMEOUT the path is judged afresh from its first grant after
       the tick that takes it down.
   * - Grant promptness
     - In ``cc_smoke``, ``cc_slow_pacing``, ``cc_doorbell_window``,
       ``cc_disable_window`` and ``cc_latency``, where the sink is always
       ready, each grant of a fixed-rate flow without time-outs is decided
       at most 64 cycles after the flow became ready. The flow is ready
       once a path's tokens, as the testbench follows them from the grants,
       reach zero, once it holds bytes, once its previous grant is decided,
       and a window D after its last doorbell, because its own doorbells
       hold it in the pipeline.
       The 64 cycles are the testbench's own figure, far above the 24-cycle
       grant latency, so that only an eligibility estimate later than the
       true time exceeds it. In the last runs the worst was 22 cycles in
       ``cc_smoke``, while doorbells of the flow kept arriving, and 10
       cycles in ``cc_latency``
   * - Counters
     - ``CNT_DOORBELLS``, ``CNT_DOORBELL_DROPS``, ``CNT_GRANTS``,
       ``CNT_GRANTED_BYTES``, ``CNT_CNPS``, ``CNT_LOSSES``, ``CNT_TIMEOUTS``
       and ``CNT_FEEDBACK_DROPS`` equal the testbench's own counts at the end
       of every test, with the engine idle. ``CNT_CUTS`` and
       ``CNT_PATHS_DOWN`` are checked by the model, and by the testbench in
       ``cc_rate_table``.
   * - ``FLOW_STATUS`` and ``irq``
     - At the end of every test each flow's ``ENABLED`` matches the writes,
       ``BUSY`` is clear, no path at or above K is up, and ``irq`` equals the
       OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``.
   * - Flow state
     - At the end of every test, for every flow that was enabled,
       ``STATE_UNSENT`` equals the accepted doorbell bytes less the bytes
       granted, ``STATE_SEQUENCE`` equals the bytes granted, paths K to 3
       read zero, and the tokens of an enabled flow's paths lie from -MSS to
       ``BURST``.
   * - APB wait states
     - Accesses that do not go through the event pipeline, and
       ``FLOW_CONTROL`` writes of ``ENABLE`` = 0, complete without wait
       states. The others complete within 64 cycles of their setup cycle, or
       of cycle 80 when they start while the engine clears its state.
   * - Port checker
     - Assertions on quiet outputs in reset, known outputs, ``fb_tready``
       high out of reset, ``gr_tvalid`` and ``gr_tdata`` held until taken,
       ``apb_prdata`` zero and ``apb_pslverr`` low outside a completing
       cycle, reserved grant bits zero and ``LENGTH`` in range.

The overflow of a doorbell is decided when it is applied. The testbench
decides it when the doorbell is taken, from the bytes granted so far, and
stops its byte checks of a flow where a grant still in flight could change
the answer. Only ``cc_errors``, ``cc_doorbell_window_split`` and the
``cc_doorbell_runs_*`` tests make doorbells overflow, each on a flow that no
grant can meet inside the doorbell's window. Most of them use a held flow,
which runs at one rate unit a path after its first grant or has every path
timed out.
``cc_doorbell_runs_split`` and ``cc_doorbell_window_split`` also use a flow
whose bucket is empty until 8 or more cycles after the doorbell is taken, so
every later grant must follow the doorbell's overflow check.

Doorbell checks inside the engine
---------------------------------

Bound checkers follow the doorbells inside the engine in every RTL
simulation. The doorbell checker keeps its own copy of the intake's queue in
arrival order, and a pop removes the head and every doorbell of the head's
flow from the copy. The pipeline checker applies the doorbells of each pass
one by one in arrival order, each against the unsent bytes left by those
before it, in 64-bit arithmetic. The top checker keeps a third copy of the
queue with each doorbell's take cycle and judges the doorbell window of the
interface at every grant.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - What it requires
   * - ``a_pipe_in_order``
     - The head offered to the pipeline is the head of the copy
   * - ``a_pipe_held``, and ``a_doorbell_hold`` in the pipeline checker
     - A head that is not taken is offered unchanged in the next cycle
   * - ``a_pipe_run_bytes``
     - Each of the three run slots carries the bytes of the copy's entry in
       that slot when it is of the head's flow, and zero otherwise
   * - ``a_pending``
     - The pending bits are exactly the flows in the copy
   * - ``a_apply_in_order``
     - In the pipeline checker, the unsent bytes in S2 of a pass that took
       a doorbell equal the checker's result
   * - ``a_drops_in_order``
     - In the pipeline checker, the overflow drops that such a pass hands
       to the registers equal the number of doorbells that the checker
       drops
   * - ``a_drops_only_doorbells``
     - In the pipeline checker, a pass that took no doorbell hands over no
       overflow drop
   * - ``a_grant_settled``
     - In the pipeline checker, only a settled pass decides a grant
   * - ``a_doorbell_window``
     - In the top checker, no grant of a flow with ``TIME`` s is pushed
       while a doorbell of the flow taken in cycle s - 8 or earlier was
       still queued in cycle s. It reads only the intake's handshake, not
       the pipeline's settled bit
   * - ``a_counter_counts_every_event``
     - In the registers checker, every counter follows the checker's own
       count, which adds the intake's drop and a pass's overflow drops of
       one cycle to ``CNT_DOORBELL_DROPS``

Rates worked out in the testbench
---------------------------------

For flows without traffic the testbench also works out every rate itself,
from the rate table, the increase step, the coupled limit with its rotating
first path, and enable. It applies the feedback taken two or more cycles
before each tick and keeps the rest for the next one, and it takes the
global parameters written by accesses that completed before the tick. Where
a test keeps a path granting far more than B = 2^BYTE_SHIFT bytes in every
period, it lets j rise with i. ``cc_rate_table``, ``cc_increase``,
``cc_feedback_timing``, ``cc_coupled_limit``, ``cc_disable_timeout`` and
``cc_param_writes`` compare Rc, Rt, alpha, ``UP``, the hold count, i and j of
every path with these values as well as with the model. Each rate read is
made at least 160 cycles before the next tick of its flow, so that it is
decided.

Agents
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Agent
     - What it does
   * - Doorbell and feedback drivers
     - Send queued transfers with random gaps and hold each until it is
       taken. A transfer can be given the cycle from which it may be
       presented, which places it exactly when the driver is idle.
   * - Grant sink
     - Drives ``gr_tready`` always high, at random with a set share, in
       bursts of ready and stall, or held low
   * - APB manager
     - Runs one access at a time with ``apb_pstrb`` and random ``apb_pprot``,
       checks the wait states and waits for ``rst_n`` before it starts
   * - Port observer
     - Reports every transfer to the model and to the scoreboard in the
       order above
   * - Port checker
     - The assertions listed above

Start state, watchdog and verdict
---------------------------------

Every test starts the design's flops and memories from random values and
gives reset a falling edge before the first clock edge. The testbench stops
a test after 40,000 cycles with no transfer at any port and no APB access,
after 1,500,000 cycles in all, or after more than 30 errors.
``cc_doorbell_runs_split`` and ``cc_doorbell_window_split`` raise that limit
to 3,000 (``+error_limit``, and ``+verilator+error+limit`` for Verilator) so
that every sample reports. A test prints ``TEST PASSED`` only when the model
reports no mismatch, none of the testbench's checks failed, and it made at
least as many checks of its own as its floor: 2,000 for ``cc_random_*`` and
``cc_doorbell_runs_random_*``, 300 for ``cc_registers`` and 100 for every
other test.

What is tested where
====================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature or rule
     - Tests
   * - Doorbells, grants, sequence and lengths
     - Every test with traffic
   * - K = 1 to 4, MSS 64 and 9,216, grant path choice
     - ``cc_paths_mss``, ``cc_perf_pacing``, ``cc_random_*``
   * - Register reset values, ranges, refusals, reserved bits, byte
       strobes, unmapped and read-only addresses, address bits 1:0
     - ``cc_registers``
   * - Flow state kept while disabled, tokens refilled over long idle
       times and capped by ``BURST``
     - ``cc_disabled_tokens``, ``cc_long_idle``, every test (end of test)
   * - ``FLOW_CONFIG``, ``FLOW_MAX_RATE`` and enable refused while enabled
       or ``BUSY``, or with M below K x ``RATE_MIN``
     - ``cc_registers``, ``cc_disable_queued``, ``cc_random_*``
   * - Global parameters refused while a flow is enabled, others taken at
       any time, without wait states
     - ``cc_registers``, ``cc_param_writes``, ``cc_random_*``
   * - Every row of the rate table, in DCQCN and fixed-rate mode
     - ``cc_rate_table``, ``cc_last_path``, ``cc_random_*``
   * - Fast recovery, additive and hyper increase
     - ``cc_increase``, ``cc_coupled_limit``
   * - Feedback taken at τ - 3 to τ + 1 around a tick
     - ``cc_feedback_timing``, ``cc_random_*``
   * - Coupled limit, negative headroom, rotation of the first path
     - ``cc_coupled_limit``, ``cc_random_*``
   * - Every error case of the specification, counters and interrupt bits
     - ``cc_errors``, ``cc_registers``, ``cc_random_*``
   * - Doorbells and feedback in every cycle across an enable and a disable
     - ``cc_errors``
   * - Reset alone, under traffic, and a doorbell, a feedback and an APB
       access in cycle 0
     - ``cc_reset``, ``cc_reset_traffic``, ``cc_random_*``
   * - Grant backpressure, full grant FIFO, full doorbell queue
     - ``cc_queues``, ``cc_disable_queued``, ``cc_random_*``
   * - Enable and disable in mid-traffic
     - ``cc_disable_queued``, ``cc_disable_window``, ``cc_random_*``
   * - Parameter changes in mid-traffic
     - ``cc_random_*``
   * - Runs of doorbells of one flow across the top of its unsent bytes,
       mixed with other flows, cut by a disable and read from inside
     - ``cc_doorbell_runs_*``
   * - Doorbells of several flows interleaved at the full intake rate, each
       flow's rate and its wait for a grant
     - ``cc_doorbell_interleaved``, ``cc_doorbell_credit_share``
   * - The doorbell window beside a grant decided by a pass that takes the
       head, one that does not, and a refresh pass behind another flow's
       doorbell
     - ``cc_doorbell_window_split``, ``cc_doorbell_runs_window``,
       ``cc_doorbell_runs_split``, ``a_doorbell_window``
   * - A flow near 2^32 unsent bytes under a steady stream of doorbells, and
       the intake queue's corners
     - ``cc_doorbell_overflow_stream``, ``cc_latency_runs_overflow``,
       ``cc_doorbell_queue_corners``
   * - Pacing bound
     - Every test with a fixed-rate flow, ``cc_slow_pacing``,
       ``cc_perf_pacing``

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it does
   * - ``cc_smoke``
     - One DCQCN flow and two fixed-rate flows (K = 2 and 4) take 30
       doorbells of random sizes and drain
   * - ``cc_registers``
     - Reads every register's reset value and checks ``TIME`` against the
       setup cycle. Writes read-only and unmapped addresses, every
       parameter below, at and above its range, ``RATE_MIN`` against
       ``LINE_RATE``, reserved bits of the registers whose field widths the
       specification gives, and partial strobes that make a merged value
       legal or out of range. Every byte lane of every writable register is
       then written alone, each write judged on its merged value and read
       back. Then checks the rules of enabled flows, M below K x
       ``RATE_MIN`` for configuration and enable, and the interrupt bits,
       their clearing and the ``irq`` level
   * - ``cc_reset``
     - Resets the engine while idle after programming it and reads every
       register back. Then resets it five more times, each with a doorbell
       and a feedback queued and an APB access (``ID``, ``IRQ_ENABLE``,
       ``FLOW_STATUS``, ``FLOW_CONFIG`` or ``TIME``) started in cycle 0
   * - ``cc_reset_traffic``
     - Four rounds of traffic on six flows with feedback and grant
       backpressure (one with grants stalled), each cut by reset at a random
       point, followed by cycle-0 stimulus or a register check
   * - ``cc_errors``
     - Doorbells of zero bytes and for disabled flows, a doorbell that
       overflows the unsent bytes by one byte and one that fills them to
       2^32 - 1, overflow drops back to back with drops at the intake,
       feedback for a disabled flow, a path at or above K and kind 0,
       ``PATH_DOWN``, a doorbell drop and a feedback drop up to four cycles
       apart, a doorbell drop against a clearing write of ``IRQ_STATUS``
       completing 0 to 12 cycles later, and doorbells and feedback in every
       cycle across an enable and a disable
   * - ``cc_rate_table``
     - CNP, LOSS, TIMEOUT and no feedback on the four paths of a DCQCN flow,
       a second cut, LOSS over CNP, a TIMEOUT on a path that is down, the
       hold-down and the path coming back, and CNP, LOSS and TIMEOUT on a
       fixed-rate flow. Checks ``CNT_CUTS`` and ``CNT_PATHS_DOWN``
   * - ``cc_increase``
     - Quiet steps without traffic (fast, then additive), a cut, then quiet
       steps with traffic (fast, additive, hyper), on K = 1 and K = 3
   * - ``cc_feedback_timing``
     - CNP and TIMEOUT taken at τ - 3, τ - 2, τ - 1, τ and τ + 1 of a tick,
       and LOSS around the ticks of a second flow
   * - ``cc_paths_mss``
     - K = 1, 2, 3 and 4 with MSS 64, 1,500 and 9,216, DCQCN and fixed
       rate, random backpressure, and every path of each flow granted
   * - ``cc_last_path``
     - Both paths of a K = 2 flow and the one path of a K = 1 flow time out
       with bytes waiting. No grant may follow until the hold-down ends,
       and the paths come back at ``RATE_MIN`` and at the share
   * - ``cc_doorbell_window``
     - A doorbell of 4,000 bytes is taken from 12 cycles before to 6 cycles
       after the decision time of a grant of the last 100 bytes of its flow
       (MSS 1,500), and the test requires that both lengths occur
   * - ``cc_coupled_limit``
     - K = 2, maximum 1,000, ``RATE_MIN`` 10, path 1 timed out while path 0
       climbs to the maximum, path 1 back at ``RATE_MIN`` above it, then a
       cut of path 0, checked rate by rate at 12 ticks. Then a K = 4 flow
       (maximum 2,000) and a K = 3 flow (maximum 1,500) with time-outs,
       cuts and a LOSS, checked at 10 ticks each, so that the first path of
       the limit rotates over every path
   * - ``cc_disable_timeout``
     - A TIMEOUT on path 2 of flow 3, then a disable and an enable before
       its tick (twice) and with the tick in between (once)
   * - ``cc_disable_queued``
     - A flow is disabled with grants queued behind a stalled sink. It must
       stay ``BUSY``, refuse enable and configuration, drop its doorbells
       and feedback, and let its grants leave. ``FLOW_STATUS`` is then
       polled, and no read set up more than 32 cycles after the flow's last
       grant left may show ``BUSY``
   * - ``cc_disable_window``
     - One fixed-rate flow at the top rate with MSS 64, at K = 1 and K = 4,
       is enabled and filled 16 times and granted until its grant ``TIME``
       values have a steady spacing. The write that disables it then
       completes in cycle c, 0 to 15 cycles after a grant's ``TIME`` (or a
       whole number of spacings after it, when that grant shows too late to
       aim at). No grant may have a ``TIME`` after c, no grant due at that
       spacing by c - 4 may be missing, ``BUSY`` must fall within 32 cycles
       of the last grant leaving, and ``STATE_UNSENT`` and
       ``STATE_SEQUENCE`` must then match the grants that left. Every round
       is kept clear of the tick positions, and the test fails if fewer
       than 32 rounds were judged
   * - ``cc_queues``
     - Sixteen flows fill the grant FIFO behind a stalled sink, then
       doorbells back to back fill the doorbell queue under bursty and
       sparse backpressure
   * - ``cc_slow_pacing``
     - Four fixed-rate flows at 150 to 1,333 rate units a path with MSS
       1,500 to 9,216 and ``BURST`` 2,164, so that each grant's debt takes
       several tick periods to pay back, run for 40,000 cycles under the
       pacing bound
   * - ``cc_disabled_tokens``
     - A flow is disabled with full buckets, ``BURST`` is then lowered to
       2,000, raised to 65,535 and lowered to 64, and ``STATE_TOKENS`` of
       both paths is read after each change and must not exceed ``BURST``
   * - ``cc_long_idle``
     - At ``PERIOD`` 17, one flow stays disabled one MSS in debt at a
       quarter byte a cycle and is read 2^18 + 16,384 cycles after its last
       grant, when only a refill over the whole idle time gives ``BURST``
       (a count of elapsed cycles that wraps at 2^18 gives about 3,000
       bytes). Another flow stays enabled and idle for 340,000 cycles,
       longer than two periods, must read its tokens at ``BURST`` and must
       then spend its four full buckets (200,000 bytes) within 4,000 cycles
   * - ``cc_param_writes``
     - Writes ``RATE_AI`` with its setup phase at every cycle from 24
       cycles before to 8 cycles after a tick of an enabled flow, requires
       each write to complete without wait states, and checks after each
       tick that the additive increase used the value of the last write
       completed before it
   * - ``cc_latency_pair``
     - One fixed-rate flow alone, with MSS 1,024 and its tokens at
       ``BURST``, takes two doorbells of 100 bytes, the second 1, 2 or 4
       cycles after the first. The first is taken d cycles before the
       flow's tick, for every d from 40 down to -16, at K = 1 and K = 4,
       which gives 342 pairs, each with the engine idle before it. The
       latency from the first doorbell's handshake to the flow's first
       grant on ``gr_tvalid`` is judged against 24 cycles, and the test
       prints it by K, gap and d. The grants must carry exactly the 200
       bytes, both in the scoreboard and in the model's unsent bytes. The
       test fails if fewer pairs than planned were judged
   * - ``cc_latency_runs``
     - One flow alone at ``PERIOD`` 10, MSS 256 to 2,000 and its tokens at
       ``BURST``, takes n = 2 to 8 doorbells of 1 to 64 bytes and a run of
       64, offered s = 1 to 8 cycles apart, the first d cycles before its
       tick for every d from 12 down to -8, one run a period after
       ``FLOW_STATUS`` shows it idle, at K = 1 to 4 in fixed-rate mode and
       K = 1 and 4 in DCQCN mode (8,064 runs). Then, at K = 1 and 4, single
       doorbells and runs of six two cycles apart start 6 down to -5 cycles
       before the tick slot of a disabled flow, each in every period of 129,
       so that it meets that flow's age refresh. Each latency is judged
       against 24 cycles, and the test prints the worst by n and K with its
       s and d. It fails if a planned run was not judged, and runs with
       ``+max_cycles=14000000``
   * - ``cc_latency_behind_pass``
     - One flow alone at ``PERIOD`` 12, MSS 256 to 2,000 and its tokens at
       ``BURST``, at K = 1 to 4 in fixed-rate and DCQCN mode, takes a
       doorbell while a pass of its own flow is in flight near its tick.
       The pass comes from a first doorbell taken d cycles before the tick,
       for every d from 16 down to 6, followed by a second g = 1 to 6 cycles
       later, or from a read of ``STATE_UNSENT`` or ``FLOW_STATUS`` set up d
       cycles before the tick, with a doorbell taken c = -1 to 4 cycles
       after the setup. Doorbells are 1 to 64 bytes, so every grant takes
       all unsent bytes. Each doorbell's latency runs from its own handshake
       to the first grant on ``gr_tvalid`` that carries its first byte,
       which for the second doorbell of a pair is found by ``SEQUENCE``.
       One sample a period gives 1,584 samples, each judged against 24
       cycles, and the test prints the worst by K, mode and kind with its
       g or c and d. It fails if a planned sample was not judged, and runs
       with ``+max_cycles=8000000``
   * - ``cc_doorbell_runs_overflow``
     - Runs of 2 to 9 doorbells of one held flow, 1 to 3 cycles apart and
       most of them 1 to 7 cycles before its tick, bring its unsent bytes
       exactly to 2^32 - 1, one byte past it or well past it at the first,
       a middle or the last doorbell, from a backlog near the top or a small
       one, often with a smaller doorbell that fits after the dropped one.
       Ten fixed runs have sums that wrap 32 or 33 bits, or mix a drop of
       zero bytes with overflow drops. After each run ``CNT_DOORBELLS``,
       ``CNT_DOORBELL_DROPS``, ``IRQ_STATUS``, ``irq``, ``STATE_UNSENT``
       and ``STATE_SEQUENCE`` must match the doorbells applied in order, and
       the flow then grants from its new backlog. The test fails if a kind,
       position or run length was never taken before the tick, or if no run
       filled the doorbell queue
   * - ``cc_doorbell_runs_mixed``
     - Runs of three flows interleaved with doorbells of two others in 11
       patterns (``AABAA``, ``ABAB``, ``AAAAAA`` and others), before and
       away from the run flow's tick under random backpressure, half of them
       with doorbells small enough that each grant's ``LENGTH`` shows the
       doorbells it saw. Then runs cut by a disable completing from 1 cycle
       before to 2 cycles after a doorbell and followed by an enable, reads
       of ``STATE_UNSENT``, ``STATE_SEQUENCE`` and ``FLOW_STATUS`` of a held
       flow set up inside its run, and overflow runs of a held flow mixed
       with other flows' doorbells. The counters, the interrupt and the
       flows' state are read after each cut and overflow run and every 11
       interleaved runs
   * - ``cc_doorbell_runs_busy``
     - A held flow takes 1 to 8 doorbells one cycle apart, away from its
       tick and 3 cycles before it, and is disabled as the last one is due
       or right after it is taken. No ``FLOW_STATUS`` read set up more than
       32 cycles after both the disable and the window D after the last
       doorbell may show ``BUSY``
   * - ``cc_doorbell_runs_order``
     - A ready fixed-rate flow with MSS 1,500 takes two doorbells 1 to 3
       cycles apart, away from its tick and with the second 1 cycle before
       it. The first is 100 bytes or 2,129 bytes, and a read of
       ``STATE_UNSENT`` is set up from 1 cycle before to 4 cycles after it,
       or there is no read. The read and the grants must show the second
       doorbell applied before every grant with a ``TIME`` of its take plus
       8 or later
   * - ``cc_doorbell_runs_split``
     - Doorbells of one flow that the engine can apply in separate passes,
       in three cases. First, a fixed-rate flow with K = 1, MSS 1,024 and 16
       bytes a cycle, with ``BURST`` at 64, holds 0xFFFF_F000 unsent bytes
       and takes A and B from 9 to 5 cycles before its tick, B 1 or 2
       cycles after A. A and B are 0x800 and 0x9F4, or one of three other
       pairs whose sum overflows while B alone fits after one grant. The
       flow's bucket is empty until a cycle from B's take plus 8 to 10
       cycles after the tick, so every grant must follow B, which must then
       be dropped. Second, a fixed-rate flow with MSS 1,500 takes A of 2,129
       bytes, a doorbell of another flow and B of 1,323 bytes, 1 to 3 cycles
       apart, away from its tick and with B 1 or 3 cycles before it. A read
       of ``STATE_UNSENT`` is set up from 1 cycle before to 10 cycles after
       A, or there is no read. A read that shows a grant with a ``TIME`` of
       B's take plus 8 or later but not B fails. Third, a held flow 3,000
       bytes below the top takes 4 to 8 doorbells one cycle apart, chosen
       so that every tail of the run overflows, some with another flow's
       doorbells between them. The run is taken away from the tick and 3
       cycles before it, and the flow is disabled as the last doorbell is
       due or after it. ``BUSY`` is judged
       as in ``cc_doorbell_runs_busy``, polled from the disable and with a
       first read set up just past the bound, the second way also for eight
       overflowing doorbells with the first 3 to 36 cycles before the tick
       at K = 1 and 4. The cases check ``CNT_DOORBELL_DROPS``,
       ``IRQ_STATUS``, ``STATE_UNSENT`` and each grant's ``LENGTH`` and
       ``SEQUENCE``. The test requires that some read before the tick
       completes after the first grant's ``TIME``, and fails if a planned
       sample did not run
   * - ``cc_doorbell_window_split``
     - A fixed-rate flow with K = 1, MSS 1,024 and 8 bytes a cycle, with
       ``BURST`` at 64, is enabled afresh for every case and takes a base
       doorbell that is granted one MSS at once. The bucket is then 960
       bytes short until a cycle E, which is placed from B's take plus 8 to
       plus 16. Doorbells A and B of the flow follow, A from 12 to 1 cycles
       before its tick. In the first case the flow is alone, the base leaves
       4,294,963,200 bytes unsent, A is 3,000 bytes and B is 1,500 bytes 1
       to 4 cycles after A (432 cases). B must be dropped, so
       ``CNT_DOORBELL_DROPS``, ``IRQ_STATUS.DOORBELL_DROP`` and
       ``STATE_UNSENT`` read after the next grant are checked. In the second
       case the base leaves 10,240 bytes, A is 2,000 bytes, a doorbell of
       100 bytes of another flow is taken 1 cycle after A and B of 1,100
       bytes 2 or 3 cycles after A (216 cases). ``STATE_UNSENT`` is read
       back to back from B's take plus 1 until a read set up after the first
       grant has completed. Each read must show the base, A, A and B, or A
       and B less the grants whose ``TIME`` allows it, never going back, and
       the state after the flow is disabled must match the grants. A case is
       placed again when the base grant's ``TIME`` or a doorbell's take
       misses its cycle, and the test fails if a planned case was not run.
       It runs with ``+max_cycles=3000000``
   * - ``cc_doorbell_runs_window``
     - First the near-top case of ``cc_doorbell_runs_split``. Then doorbells
       V, W, A and B of one flow near 2^32 taken one cycle apart away from
       every tick, with B of 0x2600, 0x2800 and 0x29FF bytes, which must be
       dropped although it would fit after a grant of an earlier pass; the
       drop count, ``IRQ_STATUS``, ``STATE_UNSENT`` and each grant's
       ``LENGTH`` are checked. Last, a flow with K = 1 owes its bucket until
       1, 4 or 8 cycles after its tick with 100 bytes unsent, and takes A of
       1 or 500 bytes in the tick's cycle, behind G of another flow taken in
       the cycle before. A read of the other flow's state is set up from 3
       cycles before to 2 after the tick, so that in half of the 36 samples
       it holds G at the queue's head through the refresh pass. Every grant
       of the flow with a ``TIME`` of A's take plus 8 or later must carry A
   * - ``cc_doorbell_overflow_stream``
     - One flow alone, at K = 1 and K = 4, with 3,001 bytes below 2^32
       unsent, takes a doorbell whenever ``db_tready`` is high for 2,400
       cycles, of 1,000 bytes and of mixed sizes. The flow must be granted
       at least once every eight cycles on average and in every 512-cycle
       block. A replay of the flow's doorbells and grants in every order
       that the interface allows must match ``CNT_DOORBELL_DROPS`` and
       ``STATE_UNSENT``, and with mixed sizes some doorbell must fit right
       after a larger one was dropped
   * - ``cc_latency_runs_overflow``
     - One flow alone with unsent bytes at zero and its bucket at
       ``BURST``, MSS 1,024, K = 1 to 4 in both modes, takes A of 2^32 - 100
       bytes at every offset from 12 cycles before to 8 after its tick and
       B of 200 bytes 1 to 4 cycles after A (672 samples), and Z, A, B and
       C of 64, 2^32 - 200, 100 and 150 bytes one cycle apart away from the
       tick (24 samples). A's first grant must come within 24 cycles, and
       the drops and final state must match an order the window allows. It
       runs with ``+max_cycles=4000000``
   * - ``cc_doorbell_queue_corners``
     - Directed cases of the intake queue: a full queue ``f g f f`` with a
       doorbell offered in the cycle f's head is taken, the heads of two
       flows taken back to back each with doorbells of its flow behind
       another flow's, a doorbell of f taken in the cycle f's head is taken
       (it must be applied in order by a later pass), a disable of f with
       its doorbells behind another flow's and ``FLOW_STATUS`` polled
       against the 32-cycle bound, and a reset with doorbells of several
       flows queued (57 runs). Order, unsent bytes, drops, ``IRQ_STATUS``,
       ``BUSY`` and the grants are checked
   * - ``cc_doorbell_credit_share``
     - A probe. Sixteen fixed-rate flows with MSS 64 keep a backlog while
       ``gr_tready`` is high one cycle in four, and flow 7 takes a 64-byte
       doorbell every five to seven cycles between the others' doorbells,
       for 20,000 cycles. The test requires round-robin order, that is no
       other flow granted twice between two grants of a flow that stays
       ready, and prints each flow's grants, gaps and shares, then repeats
       with ``gr_tready`` always high. It fails and is listed (see Known
       issues)
   * - ``cc_doorbell_runs_random_1`` and ``_2``
     - Two rounds each. A round draws the global parameters with
       ``RATE_MIN`` from 1 to 16, 4 to 8 flows with any K, MSS, mode and
       maximum, and a held flow near the top of its unsent bytes. Bursts of
       2 to 8 doorbells of one flow, 1 to 3 cycles apart and about a third
       of them just before the flow's tick, run beside feedback storms,
       changing backpressure, reads, parameter changes, refused writes, and
       disables and enables, some aimed inside a burst, until 1,800
       doorbells a round. Each round drains and checks every counter and the
       state of its flows. The test fails if a burst length, a burst before
       a tick or one that filled the doorbell queue, a burst cut by a
       disable, or an overflow, a fit after a drop and the top on the held
       flow never occurred
   * - ``cc_doorbell_interleaved``
     - Four rounds of 3, 4, 6 and 5 flows, drawn before any traffic, with
       any K, both modes, MSS from 64 to 9,216, and rates that need at most
       one grant every eight cycles a flow and 0.35 a cycle together. In
       DCQCN mode M is a multiple of K, so the coupled limit leaves no
       headroom and Rc stays at the share. The round's doorbells are
       interleaved flow by flow (``f g f g``, ``f g h``, every flow in turn,
       or at random with no flow twice in a row) with ``db_tvalid`` held
       high, at sizes below, at and above the MSS, in segments of 2,000 to
       8,000 cycles with pauses of 100 to 3,000 cycles. Every flow keeps a
       backlog meanwhile, and the test fails if one runs short. Each path's
       bytes over 100,000 cycles from its first grant must reach 99% of Rc x
       I x 2^-12 and stay below the pacing bound, which is also checked
       grant by grant in DCQCN mode. Rc is then read back. Forty bursts of
       8 to 40 interleaved doorbells follow, half of them drained before the
       next. ``BURST`` is 16,384, 4,096, 65,535 and 1,024 and ``PERIOD`` 12,
       12, 11 and 10 in the four rounds. Throughout, each grant's ``TIME``
       must lie within 24 x N cycles of the cycle from which its flow was
       ready, with N the round's flows. The flow counts as ready once a
       doorbell with bytes beyond those granted was taken 8 cycles before,
       a path has tokens by the testbench's own count and its previous
       grant is decided. A flow that shows no grant 7 cycles past that
       bound fails the test. The test prints each flow's doorbells, grants,
       mean and worst wait and window shares
   * - ``cc_random_1`` to ``_4``
     - Three rounds each. A round draws the global parameters and 4 to 16
       flows with any K, MSS, mode and maximum, and runs doorbells of random
       sizes, doorbells a few cycles after a grant of their flow, storms of
       CNP, LOSS, TIMEOUT and kind 0 (some aimed just before a tick),
       changing backpressure, refused writes, parameter changes, state
       reads, and disables and enables. One round, drawn from the seed, is
       cut by reset under traffic with a doorbell and a read in cycle 0.
       The others drain with fast recovery and disable their flows
   * - ``cc_perf_many``, ``cc_perf_one``, ``cc_perf_pacing``,
       ``cc_latency``
     - See Performance

Cases of the design review
==========================

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Tests
   * - One flow alone must still get a grant every eight cycles, although
       its row cannot be read again until its previous pass is written back
     - ``cc_perf_one``, ``cc_perf_pacing`` (two flows at 0.12 grants a
       cycle)
   * - A grant pass and a tick of the same flow must not overlap, and no
       grant may carry the ``TIME`` of its flow's tick
     - Every test (grant order check), ``cc_feedback_timing``,
       ``cc_rate_table``, ``cc_random_*``
   * - A doorbell taken while a grant attempt of its flow is in flight may
       be applied before or after it, and the model must tell which from the
       grant's length
     - ``cc_doorbell_window``, ``cc_random_*``
   * - A path back at ``RATE_MIN`` takes the sum of Rc above the flow's
       maximum, and the headroom must then count as zero without lowering a
       rate
     - ``cc_coupled_limit``, ``cc_random_*``
   * - A TIMEOUT recorded before a disable must not take the path down at
       a tick after the flow is enabled again
     - ``cc_disable_timeout``

Performance
===========

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Target
     - Limit
     - Test
   * - Grant rate with sixteen ready fixed-rate flows at the top rate, MSS
       64, a doorbell and a feedback every eight cycles
     - at least one grant every two cycles
     - ``cc_perf_many``
   * - Grant rate of one flow alone, MSS 64, K = 4 and K = 1
     - at least one grant every eight cycles
     - ``cc_perf_one``
   * - Bytes granted on each path of 64 fixed-rate flows with four paths
       over 100,000 cycles
     - at least 99% of Rc x I x 2^-12, and below the pacing bound
     - ``cc_perf_pacing``
   * - Doorbell taken to its first grant on ``gr_tvalid``, engine idle,
       tokens available, at every offset from the flow's own tick
     - at most 24 cycles
     - ``cc_latency``, ``cc_latency_pair``, ``cc_latency_runs``,
       ``cc_latency_behind_pass``

``cc_perf_many`` counts the grants whose ``TIME`` lies in a window of 8,000
cycles and requires every flow to hold unsent bytes at its end.
``cc_perf_one`` gives the flow 2,000 segments before the window, so that no
doorbell pass of the flow takes one of its slots while it is measured, and
counts the same way at ``PERIOD`` 12, so two of its ticks fall in the window.
``cc_perf_pacing`` gives two flows MSS 2,048 and 0.12 grants a cycle and the
others MSS 1,024 to 9,216 and 0.0005 to 0.004 grants a cycle, checks that
their sum stays below 0.5, and keeps every flow's unsent bytes above two
segments and above what it sends in 300 cycles, with doorbells of twice
that. Each doorbell pass takes a slot of its flow, so the doorbells are kept
rare. Each path's window of 100,000 cycles opens at its first grant after
the measurement starts. A window that opens at an arbitrary cycle can find
the path up to one MSS in debt, which on the slowest paths (about 13 grants
in the window) is several percent of the total. ``cc_latency`` first takes
40 doorbells of up to one MSS on eight idle flows, none within 32 cycles of
its flow's tick, 150 cycles apart. It then sweeps the doorbell's offset d
from its flow's tick (d cycles before the tick, negative after it) with one
flow enabled and every other flow disabled, at ``PERIOD`` 12, MSS 64 and the
top rate. This is done for K = 1 to 4 in fixed-rate mode and K = 4 in DCQCN
mode. Each sweep fills the tokens to ``BURST`` and then takes one doorbell
of 1 to 64 bytes at every offset from 4,031 down to -64, which covers every
cycle of the period once. A doorbell is sent only when the previous grant
has left and the flow has been quiet for 32 cycles. The offset is taken from
the cycle of the handshake. Every offset is judged against 24 cycles, and
the test prints a table of the latency by offset and the worst of each
sweep. It fails if a sweep leaves an offset unmet or if fewer than 4,096
doorbells a sweep were judged. Each test prints its figures and fails on a
miss.

The figures below come from the last run of these tests in the simulator
and in Verilator. The two runs draw their random numbers differently, so
their stimulus differs where a test draws it.

.. list-table::
   :header-rows: 1
   :widths: 34 18 36 12

   * - Measure
     - Limit
     - Result
     - Make target
   * - Grant rate, sixteen flows (``cc_perf_many``)
     - 0.5 a cycle
     - 0.922 a cycle (7,379 grants in 8,000 cycles) in both
     - ``make test``
   * - Grant rate, one flow (``cc_perf_one``)
     - one every 8 cycles
     - one every 7.07 cycles at K = 4 and 7.02 cycles at K = 1 (1,131 and
       1,140 grants in 8,000 cycles), in both
     - ``make test``
   * - Pacing, share of Rc x I x 2^-12 (``cc_perf_pacing``)
     - at least 0.99
     - lowest path 1.0000 (simulator) and 1.0003 (Verilator)
     - ``make test``
   * - Pacing bound (``cc_perf_pacing``)
     - never reached
     - least room 95 bytes (simulator) and 116 bytes (Verilator)
     - ``make test``
   * - Grant latency (``cc_latency``)
     - at most 24 cycles
     - 22 cycles in both, at K = 4 with the doorbell taken 7 cycles before
       the tick, over 20,480 doorbells of the sweeps (19, 20, 21 and 22
       cycles for K = 1 to 4). A doorbell taken d cycles before the tick
       waits K + 11 + d cycles for d from 7 down to the tick's refresh
       slot, and 12 cycles at most when it just misses that slot. The 40
       doorbells away from the tick reach 7 cycles.
     - ``make test``
   * - Grant latency, two doorbells of one flow (``cc_latency_pair``)
     - at most 24 cycles
     - 22 cycles in both, at K = 4 and d = 7 for every gap (19 cycles at
       K = 1), over 342 pairs
     - ``make test``
   * - Grant latency, runs of doorbells of one flow (``cc_latency_runs``)
     - at most 24 cycles
     - 22 cycles in both, at K = 4 and d = 7 for every count and gap (19,
       20 and 21 cycles at K = 1 to 3), over 8,064 runs. Beside a disabled
       flow's age refresh 10 cycles at most
     - ``make test``
   * - Grant latency, a doorbell behind a pass of its own flow
       (``cc_latency_behind_pass``)
     - at most 24 cycles
     - Fails in both, with the same figures: K + 24 cycles for the second
       doorbell of a pair, K + 25 behind a register read, so 28 and 29
       cycles at K = 4 (see Known issues)
     - ``make test``

Cover points
============

Each point below is a ``cover property`` with exactly this name in a bound
checker of ``rtl/cc/chk``.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Point
     - What it shows
     - Tests
   * - ``c_tick_timeout``
     - A tick takes an up path with a TIMEOUT recorded down
     - ``cc_errors``, ``cc_last_path``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_tick_hold``
     - A tick counts down the hold of a path that is down and stays down
     - ``cc_coupled_limit``, ``cc_last_path``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_tick_come_back``
     - A tick brings a path back up at the end of its hold-down
     - ``cc_coupled_limit``, ``cc_last_path``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_tick_loss``
     - A tick makes a cut after a LOSS in DCQCN mode
     - ``cc_feedback_timing``, ``cc_rate_table``, ``cc_reset_traffic``,
       ``cc_random_*``
   * - ``c_tick_cnp``
     - A tick makes a cut after a CNP in DCQCN mode
     - ``cc_feedback_timing``, ``cc_increase``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_tick_quiet``
     - A tick takes the quiet step in DCQCN mode
     - ``cc_coupled_limit``, ``cc_increase``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_tick_fixed``
     - A tick leaves a path of a fixed-rate flow unchanged
     - ``cc_last_path``, ``cc_perf_pacing``, ``cc_rate_table``,
       ``cc_random_*``
   * - ``c_increase_fast``
     - An increase step in fast recovery
     - ``cc_increase``, ``cc_rate_table``, ``cc_disable_timeout``,
       ``cc_random_*``
   * - ``c_increase_additive``
     - An additive increase step
     - ``cc_coupled_limit``, ``cc_increase``, ``cc_feedback_timing``,
       ``cc_random_*``
   * - ``c_increase_hyper``
     - A hyper increase step
     - ``cc_increase``, ``cc_random_*``
   * - ``c_limit_binding``
     - The coupled limit lowers an increase
     - ``cc_coupled_limit``, ``cc_last_path``, ``cc_paths_mss``,
       ``cc_random_*``
   * - ``c_limit_negative_headroom``
     - The sum of the up paths' Rc lies above the maximum at a step
     - ``cc_coupled_limit``, ``cc_random_1``, ``cc_random_2``,
       ``cc_random_4``
   * - ``c_grant_paths_1``
     - A grant of a flow with K = 1
     - ``cc_paths_mss``, ``cc_perf_one``, ``cc_disable_queued``,
       ``cc_random_*``
   * - ``c_grant_paths_4``
     - A grant of a flow with K = 4
     - ``cc_paths_mss``, ``cc_perf_pacing``, ``cc_disable_queued``,
       ``cc_random_*``
   * - ``c_grant_mss_64``
     - A grant of a flow with MSS 64
     - ``cc_paths_mss``, ``cc_perf_many``, ``cc_errors``,
       ``cc_random_*``
   * - ``c_grant_mss_9216``
     - A grant of a flow with MSS 9,216
     - ``cc_paths_mss``, ``cc_perf_pacing``, ``cc_slow_pacing``,
       ``cc_random_*``
   * - ``c_tokens_at_cap``
     - A refill clipped by the burst size
     - ``cc_latency``, ``cc_paths_mss``, ``cc_perf_pacing``,
       ``cc_random_*``
   * - ``c_tokens_negative``
     - A grant leaves its path's tokens below zero
     - ``cc_doorbell_window``, ``cc_perf_pacing``, ``cc_smoke``,
       ``cc_random_*``
   * - ``c_no_path_up``
     - A flow is left with no path up
     - ``cc_last_path``, ``cc_feedback_timing``, ``cc_reset_traffic``,
       ``cc_random_*``
   * - ``c_doorbell_grant``
     - A doorbell's own pass decides a grant
     - ``cc_latency``, ``cc_smoke``, ``cc_coupled_limit``,
       ``cc_random_*``
   * - ``c_refresh_doorbell_grant``
     - A tick's refresh pass applies a doorbell of its flow and decides a
       grant
     - ``cc_latency``, ``cc_latency_pair``, ``cc_random_*``, ``cc_perf_many``
   * - ``c_overflow_drop``
     - A pass drops a doorbell because it would overflow the unsent bytes
     - ``cc_errors``, ``cc_doorbell_runs_*``
   * - ``c_feedback_applied_last``
     - Feedback taken at τ - 2 is applied by the tick at τ
     - ``cc_feedback_timing``, ``cc_random_*``
   * - ``c_feedback_deferred``
     - Feedback taken at τ - 1 is applied by the next tick
     - ``cc_feedback_timing``, ``cc_random_*``
   * - ``c_enable_clears_timeout``
     - An enable clears a TIMEOUT recorded before it
     - ``cc_disable_timeout``, ``cc_random_*``
   * - ``c_doorbell_queue_full``
     - The doorbell queue is full and ``db_tready`` is low
     - ``cc_queues``, ``cc_errors``, ``cc_paths_mss``, ``cc_random_*``
   * - ``c_run_popped``
     - A pass takes the head with a run of three, when all four entries of
       the queue are of its flow
     - ``cc_latency_runs``, ``cc_doorbell_runs_*``
   * - ``c_run_split_popped``
     - A pass takes a head whose run has a doorbell of another flow between
       two doorbells of the head's flow
     - ``cc_doorbell_runs_mixed``, ``cc_doorbell_runs_random_*``
   * - ``c_run_popped_with_push``
     - A head and its run leave the queue in the cycle in which a new
       doorbell is appended
     - ``cc_latency_runs``, ``cc_doorbell_runs_*``
   * - ``c_run_drops_several``
     - A pass drops two or more of its doorbells for overflow
     - ``cc_doorbell_runs_overflow``, ``cc_doorbell_runs_split``,
       ``cc_doorbell_runs_random_*``
   * - ``c_run_applied_after_drop``
     - A pass drops its head for overflow and applies a later doorbell of
       the run
     - ``cc_doorbell_runs_overflow``, ``cc_doorbell_runs_random_*``
   * - ``c_two_drops_one_cycle``
     - A drop at the intake and an overflow drop reach the counters in the
       same cycle
     - ``cc_errors``
   * - ``c_several_overflow_drops``
     - The registers take two or more overflow drops of one pass in one
       cycle
     - ``cc_doorbell_runs_overflow``, ``cc_doorbell_runs_split``,
       ``cc_doorbell_runs_random_*``
   * - ``c_doorbell_window_young``
     - A grant is pushed while a doorbell of its flow taken fewer than 8
       cycles before the grant's ``TIME`` is still queued, which the window
       allows
     - ``cc_doorbell_interleaved``, ``cc_doorbell_runs_window``,
       ``cc_random_*``
   * - ``c_disable_with_grants_queued``
     - A flow is disabled while grants of it wait in the grant FIFO
     - ``cc_disable_queued``, ``cc_random_*``
   * - ``c_grant_in_disable_window``
     - A grant with a ``TIME`` from c - 3 to c enters the grant FIFO after
       its flow's disable completed in cycle c
     - ``cc_disable_window``
   * - ``c_attempt_blocked_by_doorbell``
     - A grant attempt waits while a doorbell takes the pipeline slot
     - ``cc_perf_many``, ``cc_queues``, ``cc_doorbell_window``,
       ``cc_random_*``
   * - ``c_grant_fifo_full``
     - The grant FIFO is full
     - ``cc_disable_queued``, ``cc_queues``, ``cc_reset_traffic``,
       ``cc_random_*``
   * - ``c_doorbell_in_window``
     - A doorbell meets a grant of its flow within the window D
     - ``cc_doorbell_window``, ``cc_coupled_limit``,
       ``cc_disable_queued``, ``cc_random_*``
   * - ``c_reset_under_traffic``
     - Reset is asserted with doorbells queued or grants in the engine
     - ``cc_reset_traffic``, ``cc_random_1``, ``cc_random_2``,
       ``cc_random_3``
   * - ``c_doorbell_first_cycle``
     - A doorbell is taken in cycle 0 after reset
     - ``cc_reset``, ``cc_reset_traffic``, ``cc_random_*``
   * - ``c_apb_first_cycle``
     - An APB access has its setup phase in cycle 0 after reset
     - ``cc_reset``, ``cc_reset_traffic``, ``cc_coupled_limit``,
       ``cc_random_*``

The points are declared by the checkers of the engine. For the points of
doorbell runs and overflow drops (the five ``c_run_*`` points,
``c_overflow_drop``, ``c_two_drops_one_cycle`` and
``c_several_overflow_drops``) the last column names the tests that this
plan aims at them, and no coverage run of these checkers has counted them.
For every other point the last column names tests that hit it in a
Verilator run of every test of ``dv/cc/tests.txt`` with the checkers' cover
properties counted. Each of these points was hit, and every test that this
plan aimed at one of them hit it. The row of
``c_grant_in_disable_window`` comes from a later run of ``cc_disable_window``
alone, counted the same way. Because every test starts its first register
access in cycle 0, most tests also hit ``c_apb_first_cycle``.

The checkers declare five more points, which this plan does not aim at. In
the full run ``c_enable_of_enabled_refused`` was hit by ``cc_registers``
and ``cc_disable_queued``, ``c_param_write_during_tick`` by
``cc_param_writes`` and ``cc_random_*``, ``c_tick_flow_63`` and
``c_tick_period_wrap`` by most tests, and ``c_irq_set_and_clear`` by
``cc_errors``.

Known issues
============

* Outside ``cc_disable_window`` the testbench checks only through the model
  that the grants with a ``TIME`` of c - 4 or earlier leave after a disable
  completed in cycle c. ``cc_disable_window`` relies on the steady spacing
  of one flow's grants to tell a lost grant from one that was never due.
* Reserved bits are tested on the rates, ``BURST``, ``HOLD_TICKS`` and the
  flow registers. For ``PERIOD``, ``ALPHA_SHIFT``, ``RECOVERY_STEPS`` and
  ``BYTE_SHIFT`` only values that are out of range in any field width are
  written, so the reserved bits above their fields are not tested.
* ``cc_errors`` sweeps a clearing write of ``IRQ_STATUS`` against a
  doorbell drop and requires the bit to read set up to some offset and
  clear after it. The event follows its cause by a latency that the ports
  do not show, so the sweep cannot tell an event lost in the meeting cycle
  from a latency one cycle shorter. In the last run the bit stayed set for
  writes completing up to one cycle after the doorbell was taken.
* The time counter's wrap at 2^32 and the counters' wrap modulo 2^32 are not
  reached by any test.
* ``db_tready`` is not checked to depend on the engine's state alone.
* ``cc_latency`` judges one doorbell at each offset from the flow's tick,
  at ``PERIOD`` 12 only, and the latency depends on more than the offset.
  Away from the flow's own tick, some doorbells taken from one cycle before
  to two cycles after another flow's tick position waited 9 to 17 cycles,
  while others at the same position waited 6. The worst at an offset may
  therefore not be the one measured. The first 40 doorbells, on eight
  enabled flows, stay 32 cycles away from their flow's tick.
* The interface bounds the time at which a doorbell is applied only against
  the grants of its flow, while the model takes every doorbell as applied a
  window D after it is taken, also for ``STATE_UNSENT`` and ``BUSY``.
  Doorbells of one flow taken after a pass of the flow took the head wait
  for a later pass, and passes of one flow are about 7 cycles apart, so the
  last doorbell of a burst can be applied well after the window D.
  ``cc_doorbell_runs_random_*`` therefore read a flow's state and poll its
  ``BUSY`` only 80 cycles after its last doorbell, and
  ``cc_doorbell_runs_mixed`` polls ``BUSY`` 80 cycles after a disable and
  reads inside runs only of a held flow. ``cc_doorbell_runs_busy`` and
  ``cc_doorbell_runs_order`` cover what these leave out for runs of one
  flow alone.
* The testbench cannot see which doorbells one pass applies. A run counts as
  held when its first doorbell is taken 1 to 7 cycles before its flow's
  tick, which ``cc_latency`` shows to delay a doorbell past the tick, or
  when ``db_tready`` falls while it is presented.
* ``cc_latency_behind_pass`` fails in the simulator and in Verilator with
  the same figures (``make test``), and is listed in
  ``dv/known_failures.txt``. A doorbell taken while a pass of its own flow
  is in flight waits for the tick's refresh pass when that pass started 14
  or fewer cycles before the tick, from an earlier doorbell whose grant
  took all its bytes or from a read of ``STATE_UNSENT`` or ``FLOW_STATUS``.
  A doorbell taken e cycles before the tick then waits K + 11 + e cycles,
  as ``cc_latency`` measures for a doorbell taken 7 or fewer cycles before
  the tick, which is above 24 for e above 13 - K. The worst is K + 24
  cycles for the second doorbell of a pair taken 14 and 13 cycles before
  the tick, and K + 25 for a doorbell taken in the setup cycle of a read
  set up 14 cycles before the tick, so 28 and 29 cycles at K = 4. At K = 4
  the latency is above 24 for 10 of the 66 pairs and for 15 of the 66
  doorbells behind each kind of read, and at K = 1 for 1 and 3. The first
  doorbell of a pair stays within K + 18 cycles, and a pass that starts 15
  or 16 cycles before the tick leaves the later doorbell 6 to 13 cycles.
* The interface bounds a grant's wait only for an idle engine, so
  ``cc_doorbell_interleaved`` derives its wait bound from round-robin
  order. Each of the other N - 1 ready flows takes at most one turn ahead
  of a flow, and no turn may take longer than the 24-cycle grant latency. The pacing figure
  of 99% is given for 64 flows of four paths, and the test applies it to
  its own few flows. It does not judge it on a path whose ``BURST`` holds
  less than 24 cycles of Rc, because waits that the grant latency allows
  then lose tokens at the cap. The share of such paths is printed.
* ``cc_doorbell_credit_share`` fails in both simulators and is listed in
  ``dv/known_failures.txt``. A flow with a doorbell queued gets no grant
  attempt from the scheduler and is granted only from its doorbell passes,
  outside the round-robin order. With ``gr_tready`` high one cycle in four
  flow 7 was granted 243 times in 20,000 cycles in Verilator and 268 times
  in the simulator, against 300 to 343 for each of the other fifteen flows,
  with gaps of up to 324 cycles and up to 8 grants of one other flow between
  two of its own. With ``gr_tready``
  always high it took 2.2 times the others' mean. The interface gives no
  bound for a flow's share under backpressure, so no figure is missed, but
  the order is not round robin.
* ``a_grant_settled`` compares a grant with the settled bit that the
  pipeline itself uses, so it cannot fail against the RTL's own condition.
  ``a_doorbell_window`` and the tests named in What is tested where check
  the window independently.

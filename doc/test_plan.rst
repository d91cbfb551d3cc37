=========================
Fribourg-LLC test plan
=========================

The block is verified at three levels. The top-level testbench drives
``frb_top`` through both AXI5 ports, the memory port, the APB port and the two
stream ports. The slice testbench drives one slice through its crossbar,
memory-interface and register connections. Unit testbenches cover the ingress
with the order tracker, the op pool, the register block, the atomic lane ALU,
the sketch engine and the maintenance controller. Every test is
self-checking and is listed with its seed in a ``tests.txt`` next to its
testbench, and ``make test`` runs all of them.

How the testbenches work
========================

Top-level testbench
-------------------

Two AXI5 manager agents send random or directed bursts. They pass every
burst to the C reference model (``dv/model``) with the time of its address
handshake, and every R beat and B response is checked against the model when
it arrives. The model keeps, for each byte of each line, the values that the
writes so far could have left there. It records when each write was issued
and when its B came back, so a read byte passes only if it holds one of the
values that the ordering rules of *Fribourg-LLC interface*, section Ordering,
still allow. From the partition masks and the injected fill errors, the model
also classes every line visit as one that must fail, may fail or cannot fail,
and checks RRESP and BRESP against that class. At the end of each test every line that the model
has seen is read back through AXI and checked.

The agents also check the AXI rules that the model does not see. R beats of
one ID come in AR order, beats of different bursts interleave only at
line-visit boundaries, RLAST sits on the last beat, and no response arrives
for an ID with nothing outstanding.

The memory model is an AXI4 subordinate with a random latency per burst,
random backpressure on AW, W and AR, optional interleaving of R beats between
IDs, and a share of EXOKAY responses. A read or write of chosen lines can be
made to fail with SLVERR or DECERR. A failed read beat carries zero data. The
memory model reports an error for a request that is not one aligned line, a W
beat without full strobes or with a wrong WLAST, an ID reused while in use, a
second read or write of a line already in flight, and a read of a line whose
write-back has not had its B.

Protocol checkers in the testbench watch the port outputs. A response or
request must hold until it is taken, handshake outputs must never be unknown,
and every valid and ready output, ``irq`` and both ``tready`` outputs must be
low during reset.

Slice testbench
---------------

The slice testbench offers ops on the slice's five source inputs and plays
memory on the fill and write-back ports. Its reference is kept per line. A
read is checked once every write that could reach it has been acknowledged, and each byte must
come from the memory image or from a write that the read may see under source
order and acknowledgement order. A read that sees one byte of a write must
also see the write's other bytes, unless a later write may have replaced them.
When a line has no open ops its writes are folded into its image. At the end
of every test each touched set is evicted by 32 misses and memory is compared
with the reference line by line.

Every slice test also checks the following throughout:

* A fill is sent only for a line with an open read or partial write, so a
  full-line write never reads memory.
* A fill is never sent while a write-back of its line waits for its B, and a
  write-back is never sent while an older one of the same line waits.
* SLVERR is returned only after a failed fill of the line or while the op's
  partition mask is empty.
* At the end, the hit, miss, write-back, write-back error and fill error
  event pulses are checked against the number of ops and against what memory
  saw, and no write-back entry may be left busy.

Unit testbenches
----------------

``tb_ports`` works out every burst's beats, byte lanes and line visits from
the AXI address rules. A model of the slices checks each flit against the
expected visits and answers after a random delay, with optional error
responses. R beats and B responses are checked for data, order per ID,
RLAST and response code. ``tb_op_pool`` models the tag pipeline, the MSHRs
and the data stage around the op pool. It checks that each source reaches T2
in order, that a cancel drops the source's younger ops in T0 and T1, that
parked ops replay with their MSHR and fill-error flag, and that write data
comes back intact. Its rate tests stream two-flit ops from two sources, with
and without a third source of one-flit ops, into a data stage that takes an op
a cycle. They count the flits taken while every source still has ops to send
and fail below five flits in three cycles (``op_pool_pair_rate``) and two
flits a cycle (``op_pool_pair_rate_two``), with one flit allowed at the edges
of the window. ``tb_regs`` drives the register block through APB with
random event pulses and checks reset values, strobes, refusals, counters and
the interrupt.

``tb_alu`` drives the atomic lane ALU alone and compares every result word
with a C reference called over DPI. For AXI atomics the reference is the
model's own lane arithmetic (``frb_model_amo_alu``), and for sketch updates
the testbench's C file (``dv/unit/alu/alu_ref.c``) follows the table of
*Fribourg-LLC interface*, section Atomic and sketch arithmetic. Lane values
and operands are drawn mostly at the lane limits and next to them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Cases
   * - ``alu_examples``
     - The examples of the specification section, checked against the
       values printed there as well as against the reference
   * - ``alu_lanes``
     - Every lane width, add mode and op, every size from the lane width to
       8 bytes at every aligned offset, 200 draws each (45,000 cases)
   * - ``alu_sketch``
     - Sketch updates in every lane of every width and mode with increments
       at the lane limits, the example values and +/-65,535
   * - ``alu_sticky``
     - Lanes at a sticky limit under ADDs and sketch updates of both signs,
       and a saturated 16-bit lane beside a lane that keeps counting
   * - ``alu_random``
     - 60,000 ops with every field drawn on the test's seed

``tb_sketch`` drives the sketch engine's register window with the handshake of
the register block, stands in for the four slices (random backpressure,
acknowledgements after a random delay, in order) and for the maintenance
controller (one command at a time in arrival order, done after a set delay).
A reference class written from *Fribourg-LLC interface* computes the H3 hash,
the sign and the counter address of section Banks and rows for every accepted
digest, tracks the slot states, and predicts drops, swaps and EPOCH markers.
Every op on every slice channel is compared with it, every clear and retire
command is checked for its op, partition and line range, and a retire must
come only after all four markers of its slot are acknowledged. Drop,
``SLOT_READY`` and ``SLOT_IDLE`` pulses are counted against the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``sketch_regs``
     - Reset values, unmapped addresses, strobes, ``WORD`` stepping on every
       access, reserved words, K outside 6 to 12, wait states on RAM words,
       every ARM and RETIRE refusal, ``SKETCH_EPOCH`` written while enabled, a
       bank that ends exactly at 2^40
   * - ``sketch_modes``, ``sketch_modes_backpressure``
     - 42 epochs: count-min and count-sketch in every lane width with every K
       from 6 to 12, add modes in turn, back to back so digests meet every
       swap; the second run with slice backpressure, slow acknowledgements and
       gaps in the stream
   * - ``sketch_swap_wait``
     - A swap held with ``SWAP_WAIT`` while slot ``NEXT`` is IDLE, dropped when
       ``ENABLE`` is cleared, then a held swap released by arming the slot
   * - ``sketch_swap_clear``
     - Slow maintenance, so swaps wait for clears and retires run behind them
       while the new bank takes updates
   * - ``sketch_drops``
     - Digests while disabled, late digests, epochs across the 16-bit wrap
   * - ``sketch_rate``
     - No backpressure: one digest accepted every cycle over 2,000 cycles
   * - ``sketch_reset``
     - Reset in mid-stream, quiet outputs during reset, then slots armed with
       the seeds left in the RAM
   * - ``sketch_random``
     - Random geometry, late digests, backpressure and arming delays

``tb_maint`` stands in for the four slices around the maintenance controller.
Each slice model accepts ops under random backpressure, acknowledges them in
issue order after a random delay, answers some range ZEROs with SLVERR, and
drives write-back entries that rise and fall. The testbench issues commands
from the three engine channels and through the register window, and keeps
its own list of the lines or ways that each command must reach in each slice.
It checks that every one is issued exactly once to its slice and nothing
else, that commands start and complete in arrival order, that none completes
before its ops are acknowledged and before every entry busy at a slice's last
acknowledgement has gone idle, the done pulses, ``MAINT_STATUS`` and
``STATUS.MAINT_BUSY`` in every cycle, the refusals while busy, empty ranges,
commands written before ``top_mnt_en``, and a reset in mid-command.
``maint_rate`` measures the issue rate of a 4,096-line range with the slices
always ready.

Bound checkers
--------------

The checkers in ``rtl/chk`` are bound in every testbench that contains
their unit. They cover, among others, one MSHR per
line, one way per line, victims inside the allowed ways, no fill read while
the write-back buffer holds the line, no op taken during the reset walk, no
cancelled replay, stable requests at the memory port and quiet outputs during
reset and the walk. The atomic lane ALU is combinational, so its checker
uses six deferred immediate assertions: bytes outside the op unchanged, sticky
lanes kept, saturating adds moving only toward the addend's sign, and max
results that equal one input and lower nothing.

``frb_sketch_chk`` adds 14 assertion statements for the sketch engine, some
repeated for each slice or slot. They hold flits and maintenance commands
stable until taken, keep row r in slice r, allow one command an origin, send
no update of a bank after its EPOCH marker until the slot is armed again, hand
over a retire only after every marker of its slot is acknowledged, keep
``dig_tready`` low before the walk ends and while a swap waits, and let only a
``SLOT_DATA`` read wait.

Start state, watchdogs and verdict
----------------------------------

Every test runs twice, in the simulator and in Verilator, with assertions on.
Both start the design's flops and memories from random values drawn from the
test's seed, so no test depends on a zero start state. The top-level and
slice testbenches also give reset a falling edge before the first clock edge.
The seed is fixed in the test list, so a failing run can be repeated.

Each testbench has a cycle watchdog. The top level stops a test after 20,000
cycles with transactions open and no response, after 400,000 cycles in all,
or once it has counted more than 20 errors. The slice testbench stops after
20,000 cycles without progress with ops open, or at 2,000,000 cycles. ``tb_ports`` has a stall
limit of 20,000 cycles and ``tb_op_pool`` a limit of 100,000 cycles. The
runner also fails a run that exceeds its wall-clock limit (900 s by default).
A run passes only when it exits with status 0, prints ``TEST PASSED`` and
prints no error line.

Tests listed in ``dv/known_failures.txt`` are reported as expected failures
and do not fail ``make test``. A listed test that passes is reported so that
it can be taken off the list.

Deliberate test bugs
--------------------

``make mutants`` applies each of the 30 deliberate test bugs in
``dv/mutants/mutants.tsv`` to a copy of ``rtl/`` and runs the test named in
its row. A bug counts as killed only when the testbench reports an error.
A build error or a wall-clock time-out is not a kill. The last run of
``make mutants`` killed 29, and row 13 survived. It is waived with its reason
in ``dv/mutants/waivers.txt``.

Status
======

The status column of the tables below gives the result of the last full
``make test`` run of this build. All 164 runs of the 82 listed tests were
made, and 158 passed. The six failures are the three known failures below, in
each simulator.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Known failure
     - Reason
   * - ``top_atomic``
     - The atomic unit is not built, so AXI atomics complete with SLVERR.
   * - ``top_streams``
     - The sketch and stash engines are not built, so ``dig_tready`` and
       ``stash_tready`` stay low.
   * - ``top_fill_bandwidth``
     - The 256-bit memory read channel caps fills at 12.8 GB/s, below the
       16 GB/s that the MSHRs are required to cover. The test measured
       12.44 GB/s (``make test``).

``top_atomic_unbuilt`` and ``top_streams_unbuilt`` run the same stimulus as
``top_atomic`` and ``top_streams`` and check the behaviour of this build
instead (SLVERR with no change, and ``tready`` held low). They pass.

AXI ports and ordering
======================

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Every burst type, length and size, narrow and unaligned beats, stray
       strobes, W before AW, both ports, 256 IDs
     - ``top_random_1``, ``top_random_2``, ``top_random_3``,
       ``top_random_small``
     - Every R byte and response against the model, per-ID order, visit
       interleave, final read-back
     - passes
   * - Four lines hammered from both ports, IDs 0 to 3, 16 outstanding a port
     - ``top_hammer_1``, ``top_hammer_2``
     - As above, under heavy same-line contention
     - passes
   * - Split into line visits and routing to slices
     - ``ports_random``, ``ports_random_backpressure``,
       ``ports_random_full_rate``, ``ports_random_slow_slices``
     - Each flit against the visits computed from the AXI rules, right
       slice, R and B data, order per ID, RLAST
     - passes
   * - Directed shapes: WRAP revisit, narrow, unaligned, FIXED, 4 KiB
       crossing, address wrap at 2^40, locked, refused bursts and atomic
       encodings
     - ``ports_directed``, ``ports_directed_backpressure``
     - Visits, data and responses as above
     - passes
   * - WRAP bursts that leave a line and return to it
     - ``top_wrap_revisit``
     - Every WRAP length and size of at least 128 bytes from several start
       beats, then random traffic with 60% WRAP, against the model
     - passes
   * - Illegal bursts refused whole, INCR across 4 KiB performed on
       consecutive addresses
     - ``top_illegal_burst``
     - Burst type 3, WRAP of three beats, unaligned WRAP and size 6 answer
       SLVERR on every beat or on B and change nothing
     - passes
   * - Exclusive accesses
     - ``top_exclusive``
     - Performed as normal accesses and answered OKAY, never EXOKAY
     - passes
   * - Atomics while the atomic unit is not built
     - ``top_atomic_unbuilt``
     - SLVERR on B and R, W beats consumed, no change
     - passes
   * - Ingress and tracker delay
     - ``ports_latency``
     - One cycle from AR handshake to read flit, one cycle from slice
       response to RVALID
     - passes
   * - Outstanding limits of 32 read visits and 16 write bursts a port
     - ``ports_outstanding``
     - Backpressure on AR and AW at the limits
     - planned

Slice hits
==========

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Reads, full and partial writes on a few lines
     - ``slice_smoke``, ``top_smoke``
     - Read data against the expected line values (slice) or the model
       (top level), OKAY responses
     - passes
   * - Hit and miss counts
     - ``top_hit_miss``
     - ``CNT_MISS`` and ``CNT_HIT`` exact after cold and warm passes, each
       line read from memory once
     - passes
   * - Hits to other lines of a set while a fill is held
     - ``slice_hit_refill``
     - Hits complete within 2,000 cycles, ops on the pending line wait for
       their fill
     - passes
   * - Hits while every MSHR or every write-back entry is busy
     - ``slice_mshr_full``, ``slice_wbb_full``
     - Hits from the other source complete within 2,000 cycles
     - passes
   * - Random reads and writes from two sources, from all five, with heavy
       backpressure and at full size (512 sets)
     - ``slice_random``, ``slice_random_all_src``,
       ``slice_random_backpress``, ``slice_random_512``
     - Reference checks of every read, memory after the flush, event counts
     - passes

Misses, merging and replay
==========================

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Reads and writes parked on one pending line
     - ``slice_parked_writes``
     - One fill for six ops, none answered before the fill, the two writes of
       one source applied in order
     - passes
   * - Second read of a line just made pending
     - ``slice_pm_p9``
     - One fill, both reads return the filled line
     - passes
   * - Two misses in one set of a two-way partition with one way pending
     - ``slice_two_way_pending``, ``top_two_miss_set``, ``slice_pm_p147``
     - The second miss takes the free way, the third waits, no two fills in
       flight for a one-way partition, data of each line
     - passes
   * - Every MSHR busy
     - ``slice_mshr_full``, ``slice_pm_m2``
     - 16 fills in flight and never more, the extra miss waits and is sent
       only after an MSHR frees
     - passes
   * - Op pool full
     - ``slice_pool_full``
     - 24 ops taken, the pool's size, while every fill is held
     - passes
   * - Cancel and source blocking
     - ``slice_pm_p3``, ``slice_pm_p12``, ``op_pool_holds``,
       ``op_pool_replay_bursts``, ``op_pool_bubbles``, ``op_pool_random``
     - A blocked source's younger hit waits for the re-issue, a source is
       not left blocked, T2 sees each source in order
     - passes
   * - Ops arriving around the last replay
     - ``slice_pm_p2``, ``slice_pm_p5``
     - One fill per line, late reads get the filled data, a miss after the
       last replay completes within 300 cycles
     - passes
   * - Misses beside hits from the other port
     - ``top_retry_block``
     - Data and progress only. The time port 1 takes for its hits is printed
       and not judged.
     - passes
   * - Full-line write miss without a memory read
     - ``slice_wb_order`` and every slice test
     - No fill for a full-line write
     - passes

Evictions and write-back
========================

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Writes and reads to a dirty set while misses evict it
     - ``slice_write_evict``
     - Reference checks and memory after the flush
     - passes
   * - Two write-backs of one line with memory answering out of order
     - ``slice_wb_order``, ``top_wb_order``
     - The second AW waits for the first B, a later partial write waits for
       both, read-back data is the newest
     - passes
   * - Fill of a line whose write-back waits for its B
     - ``slice_pm_m1``
     - No fill for 200 cycles while the B is held, the read returns the
       written data
     - passes
   * - Every write-back entry busy
     - ``slice_wbb_full``
     - Eight write-backs open and never more
     - passes
   * - Dirty victim with a short-latency fill
     - ``slice_random_short_lat``, ``top_short_latency_1``,
       ``top_short_latency_2``
     - Reference and model checks with memory latency down to one cycle and
       eviction-heavy traffic
     - passes
   * - Evictions with slow memory and changing masks
     - ``top_random_evict_1``, ``top_random_evict_2``,
       ``top_random_evict_3``
     - Model checks and final read-back with latency 20 to 150 cycles
     - passes

Partitions
==========

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - A partition never evicts another partition's ways
     - ``top_evict_small_part``, ``slice_part_isolate``,
       ``slice_two_way_pending``
     - The other partition's lines are not read from memory again. The top
       level also checks that they are not written back.
     - passes
   * - Mask narrowed while the partition holds lines in the removed ways
     - ``top_mask_narrow``, ``slice_mask_narrow``
     - The live lines hit with no memory read. After four new lines, at most
       two of the eight live lines have left.
     - passes
   * - Masks changed under traffic
     - ``top_random_evict_1`` to ``_3``, ``slice_random_mask``
     - Model and reference checks with a new mask every few hundred cycles
     - passes
   * - Empty mask
     - ``top_empty_mask``, ``slice_empty_mask``
     - Misses fail with SLVERR and read no memory, hits answer OKAY, a burst
       fails only its missing visits, ``CNT_MISS`` counts the failed and
       cold visits
     - passes

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Failed fill with parked reads and writes
     - ``slice_fill_err``, ``top_mem_read_error``
     - Every parked op answers SLVERR and changes nothing, the next read
       misses again and returns memory's data with OKAY
     - passes
   * - Fill errors under random traffic
     - ``slice_random_err``
     - SLVERR only after a failed fill or with an empty mask, every OKAY read
       checked, so an error beat's random data returned as OKAY fails
     - passes
   * - Failed write-back
     - ``slice_wb_err``, ``top_mem_write_error``
     - The data is lost, ``CNT_WB_ERR`` and ``CNT_WB`` match memory,
       ``IRQ_STATUS.WB_ERR`` and ``irq`` set and cleared
     - passes
   * - Fill error counter and interrupt
     - ``top_mem_read_error``
     - ``CNT_FILL_ERR`` equals the failed fills, ``IRQ_STATUS.FILL_ERR`` and
       ``irq`` set and cleared
     - passes
   * - EXOKAY from memory
     - ``top_mem_exokay``, ``top_random_1`` to ``_3``
     - Taken as OKAY, no error counted
     - passes
   * - Slice error responses through the ports
     - ``ports_random_errors``, ``ports_random_light_errors``,
       ``ports_directed_backpressure``
     - SLVERR on the failed visit's beats only, and on B for the whole burst
     - passes

Reset
=====

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Outputs low in reset
     - Every top-level and slice test, ``ports_reset``, ``regs_directed``
     - Protocol checkers and bound checkers on every valid, ready, ``irq``
       and ``tready`` output
     - passes
   * - Walk ends within 1,024 cycles
     - Every top-level and slice test
     - The top level polls ``STATUS.INIT_DONE`` and allows four cycles past
       the limit, the length of one APB poll. The slice testbench watches
       the slice's init-done output.
     - passes
   * - Nothing accepted before the walk ends, APB served during it
     - ``top_reset_access``, ``top_reset_mid_1``, ``top_reset_mid_2``,
       ``top_reset_short``
     - No AR or AW handshake while ``STATUS.INIT_DONE`` reads zero, ID read
       and ``PART_MASK1`` write with no wait state
     - passes
   * - Transfer offered in the first cycle after the walk
     - ``slice_first_cycle``
     - Taken within three cycles of issue enable, after power-up and after a
       second reset
     - passes
   * - Reset in mid-traffic
     - ``top_reset_mid_1``, ``top_reset_mid_2``, ``top_reset_short``,
       ``slice_reset_mid``, ``ports_reset``
     - Reset held 1 to 20 cycles and asserted between clock edges. The
       testbench drops the open transactions, and traffic afterwards is
       checked against memory alone.
     - passes
   * - Reset during an APB access
     - ``regs_directed``
     - ``apb_pready`` low, mask and counter back to reset values
     - passes

Registers
=========

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Reset values, byte strobes and reserved bits
     - ``top_regs``, ``regs_directed``
     - ID, STATUS, IRQ, masks, modes and counters
     - passes
   * - Refused writes and unmapped addresses
     - ``top_regs``, ``regs_directed``
     - PSLVERR and no change for LANE or ADD of 3, for writes to ID, STATUS
       and counters and for unmapped addresses, which read zero
     - passes
   * - Event counters
     - ``regs_directed``, ``top_hit_miss``, ``top_empty_mask``
     - Counts equal to the events driven or seen at memory
     - passes
   * - Interrupt status, enable and W1C
     - ``regs_directed``, ``top_mem_read_error``, ``top_mem_write_error``
     - Set by events, masked by enable, cleared by W1C, an event that meets
       its own clear is kept
     - passes

Performance
===========

Every figure below was measured by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Feature or case
     - Tests
     - What is checked
     - Status
   * - Read hit latency, block idle, AR handshake to first RVALID
     - ``top_hit_latency``
     - At most 14 cycles in every slice.
     - passes
   * - Reset walk
     - ``top_reset_access``
     - At most 1,024 cycles.
     - passes
   * - Fill bandwidth, streaming misses, 100-cycle memory
     - ``top_fill_bandwidth``
     - At least 16 GB/s, each fresh line read once, no SLVERR.
     - known failure
   * - Sketch, stash and combined throughput
     - see `Planned tests`_
     -
     - planned

Protocol-model counterexamples
==============================

*Fribourg-LLC protocol models*, section Directed tests, turns each
counterexample of its planted faults into a directed slice test. All of them
are built except M3, which needs maintenance.

.. list-table::
   :header-rows: 1
   :widths: 24 24 38 14

   * - Case
     - Tests
     - What is checked
     - Status
   * - M1
     - ``slice_pm_m1``
     - No fill while the line's write-back waits for B, read returns the
       written data
     - passes
   * - M2
     - ``slice_pm_m2``
     - Miss not served while 16 MSHRs are busy, fill sent after a free
     - passes
   * - M3
     - ``slice_maint_pending``
     - Maintenance op cancelled and re-issued, two writes in order
     - planned
   * - P1, P4, P7
     - ``slice_pm_p147``
     - No overlapping fills for a one-way partition, each read returns its
       line
     - passes
   * - P3
     - ``slice_pm_p3``
     - The hit behind a cancelled miss is not answered before the release
     - passes
   * - P9
     - ``slice_pm_p9``
     - One fill, both reads get the filled line
     - passes
   * - P2
     - ``slice_pm_p2``
     - One fill, reads around the last replay get the filled line
     - passes
   * - P5
     - ``slice_pm_p5``
     - Miss after the last replay completes within 300 cycles
     - passes
   * - P12
     - ``slice_pm_p12``
     - Miss with a dirty victim completes within 500 cycles of a B release
     - passes
   * - P11
     - ``slice_fill_err``
     - Parked read and write answer SLVERR, the next read misses and fills
     - passes

P6 and P10 gave no error in the models and have no directed test.

Cover points
============

The plan is met when each event below has been seen at least once. No
functional coverage is collected yet, so each event is produced by the named
test. The last column says whether the test confirms that the event happened
or only sets it up.

.. list-table::
   :header-rows: 1
   :widths: 36 26 38

   * - Event
     - Produced by
     - Confirmed
   * - A WRAP burst that revisits a line
     - ``ports_directed``, ``top_wrap_revisit``
     - Yes in ``ports_directed``, where the flits must match the visits A, B,
       A. Set up in ``top_wrap_revisit``.
   * - A read merged into a pending fill
     - ``slice_pm_p9``, ``slice_parked_writes``
     - Yes, one fill for all ops of the line
   * - Two writes of one source parked on one fill
     - ``slice_parked_writes``
     - Yes, by the read after both writes
   * - A cancel with source blocking
     - ``slice_pm_p3``, ``op_pool_holds``
     - Yes. ``slice_pm_p3`` sees the blocked hit wait, and ``tb_op_pool``
       fails when no cancel reaches T2.
   * - A write-back entry freed in the cycle of a cancel
     - ``slice_pm_p12``
     - Set up by sweeping the release over 12 cycles, not confirmed
   * - An op reaching T2 just after the last replay
     - ``slice_pm_p2``, ``slice_pm_p5``
     - Set up by sweeping the offset, not confirmed
   * - A failed fill with parked ops
     - ``slice_fill_err``, ``top_mem_read_error``
     - Yes, four parked ops answer SLVERR
   * - A failed write-back
     - ``slice_wb_err``, ``top_mem_write_error``
     - Yes, by the error counters
   * - A write-back whose same-line predecessor is still waiting
     - ``slice_wb_order``
     - Set up by holding the first B across the second eviction. The
       read-back checks the order.
   * - A fill held back by its line's write-back
     - ``slice_pm_m1``
     - Yes
   * - Every MSHR busy
     - ``slice_mshr_full``
     - Yes, 16 fills in flight
   * - Every write-back entry busy
     - ``slice_wbb_full``
     - Yes, eight write-backs open
   * - Op pool full
     - ``slice_pool_full``
     - Yes, 24 ops open
   * - Two misses in a two-way partition with one way pending
     - ``slice_two_way_pending``
     - Yes
   * - A mask narrowed with live lines
     - ``top_mask_narrow``, ``slice_mask_narrow``
     - Yes
   * - A miss with an empty mask in a burst that also hits
     - ``top_empty_mask``
     - Yes, per beat
   * - A full-line write miss
     - ``slice_wb_order``
     - Yes, no fill read
   * - A reset in mid-traffic
     - ``top_reset_mid_1``, ``slice_reset_mid``, ``ports_reset``
     - Set up while traffic runs. Each test prints how much was open at the
       reset, and none judges it.
   * - A transfer in the first cycle after the walk
     - ``slice_first_cycle``
     - Yes
   * - W beats ahead of their AW
     - ``top_random_1``
     - Counted and printed at the end of every top-level test, not judged
   * - R beats of different fills interleaved at the memory port
     - ``top_random_1``, ``slice_random_backpress``
     - Set up, not confirmed
   * - An interrupt event that meets its own W1C clear
     - ``regs_directed``
     - Yes

Planned tests
=============

These tests wait for the units that are specified but not built: the atomic
unit and coalescing buffer, the sketch engine, the stash engine and
maintenance. Each case below is required by *Fribourg-LLC interface* or by a
row of *Fribourg-LLC design review*. The top-level model will need sketch,
stash and maintenance support before the ``dv/top`` tests can be written.
The last subsection lists what the checks of the built parts still miss.

Atomic unit and coalescing buffer
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Planned test
     - Case
     - Expected result
   * - ``top_atomic`` (exists, known failure)
     - Every supported ADD, SMAX and UMAX as AtomicStore and AtomicLoad,
       1 to 8 bytes, five lane modes, and the refused encodings and shapes
     - Results and old values as the model computes them, SLVERR for the
       refused ones
   * - ``top_amo_arith``
     - AtomicStore ADD of 0x00000001 on 8-bit wrapping lanes holding
       0x000000FF, and on 16-bit unsigned saturating lanes holding
       0x0000FFFF
     - 0x00000000 and 0x0000FFFF
   * - ``top_amo_arith``
     - ADDs with mixed-sign operands on saturated lanes in both saturating
       modes (review row R3)
     - A lane at its maximum, or in signed mode its minimum, keeps it
   * - ``slice_cb_displace``
     - Buffer full, an update to a new line followed at once by a READ, an
       ATOMIC and a CLEAN_INVALIDATE of the displaced line, then random
       atomics over more lines than the buffer holds (row 1)
     - No lost update and no stale read
   * - ``slice_cb_victim``
     - Buffered line made clean by CLEAN, then a conflicting miss, a STASH
       and a FULL WRITE into its way (row R2)
     - The entry is dropped, after a write-back if dirty, and each op sees
       its own line
   * - ``top_amo_meet``
     - An atomic and a sketch update on one counter, an atomic on a line
       being evicted or filled, a ``PART_MODEp`` write with atomics in
       flight
     - Each update applied exactly once, each atomic uses the old or the new
       mode

Sketch engine
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Planned test
     - Case
     - Expected result
   * - ``top_sketch_arith``
     - A 16-bit signed saturating lane holding -30,000 receives a
       count-sketch update of +40,000
     - 10,000
   * - ``top_sketch_arith``
     - The examples of *Fribourg-LLC interface*, section Atomic and sketch
       arithmetic: 16-bit signed saturating -10,000 + 40,000, 0 + 40,000 and
       32,767 - 40,000, 8-bit unsigned saturating 0 + 1,500, 8-bit wrap
       0 + 1,500, 16-bit wrap 65,535 + 1 (rows 6 and A)
     - 30,000, 32,767, 32,767 (sticky), 255, 220, and 0 with the lane above
       unchanged
   * - ``top_sketch_arith``
     - Two count-sketch flows of opposite sign, 40,000 bytes each, on one
       16-bit signed saturating counter (row R3), and a counter driven to
       -32,768 that then receives +40,000
     - 32,767, never -7,233, and -32,768
   * - ``top_sketch_slots``
     - ARM of a slot that is not IDLE, on an empty mask, with a bank above
       2^40, or count-sketch on an unsigned saturating partition. RETIRE of
       a slot that is not ACTIVE or while enabled. ``SLOT_DATA`` writes to a
       busy slot, a reserved word or K outside 6 to 12. ``SKETCH_EPOCH``
       written while enabled.
     - PSLVERR and no change in each case, ``WORD`` advances on every
       access
   * - ``top_sketch_epochs``
     - Digests while disabled, older, current and newer, and a swap while
       slot ``NEXT`` is still clearing
     - Drops counted in ``CNT_DIGEST_DROP``, the port held with
       ``SWAP_WAIT`` until ``NEXT`` is READY, the retire queued behind the
       running command
   * - ``top_sketch_zero``
     - An epoch with a sparse flow set, then retire (row 3)
     - Untouched counters read zero in memory after the retire
   * - ``top_sketch_drop``
     - Updates to a partition with an empty mask and to a line whose fill
       fails
     - Dropped, counted in ``CNT_UPDATE_DROP``, ``IRQ_STATUS.UPDATE_DROP``
       set
   * - ``top_retire_wb_wait``
     - A conflicting partition evicts bank lines with slow write responses
       while the bank retires (row B)
     - ``SLOT_IDLE`` is not set before every such write-back has its B, and
       memory holds the final counters as soon as it is

Stash engine
------------

The engine is tested on its own by ``dv/unit/stash``. Its testbench stands in
for the crossbar, the slices and the maintenance controller: flits meet random
backpressure, each line is acknowledged after a random delay, in order within
a slice and out of order across slices, and the zeroing ends after a delay
the test can hold. A reference written from *Fribourg-LLC interface* checks
every flit (line, half, partition, slice, data with padding and cuts), the
zeroing command, every register answer, ``STASH_PROD`` in every idle cycle
against the acknowledged records (at most all of them, and every record no
later than four cycles after its turn), and the counters and pulses.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit test
     - Case
   * - ``stash_basic``, ``stash_framing``
     - Four-beat records, and packets of one to nine beats
   * - ``stash_full``, ``stash_cons``
     - A ring of four records that fills and drops, partial consumption,
       stale, future and wrapped ``STASH_CONS`` values (row 8)
   * - ``stash_regs``
     - Reset values, strobes, unmapped words and every refusal of
       ``STASH_CTRL``, ``STASH_BASE`` and ``STASH_SIZE``, a ring ending at
       2^40, an enable on an empty mask (row D)
   * - ``stash_zero``
     - ``stash_tready`` and ``STATUS.STASH_READY`` held until the zeroing's
       done pulse (row E)
   * - ``stash_disable``, ``stash_reset``, ``stash_first_cycle``
     - Disable inside a record, reset in mid-stream, a transfer in the first
       cycle of ``top_stash_en``
   * - ``stash_random``, ``stash_random_stall``, ``stash_held_acks``
     - Random mixes with disables and new settings, heavy backpressure and
       late acknowledgements, and acknowledgements held back
   * - ``stash_rate``, ``stash_rate_slow_ack``
     - Back-to-back records with acknowledgements after 10 and after 10 to
       30 cycles. The stream must take one beat a cycle with no drop.

The top-level tests below wait for the engine to be connected.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Planned test
     - Case
     - Expected result
   * - ``top_stash_regs``
     - A ``PART_MASKp`` write that would leave the enabled ring's partition
       with an empty mask, and an enable on a partition with an empty mask
       (row D)
     - PSLVERR and no change
   * - ``top_stash_regs``
     - The other ``STASH_CTRL`` refusals: a ``PART`` change while enabled, an
       enable before the previous zeroing or record has finished, a ring
       past 2^40
     - PSLVERR and no change
   * - ``slice_fill_err``, ``top_mem_read_error``, ``slice_random_err``
       (exist and pass)
     - A failed fill with no STASH waiting (row C)
     - The next read misses again, reads memory and never returns the error
       beats' data with OKAY
   * - ``slice_stash_fill_err``
     - A STASH parked behind a READ whose fill fails, with reads parked after
       it and arriving during the replays (rows D and R6)
     - The READ answers SLVERR, the STASH writes its whole line and leaves it
       valid and DIRTY, the later reads return the stash data with OKAY
   * - ``top_stash_ring``
     - Records of one to six beats, a full ring, a disabled ring, and a
       disable during a record
     - Short packets padded with zeros and long ones cut, each counted in
       ``STASH_MALFORMED``. Drops counted in ``STASH_DROP``. A started
       record completes. No stash line reads memory.
   * - ``top_stash_cons``
     - Stale and future ``STASH_CONS`` values, then the ring filled (row 8),
       and a ``STASH_CONS`` write while a record completes
     - Writes outside the range from ``STASH_CONS`` to ``STASH_PROD``
       refused, no unread record overwritten
   * - ``top_stash_meet``
     - Reads of ring lines while records overwrite them, and a lap over a
       record being read
     - Each read returns the whole old or the whole new line

Maintenance
-----------

The top-level tests below are written. Until the maintenance controller is
merged they fail at their first maintenance register access, and
``dv/known_failures.txt`` lists them. The model of *Fribourg-LLC interface*,
section Maintenance, is in the stream model (``dv/model/frb_model_streams.c``):
a ZERO, an INVALIDATE or a CLEAN_INVALIDATE acts on the reference as a
whole-line write from a separate source, issued when the command starts and
complete when ``MAINT_STATUS.DONE`` is read, and a CLEAN or CLEAN_INVALIDATE
compares the memory image of each line in scope with the reference at
completion.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Case
     - Expected result
   * - ``top_maint_ops_1``, ``top_maint_ops_2``
     - CLEAN, INVALIDATE, CLEAN_INVALIDATE and ZERO by range and by
       partition beside random traffic from both ports, with dirty lines of
       the scope evicted just before the start and write responses delayed
       up to 600 cycles (row B)
     - Memory holds the latest data of every line in scope for the cleans,
       dropped lines miss, lines outside the range and lines of other
       partitions still hit, ZERO lines read zero. ``MAINT_STATUS``,
       ``STATUS.MAINT_BUSY`` and ``IRQ_STATUS.MAINT_DONE`` follow the
       command
   * - ``top_maint_wb_wait``
     - A dirty line evicted by a miss waits in the write-back buffer, with
       its B held for 2,000 cycles, while CLEAN or CLEAN_INVALIDATE runs
       over a range that holds it (row B)
     - ``MAINT_STATUS.DONE`` is not set before that write-back has its B,
       and memory holds the line's data when it is
   * - ``top_maint_zero``
     - ZERO by range over resident and missing lines, then eviction and a
       read (row 3), ZERO by range with an empty mask, and two empty ranges
     - No memory read for missing lines, zero lines written back and read
       back as zero, missing lines unchanged with ``MAINT_STATUS.ERR`` set,
       empty ranges done at once with ``ERR`` cleared
   * - ``top_maint_busy``
     - Register fields, strobes and reserved bits, then writes to every
       command register during a long CLEAN
     - Each write refused with PSLVERR and nothing changed, ``DONE``
       cleared by the next start, ``irq`` follows ``MAINT_DONE``
   * - ``top_maint_reset``
     - A ZERO, a slot ARM and a ring enable written during the reset walk
       (row 10), and a reset in the middle of a CLEAN_INVALIDATE over 1 MiB
     - The commands wait for the walk and then complete, reset empties the
       queue and writes nothing back, an APB read in the first cycle after
       reset and an AXI access in the first cycle after the walk are served
   * - ``top_maint_pending``
     - Read miss to A, then INVALIDATE or CLEAN_INVALIDATE of A and two
       same-ID writes to A before the fill returns (row 5)
     - Both writes complete in order and a later read agrees with the
       reference
   * - ``top_maint_wb_order``
     - A CLEAN puts version 1 of a line in one write-back entry, a core
       writes version 2 and a miss evicts it, with write responses in any
       order (row 2)
     - Memory ends with version 2
   * - ``top_maint_mask_narrow``
     - A partition's mask narrowed while it holds lines in the removed ways
     - The lines keep hitting, allocations use the new ways only, and
       CLEAN_INVALIDATE and ZERO by partition reach the lines in the removed
       ways
   * - ``slice_wb_order_clean``
     - As ``top_maint_wb_order`` at the slice, with the second entry
       answered first
     - Planned
   * - ``slice_maint_pending``
     - As ``top_maint_pending`` at the slice (row 5, M3)
     - Planned

These tests have not yet run against a maintenance controller. Their checks
leave the following open:

* No line in the scope of an INVALIDATE or CLEAN_INVALIDATE is accessed while
  the command runs, because the reference cannot say which memory image a
  refill after the drop would see.
* The reference checks bytes, so a read beside a ZERO that mixes zero and old
  bytes within one line visit would pass.
* ZERO by partition runs only in the directed tests, where the resident lines
  of the partition are known. The mixed tests use ZERO by range.
* ``top_maint_wb_order`` counts on the CLEAN reaching its line within 40
  cycles of the start. It fails when no round leaves two versions of a line
  in the write-back buffer, rather than passing without the case.

Registers, interrupts and mixed traffic
---------------------------------------

``top_regs_map`` reads every register after reset, reads and writes every
unmapped address, writes every field with its reserved bits and checks each
refusal of *Fribourg-LLC interface*, section Register map, including the
``PART_MASK`` write that would empty an enabled ring's partition, and reports
the wait states of ``SLOT_DATA``. ``top_irq_events`` raises every
``IRQ_STATUS`` bit from its event and checks ``irq`` against the enables and
the W1C clear. ``top_irq_meet`` aims a clearing write of ``FILL_ERR`` at the
cycle of its event and at the cycles around it, and checks that ``irq`` is
the OR of the enabled bits. ``top_apb_reset`` reads a register in the first
cycle after each of three resets and every built register during the walk.
``top_mixed_1`` to ``_3`` run six phases of reads, writes and atomics on both
ports, digests with an epoch swap each phase, stash records, one maintenance
command each phase, register changes between phases, memory errors and up to
two resets in mid-traffic. Each retired bank is compared with the model.
``top_irq_meet`` and ``top_apb_reset`` pass today. The others wait for the
sketch and stash engines, the atomic unit and maintenance and are listed as
known failures.

The maintenance controller alone is tested by ``maint_directed``,
``maint_random``, ``maint_random_no_stall``, ``maint_random_slow``,
``maint_random_partition``, ``maint_random_long_acks``, ``maint_reset`` and
``maint_rate``. They check its
ports against the rules above with the slices replaced by models, so they do
not replace the tests in this table.

Throughput targets
------------------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Planned test
     - Case
     - Expected result
   * - ``top_sketch_rate_uniform``
     - Uniform random counters, bank resident, from the first digest of a
       READY bank
     - At least 0.45 row updates a cycle per slice
   * - ``top_sketch_rate_zipf``
     - Zipf 1.1 flow mix, bank resident (row 11)
     - At least 0.8 row updates a cycle per slice
   * - ``top_stream_rate``
     - The stash stream at full rate beside Zipf 1.1 sketch updates,
       measured from the first record after the ring's zeroing (rows E, R1)
     - One stash beat a cycle with no record dropped, and sketch updates at
       0.8 row updates a cycle per slice with no digest dropped
   * - ``top_swap_rate``
     - An epoch swap while a full bank retires (rows 12, R4), and updates
       beside misses that hold every MSHR (row 14)
     - The new bank's update rate, reported against the targets above
   * - ``make synth`` flop report
     - The complete slice with the coalescing buffer, atomic unit and its
       share of the shared units (rows 13, R5)
     - Under 12,000 flops a slice. A hand count gives about 12,300.

Gaps in the built parts
-----------------------

* ``ports_outstanding`` is planned to check the limits of 32 read visits and
  16 write bursts a port, which no test checks today.
* The top-level model checks data byte by byte, so it would not see a read
  that mixes two writes within one line visit. The slice reference checks
  this only in part.
* The slice reference stops checking reads of a line once a write-back of it
  has failed, and leaves the line out of the final memory comparison.
  ``slice_wb_err`` checks the read after a failed write-back directly.
* Reads after a reset are checked against memory alone, so dirty data that
  stayed in the cache would be caught. A write-back of that data after the
  reset would not be.
* ``top_retry_block`` prints, but does not judge, how long the hits of one
  port take while the other port's misses fill the MSHRs.

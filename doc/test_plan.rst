=========================
Fribourg-LLC test plan
=========================

The block is verified at three levels. The top-level testbench drives
``frb_top`` through both AXI5 ports, the memory port, the APB port and the two
stream ports. The slice testbench drives one slice through its crossbar,
memory-interface and register connections. Unit testbenches cover the ingress
with the order tracker, the op pool, the register block, the atomic lane ALU,
the sketch engine, the stash engine and the maintenance controller. Every test is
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

A byte check alone would pass a read visit that mixes two versions of its
line, so the model also checks every read visit as a whole, as *Fribourg-LLC
interface*, section Line visits, requires. When the last beat of a visit
arrives, the model looks for one state of the line that gives every byte the
visit returned, in all of its beats. A state is a set of the line's write
visits applied in an order that the ordering rules allow. The set holds every
write that completed before the read's AR handshake and, with each of its
writes, every write that must come before it, and it holds no write whose AW
handshake came after the visit's first beat. Bytes that the same writes cover
must come from one write, so the search runs over a few byte groups, not over
bytes. A visit that no state explains fails, and the model prints the writes
that could have supplied each group. A write whose SLVERR leaves it open
whether it happened may be in the state or not, an atomic whose result the
model cannot predict matches any value, and a burst that returns to a line
counts as two writes there. Beats of a FIXED read that fall on the same bytes
must agree. The memory images that the maintenance checks compare are not read
visits and are checked byte by byte only. The unit test ``model_versions``
(``dv/unit/model``) feeds the model planted mixes that pass the byte check and
shows that the visit check rejects each of them, and that it accepts the
states the rules allow. The check was also run against a deliberate test bug
on a copy of the testbench, an agent that hands back the high half of the
previous whole-line read of the same line. ``top_line_versions_1`` then
failed, and of the 21 planted beats 15 passed the byte check and were caught
by the visit check, while the byte check caught the other six.

For AXI atomics the model applies the lane arithmetic of *Fribourg-LLC
interface*, section Atomic and sketch arithmetic, and checks AtomicLoad old
values. The stream model (``dv/model/frb_model_streams.c``) follows the sketch
engine, the stash engine and maintenance. It hashes every accepted digest,
decides its fate with ``SKETCH_CTRL.ENABLE`` as it stood in the cycle of the
handshake, drops a digest held for slot ``NEXT`` when ``ENABLE`` is cleared,
tracks the slots, predicts each stash record, ``STASH_PROD`` and the drop and
malformed counters, and keeps the lines that a maintenance command must reach.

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
the interrupt. ``tb_regs_header`` checks the C header of the register map.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``ports_latency``
     - At most two cycles from AR handshake to read flit, and one from slice
       response to RVALID
   * - ``ports_directed``, ``ports_directed_backpressure``
     - WRAP revisit, narrow, unaligned, FIXED, 4 KiB crossing, address wrap,
       refused bursts and atomic encodings, the second with stalls and errors
   * - ``ports_random`` and its ``_backpressure``, ``_full_rate`` and
       ``_slow_slices`` runs
     - Random bursts of every type, length and size, with stalls, no stalls or
       slow slices
   * - ``ports_random_errors``, ``ports_random_light_errors``
     - Random bursts with slice error responses
   * - ``ports_reset``
     - Reset in mid-traffic, outputs low in reset
   * - ``ports_atomic``, ``ports_atomic_backpressure``,
       ``ports_atomic_full_rate``
     - Random bursts with many writes turned into atomics, mostly supported
       ones
   * - ``ports_atomic_mode_churn``, ``ports_atomic_mode_churn_stall``
     - Atomics while the partition modes change during traffic: each atomic
       is checked and refused against the mode driven at its AW, and its
       ATOMIC flit carries that mode
   * - ``ports_stream_write``, ``ports_stream_read``
     - 64 full-width bursts of eight beats must move at least 0.95 beat a
       cycle; 512 beats took 513 and 512 cycles
   * - ``ports_stream_write_short``, ``ports_stream_read_short``
     - 256 one-beat bursts must move at least 0.95 of half a beat a cycle;
       256 beats took 514 and 512 cycles
   * - ``op_pool_random``, ``op_pool_holds``, ``op_pool_replay_bursts``,
       ``op_pool_bubbles``
     - Random ops from every source with cancels, parks, held resources,
       replay bursts and bubbles
   * - ``op_pool_solo_stream``, ``op_pool_solo_maint``
     - A lone stash or maintenance source gets a flit every cycle for its
       first 16 ops
   * - ``op_pool_pair_rate``, ``op_pool_pair_rate_two``
     - Flit rate with two-flit streams: 1.667 flits a cycle against 5 in 3,
       and 2.000 against 2
   * - ``regs_directed``
     - Reset values, strobes, refusals, counters, the interrupt, a reset
       during an APB access, and the refusal of a ``PART_MASKp`` write that
       empties the ring's partition, the partition of an unfinished ring
       zeroing or that of a sketch slot that is not IDLE
   * - ``regs_header``
     - Register offsets and fields of the C header, the ``MAINT_*_HI`` masks
       and high words up to an end of 2^40, seven counter addresses
       worked by hand and 4,000 drawn counters against the slice and bank
       bounds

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
       every ARM and RETIRE refusal, ``SKETCH_EPOCH`` written while enabled, the
       ARM of a bank past 2^40 refused, and the ARM of a bank that ends exactly
       at 2^40 taken, with its clear and retire ending at 2^40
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

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``maint_directed``
     - Reset values, unmapped addresses, strobes and reserved bits, commands
       written before ``top_mnt_en`` wait, refusals while busy, empty ranges,
       a ZERO by range from software and from an engine that ends at 2^40
       and reaches the last line, and ``MAINT_END_HI`` bit 8 taken as 2^40
       whatever the other end bits hold
   * - ``maint_random``
     - Random commands from the engine channels and the register window
   * - ``maint_random_no_stall``
     - No backpressure, no acknowledgement delay, two short write-back
       entries
   * - ``maint_random_slow``, ``maint_random_long_acks``
     - Heavy backpressure and long-held write-back entries, and
       acknowledgements up to 80 cycles late
   * - ``maint_random_partition``
     - Partition scope: one op per set and way in every slice
   * - ``maint_reset``
     - Reset with commands open, then the registers at their reset values
   * - ``maint_rate``
     - A 4,096-line range: each slice issued its 1,024 ops at one a cycle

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
results that equal one input and lower nothing. The coalescing-buffer checker
asserts that no line is in two entries and that no op reads a line from the
macros while a dirty entry holds it. The order-tracker checker watches the
visits of every read slot. Each R beat of a watched visit must come in its
place among the beats of its ID, with the data its slice sent for that half,
an error response only where a half came back with one, and RLAST on the
visit's last beat of a burst. The slice fill-read checker (``frb_slice_fill_chk``) asserts
that a line allocated by a STASH, a full-line WRITE or a ZERO is never read
from memory while it stays allocated. The top-level stash tests also report
every memory read that falls in the ring. The stash engine and the maintenance
controller have checkers of their own. The FIFO checker keeps its own copy of
the entries and checks that each pop gives the oldest. The properties proved
by ``make formal`` (section Formal proofs) are among these assertions.

``frb_sketch_chk`` adds 22 assertion statements for the sketch engine, some
repeated for each slice or slot. They hold flits and maintenance commands
stable until taken, keep row r in slice r, allow one command an origin, send
no update of a bank after its EPOCH marker until the slot is armed again, hand
over a retire only after every marker of its slot is acknowledged, keep
``dig_tready`` low before the walk ends and while a swap waits, and let only a
``SLOT_DATA`` read wait. They also record each digest's class, epoch and bank
at its handshake, and require that a digest is dropped exactly when it was
older or taken with ``ENABLE`` clear, or waits for slot ``NEXT`` after a
clear, that it goes to the bank that its class gave it, and that no marker of
that bank passes it.

``frb_slice_chk`` is bound to every slice and holds the cover points that span
the slice's units (section Cover points). It reads the T2 outcome of the tag
pipeline with constants of its own, and six assertions tie each constant to
what T2 does with that outcome, so a changed encoding fails the tests rather
than moving the points.

Start state, watchdogs and verdict
----------------------------------

Every test runs twice, in the simulator and in Verilator, with assertions on.
Both start the design's flops and memories from random values drawn from the
test's seed, so no test depends on a zero start state. The top-level and
slice testbenches also give reset a falling edge before the first clock edge.
The seed is fixed in the test list, so a failing run can be repeated.

Each testbench has a cycle watchdog. The top level stops a test after 20,000
cycles with transactions open and no response, after 400,000 cycles in all
(1,500,000 for ``top_mixed_*`` and 800,000 for ``top_sketch_flush_epoch``),
or once it has counted more than 20 errors. The three flush sweeps raise that
limit (``+error_limit``, and ``+verilator+error+limit`` for Verilator) so that
every offset reports before the test ends. The slice testbench stops after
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

``make mutants`` applies each of the 40 deliberate test bugs in
``dv/mutants/mutants.tsv`` to a copy of ``rtl/`` and runs the test named in
its row. Rows 1 to 32 cover the units of the main path (rows 5 and 6 left the
table because their lines were gone), and rows 33 to 42 were added by a later
draw from the atomic unit, the sketch and stash engines and maintenance. A bug counts as killed only when the testbench
reports an error. A build error or a wall-clock time-out is not a kill. The
last run of ``make mutants``, by ``.ci/run`` on a fresh clone of release
1.0, killed 39, and row 13 survived. It is waived with its reason in
``dv/mutants/waivers.txt``.

Gate-level simulation
=====================

``make gls`` runs the top-level testbench on the netlist that ``make synth``
writes (``build/synth/frb_top.v``), with the macro models of ``rtl/sim/`` and
the PDK's RVT cell models. The cells have no delays and no timing checks, so
the run checks function and reset, not timing. The target synthesizes again
first when the netlist is missing or older than an RTL file, the constraints
or the synthesis script, and it refuses a netlist whose synthesis run did not
pass. The tests are listed in ``dv/top/tests_gls.txt`` and judged as in
section `Start state, watchdogs and verdict`_, with ``dv/known_failures.txt``.

The netlist variant of the testbench is compiled from ``dv/top/files_gls.f``,
which defines ``FRB_GLS``. It leaves out the bound checkers of ``rtl/chk/``,
because they reach into the RTL's internals, and keeps the testbench's own
protocol checkers and reference model. Under ``FRB_GLS`` the interface nets
that the block drives carry a delay of 1 ns, a tenth of the testbench's clock
period. The netlist's flops change the outputs within the time step of the
clock edge at which the agents sample them, and the delay keeps that sampling
on the values from before the edge, as in an RTL run.

Every flop and memory word starts at X, with no random start state. The
known-output checker ``frb_tb_known_chk`` samples the outputs below at every
falling clock edge, from the first one after reset is asserted to the end of
the test. The outputs are also checked while ``rst_n`` is low, because
*Fribourg-LLC interface*, section Reset, holds every valid and ready output
low during reset, and an unknown output there would break that rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Outputs checked at every falling edge
   * - ``s0_axi``, ``s1_axi``
     - ``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID``, ``BRESP``,
       ``RVALID``, ``RRESP``, ``RLAST``, and also ``BID`` while ``BVALID`` is
       high, ``RID`` while ``RVALID`` is high and ``RDATA`` on a beat with
       OKAY or EXOKAY
   * - ``m_axi``
     - ``AWVALID``, ``WVALID``, ``WLAST``, ``ARVALID``, ``BREADY``,
       ``RREADY``, and also the AW and AR fields and ``WDATA`` and ``WSTRB``
       while their valid is high
   * - Streams
     - ``dig_tready``, ``stash_tready``
   * - APB and interrupt
     - ``apb_pready``, ``apb_pslverr``, ``irq``, and also ``apb_prdata`` on a
       read that completes without an error

A run with ``+known_outputs`` fails on the first unknown value of each
signal, naming it, and fails when it has checked no cycle in reset or fewer
than 1,200 cycles after the last release of reset (the walk may take 1,024).
Every other netlist run prints the same summary without judging it.

.. list-table::
   :header-rows: 1
   :widths: 22 20 44 14

   * - Test
     - Test of the RTL run
     - What is checked on the netlist
     - Status
   * - ``gls_reset_known``
     - ``top_reset_access``
     - Reset held 8 cycles with the clock running, released, walk and
       accesses, then a second reset with accesses right after the walk.
       Known outputs judged (``+known_outputs``)
     - passes
   * - ``gls_mix_short``
     - ``top_mix_short``
     - A short mix of reads, writes and atomics from both ports, with
       counters in every lane mode, checked against the reference model
     - passes
   * - ``gls_reset_mid``
     - ``top_reset_mid_1``
     - Resets asserted between clock edges in mid-traffic
     - passes
   * - ``gls_random``
     - ``top_random_1``
     - 1,000 random bursts a port over 192 lines
     - passes
   * - ``gls_amo_random``
     - ``top_amo_random_1``
     - Random traffic with atomics, fill and write-back errors and a reset
     - passes

The netlist runs are the RTL tests at full length, except that
``top_mix_short`` is short by design. The status column gives the result of
the last ``make gls`` run, made on a fresh clone of release 1.0 on a netlist
of 291,948 cells. The five runs took 7 s (``gls_reset_known``), 23 s
(``gls_mix_short``), 48 s (``gls_reset_mid``), 81 s (``gls_random``) and
102 s (``gls_amo_random``) on two jobs, 157 s in all after synthesis. In the
three runs that time the walk after a second reset (``gls_reset_known``,
``gls_reset_mid`` and ``gls_amo_random``), ``STATUS.INIT_DONE`` first read as
set 513 cycles after the release, as in the RTL runs.

``BRESP``, ``RRESP`` and ``RLAST`` of both subordinate ports and the memory
port's ``WLAST`` are driven low while their channel offers no beat, because
the order tracker's R register and B queue and the memory interface's W
register have no reset. Every output in the table was known at every sampled
edge of all five runs.

The netlist runs take the macro models as they are. They give read data in
the cycle after a read only, and unknowns after a cycle without a read (see
*Fribourg-LLC architecture*, section RAMs), so the netlist runs exercise the
RAM re-reads as the RTL runs do.

Formal proofs
=============

``make formal`` runs every SymbiYosys proof in ``formal/``, one ``.sby`` file
each. A small wrapper module instantiates the unit, drives reset low in the
first cycle only, holds the environment assumptions and states the properties
as immediate or one-expression clocked assertions. Seven of the eleven are
full proofs (``mode prove``), by ABC ``pdr`` or by k-induction. Four are
bounded checks (``mode bmc``): they show that no property fails within their
depth of cycles from reset, and nothing beyond it. Each ``.sby`` file states
its depth, and ``make formal`` reports it as bounded. The target fails when a
proof or check fails, errors, times out (240 s each, 480 s for ``mshr_replay``
and ``op_pool``) or ends undecided. Each property is also concurrent SVA in
the unit's bound checker, so ``make test`` runs it in the simulator.

Where a unit's neighbour decides what the unit sees, the wrapper models that
neighbour by its rules. The comment above each assumption states the rule it
stands for, taken from *Fribourg-LLC architecture* (sections Tag pipeline, T2
outcomes, Data stage and data array, Coalescing buffer and atomic unit) or
from the neighbour's own checker.

The MSHR unit and the op pool have no parameter for their number of entries,
so their proofs run at full size: 16 MSHRs, 24 pool entries and five sources.
Their wrappers hold the tag pipeline, the data stage, the memory interface and
the sources as free inputs under the rules below. Each rule is also asserted
where the neighbour's real outputs can be seen, in ``frb_mshr_chk``,
``frb_op_pool_chk`` or ``frb_tag_pipe_chk``, so ``make test`` checks it. The
references that number parked ops and queued ops
(``frb_mshr_replay_ref``, ``frb_op_pool_ref``, ``frb_op_pool_wait_ref``) are
shared by the checkers and the proofs.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Proof
     - Properties
     - Assumptions and size
   * - ``fifo``
     - ``frb_fifo``: each pop gives the next value pushed (in order, nothing
       lost or duplicated); the count is pushes less pops, never above the
       depth; ready and valid follow the count
     - Depth 3, so the pointers wrap short of a power of two. Each push
       carries its sequence number (3 bits); the FIFO does not look at data.
       Checker: ``frb_fifo_chk``, bound in every FIFO
   * - ``wbb``
     - ``frb_wbb``: an allocation takes a free entry; an AW is sent only when
       no older entry of its line is still in use; one AW per allocation,
       after its line, with the allocated line address; the entries in use are
       exactly those allocated and not yet freed; each B frees its entry and
       nothing else frees one
     - Allocation only while an entry is free; one line per entry after its
       allocation; one B per AW, after it. Line addresses from four values
       (two low bits), eight entries as in the design; the data RAM is the
       register-file simulation model. Checker: ``frb_wbb_chk``
       (``assert_alloc_free``, ``assert_aw_line_order``,
       ``assert_aw_has_line``, ``assert_busy_by_alloc``,
       ``assert_free_by_b``)
   * - ``maint``
     - ``frb_maint``: commands of all four origins complete in arrival order,
       arrivals in one cycle in origin order, and none completes unless
       queued; an origin holds at most one running and one queued command; a
       queued command starts the cycle after an idle, enabled controller sees
       it (bound 1)
     - None beyond reset. The walkers' done and error outputs and the
       empty-range test are cut free, so the proof covers any walker
       behaviour. 4 sets. Checker: ``frb_maint_chk`` (``a_done_in_order``,
       ``a_two_per_origin``, ``a_start_when_idle``)
   * - ``maint_walker``
     - ``frb_maint_walker``: done only once every op is acknowledged and the
       write-back entries busy since the last acknowledgement (or the load)
       have all been free once; ops only for a loaded command
     - The controller loads an idle walker and clears it once done; the slice
       acknowledges only ops it was given. 4 sets, slice 0. Checker:
       ``frb_maint_chk`` states the same rules at the controller's ports
       (``a_done_after_acks``, ``a_done_after_entries``, ``a_idle_quiet``)
   * - ``cb_entries``
     - ``frb_atomic_unit`` tag side: no line in two entries; the buffer match
       that T1 registers for T2, with the bypass of T2's own change, still
       holds for every live entry; the LRU ranks stay a permutation.
       k-induction, depth 6
     - T2 changes one entry a cycle and only when it fires; it takes an entry
       for a way its match shows unbuffered, and touches or frees a buffered
       one; the data stage may hold T2. Sets and ways from four values each,
       eight entries as in the design. Checker: ``frb_atomic_unit_chk``
       (``assert_no_duplicate``, ``assert_rank_permutation``) and
       ``frb_tag_pipe_chk`` (``a_cb_not_stale``)
   * - ``cb``
     - ``frb_atomic_unit`` with ``frb_data_array``: no array read in the
       first data-stage cycle of a line that a dirty entry holds, and no
       line in two entries. **Bounded, 13 cycles**
     - T2 builds each op as the tag pipeline does from a free outcome (ack,
       error, hit, maintenance, allocation) and keeps each line's tag state
       and pending fill: hits and maintenance find valid lines, only replays
       reach a pending line, and a fill is written only after its victim is
       read out. The op register to the data array holds while the data
       stage is not ready. 4 sets, four ways. Checker:
       ``frb_atomic_unit_chk`` (``assert_no_stale_read``)
   * - ``tracker``
     - ``frb_order_tracker`` read side, at its ports: every beat of a watched
       visit leaves on R in its place among the beats of its ID (request
       order across slices), once, with the data its slice sent for that
       half, an error only where a half had one, and RLAST on the last beat;
       R holds until taken. **Bounded, 11 cycles**
     - The ingress holds a visit until it is taken and offers legal visits
       (a wrap mask of 2^k - 1, 1 to 64 beats of at most 32 bytes, an
       AtomicLoad of one beat); slices answer each half a visit needs once,
       and no half of an error visit. Two IDs, visits offered slots 0 to 3
       only, data compared on four bits, no write bursts. Any visit can be
       the watched one. Reference ``frb_trk_watch_ref``, shared with
       ``frb_order_tracker_chk`` (``a_r_watched_beat``)

   * - ``mshr``
     - ``frb_mshr``: no two valid MSHRs hold one line
     - The tag pipeline allocates only a free MSHR, for a line that no valid
       MSHR holds. 16 MSHRs, 4 sets, line addresses from eight values (three
       low bits). Full proof, induction of depth 1. Checker:
       ``frb_mshr_chk`` (``a_no_two_mshrs_one_line``; the rule as
       ``a_alloc_free_entry`` and ``a_alloc_line_not_held``)
   * - ``mshr_replay``
     - ``frb_mshr``: each replay that MSHR m offers is the op parked on m next
       after the last one the pool took, so parked ops replay once each, in
       parking order, and no replay is invented; an MSHR is valid exactly
       while it has an op parked or replaying, so none frees with a replay
       owed; a filled MSHR with parked ops loads a replay at the next edge
       when the replay register is empty
     - An allocation takes a free MSHR for a line no valid MSHR holds and
       parks its own op first; a merge parks on a valid MSHR; an op parks only
       from a pool entry that is neither parked nor replaying; replays pass T0
       to T2 in the order taken, at most three at a time, retire at T2 and
       never park; the data stage and memory signal a victim or a fill beat
       only to an MSHR that waits for it. Sizes as in ``mshr``. Bounded check,
       10 cycles from reset, enough for an allocation, its fill, the first
       replay and the parks made meanwhile. Checker: ``frb_mshr_chk``
       (``a_replay_in_parking_order``, ``a_valid_while_ops_owed``,
       ``a_owed_replay_loaded``; the rules as ``a_alloc_free_entry``,
       ``a_alloc_parks_first``, ``a_alloc_line_not_held``,
       ``a_park_entry_fresh``, ``a_park_not_replay``,
       ``a_retire_oldest_replay``, ``a_replays_in_pipe``,
       ``a_victim_expected``, ``a_beat_expected``), and
       ``frb_tag_pipe_chk`` (``a_park_on_live_mshr``)
   * - ``op_pool``
     - ``frb_op_pool``: a first flit takes a free entry, at most one a cycle;
       each op a source loads into T0 is its oldest op not yet issued since
       the last cancel, and each op T2 retires or cancels is its source's
       oldest op, so no op is lost, duplicated or reordered; the entries in
       use are exactly those of the ops held; each source's queued and
       unissued counts and its blocking agree with the ops held
     - The second flit of a two-flit op is its last; ``top_slc_issue_en``
       stays high once set; T1 and T2 are modelled, with holds that stop T0
       and T2 cancels that kill the source's younger ops in T0 and T1
       (replays excepted); the MSHRs replay only a parked op and hold the
       offer until it is taken; the data stage releases only an op it was
       given. Hints, T0 readiness, T2 outcomes and wake-ups are otherwise
       free. 24 entries and five sources. The header and write-data RAMs are
       left out, because no property reads them, and the modelled T1 takes an
       op's source from the reference. Bounded check, 8 cycles from reset,
       enough for ops of several sources to pass T2 or be cancelled. Checker:
       ``frb_op_pool_chk`` (``a_ops_kept_in_order``, ``a_busy_matches_ops``,
       ``a_source_counts_match``; the rules as ``a_second_flit_last``,
       ``a_issue_en_held``, ``a_replay_stable`` and
       ``a_neighbours_keep_entries``)
   * - ``op_pool_wait``
     - ``frb_op_pool``: a source that has an op to issue and is not blocked
       is loaded into T0 before the issue arbiter has given four round-robin
       grants to other sources
     - None beyond reset. Each source's ready term (an op to issue and not
       blocked) is cut free, so the proof covers any list behaviour; the
       checker's ``a_source_counts_match`` ties the term to the ops held. Full
       proof, induction of depth 1. Checker: ``frb_op_pool_chk``
       (``a_issue_wait_bound``)

The wait bound follows from the arbitration rules of *Fribourg-LLC
architecture*, section Op pool and arbitration. MSHR replays take first call,
and a maintenance slot is forced once 15 loads have passed a waiting
maintenance source by. Every other load goes round-robin over the five
sources, and the arbiter's pointer moves past the source it granted. A source
that keeps its request is therefore reached after at most NUM_SRC - 1 = 4
grants to others. Replays and forced maintenance slots come on top of these
four, as does any cycle in which T0 is held, so the bound is counted in
round-robin grants rather than cycles.

The proofs run one after another on one core, and ``make formal`` writes each
log to ``build/formal``. The README gives the run time of the last
``make formal``. Each of the first four was
shown to fail with a one-line fault planted in a copy of ``rtl/``: a FIFO read
pointer that wraps one entry late, a write-back entry that forgets its older
entries of the same line, a B that frees every entry, same-cycle maintenance
arrivals queued in reverse origin order, an idle controller that waits while
commands arrive, and a walker that skips its write-back snapshot or finishes
with one acknowledgement open. The newer three fail in the same way on a
T1 buffer match without the bypass of T2's take (``cb_entries``), a data
stage that reads a pair in the cycle its displaced line is written back
(``cb``), and a tracker that reads the other half from its slot RAM, lets
a visit start before an older one of its ID, or sends a waiting beat from
the RAM's output after the cycle its read data is valid (``tracker``).

The ``cb`` and ``tracker`` proofs are bounded because ABC ``pdr`` was
stopped unfinished, after 17 minutes on ``cb`` and 8 minutes on ``tracker``.
They run on Bitwuzla, which reached two cycles deeper than ABC's ``bmc3`` in
the same time. One cycle more would take about three minutes on ``cb`` and
over three and a half on ``tracker``. Both check only the first 13 or 11
cycles after reset, room for a few ops or visits. The tracker proof also lets
visits use four of the 32 slots and two IDs only.

Three faults were planted the same way for the new proofs. With an issue
arbiter whose round-robin pointer never advances, the induction of
``op_pool_wait`` fails, so ``make formal`` fails, and ``a_issue_wait_bound``
fires in ``op_pool_random`` and ``op_pool_replay_bursts``. With an MSHR that
no longer makes an op parked in the cycle that pops its last unsent op the
new head, ``mshr_replay`` passes, because the fault first shows in the
eleventh cycle. A check of depth 11 finds it, but on the correct design that
check did not finish within 600 s. In the simulator ``a_replay_in_parking_order``,
``a_valid_while_ops_owed`` and ``a_owed_replay_loaded`` fire in
``slice_random``, while ``slice_parked_writes`` and ``slice_mshr_full``
still pass. With a cancel that no longer returns the source's issue pointer
to its head, ``op_pool`` fails in its eighth cycle, and ``a_ops_kept_in_order``
fires in six of the eight op pool tests, beside older assertions.

One MSHR per line is decided by the tag pipeline's allocation, so the
``mshr`` proof shows only that the unit keeps the line of each entry
unchanged while the entry is valid. The list properties of ``mshr_replay`` and
``op_pool`` were also tried as full proofs, by induction with invariants of
the lists' shape. The induction steps did not finish within 400 s each on
this machine, so they are bounded checks for now.

Status
======

The status column of the tables below gives the result of the last full run
of every test list that ``make test`` runs, in the simulator and in Verilator,
made by ``.ci/run`` on a fresh clone of release 1.0. All 404 runs of the 202
listed tests were made, and 402 passed. The two failures are the known failure
below, in each simulator.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Known failure
     - Reason
   * - ``top_fill_bandwidth``
     - The 256-bit memory read channel caps fills at 12.8 GB/s, below the
       16 GB/s that the MSHRs are required to cover. The test measured
       12.30 GB/s in the simulator and 12.32 GB/s in Verilator.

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
   * - Whole-line writes on one port read on the other, with random
       latency and backpressure, over six lines of which three share a set of
       a two-way partition
     - ``top_line_versions_1``, ``top_line_versions_2``
     - Every byte of a write holds its pattern id. Each whole-line read must
       hold one id that was written to its line, and every read visit (whole
       line, WRAP, 16-byte, FIXED and narrow beats) must show one state of
       the line in the model
     - passes
   * - Exclusive accesses
     - ``top_exclusive``
     - Performed as normal accesses and answered OKAY, never EXOKAY
     - passes
   * - Atomics through both ports
     - ``top_atomic``, ``top_amo_ops``, ``top_amo_refused``
     - Results and old values against the model, SLVERR on B and every R
       beat for refused encodings and shapes, W beats consumed
     - passes
   * - Ingress and tracker delay
     - ``ports_latency``
     - At most two cycles from AR handshake to read flit, one cycle from
       slice response to RVALID
     - passes
   * - Outstanding limits of 32 read visits and 16 write bursts a port
     - none
     - Backpressure on AR and AW at the limits
     - not covered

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
   * - A mask write that would empty an engine's partition
     - ``top_part_mask_engines``
     - ``PART_MASKp`` of zero is refused with PSLVERR for a sketch slot's
       partition in CLEARING, READY, ACTIVE and RETIRING and taken in IDLE,
       and for the ring's partition while ``ENABLE`` is set and, after a
       disable, while the zeroing runs, and taken once it has finished. A
       non-empty mask and another slot's partition are free. The slot state
       or ``STATUS.MAINT_BUSY`` is read on both sides of each write, and a
       write that a state change brackets is not judged. The cleared bank and
       the ring read zero through AXI, the ring with no memory read, and the
       bank's counters match the model after its retire.
     - passes
   * - A mask emptied after a ring disable while a record is under way
     - ``top_stash_disable_mask``
     - With the second line of record 0 evicted, two beats are sent, the
       ring is disabled and the ring partition's ``PART_MASKp`` written with
       zero, and then the last two beats. ``STASH_PROD`` must reach 1 and the
       record must read back whole. The mask write must be refused.
     - passes since the fix of row F1 of *Fribourg-LLC design review*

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
     - At most 14 cycles in every slice. It measured 11 in each.
     - passes
   * - Reset walk
     - ``top_reset_access``
     - At most 1,024 cycles. ``STATUS.INIT_DONE`` read 1 at 513 cycles.
     - passes
   * - Fill bandwidth, streaming misses, 100-cycle memory
     - ``top_fill_bandwidth``
     - At least 16 GB/s, each fresh line read once, no SLVERR. It measured
       12.30 GB/s (12.32 GB/s in Verilator).
     - known failure
   * - Sketch, stash and combined throughput
     - ``top_perf_uniform``, ``top_perf_zipf``, ``top_perf_stash``,
       ``top_perf_swap``
     - See `Throughput targets`_
     - passes

Protocol-model counterexamples
==============================

*Fribourg-LLC protocol models*, section Directed tests, turns each
counterexample of its planted faults into a directed test. All of them are
slice tests except M3, which is also checked at the top level.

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
     - ``top_maint_pending``
     - INVALIDATE or CLEAN_INVALIDATE of a pending line beside two same-ID
       writes, both answered OKAY, later reads against the model
     - passes
   * - PC1, PC5
     - ``slice_pm_cb_inval``
     - An INVALIDATE right behind an ATOMIC drops the entry and the dirty
       line, the next read refills from memory, one fill
     - passes
   * - PC3
     - ``slice_cb_displace``
     - Every op on a displaced line sees its last update
     - passes
   * - PC4
     - ``slice_pm_cb_clean``
     - Memory holds the line after each CLEAN, the read after displacement
       returns it, one fill
     - passes
   * - PC6, MC3, M3
     - ``slice_pm_cb_maint_pending``
     - Maintenance on a line with an ATOMIC's fill pending is answered only
       after the fill, both updates applied once
     - passes
   * - PC7, MC1
     - ``slice_pm_cb_evict``
     - The eviction of a dirty buffered line writes back the update, and the
       refill returns it
     - passes
   * - PC8, MC4
     - ``slice_pm_cb_clean_victim``, ``slice_cb_victim``
     - A clean buffered victim frees its entry with no write-back, and the
       next read of the other line returns memory's data
     - passes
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

Each event below is a named ``cover property`` in a bound checker of
``rtl/chk``. Events that span the units of a slice are in
``frb_slice_chk``, which is bound to every slice. ``make coverage`` builds
every test with Verilator's user coverage, sums each point's hits over its
instances and tests in the merged database, and prints every point with its
hits. The target fails when a point was never hit, when a checker declares a
point that the database lacks or that this section does not name, when the
database holds a point that no checker declares, and on any database line
that it cannot read. Every ``cover property`` must carry a ``c_`` label.
The plan is met when every point is hit.

The last column names up to three of the tests that hit the point in the last
``make coverage`` run, directed tests first. The full list is written to
``build/coverage/point_tests.txt`` and the hits to
``build/coverage/points.txt``. The same covers are compiled in the simulator
with every test, which does not count them.

The last ``make coverage`` run, by ``.ci/run`` on a fresh clone of release
1.2.1, hit all 96 points. Line coverage of the RTL was 100% (619 of 619
points) and branch coverage 100% (894 of 894 points). The test columns below
were written from an earlier run, before the slice's events were registered,
and name tests that hit each point then, except the two points of a digest
waiting in the sketch engine's input register, which name the tests of the
last run.
Three points on two lines are waived in ``dv/coverage_waivers.txt``, with
their reasons: both arms of the MSHR list-read guard, whose else arm needs a
pool index that the op pool never issues, and the default arm of the stash
engine's register decode, which no 3-bit word select can reach.

Some points stand for their event through a condition that the checker can
see. ``c_first_cycle_transfer`` counts a flit taken at the first grant after
the walk, one cycle after issue is enabled, because grants are registered.
``c_stash_meets_read`` counts a STASH and a core read of one line passing T2
of one slice within eight cycles of each other, and does not itself see the
ring wrap. ``c_swap_while_clearing`` counts a swap held while the slot it
waits for is still CLEARING after its ARM. ``c_reset_ops_open`` is counted
per slice, so the reset of ``ports_reset``, which has no slice, is not in it.

Main path
---------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - A WRAP read burst that revisits its first line
     - ``c_wrap_revisit``
     - ``top_reset_mid_1``, ``ports_directed``, ``top_wrap_revisit`` and 38 more
   * - A read merged into a pending fill
     - ``c_read_merged``
     - ``slice_pm_p9``, ``slice_parked_writes``, ``slice_fill_err`` and 50 more
   * - Two writes of one source parked on one fill
     - ``c_two_writes_parked``
     - ``slice_parked_writes``, ``top_reset_mid_1``, ``top_wrap_revisit`` and 39 more
   * - A cancel that drops younger ops of its source in T0 or T1
     - ``c_cancel_drops_younger``
     - ``slice_pm_p3``, ``slice_mshr_full``, ``slice_wbb_full`` and 52 more
   * - A write-back entry freed in the cycle of a cancel for want of one
     - ``c_wbb_free_at_cancel``
     - ``slice_pm_p12``, ``slice_reset_mid``, ``slice_cb_random_press`` and 13 more
   * - An op reaching T2 with a line match on an MSHR freed by its last replay
     - ``c_t2_after_last_replay``
     - ``slice_pm_p2``, ``top_reset_mid_1``, ``top_amo_evict`` and 30 more
   * - A failed fill with parked ops, replayed with SLVERR
     - ``c_fill_err_parked``
     - ``slice_fill_err``, ``top_irq_meet``, ``slice_cb_fill_err`` and 10 more
   * - A failed write-back
     - ``c_wb_failed``
     - ``slice_wb_err``, ``top_irq_meet``, ``slice_cb_random_err`` and 3 more
   * - A write-back allocated while an older entry of its line is busy
     - ``c_wb_same_line_waits``
     - ``slice_wb_order``, ``top_amo_evict``, ``slice_cb_random`` and 9 more
   * - A fill held back by its line's write-back
     - ``c_fill_held_by_wb``
     - ``slice_wb_order``, ``slice_pm_m1``, ``slice_cb_displace`` and 29 more
   * - Every MSHR busy
     - ``c_mshr_all_busy``
     - ``slice_mshr_full``, ``slice_pool_full``, ``top_reset_mid_1`` and 22 more
   * - Every write-back entry busy
     - ``c_wbb_all_busy``
     - ``slice_pm_p12``, ``slice_pm_p3``, ``slice_wbb_full`` and 31 more
   * - Op pool full
     - ``c_pool_full``
     - ``slice_mshr_full``, ``slice_pool_full``, ``top_reset_mid_1`` and 43 more
   * - A miss in a two-way partition with one way pending
     - ``c_two_way_one_pending``
     - ``slice_two_way_pending``, ``top_amo_evict``, ``slice_reset_mid`` and 17 more
   * - A hit on a way outside the partition's mask, after the mask was narrowed
     - ``c_hit_outside_mask``
     - ``slice_mask_narrow``, ``top_mask_narrow``, ``top_maint_mask_narrow`` and 7 more
   * - A miss with an empty mask, and a read burst that returns both OKAY and SLVERR beats
     - ``c_empty_mask_miss``, ``c_read_burst_mixed_resp``
     - Every point: ``top_empty_mask``, ``top_mixed_1``, ``top_mixed_2`` and 1 more
   * - A full-line write miss
     - ``c_full_write_miss``
     - ``slice_pm_p12``, ``slice_pm_p3``, ``slice_wb_err`` and 83 more
   * - A reset with ops open in the slice
     - ``c_reset_ops_open``
     - ``slice_first_cycle``, ``top_reset_mid_1``, ``slice_reset_mid`` and 11 more
   * - A flit taken at the first grant after the walk
     - ``c_first_cycle_transfer``
     - ``slice_first_cycle``
   * - W beats taken ahead of their AW
     - ``c_w_before_aw``
     - ``top_mask_narrow``, ``top_empty_mask``, ``top_reset_mid_1`` and 75 more
   * - R beats of different fills interleaved at the memory port and at a slice
     - ``c_mem_r_interleaved``, ``c_fill_beats_interleaved``
     - Every point: ``top_amo_evict``, ``top_maint_ops_1``, ``top_amo_random_1`` and 15 more
   * - An interrupt event in the cycle of its own W1C clear
     - ``c_irq_event_meets_clear``
     - ``regs_directed``, ``top_irq_meet``
   * - A T0 offer held back outside the walk
     - ``c_t0_offer_blocked``
     - ``slice_pm_p12``, ``slice_pm_p2``, ``slice_pm_p5`` and 97 more

Atomic unit and coalescing buffer
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - ADD at 8-bit lanes, wrapping, unsigned and signed saturating
     - ``c_amo_add_lane8_wrap``, ``c_amo_add_lane8_usat``, ``c_amo_add_lane8_ssat``
     - Every point: ``slice_amo_lanes``, ``top_amo_arith``, ``slice_cb_random`` and 7 more
   * - ADD at 16-bit lanes in each add mode
     - ``c_amo_add_lane16_wrap``, ``c_amo_add_lane16_usat``, ``c_amo_add_lane16_ssat``
     - Every point: ``slice_amo_lanes``, ``top_amo_arith``, ``slice_cb_random`` and 7 more
   * - ADD at 32-bit lanes in each add mode
     - ``c_amo_add_lane32_wrap``, ``c_amo_add_lane32_usat``, ``c_amo_add_lane32_ssat``
     - Every point: ``slice_amo_lanes``, ``top_amo_arith``, ``slice_cb_random`` and 7 more
   * - SMAX at 8-bit lanes in each add mode
     - ``c_amo_smax_lane8_wrap``, ``c_amo_smax_lane8_usat``, ``c_amo_smax_lane8_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - SMAX at 16-bit lanes in each add mode
     - ``c_amo_smax_lane16_wrap``, ``c_amo_smax_lane16_usat``, ``c_amo_smax_lane16_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - SMAX at 32-bit lanes in each add mode
     - ``c_amo_smax_lane32_wrap``, ``c_amo_smax_lane32_usat``, ``c_amo_smax_lane32_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - UMAX at 8-bit lanes in each add mode
     - ``c_amo_umax_lane8_wrap``, ``c_amo_umax_lane8_usat``, ``c_amo_umax_lane8_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - UMAX at 16-bit lanes in each add mode
     - ``c_amo_umax_lane16_wrap``, ``c_amo_umax_lane16_usat``, ``c_amo_umax_lane16_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - UMAX at 32-bit lanes in each add mode
     - ``c_amo_umax_lane32_wrap``, ``c_amo_umax_lane32_usat``, ``c_amo_umax_lane32_ssat``
     - Every point: ``slice_amo_lanes``, ``slice_cb_random``, ``slice_cb_random_err`` and 6 more
   * - A lane held at its limit by sticky saturation, unsigned and signed
     - ``c_sticky_usat``, ``c_sticky_ssat``
     - Every point: ``slice_amo_lanes``, ``top_amo_arith``, ``slice_amo_examples`` and 17 more
   * - Every coalescing-buffer entry valid
     - ``c_cb_full``
     - ``slice_amo_lanes``, ``top_amo_arith``, ``slice_cb_displace`` and 24 more
   * - A line displaced from the full buffer
     - ``c_cb_displace``
     - ``slice_amo_lanes``, ``top_amo_arith``, ``slice_cb_displace`` and 21 more
   * - An atomic and a sketch update parked on a pending fill
     - ``c_atomic_parked``, ``c_sketch_parked``
     - Every point: ``slice_amo_examples``, ``slice_cb_fill_err``, ``slice_cb_random`` and 3 more
   * - An atomic replayed from a failed fill
     - ``c_atomic_fill_err``
     - ``slice_cb_fill_err``, ``slice_cb_random_err``
   * - A maintenance op on a dirty line held in the buffer
     - ``c_maint_dirty_buffered``
     - ``slice_cb_displace``, ``top_sketch_epochs``, ``slice_cb_victim`` and 19 more

Sketch engine
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - A slot in each state: IDLE, CLEARING, READY, ACTIVE, RETIRING
     - ``c_slot_idle``, ``c_slot_clearing``, ``c_slot_ready``, ``c_slot_active``, ``c_slot_retiring``
     - Every point: ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 21 more
   * - ARM from IDLE, and the clear ending in READY
     - ``c_slot_arm``, ``c_slot_cleared``
     - Every point: ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 22 more
   * - A first activation with no slot to retire, and a swap that retires the active slot
     - ``c_slot_first_swap``, ``c_slot_swap``
     - Every point: ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 13 more
   * - RETIRE by command, and a retire ending in IDLE
     - ``c_slot_retire_cmd``, ``c_slot_retired``
     - Every point: ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 19 more
   * - A swap held because the next slot is not READY
     - ``c_swap_held``
     - ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 8 more
   * - A digest older than the active epoch dropped while the engine is enabled
     - ``c_late_digest_dropped``
     - ``top_sketch_epochs``, ``sketch_drops``, ``sketch_random`` and 3 more
   * - A RETIRE accepted while a digest of the active bank waits in the input register
     - ``c_retire_behind_digest``
     - ``top_sketch_flush_start``, ``top_sketch_flush_fills``
   * - A ``SKETCH_EPOCH`` write accepted while a digest of the active bank waits in the input register
     - ``c_epoch_write_behind_digest``
     - ``top_sketch_flush_epoch``

Stash engine
------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - A record dropped because the ring is full
     - ``c_stash_full_drop``
     - ``top_stash_meet``, ``stash_full``, ``stash_cons`` and 9 more
   * - A record that wraps to the ring's first line
     - ``c_stash_ring_wrap``
     - ``top_stash_meet``, ``stash_full``, ``stash_cons`` and 4 more
   * - A short and a long malformed packet
     - ``c_stash_short_record``, ``c_stash_long_record``
     - Every point: ``stash_framing``, ``stash_random``, ``stash_random_stall`` and 5 more

Maintenance
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - CLEAN by line range and by partition
     - ``c_maint_clean_by_range``, ``c_maint_clean_by_partition``
     - Every point: ``top_maint_ops_1``, ``maint_random``, ``maint_random_no_stall`` and 4 more
   * - INVALIDATE by line range and by partition
     - ``c_maint_invalidate_by_range``, ``c_maint_invalidate_by_partition``
     - Every point: ``maint_directed``, ``top_maint_ops_1``, ``maint_random_long_acks`` and 4 more
   * - CLEAN_INVALIDATE by line range and by partition
     - ``c_maint_clean_invalidate_by_range``, ``c_maint_clean_invalidate_by_partition``
     - Every point: ``maint_directed``, ``top_maint_ops_1``, ``maint_random`` and 5 more
   * - ZERO by line range and by partition
     - ``c_maint_zero_by_range``, ``c_maint_zero_by_partition``
     - Every point: ``top_maint_ops_1``, ``maint_random``, ``maint_random_long_acks`` and 2 more
   * - A slice request of the controller held back
     - ``c_backpressure``
     - ``top_stash_meet``, ``top_sketch_epochs``, ``top_maint_mask_narrow`` and 32 more
   * - An engine's command and a software command completed
     - ``c_engine_done``, ``c_sw_done``
     - Every point: ``maint_directed``, ``maint_random``, ``maint_random_long_acks`` and 9 more

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Event
     - Point
     - Tests that hit it
   * - An atomic or sketch update that misses while its line waits in the write-back buffer (evicted)
     - ``c_update_during_evict``
     - ``top_amo_evict``, ``slice_cb_random``, ``slice_cb_random_err`` and 5 more
   * - An atomic or sketch update that parks on a fill whose beats have begun (refilled)
     - ``c_update_during_refill``
     - ``top_amo_evict``, ``slice_cb_random``, ``slice_cb_random_err`` and 4 more
   * - A saturated 16-bit lane beside a lane that still counts in one atomic
     - ``c_sat16_beside_counting``
     - ``slice_amo_lanes``, ``top_amo_arith``, ``top_amo_evict`` and 12 more
   * - A stash write and a core read of one line within eight cycles in T2
     - ``c_stash_meets_read``
     - ``top_stash_meet``, ``slice_cb_fill_err``
   * - An epoch swap held while the retired bank is being cleared
     - ``c_swap_while_clearing``
     - ``top_sketch_epochs``, ``sketch_drops``, ``sketch_modes`` and 8 more
   * - A maintenance op by partition acting on a line in a way removed from the mask
     - ``c_maint_removed_way``
     - ``top_maint_mask_narrow``

Atomics, streams and maintenance
================================

The tests below cover the units built after the first plan: the atomic unit
and coalescing buffer, the sketch engine, the stash engine and maintenance.
Each case is required by *Fribourg-LLC interface* or by a row of
*Fribourg-LLC design review*. Every test named here passed in the simulator and
in Verilator in the last full run.

Atomic unit and coalescing buffer
---------------------------------

The slice tests check their lines exactly against the slice reference, which
applies every atomic and sketch update with the lane arithmetic. The top-level
tests check results and AtomicLoad old values through the model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``slice_amo_lanes``
     - Every op, size and offset in every lane mode, as AtomicStore and
       AtomicLoad, back to back on a few lines, with writes and reads between
   * - ``slice_sketch_lanes``
     - Sketch updates with mixed-sign increments at the lane limits in every
       lane mode, back to back on one counter
   * - ``slice_amo_examples``
     - The examples of *Fribourg-LLC interface*, section Atomic and sketch
       arithmetic, with their values written out, and the sticky limits
   * - ``slice_amo_carried_mode``
     - Four AtomicLoads back to back on one word of one partition, each
       carrying another mode, on a missing and then a resident line: each
       result follows its own mode, with the values written out
   * - ``slice_cb_displace``
     - Buffer full, then an update that displaces a line, followed at once by
       a READ, an ATOMIC and a CLEAN_INVALIDATE of that line (row 1)
   * - ``slice_cb_victim``
     - A buffered line chosen as a victim, clean after a CLEAN and dirty under
       a FULL WRITE, a STASH and a ZERO, each followed by a read (row R2)
   * - ``slice_cb_fill_err``
     - Ops parked on a failed fill: those ahead of a STASH answer SLVERR, the
       STASH and the ops behind it answer OKAY (rows D and R6)
   * - ``slice_cb_hot_line``
     - 100 atomics and sketch updates to one line cost one macro read and one
       macro write of each half per residence
   * - ``slice_cb_random``, ``slice_cb_random_err``,
       ``slice_cb_random_reset``, ``slice_cb_random_press``
     - Random reads, writes, atomics, sketch updates and cleans in a few sets,
       with fill errors, a reset in mid-traffic, and heavy backpressure
   * - ``ports_atomic``, ``ports_atomic_backpressure``,
       ``ports_atomic_full_rate``
     - Random bursts with many writes turned into atomics: flits, R and B
       beats and responses against the AXI rules, and the mode each ATOMIC
       flit carries
   * - ``ports_atomic_mode_churn``, ``ports_atomic_mode_churn_stall``
     - The same while partition modes change: each ATOMIC flit carries the
       mode of its partition at its AW
   * - ``top_atomic``
     - Every supported ADD, SMAX and UMAX as AtomicStore and AtomicLoad, 1 to
       8 bytes, five lane modes, and a set of refused encodings and shapes
   * - ``top_amo_ops``
     - Six ops, four sizes and nine lane modes at every aligned offset from
       both ports, 216 combinations, with loads beside reads of other IDs
   * - ``top_amo_refused``
     - Every encoding from 0x10 to 0x3F that is not performed, Swap and
       Compare of several lengths, and refused shapes: 132 atomics answer
       SLVERR on B and every R beat and write nothing
   * - ``top_amo_arith``
     - 29 hand-worked cases, sticky limits of both signs among them, checked
       in the model and through the block, and a saturated 16-bit lane beside
       counting lanes after 300 adds from one port and from both
   * - ``top_amo_evict``
     - Atomics from both ports on counters of a two-way partition while other
       traffic evicts them, with short and then long memory latency
   * - ``top_amo_hot``
     - 3,000 atomics on two lines from both ports: the resident line is never
       read from memory, the cold one once, and ``CNT_HIT`` plus ``CNT_MISS``
       equals the number of accesses
   * - ``top_amo_random_1`` to ``_3``
     - Random traffic with atomics, fill and write-back errors, and a reset in
       mid-traffic, with every counter checked after each round
   * - ``top_mix_short``
     - A short mix of random bursts and atomics from both ports (60 bursts and
       120 atomics a port unless ``+mix_plain`` or ``+mix_atomics`` is given),
       with every counter checked at the end. It is short enough to run on
       the netlist too (``gls_mix_short``)
   * - ``top_amo_mode``
     - Every lane mode in turn on one counter, then ``PART_MODE`` writes while
       eight atomics are in flight: each takes the old mode or the new one
   * - ``top_amo_mode_race_1``, ``_2``
     - 480 rounds of 1-, 2- and 4-byte atomics (and some of 8) from both ports
       while ``PART_MODE`` switches lane width and add mode: each is performed
       with the old mode, with the new one, or refused as narrower than the
       lane of the mode it used, and the bytes beside it keep their values
   * - ``top_amo_displace``, ``top_amo_displace_maint``
     - A displacement aimed at eight lines in turn, with an AtomicLoad and a
       read right behind it, and a CLEAN_INVALIDATE in the second (row 1)
   * - ``top_amo_victim``, ``top_amo_victim_maint``
     - A buffered line, clean or dirty, loses its one way to a read miss, and
       is read and updated again; the second also cleans it first (row R2)

Where atomics from both ports meet on one counter, the test reads the counter
back at the end and accepts it when some order of its atomics gives that value.
In the last run ``top_amo_mode`` saw 58 atomics take the old mode and 38 the
new one (81 and 15 in Verilator), and ``top_amo_hot`` counted 2,976 hits and
25 misses.

Sketch engine
-------------

The engine is tested on its own by ``dv/unit/sketch``, described above. At the
top level the stream model hashes every accepted digest, applies its updates
in digest order and compares every counter of a bank with memory when the
slot reads IDLE.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``top_sketch_flush_1`` to ``_3``
     - Five or six epochs each, all nine lane modes and K from 6 to 12 among
       them, count-min and count-sketch, increments of up to 65,535 beside
       small ones. Every bank is checked after its retire, with no drop.
   * - ``top_sketch_epochs``
     - Digests while disabled, older ones and one past the serial-arithmetic
       edge dropped and counted. A newer digest is taken and held while slot
       ``NEXT`` is not armed and the port holds the rest, ``SWAP_WAIT`` reads 1
       until the slot is READY, and a held digest is dropped on disable.
   * - ``top_sketch_reset``
     - Reset in mid-stream, a digest offered from reset taken within 16 cycles
       of ``INIT_DONE`` and dropped, then an ARM during the walk and an epoch
   * - ``top_sketch_zero``
     - Two sparse epochs on one bank range with every bank line evicted in
       mid-epoch; untouched counters read zero in memory (row 3)
   * - ``top_sketch_bank_top``
     - A count-min bank of 16-bit counters and a count-sketch bank of 32-bit
       counters that each end exactly at 2^40: an ARM one 256-byte group
       higher is refused, the ARM at 2^40 is taken, and 600 digests later the
       retired counters in memory match the model
   * - ``top_sketch_drop``
     - Updates to a bank whose lines were evicted, with every fill of those
       lines failing: 40 drops in ``CNT_UPDATE_DROP``, with
       ``IRQ_STATUS.UPDATE_DROP`` and ``FILL_ERR`` set. After the retire every
       counter in memory matches the model, which applies none of the dropped
       updates.
   * - ``top_sketch_flush_start``
     - One digest starts a count-min bank (K = 7, 32-bit wrapping lanes, a
       memory latency of 40 cycles). ``SKETCH_CTRL`` is then cleared and
       RETIRE follows in the next APB transfer, at offsets 0 to 12 from the
       handshake and again from the ``SLOT_STATUS`` read that shows the bank
       ACTIVE. ``CNT_DIGEST_DROP`` must stay at zero and all 512 counters must
       hold the exact sums. A RETIRE may be refused only before the slot has
       read ACTIVE, and is then written again once it does.
   * - ``top_sketch_flush_fills``
     - The same flush from the last handshake, after 48 digests sent back to
       back into a bank on a one-way partition, with a memory latency of 300
       cycles, while reads of other lines in the bank's sets push bank lines
       out. The port must hold digests back at least once, so that updates
       wait for fills.
   * - ``top_sketch_flush_epoch``
     - Slot 0 ACTIVE at epoch E and slot 1 READY. In case A a digest of E + 1
       starts a bank swap with ``SKETCH_CTRL`` cleared right behind its
       handshake, and ``SKETCH_EPOCH`` is written to E + 2 while the new
       bank's seeds load. Case B writes E instead. Case C sends 48 digests of
       E as in ``top_sketch_flush_fills``, with slot 1 READY, and writes
       E - 1 while the last one waits for room. RETIRE of the ACTIVE slot
       follows each write. At every offset ``CNT_DIGEST_DROP`` must stay at
       zero, ``SLOT_STATUS`` and ``SKETCH_EPOCH`` must read as in the model
       (no swap in case C), and every counter of each retired bank must hold
       the exact sums.
   * - ``top_streams``
     - Both stream ports offered data for 2,000 cycles with both engines off:
       each digest and record taken is counted as dropped (2,000 digests and
       500 records in the last run)

In the three flush sweeps every offset starts from reset with a new bank, and
the test fails unless each offset has had its bank check and its drop check.
At offset d from the handshake, the setup phase of the disable falls d cycles
after the handshake cycle, so the write completes d + 1 cycles after it. At
offset 0 the digest is offered together with the disable once ``dig_tready``
reads high, and the round is repeated, up to four times, when the handshake
misses that cycle. From the ``SLOT_STATUS`` read, offset d leaves d idle
cycles between the read and the disable, which then completes d + 2 cycles
after the read.

In ``top_sketch_flush_epoch`` the last digest is offered together with the
clear, as at offset 0 above. Offset d leaves d idle cycles between the
completion of the clear and the ``SKETCH_EPOCH`` write, which then completes
d + 2 cycles after the clear. An offset counts only when ``dig_tready`` is
still low in the cycle in which that write completes, so that the digest is
still in the engine when the epoch changes. Otherwise the round is repeated,
up to six times. The test also counts the bank checks (two in cases A and B,
one in case C) and the three register checks of every offset, and fails if
any is missing. It failed on the design before an accepted ``SKETCH_EPOCH``
write kept the waiting digest's bank, which dropped the digest in cases A
and B and swapped to slot 1 in case C.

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
       2^40 whose zeroing reaches its last line, an enable on an empty mask
       (row D)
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
       30 cycles: 6,000 beats in 6,000 cycles in both, with no drop

At the top level every ring enable checks that ``stash_tready`` stays low until
``STATUS.STASH_READY`` reads 1, and a watcher fails the test on any memory
read of a ring line.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``top_stash_ring``
     - Packets of 1 to 6 and 9 beats, each record read through AXI once
       ``STASH_PROD`` shows it, a full ring, and a disable during a record:
       padding, cuts, ``STASH_DROP`` and ``STASH_MALFORMED`` against the model
   * - ``top_stash_cons``
     - Stale and future ``STASH_CONS`` values refused, then the ring filled
       with no unread record overwritten (row 8)
   * - ``top_stash_meet``
     - Reads of ring lines while records overwrite them over several laps:
       each read returns a whole old or a whole new record line
   * - ``top_stash_reset``
     - Reset in mid-stream, a beat offered from reset taken within 16 cycles
       of ``INIT_DONE`` and dropped, then a ring enabled during the walk
   * - ``top_stash_ring_top``
     - A ring of 64 records that ends exactly at 2^40, after an enable one
       record higher is refused: every ring line, the last line below 2^40
       included, reads zero with no memory read, and 80 records over more
       than one lap read back as the model predicts

The ``PART_MASK`` and ``STASH_CTRL`` refusals of row D are checked at the top
level by ``top_regs_map``, and the STASH parked behind a failing fill by
``slice_cb_fill_err``.

Maintenance
-----------

The model of *Fribourg-LLC interface*, section Maintenance, is in the stream
model: a ZERO, an INVALIDATE or a CLEAN_INVALIDATE acts on the reference as a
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
       command. Some command must start with a write-back waiting for its B.
   * - ``top_maint_wb_wait``
     - A dirty line evicted by a miss waits in the write-back buffer, with
       its B held for 2,000 cycles, while CLEAN or CLEAN_INVALIDATE runs
       over a range that holds it (row B)
     - ``MAINT_STATUS.DONE`` is not set before that write-back has its B
       (2,010 cycles after the AW in the last run), and memory holds the
       line's data when it is
   * - ``top_maint_zero``
     - ZERO by range over resident and missing lines, then eviction and a
       read (row 3), ZERO by range with an empty mask, and two empty ranges
     - No memory read for missing lines, zero lines written back and read
       back as zero, missing lines unchanged with ``MAINT_STATUS.ERR`` set,
       empty ranges done within 32 cycles with ``ERR`` cleared
   * - ``top_maint_busy``
     - Register fields, strobes and reserved bits, ``MAINT_CMD`` written
       without START, then writes to every command register during a long
       CLEAN
     - Fields kept and read back, each write while BUSY refused with PSLVERR
       and nothing changed, ``DONE`` cleared by the next start, ``irq``
       follows ``MAINT_DONE``
   * - ``top_maint_reset``
     - A ZERO, a slot ARM and a ring enable written during the reset walk
       (row 10), and a reset in the middle of a CLEAN_INVALIDATE over 1 MiB
     - The commands wait for the walk and then complete, reset empties the
       queue and writes nothing back, an APB read in the first cycle after
       reset and an AXI access in the first cycle after the walk are served
   * - ``top_maint_pending``
     - Read miss to A, then INVALIDATE or CLEAN_INVALIDATE of A and two
       same-ID writes to A before the fill returns (row 5)
     - Both writes complete and a later read agrees with the reference
   * - ``top_maint_wb_order``
     - A CLEAN puts version 1 of a line in one write-back entry, a core
       writes version 2 and a miss evicts it, with write responses in any
       order (row 2)
     - Memory ends with version 2. All 12 rounds had two write-backs of one
       line in the last run.
   * - ``top_maint_range_top``
     - ``MAINT_END_HI`` written with all ones and with bit 8 and other bits
       set, then ZERO and CLEAN by ranges that end at 2^40 over the top 32
       lines, resident dirty and missing
     - ``MAINT_END_HI`` reads back nine bits as written. ZERO reads no
       memory and every line of the range, the last line below 2^40
       included, reads zero. With bit 8 set the end is 2^40 whatever
       ``MAINT_END_LO`` holds. After the CLEAN memory holds the latest data
       of every line, and the last line has been written back.
   * - ``top_maint_mask_narrow``
     - A partition's mask narrowed while it holds lines in the removed ways
     - The lines keep hitting, allocations use the new ways only, and
       CLEAN_INVALIDATE and ZERO by partition reach the lines in the removed
       ways

There is no slice test of maintenance on a pending line (M3) or of the CLEAN
variant of row 2; both cases are covered at the top level only. The checks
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

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``top_regs_map``
     - Every register after reset with no wait state outside ``SLOT_DATA``,
       977 unmapped addresses read and written, every field with its reserved
       bits, and each refusal of *Fribourg-LLC interface*, section Register
       map, including the ``PART_MASK`` write that would empty an enabled
       ring's partition. ``SLOT_DATA`` took no wait state in the last run.
   * - ``top_irq_events``
     - Every ``IRQ_STATUS`` bit raised from its event, and ``irq`` checked
       against the enables and the W1C clear
   * - ``top_irq_meet``
     - A clearing write of ``FILL_ERR`` aimed at the cycle of its event and
       the cycles around it, and ``irq`` as the OR of the enabled bits
   * - ``top_apb_reset``
     - A register read in the first cycle after each of three resets, and
       every built register during the walk with no wait state
   * - ``top_mixed_1`` to ``_3``
     - Six phases of reads, writes and atomics on both ports, digests with an
       epoch swap each phase, stash records, one maintenance command each
       phase, register changes between phases, memory errors and a reset in
       mid-traffic. Each retired bank is compared with the model.

The maintenance controller alone is tested by ``dv/unit/maint``, described
above, with the slices replaced by models, so those tests do not replace the
tests in this table.

Throughput targets
------------------

Sketch rates are measured from the first accepted digest to the last, and in
``top_perf_stash`` over the window from the first stash beat to the last. The
figures are from the last run, in the simulator and, in brackets, in
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Case
     - Result
   * - ``top_perf_uniform``
     - 20,000 digests of uniform random flows, bank resident, from the first
       digest of a READY bank
     - 0.969 (0.968) row updates a cycle per slice against at least 0.45.
       Passes.
   * - ``top_perf_zipf``
     - 20,000 digests of a Zipf 1.1 mix over 100,000 flows, bank resident
       (row 11)
     - 0.968 (0.966) row updates a cycle per slice against at least 0.8.
       Passes.
   * - ``top_perf_stash``
     - 900 four-beat records at full rate beside Zipf 1.1 digests, from the
       first record after the zeroing of a 1,024-record ring (rows E, R1)
     - One stash beat a cycle over 3,600 beats with no record dropped, and
       0.824 (0.827) row updates a cycle per slice against 0.8. Passes.
   * - ``top_perf_swap``
     - An epoch swap while a bank of 1,024 dirty lines retires (rows 12, R4)
     - The new bank took 0.738 (0.719) digests a cycle over the 3,809 cycles
       of the retire and 0.942 (0.939) over its epoch. The rate is printed,
       not judged. Passes.
   * - ``make synth`` flop report
     - The complete slice with the coalescing buffer, atomic unit and its
       share of the shared units (rows 13, R5)
     - Under 12,000 flops a slice. Not part of the test run reported here.

No test measures the sketch rate beside misses that hold every MSHR (row 14).

Gaps in the checks
------------------

* No test checks the limits of 32 read visits and 16 write bursts a port.
* The slice reference checks only in part that a read does not mix two
  writes within one line visit. The top-level model checks every read visit
  as a whole, but the memory images of the maintenance checks byte by byte.
* The slice reference stops checking reads of a line once a write-back of it
  has failed, and leaves the line out of the final memory comparison.
  ``slice_wb_err`` checks the read after a failed write-back directly.
* Reads after a reset are checked against memory alone, so dirty data that
  stayed in the cache would be caught. A write-back of that data after the
  reset would not be.
* ``top_retry_block`` prints, but does not judge, how long the hits of one
  port take while the other port's misses fill the MSHRs.
* No test sends an access to a line while its MSHR's list replays behind a
  STASH on a failed fill (row R6), and none confirms that a bank line is in
  the write-back buffer when a retire ends (row B).

Open points in the specification
================================

*Fribourg-LLC interface* leaves the points below open. The tests settle each
one way, as stated, and a different reading would need the tests changed.

* A dropped stash packet that is also malformed: the model counts it in both
  ``STASH_DROP`` and ``STASH_MALFORMED``.
* No bound is given on the latency of the first transfer after the reset
  walk: the tests allow 16 cycles after ``STATUS.INIT_DONE`` reads 1.
* ``IRQ_STATUS.SLOT_IDLE`` and ``SLOT_READY`` do not name the slot: the tests
  read ``SLOT_STATUS`` to find it.
* The order in which a bank's updates take effect, which matters in the
  saturating modes: the tests compare each bank with the updates applied in
  digest order.
* The start point of the throughput targets: the tests measure from the first
  accepted digest or the first stash beat.
* The number of R beats for AWATOP 0x38 and 0x39: the tests send these with
  AWLEN 0.
* Whether a refused atomic is a counted line operation: the tests count only
  supported atomics in ``CNT_HIT`` and ``CNT_MISS``.
* A ``PART_MODE`` change that makes an atomic in flight narrower than the lane:
  the tests that change the mode in flight use 8-byte atomics.
* Whether an atomic that leaves the data unchanged makes the line dirty: the
  test of row R2 passes either way.
* Empty-range maintenance "completes at once": the tests allow 32 cycles.
* ``MAINT_CMD`` written without START: the tests expect the fields to be kept
  and read back.
* A ring disabled while its zeroing runs: ``top_part_mask_engines`` expects
  the zeroing to run to its end and leave every ring line zero and resident,
  and expects ``PART_MASK`` writes that empty the ring's partition to be
  refused until then. With no other maintenance queued, the test takes
  ``STATUS.MAINT_BUSY`` as the sign that the zeroing has finished.
* A FIXED read whose beats fall in one line is one line visit by the
  definition of *Fribourg-LLC interface*, section Line visits, so the model
  requires its beats to return the same values for the same bytes.
* The order of a write burst's two visits of one line: the model lets a read
  see either visit without the other.

# Fribourg-LLC

Fribourg-LLC is a 2 MiB, four-slice, 16-way shared last-level cache for a
network telemetry processor, written in SystemVerilog for ASAP7 at 400 MHz.
It performs AXI5 atomic add and max and sketch-counter updates in the cache,
splits its ways into eight run-time partitions, stashes sampled packet
headers from a stream into a ring of cache lines, and runs clean, invalidate
and zero commands by partition or address range.

The repository also holds two companion blocks of the cache, each used on
its own: an in-network reduction engine (section Reduction engine) and a
multipath congestion-control and pacing engine (section Congestion-control
engine). They share only the generic FIFO, RAM wrappers and arbiter with the
cache and with each other.

This is release 1.2.3. It contains the three blocks with every feature
below. Section Release 1.2.3 says what changed since release 1.2.2 and how it
was checked, section Release 1.2.2 what changed since release 1.2.1, section
Release 1.2.1 what changed since release 1.2, section
Release 1.2 how the congestion-control engine was signed off, section Release
1.1 how the reduction engine was and section Release 1.0 how the cache was,
and each says which checks were not run or did not pass. The RTL of the
reduction engine is the same as in release 1.1, and that of the cache as in
release 1.2.1.

```
 s0_axi ─► ingress 0 ─ tracker 0 ─┐              ┌─ slice 0 ─┐
 s1_axi ─► ingress 1 ─ tracker 1 ─┤              ├─ slice 1 ─┤
 dig ────► sketch engine ─────────┼── crossbar ──┤           ├─ memory ─► m_axi
 stash ──► stash engine ──────────┤              ├─ slice 2 ─┤  interface
 apb ────► registers ─ maintenance┘              └─ slice 3 ─┘

 slice: op pool ─► tag pipeline (T0-T2) ─► data stage ─► responses
        MSHRs, write-back buffer, coalescing buffer with the lane ALU
```

## Features

| Feature | Detail |
|---|---|
| Capacity | 2 MiB in four slices of 512 sets x 16 ways x 64-byte lines, XOR-folded slice hash |
| Core ports | Two AXI5 subordinates, 256-bit data, 40-bit address, 8-bit ID, AxUSER partition; INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned transfers, W before AW, per-ID order kept across slices, each read line visit returned from one state of its line |
| Atomics | AtomicStore and AtomicLoad with ADD, SMAX and UMAX on 1 to 8 bytes, in packed lanes of 8, 16 or 32 bits chosen per partition, with wrapping, unsigned or signed sticky saturation; an 8-line coalescing buffer a slice; every other AWATOP answers SLVERR |
| Sketch engine | One digest a cycle expanded into four row updates, one a slice, over count-min or count-sketch with H3 row hashes; two banks that swap by epoch, each cleared at arm and written back at retire |
| Stash engine | 128-byte header records written as whole lines into a ring of 2 to 16,384 records without a memory read, producer and consumer pointers, drop and malformed counts |
| Maintenance | CLEAN, INVALIDATE, CLEAN_INVALIDATE and ZERO by partition or line range up to the top of the address space, one walker a slice, completion after the write-backs it depends on |
| Partitions | Eight run-time way masks with tree-PLRU replacement inside each mask; lines in removed ways keep hitting; a miss with an empty mask answers SLVERR; a mask that the engines' own work still needs cannot be emptied |
| Misses | 16 MSHRs a slice with merging and in-order replay (atomics and sketch updates included), allocation without a memory read for full-line writes, stash lines and ZERO, 8-entry write-back buffer a slice with same-line ordering |
| Errors | A failed fill answers SLVERR to every waiting access and leaves the line invalid; a failed write-back is counted and raises the interrupt |
| Memory port | One AXI4 manager, 256-bit data, whole-line transfers, responses in any order |
| Registers | APB4 register map with partition, sketch, stash and maintenance registers, event counters and a level interrupt; C header `sw/frb_regs.h` with a helper for the address of a sketch counter |

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the protocol models `doc/protocol_models.rst`, the
review of the plan `doc/design_review.rst` and the test plan
`doc/test_plan.rst`. The RTL is in `rtl/` (`rtl/frb_rtl.f` lists it), bound
checkers in `rtl/chk/`, macro simulation models in `rtl/sim/`, the register
header in `sw/`, the testbenches in `dv/`, the formal proofs in `formal/`,
the protocol models in `model/`, the synthesis constraints in `syn/` and the
layout settings in `pnr/`.

## Building and testing

The continuous-integration run, `.ci/run`, installs what it needs and calls

```
make lint elab
make formal &
make mutants coverage test
```

with the formal proofs running beside the other three targets, and fails
when any of them fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size block, on the 64-set layout size and on each of the two engines |
| `make test` | Every self-checking test in `dv/*/tests.txt` and `dv/unit/*/tests.txt`, in the simulator and then in Verilator, with assertions on and a random start state; tests in `dv/known_failures.txt` are reported as expected failures |
| `make elab` | Synthesis reads the whole design and each engine, and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes. Seven are full proofs (FIFO order, write-back buffer order and ownership, maintenance completion order and start bound, walker drain, one coalescing-buffer entry a line, one MSHR a line, the op pool's issue wait bound) and four are bounded checks, each with its depth (no array read of a line that a dirty buffer entry holds, the order tracker's per-ID read order, MSHR replay order, op pool order). Three more are full proofs of the reduction engine (the accumulator's write queue and bypasses, the slot table's decision and bypass, and the wait bounds of the accumulator's head op and the slot table's input), and five are full proofs of the congestion-control engine (the tick schedule, grant legality, the scheduler's readiness and round-robin progress, and the pipeline's one-event-a-flow interlock). The proofs run side by side, up to `JOBS` at once. Any failed, timed-out or undecided proof fails |
| `make mutants` | Runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, against its test. Each block may have two surviving rows waived, with the reasons in `dv/mutants/waivers.txt` |
| `make coverage` | Runs every test of `make test` in Verilator with line, branch and user coverage and every flop started at zero, then reports, for each block, the covered points of each file in `rtl/`, `rtl/reduce/` and `rtl/cc/` and the hits of every cover point of the checkers in `rtl/chk/`, `rtl/reduce/chk/` and `rtl/cc/chk/` (in `build/coverage/`). It fails when a block is below 90% line or branch coverage, and when a cover point of *Fribourg-LLC test plan*, *Fribourg-LLC reduction engine test plan* or *Fribourg-LLC congestion-control engine test plan*, section Cover points, is missed or missing. Exclusions and their reasons are in `dv/coverage_waivers.txt` |
| `make synth` | Full-size synthesis to ASAP7 with the SRAM macros: flops per slice and per block, worst paths (in `build/synth/`), then the reduction engine's synthesis (`make synth-reduce`, in `build/synth/reduce/`) and the congestion-control engine's (`make synth-cc`, in `build/synth/cc/`) |
| `make gls` | Runs the tests of `dv/top/tests_gls.txt` on the netlist of `make synth`, from unknown start values, with the macro models and the PDK's cell models and no delays, and checks that the control outputs are known from reset on (in `build/gls/`). It synthesizes first when the netlist is missing or older than its inputs |
| `make gls-reduce` | The same for the reduction engine: the tests of `dv/reduce/tests_gls.txt` on the netlist of `make synth-reduce` (in `build/gls/reduce/`) |
| `make pnr` | Layout of one slice at 64 KiB: synthesis, place and route at both corners, the sign-off check and the equivalence check of the routed netlist (in `build/pnr/`; not part of CI) |
| `make pnr-reduce` | Layout of the whole reduction engine at full size, with the same steps (in `build/pnr-reduce/`; not part of CI) |
| `make gls-cc` | The same as `make gls-reduce` for the congestion-control engine: the tests of `dv/cc/tests_gls.txt` on the netlist of `make synth-cc` (in `build/gls/cc/`) |
| `make pnr-cc` | Layout of the whole congestion-control engine at full size, with the same steps (in `build/pnr-cc/`; not part of CI) |
| `make model` | Model-checks the four Murphi models in `model/`, two of the cache and two of the reduction engine (needs the Debian package `rumur`; not part of CI) |

The tools behind each step and their versions are described in
`tools/README.rst`.

## Release 1.2.3

Release 1.2.3 repairs the congestion-control engine's doorbell window. It
adds no feature.

* No pass decides a grant of a flow while a doorbell of the flow that the
  window requires is still queued. The pass that takes the intake's head
  takes every doorbell of its flow with it, wherever it sits in the queue,
  and applies or drops each in arrival order against the room below
  2^32 - 1, so it always settles its flow. A tick's refresh pass that takes
  no doorbell decides a grant only when its flow has none queued
  (*Fribourg-LLC congestion-control engine architecture*, section Doorbell
  window). Near 2^32 unsent bytes a doorbell is now dropped where the
  window's order drops it, and no `STATE_UNSENT` read shows a grant without
  a doorbell that its window requires (`cc_doorbell_window_split`, which
  failed in 74 of 432 and 36 of 216 cases before the repair).
  `cc_doorbell_runs_split` passes and has left the known failures. The top
  checker's new `a_doorbell_window` judges every grant against its own copy
  of the intake's queue.
* A flow near 2^32 unsent bytes under a steady stream of doorbells is
  granted once every 7.07 to 7.38 cycles (`cc_doorbell_overflow_stream`),
  the first grant of a doorbell near 2^32 comes within 22 cycles at every
  offset from its tick (`cc_latency_runs_overflow`), and `BUSY` falls within
  its bound after a disable behind doorbells that each overflow. Both new
  tests failed before the repair.
* A doorbell pass that enters without a grant credit keeps the doorbells'
  turn, so a flow whose doorbells stay queued still finds credits while the
  grant FIFO is nearly full. See Known issues for the figures.
* The latency figures are unchanged: 22 cycles for the first doorbell of a
  run at every offset, and 28 and 29 cycles at K = 4 for a doorbell behind a
  pass of its own flow (`cc_latency_behind_pass`, listed). Flows whose
  doorbells are interleaved at the full intake rate keep their rates
  (`cc_doorbell_interleaved`).
* A review of the repair's first plan found that a pass whose run did not
  fit below 2^32 would leave such a flow without grants. The design that was
  built applies the run in order instead (*Fribourg-LLC design review*,
  section Doorbell window, rows N1 to N10).

Each check below was run on the RTL of this release, and the
continuous-integration run was made on a fresh clone with an empty HOME. The
commit after it changes only this README.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 109 test bugs (105 killed, 4 waived), 19 formal checks, coverage of the three blocks and 308 tests in both simulators (610 of 616 runs pass, `top_fill_bandwidth`, `cc_latency_behind_pass` and `cc_doorbell_credit_share` fail as listed), in 24 min on 8 cores |
| Synthesis of the congestion-control engine, flop limit and timing estimate | `make synth-cc` | passes: 5,743 flops, layout estimate +14.4 ps |
| Netlist tests of the engine and known outputs from an unknown start | `make gls-cc` | passes, 44 of 44 tests |
| Layout of the whole engine, both corners, routing and DRC | `make pnr-cc` | passes, at the first attempt |
| Equivalence of the routed engine with its RTL | `make pnr-cc` | proved |

These checks were not run or did not pass:

* `cc_latency_behind_pass` and `cc_doorbell_credit_share` fail, as listed in
  `dv/known_failures.txt`, and are not in the engine's netlist test list.
* The cache's and the reduction engine's synthesis, netlist tests and
  layouts were not run again, because their RTL did not change.
* The protocol models (`make model`) were not run again. They do not model
  the congestion-control engine.
* The routed netlists have not been simulated.

## Release 1.2.2

Release 1.2.2 repairs the congestion-control engine's grant latency for
several doorbells of one flow and corrects one field of the cache's
specification. It adds no feature.

* The doorbell intake reports the doorbells of the head's flow queued right
  behind the head, and the pass that takes the head applies them with it
  when none of them can take the unsent bytes past 2^32 - 1
  (*Fribourg-LLC congestion-control engine architecture*, section Doorbell
  window). Runs of 2 to 8 doorbells and of 64, 1 to 8 cycles apart, get
  their first grant within 22 cycles at every offset from 12 cycles before
  to 8 cycles after the flow's tick, and within 10 beside a disabled flow's
  age refresh (`cc_latency_runs`, which reached 463 cycles before the
  repair). `cc_latency_pair` passes and has left the known failures. New
  tests of runs against overflow, order, `BUSY`, other flows' doorbells and
  random bursts (`cc_doorbell_runs_*`) pass, and two of them,
  `cc_doorbell_runs_busy` and `cc_doorbell_runs_order`, failed before the
  repair.
* A review of the change found that a run's sum lost its carry, which was
  fixed before the sign-off runs and is covered by
  `cc_doorbell_runs_overflow`. It also found two cases that the change
  leaves, each shown by a test that fails and is listed: a whole-MSS grant
  ahead of a doorbell that its pass did not apply (`cc_doorbell_runs_split`)
  and a doorbell taken behind a pass of its own flow shortly before its tick
  (`cc_latency_behind_pass`, 28 and 29 cycles at K = 4). See Known issues
  and *Fribourg-LLC design review*, section Doorbell runs.
* *Fribourg-LLC interface*, section SKETCH_CTRL, now says that a clear of
  `ENABLE` drops a digest that waits for slot `NEXT`.

Each check below was run on the RTL of this release, and the
continuous-integration run was made on a fresh clone with an empty HOME. The
commits after it change only documents.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 100 test bugs (96 killed, 4 waived), 19 formal checks, coverage of the three blocks and 301 tests in both simulators (596 of 602 runs pass, `top_fill_bandwidth`, `cc_latency_behind_pass` and `cc_doorbell_runs_split` fail as listed), in 15 min on 8 cores |
| Synthesis of the congestion-control engine, flop limit and timing estimate | `make synth-cc` | passes: 5,631 flops, layout estimate +5.2 ps |
| Netlist tests of the engine and known outputs from an unknown start | `make gls-cc` | passes, 37 of 37 tests |
| Layout of the whole engine, both corners, routing and DRC | `make pnr-cc` | passes, at the first attempt |
| Equivalence of the routed engine with its RTL | `make pnr-cc` | proved |

These checks were not run or did not pass:

* `cc_latency_behind_pass` and `cc_doorbell_runs_split` fail, as listed in
  `dv/known_failures.txt`, and are not in the engine's netlist test list.
* The cache's and the reduction engine's synthesis, netlist tests and
  layouts were not run again, because their RTL did not change.
* The protocol models (`make model`) were not run again. They do not model
  the congestion-control engine.
* The routed netlists have not been simulated.

## Release 1.2.1

Release 1.2.1 repairs a fault of the cache and a missed target of the
congestion-control engine, and closes gaps in the specifications. It adds no
feature.

* The sketch engine no longer loses a digest that it accepted while
  `SKETCH_CTRL.ENABLE` was set. A digest is judged by `ENABLE` and
  `SKETCH_EPOCH` as they are when it is accepted, a later clear of `ENABLE`
  drops only a digest that waits for slot `NEXT`, and a RETIRE or
  `SKETCH_EPOCH` write lets a waiting digest of the ACTIVE bank go first
  (*Fribourg-LLC interface*, section Digests). `top_sketch_flush_start`,
  `top_sketch_flush_fills` and `top_sketch_flush_epoch` failed before the
  repair and pass now.
* The congestion-control engine's refresh pass after a tick applies a
  doorbell of its own flow that waits at the head of the intake, so one
  doorbell meets the 24-cycle grant latency at every offset from its flow's
  tick (worst 22 cycles, `cc_latency`, which now sweeps every offset). Two
  doorbells of one flow beside its tick still missed it in this release,
  which release 1.2.2 repairs.
  The new timing left the random tests without a grant inside a disable's
  window, so `cc_disable_window` now disables a flow at every offset from 0
  to 15 cycles after a grant's `TIME`.
* The specifications now give the cache ports' outstanding limits as a
  floor, the cycle that a cache APB access sees, the engine's parameter
  field widths, the refill of a disabled flow's tokens, what an idle engine
  means for the grant latency, the time from a grant's decision to
  `gr_tvalid` (at most 7 cycles) and the time within which a reduction
  contribution that sends no packet has left the engine (84 cycles). New
  checker assertions check the last two in every test.

Both repairs were reviewed as changes to the architecture, and the findings
are in *Fribourg-LLC design review*, sections Sketch flush change and Grant
latency beside the tick. Each check below was run on the RTL of this release,
and the continuous-integration run was made on a fresh clone with an empty
HOME. The commits after it change documents, and move the two queries of the
engine's reference model onto one helper, after which every test of
`dv/cc/tests.txt` and the model's own tests were run again in both
simulators with the same results.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 100 test bugs (96 killed, 4 waived), 19 formal checks, coverage of the three blocks and 292 tests in both simulators (580 of 584 runs pass, `top_fill_bandwidth` and `cc_latency_pair` fail as listed), in 20 min on 8 cores |
| Full-size synthesis of the cache, flop limits and timing estimate | `make synth` | passes: 8,532 flops for the largest slice, 11,615 for the block divided by four, layout estimate +69.3 ps |
| Netlist tests of the cache and known outputs from an unknown start | `make gls` | passes, 5 of 5 tests |
| Synthesis of the congestion-control engine, flop limit and timing estimate | `make synth-cc` | passes: 5,584 flops, layout estimate +12.1 ps |
| Netlist tests of the engine and known outputs from an unknown start | `make gls-cc` | passes, 29 of 29 tests |
| Layout of the whole engine, both corners, routing and DRC | `make pnr-cc` | passes, at the first attempt |
| Equivalence of the routed engine with its RTL | `make pnr-cc` | proved |

These checks were not run or did not pass:

* `cc_latency_pair` fails, as listed in `dv/known_failures.txt`, and is not
  in the engine's netlist test list.
* The slice's layout was not run again, because no file of the slice
  changed. The sketch engine lies outside the slices.
* The reduction engine's synthesis was run again by `make synth` and gave
  the figures of release 1.1. Its layout and netlist tests were not run
  again, because its RTL did not change.
* The protocol models (`make model`) were not run again. They model neither
  the sketch engine nor the congestion-control engine.
* The routed netlists have not been simulated.

## Release 1.2

Release 1.2 adds the congestion-control engine, built, tested at its own top
and signed off as below. The cache and the reduction engine are unchanged.
Each check was run on the RTL of this release, and the continuous-integration
run was made on a fresh clone with an empty HOME. The commits after it change
only documents.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 100 test bugs (96 killed, 4 waived), 19 formal checks, coverage of the three blocks and 287 tests in both simulators (572 of 574 runs pass, `top_fill_bandwidth` fails as listed), in 33 min on 8 cores |
| Synthesis of the engine, flop limit and timing estimate | `make synth-cc` | passes |
| Netlist tests of the engine and known outputs from an unknown start | `make gls-cc` | passes, 28 of 28 tests |
| Layout of the whole engine, both corners, routing and DRC | `make pnr-cc` | passes, at the first attempt |
| Equivalence of the routed engine with its RTL | `make pnr-cc` | proved |

These sign-off checks of the engine were not run or did not pass:

* The routed netlist has not been simulated. The gate-level tests run the
  synthesized netlist without delays.
* The refill arithmetic is checked by the refill checker's assertions in
  every test, and is not proved (see Known issues). The five proofs of the
  engine are full proofs.
* The cache's and the reduction engine's layouts, gate-level runs and
  full-size synthesis were not run again, because their RTL has not changed
  since release 1.1. Their lint, elaboration, tests, coverage, formal proofs
  and deliberate test bugs are part of the continuous-integration run above.

## Release 1.1

Release 1.1 adds the reduction engine's sign-off. Before it, the
accumulator's bank map was changed so that P = 1 parts on neighbouring
slots use different banks, and the slot table's op FIFO was given four
entries, so that a backlog of such parts drains at one accumulator slot a
cycle (*Fribourg-LLC design review*, section Bank map change). Each check
below was run on the RTL of this release. The continuous-integration run
was made on a fresh clone with an empty HOME, and the later commits change
only documents.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 70 test bugs (68 killed, 2 waived), 14 formal checks, coverage of both blocks and 236 tests in both simulators (470 of 472 runs pass, `top_fill_bandwidth` fails as listed), in 34 min on 8 cores |
| Synthesis of the engine, flop limit and timing estimate | `make synth-reduce` | passes |
| Netlist tests of the engine and known outputs from an unknown start | `make gls-reduce` | passes, 22 of 22 tests |
| Layout of the whole engine, both corners, routing and DRC | `make pnr-reduce` | passes |
| Equivalence of the routed engine with its RTL | `make pnr-reduce` | proved |
| Protocol models of the engine | `make model` | passes, both models |

These sign-off checks of the engine were not run or did not pass:

* The routed netlist has not been simulated. The gate-level tests run the
  synthesized netlist without delays.
* P = 1 parts on slots equal modulo 4 still drain at about 0.6 slots a cycle
  (see Known issues). The plan sets no figure for them.
* The cache's layout, gate-level runs and full-size synthesis were not run
  again, because its RTL has not changed since release 1.0. The slice's
  equivalence script is now shared with the engine's layout, and with it the
  synthesized slice of `make pnr-synth` was proved equal to its RTL
  (`make pnr-eq` on that netlist). The routed slice was not checked again.
  The cache's lint, elaboration, tests, coverage, formal proofs and
  deliberate test bugs are part of the continuous-integration run above.

## Release 1.0

Each check below was run on a fresh clone of the release, with the RTL,
tests and checks as they are here, and each result comes from that run.
`make pnr` was run on an earlier clone, and no file of the slice has changed
since. The commits after these runs change documents and move the inputs
that both synthesis scripts share into one script, after which `make synth`
gave the same figures and the slice synthesis of `make pnr` the same
netlist.

| Check | Make target | Result |
|---|---|---|
| Continuous integration, empty HOME | `.ci/run` | passes: lint, elab, 40 test bugs, 11 formal checks, coverage and 202 tests in both simulators, in 26 min on 8 cores |
| Full-size synthesis, flop limits and timing estimate | `make synth` | passes |
| Netlist tests and known outputs from an unknown start | `make gls` | passes, 5 of 5 tests |
| Layout of one slice at 64 KiB, both corners, routing and DRC | `make pnr` | passes |
| Equivalence of the routed slice with its RTL | `make pnr` | proved |
| Protocol models | `make model` | passes, both models |

These sign-off checks were not run or did not pass:

* The fill bandwidth target is missed (see Known issues).
* Only one slice is laid out, at 64 KiB. The whole block, at full size, is
  synthesized and timed by the synthesis estimate only.
* The routed netlist has not been simulated. The gate-level tests run the
  synthesized netlist of the whole block without delays.
* Four of the eleven formal checks are bounded, not full proofs.

## Measured results

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Read hit latency, cache idle, AR to first R beat | at most 14 cycles | 11 cycles (`top_hit_latency`) | `make test` |
| Row updates a cycle per slice, uniform resident counters | at least 0.45 | 0.969 (`top_perf_uniform`) | `make test` |
| Row updates a cycle per slice, Zipf 1.1 flow mix | at least 0.8 | 0.968 (`top_perf_zipf`) | `make test` |
| Stash stream beside sketch updates, ring with room | one beat a cycle with no drops, updates at 0.8 | 1.000 beats a cycle, no drops, 0.824 updates (`top_perf_stash`) | `make test` |
| Digests a cycle while a fully dirty bank retires | none set | 0.738 (`top_perf_swap`) | `make test` |
| Reset walk, reset to STATUS.INIT_DONE | at most 1,024 cycles | 513 cycles (`top_reset_access`) | `make test` |
| Fill bandwidth, streaming misses, 100-cycle memory | about 16 GB/s | 12.3 GB/s (`top_fill_bandwidth`, fails) | `make test` |
| Tests passing, simulator and Verilator | every one | 408 of 410 runs of 205 tests; `top_fill_bandwidth` fails in both, as listed in `dv/known_failures.txt` | `make test` |
| Flops per slice instance, outside macros | under 12,000 | 8,532 | `make synth` |
| Flops of the whole block divided by four | under 12,000 | 11,615 | `make synth` |
| Flops of a slice's coalescing buffer and lane ALU | none set (estimate 4,250) | 4,344 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +69.3 ps | `make synth` |
| Netlist tests passing, and unknown control outputs in and after reset | every one, none | 5 of 5, none of 27 (292,764 cells) | `make gls` |
| Line coverage of the RTL | at least 90% | 100%, 619 of 619 points, 1 waived | `make coverage` |
| Branch coverage of the RTL | at least 90% | 100%, 894 of 894 points, 2 waived | `make coverage` |
| Cover points of the test plan | every one hit | 96 of 96 hit | `make coverage` |
| Formal proofs at small sizes | every one proved, none bounded or undecided | 11 of 11 pass: 7 proved, 4 bounded (`cb` 13 cycles, `tracker` 11, `mshr_replay` 10, `op_pool` 8), 368 s on one core | `make formal` |
| Deliberate test bugs killed | every one, at most two waived | 39 of 40 killed, 1 survived and waived (row 13, reason in `dv/mutants/waivers.txt`) | `make mutants` |
| Message protocol model | no error, at most five minutes | 6,948,976 states, no error, 150 s | `make model` |
| Pipeline protocol model | no error, at most five minutes | 4,352,336 states, no error, 158 s | `make model` |

The per-unit flop counts are in *Fribourg-LLC architecture*, section Flops.

### Layout

`make pnr` lays out one slice (`frb_slice` with `SETS=64`, that is 64 sets
of 16 ways of 64-byte lines, 64 KiB) with its SRAM and register-file macros.
The slice is synthesized on its own and taken through the stock
OpenROAD-flow-scripts flow on the router, from `pnr/config.mk` and
`pnr/frb_slice.sdc`, at the block's 2,500 ps clock and at the slow (WC) and
fast (BC) ASAP7 corners. `pnr/signoff.tcl` then times the routed slice with
its extracted wires at each corner and counts its nets, cells and area, and
`pnr/check_signoff.py` fails on any unrouted net, router DRC violation, or
negative setup or hold slack, and on a report or line it cannot find or
parse. Last, the equivalence checker proves the routed netlist equal to the
RTL of the slice at the same size, and only a proof passes.

Every data port has a late and an early delay (40% of the period late, 50 ps
early at the inputs and 0 ps at the outputs). The delays are given against a
virtual clock that the router aligns with the arrival of the slice's clock at
its registers, because the flops beside the slice at the top level hang on
the same clock tree. The reset port is not timed, and the reason is written in
the SDC file. You can run the steps alone with `make pnr-synth`,
`make pnr-flow`, `make pnr-check` and `make pnr-eq`.

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Core area | none set | 284,240 µm² (533.3 x 533.0 µm) | `make pnr` |
| Utilization of the core by cells and macros | none set | 41.2% (12,068 µm² of cells, 104,950 µm² of macros) | `make pnr` |
| Standard cells, without fill, tap and end cells | none set | 97,109 | `make pnr` |
| Macros | none set | 88 (66 `fakeram7_64x256`, 22 `fakeregfile_32x46`) | `make pnr` |
| Setup slack, slow corner (WC), worst and total | not negative | +100.9 ps, 0 ps | `make pnr` |
| Hold slack, slow corner (WC), worst and total | not negative | +70.4 ps, 0 ps | `make pnr` |
| Setup slack, fast corner (BC), worst and total | not negative | +608.0 ps, 0 ps | `make pnr` |
| Hold slack, fast corner (BC), worst and total | not negative | +21.7 ps, 0 ps | `make pnr` |
| Router DRC violations | none | 0 | `make pnr` |
| Unrouted nets | none | 0 of 117,270 signal nets | `make pnr` |
| Equivalence of the routed netlist with the RTL at 64 sets | proved | proved | `make pnr` |
| Run time of the flow, 4 cores of a shared 8-core machine | none set | 1,206 s | `make pnr` |

## Reduction engine

The reduction engine adds up the parts of a vector that the workers of a job
send chunk by chunk. It combines the parts of each chunk element by element
as they arrive, sends the reduced chunk back in one RESULT packet once every
worker's part has been taken, and answers a worker that asks again with a
RESEND of the same data. Its top is `frb_reduce`, on one 400 MHz clock.

```
 in ──► ingress ──► slot table ──► accumulator ──► egress ──► out
        (skid,      (seen masks,   (four banks,    (header,
        check,      counts,        write queue,    4-beat FIFO)
        32-beat     CLEAR walker)  lane ALU)
        buffer)
 apb ─► registers (jobs, CLEAR, busy, counters) ──► irq
```

| Feature | Detail |
|---|---|
| Ports | AXI4-Stream input of 256 bits with TLAST and a TUSER error bit, AXI4-Stream output of 256 bits with TLAST, APB4 registers, level interrupt |
| Jobs | Eight jobs, each with its own range of the 64 slots, 1 to 32 workers, 1 to 8 payload beats, operation and lane width |
| Slot protocol | Two versions of every slot, a seen mask and a count a version, every part counted once, a RESEND for a worker whose result was lost, duplicates dropped and counted |
| Operations | SUM wrapping, SUM with unsigned saturation and a sticky flag, signed and unsigned MAX and MIN, on lanes of 8, 16 or 32 bits |
| Control | Enable, disable as a pause, CLEAR walk of a job's slots, refusal of writes that would touch the slots of a busy or overlapping job |
| Errors | Damaged, short, long and out-of-range packets and packets of a disabled job are dropped and counted, and refused register writes answer PSLVERR |
| Registers | C header `sw/frb_reduce_regs.h` |

The specification is `doc/reduce_interface.rst`, the microarchitecture
`doc/reduce_architecture.rst`, the protocol models
`doc/reduce_protocol_models.rst` and the test plan `doc/reduce_test_plan.rst`.
The review of the engine's plan is a section of `doc/design_review.rst`. The
RTL is in `rtl/reduce/` (`rtl/frb_reduce.f` lists it with the shared FIFO and
RAM wrappers), its bound checkers in `rtl/reduce/chk/`, the top-level
testbench and its C reference model in `dv/reduce/` and `dv/model/`, and the
unit testbenches of the accumulator and the lane ALU in `dv/unit/`.

### Results of the reduction engine

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Input rate with the output ready, P from 1 to 8, N = 1 and N = 32 back to back on one slot version | one beat a cycle, `in_tready` never low | `in_tready` low in 0 cycles (`reduce_perf_n1`, `reduce_perf_n32`) | `make test` |
| Result latency, engine idle, last input beat to RESULT header | at most 10 cycles | 7 cycles (`reduce_latency`) | `make test` |
| Backlog of P = 1 parts of eight workers on consecutive slots, built behind a stalled output, after the release | `in_tready` low at most 10 cycles, then one beat a cycle, and RESULT latency back within 10 cycles once the backlog is gone | 5 cycles low, then 855 beats in 855 cycles; latency within 10 cycles from 51 cycles after the release (`reduce_backlog_drain`) | `make test` |
| Accumulator rate, every judged stream, P = 1 backlogs on consecutive slots included | one slot a cycle | 1.000 in all 27 judged streams (`reduce_accum_rate`) | `make test` |
| Accumulator rate, P = 1 parts on slots 33, 37, 41 and 45 in turn (one bank) | none set | 0.603 slots a cycle (`reduce_accum_rate`, printed and not judged) | `make test` |
| Contribution with no output packet, from the later of its last beat and the departure of the packet ahead to leaving the engine with its counter moved | at most 84 cycles | 31 cycles, the longest over every test of the engine (`a_no_packet_leave` of the engine checker) | `make test` |
| Tests passing, simulator and Verilator | every one | 68 of 68 runs of 34 tests | `make test` |
| Flops outside macros | under 5,000 | 4,008 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +14.3 ps | `make synth` |
| Netlist tests passing, and unknown control outputs in and after reset | every one, none | 22 of 22, none (about 23,600 cells) | `make gls-reduce` |
| Line and branch coverage of `rtl/reduce/` | at least 90% | 100% of 166 lines, 99.4% of 164 branches (the one branch missed is the write queue's overflow arm, which the hold rule leaves unreachable) | `make coverage` |
| Cover points of the engine's test plan | every one hit | 32 of 32 hit | `make coverage` |
| Formal proofs of the engine at small sizes | every one proved, none bounded or undecided | 3 of 3 proved: `reduce_wq` (145 s), `reduce_slots` (k-induction, depth 4), `reduce_progress` (a head op waits at most 2 cycles, a descriptor at most 1) | `make formal` |
| Deliberate test bugs of the engine | every one killed, at most two waived | 29 of 30 killed, 1 survived and waived as equivalent (row 50, reason in `dv/mutants/waivers.txt`) | `make mutants` |
| Slot protocol model | no error, at most five minutes | 26,827 states, no error, 1 s | `make model` |
| Accumulator pipeline model, ops on slots 0 to 2 | no error, at most five minutes | 3,598,928 states, no error, 121 s | `make model` |

The figures of `make test`, `make coverage`, `make mutants` and `make formal`
come from the continuous-integration run of this release, and those of
`make synth`, `make gls-reduce`, `make pnr-reduce` and `make model` from runs
of the same RTL and models.

### Layout of the reduction engine

`make pnr-reduce` lays out the whole engine at full size (64 slots, 32 KiB
of chunk data) with its SRAM and register-file macros. The engine is
synthesized on its own and taken through the stock OpenROAD-flow-scripts
flow on the router, from `pnr/reduce/config.mk` and
`pnr/reduce/frb_reduce.sdc`, at 2,500 ps and at the slow (WC) and fast (BC)
ASAP7 corners. The sign-off check and the equivalence check are those of the
slice. Every data port has a late and an early delay (40% of the period
late, 50 ps early at the inputs and 0 ps at the outputs), given against the
engine's own clock, because the engine is a block of its own. The reset port
is not timed, and the SDC file gives the reason. You can run the steps alone
with `make pnr-reduce-synth`, `make pnr-reduce-flow`, `make pnr-reduce-check`
and `make pnr-reduce-eq`.

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Core area | none set | 38,583 µm² (196.6 x 196.3 µm) | `make pnr-reduce` |
| Utilization of the core by cells and macros | none set | 41.5% (3,776 µm² of cells, 12,253 µm² of macros) | `make pnr-reduce` |
| Standard cells, without fill, tap and end cells | none set | 30,294 | `make pnr-reduce` |
| Macros | none set | 12 (4 `fakeram7_256x256`, 6 `fakeregfile_32x46`, 2 `fakeregfile_64x64`) | `make pnr-reduce` |
| Setup slack, slow corner (WC), worst and total | not negative | +315.6 ps, 0 ps | `make pnr-reduce` |
| Hold slack, slow corner (WC), worst and total | not negative | +74.0 ps, 0 ps | `make pnr-reduce` |
| Setup slack, fast corner (BC), worst and total | not negative | +406.2 ps, 0 ps | `make pnr-reduce` |
| Hold slack, fast corner (BC), worst and total | not negative | +14.6 ps, 0 ps | `make pnr-reduce` |
| Router DRC violations | none | 0 | `make pnr-reduce` |
| Unrouted nets | none | 0 of 32,388 signal nets | `make pnr-reduce` |
| Equivalence of the routed netlist with the RTL | proved | proved | `make pnr-reduce` |
| Run time of the flow, 4 cores of a shared 8-core machine | none set | 166 s | `make pnr-reduce` |

## Congestion-control engine

The congestion-control engine paces a sender's packets over up to four
network paths a flow. The transport rings a doorbell with the bytes a flow
has to send, and the engine answers with grants, each of which lets it send
one packet of the flow on a named path, with its length, byte sequence and
decision time. Every path is paced by a token bucket at its own rate, and in
DCQCN mode each path's rate follows the receiver's congestion feedback, with
the paths of a flow coupled so that together they stay within the flow's
maximum. A path reported as timed out gets no packets until its hold-down
has passed. Its top is `frb_cc`, on one 400 MHz clock.

```
 db ─► doorbell intake ─┐                                 ┌─► grant FIFO ─► gr
 tick walker ───────────┼─► event pipeline ─► flow state ──┤
 scheduler ─────────────┘   (refill, decide,  (3 RAMs)     └─► scheduler
 fb ─► feedback flags ─────► rate datapath at ticks)
 apb ─► registers (parameters, flows, state reads, counters) ──► irq
```

| Feature | Detail |
|---|---|
| Ports | AXI4-Stream doorbells (64 bits), feedback (16 bits, never stalled) and grants (128 bits), APB4 registers with wait states for flow accesses, level interrupt |
| Flows | 64 flows, each with 1 to 4 paths, an MSS of 64 to 9,216 bytes, a maximum rate and DCQCN or fixed-rate mode; byte streams with 32-bit unsent counts and sequences |
| Pacing | A token bucket a path in exact fixed point (8.12 bytes a cycle), refilled to each grant's decision time and capped at a global burst; a grant goes to the eligible path with the most tokens; round-robin among ready flows |
| Rate control | Ticks on a fixed schedule of one period (2^10 to 2^17 cycles) for every flow; CNP and LOSS cuts with alpha, fast recovery, additive and hyper increase, time-out with hold-down and recovery, the coupled limit with signed headroom and a rotating first path |
| Ordering | A doorbell is applied before every grant of its flow decided eight cycles or more after it is taken; feedback taken two cycles before a tick or earlier is applied by it |
| Errors | Doorbells and feedback for disabled flows, of zero bytes, past 2^32 - 1 unsent bytes, for a path beyond K or of the reserved kind are dropped and counted; refused register writes answer PSLVERR |
| Registers | Global parameters, per-flow configuration, enable and status, per-path state reads, ten counters, interrupt; C header `sw/frb_cc_regs.h` |

The specification is `doc/cc_interface.rst`, the microarchitecture
`doc/cc_architecture.rst` and the test plan `doc/cc_test_plan.rst`. The
review of the engine's plan is a section of `doc/design_review.rst`. The RTL
is in `rtl/cc/` (`rtl/frb_cc.f` lists it with the shared FIFO, RAM wrappers
and arbiter), its bound checkers in `rtl/cc/chk/`, the top-level testbench in
`dv/cc/`, its C reference model in `dv/model/`, and the unit testbenches of
the rate datapath, the scheduler, the tick walker and the register header,
and the model's own tests, in `dv/unit/cc_*/`. The engine has no protocol
model, because it keeps no coherence or link protocol.

### Results of the congestion-control engine

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Grant rate, sixteen ready flows, fixed mode, rates at the top, MSS 64, doorbells and feedback each every eight cycles | at least one grant every two cycles | 0.922 grants a cycle (`cc_perf_many`) | `make test` |
| Grant rate, one flow alone | at least one grant every eight cycles | one every 7.07 cycles at K = 4 and 7.02 at K = 1 (`cc_perf_one`) | `make test` |
| Pacing, 64 flows of four paths at mixed rates in fixed mode, 100,000 cycles | each path at least 99% of rate x interval, and below rate x interval + burst + MSS over any interval | lowest path 100.00%, least room under the bound 95 bytes (`cc_perf_pacing`) | `make test` |
| Grant latency, engine idle, doorbell taken to `gr_tvalid`, one doorbell at every offset from its flow's tick | at most 24 cycles | 22 cycles, the worst of 20,520 doorbells, at K = 4 seven cycles before the tick (`cc_latency`) | `make test` |
| Grant latency, two doorbells of one flow 1 to 4 cycles apart beside its tick | at most 24 cycles | 22 cycles at K = 4 (`cc_latency_pair`) | `make test` |
| Grant latency, first doorbell of runs of 2 to 8 and of 64 doorbells of one flow 1 to 8 cycles apart, from 12 cycles before to 8 after its tick, and beside a disabled flow's age refresh | at most 24 cycles | 22 cycles at K = 4 over 8,064 runs, 10 beside the age refresh (`cc_latency_runs`) | `make test` |
| Grant latency, a doorbell taken while a pass of its own flow is in the pipeline, 16 to 6 cycles before its tick | at most 24 cycles | 28 cycles behind a doorbell and 29 behind a register read, at K = 4 (`cc_latency_behind_pass`, fails) | `make test` |
| Flops outside macros | under 6,000 | 5,743 | `make synth-cc` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +14.4 ps | `make synth-cc` |
| Line and branch coverage of `rtl/cc/` | at least 90% | 100% of 336 lines (3 waived), 99.7% of 346 branches (the byte counter's saturation is not reached) | `make coverage` |
| Cover points of the engine's test plan | every one hit | 47 of 47 hit | `make coverage` |
| Formal proofs of the engine at small sizes | every one proved, none bounded or undecided | 5 of 5 proved by k-induction: `cc_tick`, `cc_grant_legal`, `cc_progress`, `cc_ready`, `cc_interlock` | `make formal` |
| Deliberate test bugs of the engine | every one killed, at most two waived | 37 of 39 killed, 2 survived and waived (rows 73 and 80, reasons in `dv/mutants/waivers.txt`) | `make mutants` |

### Layout of the congestion-control engine

`make pnr-cc` lays out the whole engine at full size (64 flows of four paths)
with its 13 register-file macros. The engine is synthesized on its own and
taken through the stock OpenROAD-flow-scripts flow on the router, from
`pnr/cc/config.mk` and `pnr/cc/frb_cc.sdc`, at 2,500 ps and at the slow (WC)
and fast (BC) ASAP7 corners, with the sign-off and equivalence checks of the
other layouts. Every data port has a late and an early delay (40% of the
period late, 50 ps early at the inputs and 0 ps at the outputs) against the
engine's own clock. The reset is not timed to the flops, and the SDC file
gives the reason, while its paths to `db_tready` and `fb_tready` are timed.
You can run the steps alone with `make pnr-cc-synth`, `make pnr-cc-flow`,
`make pnr-cc-check` and `make pnr-cc-eq`. `make gls-cc` runs every test of
`dv/cc/tests.txt` but the listed failures `cc_latency_behind_pass` and
`cc_doorbell_credit_share` on the synthesized netlist.

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Core area | none set | 16,413 µm² (128.3 x 128.0 µm) | `make pnr-cc` |
| Utilization of the core by cells and macros | none set | 52.1% (5,511 µm² of cells, 3,043 µm² of macros) | `make pnr-cc` |
| Standard cells, without fill, tap and end cells | none set | 39,667, with 894 hold buffers inserted by the router's two hold repairs | `make pnr-cc` |
| Macros | none set | 13 `fakeregfile_64x64` | `make pnr-cc` |
| Setup slack, slow corner (WC), worst and total | not negative | +180.4 ps, 0 ps | `make pnr-cc` |
| Hold slack, slow corner (WC), worst and total | not negative | +66.5 ps, 0 ps | `make pnr-cc` |
| Setup slack, fast corner (BC), worst and total | not negative | +360.1 ps, 0 ps | `make pnr-cc` |
| Hold slack, fast corner (BC), worst and total | not negative | +23.1 ps, 0 ps | `make pnr-cc` |
| Router DRC violations | none | 0 | `make pnr-cc` |
| Unrouted nets | none | 0 of 43,192 signal nets | `make pnr-cc` |
| Equivalence of the routed netlist with the RTL | proved | proved | `make pnr-cc` |
| Run time of the flow, 3 cores of a shared 8-core machine | none set | 64 s | `make pnr-cc` |
| Netlist tests passing, and unknown control outputs in and after reset | every one, none | 44 of 44, none (36,133 cells) | `make gls-cc` |

## Known issues

- `top_fill_bandwidth` fails: fills reach 12.3 GB/s against the required 16 GB/s, because the 256-bit memory read channel caps fills at 12.8 GB/s at 400 MHz.
- Four formal checks are bounded, because their full proofs did not finish in the time tried (between about 7 and 25 minutes): `cb` to 13 cycles, `tracker` to 11, `mshr_replay` to 10 and `op_pool` to 8. A planted MSHR replay fault that first shows in the eleventh cycle passes `mshr_replay`, and only the checker assertions in `slice_random` find it. The `tracker` check uses 4 of the 32 read slots, two IDs and no write bursts, and the `cb` check models the tag pipeline by its rules. One MSHR a line is proved only under the tag pipeline's allocation rule, which is asserted in simulation and not proved, and the op pool's wait bound counts round-robin grants, not cycles.
- Timing of the whole block is known only from the synthesis layout estimate (+69.3 ps). Before wide nets are buffered, synthesis reports -399.0 ps, on the path from the register block's access flops to `apb_prdata`.
- The layout times the ports against a virtual clock aligned with the slice's clock tree, so the real margins depend on the top-level clock tree. The reset port is not timed, so recovery and removal at the slice's flops are not checked.
- Gate-level simulation runs the synthesized netlist without delays or timing checks, and relies on the simulator taking the macro models' inputs from before the clock edge.
- No write-back entry is reserved for a maintenance op at issue, so the retire of a fully dirty bank lowers the digest rate to 0.738 a cycle while it runs (`top_perf_swap`).
- The sketch rate beside the full stash stream (0.824 row updates a cycle per slice, `top_perf_stash`) clears its target of 0.8 by a small margin.
- While a fill beat is written, every data-stage write in the slice waits a cycle, because there is one write bus per line half.
- A digest that waits for slot `NEXT` when a clear of `SKETCH_CTRL.ENABLE` takes effect is dropped, but one whose slot `NEXT` becomes READY in that same cycle starts its bank instead. The reference model learns that `NEXT` is READY only from a `SLOT_STATUS` read, so it would drop such a digest. No test makes the two meet.
- An engine's maintenance command is accepted only when it starts, so the engine holds it while it is queued. SLVERR answers to an engine's own command are not reported, because the engines have no error input. The mask refusals make such an answer unreachable.
- The documents do not state what a register-file macro returns when one row is read and written in the same cycle. The PLRU RAM relies on reading the old word, as the simulation models give it.
- Cover points are counted in Verilator only. Four of them stand for their event through a condition their checker can see: `c_first_cycle_transfer`, `c_stash_meets_read`, `c_swap_while_clearing` and `c_reset_ops_open` (*Fribourg-LLC test plan*, section Cover points).
- Coverage figures come from Verilator, which counts a combinational block as covered whenever it evaluates and puts no points on continuous assignments. Three points on two lines are waived as unreachable, with reasons in `dv/coverage_waivers.txt`.
- The reference model checks each read visit against one state of its line, but each read alone, so a write whose SLVERR leaves open whether it happened may be seen by one read and not by a later one. Memory images in the maintenance checks are compared byte by byte.
- The protocol models leave out partial writes, STASH, ZERO, lane arithmetic, the engines, maintenance by way and more than one set, and the message model has no full-line write (*Fribourg-LLC protocol models*).
- The slice checkers read internal signals of the units by name in their binds, so renaming such a signal breaks the build. The maintenance checker does not watch bit 8 of `MAINT_END_HI`, and the order-tracker checker watches one visit a slot at a time.
- The slice testbench alone did not see a planted fill read of a line allocated by a STASH; only the slice checker's `a_no_fill_read` did.
- Reduction engine: P = 1 parts on slots equal modulo 4, each on its own row, need one read and one write of one single-port bank each, so a backlog of them drains at 0.603 slots a cycle (`reduce_accum_rate`, slots 33, 37, 41 and 45 in turn), against one slot a cycle on neighbouring slots. The same parts on two slots of one bank in random order run at 0.900. Only a bank arrangement that lets a read and a write meet would lift this (*Fribourg-LLC design review*, row M2).
- Reduction engine: the routed netlist has not been simulated, and the gate-level tests run the synthesized netlist without delays. The synthesis layout estimate leaves +14.3 ps at 400 MHz, and -48.7 ps before wide nets are buffered, on a path in the accumulator from the operand select to the W register. The layout itself meets the clock with +315.6 ps.
- Reduction engine: the layout times the ports against the engine's own clock, with 50 ps of early input delay, and the router adds about 3,400 hold buffers (about 11% of the cells) to meet it. The real margins depend on the logic beside the engine. The reset port is not timed, so recovery and removal at the engine's flops are not checked. Sign-off relies on the router's DRC count, and no separate layout DRC was run.
- Reduction engine: one deliberate test bug is waived as equivalent (row 50, reason in `dv/mutants/waivers.txt`). Row 59 was waived before the bank map changed and is now killed by `reduce_accum_two_bank_queue`, the only test that fills the write queue with beats of two banks.
- Reduction engine: the formal proofs run at reduced sizes. `reduce_wq` and `reduce_progress` take ops on slots 0 to 3 only (so their first beats lie in all four banks), compare two data bits of one watched row and leave the lane ALU's output free. `reduce_slots` uses two jobs with fixed, disjoint configurations and assumes that no descriptor reads the row that the walker clears, which is weaker than the register rule it stands for. `reduce_wq` took 145 to 185 s in the runs made, of its 600 s time limit.
- Reduction engine: the slot checker's count and one-RESULT-a-chunk assertions cover only rows whose last CLEAR was for the job that uses them, and the accumulator checker's newest-value assertion covers only rows written since reset.
- Reduction engine: the reference model takes a part with no output packet to leave 10 cycles after the packet ahead of it, well inside the specification's bound of 84 cycles, and these delays add up over a stream, so after a long stream the model accepts either value of `BUSY`, the counters and the end of a walk for several thousand cycles. It accepts either answer of a register write while `BUSY` or `CLEARING` may be falling, and `reduce_walk_beside_traffic` bounds a walk under traffic at 10 cycles a slot, its own figure. `reduce_walk_order` relies on a walk of 40 slots still running after three more CLEAR writes, while the specification gives no lower bound for a walk. No test makes a status event and a write of one to its bit meet in one cycle.
- Reduction engine: the bound of 84 cycles within which a contribution that sends no packet leaves and its counter moves was derived by hand from the ingress buffer, the accumulator's issue and hold rules and the write queue, and is not proved. The engine checker's `a_no_packet_leave` asserts it in every test, where the longest seen is 31 cycles; a throwaway stress bench, not kept in the repository, with three RESULTs held behind a stalled output and 32 parts on one bank reached 66 cycles, and no test of the suite comes near the bound.
- Reduction engine: the rule that an enable clears `CLEAN` of the overlapping jobs cannot be seen at the ports, because a job can be enabled only while it is clean, and the CLEAR that made it clean has already cleared the overlapping jobs.
- Reduction engine: the slot protocol model leaves out the CLEAR walk, enable and disable, malformed packets, N = 1 and other slots, and the accumulator model leaves out the packet buffer, the lane arithmetic, slots beyond 0 to 2 and version 1 of slots 1 and 2 (a model with slots 0 to 3 passed in 354 s, over the five-minute limit) (*Fribourg-LLC reduction engine protocol models*).
- Reduction engine: no cover point shows a backlog draining at full rate, which only `reduce_backlog_drain` and `reduce_accum_rate` measure. The count of reads that meet a queued write of their bank in `reduce_accum_random_*` is derived from the op stream, not seen in the design, and its floor of 3 is low.
- Congestion-control engine: attempts of a flow are held while a doorbell of the flow waits in the intake, which is what bounds the doorbell window, so a flow that gets doorbells often is served by its doorbells' own passes, outside the scheduler's round-robin order. For one flow alone the specification's grant latency covers this case, and runs of its doorbells meet it (`cc_latency_runs`). When other flows' doorbells lie between its own, the latency figure's condition does not hold and the plan sets no figure. `cc_doorbell_credit_share` fails and is listed: with `gr_tready` high one cycle in four, a flow that takes a doorbell every five to seven cycles between fifteen other flows' doorbells was granted 243 times in 20,000 cycles in Verilator and 268 in the simulator, against 300 to 343 for each other flow, with gaps of up to 324 cycles, and with `gr_tready` always high it took 2.2 times the others' mean. The interface sets no share under backpressure, but the order is not round robin. `cc_smoke` counts a flow as ready again only eight cycles after its last doorbell.
- Congestion-control engine: `cc_latency_behind_pass` fails. A doorbell taken while a pass of its own flow that began 14 or fewer cycles before the flow's tick is still in the pipeline can enter only after that pass writes back, when the flow is locked for its tick, and waits for the tick's refresh pass. Its first grant comes K + 24 cycles after it behind an earlier doorbell and K + 25 behind a register read of the flow, 28 and 29 cycles at K = 4 against the specification's 24. Only a bypass from a pass's write-back to the next read of the flow would close the gap. The first doorbell of a run meets the figure at every offset (`cc_latency_runs`).
- Congestion-control engine: a tick's refresh pass that finds a doorbell of its flow behind another flow's doorbell at the intake's head decides no grant, and the flow's grant waits for the pass that takes that doorbell. The latency figure leaves other flows' traffic out. After the refresh pass takes a doorbell that was held, the next doorbell at the head gives up one turn to a grant attempt.
- Congestion-control engine: two deliberate test bugs are waived. Row 73 changes the reset value of a flop that is read only after it has been loaded, which was argued by reading, not proved by the equivalence checker. Row 80 delays an enable beside a running tick by one cycle, within the interface's bound, so no test judged by the specification can see it; it is not equivalent.
- Congestion-control engine: the byte counter's saturation at 2^26 - 1 is not reached by any test (one branch of 346).
- Congestion-control engine: the model cannot check that a grant decided four cycles or more before a disable completes actually leaves, nor the round-robin order. It accepts either value of a counter or interrupt bit for 64 cycles after its event, so the rule that an event meeting a clearing write keeps the bit set is only partly checked. The 32-bit time counter's wrap is exercised in the unit testbenches of the tick walker and the scheduler only.
- Congestion-control engine: the pacing test opens each path's 100,000-cycle window at the path's first grant. With a window at an arbitrary start, the slowest paths (about 13 grants in the window) would read about 97% even when paced exactly.
- Congestion-control engine: the formal proofs restate the checkers' assertions as immediate assertions in their wrappers, because the proof front end does not read the checkers' concurrent assertions, and the match was checked by reading. The refill arithmetic (`a_refill` and `a_take` of the refill checker) is not proved: its k-induction ran out of time at 400 s with two solvers. `cc_interlock` cuts the flow-state RAMs out, so every read is free except that a row's path count is legal.
- Congestion-control engine: the synthesis layout estimate leaves +14.4 ps at 400 MHz. Before wide nets are buffered, synthesis reports -128.0 ps, on the path from the APB address input through the register block's access decode to its held flags.
- Congestion-control engine: `db_tready` and `fb_tready` follow `rst_n` directly so that they are high in cycle 0, which puts a timed path from the reset port to two outputs. Recovery and removal at the engine's flops are not checked, and the routed netlist has not been simulated: the netlist tests run the synthesized netlist without delays. The 50 ps early input delay costs about 900 hold buffers, and the real margins depend on the logic beside the engine. Sign-off relies on the router's DRC count.

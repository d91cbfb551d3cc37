# Fribourg-LLC

Fribourg-LLC is a 2 MiB, four-slice, 16-way shared last-level cache for a
network telemetry processor, written in SystemVerilog for ASAP7 at 400 MHz.
It performs AXI5 atomic add and max and sketch-counter updates in the cache,
splits its ways into eight run-time partitions, stashes sampled packet
headers from a stream into a ring of cache lines, and runs clean, invalidate
and zero commands by partition or address range.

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
| Core ports | Two AXI5 subordinates, 256-bit data, 40-bit address, 8-bit ID, AxUSER partition; INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned transfers, W before AW, per-ID order kept across slices |
| Atomics | AtomicStore and AtomicLoad with ADD, SMAX and UMAX on 1 to 8 bytes, in packed lanes of 8, 16 or 32 bits chosen per partition, with wrapping, unsigned or signed sticky saturation; an 8-line coalescing buffer a slice; every other AWATOP answers SLVERR |
| Sketch engine | One digest a cycle expanded into four row updates, one a slice, over count-min or count-sketch with H3 row hashes; two banks that swap by epoch, each cleared at arm and written back at retire |
| Stash engine | 128-byte header records written as whole lines into a ring of 2 to 16,384 records without a memory read, producer and consumer pointers, drop and malformed counts |
| Maintenance | CLEAN, INVALIDATE, CLEAN_INVALIDATE and ZERO by partition or line range, one walker a slice, completion after the write-backs it depends on |
| Partitions | Eight run-time way masks with tree-PLRU replacement inside each mask; lines in removed ways keep hitting; a miss with an empty mask answers SLVERR |
| Misses | 16 MSHRs a slice with merging and in-order replay (atomics and sketch updates included), allocation without a memory read for full-line writes, stash lines and ZERO, 8-entry write-back buffer a slice with same-line ordering |
| Errors | A failed fill answers SLVERR to every waiting access and leaves the line invalid; a failed write-back is counted and raises the interrupt |
| Memory port | One AXI4 manager, 256-bit data, whole-line transfers, responses in any order |
| Registers | APB4 register map with partition, sketch, stash and maintenance registers, event counters and a level interrupt; C header `sw/frb_regs.h` with a helper for the address of a sketch counter |

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the protocol models `doc/protocol_models.rst`, the
review of the plan `doc/design_review.rst` and the test plan
`doc/test_plan.rst`. The RTL is in `rtl/` (`rtl/frb_rtl.f` lists it), bound
checkers in `rtl/chk/`, macro simulation models in `rtl/sim/`, the register
header in `sw/` and the testbenches in `dv/`.

## Building and testing

The continuous-integration run, `.ci/run`, installs what it needs and calls

```
make lint elab mutants formal coverage test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size block and on the 64-set layout size |
| `make test` | Every self-checking test in `dv/*/tests.txt` and `dv/unit/*/tests.txt`, in the simulator and then in Verilator, with assertions on and a random start state; tests in `dv/known_failures.txt` are reported as expected failures |
| `make elab` | Synthesis reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes: FIFO order, write-back buffer ordering and ownership, maintenance completion order, start bound and write-back drain, one coalescing-buffer entry a line, and two bounded checks: no array read of a line that a dirty buffer entry holds (13 cycles) and the order tracker's per-ID read order and beat data (11 cycles). Any failed, timed-out or undecided proof fails, and a bounded check is reported with its depth |
| `make mutants` | Runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, against its test |
| `make coverage` | Runs every test of `make test` in Verilator with line, branch and user coverage and every flop started at zero, then reports the covered points of each file in `rtl/` and the hits of every cover point of the checkers in `rtl/chk/` (in `build/coverage/`). It fails below 90% line or branch coverage, and when a cover point of *Fribourg-LLC test plan*, section Cover points, is missed or missing. Exclusions and their reasons are in `dv/coverage_waivers.txt` |
| `make synth` | Full-size synthesis to ASAP7 with the SRAM macros: flops per slice and per block, worst paths (in `build/synth/`) |
| `make gls` | Runs the top-level tests of `dv/top/tests_gls.txt` on the netlist of `make synth`, from unknown start values, with the macro models and the PDK's cell models and no delays, and checks that the control outputs are known from reset on (in `build/gls/`). It synthesizes first when the netlist is missing or older than its inputs |
| `make model` | Model-checks the two Murphi models in `model/` (needs the Debian package `rumur`; not part of CI) |
| `make pnr` | Release sign-off of one slice at 64 sets: synthesis, place and route at both corners, the sign-off check and the equivalence check of the routed netlist (in `build/pnr/`; not part of CI) |

The tools behind each step and their versions are described in
`tools/README.rst`.

## Layout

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
RTL of the slice at the same size. Only a proof passes. `make pnr` does not
pass yet, because two paths of the slice miss hold (see Known issues).

Every data port has a late and an early delay (40% of the period late, 50 ps
early at the inputs and 0 ps at the outputs). The delays are given against a
virtual clock that the router aligns with the arrival of the slice's clock at
its registers, because the flops beside the slice at the top level hang on
the same clock tree. The reset port is not timed, and the reason is written in
the SDC file.

You can run the steps alone with `make pnr-synth`, `make pnr-flow`,
`make pnr-check` and `make pnr-eq`. The last two read the results of the last
`make pnr-flow`. The flow takes `NUM_CORES=4` (`PNR_CORES`).

## Measured results

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Read hit latency, cache idle, AR to first R beat | at most 14 cycles | 11 cycles (`top_hit_latency`) | `make test` |
| Row updates a cycle per slice, uniform resident counters | at least 0.45 | 0.969 (`top_perf_uniform`) | `make test` |
| Row updates a cycle per slice, Zipf 1.1 flow mix | at least 0.8 | 0.968 (`top_perf_zipf`) | `make test` |
| Stash stream beside sketch updates, ring with room | one beat a cycle with no drops, updates at 0.8 | 1.000 beats a cycle, no drops, 0.824 updates (`top_perf_stash`) | `make test` |
| Digests a cycle while a fully dirty bank retires | none set | 0.738 (`top_perf_swap`) | `make test` |
| Reset walk, reset to STATUS.INIT_DONE | at most 1,024 cycles | 513 cycles (`top_reset_access`) | `make test` |
| Reset walk on the netlist, reset to STATUS.INIT_DONE | at most 1,024 cycles | 513 cycles (`gls_reset_known`) | `make gls` |
| Control outputs known on the netlist from an unknown start, in and after reset | every one | 7 of 27 unknown until first written: `BRESP`, `RRESP` and `RLAST` of both subordinate ports and `m_axi_wlast` (`gls_reset_known`, fails) | `make gls` |
| Top-level tests passing on the netlist | every one | 4 of 5, and `gls_reset_known` fails on the outputs above | `make gls` |
| Fill bandwidth, streaming misses, 100-cycle memory | about 16 GB/s | 12.3 GB/s (`top_fill_bandwidth`, fails) | `make test` |
| Flops per slice instance, outside macros | under 12,000 | 8,526 | `make synth` |
| Flops of the whole block divided by four | under 12,000 | 11,608 | `make synth` |
| Flops of a slice's coalescing buffer and lane ALU | none set (estimate 4,250) | 4,344 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +43.1 ps | `make synth` |
| Line coverage of the RTL | at least 90% | 100%, 605 of 605 points, 1 waived | `make coverage` |
| Branch coverage of the RTL | at least 90% | 100%, 848 of 848 points, 2 waived | `make coverage` |
| Cover points of the test plan | every one hit | 94 of 94 hit | `make coverage` |
| Formal proofs at small sizes | every one proved, none bounded or undecided | 5 of 7 proved, 2 bounded (`cb` 13 cycles, `tracker` 11 cycles), 231 s on one core | `make formal` |
| Deliberate test bugs killed | every one, at most two waived | 39 of 40 killed, 1 survived and waived (row 13, reason in `dv/mutants/waivers.txt`) | `make mutants` |
| Message protocol model | no error | 7,814,388 states, no error | `make model` |
| Pipeline protocol model | no error | 2,602,653 states, no error | `make model` |

The per-unit flop counts are in *Fribourg-LLC architecture*, section Flops.
The protocol-model results were measured on the slice's protocol before the
atomic unit and the engines were added, and the models have not been run
again since.

### Layout

The layout is one slice at 64 KiB (`frb_slice` with `SETS=64`), with its 88
macros. Slacks are read on the extracted wires of the routed slice.

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Core area | none set | 283,924 µm² (533.0 x 532.7 µm) | `make pnr` |
| Utilization of the core by cells and macros | none set | 41.3% (12,239 µm² of cells, 104,950 µm² of macros) | `make pnr` |
| Standard cells, without fill, tap and end cells | none set | 100,450 | `make pnr` |
| Macros | none set | 88 (66 `fakeram7_64x256`, 22 `fakeregfile_32x46`) | `make pnr` |
| Setup slack, slow corner (WC), worst and total | not negative | +41.8 ps, 0 ps | `make pnr` |
| Setup slack, fast corner (BC), worst and total | not negative | +153.0 ps, 0 ps | `make pnr` |
| Hold slack, slow corner (WC), worst and total | not negative | -37.1 ps, -56.9 ps (fails) | `make pnr` |
| Hold slack, fast corner (BC), worst and total | not negative | -114.6 ps, -220.3 ps (fails) | `make pnr` |
| Router DRC violations | none | 0 | `make pnr` |
| Unrouted nets | none | 0 of 120,613 signal nets | `make pnr` |
| Equivalence of the routed netlist with the RTL at 64 sets | proved, exit 0 | proved, exit 0 | `make pnr` |
| Run time of the flow, 4 cores of a shared 8-core machine | none set | 1,436 s | `make pnr` |

## Known issues

- `top_fill_bandwidth` fails: fills reach 12.3 GB/s against the required 16 GB/s, because the 256-bit memory read channel caps fills at 12.8 GB/s at 400 MHz.
- `make pnr` fails on hold. The two failing paths run from the B channel ports (`mif_slc_b`, `mif_slc_b_valid`) through logic alone in the write-back buffer to the write-back events `slc_regs_evt[3:2]`: -114.6 ps at the fast corner and -37.1 ps at the slow corner. A path from an input port straight to an output port has little room between setup and hold, because the virtual clock of the port delays spans the earliest to the latest arrival of the slice's clock (364 to 648 ps in that run), and the repair could not pad these two far enough. Registering `wbb_evt_wb` and `wbb_evt_wb_err` in the write-back buffer, as the tag pipeline and the MSHRs now do with their events, would take both paths off the outputs. That change has not been made, and the layout has not been run with it.
- Two attempts were made at closing the layout, and work on it stopped after them. The first attempt timed the ports on the slice's own clock, which needed 22,943 hold buffers, and it was stopped in global routing with 11,207 tracks of overflow. The second attempt (ports on the aligned virtual clock, core at 40%, the tag pipeline's events registered) was stopped by hand in its repair after global routing, which had finished with every edge still holding free tracks. Its rerun, with the MSHRs' fill error event registered too, is the run measured above. Between the two attempts, a floorplan with the SRAMs in columns facing channels of cells was stopped in global placement, because its wire length was two and a half times that of the macro placer's arrangement.
- The virtual clock of the port delays takes the earliest arrival of the slice's clock as its early edge, while most registers see the clock later, which makes hold at the input ports harder to meet. The hold repair of the measured run inserted 16,132 buffers, and how many of them serve input ports has not been counted.
- The reset port of the slice is not timed in the layout, as in synthesis, so recovery and removal at its flops are not checked.
- The hit, miss, drop and fill error events of a slice reach the counters a cycle later than before, because the tag pipeline and the MSHRs register them.
- Timing of the whole block is known only from the synthesis layout estimate (+102.6 ps, worst path from the sketch seed RAM to `apb_prdata`). Before wide nets are buffered, synthesis reports -459.8 ps, in the order tracker. The path from the tag pipeline's T2 op register into the MSHRs' `next_q`, reported at -339 ps by an earlier synthesis, was not among the failing paths of any layout run and has not been cut.
- On the synthesized netlist started from unknown values, `s0_axi_bresp`, `s0_axi_rresp`, `s0_axi_rlast`, the same three of `s1_axi` and `m_axi_wlast` are unknown in reset and after it, until the order tracker's R register, its B queue entry or the memory interface's W register that drives them is first written, because none of these is reset (`gls_reset_known`, listed in `dv/known_failures.txt`). The AXI rules let a receiver ignore them while VALID is low. With these seven outputs gated by their VALID in a copy of `rtl/frb_top.sv`, the same run found every checked output known.
- A probe with macro models whose read data is unknown on a cycle after one without a read (kept outside the repository) fails `top_mix_short` at cycle 1,060, in an RTL run from unknown values and on the netlist alike: the handshake outputs of `s1_axi`, then of `s0_axi` and `m_axi`, become unknown. A probe bound into the tag pipeline of the RTL run found the first use of unknown data in slice 2 at cycle 1,058, in an op whose line address was unknown. Reading the RTL points to the op pool, which reads an op's header from its header RAM as the op enters T0 and offers the RAM output until the tag pipeline takes the op, so an op that waits in T0 is offered with a header that only a held RAM output keeps. The tag pipeline's T1 stage, which holds across a stall and uses the tag and PLRU RAM outputs again when the stall ends, relies on held read data in the same way. With the present models, which hold read data, the same RTL run from unknown values passes.
- Gate-level simulation runs the synthesized netlist without delays or timing checks. It relies on the simulator taking the macro models' inputs from before the clock edge, although the cell flops change their outputs in the same time step (see `tools/README.rst`). The routed netlist has not been simulated.
- Formal proofs cover the FIFO, the write-back buffer, the maintenance controller and walkers and the coalescing buffer's tag side. The MSHRs and the op pool have none.
- The slice testbench accepted a fill read of a line that a STASH had allocated without one, planted in a copy of the tag pipeline; only the slice fill-read checker's `a_no_fill_read` reported it. The order-tracker checker watches one visit a slot at a time, so it skips a visit that takes a slot while the slot's previous visit still has beats waiting for R.
- The formal checks of the coalescing buffer's array reads (`cb`) and of the order tracker's read order (`tracker`) are bounded to 13 and 11 cycles after reset, short of the target of full proofs, because ABC pdr was stopped unfinished after 17 and 8 minutes. The tracker check also uses only 4 of the 32 read slots, two IDs and no write bursts, and the `cb` check models the tag pipeline by its rules instead of running it.
- Timing is known only from the synthesis layout estimate. Its worst path (+43.1 ps) runs through the APB read multiplexer, from the stash engine's `STASH_CONS` register to `apb_prdata`. Before wide nets are buffered, synthesis reports -405 ps; these paths have not been shortened further.
- No write-back entry is reserved for a maintenance op at issue. The slice cancels a CLEAN or CLEAN_INVALIDATE that finds no free entry and blocks the maintenance source, so the retire of a fully dirty bank lowers the digest rate to 0.738 a cycle while it runs (`top_perf_swap`).
- The sketch rate beside the full stash stream (0.824 row updates a cycle per slice, `top_perf_stash`) clears its target of 0.8 by a small margin.
- An engine's maintenance command is accepted only when it starts, so the engine holds it while it is queued. SLVERR acknowledgements of an engine's command are not reported, because the engines have no error input. The register block refuses a mask write that would leave an engine's partition empty while its command may run, so the engines' ZERO commands always find a way.
- While a fill beat is written, every data-stage write in the slice waits a cycle, because there is one write bus per line half.
- The register block refuses an empty mask for a partition that an engine's command may still need, so the interface's error case of a sketch update that misses in a partition with an empty mask cannot occur. `top_sketch_drop` and `top_irq_events` drop updates with failed fills instead.
- The maintenance checker watches the software end line of 34 bits for changes while a command is busy or a write is refused, but not bit 8 of `MAINT_END_HI`, which is kept in a flop of its own.
- The write-back buffer proof ran past its 240 s limit on this machine while other jobs were running, with the design before and after the change to the buffer's W reads. Copies with the limit raised proved the earlier design in 241 s and the current one in 535 s and 590 s, under different loads, so `make formal` may fail on its time limit until the proof is made faster or its limit is reviewed.
- Cover points are counted in Verilator only. The simulator compiles the same cover properties with every test, but its counts are not read.
- Four cover points stand for their event through a condition that their checker can see: `c_first_cycle_transfer`, `c_stash_meets_read`, `c_swap_while_clearing` and `c_reset_ops_open` (*Fribourg-LLC test plan*, section Cover points).
- The slice checker reads internal signals of the tag pipeline, op pool, MSHRs, write-back buffer and atomic unit by name in its bind, so a renamed signal breaks the build. It decodes the T2 outcome with constants of its own, which its assertions tie to what T2 does with each outcome.
- Three coverage points on two lines are waived as unreachable, with their reasons in `dv/coverage_waivers.txt`: both arms of the MSHR list-read guard and the default arm of the stash register decode.
- Coverage figures come from Verilator, which counts a combinational block as covered whenever it evaluates, also on cycles with no op in its stage, and puts no points on continuous assignments.
- The top-level reference model checks each AXI read visit against one state of its line, besides byte by byte, but each read alone: a write whose SLVERR leaves open whether it happened may be seen by one read and not by a later one. The memory images of the maintenance checks are compared byte by byte only, ring reads are checked as whole record lines by the stash model, and bank lines are checked only in memory after a retire. A visit that the search cannot decide within 20,000 steps fails; no run has reached that limit. The slice testbench checks single versions only partly.

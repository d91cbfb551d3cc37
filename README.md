# Fribourg-LLC

Fribourg-LLC is a 2 MiB, four-slice, 16-way shared last-level cache for a
network telemetry processor, written in SystemVerilog for ASAP7 at 400 MHz.
The specification covers in-cache sketch counters, AXI5 atomic add and max,
eight way partitions and a header stash. This build has the main path: the
four slices with their coalescing buffers and atomic units, both AXI5 ports,
the memory port, partitions and the registers that go with them. The sketch
and stash engines and maintenance are not built yet, and the ingress units
do not yet send atomics to the slices (see Known issues).

```
 s0_axi ─► ingress 0 ─ tracker 0 ─┐              ┌─ slice 0 ─┐
 s1_axi ─► ingress 1 ─ tracker 1 ─┤              ├─ slice 1 ─┤
 dig ────► (sketch engine) ───────┼── crossbar ──┤           ├─ memory ─► m_axi
 stash ──► (stash engine) ────────┤              ├─ slice 2 ─┤  interface
 apb ────► registers ─ (maint.) ──┘              └─ slice 3 ─┘

 slice: op pool ─► tag pipeline (T0-T2) ─► data stage ─► responses
        MSHRs, write-back buffer, coalescing buffer, atomic unit
```

Units in parentheses are specified but not built, except the stash engine,
which is built and tested on its own but not yet connected.

## Features in this build

| Feature | Detail |
|---|---|
| Capacity | 2 MiB in four slices of 512 sets x 16 ways x 64-byte lines, XOR-folded slice hash |
| Core ports | Two AXI5 subordinates, 256-bit data, 40-bit address, 8-bit ID, AxUSER partition; INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned transfers, W before AW, per-ID order kept across slices |
| Partitions | Eight run-time way masks with tree-PLRU replacement inside each mask; lines in removed ways keep hitting; a miss with an empty mask answers SLVERR |
| Misses | 16 MSHRs a slice with merging and in-order replay, allocation without a memory read for full-line writes, 8-entry write-back buffer a slice with same-line ordering |
| Errors | A failed fill answers SLVERR to every waiting access and leaves the line invalid; a failed write-back is counted and raises the interrupt |
| Memory port | One AXI4 manager, 256-bit data, whole-line transfers, responses in any order |
| Registers | APB4 with ID, status, interrupt, partition masks and modes and event counters; the sketch, stash and maintenance windows are passed to their engines; C header in `sw/frb_regs.h` |

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the protocol models `doc/protocol_models.rst` and the
review of the plan `doc/design_review.rst`. The RTL is in `rtl/`
(`rtl/frb_rtl.f` lists it), bound checkers in `rtl/chk/`, macro simulation
models in `rtl/sim/` and the testbenches in `dv/`.

## Building and testing

The continuous-integration run, `.ci/run`, installs what it needs and calls

```
make lint elab mutants test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size block and on the 64-set layout size, and on the maintenance controller alone until the top level instantiates it |
| `make test` | Every self-checking test in `dv/*/tests.txt` and `dv/unit/*/tests.txt`, in the simulator and then in Verilator, with assertions on and a random start state; tests in `dv/known_failures.txt` are reported as expected failures |
| `make elab` | Synthesis reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | Runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, against its test |
| `make coverage` | Runs every test of `make test` in Verilator with line and branch coverage and every flop started at zero, then reports the covered points of each file in `rtl/` (in `build/coverage/`). It fails below 90%. Exclusions and their reasons are in `dv/coverage_waivers.txt`. Not part of CI |
| `make synth` | Full-size synthesis to ASAP7 with the SRAM macros: flops per slice and per block, worst paths (in `build/synth/`) |
| `make model` | Model-checks the two Murphi models in `model/` (needs the Debian package `rumur`; not part of CI) |

The tools behind each step and their versions are described in
`tools/README.rst`. Layout (`make pnr`) and formal proofs (`make formal`)
are not written yet.

## Measured results

| Measure | Limit or target | Result | Make target |
|---|---|---|---|
| Read hit latency, cache idle, AR to first R beat | at most 14 cycles | 11 cycles (`top_hit_latency`) | `make test` |
| Reset walk, reset to STATUS.INIT_DONE | at most 1,024 cycles | 513 cycles (`top_reset_access`) | `make test` |
| Fill bandwidth, streaming misses, 100-cycle memory | about 16 GB/s | 12.4 GB/s (`top_fill_bandwidth`, fails) | `make test` |
| Flops per slice instance, outside macros | under 12,000 | 3,965 | `make synth` |
| Flops of the whole block divided by four | under 12,000 | 5,940 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +7.3 ps | `make synth` |
| Line coverage of the RTL | at least 90% | 100.0%, 332 of 332 points (13 points of units not built waived) | `make coverage` |
| Branch coverage of the RTL | at least 90% | 99.8%, 505 of 506 points (12 points of units not built waived) | `make coverage` |
| Deliberate test bugs killed | every one of 30, at most two waived | 29 killed, 1 survived and waived (row 13, reason in `dv/mutants/waivers.txt`) | `make mutants` |
| Message protocol model | no error | 7,814,388 states, no error | `make model` |
| Pipeline protocol model | no error | 2,602,653 states, no error | `make model` |

The flop counts leave out the units not built yet and the stash engine, which the top level does not instantiate yet. The throughput targets for
sketch updates (0.45 and 0.8 row updates a cycle per slice) and the stash
stream are not measured, because those engines are not built.

## Known issues

- AXI atomics (AWATOP not zero) complete with SLVERR and change nothing, because the ingress units do not yet send them to the slices. The slices perform atomics and sketch updates, which the slice testbench tests (`slice_amo_*`, `slice_sketch_lanes`, `slice_cb_*`). `top_atomic` fails for this reason.
- The sketch and stash engines are not built, so `dig_tready` and `stash_tready` stay low and their registers answer as unmapped addresses. `top_streams` fails for this reason.
- The maintenance controller (`rtl/frb_maint.sv`, with its walkers) is built and tested on its own (`dv/unit/maint`), but `frb_top` does not instantiate it yet, so the maintenance registers still answer as unmapped addresses and `make lint` checks it as a separate top.
- No write-back entry is reserved for a maintenance op at issue, unlike the first plan. The slice cancels a CLEAN or CLEAN_INVALIDATE that finds no free entry and blocks the maintenance source, so the retire of a dirty bank takes more issue slots from sketch updates (*Fribourg-LLC design review*, row R4).
- An engine's maintenance command is accepted only when it starts, so the engine holds valid and the command while it is queued. SLVERR acknowledgements of an engine's command are not reported, because the engines have no error input.
- The op pool grants a source one cycle after the source first offers a flit to that slice. The stash engine moves to another slice with every line, so from the grant logic it is expected to lose a cycle per line and reach about two beats in three cycles at the top level, although it takes one beat a cycle against the prompt stand-in of `stash_rate`. This is not measured, because the engine is not connected yet.
- A stash ring that ends exactly at 2^40 is zeroed up to its last line only, because the maintenance command's end line has 34 bits. That line is allocated by its first STASH, which costs one tag write.
- The sketch and stash throughput targets and their combined target are not measured, because those engines are not built.
- `top_fill_bandwidth` fails: fills reach 12.4 GB/s against the required 16 GB/s, because the 256-bit memory read channel caps fills at 12.8 GB/s at 400 MHz.
- Place and route, the equivalence check of the routed netlist, gate-level simulation and formal proofs have not been run, and their make targets do not exist yet.
- Timing is known only from the synthesis layout estimate (+7.3 ps), which meets the clock with little margin. Its worst path runs from an ingress unit's line image through the crossbar ready to `WREADY`, because the one-beat W register is refilled in the cycle its beat is taken. A second W entry (288 flops an ingress) would take that path off the port. Before wide nets are buffered, synthesis reports -502 ps, in the order tracker's beat-issue logic; these paths have not been shortened further.
- The order tracker leaves a beat read from its slot RAM in the RAM's output register until the R register is free. The macros' simulation models hold read data until the next read, but their Liberty files do not state it, as for the data array below.
- A hand count of the complete design (coalescing buffer included) gives about 12,300 flops a slice, over the limit of 12,000. It has not been confirmed by synthesis.
- Design-review findings that need units not built yet have no test: rows 3, 6, 8, 11, 12, B, D, E, R1, R4 and R6 of `doc/design_review.rst`, the top-level parts of rows A and R3, and the maintenance parts of rows 2, 5 and 10.
- The lane ALU sits in the second data-stage cycle after the macro read and the buffer entry select. Its timing at 400 MHz has not been checked by synthesis.
- While a fill beat is written, every data-stage write in the slice waits a cycle, because there is one write bus per line half.
- Coverage figures come from Verilator, which counts a combinational block as covered whenever it evaluates, also on cycles with no op in its stage, and puts no points on continuous assignments.
- The top-level reference model checks data byte by byte, so it would not see a read that mixes two writes within one line visit. The slice testbench checks this only partly.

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
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes: FIFO order, write-back buffer ordering and ownership, maintenance completion order, start bound and write-back drain, one MSHR per line, the op pool's issue wait bound; bounded checks of MSHR replay order (10 cycles) and op pool order (8 cycles). Any failed, timed-out or undecided proof or check fails |
| `make mutants` | Runs the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, against its test |
| `make coverage` | Runs every test of `make test` in Verilator with line and branch coverage and every flop started at zero, then reports the covered points of each file in `rtl/` (in `build/coverage/`). It fails below 90%. Exclusions and their reasons are in `dv/coverage_waivers.txt`, which holds none today |
| `make synth` | Full-size synthesis to ASAP7 with the SRAM macros: flops per slice and per block, worst paths (in `build/synth/`) |
| `make model` | Model-checks the two Murphi models in `model/` (needs the Debian package `rumur`; not part of CI) |

The tools behind each step and their versions are described in
`tools/README.rst`. Layout (`make pnr`) is not written yet.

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
| Flops per slice instance, outside macros | under 12,000 | 8,527 | `make synth` |
| Flops of the whole block divided by four | under 12,000 | 11,480 | `make synth` |
| Flops of a slice's coalescing buffer and lane ALU | none set (estimate 4,250) | 4,344 | `make synth` |
| Worst setup slack at 400 MHz, slow corner, synthesis layout estimate | not negative | +87.6 ps | `make synth` |
| Line coverage of the RTL | at least 90% | 99.8%, 605 of 606 points, none waived | `make coverage` |
| Branch coverage of the RTL | at least 90% | 99.9%, 849 of 850 points, none waived | `make coverage` |
| Formal proofs at small sizes | every one proved, none bounded or undecided | 6 of 8 proved; 2 bounded checks passed (`mshr_replay` 10 cycles, `op_pool` 8 cycles), target not met; 279 s on one core | `make formal` |
| Deliberate test bugs killed | every one, at most two waived | 39 of 40 killed, 1 survived and waived (row 13, reason in `dv/mutants/waivers.txt`) | `make mutants` |
| Message protocol model | no error | 7,814,388 states, no error | `make model` |
| Pipeline protocol model | no error | 2,602,653 states, no error | `make model` |

The per-unit flop counts are in *Fribourg-LLC architecture*, section Flops.
The protocol-model results were measured on the slice's protocol before the
atomic unit and the engines were added, and the models have not been run
again since.

## Known issues

- `top_fill_bandwidth` fails: fills reach 12.3 GB/s against the required 16 GB/s, because the 256-bit memory read channel caps fills at 12.8 GB/s at 400 MHz.
- Place and route, the equivalence check of the routed netlist and gate-level simulation have not been run, and their make targets do not exist yet.
- Formal proofs cover the FIFO, the write-back buffer, the maintenance controller and walkers, one MSHR per line and the op pool's issue wait bound. MSHR replay order and op pool order are bounded checks only (`mshr_replay` to 10 cycles, `op_pool` to 8 cycles from reset), because their induction steps did not finish within 400 s. At 10 cycles `mshr_replay` misses a planted fault that first shows in the eleventh cycle (the slice checker catches it in `slice_random`). The order tracker and atomic unit have no proof.
- One MSHR per line is proved only under the tag pipeline's allocation rule (`a_alloc_line_not_held`), which is checked in simulation, not proved.
- The op pool's issue wait bound is counted in round-robin grants: a waiting source is loaded before four grants to other sources, but replays, forced maintenance slots and T0 holds add cycles that the bound does not limit.
- The `op_pool` check takes each op's source in the modelled tag pipeline from its reference, not from the header RAM, so it does not cover the header RAM's contents.
- Timing is known only from the synthesis layout estimate. Its worst path (+87.6 ps) runs through the APB read multiplexer from `apb_penable` to `apb_prdata`. Before wide nets are buffered, synthesis reports -339 ps; these paths have not been shortened further.
- The order tracker leaves a beat read from its slot RAM in the RAM's output register until the R register is free. The register-file models hold read data until the next read, but the macros' Liberty files do not state it.
- No write-back entry is reserved for a maintenance op at issue. The slice cancels a CLEAN or CLEAN_INVALIDATE that finds no free entry and blocks the maintenance source, so the retire of a fully dirty bank lowers the digest rate to 0.738 a cycle while it runs (`top_perf_swap`).
- The sketch rate beside the full stash stream (0.824 row updates a cycle per slice, `top_perf_stash`) clears its target of 0.8 by a small margin.
- An engine's maintenance command is accepted only when it starts, so the engine holds it while it is queued. SLVERR acknowledgements of an engine's command (a ZERO by range that finds an empty mask) are not reported, because the engines have no error input.
- A stash ring that ends exactly at 2^40 is zeroed up to its last line only, because the maintenance command's end line has 34 bits. That line is allocated by its first STASH, which costs one tag write.
- While a fill beat is written, every data-stage write in the slice waits a cycle, because there is one write bus per line half.
- The test plan's cover points are produced and, where the test says so, confirmed by named tests (*Fribourg-LLC test plan*, section Cover points). No functional coverage is collected, so `make coverage` does not count them.
- Coverage figures come from Verilator, which counts a combinational block as covered whenever it evaluates, also on cycles with no op in its stage, and puts no points on continuous assignments.
- The top-level reference model checks data byte by byte, so it would not see a read that mixes two writes within one line visit. The slice testbench checks this only partly.

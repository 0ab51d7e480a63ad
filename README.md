# Bharal-RTU

Bharal-RTU is a ray-tracing unit for the shader cores of a smartphone GPU, written in SystemVerilog. It bins
rays into coherent packets by an origin-direction hash, walks a two-level BVH held in the GPU's L2 through one
AXI4 master, and returns the closest hit of every ray. A sort-only build writes the packets to per-context
descriptor rings in memory instead, for GPUs that traverse in software. The top-level parameter `BUILD` selects
the full build (0) or the sort-only build (1).

```
 ray intake ──> bhr_key ──> bhr_bin ──> packets ──> bhr_sched <──────────────┐
 (384b)          │  invalid    │ store     (full)      │ 2 lookups/cycle     │ leaf results,
                 │  rays       │ 2 banks               v                     │ slot frees
                 │             │            bhr_ncache (2 banks, 32 MSHRs)   │
                 │             │               │ box     │ tri     │ inst    │
                 │             │               v         v         v         │
                 │             │            bhr_box   bhr_tri   bhr_inst ────┤
                 │             │               │         v                   │
                 │             │               └───> bhr_hit ────────────────┘
                 v             v (sort-only)          │  candidate / verdict ports
          result return <──────┼──────────────────── bhr_hit ──> hit return (192b)
                               v
   APB ──> bhr_ctx       bhr_mem packet writer ──> AXI4 128b master <── node fills,
                                                                        stack spills and refills
```

## Features

- APB4 registers and four dispatch contexts, each with a shadow set and two active banks. A commit takes effect
  at the context's next ray, rays in flight finish on their own bank, and a retired-epoch register tells the
  driver when the old structure may be freed. Aborts, flushes, fault records with the AXI response as
  received, twelve performance counters and a level interrupt.
- A 384-bit valid/ready ray intake at one ray per cycle, with input checks and a 21-bit sort key of quantized
  origin, octant, dominant axis and face coordinates, Morton-interleaved and XOR-folded into the context's bin
  range.
- A ray store of 1,024 rays (2,048 sort-only) in two banks with 64 bins (128 sort-only). Lists release by
  age, abort, threshold, context conflict, high watermark over the rays of open lists (oldest first, from a
  queue of lists in opening order), flush and commit, and never wait for downstream space.
- 256 traversal slots with per-context quotas, a free-slot queue, split box and leaf ready queues kept as
  queues of slot numbers in RAM, and an 8-entry short stack per slot that spills and refills four entries at
  a time.
- A 32 KB 4-way node cache in two banks with 32 shared MSHRs that merge waiting rays. Each bank takes a
  lookup in every cycle while fills are installed, both banks can deliver a box node in one cycle through a
  box queue, replacement is tree pseudo-LRU, and every line has a valid bit per context, so a commit drops
  only its own context's lines.
- A box tester (one 4-wide node per cycle, exact dequantization, a slab test rounded outward so that no
  child that float64 hits is culled over the whole FP32 range), a watertight FP32 triangle tester (one
  triangle per cycle, 39 cycles deep) and an instance transformer.
- Closest hit per slot with a fixed tie rule, candidate and verdict ports for non-opaque triangles and
  procedural leaves, fixed bounds on a verdict's wait under continuous triangle and hit traffic and on the end
  of an aborted ray that waits for a verdict, and results out of order by tag.
- One AXI4 128-bit master with 6-bit IDs. Errors end the affected rays with FAULT and never hang.
- The sort-only build's packet writer, with one descriptor ring per context.
- FIFOs over 4,096 bits keep their entries in the RAM wrapper, which maps them onto the PDK's macros.

The ports, registers, formats and arithmetic are specified in `doc/interface.rst`. Each unit has its own page
in `doc/`. The design review and the tests that cover it are in `doc/design_review.rst`, the verification
environment in `doc/verification.rst`, and synthesis results in `doc/timing.rst`.

## Using it

The test command is `make lint test elab mutants`. `.ci/run` installs the Python packages the tests import
(NumPy and softfloatpy) into a virtual environment of its own, installing python3-venv where it is missing,
and hands that interpreter to make as `PYTHON`. It takes the tools from your `PATH` as it is, and it sets
`JOBS` to the cores that it may use (`nproc`, which follows an affinity mask such as that of `taskset`), not
to the cores of the machine. It runs `make lint elab` and `make test` as a first stage, then `make formal`
alone and `make coverage` with `make mutants` beside it as a second stage, and prints
the time of each target and stage. Every target runs even where an earlier one failed, and the logs are in
`build/ci/`. The run ends with the mutants' counts on a line of their own and then one line
`N passed, N failed` over every lint and elab target, test run, proof, coverage run and coverage check, and
it exits non-zero if any of them failed. The mutant baseline repeats only the runs that `make test` did
not pass, and each mutant stops at its first failing run. `make perf`, the long performance run, is not
part of CI, and its functional version `full_perf_sort` runs in `make test`. `make help` lists every
target, among them `make model` (protocol models of the node cache), `make synth`, `make pnr`, and
`make gls` and `make gls-reset` (simulation of the synthesized netlists), which run outside CI. Everything
that names a particular simulator, synthesis or layout tool is in `tools/` (see `tools/README.rst`). The
register header for software is `include/bhr_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Box tester busy, 256 slots, 100-cycle memory, 20,000 cycles | at least 75% | 85.1% | `make test TESTS=full_perf_box` |
| Node-line reads cut by sorting, team scene, one-bounce diffuse rays | at least 30% | -10.6% (sorting reads more); the key alone, presorted outside the design: -8.6% | `make perf` |
| Intake stall of other contexts during a commit, full / sort-only | 0 cycles | 0 / 0 cycles over 8 commits | `make test TESTS="full_commit sort_commit"` |
| Commit to first new-epoch ray, full / sort-only | at most 8 cycles | 2 / at most 3 cycles | `make test TESTS="full_commit sort_commit"` |
| Age overshoot, every slot busy, store full, short limits on four contexts, full build | at most 40 cycles | 3 cycles | `make test TESTS=full_age_load` |
| Age overshoot with another context aborted, full build | at most 40 cycles | at most 22 cycles | `make test TESTS=full_abort_age` |
| Age overshoot at the top level, sort-only, cycles with the write port busy excluded | at most 40 cycles | at most 24 cycles | `make test TESTS=sort_age` |
| Worst age overshoot in the bin manager's benches, full / sort-only: aligned deadlines, every list due at once, store full with the drain stopped, abort against age | at most 40 cycles | 19 / 9, 35 / 25, 4 / 4, 3 / 3 cycles | `make test TESTS="bin_full bin_sort"` |
| Node cache read bandwidth, every lookup a miss, 100-cycle memory | 16 bytes per cycle | 15.97 | `make test TESTS=ncache_perf` |
| Line and branch coverage, full build / sort-only build | 90% | lines 99.5% / 99.5%, branches 99.2% / 99.5%; 82 of 82 / 46 of 46 test-plan cover points hit | `make coverage` |
| Formal proofs | every proof passes | 29 of 29 tasks pass | `make formal` |
| Mutants | survivors proved equivalent, at most two waived | 55 rows: 48 killed, 6 proved equivalent, 1 waived, no survivor | `make mutants` |
| Units laid out with every net routed, no router DRC violation, no negative slack (setup WC, hold BC) and the routed netlist proved equal to the RTL | all 14 | 9 of 14; 3 miss setup, 1 proof without an answer, 1 not laid out | `make pnr-<unit>` |

Both builds synthesize at full size at the slow ASAP7 corner (`make synth-full`, `make synth-sort`, figures
in `doc/timing.rst`). The full build has 1,055,307 cells, 196,838 registers and 221 macros in 224,755 um2, the
sort-only build 495,097 cells, 69,209 registers and 45 macros in 115,757 um2. Both meet 400 MHz by every
figure of synthesis, with little to spare: the written netlists with 6 ps and 96 ps, synthesis's own layout
estimate with 41 ps and 1 ps. The traversal scheduler's own run misses the clock between registers on its
written netlist by 174 ps (`make synth-sched`, see Known issues). The netlists of both builds pass one short
top-level test each and leave reset with every control output known (`make gls`, `make gls-reset`).

`make pnr` lays out each unit on its own, with the unit budgets on its ports, and proves each routed netlist
equal to its RTL. Nine of the fourteen units pass: the context manager, the key generator, the ray setup,
the instance transformer, the box tester, and both builds' hit unit and memory port. Five of these were laid
out on older RTL and not again (see Known issues). The node cache routes clean and meets timing, but its
proof ends with no answer. The triangle tester, the full build's bin manager and the scheduler route clean
but miss setup at the slow corner, and the sort-only bin manager was not laid out (`doc/timing.rst`,
Layout). The layout reads a corrected abstract of the `fakeregfile_128x64` macro, whose stock power stripes
lie too close to its pins for the router.

## Known issues

- Sorting does not reach its target. With the driver's setting for bounce rays, a key of direction alone
  (octant, face and face coordinates), sorting reads 10.6% more node lines than bypass on the team scene's
  bounce rays, and the same rays presorted by the key outside the design read 8.6% more. The shader's tile
  order already starts consecutive warps at the same hit points, while a bin of the direction key gathers
  rays from a whole tile row, whose paths part below the top of the tree. Coarser keys allow a cut of 5% to
  8% when presorted, which the design loses because it releases lists in the order in which they fill, so
  the packets in traversal at one time come from different bins (`doc/verification.rst`, Performance).
- The triangle tester is 39 cycles deep, against the requirement's "about 14 stages". With FP32 adds of
  three cycles, multiplies of four and a reciprocal of ten at 400 MHz, its chain of five adds, three
  multiplies and a reciprocal cannot be shorter without changing a result bit (`doc/tri.rst`).
- Timing at 400 MHz is met with little margin. The full build's written netlist has 6 ps to spare, between
  two registers of the box tester's slab stage (`u_lo.s1_sub` to `u_hi.s2_shift[3]`, `make synth-full`), and
  synthesis's layout estimate of the sort-only build has 1 ps, from the registered reset `rst_n_q` to
  `ray_ready` (`make synth-sort`). Runs of nearly equal RTL moved the figures by up to 100 ps, and neither
  build has been laid out (`doc/timing.rst`).
- The traversal scheduler's own synthesis run fails between registers on its written netlist
  (`make synth-sched`): 1,056 endpoints, worst slack -174 ps, from the refill's slot register
  `u_sched.u_refill.hold_slot[5]` to bits 51 to 56 of the slot state `u_sched.state[*]` of every slot (worst
  at `u_sched.state[11][56]`), through nets of fan-out 26 and 220. Runs with 3 and 4 threads give the same
  figures. The layout estimate of the same run meets the clock between registers with 148 ps, and the full
  build's run has no failing endpoint (`doc/timing.rst`, Units).
- The random-initial-state tests leave the top level's reset register unknown instead of random. A random 1
  there lets the units take one step from random state in the first cycle of a reset, and their bound
  checkers report that step, while the ports are held off by `rst_n`.
- A ray's time in traversal has a bound only beside the node cache's answer time, for which no bound is
  specified. The scheduler bounds every wait of its own (`doc/sched.rst`, Progress bounds).
- The 16-ulp widening of slab distances on an axis with a subnormal reciprocal rests on the reciprocal's
  error bound. No vector was found in which the 4-ulp widening culls a child that float64 hits.
- Layout passes for nine of the fourteen units (`make pnr-<unit>`), five of them in an earlier run on older
  RTL that was not repeated. The triangle tester, the full build's bin manager and the scheduler miss setup
  at the slow corner by 103.7, 31.7 and 67.0 ps, each on a path from a register to a unit output, whose
  clock arrives 436 to 494 ps late through the clock tree. The proof of the triangle tester ends with no
  answer, because synthesis removed 4 of its 12 `fakeregfile_32x46` macros. The node cache's proof also ends
  with no answer, and the sort-only bin manager was not laid out. Neither build has a layout.
- The layout replaces the platform's abstract of `fakeregfile_128x64`, whose M4 power stripes start
  0.024 um from its pins where the M4 rules ask 0.072 um, with a copy whose stripes start 0.048 um further
  in. The macro has no GDS, so a real macro in its place must keep that spacing (`doc/timing.rst`, Macro
  abstract).
- `.ci/run` has not been seen to fit two cores. On a clean clone of commit 21d9509 run on two cores
  (`taskset -c 0,1 bash .ci/run`), `make lint elab` took 151 s, `make test` 941 s (a first stage of
  1,092 s) and `make formal` 216 s. `make coverage` then built 20 of its 30 Verilator models in 38 minutes,
  with `make mutants` beside it at a lower priority, and the run failed 62 minutes after its start when the
  machine's disk filled, before any of the 80 coverage runs. Neither the whole run on two cores nor the
  eight-core time was measured. Later commits run the mutants beside coverage at the same priority,
  because a proof started at the lower priority ran out of its wall-clock limit, and prove `m045` with the
  Yosys equivalence passes alone. A mutant stops at its first failing run, so the other listed seeds of a
  killed mutant are not run.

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
  queue of lists in opening order), flush and commit, and never wait for downstream space. Released
  packets of one bin wait together in their context's chain, so they leave one after another, and no
  packet is passed by more than twice the store's size in rays.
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
| Box tester busy, 256 slots, 100-cycle memory, 20,000 cycles | at least 75% | 79.7% | `make test TESTS=full_perf_box` |
| Node-line reads cut by sorting, team scene, one-bounce diffuse rays, centre 64 x 64 pixels of a 1,920 x 1,080 frame | at least 30% | -4.3% (sorting reads more); the same rays presorted by the model's bin: -1.9% | `make perf` |
| The same, whole-frame thumbnail of 64 x 64 pixels, before the grouped release order | at least 30% | -10.6%; presorted: -8.6% | `make perf PERF_WORKLOAD=thumbnail` |
| Intake stall of other contexts during a commit, full / sort-only | 0 cycles | 0 / 0 cycles over 8 commits | `make test TESTS="full_commit sort_commit"` |
| Commit to first new-epoch ray, full / sort-only | at most 8 cycles | 2 / at most 3 cycles | `make test TESTS="full_commit sort_commit"` |
| Age overshoot, every slot busy, store full, short limits on four contexts, full build | at most 40 cycles | 3 cycles | `make test TESTS=full_age_load` |
| Age overshoot with another context aborted, full build | at most 40 cycles | at most 23 cycles | `make test TESTS=full_abort_age` |
| Age overshoot at the top level, sort-only, cycles with the write port busy excluded | at most 40 cycles | at most 24 cycles | `make test TESTS=sort_age` |
| Worst age overshoot in the bin manager's benches, full / sort-only: aligned deadlines, every list due at once, store full with the drain stopped, abort against age | at most 40 cycles | 19 / 9, 35 / 25, 4 / 3, 3 / 3 cycles | `make test TESTS="bin_full bin_sort"` |
| Node cache read bandwidth, every lookup a miss, 100-cycle memory | 16 bytes per cycle | 15.97 | `make test TESTS=ncache_perf` |
| Line and branch coverage, full build / sort-only build | 90% | lines 99.5% / 99.6%, branches 99.2% / 99.5%; 82 of 82 / 46 of 46 test-plan cover points hit | `make coverage` |
| Formal proofs | every proof passes | 30 of 30 tasks pass | `make formal` |
| Mutants | survivors proved equivalent, at most two waived | 81 rows: 70 killed, 10 proved equivalent, 1 waived, no survivor | `make mutants` |
| Units laid out with every net routed, no router DRC violation, no negative slack (setup WC, hold BC) and the routed netlist proved equal to the RTL | all 14 | 13 of 14; the scheduler meets every layout figure, but the proof of its routed netlist ran out of memory and ended with no answer | `make pnr-<unit>` |
| `.ci/run` on a clean clone, two cores (`taskset -c 0,1`) | within 90 minutes | 77 minutes (4,638 s, commit `4c76f79`, see Known issues); four cores 2,730 s (commit `ee22c2c`); the landing run of commit `3930872` on the machine's eight cores 1,331 s | `.ci/run` |

The units were synthesized and timed at the slow ASAP7 corner one by one (`make synth-<unit>`), and the
whole builds with `make synth-full` and `make synth-sort` on commit `bd34550` (figures in
`doc/timing.rst`): the full build has 1,117,499 cells, 201,986 registers and 221 macros in 233,713 um2, the
sort-only build 668,593 cells, 80,106 registers and 45 macros in 138,538 um2. Both meet 400 MHz by
synthesis's own figure and its layout estimate (2 ps to spare each). On the netlist as written, before
the buffering and sizing of layout, the sort-only build meets it with 18 ps to spare, and the full build
misses by 125 ps on 8 endpoints (see Known issues). The gate-level runs (`make gls`, `make gls-reset`)
passed on the netlists of the earlier RTL and were not run again on commit `bd34550`.

`make pnr` lays out each unit on its own, with the unit budgets on its ports timed from the unit's clock
tree, and proves each routed netlist equal to its RTL. On the present RTL and constraints every unit routes
clean and meets setup at the slow corner and hold at the fast corner, and the routed netlists of all but
the scheduler are proved equal to their RTL (`doc/timing.rst`, Layout). The proof of the scheduler's routed netlist ran out of
the machine's memory and then ended with no answer. Its synthesized netlist was proved equal to its RTL in
1,184 s when nothing else ran beside the proof. The sort-only bin manager is laid out at half its store,
because its full size ran out of the machine's memory in placement. Both bin manager layouts ran from the
start on commit `bd34550`. The layout reads a corrected abstract of the `fakeregfile_128x64` macro,
whose stock power stripes lie too close to its pins for the router.

Release 1.0 is not declared, because the scheduler's routed netlist has not been proved equal to its RTL.

## Known issues

- Sorting does not reach its target. On the centre 64 x 64 pixels of a 1,920 x 1,080 frame of the team
  scene, with the driver's setting for bounce rays (hash mask 0x1FF000: octant, face, u and v, threshold
  16), sorting reads 4.3% more node lines than bypass, and the same rays presorted by the model's bin in
  windows of 1,024 read 1.9% more (`make perf`). The fold of that mask mixes about five octants in a bin,
  so the key of this setting allows no cut even presorted. Other masks allow up to 15% when presorted, and
  none reaches 30% (`doc/verification.rst`, Performance). The whole-frame thumbnail of 64 x 64 pixels gave
  -10.6% and -8.6% before the grouped release order and was not measured again.
- The grouped release order lowered the box tester's busy figure from 85.1% to 79.7%
  (`make test TESTS=full_perf_box`, target 75%). Why was not examined.
- The triangle tester is 39 cycles deep, against the requirement's "about 14 stages". With FP32 adds of
  three cycles, multiplies of four and a reciprocal of ten at 400 MHz, its chain of five adds, three
  multiplies and a reciprocal cannot be shorter without changing a result bit (`doc/tri.rst`).
- A ray's time in traversal has a bound only beside the node cache's answer time, for which no bound is
  specified. The scheduler bounds every wait of its own (`doc/sched.rst`, Progress bounds).
- The 16-ulp widening of slab distances on an axis with a subnormal reciprocal rests on the reciprocal's
  error bound. No vector was found in which the 4-ulp widening culls a child that float64 hits.
- The layout replaces the platform's abstract of `fakeregfile_128x64`, whose M4 power stripes start
  0.024 um from its pins where the M4 rules ask 0.072 um, with a copy whose stripes start 0.048 um further
  in. The macro has no GDS, so a real macro in its place must keep that spacing (`doc/timing.rst`, Macro
  abstract).
- `.ci/run` was measured once on two cores, on a clean clone of commit `4c76f79` under `taskset -c 0,1`
  with an empty HOME: 4,638 s (77 minutes), every stage passing (376 passed, 0 failed). Its first stage took
  1,324 s (`make lint elab` 161 s, `make test` 1,163 s), `make formal` 156 s, and `make coverage` 3,147 s
  with `make mutants` (1,447 s) beside it. The machine's other six cores ran layouts, proofs and tests at a
  load of 10 to 28 meanwhile, and the run's environment lacked the flow's platform settings, so every
  mutant proof ran on the open provers rather than the team's equivalence checker. Later commits add ten
  mutant rows, one proof task and the release chains' checker in the bin manager's benches, and were not
  measured on two cores. With them, a clean clone of commit `ee22c2c` ran on four cores (`taskset -c 0-3`)
  in 2,730 s, 377 passed, 0 failed, beside layouts and proofs. The margin to 90 minutes is thin. Two reductions keep it there: a mutant stops at
  its first failing run, so the other listed seeds of a killed mutant are not run, and coverage runs the
  first seed of each test.
- The scheduler's routed netlist was not proved equal to its RTL. The checker's first step, which follows
  the stages of synthesis back to the RTL, held 7.6 to 9.9 GB when the kernel ended it for lack of memory
  on the shared 24 GB machine, and the proof it then started without the stages ended with no answer
  after 3,164 s. Run alone with 10 GB or more free, the same job proved the scheduler's synthesized netlist
  equal to its RTL in 1,184 s, so the routed one should be proved the same way (`make pnr-sched` with at
  least 12 GB free). Synthesis moves no register of the scheduler. Reading only the needed fields of the
  256-slot state array would shrink the proof, and was not done because the layout would have to run again.
- The sort-only bin manager is laid out at half its store (`DEPTH=1024`), because at full size its global
  placement ran out of the machine's memory. The full size was not tried again after the release chains
  registered their link writes, so whether it now fits is not known.
- The full build's netlist as written (`make synth-full`, commit `bd34550`) misses 400 MHz by 125 ps in the
  box tester's slab stage and by 48 ps on the link write valid bits of the bin manager's release chains,
  whose path runs from the chain head through the drain's emptying of the chain to the compare that drops
  the earlier of two writes to one entry. Before the link writes were registered it missed by 301 ps on
  11,564 endpoints of the chains. Neither build has been laid out whole.
- The simulator reports a violated `unique case` (no item matches) in the FP32 adder's rounding select up to
  100 times in every full-build run. Its four items cover every value of the 2-bit select, so only an
  unknown select, held by pipeline registers without reset, can match none. This was read from the code,
  and the times of the reports were not checked. The test runner does not count such warnings, so a real
  violation would pass unseen.

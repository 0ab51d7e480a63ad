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
  procedural leaves, fixed bounds on a verdict's wait under continuous triangle results and on the end of an
  aborted ray that waits for a verdict, and results out of order by tag.
- One AXI4 128-bit master with 6-bit IDs. Errors end the affected rays with FAULT and never hang.
- The sort-only build's packet writer, with one descriptor ring per context.
- FIFOs over 4,096 bits keep their entries in the RAM wrapper, which maps them onto the PDK's macros.

The ports, registers, formats and arithmetic are specified in `doc/interface.rst`. Each unit has its own page
in `doc/`. The design review and the tests that cover it are in `doc/design_review.rst`, the verification
environment in `doc/verification.rst`, and synthesis results in `doc/timing.rst`.

## Using it

The test command is `make lint test elab mutants`. `.ci/run` installs the packages the tests import and runs
`make lint test elab` as a first stage, then `make perf coverage formal mutants` as a second stage, and
fails if any of them fails. `make help` lists every target, among them `make model` (protocol models of the
node cache), `make synth` and `make pnr`, which run outside CI. Everything that names a particular
simulator, synthesis or layout tool is in `tools/` (see `tools/README.rst`). The register header for
software is `include/bhr_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Box tester busy, 256 slots, 100-cycle memory, 20,000 cycles | at least 75% | 85.2% | `make test TESTS=full_perf_box` |
| Node-line reads cut by sorting, team scene, one-bounce diffuse rays | at least 30% | -10.6% (sorting reads more); the key alone, presorted outside the design: -8.6% | `make perf` |
| Intake stall of other contexts during a commit, full / sort-only | 0 cycles | 0 / 0 cycles over 8 commits | `make test TESTS="full_commit sort_commit"` |
| Commit to first new-epoch ray, full / sort-only | at most 8 cycles | 2 / at most 3 cycles | `make test TESTS="full_commit sort_commit"` |
| Age overshoot, every slot busy, store full, short limits on four contexts, full build | at most 40 cycles | 3 cycles | `make test TESTS=full_age_load` |
| Age overshoot with another context aborted, full build | at most 40 cycles | at most 22 cycles | `make test TESTS=full_abort_age` |
| Age overshoot at the top level, sort-only, cycles with the write port busy excluded | at most 40 cycles | at most 24 cycles | `make test TESTS=sort_age` |
| Worst age overshoot in the bin manager's benches, full / sort-only: aligned deadlines, every list due at once, store full with the drain stopped, abort against age | at most 40 cycles | 19 / 9, 35 / 25, 4 / 4, 3 / 3 cycles | `make test TESTS="bin_full bin_sort"` |
| Node cache read bandwidth, every lookup a miss, 100-cycle memory | 16 bytes per cycle | 15.97 | `make test TESTS=ncache_perf` |
| Line and branch coverage, full build / sort-only build | 90% | lines 99.5% / 99.5%, branches 99.1% / 99.5%; 82 of 82 / 46 of 46 test-plan cover points hit | `make coverage` |
| Formal proofs | every proof passes | 29 of 29 tasks pass | `make formal` |
| Mutants | survivors proved equivalent, at most two waived | 56 rows: 49 killed, 6 proved equivalent, 1 waived, no survivor | `make mutants` |

Both builds synthesize at full size at the slow ASAP7 corner (`make synth`, figures in `doc/timing.rst`).
The full build has 1,047,151 cells, 195,597 registers and 205 macros in 219,424 um2, the sort-only build
493,604 cells, 68,631 registers and 45 macros in 115,311 um2. On the written netlist the full build misses
400 MHz by 6 ps and the sort-only build by 21 ps, and synthesis's own layout estimate meets it in the
sort-only build and misses it by 8 ps in the full build. One unit, the FP32 adder, was placed and routed with
no violations (`make pnr`).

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
- Timing at 400 MHz is not quite closed after two rounds of RTL fixes. On the written netlist the full build
  misses by 6 ps at 512 endpoints, in the node cache's install write of the valid bits, and the sort-only
  build by 21 ps at one register of the packet writer's room check. By synthesis's layout estimate the full
  build misses by 8 ps on the paths from `rst_n` to the output ports that the reset holds low. Runs of
  nearly equal RTL moved these figures by up to 100 ps (`doc/timing.rst`).
- A verdict's wait has a fixed bound (41 cycles) except behind the owed verdict of an aborted ray whose result
  was already taken. That verdict's slot release waits for a cycle without another release on `slot_free`,
  so under a traversal result taken in every cycle the verdict behind it has no fixed bound (`doc/hit.rst`).
- Rays on a deep tree that spills and refills are slow beside scene traffic: in a diagnostic run the rays of
  one context on the deep tree returned 10,000 cycles after every other ray, and no test bounds that time.
- The specification does not say whether a flush covers rays that the intake accepted before the flush but
  had not yet written to the store. Such rays join a list after the flush and leave at their age limit.
- The 16-ulp widening of slab distances on an axis with a subnormal reciprocal rests on the reciprocal's
  error bound. No vector was found in which the 4-ulp widening culls a child that float64 hits.
- Only one small unit has been placed and routed; neither build has a layout.
- `.ci/run` took 42 minutes on a loaded eight-core machine, past its half-hour aim: about 12 minutes for
  the first stage, then 4 for `make perf`, 14 for `make coverage`, 2 for `make formal` and 13 for
  `make mutants`.

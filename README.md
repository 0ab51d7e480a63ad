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
  driver when the old structure may be freed. Aborts, flushes, fault records, twelve performance counters and
  a level interrupt.
- A 384-bit valid/ready ray intake at one ray per cycle, with input checks and a sort key of quantized origin,
  octant and dominant axis, Morton-interleaved and XOR-folded into the context's bin range.
- A ray store of 1,024 rays (2,048 sort-only) in two banks with 64 bins (128 sort-only). Lists release by
  age, abort, threshold, context conflict, high watermark, flush and commit, and never wait for downstream
  space.
- 256 traversal slots with per-context quotas, split box and leaf ready queues, and an 8-entry short stack per
  slot that spills and refills four entries at a time.
- A 32 KB 4-way node cache in two banks with 32 shared MSHRs that merge waiting rays.
- A box tester (one 4-wide node per cycle, exact dequantization, outward-widened slab test), a watertight FP32
  triangle tester (one triangle per cycle) and an instance transformer.
- Closest hit per slot with a fixed tie rule, candidate and verdict ports for non-opaque triangles and
  procedural leaves, and results out of order by tag.
- One AXI4 128-bit master with 6-bit IDs. Errors end the affected rays with FAULT and never hang.
- The sort-only build's packet writer, with one descriptor ring per context.

The ports, registers, formats and arithmetic are specified in `doc/interface.rst`. Each unit has its own page
in `doc/`. The design review and the tests that cover it are in `doc/design_review.rst`, and the
verification environment is described in `doc/verification.rst`.

## Using it

The test command is `make lint test elab mutants`. `.ci/run` installs the Python packages the tests import
and runs the same targets, lint and elab as parallel jobs. `make help` lists the other targets, among them
`make model` (protocol models of the node cache), `make synth` and `make pnr`, which run outside CI. Line
and branch coverage and formal proofs are not set up yet. Everything that names a particular simulator, synthesis or layout tool is
in `tools/` (see `tools/README.rst`). The register header for software is `include/bhr_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Box tester busy, 256 slots, 100-cycle memory, 20,000 cycles | at least 75% | 71.0% | `make test TESTS=full_perf_box` |
| Node-line fetches cut by sorting, team scene, one-bounce rays | at least 30% | 0.1% | `make test TESTS=full_perf_sort` |
| Intake stall of other contexts during a commit, sort-only | 0 cycles | 0 cycles over 8 commits | `make test TESTS=sort_commit` |
| Commit to first new-epoch ray, sort-only | at most 8 cycles | at most 3 cycles | `make test TESTS=sort_commit` |
| Age overshoot at the top level, sort-only, cycles with the write port busy excluded | at most 40 cycles | at most 21 cycles | `make test TESTS=sort_age` |
| Worst age overshoot, aligned deadlines, full / sort-only | at most 40 cycles | 19 / 9 cycles | `make test TESTS="bin_full bin_sort"` |
| Worst age overshoot, every list due at once, full / sort-only | at most 40 cycles | 35 / 25 cycles | `make test TESTS="bin_full bin_sort"` |
| Node cache read bandwidth, every lookup a miss, 100-cycle memory | 16 bytes per cycle | 15.98 | `make test TESTS=ncache_perf` |
| Mutants killed | 30 drawn, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |

Synthesis results per unit at the slow ASAP7 corner are in `doc/timing.rst` (`make synth`). Two small units
were placed and routed with no violations (`make pnr`). The block as a whole does not yet close timing at
400 MHz.

## Known issues

- A reset in mid-traffic of the full build is not clean: checkers in the key generator and the context
  manager fire, and the hit port later returns results for tags that are not open, some more than once
  (`full_reset`). The sort-only build passes the same sequence. This is data corruption and blocks a release.
- Under a saturated traversal drain the bin manager's checker reports lists far past their age limit (2,874
  cycles against a limit of 1,024 in `full_perf_box`), so the age bound does not hold in the full build at
  full load. The bin manager's own tests meet it.
- `full_perf_sort` measures a 0.1% cut in node-line fetches from sorting, against the 30% target. The team
  scene's rays read nearly every line of the image either way, so this workload may be dominated by first
  reads; it has not been diagnosed further.
- `full_perf_box` measures the box tester busy on 71.0% of cycles, below the 75% target. The cache banks hold
  their lookup ready low on 40 to 45% of cycles in that test, which appears to be the limit.
- Lookups carry no context, so a commit clears the cached lines of every context, not only its own.
- The node cache RTL sends each install through the bank pipeline as an operation of its own and frees an
  MSHR at once after an error. The protocol models check a different pipeline (`doc/ncache.rst`), so the
  RTL's variant rests on its directed tests of the models' counterexamples, not on a model.
- A fill error's fault record reports SLVERR whatever the response was (`full_errors`).
- `box_limits` fails: the specified box test can cull a child that float64 hits at the top of the FP32 range,
  where a scaled plane offset or a near distance rounds to infinity. Direction components of magnitude 2^126
  and above are covered only narrowly (`doc/interface.rst`, Box test).
- Timing at 400 MHz is not closed. The scheduler's slot admission misses by about 0.7 ns, and the FP32
  multiplier and adder last stages and the reciprocal miss by up to 0.35 ns on the written netlist. FIFOs in
  the key generator and the testers and the bin manager's next-pointer array are flop arrays over the layout
  flow's 4,096-bit memory limit (`doc/timing.rst`).
- An abort's early end of a ray awaiting a verdict waits for a cycle without another leaf result, so it has no
  fixed bound under continuous leaf traffic.

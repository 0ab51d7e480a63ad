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
- 256 traversal slots with per-context quotas (a packet larger than its context's quota enters while the
  context holds no slot, and a quota of 0 holds the context's packets back), a free-slot queue, split box and leaf ready queues kept as
  queues of slot numbers in RAM, and an 8-entry short stack per slot that spills and refills four entries at
  a time.
- A 32 KB 4-way node cache in two banks with 32 shared MSHRs that merge waiting rays. Each bank takes a
  lookup in every cycle while fills are installed, both banks can deliver a box node in one cycle through a
  box queue, replacement is tree pseudo-LRU, and every line has a valid bit per context, so a commit drops
  only its own context's lines.
- A box tester (one 4-wide node per cycle, exact dequantization, a slab test rounded outward so that no
  child that float64 hits is culled over the whole FP32 range), a watertight FP32 triangle tester (one
  triangle per cycle, 39 cycles from its queue to its result) and an instance transformer (a static instance
  every three cycles).
- Quantized-vertex triangle leaves in the full build: a QTRIANGLE child names one to eight triangles, four
  to a 64-byte line over a palette of six vertices stored as 16-bit offsets on a power-of-two grid from an
  FP32 origin, with an OPAQUE bit per triangle and a primitive base. The triangle tester picks and
  dequantizes one triangle a cycle in five stages ahead of its queue, and FP32 records pass the same
  stages, so both kinds mix at one triangle per cycle. Each triangle is its own traversal step and lookup.
- Motion blur in the full build: every ray carries an FP32 time, and motion instance records of two lines
  (the time-0 and time-1 matrices) are interpolated at the ray's time before the instance transform, one
  motion instance every four cycles. The sort-only build carries the time's bits as user bits.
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
to the cores of the machine. It runs `make formal` first and alone, because the solvers have time limits
that a loaded machine would exceed. It then writes the coverage plan (`make coverage-plan`), starts `make
coverage` in the background and runs `make lint elab`, `make test` and `make mutants` one after another
beside it, so that the long Verilator builds of coverage share the cores with the simulator's runs. It
prints the time of each target. Every target runs even where an earlier one failed, and the logs are in
`build/ci/`. Each simulation of `make test` stops at its fifth error (`TEST_ERROR_LIMIT`, empty for no
limit), so a failing run keeps a short log. The run ends with the mutants' counts on a line of their own and then one line
`N passed, N failed` over every lint and elab target, test run, proof, coverage run and coverage check, and
it exits non-zero if any of them failed. `make perf`, the long performance run, is not part of CI, and its
functional version `full_perf_sort` runs in `make test`. `make help` lists every target, among them `make
model` (protocol models of the node cache), `make synth`, `make pnr`, and `make gls` and `make gls-reset`
(simulation of the synthesized netlists), which run outside CI. Everything that names a particular
simulator, synthesis or layout tool is in `tools/` (see `tools/README.rst`). The register header for
software is `include/bhr_regs.h`.

CI must finish within 90 minutes on two cores, so it leaves out these runs, which a full run of every
target would make:

- `make coverage` runs the first seed of each test, and of the tests that share a bench, arguments and
  pre-step it runs only the first (`doc/verification.rst`, Coverage).
- In CI, `make test` leaves to `make coverage` the runs that coverage makes, which it lists in
  `build/coverage/covered.tsv` (`TEST_COVERED`). These are the first seed of each test that coverage runs,
  100 of the 241 runs of `make test`, and Verilator runs them with assertions and coverage on. The
  simulator's four-state run of these seeds is dropped, so an unknown value that only the simulator would
  report goes unseen there. `make test` on its own runs every seed in the simulator.
- Each mutant runs first the test and seed that killed it in the last recorded run (`dv/mutants/kills.tsv`)
  and stops at its first failing run, so the other listed runs of a killed mutant are not run.
- Each mutant run ends at its first error, which fails the run as every later error would.
- The mutant baseline runs after the mutants and reruns on the unmutated design only the runs that killed a
  mutant, and of those only the runs that `make test` of the same run did not pass. It reruns a killing first
  seed that CI left to coverage in the simulator, because coverage's Verilator run of the same seed draws
  other random numbers.
- An equivalent mutant's proof is taken from `dv/mutants/proofs.tsv` while its key, a SHA-256 of the row,
  the unit's sources and harnesses, the prover scripts, the checker's script and settings and the tools'
  versions, is unchanged. The proofs and the test runs of those rows are then not run. A change to any of these inputs
  proves the row again in CI, and `make mutants-record` proves the equivalent rows and rewrites the record.

With these cuts `make mutants` of 95 rows took 203 s on two cores with `JOBS=2` (390 s of CPU time), of which the
baseline's 23 killing runs took 61 s, outside CI and with no other stage beside it.

## Measured results

A figure given with the RTL of a commit was last written into this table on that RTL, and no figure of later
RTL is given for it unless its row says so. The bin manager's grouped release order came with commit
`e8a7e58`, the registered link writes of the release chains with `bd34550`, motion blur with `2c83b90`, and
quantized triangle leaves and the adder's rounding mode read without a stage copy with `b8a7f51`, and the
scheduler's admission of a packet larger than its context's quota with `2ec484f`. The present RTL changes
against that of `f008a86` only the hit unit (its two output buffers present their head from a register, and
the closest-hit compare reads each event's slot on its own), the scheduler's slot queues (their next fill,
occupancy and read position are formed ahead of the pop) and the node cache's MSHRs (a merge writes its link
a cycle later and each replay list reads its second slot ahead), each the same at the unit's ports cycle for
cycle. A figure of another unit on the RTL of `b8a7f51` holds for the present RTL. The sorting figures are of
the RTL of `e912f0c`, whose bin manager picks the same lists as the present one and whose key generator
computes the same bins, and `make perf` was not run again on the present RTL.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Box tester busy, 256 slots, 100-cycle memory, 20,000 cycles | at least 75% | 83.7% in Verilator's run of seed 1 (`.ci/run` of commit `d50e9bc`, and of commit `3017ce0`); 83.4% on the simulator's seed 1 (RTL of `016eb5b`); 84.0% in Verilator's run of seed 1, whose random draws differ from the simulator's (`.ci/run` of commit `08ec434`); 79.7% on the simulator's seed 1 (RTL of `e8a7e58`) | `make test TESTS=full_perf_box` |
| Node-line reads cut by sorting, team scene, one-bounce diffuse rays, centre 64 x 64 pixels of a 1,920 x 1,080 frame, with the driver's setting chosen on two tuning regions of the frame (hash mask 0x01F000, octant and face) | at least 30% | 14.7% (39,791 against 46,671 reads); the same rays presorted by the model's bin: 15.1% (RTL of `e912f0c`; 14.9% and 15.1% on the RTL of `e8a7e58`) | `make perf` |
| The same with the earlier setting (hash mask 0x1FF000) | at least 30% | -4.3% (sorting reads more); presorted: -1.9% (RTL of `e8a7e58`) | `make perf` |
| The same setting on the two tuning regions, left and right, a diagnostic | at least 30% | 35.3% and 21.9%; best presorted cut of any key tried: 34.2% and 20.7% (RTL of `e8a7e58`) | `make perf PERF_WORKLOAD=tune_left` and `tune_right`, with `+perf_sweep` |
| The same, whole-frame thumbnail of 64 x 64 pixels, earlier setting, before the grouped release order | at least 30% | -10.6%; presorted: -8.6% (RTL of `cdb5df8`) | `make perf PERF_WORKLOAD=thumbnail` |
| Intake stall of other contexts during a commit, full / sort-only | 0 cycles | 0 / 0 cycles over 8 commits (RTL of `8828ae5`, and again on commit `0bebdf6`, full seeds 1 and 2, sort-only seeds 1 to 3) | `make test TESTS="full_commit sort_commit"` |
| Commit to first new-epoch ray, full / sort-only | at most 8 cycles | at most 3 / at most 3 cycles on commit `0bebdf6` (full seeds 1 and 2, sort-only seeds 1 to 3); 2 / at most 3 on the RTL of `8828ae5` | `make test TESTS="full_commit sort_commit"` |
| Age overshoot, every slot busy, store full, short limits on four contexts, full build | at most 40 cycles | 3 cycles (RTL of `8828ae5`) | `make test TESTS=full_age_load` |
| Age overshoot with another context aborted, full build | at most 40 cycles | at most 23 cycles (RTL of `e8a7e58`) | `make test TESTS=full_abort_age` |
| Age overshoot at the top level, sort-only, cycles with the write port busy excluded | at most 40 cycles | at most 24 cycles (RTL of `8828ae5`, and again on the motion RTL, commit `0e1fc8a`) | `make test TESTS=sort_age` |
| Worst age overshoot in the bin manager's benches, full / sort-only: aligned deadlines, every list due at once, store full with the drain stopped, abort against age | at most 40 cycles | 19 / 9, 35 / 25, 4 / 4, 3 / 3 cycles, seeds 1 and 2 (commit `0bebdf6`, whose bin manager RTL is that of `bd34550`; 4 / 3 in the third pattern on the RTL of `e8a7e58`) | `make test TESTS="bin_full bin_sort"` |
| Node cache read bandwidth, every lookup a miss, 100-cycle memory | 16 bytes per cycle | 15.97 (RTL of `8828ae5`, and again on the motion RTL, commit `0e1fc8a`) | `make test TESTS=ncache_perf` |
| Triangle tester rate, FP32 records and quantized triangles mixed at the closest spacing | one triangle per cycle | 17,939 triangles in 17,939 cycles over 71 steady bursts, each seed of 1 to 3 (RTL of `b8a7f51`, whose triangle tester the present RTL keeps) | `make test TESTS=tri` |
| Node-line reads cut by sorting, quantized frame (the measurement's frame with every BLAS leaf quantized), a diagnostic | none (diagnostic) | 14.7% (25,133 against 29,479 reads), presorted 15.0%; 5.21 reads per quantized line read sorted and 5.76 bypassed; the FP32 frame reads 39,791 sorted and 46,671 bypassed (RTL of `b8a7f51`) | `make perf PERF_WORKLOAD=frame_qtri` |
| Instance transformer rate, static records / motion instances (line 0 and line 1) | one per 3 / one per 4 cycles | 3.00 / 4.00 cycles, every record answered 43 cycles after its pop (seed 1, motion RTL of `2c83b90`) | `make test TESTS=inst` |
| Line and branch coverage, full build / sort-only build | 90% | lines 99.5% / 99.6%, branches 99.2% / 99.5%; 117 of 117 / 47 of 47 test-plan cover points hit, the 16 of quantized triangle leaves and the 2 of quota admission among them (`.ci/run` of commit `d50e9bc`); on the present RTL lines 99.5% / 99.6%, branches 99.2% / 99.6%, every cover point hit, with `ncache_splice_merge` and `ncache_merge_run` known to fail under Verilator (`make coverage`, eight cores) | `make coverage` |
| Formal proofs | every proof passes | 30 of 30 tasks pass (`.ci/run` of commit `d50e9bc`, and `make formal` on the present RTL) | `make formal` |
| Mutants | survivors proved equivalent, at most two waived | On the present sources the 24 rows in the files of the hit unit, the scheduler, the node cache and the FIFO: 22 killed, 2 equivalent by the proofs of `m045` and `m111` recorded again (`make mutants MUTANT_IDS=...` with those rows). On the sources of commit `d50e9bc`, 113 rows: 99 killed, 12 equivalent by the proofs on record, 2 waived (`m103`, `m117`), no survivor (`.ci/run` of commit `d50e9bc`, 727 s on two cores). The proofs of `m058`, `m064`, `m082`, `m084` and `m087` were recorded again for the present picker. `m132` and `m133` come from the scheduler's offer decision, and `m133` is killed by the reset case of `sched_reset` added for it. `m116` to `m127` come from the quantized triangle decode and the adder, and `m128` to `m131` from the release chains' tail group compare, one of them killed by the bin benches' `tail_taken` case added for it. `m117` survived its tests and is waived after its equivalence proof gave no answer within 1,800 s | `make mutants` |
| Mutant stage on two cores, a share of the CI run | within 90 minutes for the whole CI run | 730 s in `.ci/run` of commit `d50e9bc`; 601 s in `.ci/run` of commit `ceb7b6a`; 586 s in `.ci/run` of commit `3017ce0` (two cores, beside the coverage builds), 113 rows; 467 s for 111 rows in `.ci/run` of commit `81ecfbf`; 235 s for 95 rows in `.ci/run` of commit `08ec434` | `make mutants` |
| Units laid out with every net routed, no router DRC violation, no negative setup or hold slack at either corner (WC, BC) and the routed netlist proved equal to the RTL | all 14 | 14 of 14 on the RTL of `bdb8b56`, whose hit unit, scheduler and node cache the present RTL changes (not laid out again), in one plain `make pnr` after a plain `make synth` on a clean clone of commit `bdb8b56` (77 minutes on eight cores), every check passed, open nets and constraint gaps included. Tightest units: the full build's bin manager (setup +26.6 ps at WC, hold +7.8 ps at BC), the sort-only bin manager at its full store (+29.1 ps, +9.7 ps, proof 1,685 s) and the scheduler (+45.7 ps, +5.2 ps, proof 885 s) (`doc/timing.rst`, Results) | `make pnr` |
| Key generator's hold slack at the fast corner after routing | above zero | 14.2 ps with a hold repair margin of 20 ps (present RTL, in the `make pnr` run above); 1.2 ps with 10 ps (RTL of `e912f0c`) | `make pnr-key` |
| `.ci/run` on a clean clone, two cores (`taskset -c 0,1`), empty HOME | within 90 minutes | 3,715 s (62 minutes), 316 passed, 0 failed (commit `d50e9bc`), with no other heavy work on the machine: `make formal` 176 s, then `make lint elab` 270 s, `make test` 854 s and `make mutants` 730 s beside `make coverage`, which took 3,529 s. 4,060 s (68 minutes), 313 passed, 0 failed (commit `ceb7b6a`), with layouts and proofs on the other six cores throughout: `make formal` 237 s, then `make lint elab` 372 s, `make test` 873 s and `make mutants` 601 s beside `make coverage`, which took 3,811 s. 3,176 s (53 minutes), 313 passed, 0 failed (commit `3017ce0`): `make formal` 161 s, then `make lint elab` 264 s, `make test` 730 s and `make mutants` 586 s beside `make coverage`, which took 3,007 s; no other heavy work ran on the machine. 2,434 s on commit `81ecfbf` | `.ci/run` |

The units were synthesized and timed at the slow ASAP7 corner one by one (`make synth-<unit>`), and the
whole builds with `make synth-full` and `make synth-sort` (figures in `doc/timing.rst`). `make synth` runs
them all, and it passed on the RTL of commit `ceb7b6a` (and again on a clean clone of commit `bdb8b56`). On
the present RTL only `make synth-full` and `make synth-sort` were run. There the full build has 1,174,384
cells, 210,473 registers and 239 macros in 246,876 um2, and the sort-only build 671,537 cells, 80,106
registers and 45 macros in 138,604 um2. Both netlists as written meet 400 MHz (159 ps and 127 ps to spare,
with no failing endpoint), and so does the layout estimate between registers (70 ps and 9 ps). The
sort-only build meets it by synthesis's own figure too (8 ps), and the full build misses it there by 128 ps
on the paths from `rst_n` to the port controls (see Known issues). Both netlists pass one short top-level
test each and leave reset with every control output known (`make gls`, `make gls-reset`, run on those
netlists), which refuse a netlist whose RTL hash differs from the tree's.

`make pnr` lays out every unit on its own, each at its full size through its lint harness, with the unit
budgets on its ports timed from the unit's clock tree, and proves each routed netlist equal to its RTL.
Neither build is laid out whole, because each has far more than 40,000 cells, so the top's own logic (its
reset register, the gates on its outputs and the wires between units) is timed only in synthesis. A unit
fails on an unrouted or open net, a router DRC violation, negative setup or hold slack at either corner,
a gap in its constraints or a proof that does not pass (`doc/timing.rst`, Layout). Two layouts run at a
time on four cores each, the proofs one at a time, and the sort-only bin manager and the scheduler start
first. It needs about 24 GB of memory and 65 GB of free disk. The layout reads a corrected
abstract of the `fakeregfile_128x64` macro, whose stock power stripes lie too close to its pins for the
router.

Release 1.0 is commit `08ec434`. On its RTL, which is that of commit `e912f0c`, every unit passes
`make pnr-<unit>`, and `make synth-full`, `make synth-sort`, `make gls` and `make gls-reset` pass (run on
commit `35cddc9`, whose RTL, synthesis scripts and constraints are the same). `.ci/run` passed on a clean
clone of it on two cores (299 passed, 0 failed). The release misses the sorting target and the triangle
tester's depth (see Known issues).

## Known issues

- Sorting does not reach its target. On the centre 64 x 64 pixels of a 1,920 x 1,080 frame of the team
  scene, with the driver's setting for bounce rays chosen on two tuning regions of the same frame (hash mask
  0x01F000: octant and face, threshold 16), sorting reads 14.7% fewer node lines than bypass on the RTL of
  `e912f0c` (`make perf`; 14.9% before the registered link writes and motion blur). The same rays presorted by the
  model's bin in windows of 1,024 read 15.1% fewer, which is the cut that the key allows in the store's
  window, and the design comes within 0.4 points of it. No key tried on
  the tuning regions allowed 30% on both: the best presorted cuts were 34.2% and 20.7%, and origin bits over
  the scene's bounds or the hit points' bounds lowered the cut (`doc/verification.rst`, Choosing the
  setting). The earlier setting (hash mask 0x1FF000) gave -4.3%. The whole-frame thumbnail gave -10.6% and
  -8.6% with the earlier setting before the grouped release order and was not measured again.
- The box tester's busy figure moves by several points with the seed (79.7% to 85.9% over the seeds run,
  target 75%). The figure of the grouped release order on seed 1 (79.7%) is 1.3 points below the design
  before it, and on seeds 2 and 3 it is 1.0 and 0.3 above, 83.2% on average for both. The earlier 85.1% on seed 1 was not reproduced when its tree was
  run again (82.1%), and the cause was not found (`doc/verification.rst`, Box tester results).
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
- The Verilator coverage models are the largest part of CI: in the latest timed run above, `make coverage`
  took 59 minutes, while the stages beside it took 31, so CI kept 28 of its 90 minutes in hand. In an earlier run its 30 models took 2,464 s
  of CPU time to build, before quantized triangle leaves, in a run alone on two cores (332 s of translation, 2,132 s of compile), the largest
  being the full build's top-level model (131 s and 587 s). One testbench function of that model, the test
  selection of `tb_top` with every test task inlined, is a single C++ file of 41 MB that takes 119 s and
  4.4 GB to compile, so two such compiles at once can run a small machine short of memory. `-O0` for the
  evaluation code saves no compile time there and slows its runs ninefold (`doc/verification.rst`,
  Coverage).
- An equivalence proof that the checker cannot finish within `MUTANT_EQ_WALL_S` (600 s) passes to eqy (600
  s) and then to the Yosys equivalence passes (up to 1,800 s), so on a loaded machine one equivalent row
  can hold a job for over half an hour (`make mutants-record` once took 2,114 s for `m046` at a load of
  60, and on the present sources 2 to 268 s for each of the twelve rows at a load of about 8). The proofs
  on record avoid this while the
  sources are unchanged, but a change to a unit with equivalent rows brings the proofs back into CI until
  `make mutants-record` is run and its record committed.
- An earlier full-store layout of the sort-only bin manager missed hold at the fast corner by 0.64 ps on
  one input path with 10 ps of hold margin, so the unit keeps 20 ps (`doc/timing.rst`, Settings).
- Synthesis's own estimate for the full build (`make synth-full`, present RTL) misses 400 MHz by 128 ps on
  the paths from `rst_n` to the port controls (`m_axi_wvalid`, `m_axi_arvalid`, `ray_ready` and others).
  Each is the input buffer, two inverters of the fan-out tree and the gate of the port, but the estimate
  starts `rst_n` 600 ps after the edge at the registers, where its 500 ps arrival at the port would give
  about 190 ps, because the input is read all over the die. That start moved between 459 and 600 ps in
  runs of RTL that differs only inside the units (`doc/timing.rst`, Whole builds). Between registers the
  estimate meets the clock with 70 ps, and the netlist as written with 159 ps (`doc/timing.rst`, Whole
  builds). Neither build has been laid out whole, so the top's own logic is timed only in synthesis.
- `ncache_splice_merge` and `ncache_merge_run` fail in Verilator's coverage run, where the bench's placement
  of merges by cycle lands off from the simulator's and some required cases of their cover checks are never
  met. Every seed of both passes in the simulator (`make test`). Both are listed in `dv/known_issues.list`.
- The hit unit, the scheduler and the node cache were not laid out again on the present RTL. Their layouts
  and proofs in the table above and in `doc/timing.rst` are of the RTL of `bdb8b56`, and `make synth` and
  `make pnr` were not run on the present RTL.
- The release picker's new outputs were proved equal to the OR over its grants at every size tried up to
  the full build's (896 requests, two picks, seven classes), but the proof at the sort-only build's size (2,048
  requests, three picks, eight classes) gave no answer within 780 s. At that size the proof of the bin
  manager's routed netlist against its RTL passes, the bin manager's benches pass on both builds, and the
  picker's own testbench passes against its counting model (`make test TESTS=bin_pick`), which is
  simulation, not proof.
- The layout checks cannot see a port that keeps its delays on `clk` but has lost those on the virtual
  clock `clk_ports`, on which the feed-throughs are timed, and the open-net count takes only the wiring
  check's opens, not its dead ends or rings.
- Quantized triangles whose vertices dequantize to an infinity or a NaN always miss, so the tester's
  outputs cannot tell the two apart, and a fault that gives a NaN where the specification gives an
  infinity would pass its tests. FP32 records pass the dequantization adders with -0 as the second operand,
  which returns every value unchanged but a NaN, whose payload becomes the quiet NaN. A NaN vertex misses
  either way (`doc/tri.rst`).
- The top-level tests cannot tell a quantized triangle from an FP32 one at the ports, so they count a hit
  or candidate as quantized by its primitive index, and they tie a line's reads to a ray only by running
  that ray alone on a freshly committed context (`doc/verification.rst`, Tests of quantized triangle
  leaves). The quantized frame's leaves hold one to three triangles, so its figure has no two-line leaf,
  and its bounce rays start from hit points on the quantized geometry, so its rays differ slightly from
  the FP32 frame's.
- The instance transformer answers 43 cycles after its pop for every record, ten more than before motion
  blur and three more than the architecture's estimate, because the time-0 products wait for sub(1, t).
- The mutant `m103` (the filler of the time-0 rows' shift register in the instance transformer) is waived:
  the filler never reaches the row that is read, but the mutant differs in a register, and the equivalence
  checker gave no answer within its 600 s on a loaded machine.
- The mutant `m117` (the value picked for an absent corner of a quantized triangle) is waived, the second
  and last waiver that the table may hold: a forced miss adds the quiet NaN to every coordinate, so the
  value never reaches an output, but the mutant differs in the pick register, and the window proof on its
  miter gave no answer within 1,800 s.
- The motion top-level tests tie a record's two steps to a ray only as far as the ports allow. The read
  address carries no ray, slot or context, and the node cache answers line 0 without a read, so a line-1
  read needs an error-free answer to line 0 of the same record, read after the last commit of the only
  running context or the last reset (any earlier answer while several contexts run). After an abort with
  line 1 held, ABORTED is required of every ray that must read line 1 in every traversal order and of every
  ray accepted while the context stayed busy. A ray that a closer hit lets skip the record may return its
  model result. A commit between the two steps must leave one read of line 1 before it and at least one
  after it, never two open at once, as the interface specification's ordering rules require
  (`doc/verification.rst`, Tests).
- A packet's wait for admission into traversal has no bound. It waits for free slots, and a packet larger
  than its context's quota waits until the context holds no slot, while smaller packets of other contexts can
  take the slots that free first. This was found by reasoning over the admission, and no test measures the
  wait (`doc/sched.rst`, Admission).
- The top-level tests cannot see how many slots a context holds. `full_quota_small` shows that every ray of
  a packet larger than QUOTA returns its model result and that a QUOTA of 0 holds a packet until QUOTA is
  raised. The admission rule itself is checked by the scheduler's bench and its bound checker
  (`sched_quota_small`).
- The test runner reads a run's log only after the run ends. Violation reports do not count toward the
  error limit, so a flood of them is bounded only by the simulator's cap of 100 reports per statement.

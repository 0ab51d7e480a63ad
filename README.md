# Bharal-RTU

Bharal-RTU is a ray-tracing unit for the shader cores of a smartphone GPU, written in SystemVerilog. It bins
rays into coherent packets by an origin-direction hash, walks a two-level BVH held in the GPU's L2 through one
AXI4 master, and returns the closest hit of every ray. A sort-only build writes the packets to per-context
descriptor rings in memory instead, for GPUs that traverse in software.

```
 ray intake ──> bhr_key ──> bhr_bin ──> packets ──> bhr_sched <──────────────┐
 (384b)          │  invalid    │ store     (full)      │ 2 lookups/cycle     │ results
                 │  rays       │                       v                     │
                 │             │            bhr_ncache (2 banks, 32 MSHRs)   │
                 │             │               │ box     │ tri     │ inst    │
                 │             │               v         v         v         │
                 │             │            bhr_box   bhr_tri   bhr_inst ────┤
                 │             │                         v                   │
                 v             v (sort-only)          bhr_hit ───────────────┘
          result return <──────┼───────────────────── bhr_hit ──> hit return (192b)
                               v                         │  candidate / verdict ports
   APB ──> bhr_ctx       bhr_mem packet writer ──> AXI4 128b master
```

## Features

- APB4 registers, four dispatch contexts with shadow and double-banked active configuration, commits that take
  effect at the next ray of their context, aborts, flushes and fault records.
- 384-bit valid/ready ray intake at one ray per cycle, input checks, and a sort key of quantized origin,
  octant and dominant axis folded into the context's bin range.
- Ray store of 1,024 rays (2,048 sort-only) in two banks, 64 bins (128 sort-only), releases by threshold,
  age, context conflict, high watermark, flush and commit.
- One AXI4 128-bit master with 6-bit IDs; sort-only packet writer with one ring per context.
- IEEE binary32 arithmetic library with round to nearest even and directed rounding, a table-and-Newton
  reciprocal, watertight triangle test and outward-rounded box test.

The interface, registers and arithmetic are specified in `doc/interface.rst`. The design review and its
coverage are in `doc/design_review.rst`.

## Using it

`make lint test elab mutants` is the test command, and `.ci/run` installs what it needs and runs it. `make help`
lists the other targets. Tool-specific settings live in `tools/` (see `tools/README.rst`).

## Measured results

No figure has been measured yet.

## Known issues

See the list below; every item is open.

# Hylia-TBR

Hylia-TBR is the tile-based binner and ordered raster back end of a mobile and
automotive GPU, in hand-written SystemVerilog. Triangles arrive on a 256-bit
AXI4-Stream, are binned into linked per-tile lists in external memory, and
are rendered tile by tile into on-chip tile buffers with 4x multisampling.
The shader cluster returns quads in any order, and every pixel still sees its
depth tests and blends in submission order. When list memory runs out in the
middle of a frame, the block renders what it has, spills, and resumes.

```
 APB4 ──► control ─ descriptor, states, phases ─────────────────────┐
                                                                     ▼
 AXI4-Stream ──► binner ──► list manager ──┐               tile scheduler
                                           │                     │
 AXI4 master ◄── AXI arbiter ◄─────────────┼─────────────────────┤
                      ▲                    │                     ▼
                      │                    │           setup ──► rasterizer
                      │                    │                     │ quads
                      │                    │                     ▼
                      │                    │  quad ordering (tags, buffer claim)
                      │                    │                     │
                      │                    │  depth/stencil early test
                      │                    │                     │
                      │                    │  quad ordering ──► shader cluster
                      │                    │        ▲                 │
                      │                    │        └──── responses ◄─┘
                      │                    │  depth/stencil late test
                      │                    │                     │
                      └──── resolve and writeback ◄─── blend ◄───┘
```

## Features

| Feature                  | Large build          | Small build          |
|--------------------------|----------------------|----------------------|
| Tile size                | 32x32 pixels         | 16x16 pixels         |
| Samples per pixel        | 4 (rotated grid)     | 4 (rotated grid)     |
| Quads per clock          | 2                    | 1                    |
| Quads in flight          | 256                  | 128                  |
| Tile buffers             | 2                    | 3                    |
| AXI4 data width          | 256 bits             | 128 bits             |
| Maximum render target    | 8192x8192            | 4096x4096            |

- Binning with an exact tile test against each tile's sample rectangle, a
  sample test for small triangles, group-level lists for large triangles, and
  a 2x2 tile window per clock.
- List manager with a bump allocator, 64-byte chunks, four banks by tile
  parity, a set-associative tile-state cache with per-word write combining,
  and in-order heap reservation.
- Tile scheduler with list prefetch, merge of tile and group lists in
  submission order, and partial-render sequencing (spill, reload, resume).
- Setup with exact integer edge functions, the top-left rule, and a depth
  plane from a generated reciprocal seed table and two Newton-Raphson steps.
- Rasterizer walking 8x8 blocks with edge and coarse depth rejects.
- D24S8 early and late depth and stencil tests with all functions and
  operations, per-block coarse bounds.
- Quad ordering with per-lane tag free lists, a per-pixel scoreboard,
  successor links, a lane-banked payload table and rotating ready pickers.
- OpenGL ES 3.0 blending on RGBA8 and RGB10A2, box resolve into a one-tile
  writeback buffer, fast clears.
- APB4 registers, a four-deep frame queue that captures the render states at
  push, and an AXI4 arbiter with per-client IDs and quotas.

The specification is [doc/interface.rst](doc/interface.rst). The units are
described in [doc/architecture.rst](doc/architecture.rst), the ordering
protocol and its model checks in [doc/quad_order.rst](doc/quad_order.rst), and
the design review in [doc/design_review.rst](doc/design_review.rst). The
register header for software is [sw/hy_tbr_regs.h](sw/hy_tbr_regs.h).

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, g++ and GNU make.
rumur runs the protocol models, and the OpenROAD flow runs synthesis.

```
make lint test elab mutants
```

| Target       | What it runs                                                        |
|--------------|---------------------------------------------------------------------|
| `lint`       | Verilator -Wall and slang on both builds                            |
| `test`       | Model self-test, unit testbenches, top-level tests, measurements    |
| `elab`       | Yosys elaboration of both builds: latches, loops, drivers           |
| `mutants`    | Planted one-line faults of the units whose own tests pass           |
| `model`      | Murphi models of the quad ordering protocol (outside CI)            |
| `synth`      | ASAP7 synthesis and pre-placement timing of both builds             |

File lists are `rtl/hy_large.f` and `rtl/hy_small.f`. On an 8-core machine
`make lint test elab mutants` takes about 20 minutes, as measured by
`.ci/run` on a clean clone.

## Measured results

The figures below were measured by `make measure` (top-level testbench,
both builds, seed 1) unless the table names another target. The workloads are
those of the architecture's target table: 64- to 512-pixel triangles with
shader latency uniform over 40 to 120 clocks and no memory backpressure for
the rate, uniform overdraw 1.5 for the tile gap, and random small triangles
for the empty entries.

| Figure                                        | Large        | Small        | Target        | Target met      | Make target              |
|-----------------------------------------------|--------------|--------------|---------------|-----------------|--------------------------|
| Quads per clock into the shader interface     | 1.829        | 0.882        | 1.8 / 0.9     | yes / no        | `make measure`           |
| Same with random depth order                  | 1.622        | 0.763        | reported      | -               | `make measure`           |
| Same with write responses after 200 clocks    | 1.370        | 0.697        | reported      | -               | `make measure`           |
| Tile buffer hold after the end token, mean    | 158.7        | 150.5        | reported      | -               | `make measure`           |
| Largest gap between tiles (clocks)            | 3            | 3            | 24            | yes / yes       | `make measure`           |
| Entries whose triangle covers no sample       | 4.89 %       | 7.68 %       | under 5 %     | yes / no        | `make measure`           |
| Top-level binning rate (triangles per clock)  | 0.599        | 0.411        | reported      | -               | `make measure`           |
| Binner rate, triangles touching 1 or 2 tiles  | not measured | not measured | 1 per clock   | not measured    | none yet                 |
| List manager entries per clock (cache hits)   | 2.000        | 2.000        | 2             | yes / yes       | `make test-list-manager` |
| Ordering unit shader requests per clock       | 1.943        | 0.992        | unit figure   | -               | `make test-quad-order`   |

The top-level binning rate is bounded by the AXI write port (a 32-byte record
and 4 bytes per entry), near 0.8 and 0.4 triangles per clock. The binner's own
rate with the list manager accepting two entries per clock is the target, and
no committed test measures it yet.

Synthesis has been run per unit only (`make synth-unit`, large build, before
placement, slow corner). The figures are in [syn/README.rst](syn/README.rst).
`make synth` on the whole design stops at the flow's limit of 4,096 bits per
array, see the known issues.

## Known issues

Every item below is a missed target, a feature not yet built or a weakness
found during development. A failing test stays in the suite in
`dv/tests/cases/known_large.list` or `known_small.list`, which `make test`
runs and reports without failing. Both lists are empty at present.

1. The small build's shader-interface rate misses its target (0.882 against
   0.9 in `make measure`, 6,061 quads in 6,869 clocks). The lost clocks are
   mostly quads waiting for their tile buffer. A 16x16 tile's blocks tend to
   finish together, so the next tile's resolve waits in the one-tile
   writeback buffer for the previous tile's 64 write beats, and the write
   port then paces the buffer releases. A second tile of writeback buffer in
   the small build would let the next tile resolve without that wait, which
   has not been tried.
2. With random depth order the rate falls further, as expected from early
   kills (a two-quad rasterizer is capped near 1.66 at 15% kills).
3. The small build lists 7.68% entries whose triangle covers no sample on the
   random small-triangle workload, against 5%. The reference model's binning
   rules give the same count, so the rule (tile rectangle test, sample test
   only inside a 2x2-pixel window) is too loose for 16x16 tiles.
4. The binner's own rate is not measured by a committed test.
5. The `counters` test compares 7 of the 18 counters with the model. The
   other 11 are covered by assertions only.
6. `make synth` stops on arrays over 4,096 bits outside the RAM wrappers:
   three `hy_fifo` instances (the reload buffer, the color landing FIFO and
   the early depth output queue) and the stage carry array of `hy_setup`,
   among others. `hy_raster` misses 425 MHz before placement by 29 ps on the
   path from the coarse bounds to `o_setup_ready`. `make pnr` has not been
   run.
7. Mutants: 30 rows were drawn, and the five rows of the list manager and
   the quad ordering unit run in `make mutants` (all killed). One row left the
   table because a fix removed its line, so a later draw must add one. The 24
   rows covered by the top-level tests have not been run, because each needs
   two full-design builds.
8. The directed tests derived from the Murphi counterexamples are described in
   the quad ordering document and not yet written. The coverage and formal
   targets do not exist yet.
9. Header refills read a whole bus beat, and a neighboring header in that
    beat can have a write outstanding. The specification allows this (only
    used bytes are protected), so the testbench exempts list-manager reads
    from its byte-overlap check and relies on the decoded lists instead.
10. LIST_CHAIN is also set for a header whose fields are inconsistent, and a
    failed record read drops the rest of its tile's records. A list entry
    past the heap end (a stale entry after a dropped write) is read as a
    failed record.
11. `hy_binner_setup.sv` (977 lines) is past the 600-line split guideline,
    and not every file has been run through Verible.
12. The top-level tests of the writeback review cases (review_dr22 to
    review_dr25) are specified in the design review record and not yet
    written.
13. With write responses 200 clocks late the rate falls to 1.370 and 0.697.
    A tile row is only 4 beats in both builds, so 32 outstanding row bursts
    carry at most 128 beats per 200 clocks, about 0.64 beats per clock, below
    what a tile needs. The short runs of beat columns sent while no band is
    whole lower the figure further.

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
  sample test over a 4x4-pixel window for triangles that meet at most two
  tile columns and rows, group-level lists for large triangles, and a 2x2
  tile window per clock.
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
the design review in [doc/design_review.rst](doc/design_review.rst), the
testbench, proofs and coverage in [doc/verification.rst](doc/verification.rst),
and the planted faults in [doc/mutants.rst](doc/mutants.rst). The register
header for software is [sw/hy_tbr_regs.h](sw/hy_tbr_regs.h).

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices, eqy, Verible, ccache, g++ and GNU make. rumur runs the protocol
models, and the OpenROAD flow runs synthesis.

```
make lint test elab coverage formal mutants
```

| Target       | What it runs                                                          |
|--------------|-----------------------------------------------------------------------|
| `lint`       | Verible format check of every RTL file, Verilator -Wall and slang     |
| `test`       | Model self-test, unit testbenches, top-level tests, measurements      |
| `elab`       | Yosys elaboration of both builds: latches, loops, drivers             |
| `coverage`   | Line, branch and cover point coverage of both builds                  |
| `formal`     | SymbiYosys proofs of the arbiter, quad ordering and list manager      |
| `mutants`    | The 30 planted one-line faults against their cases                    |
| `model`      | Murphi models of the quad ordering protocol (outside CI)              |
| `synth`      | ASAP7 synthesis and pre-placement timing of both builds (outside CI)  |

File lists are `rtl/hy_large.f` and `rtl/hy_small.f`. `.ci/run` runs the
command above on a clean clone. On this 8-core machine it took about 39
minutes: 19 for lint, test and elab, and 20 for coverage, formal and
mutants, measured in two parts on the last two commits of the code.

## Measured results

The figures below were measured by `make measure` (top-level testbench,
both builds, seed 1) unless the table names another target. The workloads are
those of the architecture's target table: 64- to 512-pixel triangles with
shader latency uniform over 40 to 120 clocks and no memory backpressure for
the rate, uniform overdraw 1.5 for the tile gap, and random small triangles
for the empty entries.

| Figure                                          | Large   | Small   | Target      | Met       | Make target              |
|-------------------------------------------------|---------|---------|-------------|-----------|--------------------------|
| Quads per clock into the shader interface       | 1.829   | 0.882   | 1.8 / 0.9   | yes / no  | `make measure`           |
| Same with random depth order                    | 1.622   | 0.763   | reported    | -         | `make measure`           |
| Same with shaders that discard                  | 1.835   | 0.884   | reported    | -         | `make measure`           |
| Same with write responses after 200 clocks      | 1.370   | 0.697   | reported    | -         | `make measure`           |
| Tile buffer hold after the end token, mean/max  | 159/178 | 150/193 | reported    | -         | `make measure`           |
| Tags from request to retirement, mean/peak      | 190/218 | 93/113  | reported    | -         | `make measure`           |
| Largest gap between tiles, seeds 1 to 4         | 29      | 3       | 24          | no / yes  | `make measure`           |
| Entries whose triangle covers no sample         | 1.96 %  | 3.08 %  | under 5 %   | yes / yes | `make measure`           |
| Binner, triangles touching 1 tile               | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 2 side-by-side tiles                    | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 2 diagonal tiles                        | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 3 or 4 tiles                            | 0.501   | 0.501   | reported    | -         | `make test-binner`       |
| Top-level binning rate (triangles per clock)    | 0.599   | 0.411   | reported    | -         | `make measure`           |
| List manager entries per clock (cache hits)     | 2.000   | 2.000   | 2           | yes / yes | `make test-list-manager` |

The largest tile gap of the large build is 3 clocks on seeds 1 and 3, 29 on
seed 2 and 24 on seed 4 (`tile_gap` in `dv/tests/cases/measure.list`). The
empty-entry share of the testbench's decoded lists equals the model's in
both builds (77 of 3,925 and 140 of 4,550 entries). The top-level binning
rate is bounded by the AXI write port (a 32-byte record and 4 bytes per
entry), near 0.8 and 0.4 triangles per clock.

Synthesis has been run per unit only (`make synth-unit`, before placement,
slow corner). The figures and what is out of date are in
[syn/README.rst](syn/README.rst).

The formal proofs, measured by `make formal`, are listed in the following
table. Their input restrictions and reach are given in the verification
document.

| Property group                                                      | Unit              | Engine       | Depth                   | Result            |
|---------------------------------------------------------------------|-------------------|--------------|-------------------------|-------------------|
| 64 reads and 32 writes on the bus, per-client quotas, shared pools  | `hy_axi_arbiter`  | smtbmc yices | unbounded (k-induction) | pass              |
| RREADY held high, each read beat to the client that issued the read | `hy_axi_arbiter`  | smtbmc yices | unbounded (k-induction) | pass              |
| A tag owned by one quad, one request and one pick per quad          | `hy_quad_order`   | smtbmc yices | 12                      | pass              |
| A pick only when the quad is first at each of its pixels            | `hy_quad_order`   | smtbmc yices | 12                      | pass              |
| Request within 4 clocks of registration, pick within 6 of return    | `hy_quad_order`   | smtbmc yices | 12                      | pass              |
| No chunk handed out twice in a pass, none past the heap             | `hy_list_manager` | smtbmc yices | 12                      | pass              |
| A link names a later list chunk of the pass                         | `hy_list_manager` | smtbmc yices | 12                      | pass, not reached |
| After a flush every entry is appended and every write answered      | `hy_list_manager` | smtbmc yices | 12                      | pass, not reached |

The coverage figures, measured by `make coverage`, are listed in the
following table.

| Build | Lines   | Branches | Threshold | Cover points hit |
|-------|---------|----------|-----------|------------------|
| Large | 96.3 %  | 96.4 %   | 90 %      | 357 of 357       |
| Small | 96.4 %  | 96.7 %   | 90 %      | 355 of 355       |

Of the 30 planted faults of `make mutants`, 23 are killed by their cases, 3
are proved equivalent by eqy, 2 are waived with a reason and 2 survive as
known issues (doc/mutants.rst).

## Known issues

Every item below is a missed target, a feature not yet built or a weakness
found during development. A failing top-level test stays in the suite in
`dv/tests/cases/known_large.list` or `known_small.list`, which `make test`
runs and reports without failing. Both lists are empty at present.

1. The small build's shader-interface rate misses its target (0.882 against
   0.9, 6,061 quads in 6,869 clocks). The lost clocks are mostly quads
   waiting for a tile buffer. A buffer is held about 150 clocks after its end
   token, 131 of them until its last block is free. A 16x16 tile's blocks
   tend to finish together, so the next tile's resolve waits in the one-tile
   writeback buffer for the previous tile's 64 write beats, and the write
   port then paces the buffer releases. Removing the one clock each tile
   spends between its claim and its first quad gave 0.886 in a trial that
   was not kept, because it moved the large build's worst tile gap. A second
   tile of writeback buffer in the small build has not been tried.
2. The large build's largest tile gap passes 24 clocks on one of four seeds
   (29 clocks on seed 2 at tile (3, 5)). The gap depends on which tile has to
   wait for a buffer, which a one-clock shift in timing changes.
3. With random depth order the rate falls, as expected from early kills (a
   two-quad rasterizer is capped near 1.66 quads per clock at 15% kills).
4. With write responses 200 clocks late the rate falls to 1.370 (large) and 0.697 (small) quads per clock. A tile
   row is only 4 beats in both builds, so 32 outstanding row bursts carry at
   most 128 beats per 200 clocks, below what a tile needs.
5. The full design has not been synthesized. Every array over 4,096 bits
   now goes through a RAM wrapper, and `make synth-large` passed the array
   check, but it did not finish mapping within 75 minutes on a shared
   machine. Only unit figures exist, several of them from before the latest
   changes (syn/README.rst), and `make pnr` has not been run.
6. Area has not been reduced apart from the small build's depth-stencil
   buffers. Before placement `hy_blend` is about 352,000 cells, `hy_raster`
   197,000 and `hy_binner` 122,000 (the binner grew by about 9,800 cells
   with the sample window). The small build keeps its color tile buffers in
   flops, because RAMs shared between buffers lowered its rate
   ("Hylia-TBR Synthesis", section 4.5).
7. Two planted faults survive. M17 sets the binner's `sent_r` to one at
   reset, a value that is never read, so no test can kill it and eqy cannot
   show it equivalent (two rows, M05 and M13, are already waived). M10
   disables the blender's side-read fairness counter, and no test holds a
   resolve read refused for the eight clocks that engage it. Both are marked
   `known` in the table, and `make mutants` reports them without failing.
8. The list manager proof reaches no write into a list chunk and no flush
   within its depth of 12, so its link and flush properties are not
   exercised. The second shader lane, tile ends and buffer turns of the
   ordering unit and the list manager's listed map are not proven.
9. When a header write of the list manager is dropped after an AXI error and
   the stale header left in memory still looks consistent, the list manager
   appends to that stale list. The writes stay inside the heap, but two
   writes to one byte can then be outstanding together, which the
   specification rules out. The list manager's error runs of
   `make test-list-manager` that show only this fault are reported as known.
10. The assertion that a reclaimed tile buffer has no pending triangle covers
    the block and late counts only. The pending-triangle counts live inside
    the rasterizer walk and are not visible where the buffer is claimed.
11. The exhaustion sweep of `review_dr7` splits a triangle's entries at
    positions 1, 2, 3, 4 and 6 of 7. Position 5 is not reached.
12. The `counters` test compares quad counts exactly only in frames without
    late-tested or coarse-rejected quads, and checks them against bounds
    otherwise. The tiles-rendered and partial-render counters are modelled
    for single-pass frames only.
13. The largest random frames are at the maximum render target in one
    direction only (for example 8161x32). A full 8192x8192 frame takes over
    8 million clocks and is not run.
14. Header refills read a whole bus beat, and a neighbouring header in that
    beat can have a write outstanding. The specification allows this (only
    used bytes are protected), so the testbench exempts list-manager reads
    from its byte-overlap check. An assertion in the list manager checks
    that no word kept from such a read has a write outstanding.
15. A list entry past the heap end (a stale entry after a dropped write) is
    read as a failed record, and LIST_CHAIN is also set for a header whose
    fields are inconsistent.
16. `hy_list_manager_tags.sv` selects a reversed range when a set index has
    no y bits (two sets), which slang rejects. Neither shipped build uses
    such a cache.

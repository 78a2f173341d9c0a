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

## Formal proofs and coverage

`make formal` runs the SymbiYosys proofs in the table below, all at once. Each
proof reads one unit under a wrapper in `dv/formal` that keeps shadow state
of the transactions in flight and states the unit's input rules as
assumptions. The units take their sizes (tags, tile buffers, lanes) from the
build package and have no parameters of their own for them, so the proofs
run on the small build at full size and restrict the inputs instead. A
bounded proof holds for every input sequence of its depth in clocks, reset
included, and a proof that times out fails the target.

The proof results, measured by `make formal`, are listed in the following table.

| Property group                                                          | Unit              | Engine        | Depth                   | Result            | Make target   |
|-------------------------------------------------------------------------|-------------------|---------------|-------------------------|-------------------|---------------|
| 64 reads and 32 writes on the bus, per-client quotas, shared pools      | `hy_axi_arbiter`  | smtbmc yices  | unbounded (k-induction) | pass              | `make formal` |
| RREADY held high, each read beat to the client that issued the read     | `hy_axi_arbiter`  | smtbmc yices  | unbounded (k-induction) | pass              | `make formal` |
| A tag owned by one quad, one request and one pick per quad              | `hy_quad_order`   | smtbmc yices  | 12                      | pass              | `make formal` |
| A pick only when the quad is first at each of its pixels                | `hy_quad_order`   | smtbmc yices  | 12                      | pass              | `make formal` |
| Request within 4 clocks of registration, pick within 6 of return        | `hy_quad_order`   | smtbmc yices  | 12                      | pass              | `make formal` |
| No chunk handed out twice in a pass, none past the heap                 | `hy_list_manager` | smtbmc yices  | 12                      | pass              | `make formal` |
| A link names a later list chunk of the pass                             | `hy_list_manager` | smtbmc yices  | 12                      | pass, not reached | `make formal` |
| After a flush every entry is appended and every write answered          | `hy_list_manager` | smtbmc yices  | 12                      | pass, not reached | `make formal` |

The inputs are restricted as follows, and what they leave out is not proven.

- AXI arbiter. The memory answers only outstanding reads and writes, with
  the three client IDs, and reset is applied only at the start.
- Quad ordering. One lane (the small build), one tile in tile buffer 0
  without reload or end token, the first two quad positions on each side,
  and at most four quads between acceptance and retirement. The blender
  retires quads one at a time in pick order, and the progress bounds assume
  a shader that always accepts and a blender that retires in the next clock.
  The second lane of the large build, tile ends and buffer turns are left
  out.
- List manager. Four sets of one way, a heap of eight chunks, tile and group
  lists at x 0 to 3 and y 0 to 1, and OKAY responses. The list map clears
  512 words one per clock on each pass reset, so the proof cuts the map's
  outputs free and constrains them to the map's rule (a key is listed once
  its list was started in this pass). The map itself is not proven.

The reach of the bounded proofs was measured by `make formal-reach` with
cover statements at the proof depths. Within 12 clocks the quad ordering
proof reaches two quads that share a pixel (step 7), a pick (step 10) and a
pick after two quads came to share a pixel (step 10). The list manager proof
reaches a record (step 5), a list chunk (step 7) and exhaustion (step 10), but
no write into a list chunk and no flush, so its link and flush rows hold only
because their case does not occur within the depth. `make formal-reach`
fails on these two unreached covers.

The simulation forms are concurrent assertions at the end of
`hy_axi_arbiter.sv` (pools, quotas, RREADY, read beats only to a client with
reads open), `hy_quad_order.sv` (a tag goes out only when free, a pick only
of a returned quad with no wait bit, a retirement only of a live quad, and a
ready quad waits at most four clocks in which the late port is ready) and
`hy_list_manager.sv` (the bump pointer only rises within a pass and stays in
the heap, a link names a chunk handed out with it, and a flush ends with
nothing queued or in flight). Every simulation build runs them. The request
bound of the quad ordering proof has no simulation form.

`make coverage` builds the top-level testbench a second time per build with
line, branch and user coverage (`build/cov_large`, `build/cov_small`), runs
`review.list` and `top.list` on it, and computes the figures with
`verilator_coverage` from the merged counts. The target fails below 90% of
lines or branches in either build, on a run that fails or writes no counts,
and on a cover point that is never hit and is not listed in
`dv/coverage/known_cover.list`. The exclusions and their reasons are in
`dv/coverage/exclusions`. The test plan's cover points are cover properties
and covergroups in `dv/coverage/hy_cover_points.sv`, bound into the units,
and the report prints each with its count. The depth and stencil state is
sampled at the early test only.

The coverage figures, measured by `make coverage`, are listed in the following table.

| Build | Lines                 | Branches              | Threshold | Cover points hit | Runs passed | Result | Make target     |
|-------|-----------------------|-----------------------|-----------|------------------|-------------|--------|-----------------|
| Large | 96.7 % (1302 of 1346) | 96.2 % (1678 of 1744) | 90 %      | 358 of 359       | 57 of 57    | pass   | `make coverage` |
| Small | 96.2 % (1295 of 1346) | 96.3 % (1675 of 1740) | 90 %      | 357 of 358       | 57 of 57    | pass   | `make coverage` |

The largest holes are the RAM wrappers (`hy_ram_1r1w.sv`, 30 lines and 20
branches never hit in the large build), the rotating pickers of
`hy_quad_order_pick.sv` and the free lists of `hy_quad_order_reserve.sv`.
The one cover point never hit is `cover_read_error_list`, a known issue.

On this machine, shared with other builds, each target was timed on its own
with `NPROC=3` at a load near 15: `make formal` took 3.2 minutes and
`make coverage` 6.1 minutes of wall time, 9.3 minutes together against the
budget of well under 8 minutes for both. The coverage time leaves out the two
coverage builds, which were already made. Built one after the other at a
load near 30 they took 15.6 minutes. Run side by side at a load near 35,
they took 15 and 19.5 minutes and both failed on time limits. The time on an
idle 8-core machine has not been measured.

Known issues of these targets:

1. `review_dr7` is the longest run of the coverage builds. At a load near
   35 it passed its 900-second limit in both builds and `make coverage`
   failed, while at a load near 15 it finished and the target passed.
2. The ordering task of the quad ordering proof ran past its 900-second
   limit when `make formal` and `make coverage` ran side by side on the
   loaded machine, so `make formal` failed there. On its own, `make formal`
   passed with that task taking 192 seconds.
3. The cover point `cover_read_error_list` is never hit, because no test of
   the lists returns an error on a list manager header read.
4. The list manager proof reaches no write into a list chunk and no flush
   within its depth of 12, so its link and flush properties are not
   exercised. Deeper runs passed the time limit on this machine.
5. The list manager elaborates in slang only with four or more sets, because
   `hy_list_manager_tags.sv` selects a reversed range when a set index has no
   y bits. The unit testbench builds two sets with Verilator.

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

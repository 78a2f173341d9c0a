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
| Tile buffers             | 4 over 2 RAM buffers | 8 over 4 RAM buffers |
| AXI4 data width          | 256 bits             | 128 bits             |
| Maximum render target    | 8192x8192            | 4096x4096            |

- Binning with an exact tile test against each tile's sample rectangle, a
  sample test over a 4x4-pixel window for triangles that meet at most two
  tile columns and rows, corner tests of the parts of such a triangle's box
  outside the window, group-level lists for large triangles, and a 2x2 tile
  window per clock.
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
  successor links, a lane-banked payload table and rotating ready pickers
  that serve ended tiles first. Two tile buffers take turns in each RAM
  buffer, so a tile is shaded while the tile before it in that RAM buffer
  still resolves.
- OpenGL ES 3.0 blending on RGBA8 and RGB10A2, box resolve into a writeback
  buffer of one tile (large build) or two (small build), fast clears.
- APB4 registers, a four-deep frame queue that captures the render states at
  push, and an AXI4 arbiter with per-client IDs and reserves that are held
  back only while their client requests, so one client can use all 64 reads
  or 32 writes. The tile scheduler and a reload each keep up to 32 reads in
  flight, so a reload with slow memory reaches the 64 reads.

The specification is [doc/interface.rst](doc/interface.rst). The units are
described in [doc/architecture.rst](doc/architecture.rst), the ordering
protocol and its model checks in [doc/quad_order.rst](doc/quad_order.rst), and
the design review in [doc/design_review.rst](doc/design_review.rst), the
testbench, proofs and coverage in [doc/verification.rst](doc/verification.rst),
and the planted faults in [doc/mutants.rst](doc/mutants.rst). The register
header for software is [sw/hy_tbr_regs.h](sw/hy_tbr_regs.h).

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices and boolector, eqy, Verible, ccache, g++ and GNU make. rumur runs the
protocol models, and the OpenROAD flow runs synthesis.

```
make -j$(nproc) -k ci
```

The same stages run one after another with
`make lint test elab coverage formal mutants`.

| Target       | What it runs                                                          |
|--------------|-----------------------------------------------------------------------|
| `lint`       | Verible format check, Verilator -Wall and slang of both builds, and slang of every layout block at its parameters |
| `test`       | Model self-test, unit testbenches, top-level tests, measurements      |
| `elab`       | Yosys elaboration of both builds: latches, loops, drivers             |
| `coverage`   | Line, branch and cover point coverage of both builds                  |
| `formal`     | SymbiYosys proofs of the arbiter, quad ordering and list manager      |
| `mutants`    | The 30 planted one-line faults against their cases                    |
| `model`      | Murphi models of the quad ordering protocol (outside CI)              |
| `synth`      | ASAP7 synthesis and pre-placement timing of both builds (outside CI)  |
| `pnr`        | ASAP7 layout of one named block (outside CI)                          |
| `gls-single` | Top-level case `single` on a synthesized netlist (outside CI)         |
| `gls-reset-x`| Control outputs of a synthesized netlist after reset from X (outside CI) |

File lists are `rtl/hy_large.f` and `rtl/hy_small.f`. `.ci/run` runs the
same stages on a clean clone as one parallel make (`make -j -k ci`), in which
builds, cases, proofs and mutant rows share the job count and the longest
cases start first. At commit 580bea3, on an 8-core machine with an empty
HOME and nothing else running, it passed in 14.6 minutes of wall time.

## Measured results

The figures below were measured by the top-level testbench in both builds,
with `make measure` on seed 1 unless the table names other seeds or another
target. Runs listed in `dv/tests/cases/known_large.list` or `known_small.list`
are left out of `make measure` and are run and reported by `make test-top`.
Shader latency is uniform over 40 to 120 clocks, and no port sees
backpressure except where a row says so. Memory answers in 4 to 12 clocks in
the runs on scattered triangles, in one clock in the empty-entry runs, and in
10 to 30 clocks otherwise. A quad rate is taken from the first to the last
shader request of each frame. Overdraw is the number of covered samples over
the samples of the target, counted by the testbench from the triangles.
`make measure` fails when a target is missed.

The workloads named in the table are the following:

- Random centers: 64- to 512-pixel triangles centered uniformly over a
  256x256 target (128x128 in the small build), sent far to near under a LESS
  depth test so that the early test kills no quad. The frame holds
  2 x area / 288 triangles, but the generator redraws a shape until its area
  falls in the range, which gives a mean area near 170 pixels. With the parts
  outside the target cut off, the overdraw is 1.10 (large) and 1.05 (small).
- Scattered: triangles with areas uniform over 64 to 512 pixels, of any
  shape whose bounding square fits the target (three vertices uniform in a
  square sized to the area), placed uniformly inside the target, with no
  depth or stencil test and every color channel written. Each rate run draws three frames of 256x192 (128x96 in
  the small build) to overdraw 1.5. The gap runs cover a 256x192 target in
  both builds (48 tiles in the large build, 192 in the small) once with a
  mesh of 16x16-pixel cells and add scattered triangles up to overdraw 1.5,
  so a tile's overdraw lies between 1.0 and at most 3.3 (large) or 4.1
  (small). The measured overdraw of the frames is 1.50 to 1.53.
- Two layers: a full layer of 8x8-pixel cells and a nearer checkerboard
  layer on 256x256 (128x128 in the small build), which gives overdraw 1.5 in
  every tile.
- Small random: three frames of 1,200 triangles of 0.2 to 24 square pixels,
  160 to 192 by 128 pixels, with centers uniform over the target and 2
  pixels beyond its edges.
- Boxes: 12,000 triangles whose vertices are uniform in a box of 8, 12 or 16
  pixels (a third each), with the box corner uniform over the target and no
  depth test, on 128x128 in the small build and 256x256 in the large build
  (64 tiles in both).

| Figure                                                         | Large   | Small   | Target      | Met       | Make target              |
|----------------------------------------------------------------|---------|---------|-------------|-----------|--------------------------|
| Quads per clock into the shader interface, random centers      | 1.954   | 0.988   | 1.8 / 0.9   | yes / yes | `make measure`           |
| Same with random depth order                                   | 1.665   | 0.809   | reported    | -         | `make measure`           |
| Same with shaders that discard                                 | 1.880   | 0.967   | reported    | -         | `make measure`           |
| Same with write responses after 200 clocks                     | 1.799   | 0.965   | reported    | -         | `make measure`           |
| Tile buffer hold after the tile's end, mean/max                | 152/175 | 150/203 | reported    | -         | `make measure`           |
| Tags from request to retirement, mean/peak                     | 193/206 | 100/107 | reported    | -         | `make measure`           |
| Quads per clock, scattered, lowest of 12 frames (seeds 1 to 4) | 1.802   | 0.904   | 1.8 / 0.9   | yes / yes | `make measure`           |
| Largest gap between tiles, two layers, seeds 1 to 4            | 2       | 1       | 24          | yes / yes | `make measure`           |
| Largest gap between tiles, mesh and scattered, seeds 1 to 4    | 14      | 20      | 24          | yes / yes | `make measure`           |
| Entries whose triangle covers no sample, small random          | 0.98 %  | 1.36 %  | under 5 %   | yes / yes | `make measure`           |
| Same on boxes, highest of seeds 1 to 4                         | 2.35 %  | 2.91 %  | under 5 %   | yes / yes | `make measure`           |
| Binner, triangles touching 1 tile                              | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 2 side-by-side tiles                                   | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 2 diagonal tiles                                       | 1.000   | 1.000   | 1 per clock | yes / yes | `make test-binner`       |
| Binner, 3 or 4 tiles                                           | 0.501   | 0.501   | reported    | -         | `make test-binner`       |
| Top-level binning rate (triangles per clock)                   | 0.714   | 0.410   | reported    | -         | `make measure`           |
| List manager entries per clock (cache hits)                    | 2.000   | 2.000   | 2           | yes / yes | `make test-list-manager` |

The twelve scattered frames (`throughput_scatter` in
`dv/tests/cases/measure.list`) gave 1.802 to 1.891 quads per clock in the
large build and 0.904 to 0.950 in the small build. On two layers the largest
tile gap is 2, 2, 1 and 2 clocks in the large build and 1 in the small build
on seeds 1 to 4 (`tile_gap`). On the mesh with scattered triangles
(`tile_gap_scatter`) it is 4, 12, 14 and 3 clocks in the large build and 20,
15, 15 and 13 in the small build.

The empty-entry share of the testbench's decoded lists equals the model's in
every run (38 of 3,886 and 61 of 4,471 entries on small random triangles).
On boxes (`empty_entries_boxes`) it is 2.09, 2.31, 2.35 and 2.13 % in the
large build and 2.80, 2.87, 2.91 and 2.89 % in the small build on seeds 1 to
4. The top-level binning rate is bounded by the AXI write port (a 32-byte
record and 4 bytes per entry), near 0.8 and 0.4 triangles per clock.

The large build keeps its samples in two RAM buffers and the small build in
four, under four and eight tile buffers of control state. A tile buffer is
held 152 clocks on average after its tile's end in the large build and
150 in the small build (throughput case), by the shader responses of the
tile's last quads and by the resolve. Meanwhile the next tile on the same
RAM buffer claims a tile buffer of its own and is shaded, and its quads
blend once the RAM buffer is theirs (architecture document, Tile buffers).
The small build's rasterizer holds 16 triangle slots.

Synthesis runs bottom-up: `make synth-large` and `make synth-small` map
every unit of the build as its own run and the top with the units as black
boxes, then join the netlists and time the design whole (before placement,
slow corner, no wire delay). Both builds were synthesized and timed at full
size with those two targets, on the RTL before the layout split described
below. Their figures are given in the following table, and the runs are
described in [syn/README.rst](syn/README.rst). The small build was
synthesized again at commit b70f468, with an earlier form of the layout's
port constraints, and gave the same figures. It was synthesized and joined
once more at the present RTL (commit cecfa8a, `make synth-small`): 1,467,889
standard cells, 180,697 flops, 116 RAM macros, 223,241.2 um2 and +213.2 ps
with no failing endpoint, on a path from the rasterizer evaluator's slot
number to the walk's tile counters that the 16 triangle slots lengthened.
The large build was not synthesized again.

| Figure                          | Large       | Small       | Target |
|---------------------------------|-------------|-------------|--------|
| Standard cells                  | 2,169,712   | 1,406,067   | -      |
| Flops                           | 251,034     | 174,617     | -      |
| RAM macros                      | 227         | 113         | -      |
| Total cell area (um2)           | 330,220.0   | 213,708.2   | -      |
| Worst setup slack at 2,350 ps   | +14.9 ps    | +199.8 ps   | >= 0   |
| Failing endpoints               | 0           | 0           | 0      |

The first joins gave -14.2 ps on 7 endpoints (large) and +69.0 ps (small).
The large build missed on a path from the rasterizer's walk through the
setup's ready into the enables of the whole setup pipeline, and inside the
quad ordering unit's ready pickers. The setup now parks an item that the
rasterizer does not take in a skid register at its output, and the pickers
apply the late port's ready last. In the list manager, the line state is
split by bank, which let ABC map the append stage in 17 minutes where it had
not finished in 50, and the number of a new list chunk is chosen last, which
removed a 324 ps miss of the unit. No change adds a clock of latency. The
`make measure` figures above come from the CI run at commit 580bea3.

For layout, the units were then split into 72 blocks of at most about
40,000 cells (Layout, below). The split moved logic between modules and
kept every result of the top-level cases, and their clock counts except
where the tile scheduler now registers its list returns, but it moved the
boundaries that synthesis keeps, and the large build's joined design was
not synthesized again after it. In unit runs after the split, `hy_raster` grew from 165,430
to 179,694 cells (+365.8 ps), `hy_blend` from 385,485 to 395,643 (+413.5
ps), `hy_depth_stencil` fell from 316,987 to 307,826 (+483.7 ps), and the
quad ordering core, which now holds the path that limits the large build,
gave +5.2 ps on it (wait bits to `returned_r`, 34 levels) against +14.9 ps
in the last join (`make synth-unit` of each). The pickers then clear a
picked tag's flag straight from their one-hot grants instead of encoding
the pick and decoding it again, and search above the pointer and from the
bottom side by side. The core's run at a7aafad has +150.6 ps (wait bits to
the pickers' pointers, 32 levels), +474.2 ps to `returned_r`, and 188,766
cells against 182,614.

The formal proofs, measured by `make formal`, are listed in the following
table. Their input restrictions and reach are given in the verification
document.

| Property group                                                      | Unit              | Engine                  | Depth                   | Result                   |
|---------------------------------------------------------------------|-------------------|-------------------------|-------------------------|--------------------------|
| 64 reads and 32 writes on the bus, reserves held back for requesting clients, a client below its reserve granted within 3 clocks of a free credit | `hy_axi_arbiter`  | smtbmc yices            | unbounded (k-induction) | pass                     |
| One client reaches 32 writes (writeback, list manager) or 64 reads (scheduler), cover | `hy_axi_arbiter`  | smtbmc yices            | 66                      | reached at steps 34 and 66 |
| RREADY held high, each read beat to the client that issued the read | `hy_axi_arbiter`  | smtbmc yices            | unbounded (k-induction) | pass                     |
| A tag owned by one quad, one request and one pick per quad          | `hy_quad_order`   | smtbmc yices            | 12                      | pass                     |
| A pick only when the quad is first at each of its pixels            | `hy_quad_order`   | smtbmc yices            | 12                      | pass                     |
| Request within 4 clocks of registration, pick within 6 of return    | `hy_quad_order`   | smtbmc yices            | 12                      | pass                     |
| No chunk handed out twice in a pass, none past the heap             | `hy_list_manager` | smtbmc boolector, yices | 12, narrow 15 and 19    | pass                     |
| A link names a later list chunk of the pass                         | `hy_list_manager` | smtbmc boolector        | narrow 15               | pass, reached at step 14 |
| After a flush every entry is appended and every write answered      | `hy_list_manager` | smtbmc yices            | narrow 19               | pass, reached at step 18 |

The coverage figures, measured by `make coverage` in the same CI run, are
listed in the following table.

| Build | Lines   | Branches | Threshold | Cover points hit |
|-------|---------|----------|-----------|------------------|
| Large | 96.9 %  | 96.6 %   | 90 %      | 361 of 361       |
| Small | 96.9 %  | 97.0 %   | 90 %      | 360 of 360       |

Of the 30 planted faults of `make mutants`, 27 are killed by their cases, 2
are proved equivalent (1 by eqy and 1 by a miter proved with SymbiYosys) and
1 is waived with a reason (doc/mutants.rst).

### Layout

`make pnr PNR_BLOCK=<block>` takes one named block through the stock
OpenROAD flow to a routed die at 2,350 ps, with the port delays counted
from the clock at a flop of the block, so that input and output hold are
compared like with like at both corners. Every named block is given in the
following table, with its cells before layout (`make synth-unit` at its
parameters, or the synthesis step of the layout run for the blocks laid out
at commits c914e08 and cecfa8a) and, for the blocks laid out so far, the row
that `make pnr` printed for the routed die. Every row stands for the present
RTL. The blocks marked "not run" have not been laid out for lack of machine
time (Known issues, item 4). Section 5 of [syn/README.rst](syn/README.rst)
describes the flow, the runs and their commits.

| Block | Stands for | Parameters | Cells before layout | Cells | Macros | Cell / macro area (um2) | Util | WC setup / hold (ps) | BC setup / hold (ps) | Unrouted | DRC |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `hy_axi_arbiter` | whole unit | - | 4,664 | 7,361 | 0 | 841.3 / 0.0 | 18.9 % | +469.3 / +35.1 | +724.2 / +23.4 | 0 | 0 |
| `hy_axi_arbiter_small` | whole unit | small build | 3,252 | 4,742 | 0 | 553.2 / 0.0 | 34.9 % | +369.8 / +49.4 | +690.2 / +27.7 | 0 | 0 |
| `hy_tile_scheduler` | whole unit, 16 records in flight (32) | RECORDS=16 | 38,731 | 42,822 | 26 | 5696.6 / 4085.8 | 43.0 % | +285.3 / +44.5 | +807.9 / +30.8 | 0 | 0 |
| `hy_tile_scheduler_small` | whole unit, 16 records in flight (32) | RECORDS=16 (small build) | 36,259 | not run | 18 | - | - | - | - | - | - |
| `hy_control` | whole unit, 8 render states (64) | RENDER_STATES=8 | 28,527 | not run | 2 | - | - | - | - | - | - |
| `hy_control_small` | whole unit, 8 render states (64) | RENDER_STATES=8 (small build) | 30,549 | not run | 2 | - | - | - | - | - | - |
| `hy_resolve_writeback_walk` | resolve walk, landing queues of 1 (8) | LAND=1 | 24,826 | 27,440 | 0 | 4081.6 / 0.0 | 47.4 % | +670.1 / +50.6 | +828.7 / +25.6 | 0 | 0 |
| `hy_resolve_writeback_buf` | writeback buffer control, beat queue of 2 (8) | BEAT_FIFO=2 | 29,525 | not run | 0 | - | - | - | - | - | - |
| `hy_resolve_writeback_bank` | one of the 8 (small 4) writeback banks, full size | WIDTH=128 DEPTH=32 | 22,752 | 22,816 | 0 | 3200.4 / 0.0 | 45.6 % | +747.3 / +69.9 | +1216.5 / +29.1 | 0 | 0 |
| `hy_resolve_writeback_reload` | reload, full size | - | 8,413 | 10,035 | 5 | 1250.3 / 1170.4 | 43.2 % | +834.1 / +52.1 | +1294.1 / +18.8 | 0 | 0 |
| `hy_resolve_writeback_wr` | AXI write port, full size | - | 5,481 | 6,822 | 0 | 770.9 / 0.0 | 42.1 % | +207.4 / +53.8 | +612.8 / +31.9 | 0 | 0 |
| `hy_resolve_writeback_fill` | clear fill, full size | - | 3,043 | 3,115 | 0 | 396.0 / 0.0 | 41.6 % | +967.3 / +54.9 | +1332.1 / +32.2 | 0 | 0 |
| `hy_resolve_writeback_walk_small` | resolve walk, landing queues of 1 (8) | LAND=1 (small build) | 16,772 | 18,654 | 0 | 2739.7 / 0.0 | 47.7 % | +774.3 / +51.0 | +870.2 / +25.8 | 0 | 0 |
| `hy_resolve_writeback_buf_small` | writeback buffer control, full size | small build | 33,641 | not run | 0 | - | - | - | - | - | - |
| `hy_resolve_writeback_reload_small` | reload, full size | small build | 7,643 | 8,286 | 3 | 1060.4 / 702.2 | 41.9 % | +1020.7 / +62.5 | +1351.6 / +17.8 | 0 | 0 |
| `hy_resolve_writeback_wr_small` | AXI write port, full size | small build | 4,401 | 5,236 | 0 | 627.9 / 0.0 | 49.1 % | +346.3 / +47.9 | +672.6 / +30.8 | 0 | 0 |
| `hy_resolve_writeback_fill_small` | clear fill, full size | small build | 3,228 | 3,240 | 0 | 408.2 / 0.0 | 40.5 % | +1049.7 / +59.1 | +1371.9 / +31.0 | 0 | 0 |
| `hy_quad_order_core` | link stage, pickers and tag state, 32 tags (256) | TAG_COUNT=32 | 30,450 | not run | 36 | - | - | - | - | - | - |
| `hy_quad_order_reserve` | tag reservation, full size | - | 7,512 | 10,202 | 0 | 1260.3 / 0.0 | 34.1 % | +259.1 / +54.2 | +633.0 / +24.0 | 0 | 0 |
| `hy_quad_order_valid` | scoreboard valid bits, full size | - | 21,027 | not run | 0 | - | - | - | - | - | - |
| `hy_quad_order_scoreboard` | one of 4 scoreboard tag RAMs, full size | WIDTH=32 DEPTH=128 | 22,094 | 21,842 | 0 | 3116.2 / 0.0 | 45.5 % | +536.4 / +80.0 | +1115.2 / +36.2 | 0 | 0 |
| `hy_quad_order_count` | block and late counts, full size | - | 13,821 | 14,364 | 0 | 1804.9 / 0.0 | 45.8 % | +619.7 / +88.1 | +1174.3 / +36.4 | 0 | 0 |
| `hy_quad_order_core_small` | link stage, pickers and tag state, 64 tags (128) | TAG_COUNT=64 (small build) | 28,743 | not run | 13 | - | - | - | - | - | - |
| `hy_quad_order_reserve_small` | tag reservation, full size | small build | 3,761 | 5,336 | 0 | 656.7 / 0.0 | 54.0 % | +238.9 / +49.3 | +632.9 / +27.2 | 0 | 0 |
| `hy_quad_order_valid_small` | scoreboard valid bits, full size | small build | 6,583 | 6,524 | 0 | 899.5 / 0.0 | 44.7 % | +195.0 / +112.1 | +562.7 / +62.2 | 0 | 0 |
| `hy_quad_order_scoreboard_small` | one of 4 scoreboard tag RAMs, full size | WIDTH=28 DEPTH=64 (small build) | 9,427 | 9,513 | 0 | 1359.9 / 0.0 | 45.2 % | +806.3 / +96.1 | +1192.8 / +30.5 | 0 | 0 |
| `hy_quad_order_count_small` | block and late counts, full size | small build | 4,252 | 4,517 | 0 | 587.6 / 0.0 | 45.9 % | +990.8 / +87.7 | +1352.4 / +40.8 | 0 | 0 |
| `hy_list_manager_append` | append stage, 1 set of 2 ways (16 sets) | SETS=1 WAYS=2 | 25,753 | not run | 0 | - | - | - | - | - | - |
| `hy_list_manager_map` | listed map, full size | - | 26,656 | not run | 16 | - | - | - | - | - | - |
| `hy_list_manager_queue` | entry queue, full size | - | 13,328 | 14,364 | 0 | 1920.8 / 0.0 | 36.3 % | +329.4 / +62.8 | +686.2 / +37.2 | 0 | 0 |
| `hy_list_manager_tags` | tag cache with its lookup key, full size | - | 26,860 | not run | 0 | - | - | - | - | - | - |
| `hy_list_manager_wr` | write port, full size | - | 22,206 | 23,510 | 0 | 3211.3 / 0.0 | 46.9 % | +698.6 / +52.3 | +870.8 / +32.2 | 0 | 0 |
| `hy_list_manager_append_small` | append stage, 1 set of 2 ways (16 sets) | SETS=1 WAYS=2 (small build) | 16,932 | 17,394 | 0 | 2294.5 / 0.0 | 45.7 % | +149.4 / +58.4 | +576.1 / +39.6 | 0 | 0 |
| `hy_list_manager_queue_small` | entry queue, full size | small build | 12,910 | 13,770 | 0 | 1858.3 / 0.0 | 36.0 % | +323.3 / +69.6 | +669.9 / +37.4 | 0 | 0 |
| `hy_list_manager_wr_small` | write port, full size | small build | 16,122 | 16,931 | 0 | 2312.2 / 0.0 | 47.5 % | +612.7 / +56.2 | +897.6 / +30.3 | 0 | 0 |
| `hy_binner_front` | stages 1 to 6 with their multipliers, full size | - | 38,148 | 39,401 | 0 | 4939.2 / 0.0 | 45.9 % | +91.1 / +41.2 | +736.7 / +24.7 | 0 | 0 |
| `hy_binner_window` | sample window test, full size | - | 31,986 | 31,747 | 0 | 3809.2 / 0.0 | 44.3 % | +381.4 / +64.8 | +867.9 / +31.4 | 0 | 0 |
| `hy_binner_band` | corner tests of the parts outside the sample window, full size | - | 24,159 | 24,563 | 0 | 3087.2 / 0.0 | 45.1 % | +73.8 / +69.1 | +916.3 / +29.3 | 0 | 0 |
| `hy_binner_desc` | tile descriptor stage, full size | - | 21,660 | 23,288 | 0 | 2799.1 / 0.0 | 46.2 % | +196.9 / +56.4 | +978.1 / +25.8 | 0 | 0 |
| `hy_binner_walk` | tile walk, full size | - | 23,740 | 25,228 | 0 | 3389.2 / 0.0 | 47.1 % | +397.3 / +40.7 | +721.5 / +32.0 | 0 | 0 |
| `hy_binner_emit` | entry emitter, full size | - | 1,188 | 1,934 | 0 | 241.0 / 0.0 | 55.5 % | +657.4 / +55.4 | +816.8 / +27.8 | 0 | 0 |
| `hy_setup_carry` | work item delay line, full size | - | 25,425 | 26,324 | 0 | 4447.5 / 0.0 | 46.5 % | +671.9 / +61.7 | +1148.9 / +24.4 | 0 | 0 |
| `hy_setup_recip` | reciprocal with its 22x22, 25x25 and 25x26 multipliers | - | 30,393 | not run | 0 | - | - | - | - | - | - |
| `hy_setup_out` | plane and edge step multipliers, clip, output skid | - | 29,100 | not run | 0 | - | - | - | - | - | - |
| `hy_setup_mul_48x26` | one 48 x 26 multiplier | A_W=48 B_W=26 | 9,245 | 9,676 | 0 | 1167.1 / 0.0 | 45.2 % | +216.2 / +93.1 | +975.2 / +29.3 | 0 | 0 |
| `hy_setup_mul_25x22` | one 25 x 22 multiplier | A_W=25 B_W=22 | 4,244 | 4,538 | 0 | 544.1 / 0.0 | 44.7 % | +411.0 / +91.1 | +1085.9 / +27.4 | 0 | 0 |
| `hy_raster_walk` | block walk, full size | - | 34,067 | 39,008 | 0 | 4335.4 / 0.0 | 36.6 % | +18.3 / +67.3 | +508.9 / +26.5 | 0 | 0 |
| `hy_raster_slots` | triangle slots, 4 slots | SLOTS=4 | 19,183 | 21,131 | 0 | 2538.1 / 0.0 | 47.9 % | +301.0 / +71.1 | +619.1 / +36.8 | 0 | 0 |
| `hy_raster_soff` | sample offsets, full size | - | 20,627 | 22,113 | 0 | 2888.6 / 0.0 | 46.4 % | +201.1 / +85.6 | +984.7 / +25.4 | 0 | 0 |
| `hy_raster_eval` | evaluator, 2 quad lanes | QUADS=2 | 27,150 | not run | 0 | - | - | - | - | - | - |
| `hy_raster_lane` | one quad lane of the evaluator | - | 9,701 | 11,927 | 0 | 1336.5 / 0.0 | 38.7 % | +485.2 / +77.3 | +1100.7 / +30.3 | 0 | 0 |
| `hy_raster_issue` | issue stage, 1 sample depth lane | DEPTHS=1 | 36,467 | not run | 0 | - | - | - | - | - | - |
| `hy_raster_depth` | one issue lane sample depth unit | - | 11,378 | 12,607 | 0 | 1452.8 / 0.0 | 46.7 % | +225.9 / +93.4 | +939.2 / +29.1 | 0 | 0 |
| `hy_blend_quad` | per-quad stages of a lane, 8 render states (64) | RENDER_STATES=8 | 6,136 | 8,069 | 0 | 873.8 / 0.0 | 52.4 % | +489.2 / +19.1 | +1090.1 / +28.6 | 0 | 0 |
| `hy_blend_pixel` | one pixel of a lane with its 4 sample blenders | - | 31,026 | not run | 0 | - | - | - | - | - | - |
| `hy_blend_clear` | clear flags, 1 tile buffer (4) | BUFFERS=1 | 21,915 | 20,366 | 0 | 2223.4 / 0.0 | 43.0 % | +88.1 / +131.9 | +494.7 / +67.6 | 0 | 0 |
| `hy_blend_mem` | tile buffers, 1 buffer and 1 lane (2 and 2) | BUFFERS=1 LANE_COUNT=1 | 30,198 | not run | 32 | - | - | - | - | - | - |
| `hy_blend_mem_small` | tile buffers, full size | small build | 28,260 | not run | 32 | - | - | - | - | - | - |
| `hy_depth_stencil_issue` | issue, 1 lane, 1 tile buffer, 8 render states (2, 4, 64) | LANE_COUNT=1 BUFFERS=1 RENDER_STATES=8 | 13,707 | 17,576 | 0 | 2216.1 / 0.0 | 30.8 % | +406.1 / +56.7 | +703.5 / +34.5 | 0 | 0 |
| `hy_depth_stencil_early` | early test pipeline, 1 lane, queue of 2 | LANE_COUNT=1 QUEUE_DEPTH=2 | 31,550 | 34,640 | 0 | 4607.8 / 0.0 | 47.1 % | +436.1 / +59.9 | +1126.5 / +26.6 | 0 | 0 |
| `hy_depth_stencil_late` | late test pipeline, 1 lane | LANE_COUNT=1 | 29,075 | not run | 0 | - | - | - | - | - | - |
| `hy_depth_stencil_bounds` | coarse bounds, 1 buffer | BUFFERS=1 | 31,861 | not run | 0 | - | - | - | - | - | - |
| `hy_depth_stencil_mem` | tile buffers and word select, 1 tile buffer, 1 lane (4, 2) | WR_N=5 BUFFERS=1 LANE_COUNT=1 | 24,386 | stopped in global routing | 32 | - | - | - | - | - | - |
| `hy_setup_flags` | setup valid pipeline and flags, full size | - | 624 | 735 | 0 | 112.3 / 0.0 | 45.0 % | +563.2 / +49.5 | +783.7 / +28.3 | 0 | 0 |
| `hy_setup_terms` | vertex differences and gradient terms, full size | - | 8,332 | 9,562 | 0 | 1125.0 / 0.0 | 49.1 % | +508.2 / +71.1 | +1117.6 / +26.7 | 0 | 0 |
| `hy_setup_terms_small` | vertex differences and gradient terms, full size | small build | 8,140 | 9,373 | 0 | 1110.6 / 0.0 | 48.5 % | +441.1 / +67.0 | +1103.5 / +27.8 | 0 | 0 |
| `hy_setup_mul_22x22` | one 22 x 22 edge multiplier | A_W=22 B_W=22 | 3,538 | 3,821 | 0 | 460.8 / 0.0 | 45.7 % | +316.6 / +86.0 | +1044.5 / +24.8 | 0 | 0 |
| `hy_list_manager_control` | list manager control, full size | - | 1,906 | 2,928 | 0 | 299.4 / 0.0 | 31.4 % | +54.7 / +45.3 | +535.5 / +25.5 | 0 | 0 |
| `hy_binner_stream` | stream input and output buffer, full size | - | 3,302 | 4,064 | 0 | 507.3 / 0.0 | 50.3 % | +740.3 / +45.5 | +854.9 / +25.6 | 0 | 0 |
| `hy_raster_block_queue` | rasterizer block queue, full size | WIDTH=25 DEPTH=8 | 1,156 | 1,332 | 0 | 170.2 / 0.0 | 43.3 % | +1004.7 / +68.4 | +1372.5 / +31.1 | 0 | 0 |
| `hy_raster_block_queue_small` | rasterizer block queue, full size | WIDTH=23 DEPTH=8 (small build) | 1,071 | 1,212 | 0 | 155.5 / 0.0 | 44.2 % | +1006.0 / +63.3 | +1368.4 / +30.4 | 0 | 0 |
| `hy_resolve_writeback_merge` | writeback segment merge, full size | - | 223 | 579 | 0 | 47.8 / 0.0 | 62.1 % | +471.4 / +64.2 | +733.9 / +41.0 | 0 | 0 |

The logic of the top levels of the setup, list manager, binner, rasterizer
and writeback lies in submodules of its own, which are the last nine blocks
of the table, so each of those unit tops is instances and wiring, with at
most five gates (`o_axi_err`, `o_idle`, `slot_take`). The control unit, the
tile scheduler and the AXI arbiter are laid out whole and keep their logic
in their tops. `hy_tbr_top` holds only wiring.

### Gate-level checks

The joined netlist of the small build from `make synth-small` (commit
cecfa8a, the present RTL, 1,467,889 standard cells and 116 macros) passed
both gate-level targets, which run outside CI. `make gls-single` ran the
top-level case `single` on the netlist with the ASAP7 cell models and the
project's macro models, and matched the reference model (5,348 clocks,
16 s after 40 minutes of builds on two cores). With one read-data bit
inverted at the arbiter's input in a copy of the netlist, the same case
failed with 1,217 color pixels different, so the check can fail.
`make gls-reset-x` started the netlist from X in Icarus Verilog, held reset
for 8 clocks and ran 16 idle clocks, and every control output was known
(the stream ready, the shader valids and readies, every AXI valid and ready,
PREADY, PSLVERR and the interrupt), with the valids and readies low in
reset. Its compile took 181 s and 14.5 GB, and the run 108 s. The large
build was not run.

## Known issues

Every item below is a missed target, a feature not yet built or a weakness
found during development. A failing top-level test stays in the suite in
`dv/tests/cases/known_large.list` or `known_small.list`, which `make test`
runs and reports without failing. Both lists are empty at present.

1. The tile gap and the quad rate are met on the measured seeds, but with
   little margin on scattered triangles (item 16). Light tiles stay bound
   by the writeback. The writer takes 128 beats for a tile of the large
   build, so a run of tiles with fewer than about 208 quads each, an
   overdraw under about 0.8, shows gaps over 24 clocks whatever the number
   of tile buffers. A shader response delayed far past 200 clocks near the
   end of a tile also shows as a gap, and such delays grow with the request
   rate, because the shader model serves due responses in random order.
2. With random depth order the rate falls, as expected from early kills (a
   two-quad rasterizer is capped near 1.66 quads per clock at 15% kills).
3. With write responses 200 clocks late the rate falls to 1.799 (large)
   and 0.965 (small) quads per clock. A tile row is only 4 beats in both
   builds, so 32 outstanding row bursts carry at most 128 beats per 200
   clocks, below what a tile of the large build needs at full rate.
4. Timing with wires is known only for the blocks with a routed row. Every
   row stands for the present RTL: the 17 blocks that the tile buffer
   change altered, the binner's part tests (`hy_binner_band`) and both
   reloads were laid out again at commits c914e08 and cecfa8a, with the
   binner window and front stages for the first time, and all of them
   pass. The rasterizer walk, which holds per-buffer state for twice
   the tile buffers, grew to 39,008 cells with +18.3 ps of WC setup slack.
   21 of the 72 named blocks have not been laid out: the small tile
   scheduler, the control unit of both builds, the writeback buffer
   control of both builds, the quad ordering core of both builds and its
   large valid bits, the list manager's large append stage, map and tags,
   the setup reciprocal and output stage, the rasterizer evaluator and
   issue stage, the blend pixel, the blend tile buffers of both builds, and
   the depth-stencil late pipeline, bounds and tile buffers, whose run
   stopped in global routing. The full design is timed only before placement. The
   small build was synthesized and joined again at the present RTL (commit
   cecfa8a) and meets 425 MHz by 213.2 ps. The large build was last joined
   on RTL from before the layout split, where it met 425 MHz by 14.9 ps,
   and was not synthesized again after the tile buffer change or the part
   tests. Before placement, unit synthesis gives +509.1 ps for the arbiter,
   +379.4 ps for the part tests and +459.9 ps for the binner window.
   Several blocks carry wide bank ports, so their dies are set by their
   pins, and detailed routing of such a die needs memory for its area. The
   depth-stencil tile buffer block carries 4,241 port bits and its early
   and late pipelines about 3,700. The gate-level checks ran on the small
   build only.
5. The binner's 256-bit triangle record is still registered in fourteen
   places, and `hy_blend` keeps a clear flag per pixel (2,048 in the large
   build) where one per quad was not tried.
6. The list manager proofs are bounded and run on a reduced unit (two sets
   of one way, three entries to a list chunk, two tiles and two groups each
   way). With general inputs they run to 12 clocks. Link writes and flushes
   are reached (steps 14 and 18) only under the narrow inputs of the
   verification document: lane 0, one pass, a prompt memory, registers
   without reset starting at zero, and one beat for the flush. Error
   responses, the listed map and fifteen-entry chunks are not proven, and
   neither are the second shader lane, tile ends and buffer turns of the
   ordering unit. The turns of two tile buffers in one RAM buffer are
   checked by the message model, the ordering unit testbench with its fault
   builds and `review_dr26`, not by a proof.
7. The time limits of the proofs (900 s, and 240 s for the AXI arbiter) and of the top-level cases (900 s)
   are wall-clock limits. On a heavily loaded machine the quad ordering
   proof took 586 s and two coverage cases reached the limit, so a run on a
   shared machine can fail where an idle one passes.
8. The `counters` test compares quad counts exactly only in frames without
   late-tested or coarse-rejected quads, and checks them against bounds
   otherwise. The tiles-rendered and partial-render counters are exact for
   frames in which every triangle has one tile entry (`rule_pass_counters`),
   and are checked against bounds in other multi-pass frames
   (`rule_pass_counts`).
9. The largest random frames are at the maximum render target in one
   direction only (for example 8161x32). A full 8192x8192 frame takes over
   8 million clocks and is not run.
10. Header refills read a whole bus beat, and a neighbouring header in that
    beat can have a write outstanding. The specification allows this (only
    used bytes are protected), so the testbench exempts list-manager reads
    from its byte-overlap check. An assertion in the list manager checks
    that no word kept from such a read has a write outstanding.
11. A list entry past the heap end (a stale entry after a dropped write) is
    read as a failed record, and LIST_CHAIN is also set for a header whose
    fields are inconsistent.
12. After a failed list-manager write, or a failed record or refill read,
    the outcome depends on timing, so the top-level cases check only that
    the frame completes and the error bits. The image is compared with the
    model only for the errors whose outcome is fixed (a failed list-chunk
    read, reload or header write, and dropped writeback writes).
13. Only `rule_surface_traffic` counts the color writes of every pixel.
    The other cases compare the final image, so a resolve write repeated
    with the same value is seen only in that case's frames.
14. The HI capture register of the counters is checked only for its reset
    value, because no counter passes 2^32 in simulation, and reads are a few
    clocks apart, so a skew of a few clocks between the frame-done
    registers, or a phase 0 longer than one clock, would not be seen.
15. In a copy of the RTL, a depth-stencil tile buffer block that sampled
    the clear flags one clock late was caught only by that block's own
    read-word assertion. Built without assertions it passed nine top-level
    cases, because the pipelines forward their own writes over the stale
    word. Two other faults on the same select (the flag inverted, or taken
    from the side reader) were caught by the same assertion and were not
    tried without assertions.
16. The lowest of the twelve scattered frames gives 1.802 quads per
    clock in the large build and 0.904 in the small build, against 1.8
    and 0.9. The small build keeps 16 triangle slots in the rasterizer,
    each holding the whole setup item. A slot that keeps only the fields
    the later stages read, or that is freed when its item turns out empty,
    was not tried.
17. A tile that claims its tile buffer ahead of the owner of its RAM
    buffer can wait for tags, because the tags cover about 128 clocks of
    issue (256 at two quads per clock, 128 at one) while the owner's last
    quads drain (design review DR-27). No measured frame showed this as a
    gap.

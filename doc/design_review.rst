=====================
Design Review Record
=====================

.. sectnum::

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it (operations
that meet on the same state, full queues, errors and resets in mid-operation)
and recomputed its budgets. A second review later worked further cases through
the plan. Every finding that held is recorded below with its failing case,
severity, the fix, and the test or run that covers it. Tests are named by
their name in the top-level testbench (``tb_large`` and ``tb_small``) or by
the make target that runs them.

First review
============

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A full-screen background binned only at group level is lost, because
       the scheduler looks only at tile bits.
     - High
     - A tile has work when its tile bit or its group bit is set. The tile
       header is read only when its bit is set.
     - review_dr1, group_level
   * - DR-2
     - Tags from one free list give both quads of a raster pair the same lane
       half of the time, so the rate falls to about 1.5 quads per clock.
     - High
     - One free list per lane, and the tag's low bit is the lane.
     - make measure (throughput); assertion p_pair_two_lanes in hy_quad_order_reserve
   * - DR-3
     - Two returns on different lanes write one bank of the in-flight table.
     - High
     - A response returns on its request's lane and the payload table is
       banked by lane.
     - make measure (throughput); the testbench shader model returns on the request lane and shader_errors sends a wrong-lane response
   * - DR-4
     - Two quads with disjoint pixels at one position are picked together or
       back to back, and the later write restores stale samples. Two picks in
       one quad bank cap retirement at 1.75 quads per clock.
     - High
     - Lane 1's pick lies in another quad bank than lane 0's. The late depth
       and blend pipelines forward or stall on a word in flight.
     - review_dr4; assertions p_pick_banks (hy_quad_order_pick) and p_one_writer (hy_blend_mem)
   * - DR-5
     - The coarse test of a block reads bounds that an earlier triangle's
       quads have not yet widened, and rejects a visible triangle.
     - High
     - A per-block count of pending triangles, and the coarse test is skipped
       while it or the late count is nonzero.
     - review_dr5
   * - DR-6
     - A tightening by an earlier triangle drops a later triangle's widening,
       so an EQUAL color pass is rejected.
     - Medium
     - Tightening only when no other triangle's quad entered the block since
       the tightening triangle's first quad there.
     - review_dr6
   * - DR-7
     - Exhaustion found after later entries were accepted loses them.
     - High
     - In-order heap reservation at the queue input; a refused entry is held
       by the binner.
     - review_dr7, review_dr7_apex, exhaustion, make test-list-manager
   * - DR-8
     - A dropped link write leaves a backward link and the scheduler loops.
     - High
     - A link must point above the current chunk and not past the tail.
     - review_dr8
   * - DR-9
     - A tile's end signalled at dispatch of its last triangle lets blocks
       resolve before their quads land.
     - High
     - An in-band end token, and block counts raised at tag reservation and
       lowered at retirement or release.
     - review_dr9
   * - DR-10
     - Write combining overwrites entries written before an eviction.
     - High
     - A valid bit per word, strobes equal to the mask, a beat full only when
       every word is valid.
     - make test-list-manager (two-line cache); review_dr10
   * - DR-11
     - Two tile buffers cannot hide a 16x16 tile's drain in the small build.
     - High
     - Four tile buffers in the small build, claimed by a tile's first
       beat. With three, the throughput case gave 0.899 quads per clock,
       because quads waited about 440 clocks in all for a free buffer, which
       the shader responses of a tile's last quads held about 137 clocks
       after the tile's end. Four gave 0.954 when the change was made
       (``make measure``).
     - make measure (tile_gap, throughput)
   * - DR-12
     - Walking every sub-block is too slow for small triangles.
     - High
     - Sub-block corner tests at the block stage and a short paired queue.
     - make measure (throughput)
   * - DR-13
     - Early kills and tile gaps eat the throughput margin.
     - Medium
     - The throughput workload kills no quad, the random-order rate is
       reported beside it, and tiles follow without draining.
     - make measure (throughput, throughput_random_depth, tile_gap)
   * - DR-14
     - A two-tile sliver in a 2x2 tile box takes two clocks.
     - Medium
     - A 2x2 candidate window per clock and four list-manager banks.
     - make test-binner (rate run, 2 tiles side by side and 2 diagonal tiles)
   * - DR-15
     - The write port bounds top-level binning at 0.8 (large) and 0.4 (small)
       triangles per clock.
     - Medium
     - None in the architecture. The binner's own rate is the target and the
       top-level rate is reported beside it.
     - make measure (binning_rate) reports the top-level rate, and make test-binner measures the binner's own rate by triangle shape

Second review
=============

The cases of the second review that held for the plan are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - Quads of a run-ahead tile reserve tags in a buffer that is still
       draining, raise its block counts, and the block never reaches zero.
     - High
     - The buffer is claimed before tag reservation. A tile's first quad
       waits ahead of reservation until its buffer is free.
     - review_dr16
   * - DR-17
     - The coarse test of a new tile reads the bounds left by the previous
       tile in the same buffer, before the claim resets them.
     - High
     - Coarse rejection is off for a tile until its buffer is claimed and
       its bounds are reset (live flag and tile sequence number). The tile
       sequence number runs on across frames, because a number restarting
       at each frame matched the previous frame's live bounds.
     - review_dr17, two_frame_bounds
   * - DR-18
     - A depth-writing shader's triangle is coarse-rejected on its
       interpolated depth.
     - High
     - The coarse test is skipped when the state has shader_writes_depth.
     - review_dr18
   * - DR-19
     - Writing render states for a queued frame changes the frame being
       rendered.
     - High
     - Render states are captured with the descriptor at the push.
     - review_dr19, two_frames
   * - DR-20
     - Tiles with no work are left out of the requested depth-stencil store.
     - Medium
     - Clear-only tiles also write CLEAR_DS to every sample when STORE_DS is
       set.
     - review_dr20, store_ds_empty
   * - DR-21
     - A block accepted without a covered quad leaks its pending count, so the
       coarse test stays off, and a wrapping count could reject a visible
       triangle.
     - Medium
     - The rasterizer lowers the count itself when an accepted block yields
       no quad.
     - review_dr21

Review of the writeback change
==============================

The resolve and writeback path was changed after the first measured rates
(1.675 quads per clock in the large build and 0.837 in the small one, from
``make measure``), because a tile buffer stayed held about 260 and 190 clocks
after its tile's end token. The change was reviewed in the same way, and the
cases that held are listed in the following table. Each has its review test
in the review list of the top-level testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-22
     - The last triangles of a 16x16 tile cover all four of its blocks, so the
       four counts reach zero together about 126 clocks after the end token.
       Read at one quad per clock, the four blocks take 64 clocks, and the
       buffer is held about 190 clocks against the 192 that three buffers
       allow. One resolved quad is one 128-bit beat, so a larger landing
       buffer alone does not help.
     - High
     - The resolve reads one quad from each of the four quad banks per clock
       in both builds (an aligned 4x4-pixel square) into a writeback buffer
       of one resolved tile, banked to take 16 pixels per clock. The buffer
       is released when its reads are done, not when its writes are.
     - review_dr22: the throughput workload with the hold
       time from end token to release (mean and maximum) printed per build;
       make measure (throughput)
   * - DR-23
     - In a frame that stores depth, tile N's resolve finishes and releases
       buffer A while the depth-stencil store still has most of its beats to
       read. Tile N+2 claims and clears A, and the rest of tile N's depth is
       written as clear values or as N+2's depths.
     - High
     - A buffer is released only when every reader has finished: the resolve,
       and the depth-stencil store or the spill. An assertion checks that a
       released buffer is not read until a tile claims it again.
     - review_dr23: a frame of many tiles that stores depth,
       under AXI write backpressure, with the depth-stencil surface compared
       with the model
   * - DR-24
     - A tile spilled in an earlier pass with no triangle after the resume,
       or a tile whose entries cover none of its samples, sends only its end
       token. If only a quad claimed the buffer, the tile would be resolved
       from the previous tile's samples.
     - Medium
     - The tile's first beat into the early test claims the buffer, quad or
       end token, so the tile is cleared or reloaded first. The design
       already claimed on the first beat.
     - review_dr24: both cases at the top level, with the
       image compared with the model
   * - DR-25
     - If every color write is one 32-byte block row, 32 outstanding writes
       keep one beat per clock only while responses return within about 50
       clocks. Also, a pass could end while resolved beats still wait in the
       writeback buffer.
     - Medium
     - Color is written in bursts of one whole tile row, clipped to the
       render target, wherever the writeback buffer holds the row's band.
       Shorter runs leave only when no band is whole, that is while the
       writer would otherwise idle.
       The end of a pass waits for the writeback buffer to be empty and for
       every write response, and an assertion checks that the unit reports
       idle only with the buffer empty.
     - review_dr25: the throughput workload with a write
       response latency of 200 clocks, reported beside the main figure, and
       a partial pass that ends while the write channel is stalled

Review of the tile buffer turn
==============================

Tile buffers were split from the RAM buffers that hold their samples, so
that a tile no longer waits for the release of the tile two before it
(``tile_gap_scatter`` and ``throughput_scatter`` in ``make measure``). The
change, the arbiter's held-back reserves and the part tests of the binning
window were reviewed together by one reviewer who had only the requirements
and the changed documents. The reviewer showed no fault in the arbiter rule
or the binning rule. The findings on the tile buffer turn are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-26
     - Tiles 10, 12 and 14 share one RAM buffer. Tile 12 has late-tested
       quads waiting for the RAM buffer, and tile 14 claims in the clock in
       which tile 10 releases. If the claim reads the late state of the RAM
       buffer's owner register, which still names tile 10 in that clock,
       tile 14 writes depth that tile 12's late tests then read.
     - High
     - The claim checks the late counts, store and spill of the tile buffer
       that shares its RAM buffer (``b - TILE_RAMS``), not the owner
       register, and a buffer released in the claim clock does not count as
       owner. An assertion checks the partner's live late counts at every
       claim ahead of the owner.
     - review_dr26 (seeds 1 to 6, image and depth-stencil compared with the
       model), ``make test-quad-order`` claim fault build
   * - DR-27
     - Light tiles stay bound by the writeback. The writeback buffer holds
       one resolved tile of the large build, which takes 128 write beats, so
       a run of tiles with fewer than about 208 quads each still shows gaps
       over 24 clocks, and 256 tags cover about 128 clocks of issue while a
       tile waits for its RAM buffer.
     - Low
     - None in the design. The requirements set the gap at overdraw 1.5,
       where a 32x32 tile has about 384 quads. The bound is stated in the
       architecture document.
     - tile_gap_scatter (tile overdraw 1.0 to 2.8), throughput_scatter

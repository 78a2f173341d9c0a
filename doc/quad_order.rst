=====================
Quad Ordering Unit
=====================

.. sectnum::

The quad ordering unit (``hy_quad_order``) lets the shader cluster return
quads in any order while every pixel sees its depth tests and blends in
submission order. A quad reserves an in-flight tag before the depth pipeline.
After the early test it registers against a per-pixel scoreboard, which holds
for each pixel of each RAM buffer the tag of the youngest quad in flight
there. The new quad is linked as the successor of each such predecessor and
gets a wait bit for that pixel. The quad is then sent to the shader. Once it
has returned and all its wait bits are clear it is ready, a picker sends it to
the late depth port, and when the blender reports its color write complete
it retires. Retirement clears, pixel by pixel, the successor's wait bit or,
where there is no successor, the scoreboard entry. The tag then returns to
its free list.

Early and late mode, the tile buffer claim and the per-block counts are
decided at reservation, in raster order. The unit is split into the
submodules listed in the following table.

==========================  ================================================
Module                      Contents
==========================  ================================================
``hy_quad_order``           Scoreboard tag RAMs, connections
``hy_quad_order_reserve``   Buffer claim, free lists, mode choice
``hy_quad_order_core``      Response check, tag state, ready flags
``hy_quad_order_link``      Registration, links, retirement, requests
``hy_quad_order_pick``      Quad and payload tables, pickers, output stage
``hy_quad_order_valid``     Scoreboard valid bits
``hy_quad_order_count``     Block and late counts
==========================  ================================================

``hy_quad_order_link`` and ``hy_quad_order_pick`` are instantiated in
``hy_quad_order_core``, so that the path from the wait bits through the
pickers to the returned flags stays inside one module.

The number of tags is the parameter ``TAG_COUNT`` of ``hy_quad_order`` and of
its submodules, which takes the build's value (256 or 128) by default. A
smaller count is used only to lay out ``hy_quad_order_core`` at reduced size,
and it narrows ``i_retire_tag`` but not the tag fields of the quad types.

Ports
=====

The ports are listed in the following table. ``L`` is the number of lanes
(2 in the large build, 1 in the small one). Every multi-lane valid-ready port
carries one beat per transfer: bit 0 of the valid vector is the beat valid,
the other bits mark the lanes present, and one ready serves the beat.

========================  ===  =====================  ============================================
Port                      Dir  Type                   Description
========================  ===  =====================  ============================================
``i_state_table``         in   ``hy_state_table_t``   Render states, for the late test choice
``i_quad*``               in   L x ``hy_quad_t``      Rasterizer quads, end tokens, tile ends
``o_tquad*``              out  L x ``hy_tquad_t``     Tagged quads to the early test
``o_tile_start*``         out  ``hy_tile_info_t``     Pulse when a tile claims its buffer
``i_reload_done``         in   1                      Reload of the claimed buffer finished
``i_early*``              in   L x ``hy_tquad_t``     Early test results, end tokens, tile ends
``o_shd_req*``            out  L x ``hy_shd_req_t``   Shader requests, lane = tag bit 0
``i_shd_rsp*``            in   L x ``hy_shd_rsp_t``   Shader responses, ready high out of reset
``o_ready*``              out  L x ``hy_ready_t``     Ready quads to the late depth port
``i_retire_valid/tag``    in   L x tag                Color write complete, any tag on any lane
``o_late_busy``           out  buffers x blocks       A late quad is in flight in the block
``o_blk_busy``            out  buffers x blocks       A quad is in flight in the block
``o_tile_end*``           out  ``hy_tile_info_t``     Pulse when a tile's end passes registration
``i_buf_free_valid/id``   in   1, buffer              Writeback released the buffer
``o_rsp_err``             out  1                      Pulse for an ignored response
========================  ===  =====================  ============================================

Operation
=========

Reservation
-----------

A beat whose lane 0 quad has ``tile_first`` set claims its tile buffer, but
only when the buffer is free, and the beat is taken in the claim clock. The
claim raises ``o_tile_start_valid`` one clock later, which still sets the
clear flags before the beat's early test reads them. A tile with ``op.reload``
set takes no beat until ``i_reload_done``. The buffer stays busy until
``i_buf_free_valid`` names it, and can be claimed again in that clock, so the
block counts of a buffer only ever belong to one tile. The tile's end closes
the claim. It is the ``tile_last`` flag of lane 0, which the rasterizer sets
on the tile's last quad beat when the end token is already queued behind that
beat, and on the end token otherwise. A tile without quads therefore still
sends its end token, and an end costs a beat of its own only when the token
reaches the rasterizer's output queue after the tile's last quads.

Tile buffers ``b`` and ``b + TILE_RAMS`` share a RAM buffer and are released
in turn. The scoreboard is kept per RAM buffer, so a quad of a tile that
claimed ahead of its RAM buffer links behind the owner's quads at the same
pixels. Those retire before the new quad may be picked (below), so the link
delays nothing, and the scoreboard keeps the size of the RAM buffers. A
register per RAM buffer names its owner, the oldest of its tile buffers not
yet released, and moves on at each release. When the claimed buffer is not the
owner, the claim also waits until the owner is done with depth and stencil:
its late counts are zero in every block and its tile has neither ``op.spill``
nor ``op.store_ds``. A tile with ``op.reload`` waits until its buffer is the
owner. The late counts and the owner's operation are registered, so a late
count that has just reached zero lets the claim through one clock later. A
buffer released in the claim clock still shows its old tile's turn, so it
counts as owner for its new tile only from the next clock. The small build has
eight tile buffers over four RAM buffers, and the same rules apply.

Each lane has a free bitmap of ``TAGS/L`` tags, and the lowest free tag is
kept ready in a next-tag register. A pair takes one tag of each lane, so bit 0
of the tag is the lane that will carry its shader request. A lone quad takes
tags of the two lanes alternately, and always travels on position 0 of the
beat. A quad is late when its render state needs the late test or when the
block's late count is nonzero, and every accepted quad raises its block's
count (and late count).

Registration
------------

The scoreboard tags are kept in four RAMs, one per quad bank, with one word of
four tags per quad. The word is read in the clock the early beat is taken.
One clock later the link stage forms the predecessor of each covered pixel,
links, writes the scoreboard word back and pushes the shader request. The two
quads of a beat lie in different quad banks, so each bank sees at most one
read and one write per clock. A quad whose early coverage is empty releases
its tag in the link stage and lowers its block count. A beat with
``tile_last`` set raises ``o_tile_end_valid`` from the link stage, after its own
quads have registered, and an end token registers no quad.

Return, pick and retirement
---------------------------

A response is accepted when its tag is at the shader and arrived on the lane
of its request. Its payload is written into the lane's payload RAM and the
tag's returned bit is set. Any other response is dropped and pulses
``o_rsp_err``.

Each lane has one rotating picker per quad bank. The first choice of bank
alternates between the lanes every clock, and the second lane picks from the
other banks, so the two picks of one clock never share a quad bank. A quad is
offered to the pickers only while its tile buffer owns its RAM buffer. The
owner flag is kept per tag in a register, one clock behind the owner register,
so it can only be late in setting. A buffer loses its RAM buffer only at its
own release, when none of its quads is left, and a tag registered for another
buffer returns from the shader two clocks after registration at the earliest.
Within a bank, quads of a tile whose end has registered go ahead of the
others. The next tile on that RAM buffer waits for the last of them, and a
rotating picker under load can otherwise leave one quad waiting for tens of
clocks. A lone pick of lane 1 leaves on position 0. The quad and payload RAMs
are read in the pick clock, and their outputs hold the beat while
``i_ready_ready`` is low.

A retirement lowers its block count in the clock it arrives, because the
color write is then complete and the resolve can start on the block one clock
sooner. The retirement inputs are also registered, and the retirement stage
acts on them one clock later. It reads the retiring tag's pixels and
successors from flops, clears the successors' wait bits or the scoreboard
valid bits, and frees the tag.

Tables
======

The tables are listed in the following table, with their sizes in the large
build.

=========================  ===================  ==================================
Table                      Size                 Storage
=========================  ===================  ==================================
Scoreboard tags            4 x 128 x 32 bits    ``hy_ram_1r1w`` per quad bank
Scoreboard valid           2 x 256 x 4 bits     Flops
Successor tag and valid    4 x 256 x 9 bits     Flops, one table per pixel
Wait bits                  256 x 4 bits         Flops
Tag info (retirement)      256 x 20 bits        Flops
Tag buffer and flags       256 x 4 bits         Flops (buffer, ended, owner)
Quad table                 2 x 128 x 418 bits   ``hy_ram_1r1w`` per lane
Payload table              2 x 128 x 356 bits   ``hy_ram_1r1w`` per lane
Free lists                 2 x 128 bits         Flops
Block and late counts      4 x 16 x 2 x 9 bits  Flops
RAM buffer owners          2 x 1 bit            Flops
=========================  ===================  ==================================

Every successor table is 2,304 bits and takes up to two links and two resets
per clock, so it is kept in flops.

Ordering rules
==============

The RTL follows the rules below.

1. Reservation, the buffer claim and the late or early choice happen at one
   in-order stage before the depth pipeline. A demoted quad raises the late
   count like a quad that must be tested late, and the count falls at
   retirement.
2. A tile's first quad (or its end token, for a tile without quads) waits
   until its buffer is free and, when its buffer shares a RAM buffer with an
   older buffer not yet released, until that buffer has no late quad in
   flight and no store or spill. A reloading tile waits for that release.
3. The scoreboard tag word is read in the clock the beat is taken and used one
   clock later. The word written by the link stage in between is forwarded
   from a register, because the RAM returns the old word in that clock.
4. The scoreboard valid bits are flops and are read in the link stage, not
   with the tag word, so a retirement in the clock between read and link is
   seen.
5. A predecessor whose tag is in the retirement stage in the same clock is not
   linked, and the new quad gets no wait bit for that pixel. This resolves
   registration and retirement meeting on one predecessor.
6. Where retirement clears a scoreboard valid bit and registration sets it in
   the same clock, the set wins.
7. Retirement reads successor links from the flops as they were at the start
   of the clock. A link written in the same clock is never the retiring
   quad's, because of rule 5.
8. Registration clears the new tag's successor links, so stale links of an
   earlier use of the tag are never followed.
9. A discarded or late-killed pixel retires in order like any other.
10. A quad is picked only while its tile buffer owns its RAM buffer.

Rules 1 to 9 were fixed by the protocol models. The RAM buffer turn of rules
2 and 10 is checked by the message model, not by the pipeline model, and by
assertions in ``hy_quad_order_reserve`` and ``hy_quad_order_core`` and the
unit and top-level testbenches.

Protocol models
===============

Two Murphi models check the protocol. ``make model`` generates both with
rumur, compiles them with ``-O2 -mcx16`` and runs them, and fails when either
finds an error or runs past ``MODEL_TIMEOUT`` (600 s). It then runs eight fault
variants, each with one design rule switched off, and fails unless each gives
a counterexample.

Both models check the same properties. Each tag has exactly one owner. Depth
tests at a pixel happen in submission order, and so do blends (checked
against a ghost queue per pixel, filled at reservation). Nothing is lost or
duplicated: the queues are empty and the scoreboard clear when a buffer is
freed, and the counts equal the live quads. Wait bits sit only on live
successors of live predecessors, and the scoreboard holds only live tails.
Every quad eventually retires: from every reachable state a state with no
quad in flight is reachable.

The message model also keeps the scoreboard and the ghost queues per RAM
buffer, with its two tile buffers on one RAM buffer, so depth tests and
blends are checked in submission order across the two tiles at a RAM pixel.
A ghost flag per pixel records a blend since the tile's claim, and the
resolve, which the model releases in turn on the RAM buffer, must find no
such flag of the other tile buffer.

The models and their results are listed in the following table. The pipeline
model's time was measured with 8 threads at a load average of about 25 from
other jobs (it took 190 s on the idle host), and the message model's with 2
threads at a load average of about 4. With two tile buffers on two RAM
buffers the message model did not finish within 900 s (8.7 million states
explored), so that configuration is not checked.

=====================  =================================================  ===========  ======
Model                  Size                                               States       Time
=====================  =================================================  ===========  ======
``hy_order_msg.m``     3 tags, 2 pixels, 2 buffers on 1 RAM buffer,       1,349,748    150 s
                       depth queue of 4
``hy_order_pipe.m``    3 tags on 2 lanes, 2 pixels, 2 buffers, queue 1    3,069,297    257 s
=====================  =================================================  ===========  ======

Message model
-------------

The message model has one rule per message: reservation (any free tag, any
coverage, forced late or not), end token, early test and registration (any
surviving coverage), shader return (any order, any discard mask), pick, blend
completion and retirement (any order), and buffer release. A message that a
tag or buffer state does not expect is an assertion failure. Tags form a
scalarset, and the fields of free tags are undefined.

It leaves out timing (registration and retirement are atomic, which the
pipeline model covers), lanes, the payload data and the depth values (only the
order of tests is checked), the coarse bounds, and reset. Both pixels lie in
one quad and one 8x8 block, so demotion is checked only for quads in one
block.

Pipeline model
--------------

One rule is one clock of the RTL as built: reservation with the per-lane
next-tag registers and free bitmaps, a one-entry depth queue, the scoreboard
read clock, the link stage with forwarding, the registered retirement
stage, and the rotating pickers. The environment chooses the raster offer,
the depth queue output (all pixels killed or kept), shader returns and blend
completions. The model calls the scoreboard read clock REG0 and the link stage
REG1.

To stay under five minutes it leaves out the following. There are no late
quads and no demotion (the message model covers them). The early test kills
all pixels of a quad or none. Both pixels lie in one quad bank, so at most one
quad registers and one is picked per clock. Raster offers that reservation
would stall are not modeled, because they change no state. Shader requests
and ready quads are never back-pressured. Picker fairness is not checked (the
model has no bound on the wait of a ready quad).

Two errors in the pipeline model itself were found and fixed while writing it:
the early survive mask was not limited to the quad's coverage, and retirement
read a link written earlier in the same rule, which hid the fault of rule 5.

Counterexamples and directed tests
==================================

Each fault variant of ``make model`` gives a counterexample of the kind in
the following table. The search is multithreaded, so the first error reported
can differ between runs (the claim fault also shows as an unexpected end
token). These are the directed test cases for the unit and top-level
testbenches.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Rule off
     - Counterexample
     - Directed test
   * - Demotion (1)
     - Quad A, late, covers pixel p. Quad B, early-capable, covers p in the
       same block. B is tested early before A's late test.
     - Depth-writing shader at p followed by an early state at p, A's shader
       held long. B must be tested after A, and the depth results must match
       the reference.
   * - Claim waits (2)
     - Tile 0 (buffer 0) holds A (late) and B. Tile 1 is empty. Tile 2's
       first quad reserves on buffer 0 while A and B are in flight.
     - Three tiles where the middle one has no quads and the first has a
       slow shader. Tile 2's first quad must wait for buffer 0 to be freed.
   * - Forwarding (3)
     - A covers pixel 1 and B covers both pixels of the same quad. They
       register in consecutive clocks, and B reads the scoreboard word A
       is writing.
     - Two quads of consecutive triangles at one quad position, back to back
       into registration. B must wait for A at the shared pixel.
   * - Valid in link stage (4)
     - C reads the scoreboard in the clock its predecessor A at pixel 1
       retires, and links to the retired A.
     - Retirement of A timed to the clock C is taken from the early port. C
       must not wait.
   * - Retire compare (5)
     - C is in the link stage in the clock its predecessor B at pixel 0
       retires. C waits for B forever.
     - Retirement of B timed to the clock C is in the link stage. C must
       retire, and the wait-bit assertions must hold.
   * - Set beats clear (6)
     - A retires without a successor in the clock B registers at the same
       pixel. B's valid bit is cleared, a third quad does not wait for B,
       and blends out of order.
     - A, B and C at one pixel, with A retiring in B's link clock and C
       registered before B retires. The blends must be A, B, C.
   * - RAM claim (2)
     - Tile 0 (buffer 0) holds a late quad A at pixel p. Tile 1 (buffer 1,
       same RAM buffer) claims and its quad C at p is tested early before
       A's late test.
     - A depth-writing shader in one tile and an early state at the same
       position two tiles later, with the first shader held long. The
       depth results must match the reference.
   * - Owner pick (10)
     - Tile 1's quad B at p links behind tile 0's A, is picked once A
       retires and blends before tile 0 is resolved.
     - Two tiles on one RAM buffer with the first tile's resolve held back.
       The resolved image of the first tile must match the reference.

Unit testbench
==============

``make test-quad-order`` builds ``hy_quad_order`` in both builds with
Verilator and assertions on. Each of six seeds runs 40 tiles of random
triangles in three environments, and each build runs one rate check and one
fairness check. The environments are listed in the following table.

==========  ===================================================================
Mode        Environment
==========  ===================================================================
fast        Ports ready 90% of clocks, shader latency 2 to 30 clocks
slow        Ports ready 50% of clocks, shader latency 20 to 120 clocks
race        A blended quad retires in the clock a later quad sharing one of
            its pixels is offered at the early port (or after 40 clocks)
rate        No back pressure, no early kills, every beat a pair, shader
            latency 40 to 120 clocks, 20 tiles of up to 200 triangles
fair        Directed picker windows, one tile for each ordered pair of quad
            banks, lone quads only, no early kills
==========  ===================================================================

Quads fall in a window of 8x8 quads (2x2 in race mode, the whole tile in the
rate check), so they collide often. Pairs lie in different quad banks, some
render states need the late test, early kills are random per pixel, the
shader returns in random order with random discard masks, tiles reload at
random, and one tile in five spills or stores its depth and stencil (not in
the rate and fairness checks).

A reference written from the specification checks, per pixel, that depth
tests (early at the depth port, late at the ready port) and blends (at the
ready port) follow submission order. It also checks tag ownership from
reservation to release, request and ready payloads, the lane of each request,
the bank rule of paired picks, that no quad of a tile enters the depth
pipeline before its reload, that a buffer is freed only with every quad of
its tile retired, that a tile claims ahead of the release of the tile that
shares its RAM buffer only when that tile has no late quad in flight, no
store or spill and the new tile does not reload, that no quad is picked
before that release, that every pixel finishes and every tag is released, and
that progress never stops for 20,000 clocks. The rate check fails below 1.8
requests per clock in the large build and 0.9 in the small one.

The fairness check gives each lane, in every tile, a pool of 12 quads in one
quad bank and one target quad in another bank, all at their own positions so
that none waits on another. The ready port is held low while the shader
returns the lane's pool and then its target, and the other lane returns
nothing. The first pool quad is picked into the output stage, where it is
held. The port is then opened on every clock, and the target must leave
within five beats of the opening. After a pick the lane's bank priority
starts at the bank above the one taken, so every other bank is picked at most
once before the target's bank comes first. That gives at most four picks, and
the held beat adds one. A picker that lets the busy bank keep priority
instead delays the target until the pool has drained, which is 12 beats or
more.

Four fault builds each change one line and compile the RTL assertions out,
so that the testbench's own checks must catch them. Two drop a rule of the
link stage, one lets the pickers take quads of a tile buffer that does not
own its RAM buffer, and one lets a tile claim ahead of the owner without
waiting for it. The results of the last run are listed in the following
table.

===========================================  ==========================================
Run                                          Result
===========================================  ==========================================
Large build, 6 seeds, fast, slow and race    Pass (71 to 129 races per race run)
Small build, 6 seeds, fast, slow and race    Pass (51 to 80 races per race run)
Rate check, large build                      1.977 requests per clock
Rate check, small build                      0.999 requests per clock
Fairness check, both builds                  Pass (target always on beat 2)
Fault: no same-clock retire compare          Fails in 11 of 12 runs (stall)
Fault: no scoreboard forwarding              Fails in 12 of 12 runs (stall or order)
Fault: pick before the owner's release       Fails in 9 of 12 runs (pick check)
Fault: claim with the owner's late quads     Fails in 12 of 12 runs (claim check)
===========================================  ==========================================

Known limitations
=================

The unit has not been synthesized or timed. The paths most at risk are the
link stage (RAM output, forwarding, retire compare and the next-state
decoding of the valid, wait and successor flops in one clock), the retirement
stage (a 256-to-1 read of the successor tables feeding the wait-bit clears),
and the 128-bit rotating pickers with their choice between ended-tile and
other tags.

The rate check measures the unit alone with tiles long enough to hide the
buffer turn. Shorter tiles still wait for tile buffers, because a buffer is
held until its tile's last quad has returned and retired. In the rate
environment with 100 tiles of up to 10, 20 and 40 triangles (about 35, 75 and
150 quads a tile) the large build gave 0.532, 0.902 and 1.362 requests per
clock on seed 1. The directed tests from the counterexamples are
described but not written as such. The race mode aims at rules 4 to 6, and
the fault builds show that the random runs reach the cases of rules 3 and 5.
Reset in mid-traffic is not tested by the unit testbench. The picker's
fairness is checked by the directed windows of the fairness mode, which cover
one lane at a time with two ready quad banks.

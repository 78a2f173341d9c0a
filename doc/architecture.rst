=========================
Hylia-TBR Architecture
=========================

.. sectnum::

Hylia-TBR bins triangles into per-tile lists in external memory and then
renders the frame one tile at a time into on-chip tile buffers with four
samples per pixel. The block runs on one clock (425 MHz target on ASAP7) with
one synchronous active-low reset. What is seen at the ports and in memory is
specified in the interface specification. This document describes how the
units divide the work. The pipeline decomposition (the 2x2 quad as the work
unit, early depth and stencil ahead of shading, a coarse per-block depth
reject, tile passes with resolves) follows "A Single (Unified) Shader GPU
Microarchitecture for Embedded Systems", section 2.

Block diagram
=============

.. code-block:: text

    APB4 ---> hy_control ----- descriptor, render states, phases -----+
                  |                                                    |
    AXI4-Stream   v                                                    v
    --------> hy_binner ---> hy_list_manager ---+        hy_tile_scheduler
                  (tile, record) entries        |        (walk, lists, records)
                                                |                 |
                                                v                 v (triangle, tile)
                                          hy_axi_arbiter <--- hy_setup
                                                ^                 |
                                AXI4 master <---+                 v
                                                |             hy_raster (8x8 blocks, quads)
                                                |                 |
                                                |                 v
                                                |       hy_quad_order: reserve tag, claim buffer
                                                |                 |
                                                |                 v
                                                |       hy_depth_stencil: early test
                                                |                 |
                                                |                 v
                      shader cluster <----------+------ hy_quad_order: register, issue
                            |                   |                 ^
                            +--- responses -----+------> hy_quad_order: reorder, pick
                                                |                 |
                                                |                 v
                                                |       hy_depth_stencil: late test
                                                |                 |
                                                |                 v
                                                |            hy_blend ---- retire
                                                |                 |
                                                +------- hy_resolve_writeback

Units
=====

The units and their jobs are listed in the following table.

=======================  ===========================================================
Module                   Job
=======================  ===========================================================
hy_binner                Stream input, culling, exact tile test, two entries per clock
hy_list_manager          Heap allocation, per-tile lists, tile-state cache, flush
hy_tile_scheduler        Tile walk, header, chunk and record reads, tile tokens
hy_setup                 Edge functions at the tile origin, depth plane
hy_raster                Block walk, coarse test, sub-block tests, quad queue
hy_quad_order            Tags, buffer claim, per-pixel order, shader requests, picks
hy_depth_stencil         D24S8 tile buffers, early and late tests, coarse bounds
hy_blend                 Color tile buffers, blend equations, retirement
hy_resolve_writeback     Resolve, spills, reloads, clears, color and depth writes
hy_control               APB4 registers, frame queue, render states, phases
hy_axi_arbiter           AXI4 IDs, credits and reserves, W ordering
=======================  ===========================================================

Types, field layouts and build parameters are in hy_pkg, and the types used
inside one unit are in a package of that unit (hy_binner_pkg, for example).
RAMs sit behind the hy_ram_1rw and hy_ram_1r1w wrappers so that synthesis can
map arrays over 4,096 bits to the ASAP7 macros.

Binning
=======

The binner computes the doubled area and the three edge functions from 22-bit
vertex differences over three pipeline stages, culls, and tests a 2x2 window
of candidate tiles per clock against each tile's sample rectangle. Any two
tiles of a 2x2 window differ in x or y parity, so the two entries emitted in
one clock land in different banks of the list manager. A triangle that
touches at most two tiles has a tile bounding box of at most 2x2 and takes
one clock.

A triangle whose bounding box meets at most two tile columns and rows is also
tested at the 64 samples of a 4x4-pixel window placed across the tile
boundary it crosses. The rest of each candidate tile's piece of the box lies
in at most two rectangles beside the window, and each is tested at its
corners against the box snapped inward to sample coordinates. Every corner is
a fixed offset from the window origin or an edge of the snapped box, so each
corner value is the edge function at the window origin plus two small
products. Setup evaluates the window and the corner tests of up to eight
rectangles once per triangle beside the edge products, so a tile that the
triangle only grazes at a corner or along a boundary is dropped without
costing the walk a clock.

The list manager reserves heap space in order at the input of its entry queue
and refuses an entry whose reservation would pass the heap limit. Tile state
(head, tail, fill count and a one-beat write-combining buffer with a valid bit
per word) is cached in four banks by tile parity. A listed bitmap tells a
first touch, which needs no read, from a refill. At the end of binning every
dirty line and header is written back and every write response is awaited.

Rendering
=========

The scheduler walks the tiles in row-major order, reads the header, chunks
and records of each tile with work, and sends (triangle, tile) items to setup
in submission order, followed by an end token that travels in band through
every unit up to registration. Header and chunk reads of the next tiles are
issued while the current tile renders. When the end token is already queued
behind the tile's last quads, the rasterizer sends it as a flag on their
beat, so it costs no beat of its own.

Setup builds the edge functions at the tile origin and the depth plane once
per (triangle, tile). The rasterizer walks the 8x8 blocks met by the
triangle's bounding box, rejects blocks by edge and coarse depth tests, tests
the edges at the corners of each block's 4x4-pixel sub-blocks, and evaluates
only sub-blocks that may hold coverage. Quads leave through a short queue, one
per lane per clock, two from the same triangle in different quad banks in the
large build.

Every item holds a triangle slot of the rasterizer from the walk until its
last quad is issued, about 15 clocks. The small build has 16 slots and the
large build 8. In the small build's 16x16 tiles many items have only one or
two quads, and with 8 slots the walk then stalls on slots while the issue
runs dry, mostly across the end of a tile.

Quad ordering
=============

Every quad reserves a tag before the depth pipeline, from a free list per
lane, so the depth pipeline never waits on the in-flight table. The first
beat of a tile, quad or end token, claims the tile's buffer at the same
point and waits until the buffer is free, so the per-block counts only ever
belong to one tile. The claim may also wait for the tile that shares its RAM
buffer (see Tile buffers). Quads surviving the early test register at one in-order
stage against a per-pixel scoreboard and link behind the youngest in-flight
quad of each pixel. Shader responses are written into a payload table banked
by lane, and a quad is ready once it has returned and every predecessor link
has been released. A picker per lane selects ready quads, the late ones are
tested, and every quad blends and retires in per-pixel submission order. A
beat without a late test skips the three stages of the late pipeline, which
it may pass because no quad in flight there shares a pixel with it. A picker
takes a quad only while its tile buffer owns its RAM buffer, so the quads of
a tile that claimed early are shaded but wait in the in-flight table until
the color RAMs are theirs. The pickers take quads of a tile whose end has
registered ahead of younger ones, because the next tile on that RAM buffer
waits for the last of them. The protocol is described with its model checks
in the quad ordering document.

Tile buffers
============

The large build has four tile buffers and the small build eight. They hold the
control state of a tile: the claim, the block and late counts, the clear
flags, the coarse bounds and the tile's start and end information. The
per-sample D24S8 and color and the ordering scoreboard are kept per RAM
buffer, and the large build has two RAM buffers and the small build four. Tile
buffer ``b`` keeps its samples in RAM buffer ``b`` mod ``TILE_RAMS``, so in
the large build buffers 0 and 2 take turns in one RAM buffer and buffers 1 and
3 in the other, and in the small build buffers ``b`` and ``b + 4`` share one.
Tiles take the buffers in turn, and the owner of a RAM buffer is the oldest of
its tile buffers not yet released. The parameters are given in the following
table.

==============  ===========  ===========
Parameter       Large build  Small build
==============  ===========  ===========
``TILE_BUFS``   4            8
``TILE_RAMS``   2            4
==============  ===========  ===========

A buffer is held after its tile's last quad by the shader responses of that
tile's slowest quads and by the resolve, about 150 clocks in the large build
and 140 in the small build (``make measure``). A tile with less work than that
would wait for its RAM buffer if it could not claim a buffer of its own. A
tile claims its buffer with its first beat into the early test, quad or end
token, so a tile with no quad is still cleared or reloaded before it is read
out. A tile is cleared by setting per-quad clear flags.

The claim waits until the tile buffer is free. It also waits until the buffer
that owns the RAM buffer (two tiles back in the large build, four in the small
build) is done with depth and stencil: its end has passed the claim, none of
its late quads is in flight (its late counts are zero), and it has no store or
spill to read. A tile that reloads waits for that buffer's release, because
the reload writes color as well. The late counts and the owner's operation are
registered ahead of the claim. The new tile's early tests then use the
depth-stencil RAMs while the owner's color still drains. The owner's last
early tests are ahead of them in the same in-order pipeline, and the new tile
reads through its own clear flags until it writes a word. The forwarding and
stall checks compare tile buffers, not RAM words, so an owner's word is never
forwarded into a read of the new tile. The issue stage arbitrates the tile
buffers of one RAM buffer as one RAM. The color RAMs change hands at the
owner's release, after which the pickers start taking the new tile's quads.

Each bank is held in one-read one-write RAMs. A quad writes only the pixels it
covers and the RAM wrapper writes whole words, so every color bank is split
into one RAM per pixel, while a depth-stencil bank is one RAM written as whole
quads. In the large build every bank of each RAM buffer has RAMs of its own,
64 quads deep. In the small build a bank of one buffer is 16 quads, half of
the shallowest macro. The four RAM buffers then share one depth-stencil RAM
per bank, and a quad of RAM buffer ``m`` at bank row ``r`` is kept in word
``16m + r``. A store read takes the RAM first, then the late test, then the
early test, and a reload write waits for a clock in which no test writes the
RAM. Because a test writes a fixed number of clocks after its read, two test
writes never meet in one RAM.

The small build's color banks are shared in the same way, with one RAM per
bank and pixel holding that pixel of every RAM buffer at word ``16m + r``. The
blend lane reads a quad's destination only when the quad needs it, that is,
when a covered pixel is not cleared and is blended, has a channel masked or
has a sample uncovered. A resolve read of a bank waits while the lane reads
that bank, and a reload write waits while the lane writes it. A resolve
read refused for eight clocks in a row holds the lane for one clock. The
measured cost is given in "Hylia-TBR Synthesis", section 4.6.

The depth-stencil early and late pipelines each read, test and write a
quad's word in three stages. A quad waits at issue while a quad with the
same word is in the read stage of either pipeline. A word in the write stage
of either pipeline, or written in the clock before, is forwarded into the
read, the newer write first, because a read in the clock of the bank write
returns the old word. Each pipeline forwards its own words inside and takes
only the other pipeline's words at its ports. ``hy_depth_stencil_mem``
selects the word of every lane. At issue it registers the lane's RAM and
clear flag, and in the read stage it passes that RAM's output, or the clear
word while the flag is set, so a pipeline receives one word per lane. The
side read of the writeback takes its word in the same way.

Resolve and writeback
=====================

Once a tile's end has passed registration, each 8x8 block is resolved as
soon as its in-flight count is zero, in the order the blocks complete. A
retirement lowers the count in the clock it arrives, and a resolve that
waits for its next block starts in the clock after that count reaches zero. The
resolve reads one quad from each of the four quad banks per clock (an aligned
4x4-pixel square) in both builds, so a block takes four clocks, and puts the
16 box-filtered pixels into the writeback buffer.

The writeback buffer holds one resolved tile in the large build (4 KB) and two
in the small build (2 KB). A 16x16 tile resolves in 16 clocks but takes 64
write beats, so the second tile lets the next resolve, and with it the
release of a tile buffer, proceed while the writer drains. Tiles take the
slot sets in turn. Each pixel row of a square is one 128-bit word, and the
banks are split by the row's two low bits and, in the large build, by the
word's place in the 256-bit beat, so a square is one write to four banks and
a beat is one read. Every square has a fixed slot with a full bit. The resolve writes
a square only into an empty slot, and takes blocks whose slots are empty
first. The writer drains four-row bands, one burst per pixel row. A band
whose remaining squares are all full goes first, as whole tile rows. When no
band is whole, the first run of full beat columns of the lowest band goes,
so that little of a tile is left to drain when its last block resolves. A
drained run's slots are emptied after its last row. The next tile's resolve
therefore starts while the writer still drains the previous tile, and waits
only for the slots it needs. The writer still takes 128 beats for a tile of
the large build, so in a final pass tiles are released at most one per 128
clocks. Tiles with fewer than about 208 quads each, an overdraw under about
0.8, therefore leave gaps over 24 clocks whatever the number of tile
buffers.

The resolve shares the quad banks with the blend pipeline, which wins a bank
when both want it. Each of the four quads of a square is granted on its own,
so a square is read in one or two clocks while the pipeline keeps running.
The writeback buffer takes the returning quads straight from the side port,
box-filters each one in the clock it returns, and writes the square once its
last quad is in. The walk that issues the reads holds only the quads of spill
rows.

A tile buffer is released when every reader of it has finished: the resolve,
and the depth-stencil store or the spill when there is one. The resolve walk
takes one tile at a time in end order and releases its buffer before it
takes the next, so tiles are written back in walk order and the buffers of
one RAM buffer are resolved and released in turn. A block of a tile that
claimed ahead of its RAM buffer is not resolved early, because the walk
reaches that tile only after the owner's release. Spills, reloads
and stores move per-sample data straight between the tile buffer and AXI at
the AXI rate. Tiles with no work in the final pass are written with the clear
color by a separate engine and use no tile buffer. The end of a pass waits
for the writeback buffer to be empty and for every write response.

Passes and partial render
=========================

A frame runs as one or more passes. When the heap is exhausted the binner
holds the refused entry, the lists are flushed, and a partial pass renders
the tiles with work and spills their depth, stencil and color per sample.
The heap and bitmaps are then reset, and binning resumes with the held
triangle. The final pass visits every tile of the render target, reloading
spilled tiles, and resolves them.

Flow control and errors
=======================

Every unit boundary is a valid-ready handshake. Reads are issued only when
their data has room, so RREADY stays high and one AXI client never blocks
another's data. The AXI arbiter counts outstanding reads and writes against
the master's limits and gives each client a reserve, which is held back from
the other clients only while that client requests. One client can therefore
fill the master alone, as the writeback does with clear-only tiles, and none
can starve another. The tile scheduler tracks 32 reads, and a reload reads
in bursts of two beats into 64 beats of data space, so the two together fill
the master's 64 reads while a spilled tile is reloaded from slow memory. An
AXI error response sets a sticky error bit and the frame still completes.

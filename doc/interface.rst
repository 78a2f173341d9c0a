=====================================
Hylia-TBR Interface Specification
=====================================

.. sectnum::

Hylia-TBR takes triangles in API order on an AXI4-Stream port, bins them into
linked per-tile lists in external memory and renders the frame tile by tile
into on-chip tile buffers with four samples per pixel. Quads go to an external
shader cluster, come back in any order and are depth tested and blended in
submission order. This document gives everything visible at the ports and in
memory, so that the block can be verified from it alone. Every number here is
normative unless a section says otherwise.

Builds
======

One design is built in two sizes. The build is chosen by the file list
(``rtl/hy_large.f`` or ``rtl/hy_small.f``, which defines ``HY_SMALL``).

The build parameters are given in the following table.

==============================  ===========  ===========
Parameter                       Large        Small
==============================  ===========  ===========
Tile size (T)                   32x32 px     16x16 px
Samples per pixel               4            4
Shader lanes (L)                2            1
Quads in flight (tags)          256          128
Tile buffers of sample memory   2            4
AXI4 data width                 256 bits     128 bits
Maximum render target           8192x8192    4096x4096
Tiles per group                 4x4          4x4
Render states                   64           64
==============================  ===========  ===========

Clock and reset
===============

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. There is no clock domain crossing. While ``i_rst_n`` is low,
every ready and valid output of the block is low, so no port accepts or
offers a transfer. The APB port accepts an access that starts in the first
clock after reset. Response channels (AXI R and B, shader responses) have
nothing to return before a request was issued, and their ready outputs rise
within one clock after reset.

A reset in the middle of a frame abandons the frame and everything queued.
All registers return to their reset values, the frame queue is empty, and no
AXI transaction of the block is outstanding afterwards only if the memory
system is reset with the block, as AXI4 requires. The shader cluster and the
triangle source must be reset with the block, as the memory system is.
Memory contents written before the reset are left as they are.

Ports
=====

All ports are synchronous to the rising edge of ``i_clk``. Valid-ready
handshakes follow AXI rules: a transfer happens in a clock where both are
high, valid does not depend on ready, and valid and the payload stay stable
until the transfer.

The triangle stream ports are listed in the following table.

===================  ===  =====  ==============================================
Port                 Dir  Width  Description
===================  ===  =====  ==============================================
``i_tri_tvalid``     in   1      AXI4-Stream TVALID
``o_tri_tready``     out  1      AXI4-Stream TREADY
``i_tri_tdata``      in   256    One triangle per beat (see Triangle stream)
``i_tri_tuser``      in   1      Bit 0 set: the beat carries no triangle
``i_tri_tlast``      in   1      Last beat of the frame's packet
===================  ===  =====  ==============================================

The shader ports are listed in the following table. Each is an array with one
element per lane, and lane ``l`` of a vector port is bit ``l`` (or element
``l`` of the packed array).

=====================  ===  ==========  =========================================
Port                   Dir  Width       Description
=====================  ===  ==========  =========================================
``o_shd_req_valid``    out  L           Request valid per lane
``i_shd_req_ready``    in   L           Request ready per lane
``o_shd_req``          out  L x 90      Request payload (see Shader interface)
``i_shd_rsp_valid``    in   L           Response valid per lane
``o_shd_rsp_ready``    out  L           Response ready per lane
``i_shd_rsp``          in   L x 364     Response payload
=====================  ===  ==========  =========================================

The AXI4 master ports carry the standard AXI4 signals listed in the following
table, with the prefix ``o_axi_`` on outputs and ``i_axi_`` on inputs. Signals
not listed are not used by the block (AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION
and the user signals take their AXI4 defaults at the interconnect).

=========  ======================================================  ============
Channel    Signals                                                 Widths
=========  ======================================================  ============
AW         awvalid, awready, awid, awaddr, awlen, awsize, awburst  ID 4, A 40
W          wvalid, wready, wdata, wstrb, wlast                     D 256 / 128
B          bvalid, bready, bid, bresp                              ID 4
AR         arvalid, arready, arid, araddr, arlen, arsize, arburst  ID 4, A 40
R          rvalid, rready, rid, rdata, rresp, rlast                D 256 / 128
=========  ======================================================  ============

The APB4 slave ports are ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``,
``i_apb_paddr`` (16 bits), ``i_apb_pwdata`` (32), ``i_apb_pstrb`` (4),
``i_apb_pprot`` (3, ignored), ``o_apb_prdata`` (32), ``o_apb_pready`` and
``o_apb_pslverr``. ``o_irq`` is a level interrupt, high while any enabled bit
of IRQ_STATUS is set. A write to IRQ_ENABLE acts on ``o_irq`` from the clock in
which PREADY is high.

Triangle stream
===============

Beat layout
-----------

Each beat of ``i_tri_tdata`` holds one triangle. The field layout is given in
the following table. Coordinates are unsigned 16.8 fixed point (units of 1/256
pixel) in raster space, with x to the right and y down, and depth is an
unsigned 24-bit normalized value (0 is 0.0 and 16,777,215 is 1.0).

==========  =====================================
Bits        Field
==========  =====================================
23:0        v0.x
47:24       v0.y
71:48       v0.z
95:72       v1.x
119:96      v1.y
143:120     v1.z
167:144     v2.x
191:168     v2.y
215:192     v2.z
223:216     State ID
255:224     Reserved, ignored
==========  =====================================

A frame's triangles form one packet, and TLAST marks its last beat. A beat
with TUSER[0] set carries no triangle and its data is ignored, so an empty
frame is a single beat with TUSER[0] and TLAST set. The stream is accepted
only while a frame is in its binning phase, so TREADY is low between frames.

Triangle numbering and malformed triangles
------------------------------------------

Every beat with TUSER[0] clear is a triangle and gets the next sequence number
of the frame, starting at 0. The sequence number is written into the
triangle's record and is how the shader and the reference model identify it.

A triangle is malformed when any x or y is 8192.0 or above (a raw value of
2^21 or more) or its state ID is 64 or above. A malformed triangle is dropped,
still takes its sequence number, and is counted (TRI_MALFORMED) and flagged
(ERR_STATUS.MALFORMED).

Orientation, culling and the sample box
---------------------------------------

The doubled signed area is computed from the vertices in stream order:

``A = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)``

with all values as raw integers. A triangle with ``A < 0`` winds
counter-clockwise on the screen and is front-facing. A triangle with ``A > 0``
is back-facing. A triangle with ``A = 0`` is culled. The render state's cull
bits cull front-facing (bit 0) and back-facing (bit 1) triangles.

Before anything else is computed, a triangle with ``A < 0`` has its vertices
v1 and v2 swapped, so that ``A > 0`` from here on. The front or back facing is
kept for the stencil test. All later formulas use the swapped order.

A triangle is also culled when its sample box holds no sample. The bounding
box ``[bx0, bx1] x [by0, by1]`` is the minimum and maximum of the vertex
coordinates. For each sample ``k`` with offset ``(sx_k, sy_k)`` (see Sample
pattern) it holds a sample when there is a pixel column ``px`` with
``0 <= px < W`` and ``bx0 <= 256*px + 16*sx_k <= bx1`` and a pixel row ``py``
with ``0 <= py < H`` and ``by0 <= 256*py + 16*sy_k <= by1``. The sample box is
empty when no ``k`` of the four holds a sample.

Culled triangles write no record and no entry and keep their sequence number.

Binning
=======

Edge functions
--------------

The three edges run from ``a`` to ``b`` over the pairs (v0, v1), (v1, v2) and
(v2, v0), after the swap. For a point ``(x, y)`` in units of 1/256 pixel:

``E(x, y) = (xb - xa) * (y - ya) - (yb - ya) * (x - xa)``

Every product is an exact integer (45 bits signed suffice). An edge is a top
edge when ``yb = ya`` and ``xb > xa``, and a left edge when ``yb < ya``. Its
bias is 0 for a top or left edge and 1 otherwise. A point is inside an edge
when ``E(x, y) - bias >= 0``, and inside the triangle when it is inside all
three edges. Shared edges therefore cover every sample exactly once.

Tile test
---------

The tile ``(tx, ty)`` covers pixels ``[T*tx, T*tx + T)`` by ``[T*ty, T*ty + T)``.
Its sample rectangle is spanned by the outermost sample positions of its
pixels that lie inside the render target:

* ``X0 = 256*T*tx + 48`` and ``X1 = 256*(min(T*tx + T, W) - 1) + 208``
* ``Y0 = 256*T*ty + 48`` and ``Y1 = 256*(min(T*ty + T, H) - 1) + 208``

A triangle that was not culled is listed in tile ``(tx, ty)`` when both hold:

1. the rectangles ``[bx0, bx1] x [by0, by1]`` and ``[X0, X1] x [Y0, Y1]``
   overlap (closed intervals);
2. for each edge, the rectangle corner that maximizes the edge function is
   inside the edge. The corner takes ``x = X1`` when ``yb < ya`` and ``X0``
   otherwise, and ``y = Y1`` when ``xb > xa`` and ``Y0`` otherwise.

Candidate tiles are those with ``0 <= tx < ceil(W/T)`` and
``0 <= ty < ceil(H/T)`` whose pixel range meets the bounding box.

Sample window
-------------

A triangle is windowed when its bounding box meets at most two tile columns
and two tile rows, that is

``floor(bx1 / (256*T)) - floor(bx0 / (256*T)) <= 1`` and
``floor(by1 / (256*T)) - floor(by0 / (256*T)) <= 1``.

Its window is the 4x4-pixel square ``[wx, wx + 3] x [wy, wy + 3]`` in pixel
coordinates. The window is centered on the tile boundary that the box
crosses, or starts at the box when it crosses none:

* ``wx = T*floor(bx1 / (256*T)) - 2`` when the box meets two tile columns,
  and ``wx = floor(bx0 / 256)`` otherwise;
* ``wy`` follows from ``by0`` and ``by1`` in the same way.

The piece of a candidate tile is its pixel range clipped to the render target
and to the pixel range of the box, ``[floor(bx0/256), floor(bx1/256)]`` by
``[floor(by0/256), floor(by1/256)]``. Its columns are ``[a0, a1]`` and its
rows ``[b0, b1]``. The window splits the piece into the five parts of the
following table, any of which may be empty.

====  ====================================  ====================================
Part  Columns                               Rows
====  ====================================  ====================================
1     ``[max(a0, wx), min(a1, wx + 3)]``    ``[max(b0, wy), min(b1, wy + 3)]``
2     ``[a0, a1]``                          ``[b0, min(b1, wy - 1)]``
3     ``[a0, a1]``                          ``[max(b0, wy + 4), b1]``
4     ``[a0, min(a1, wx - 1)]``             ``[max(b0, wy), min(b1, wy + 3)]``
5     ``[max(a0, wx + 4), a1]``             ``[max(b0, wy), min(b1, wy + 3)]``
====  ====================================  ====================================

A windowed triangle is listed in a candidate tile when it passes the tile test
and one of the following holds:

1. a sample of part 1 (the four samples of each of its pixels, at
   ``256*px + 16*sx_k`` and ``256*py + 16*sy_k``) is inside the triangle by
   the edge rule above;
2. one of parts 2 to 5 passes the part test below.

A candidate tile of a triangle that is not windowed is decided by the tile
test alone.

The part test uses the bounding box snapped inward to sample coordinates.
Every sample offset in x and in y is one of 48, 80, 176 and 208. ``sx0`` is
the smallest value of the form ``256*p + o``, with integer ``p`` and ``o`` one
of these four offsets, that is at least ``bx0``, and ``sx1`` is the largest
such value that is at most ``bx1``. ``sy0`` and ``sy1`` follow from ``by0``
and ``by1`` in the same way. A part with columns ``[c0, c1]`` and rows
``[r0, r1]`` has the rectangle

* ``x0 = max(256*c0 + 48, sx0)`` and ``x1 = min(256*c1 + 208, sx1)``
* ``y0 = max(256*r0 + 48, sy0)`` and ``y1 = min(256*r1 + 208, sy1)``

and passes when ``x0 <= x1``, ``y0 <= y1`` and, for each edge, the corner
chosen as in the tile test is inside the edge. The corner takes ``x = x1``
when ``yb < ya`` and ``x0`` otherwise, and ``y = y1`` when ``xb > xa`` and
``y0`` otherwise. An empty part never passes.

A covered sample lies in part 1 or in the rectangle of the part that holds its
pixel, and each edge function is largest over a rectangle at the chosen
corner. A tile in which the triangle covers a sample is therefore always
listed. A triangle whose box lies inside one 2x2-pixel window is listed in
exactly the tiles where it covers a sample, because parts 2 to 5 are then
empty. A box that meets at most two tile columns and rows has at most four
candidate tiles, so the window test never applies at group level.

Group level
-----------

A group is 4x4 tiles, group ``(gx, gy)`` holding tiles ``4*gx`` to ``4*gx + 3``.
A triangle whose candidate tiles number more than 8 is listed per group
instead of per tile. The group test is the tile test with the group's sample
rectangle (the group's pixels, clipped to the render target), and the
candidate groups are those that hold a tile of the render target and whose
pixel range meets the bounding box. A tile
has work in a pass when its own listed bit or its group's listed bit is set.

Order of entries
----------------

A triangle's entries are emitted in row-major order of their tiles (or
groups). Every list holds its entries in submission order. Within one pass,
entry values (record offsets) rise along every list, because records are
allocated in submission order.

Memory formats
==============

All addresses are byte addresses. The block uses little-endian byte order.

Heap
----

The heap is the region ``[HEAP_BASE, HEAP_BASE + HEAP_SIZE)``. It is divided
into 64-byte chunks, allocated upward from offset 0 by a bump pointer. The
pointer is reset at the start of every pass. The block never writes outside
the heap. The minimum heap size is 192 bytes (one record chunk and two list
chunks), the most that one accepted binner beat can need.

Each binner beat carries a triangle's record, up to two entries, or both. A
beat is refused, and the heap is exhausted, when the chunks allocated so far
in the pass, plus one for each entry of the beat, plus one when its record
starts a new record chunk, would exceed HEAP_SIZE/64. Up to two chunks can
therefore stay unused at the end of a pass.

A record chunk holds two 32-byte triangle records at offsets 0 and 32. A
record is the stream beat's bits 223:0 with the sequence number in bits
255:224. The first record of a pair allocates the chunk, and the second record
goes into the same chunk only if it is the next record written in the pass.

A list chunk holds fifteen 32-bit entries in words 0 to 14 and a link in
word 15. An entry is the record's heap offset divided by 32. The link is the
next chunk's heap offset divided by 64. Only the tail chunk of a list is
partly filled, and its link word is never read. Which chunk holds a given
record or list is not specified, so lists are checked by decoding them
through the headers.

Headers
-------

Each tile and each group has an 8-byte header at
``TILE_HDR_BASE + 8*(256*ty + tx)`` and ``GROUP_HDR_BASE + 8*(64*gy + gx)``.
The two tables therefore take 512 KiB and 32 KiB. The header layout is given
in the following table.

=======  ========  =================================================
Word     Bits      Field
=======  ========  =================================================
0        31:0      Head chunk (heap offset / 64)
1        27:0      Tail chunk (heap offset / 64)
1        31:28     Entries in the tail chunk, 1 to 15
=======  ========  =================================================

A header is valid only when its listed bit is set in the current pass. Other
headers hold stale data and are not read.

A list is followed from the head chunk through the links. A link that does
not point above the current chunk, or points above the tail, ends the list
and sets ERR_STATUS.LIST_CHAIN. A header whose fill count is zero, whose head
lies above its tail or whose tail lies past the heap end is treated the same
way. An entry that points past the heap end is treated as a failed record
read. Neither can occur unless a write of the list was dropped.

While binning, the block reads back the header of a list it wrote out
earlier in the pass before it appends to that list. A header read back with a
fill count of zero, a head above its tail or a tail not below the chunks
allocated so far in the pass is not appended to, and neither is a header
whose read failed. The list is started again in a new chunk, as at the first
entry of its tile or group, and its header is written again later in the
pass. The entries written before are lost, and no ERR_STATUS bit is set
beyond that of the failed access.

A list whose header write fails while binning is lost for the rest of the
pass in the same way, even when the older header left in memory still looks
consistent. The next entry of its tile or group starts the list again, and a
tile or group that receives no further entry in the pass is not listed. A
header write that fails when the lists are written out at the end of
binning leaves the older header in memory, and rendering follows it under
the rules above.

Color surface
-------------

Pixel ``(x, y)`` is the 32-bit word at ``COLOR_BASE + y*COLOR_STRIDE + 4*x``.
Only pixels inside the render target are written. The two color formats are
given in the following table.

=========  =======================================================
Format     Packing of the 32-bit pixel
=========  =======================================================
RGBA8      R bits 7:0, G 15:8, B 23:16, A 31:24
RGB10A2    R bits 9:0, G 19:10, B 29:20, A 31:30
=========  =======================================================

Tiled sample surfaces
---------------------

The depth-stencil surface (at DS_BASE) and the color spill surface (at
SPILL_BASE) hold per-sample data tile by tile. Tile ``(tx, ty)`` starts at
``BASE + (ty*ceil(W/T) + tx) * 16*T*T`` bytes. Inside a tile, the 32-bit word
of sample ``s`` of pixel ``(px, py)`` (tile-local) is at word index
``16*(qy*T/2 + qx) + 4*p + s``, where ``qx = px/2``, ``qy = py/2`` and
``p = 2*(py mod 2) + (px mod 2)``. A depth-stencil word holds the depth in
bits 23:0 and the stencil in bits 31:24. A spill word holds the sample's color
packed as in the color surface. Every sample of a stored tile is written,
including samples of border tiles outside the render target, which hold the
clear values (or the values reloaded for them).

Rasterization
=============

Sample pattern
--------------

Each pixel has four samples. Their offsets from the pixel's top-left corner,
in sixteenths of a pixel, are given in the following table.

======  ======  ======
Sample  x / 16  y / 16
======  ======  ======
S0      5       3
S1      13      5
S2      3       11
S3      11      13
======  ======  ======

Sample ``k`` of pixel ``(x, y)`` lies at ``(256*x + 16*sx_k, 256*y + 16*sy_k)``.

Coverage
--------

Sample ``k`` of pixel ``(x, y)`` is covered by a triangle when the pixel is
inside the render target (``x < W``, ``y < H``) and the sample point is inside
the triangle by the edge rule of Binning. Coverage does not depend on the
tile, the binning level or the order of evaluation.

A quad is the 2x2 pixels ``(2*qx + i, 2*qy + j)``. Its 16-bit coverage mask
has bit ``4*p + k`` for sample ``k`` of pixel ``p = 2*j + i``.

Depth plane
-----------

Depth is interpolated from a plane built once per triangle. With the swapped
vertex order, differences ``dx1 = x1 - x0``, ``dy1 = y1 - y0``, ``dx2``,
``dy2``, ``dz1 = z1 - z0`` and ``dz2 = z2 - z0`` (signed), and the area ``A``:

* ``Nx = dz1*dy2 - dz2*dy1`` and ``Ny = dz2*dx1 - dz1*dx2``.

The reciprocal of ``A`` is formed as follows, with every operation on exact
integers and ``>>`` a right shift that rounds toward minus infinity.

1. ``e`` is the bit position of the leading one of ``A`` (0 to 42).
2. ``M = A >> (e - 23)`` when ``e >= 23``, else ``M = A << (23 - e)``, so
   ``2^23 <= M < 2^24``.
3. ``i = (M >> 17) mod 64``, and the seed is ``R = floor(2^31 / (129 + 2*i))``.
4. Two Newton-Raphson steps, each ``T = (M*R) >> 23`` then
   ``R = (R * (2^25 - T)) >> 24``.
5. ``R = min(R, 2^24)``.

The gradients, in depth units per 1/256 pixel with 16 fractional bits, are
``Gx = sat((Nx*R) >> (e + 8))`` and ``Gy = sat((Ny*R) >> (e + 8))``, where
``sat`` clamps to ``[-(2^36 - 1), 2^36 - 1]``.

For a tile with origin ``(OX, OY) = (256*T*tx, 256*T*ty)``:

``Zo = z0*2^16 + Gx*(OX - x0) + Gy*(OY - y0)``

and sample ``k`` of tile-local pixel ``(px, py)``, at tile-local sixteenths
``u = 16*px + sx_k`` and ``v = 16*py + sy_k``, has depth

``z = clamp((Zo + 16*(Gx*u + Gy*v) + 2^15) >> 16, zmin, zmax)``

where ``zmin`` and ``zmax`` are the smallest and largest vertex depths. The
sum is exact (64 bits signed suffice), so any order of evaluation gives the
same value.

Depth and stencil
=================

Tile buffers hold depth (24 bits) and stencil (8 bits) per sample. At the
start of a tile every sample holds CLEAR_DS, unless the tile is reloaded (see
Partial render).

Each covered sample is processed in this order. When stencil is enabled, the
stencil test is ``(ref & compare_mask) FUNC (stored & compare_mask)``. A fail
applies the fail operation and kills the sample. Otherwise, when depth test is
enabled, the depth test is ``z FUNC stored_z``. A fail applies the depth-fail
operation and kills the sample. A pass applies the pass operation and, when
depth test and depth write are both enabled, writes ``z``. When stencil is
disabled the stencil is never changed. When depth test is disabled the depth
test passes and depth is never written. The stencil state of the front or back
face is used by the triangle's facing.

The functions are NEVER, LESS, EQUAL, LEQUAL, GREATER, NOTEQUAL, GEQUAL and
ALWAYS (codes 0 to 7), with the left operand as written above. The stencil
operations are given in the following table, where ``s`` is the stored
stencil. The result is written through the write mask:
``new = (s & ~write_mask) | (op(s) & write_mask)``.

====  ==========  ===========================
Code  Operation   Result
====  ==========  ===========================
0     KEEP        ``s``
1     ZERO        0
2     REPLACE     ``ref``
3     INCR        ``min(s + 1, 255)``
4     DECR        ``max(s - 1, 0)``
5     INVERT      ``~s``
6     INCR_WRAP   ``(s + 1) mod 256``
7     DECR_WRAP   ``(s - 1) mod 256``
====  ==========  ===========================

Early and late test
-------------------

A quad is tested late, after the shader returns, when its render state has
``shader_writes_depth``, or has ``shader_may_discard`` while depth writes
(depth test and depth write enabled) or stencil are enabled. Other quads are
tested early, before the shader, unless a late quad is still in flight in the
same 8x8 block of the tile, in which case they are tested late as well. The
choice never changes the result. A late-tested pixel uses the shader's depth
for all four samples when ``shader_writes_depth`` is set, else the
interpolated depth. A pixel that the shader discards is not tested, changes no
depth, stencil or color, and its quad still retires in order. A shader that
returns discard for an early-tested quad only suppresses the blend.

Only samples that pass both tests reach the blender. The shader request of
an early-tested quad carries its surviving coverage, and that of a late-tested
quad its rasterized coverage. A quad whose early
coverage is empty is not sent to the shader.

Shader interface
================

The shader cluster is modeled as a valid-ready request and response per lane.
A request is sent for every quad that may have visible samples. Its fields are
given in the following table.

=========  ========  ==================================================
Bits       Field     Description
=========  ========  ==================================================
7:0        tag       In-flight tag; in the large build bit 0 is the lane
15:8       state_id  Render state of the triangle
28:16      x         Pixel x of the quad's top-left pixel
41:29      y         Pixel y of the quad's top-left pixel
57:42      cov       Sample coverage (bit ``4*p + k``)
89:58      rec_off   Triangle record's heap offset / 32
=========  ========  ==================================================

A response returns on the lane its request used, carries the request's tag,
and is accepted whenever ``o_shd_rsp_ready`` is high (high out of reset). At
most one response per tag is outstanding. Its fields are given in the
following table. Pixel ``p`` is as in Coverage, channel ``c`` is R, G, B, A
for 0 to 3, and colors are 16-bit unsigned normalized.

===========  ==========  ==============================================
Bits         Field       Description
===========  ==========  ==============================================
7:0          tag         Tag of the request
263:8        color       ``color[p][c]`` at bit ``8 + 16*(4*p + c)``
359:264      depth       Depth of pixel ``p`` at bit ``264 + 24*p``
363:360      discard     Pixel ``p`` discarded when bit ``360 + p`` is set
===========  ==========  ==============================================

The depth field is used only when the state has ``shader_writes_depth``, and
the discard field only when it has ``shader_may_discard``. A
response whose tag is not in flight, or that arrives on another lane than its
request, is ignored and flags ERR_STATUS.SHADER_RSP. Responses may return in
any order.

Blend and resolve
=================

Color is stored per sample in the render target's format. Channel width
``n`` is 8 for every channel of RGBA8, and 10 for R, G and B and 2 for A of
RGB10A2, and ``max = 2^n - 1``.

Conversions
-----------

A 16-bit shader or constant channel ``c`` becomes ``(c*max + 2^15) >> 16``.
Where an RGB channel needs an alpha value (the alpha factors), the alpha is
taken at the RGB width: the source and constant alpha are converted from 16
bits to ``n_rgb``, and a 2-bit destination alpha ``a`` becomes ``341*a``.

Blend equations
---------------

With blending disabled the result is the source. With blending enabled the
RGB channels use ``eq_rgb``, ``src_rgb`` and ``dst_rgb``, and alpha uses
``eq_alpha``, ``src_alpha`` and ``dst_alpha``. The product of a value ``a``
and a factor ``f`` of ``n`` bits is ``mul(a, f) = (t + (t >> n)) >> n`` with
``t = a*f + 2^(n-1)``. The equations are given in the following table, with
source ``s``, destination ``d`` and factors ``fs`` and ``fd``.

====  ================  ==========================================
Code  Equation          Result
====  ================  ==========================================
0     ADD               ``min(mul(s, fs) + mul(d, fd), max)``
1     SUBTRACT          ``max(mul(s, fs) - mul(d, fd), 0)``
2     REVERSE_SUBTRACT  ``max(mul(d, fd) - mul(s, fs), 0)``
3     MIN               ``min(s, d)``
4     MAX               ``max(s, d)``
====  ================  ==========================================

Equation codes 5 to 7 act as ADD. The factors are given in the following
table, and factor code 15 acts as ZERO. ``As``, ``Ad`` and ``Ac`` are
the source, destination and constant alpha and ``C`` the constant color, at
the width of the channel being blended.

====  ==============================  ====================  ================
Code  Factor                          RGB                   Alpha
====  ==============================  ====================  ================
0     ZERO                            0                     0
1     ONE                             max                   max
2     SRC_COLOR                       s                     As
3     ONE_MINUS_SRC_COLOR             max - s               max - As
4     DST_COLOR                       d                     Ad
5     ONE_MINUS_DST_COLOR             max - d               max - Ad
6     SRC_ALPHA                       As                    As
7     ONE_MINUS_SRC_ALPHA             max - As              max - As
8     DST_ALPHA                       Ad                    Ad
9     ONE_MINUS_DST_ALPHA             max - Ad              max - Ad
10    CONSTANT_COLOR                  C                     Ac
11    ONE_MINUS_CONSTANT_COLOR        max - C               max - Ac
12    CONSTANT_ALPHA                  Ac                    Ac
13    ONE_MINUS_CONSTANT_ALPHA        max - Ac              max - Ac
14    SRC_ALPHA_SATURATE              min(As, max - Ad)     max
====  ==============================  ====================  ================

The result is written to every covered sample of every pixel that was not
discarded, through the color write mask (a channel whose mask bit is clear
keeps its old value).

Resolve
-------

At the end of the final pass every pixel inside the render target is written
to the color surface as the box filter of its four samples, per channel
``(c0 + c1 + c2 + c3 + 2) >> 2`` at the channel's width.

The color of a resolved tile is written in bursts that each cover whole bus
beats (8 pixels in the large build, 4 in the small one) of one pixel row of
the tile. A row usually leaves as one burst, clipped to the last beat that
holds a pixel inside the render target, and may leave as several shorter
bursts. Every pixel of the tile inside the render target is written exactly
once, and WSTRB is low for pixels outside it. A clear-only tile is written
one whole tile row per burst, with WSTRB low outside the render target. A
row that crosses a 4 KiB boundary is written as two bursts split at the
boundary. Rows of a tile below the render target are not written.

Frames and passes
=================

Frame flow
----------

Software writes a descriptor and the render states to the staging registers
and writes FRAME_PUSH. The push captures the descriptor and all 64 render
states into the next queue slot, so later writes to the staging registers
never affect a pushed frame. The queue holds four frames including the active
one. PREADY is held low while the push copies the render states. A push to a
full queue (QUEUE_LEVEL 4) or of an invalid descriptor is refused with
PSLVERR. It sets ERR_STATUS.PUSH and IRQ_STATUS.ERROR and changes nothing
else.

The frame at the head of the queue becomes active when the previous frame is
done. It bins its packet, renders, and is done when every tile has been
written back and every write response has returned. No AXI transaction of
the frame is outstanding then. When a frame is done, IRQ_STATUS.FRAME_DONE is
set, FRAMES_DONE increments and QUEUE_LEVEL falls by one, all in the same
clock, so no register read sees one of these changes without the others.

Passes
------

Binning stops when the packet ends or when the heap is exhausted. The pass
then renders. A partial pass renders only tiles with work in the pass and
spills them. The final pass visits every tile of the render target. A tile
with no work that was never spilled in the frame is written with CLEAR_COLOR,
and its depth-stencil is written with CLEAR_DS when STORE_DS is set.

Partial render
--------------

At the end of a tile in a partial pass, the tile's per-sample depth-stencil is
written to the depth-stencil surface and its per-sample color to the spill
surface, and the tile is marked spilled. When a spilled tile starts in a later
pass, its samples are reloaded from the two surfaces instead of cleared. A
reload is never issued before the spill of that tile was acknowledged. After
the partial pass the heap and listed bitmaps are reset and binning resumes
with the triangle whose entry was refused, its record written again. The
image, depth and stencil are identical to a render without exhaustion.

At the end of a tile in the final pass the tile is resolved to the color
surface and, when STORE_DS is set, its depth-stencil is stored.

Ordering and shared resources
=============================

The outcome where two requests meet is given in the following table. A
read covers whole bus beats, and only the bytes whose data the block uses are
protected from outstanding writes. A header refill, for example, may read a
beat while the neighboring header in that beat is being written.

===============================================  ===================================================
Meeting                                          Outcome
===============================================  ===================================================
Two quads on one sample                          As if processed in submission order
Quads of one triangle                            Never overlap
Shader responses                                 Any order, on the request's lane
Two writes to one byte                           Never outstanding together
A read of used bytes with a write outstanding    Never issued
Writes to different tiles or surfaces            Order is free
Color writes of two resolved tiles               Order is free; bursts of both may interleave
Color writes of a clear-only and resolved tile   Order is free; bursts of both may interleave
Depth-stencil store and color writes of a tile   Order is free; all complete before the pass ends
Reads of lists and records                       Order is free; data is used in submission order
Two frames                                       Strictly one after the other
APB push while a frame runs                      Captured into the queue; the running frame is not affected
===============================================  ===================================================

AXI4 usage
==========

Each client has its own ID and a reserve of outstanding reads and writes,
given in the following table.

==  ================  ===================================================  =======  ========
ID  Client            Traffic                                              Read     Write
                                                                           reserve  reserve
==  ================  ===================================================  =======  ========
0   List manager      Record, entry, link and header writes; header reads  8        8
1   Tile scheduler    Header, chunk and record reads                       16       0
2   Writeback         Color, spill and depth-stencil writes; reloads       8        8
==  ================  ===================================================  =======  ========

Every burst is INCR with AxSIZE equal to the bus width and an address aligned
to the bus width, holds at most 16 beats and never crosses a 4 KiB boundary.
The block has at most 64 reads and 32 writes outstanding. The arbiter lets
one client use all of them while the other clients do not request, but the
tile scheduler and a reload each keep at most 32 reads outstanding. A
requesting client with fewer reads (or writes) outstanding than its reserve
may take any free one. The rest of its reserve is held back while it
requests, so a client at or above its own reserve is granted an address only
while more are free than the requesting clients lack of their reserves. A
client that does not request holds nothing back. Addresses are granted round
robin among the clients allowed to issue, so while a client below its reserve
requests, at most two addresses go to other clients before its own. RREADY
and BREADY are high whenever the block is out of reset. Write data is sent in
the order of the write addresses and never before its address. Partial writes
use WSTRB. An SLVERR or DECERR response sets ERR_STATUS.AXI_READ or AXI_WRITE
and the frame still completes: a failed list or record read ends that list, a
failed reload read leaves the samples that it carried at CLEAR_COLOR or
CLEAR_DS, and a failed write is dropped.

Registers
=========

The register map is given in the following table. Addresses are byte offsets
on the APB bus. Reads of write-only fields return 0.

======  =================  ======  ===========================================
Offset  Name               Access  Description
======  =================  ======  ===========================================
0x000   ID                 RO      0x4859_5442
0x004   VERSION            RO      [7:0] minor, [15:8] major, [16] small build,
                                   [31:24] tile size in pixels
0x008   CTRL               RW      [0] COUNTER_CLEAR (write 1, reads 0),
                                   [1] COUNTER_FREEZE
0x00C   STATUS             RO      [0] BUSY, [3:1] PHASE, [6:4] QUEUE_LEVEL,
                                   [7] PARTIAL
0x010   IRQ_STATUS         W1C     [0] FRAME_DONE, [1] ERROR
0x014   IRQ_ENABLE         RW      Same bits as IRQ_STATUS
0x018   ERR_STATUS         W1C     [0] AXI_READ, [1] AXI_WRITE, [2] LIST_CHAIN,
                                   [3] SHADER_RSP, [4] MALFORMED, [5] PUSH
0x01C   FRAME_PUSH         WO      Write with bit 0 set to push the staged frame
0x020   FRAMES_DONE        RO      Frames completed since reset
0x040   RT_SIZE            RW      [13:0] width W, [29:16] height H
0x044   FORMAT             RW      [0] RGB10A2, [1] STORE_DS
0x048   COLOR_BASE_LO      RW      Address bits 31:0
0x04C   COLOR_BASE_HI      RW      [7:0] address bits 39:32
0x050   COLOR_STRIDE       RW      Bytes between rows
0x054   DS_BASE_LO         RW      Address bits 31:0
0x058   DS_BASE_HI         RW      [7:0] address bits 39:32
0x05C   SPILL_BASE_LO      RW      Address bits 31:0
0x060   SPILL_BASE_HI      RW      [7:0] address bits 39:32
0x064   HEAP_BASE_LO       RW      Address bits 31:0
0x068   HEAP_BASE_HI       RW      [7:0] address bits 39:32
0x06C   HEAP_SIZE          RW      Bytes
0x070   TILE_HDR_BASE_LO   RW      Address bits 31:0
0x074   TILE_HDR_BASE_HI   RW      [7:0] address bits 39:32
0x078   GROUP_HDR_BASE_LO  RW      Address bits 31:0
0x07C   GROUP_HDR_BASE_HI  RW      [7:0] address bits 39:32
0x080   CLEAR_COLOR        RW      Packed in the target format
0x084   CLEAR_DS           RW      [23:0] depth, [31:24] stencil
0x100   Counters           RO      See Performance counters
0x1000  STATE              RW      Render state ``s`` word ``w`` at
                                   ``0x1000 + 32*s + 4*w``
======  =================  ======  ===========================================

All RW registers reset to 0. Bits that the map does not name read 0 and
ignore writes, except the reserved bits of the render state words, which
read as written.

A descriptor is valid when W and H are 1 to the build's maximum,
COLOR_BASE, DS_BASE, SPILL_BASE, HEAP_BASE, TILE_HDR_BASE and GROUP_HDR_BASE
are multiples of 64, COLOR_STRIDE is a multiple of 64 and at least ``4*W``,
and HEAP_SIZE is a multiple of 64 and at least 192.

A push leaves the staging registers (descriptor and render states) as they
were, so the next frame needs only the words that change. Reads of them
return the staged values, never those of a queued or active frame.

APB access
----------

Accesses follow APB4. PPROT is ignored, and so is PSTRB on reads. A write
changes only the bytes whose PSTRB bit is set. The actions of COUNTER_CLEAR,
of the W1C bits of IRQ_STATUS and ERR_STATUS and of bit 0 of FRAME_PUSH take
place only when PSTRB[0] is set. A write with PSTRB of 0 to a writable
register completes without PSLVERR and changes nothing. A write to
FRAME_PUSH with bit 0 or PSTRB[0] clear is not a push, and it completes
without PSLVERR in one wait state whatever the queue level and the staged
descriptor.

No register is mapped at 0x024 to 0x03C, 0x088 to 0x0FC, 0x190 to 0xFFC, or
0x1800 and above. The accesses that complete with PSLVERR are given in the
following table. They return PRDATA of 0 and change no register other than
those named. The first three cases do not depend on PSTRB.

====================================================  ====================
Access                                                Other effect
====================================================  ====================
Any access at an address that is not a multiple of 4  None
Any access at an unmapped address                     None
Write to a read-only register                         None
Refused push (see Frame flow)                         ERR_STATUS.PUSH and
                                                      IRQ_STATUS.ERROR set
====================================================  ====================

Every access holds PREADY low for a fixed number of clocks of its access
phase, which does not depend on the frames in progress. The wait states are
given in the following table.

=======================================================  ===========
Access                                                   Wait states
=======================================================  ===========
Accepted push                                            68
Read of a render state word                              3
Write of a render state word                             4
Every other access, including those with PSLVERR         1
=======================================================  ===========

Identification
--------------

The values of ID and VERSION in this release are given in the following
table. Bits 23:17 of VERSION read 0.

=============================  ============  ============
Field                          Large         Small
=============================  ============  ============
ID                             0x4859_5442   0x4859_5442
VERSION [7:0], minor           0             0
VERSION [15:8], major          1             1
VERSION [16], small build      0             1
VERSION [31:24], tile size     32            16
VERSION, whole word            0x2000_0100   0x1001_0100
=============================  ============  ============

Status
------

The STATUS fields are given in the following table.

===========  ====  ==========================================================
Field        Bits  Value
===========  ====  ==========================================================
BUSY         0     1 while QUEUE_LEVEL is not 0
PHASE        3:1   Phase of the active frame, 0 while no frame is active
QUEUE_LEVEL  6:4   Frames accepted and not yet done, the active one included
PARTIAL      7     The active or last frame has begun rendering a partial pass
===========  ====  ==========================================================

QUEUE_LEVEL rises by one as an accepted push completes and falls by one when
a frame is done, so it ranges from 0 to 4. BUSY is therefore 1 from the
completion of an accepted push until the last queued frame is done. It covers
the load, heap resets, passes and AXI traffic of every queued frame, because
a frame is done only after its last write response. With no further push, a
STATUS read after the last queued frame is done returns 0 apart from PARTIAL.

The phases are given in the following table. A frame is active from the
start of its load to the end of its final pass, that is, in phases 1 to 5.
PHASE never reads 6 or 7.

=====  ===========  =========================================================
PHASE  Name         Activity
=====  ===========  =========================================================
0      Idle         No frame active
1      Load         Descriptor and render states of the head frame made active
2      Binning      Stream accepted and triangles binned
3      Flush        Cached list headers written out
4      Rendering    Tiles of the pass rendered, then resolved or spilled
5      Heap reset   Heap pointer and listed bitmaps reset for the next binning
=====  ===========  =========================================================

Every pass of a frame is a heap reset, binning, flush and rendering, so a
frame with ``n`` partial renders takes ``n + 1`` passes, the last of them
final. The phase sequences are given in the following table.

=====================  ==================================================
Frame                  PHASE values in order
=====================  ==================================================
Single pass            1, 5, 2, 3, 4, 0
One partial render     1, 5, 2, 3, 4, 5, 2, 3, 4, 0
``n`` partial renders  1, then 5, 2, 3, 4 repeated ``n + 1`` times, then 0
=====================  ==================================================

Reads see the phases in this order, but a phase shorter than the time
between two reads can be missed. When another frame is queued, phase 0
lasts exactly one clock, so reads usually see rendering followed by load.
Binning can last as little as one or two clocks (for example for an empty
packet, or when binning resumes with only the last triangle of the packet
left), and no lower bound is given for rendering. Load, heap reset and
flush each last at least 64 clocks.

PARTIAL is cleared when a frame starts its load and set when the frame's
first partial pass starts rendering (its first phase 4 that is followed by
phase 5). It stays set through the remaining passes, the final one included,
and after the frame is done until the next load starts. A frame that renders
in one pass therefore never reads PARTIAL as 1, and after the last queued
frame is done PARTIAL tells whether that frame had a partial render. PARTIAL
is 0 after reset.

Interrupts and errors
---------------------

IRQ_STATUS and ERR_STATUS bits are set by events and cleared by writing 1.
An event that coincides with the write that clears its bit leaves the bit
set, so no event is lost. IRQ_STATUS.FRAME_DONE is set when a frame is done.
IRQ_STATUS.ERROR is set by every event that sets an ERR_STATUS bit, also when
that bit is already set. The two registers are cleared separately, and
clearing one leaves the other as it is. IRQ_ENABLE masks only ``o_irq``, and
IRQ_STATUS bits are set whatever its value.

Render state words
------------------

Each render state is eight 32-bit words, laid out as in the following table.
Unlisted bits are reserved and read as written.

====  ======  =========================================================
Word  Bits    Field
====  ======  =========================================================
0     0       depth_test
0     3:1     depth_func
0     4       depth_write
0     5       stencil_en
0     7:6     cull (bit 6 front, bit 7 back)
0     8       shader_writes_depth
0     9       shader_may_discard
0     15:12   color_mask (R, G, B, A from bit 12)
1     0       blend_en
1     3:1     eq_rgb
1     6:4     eq_alpha
1     11:8    src_rgb
1     15:12   dst_rgb
1     19:16   src_alpha
1     23:20   dst_alpha
2     2:0     front func
2     5:3     front fail operation
2     8:6     front depth-fail operation
2     11:9    front pass operation
2     23:16   front ref
3     7:0     front compare_mask
3     15:8    front write_mask
4     (as 2)  back func, operations and ref
5     (as 3)  back masks
6     15:0    constant R
6     31:16   constant G
7     15:0    constant B
7     31:16   constant A
====  ======  =========================================================

Performance counters
--------------------

Every counter is 64 bits, as a LO word at the offset below and a HI word at
offset + 4. The counters are given in the following table.

======  ====================================================================
Offset  Counts
======  ====================================================================
0x100   Clocks with a frame active (PHASE 1 to 5)
0x108   Triangles received
0x110   Triangles culled
0x118   Triangles malformed
0x120   Tile entries written
0x128   Group entries written
0x130   Tile work items whose triangle covered no sample. A tile entry gives
        one work item, and a group entry one for each tile of the group that
        lies in the render target.
0x138   Blocks rejected by the coarse depth test
0x140   Quads with a covered sample, those of blocks rejected by the coarse
        depth test included
0x148   Quads killed by the early test
0x150   Quads issued to the shader
0x158   Shader responses with any discard bit set, of render states with
        shader_may_discard
0x160   Quads issued to the shader, counted as they retire
0x168   Tiles rendered: every tile of the final pass, clear-only tiles
        included, and every tile with work in a partial pass
0x170   Partial renders
0x178   AXI read beats
0x180   AXI write beats
0x188   Clocks with a shader request stalled
======  ====================================================================

A LO read returns bits 31:0 of its counter and captures bits 63:32 into one
capture register shared by all counters. A HI read returns that register, so
a LO read followed by the HI read of the same counter gives one consistent
value. The capture register is 0 after reset and changes only on LO reads.

A write to CTRL with PSTRB[0] set loads COUNTER_FREEZE from bit 1 and, when
bit 0 is set, zeroes every counter. A write of 1 therefore also clears
COUNTER_FREEZE. While COUNTER_FREEZE is 1 every counter holds its value, and
events of that time are never counted. A clear discards the events counted
before it. Either change takes effect at one point during the write. An
event is counted when the unit that detects it reports it, which can be a
few clocks after the related transfer at a port, so an event near the write
can fall on either side of that point, but never on both. Every counted
event belongs to a frame, and the counts of a frame are final once a read of
STATUS, IRQ_STATUS or FRAMES_DONE has shown the frame done. With no further
frame queued, reads, clears and freezes made after that act on exact counts.

FRAMES_DONE is not a performance counter. It counts every frame done since
reset, wraps at 2^32, and neither COUNTER_CLEAR nor COUNTER_FREEZE affects it.

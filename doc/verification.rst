=====================================
Hylia-TBR Verification
=====================================

.. sectnum::

Hylia-TBR is verified against one transaction-level C++ reference model
(``dv/ref``), written from the interface specification. The top-level
Verilator testbench (``dv/tb``) drives the stream, APB, AXI and shader ports
with models that check their own protocol rules, and compares the final
image, the stored depth and stencil, the per-tile lists and the registers with
the model. The quad ordering unit, the list manager, the binner and the RAM
wrappers also have testbenches of their own. Every simulation build runs with
assertions on and from random initial state.

Test targets
============

The targets that CI runs are listed in the following table.

======================  ==========================================================
Target                  Contents
======================  ==========================================================
``test-ref``            Model self-test, including a brute-force check of the
                        binning rule against every sample of every candidate tile
``test-ram``            RAM wrappers against plain arrays under random traffic
``test-binner``         Binner against the model's tile lists, with and without
                        backpressure, and its rate by triangle shape
``test-list-manager``   List manager against the model's lists, small caches,
                        header refills beside outstanding writes, write errors
``test-quad-order``     Ordering unit under random return order, discard and
                        shader depth, against the model's per-pixel order
``test-top``            ``dv/tests/cases/top.list`` and ``review.list`` in both
                        builds
``measure``             The target figures of the README
``coverage``            Line, branch and cover point coverage, section 3
``formal``              SymbiYosys proofs, section 2
``mutants``             Planted faults, described in the mutation document
======================  ==========================================================

Runs listed in ``dv/tests/cases/known_large.list`` and ``known_small.list``
are run and reported by ``make test-top`` without failing it. Both lists are
empty.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` at once. Each
proof reads one unit under a wrapper that keeps shadow state of the
transactions in flight and states the unit's input rules as assumptions.
The units take their sizes (tags, tile buffers, lanes) from the build
package, so the proofs run on the small build at full size and restrict the
inputs instead. A bounded proof holds for every input sequence of its depth
in clocks, reset included. A proof that times out fails the target.

Restrictions
------------

The inputs are restricted as follows, and what they leave out is not proven.

* AXI arbiter. The memory answers only outstanding reads and writes, with
  the three client IDs, and reset is applied only at the start.
* Quad ordering. One lane (the small build), one tile in tile buffer 0
  without reload or end token, the first two quad positions on each side,
  and at most four quads between acceptance and retirement. The blender
  retires quads one at a time in pick order. The progress bounds assume a
  shader that always accepts and a blender that retires in the next clock.
  The second lane of the large build, tile ends and buffer turns are left
  out.
* List manager. Four sets of one way, a heap of eight chunks, tile and group
  lists at x 0 to 3 and y 0 to 1, and OKAY responses. The list map clears
  512 words one per clock on each pass reset, so the proof cuts the map's
  outputs free and constrains them to the map's rule (a key is listed once
  its list was started in this pass). The map itself is not proven.

Reach
-----

The reach of the bounded proofs is measured by ``make formal-reach`` with
cover statements at the proof depths. Within 12 clocks the quad ordering
proof reaches two quads that share a pixel (step 7), a pick (step 10) and a
pick after two quads came to share a pixel (step 10). The list manager proof
reaches a record (step 5), a list chunk (step 7) and exhaustion (step 10), but
no write into a list chunk and no flush. Its link and flush properties
therefore hold only because their case does not occur within the depth, and
``make formal-reach`` fails on these two covers.

Simulation forms
----------------

Each proven property is also a concurrent assertion at the end of the unit,
which every simulation build runs: ``hy_axi_arbiter.sv`` (pools, quotas,
RREADY, read beats only to a client with reads open), ``hy_quad_order.sv`` (a
tag goes out only when free, a pick only of a returned quad with no wait bit,
a retirement only of a live quad, a ready quad waits at most four clocks in
which the late port is ready) and ``hy_list_manager.sv`` (the bump pointer
only rises within a pass and stays in the heap, a link names a chunk handed
out with it, a flush ends with nothing queued or in flight). The request
bound of the quad ordering proof has no simulation form.

Coverage
========

``make coverage`` builds the top-level testbench a second time per build with
line, branch and user coverage (``build/cov_large``, ``build/cov_small``),
runs ``review.list`` and ``top.list`` on it, and computes the figures with
``verilator_coverage`` from the merged counts. The target fails below 90% of
lines or of branches in either build, on a run that fails or writes no
counts, and on a cover point that is never hit and is not listed in
``dv/coverage/known_cover.list``.

The exclusions and their reasons are in ``dv/coverage/exclusions``. They are
Verilator's own library code pulled in by the covergroups, property
declaration lines, which never execute, and case arms of functions that end
in ``return``, which Verilator does not count even when they run.

The test plan's cover points are cover properties and covergroups in
``dv/coverage/hy_cover_points.sv``, bound into the units. The report prints
each with its count. The depth and stencil state is sampled at the early
test only. The largest holes in line coverage are the RAM wrappers, the
rotating pickers of ``hy_quad_order_pick.sv`` and the free lists of
``hy_quad_order_reserve.sv``.

=====================================
Hylia-TBR Verification
=====================================

.. sectnum::

Hylia-TBR is checked against one transaction-level C++ reference model
(``dv/ref``), written from the interface specification. The top-level
Verilator testbench (``dv/tb``) drives the stream, APB, AXI and shader ports
with models that check their own protocol rules, and compares the final
image, the stored depth and stencil, the per-tile lists and the registers with
the model. Some cases also compare the coverage of every shader request, and
the spill and depth-stencil surfaces after partial renders, with the model.
The quad ordering unit, the list manager, the binner, the blend lane and the
RAM wrappers also have testbenches of their own. Every simulation build runs
from random initial state, and every one runs with assertions on except the
fault builds of ``test-quad-order``, which leave the RTL assertions out so
that the testbench's own checks must catch the fault.

Test targets
============

The targets that CI runs are listed in the following table.

======================  ==========================================================
Target                  Contents
======================  ==========================================================
``test-ref``            Model self-test, including a brute-force check of the
                        binning rule against every sample of every candidate tile
``test-ram``            RAM wrappers against plain arrays under random traffic
``test-binner``         Binner against lists computed from the binning rule with
                        the model's edge and sample functions, with and
                        without backpressure, every covered tile listed, and
                        its rate by triangle shape
``test-list-manager``   List manager against the model's lists, small caches,
                        header refills beside outstanding writes, write errors,
                        and slang elaboration of a range of cache sizes
``test-blend``          Blend lane against the model sample by sample, random
                        quads in both formats with every factor and equation
``test-quad-order``     Ordering unit under random return order, discard and
                        shader depth, against the model's per-pixel order, and
                        two fault builds of the link stage, each of which must
                        fail
``test-top``            Bus models against their own masters, then
                        ``dv/tests/cases/top.list`` and ``review.list`` in both
                        builds
``measure``             ``dv/tests/cases/measure.list`` in both builds, which
                        gives the target figures of the README and fails on a
                        missed target
``coverage``            Line, branch and cover point coverage, section 3
``formal``              SymbiYosys proofs, section 2
``mutants``             Planted faults, described in the mutation document
======================  ==========================================================

Runs listed in ``dv/tests/cases/known_large.list`` and ``known_small.list``
are run and reported by ``make test-top`` without failing it. Each entry is
also a known issue of the README. ``make test-quad-order-reduced`` runs the ordering testbench at the
tag count of the quad ordering core's layout blocks, without the rate check,
and is not part of CI.

The top-level cases of ``top.list`` fall into the groups given in the
following table. Each case is a test name and a seed.

=====================  ======================================================
Group                  Contents
=====================  ======================================================
Functional             Empty and one-triangle frames, meshes, degenerate
                       triangles, borders, depth and stencil, both color
                       formats, write masks, overdraw, shader depth,
                       group-level lists, exhaustion and reload, depth-stencil
                       store, two frames, backpressure, registers, counters
Random                 ``random``, ``random_edges`` and ``random_large`` on
                       several seeds each
Ordering               ``order_*``, the counterexamples of the protocol models
                       and the ordering corner cases
Errors and resets      Resets under traffic, AXI, shader and APB errors,
                       malformed triangles, stray shader responses
Rules                  ``rule_*``, rules of the interface specification at the
                       ports: reset values, register bits and APB access,
                       status and interrupts, counter control, blend and cull
                       codes, shader fields and request coverage, AXI errors,
                       partial renders and spill surfaces, resolve writes and
                       client reads, stream phases, reset with frames queued,
                       counters across passes
Directed               ``directed_*``, written for planted faults that survived
                       (mutation document)
=====================  ======================================================

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` at once. Each
proof reads one unit under a wrapper that keeps shadow state of the
transactions in flight and states the unit's input rules as assumptions.
The units take their sizes (tags, tile buffers, lanes) from the build
package, so the proofs run on the small build at full size and restrict the
inputs instead. The list manager proof also sets a smaller cache and shorter
list chunks through the unit's parameters. A bounded proof holds for every
input sequence of its depth in clocks, reset included. A proof that times
out fails the target.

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
* List manager. Two sets of one way, a heap of eight chunks, tile and group
  lists at x 0 to 1 and y 0 to 1, the two lanes of a beat in different
  banks, and OKAY responses. A list chunk takes three entries instead of
  fifteen (the ``CHUNK_FILL`` parameter), so its link sits in word 3. The
  list map clears 512 words one per clock on each pass reset, so the proof
  cuts the map's outputs free and constrains them to the map's rule (a key
  is listed once its list was started in this pass). Record data and the
  write-combining words are cut free as well, because no property reads
  them. The narrow tasks also take entries on lane 0 only, run a single
  pass, keep the AXI ready signals high while the wrapper has room, answer
  one outstanding read and one outstanding write in every clock, and start
  every register without reset at zero. The flush tasks accept a single
  beat. The map, error responses (and with them the dropping of a listed
  bit after a failed header write), second passes in the narrow tasks and
  fifteen-entry chunks are not proven.

Reach
-----

The reach of the bounded proofs is measured by ``make formal-reach`` with
cover statements at the proof depths. Within 12 clocks the quad ordering
proof reaches two quads that share a pixel (step 7), a pick (step 10) and a
pick after two quads came to share a pixel (step 10).

The list manager's tasks are listed in the following table. All of them run
in ``make formal``, and a cover task fails on a cover that is not reached.
The steps at which the covers are reached are given in parentheses.

===============  =====  =====  ===================  ==========================================
Task             Mode   Depth  Inputs               Checks or reaches
===============  =====  =====  ===================  ==========================================
``prove``        BMC    12     General              Every property
``narrow``       BMC    15     Narrow               Every property
``flush``        BMC    19     Narrow, one beat     Every property, from step 15 on
``reach``        Cover  12     General              Record (5), list chunk (7), exhaustion (10)
``reachlink``    Cover  15     Narrow               Header refill (14), link write (14)
``reachflush``   Cover  19     Narrow, one beat     Flush with appended entries (18)
===============  =====  =====  ===================  ==========================================

The link and flush properties are exercised only under the narrow inputs.
The first 15 steps of the ``flush`` task are left to the ``narrow`` task,
whose inputs include those of the flush task, and the link and flush
covers are searched from steps 12 and 16 on. Both keep the runs short.

Simulation forms
----------------

Each proven property is also a concurrent assertion at the end of one of
the unit's modules, which every simulation build runs. The modules are
given in the following table. The request bound of the quad ordering
proof has no simulation form.

==============================  ===============================================
Module                          Simulation forms
==============================  ===============================================
``hy_axi_arbiter.sv``           Free credits, reserves held back for
                                requesting clients, a client below its reserve
                                granted within three clocks of a free credit,
                                RREADY, read beats only to a client with reads
                                open
``hy_quad_order.sv``            A tag goes out only when free, a retirement
                                only of a live quad
``hy_quad_order_core.sv``       A pick only of a returned quad with no wait
                                bit, a ready quad waits at most four clocks in
                                which the late port is ready
``hy_list_manager_control.sv``  The bump pointer only rises within a pass and
                                stays in the heap, a flush ends with nothing
                                queued or in flight
``hy_list_manager.sv``          A link names a chunk handed out with it
==============================  ===============================================

Coverage
========

``make coverage`` builds the top-level testbench a second time per build with
line, branch and user coverage (``build/cov_large``, ``build/cov_small``),
runs ``review.list`` and ``top.list`` on it, less the runs of the known
lists, and computes the figures with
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
test only. Before the layout split, the largest holes in line coverage were
the RAM wrappers, the rotating pickers of ``hy_quad_order_pick.sv`` and the
free lists of ``hy_quad_order_reserve.sv``.

Gate-level simulation
=====================

Two targets outside CI simulate the joined netlist of one build, the ASAP7
standard cells and the ``fakeram7_*`` and ``fakeregfile_*`` macros, with the
macro models of ``rtl/macros``. They read ``FLOW_HOME`` for the platform's
cell models and write to ``build/gls_<build>``. Their settings are given in
the following table.

==============================  =======================================  ================================
Variable                        Default                                  Sets
==============================  =======================================  ================================
``GLS_BUILD``                   ``small``                                Build of the netlist
``NETLIST``, ``GLS_NETLIST``    ``build/synth/<build>/join/joined.v``    Netlist file
``GLS_RESET``                   8                                        Reset clocks of ``gls-reset-x``
``GLS_IDLE``                    16                                       Idle clocks after reset
``GLS_TIMEOUT``                 7200                                     Time limit of ``gls-single`` (s)
==============================  =======================================  ================================

The small build is the default because its netlist is the smaller (1.47
million standard cells and 116 macros in the summary of ``make synth-small``
at commit cecfa8a).

``make gls-single`` runs the top-level test ``single`` (seed 1) on the
netlist and passes as it passes in ``make test-top``. The image, the depth
and stencil, the tile lists and the registers must match the reference
model, and the port models must find no protocol error. The testbench is
built from the same sources without ``tb_public.vlt``, because the netlist
has none of the internal nets that it makes readable. ``single`` reads none
of them, and a test that does fails with ``net ... is not readable``. The
run starts from random register contents, like every other simulation
build.

Verilator evaluates the platform's flop models, which are UDP tables, on
every input change, so a netlist with them runs at a small fraction of its
speed with plain flops. A whole build in one Verilator model also needs far
more memory than its largest unit. The target therefore splits the joined
netlist into its modules (the top and one flat module per unit), and Yosys
turns the cells of each module into gates. The combinational cells come
from the platform's Verilog models (``verilog/stdcell/*RVT*.v`` and
``empty.v``, less their specify blocks and UDPs), and the flops from the
functions of the platform's sequential Liberty file. Each unit is then
verilated into a library of its own (``--lib-create``), which the top and
the testbench link. Memory goes with the largest unit, ``make -j`` builds
units side by side, and a module whose text did not change is not built
again.

``make gls-reset-x`` simulates the netlist as it is in Icarus Verilog, with
the platform's cell models (``*RVT*.v`` with the flops as UDP tables, and
``empty.v``). No flop and no macro word has an initial value. The testbench
(``dv/gls/gls_reset_x_tb.sv``) holds ``i_rst_n`` low for ``GLS_RESET``
clocks with every input low, then releases it and keeps the inputs low for
``GLS_IDLE`` clocks. In the last clock of reset and in every idle clock,
each control output of the Interface Specification must be known, neither X
nor Z. These are ``o_tri_tready``, ``o_shd_req_valid`` and
``o_shd_rsp_ready`` of every lane, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_bready``, ``o_axi_arvalid``, ``o_axi_rready``, ``o_apb_pready``,
``o_apb_pslverr`` and ``o_irq``. The valid and ready outputs must also be
low in reset, as section Clock and reset of that specification requires.
The target fails on any unknown bit, on a valid or ready output high in
reset, on a listed port missing from the netlist (every port is connected by
name, so elaboration stops) and on a macro model reporting an unknown enable
or address after the reset clocks. Icarus elaborates the whole netlist in
one process, so the memory of ``gls-reset-x`` grows with the cell count of
the build, while that of ``gls-single`` goes with its largest unit.

Requirements and cases
======================

The requirements of the block and the top-level cases that check them are
given in the following table, with the section of the interface
specification that defines each rule. A case is listed only where its code
was read and found to compare or assert the property, and a case that only
runs a feature is not listed. "Every case" means every case of ``top.list``
and ``review.list`` through the port models and the comparison with the
reference model: the image, the depth-stencil surface when STORE_DS is set,
and the decoded lists of a frame that fits in one pass.

.. list-table::
   :header-rows: 1
   :widths: 30 17 30 23

   * - Requirement
     - Specification
     - Cases
     - Limits of the check
   * - Every triangle is listed, in submission order, in every tile where it
       covers a sample, by the tile test and the sample window
     - Binning
     - Every case (decoded lists, rising entries, record words), ``single``,
       ``mesh``, ``degenerate``, ``directed_box_gaps``, ``random_edges``
     - Lists are compared only for frames that fit in one pass. The model's
       rule is checked against every sample by ``test-ref``.
   * - Group-level lists, merged with tile lists in submission order
     - Binning, Group level
     - ``group_level``, ``review_dr1``, ``random_large``, ``partial_reload``
     -
   * - Heap of 64-byte chunks, linked lists, headers, writes only inside the
       heap and the header tables
     - Memory formats
     - Every case (lists decoded through headers and links, the write
       address check of the memory model)
     - Which chunk holds a record is not specified and not checked.
   * - Exhaustion, partial render, spill, reload and resume with the result
       of a render without exhaustion
     - Heap, Partial render
     - ``exhaustion``, ``partial_reload``, ``review_dr1``, ``review_dr9``,
       ``review_dr24``, ``review_dr25``, ``rule_spill_surfaces``, ``random``
     - The number of partial renders is compared with the heap rule only
       where every triangle has one tile entry.
   * - Exhaustion in the middle of one triangle's tiles
     - Partial render
     - ``review_dr7``, ``review_dr7_apex``
     - The binner's beat boundaries are not specified, so only a spread of
       split positions is required.
   * - A reload is issued only after the spill is acknowledged
     - Partial render
     - Every case with partial renders (read check of the memory model)
     -
   * - Edge functions, top-left rule, sample pattern and coverage, also at
       tile corners, borders and the 8191 edge
     - Edge functions, Sample pattern, Coverage
     - ``degenerate``, ``borders``, ``directed_edge_samples``,
       ``random_edges``, every case (shader model coverage check)
     -
   * - Shared edges cover every sample exactly once
     - Edge functions
     - ``mesh`` (additive blend over a jittered grid and fans at a tile
       corner)
     -
   * - Depth plane and stored depth and stencil
     - Depth plane, Depth and stencil
     - ``depth_stencil``, ``borders``, ``overdraw``, ``late_shader``,
       ``exhaustion``, ``store_ds_empty``, ``random``
     -
   * - Early and late test, demotion, shader depth and discard
     - Early and late test
     - ``late_shader``, ``order_late_behind_early``, ``order_demotion``,
       ``order_mixed_block``, ``order_discard_first``, ``review_dr5``,
       ``review_dr18``
     -
   * - Coarse per-block depth reject never removes a visible sample
     - Depth and stencil
     - ``review_dr5``, ``review_dr6``, ``review_dr17``, ``review_dr21``
     - Which blocks are rejected is not specified. The counter is checked
       only at 0, in frames with no depth test other than ALWAYS.
   * - Depth tests and blends of each pixel in submission order under any
       return order
     - Ordering and shared resources
     - ``order_forward``, ``order_chain``, ``order_discard_first``,
       ``order_mixed_block``, ``order_claim_wait``, ``order_race``,
       ``review_dr4``
     -
   * - Request fields, early and raster coverage, and a request for every
       quad with a passing sample
     - Shader interface, Early and late test
     - ``rule_request_coverage``, every case (tag, lane, even position,
       coverage inside the triangle, state ID against the record)
     - A late-state quad whose samples all fail may be left out.
   * - Stray and wrong-lane responses are ignored and flagged, and the depth
       and discard fields are used only when enabled
     - Shader interface
     - ``shader_stray``, ``shader_errors``, ``rule_shader_ignored_discard``,
       every case with a depth test (depth field always filled)
     - ``shader_errors`` applies to the large build only, which has two
       lanes.
   * - Blend equations, factors, conversions and reserved codes on RGBA8 and
       RGB10A2, and write masks
     - Blend and resolve
     - ``blend_rgba8``, ``blend_rgb10a2``, ``rule_blend_reserved``,
       ``write_masks``, ``random``
     -
   * - Box resolve of every pixel
     - Resolve
     - Every case
     -
   * - Every pixel of the target written exactly once, WSTRB low outside
       it, bursts inside one tile row, no row below the target, whole-row
       bursts for tiles without work
     - Resolve
     - ``rule_surface_traffic``
     - A resolved row's beats that hold no pixel of the target are
       not checked, because the specification says "usually".
   * - Tiles without work are cleared, and the surfaces are written only as
       specified (no spill without a partial render, no depth-stencil
       without STORE_DS or a partial render)
     - Passes, Partial render
     - ``empty``, ``store_ds_empty``, ``review_dr20``, ``review_dr24``,
       ``rule_surface_traffic``
     -
   * - AXI bursts, IDs, outstanding limits, RREADY and BREADY, write data
       order, no two writes to one byte, no read of bytes being written
     - AXI4 usage, Ordering and shared resources
     - Every case (memory model)
     - An address accepted in the clock of a response is counted after
       that response. Reads of the list manager are exempt from the read
       check, a known issue.
   * - 32 writes outstanding where the traffic allows, with write responses
       3,000 clocks after the last W beat
     - (requirements), AXI4 usage, Resolve
     - ``rule_axi_write_budget``
     - Only the writeback of clear-only tiles is run.
   * - 64 reads outstanding where the traffic allows, with read data 1,000
       clocks after the address
     - (requirements), AXI4 usage, Partial render
     - ``rule_axi_read_budget``
     - The specification does not say how many reads each client keeps in
       flight or how it splits a reload, so the case offers list, record and
       reload reads together and requires exactly 64 at the peak.
   * - No client is starved while the scheduler and the writeback read
       together, under reads and write responses of 100 to 400 clocks
     - AXI4 usage, Partial render
     - ``rule_axi_sharing``
     - Starvation is seen only as a frame past its cycle budget. Only reads
       compete, because the list manager writes while binning and the
       writeback while rendering.
   * - Each client reads only its own tables or surfaces, and writes only
       its own
     - AXI4 usage
     - ``rule_surface_traffic`` (reads), every case (writes)
     -
   * - Error responses and their outcomes
     - AXI4 usage, Headers
     - ``axi_errors``, ``axi_error_clients``, ``rule_axi_list_read``,
       ``rule_axi_reload``, ``rule_axi_header_write``, ``review_dr8``,
       ``review_dr22``
     - The image is compared only where the outcome is fixed, a known
       issue.
   * - Register map, reset values, unnamed bits, staging kept across pushes,
       ID and VERSION
     - Registers, Identification
     - ``registers``, ``rule_reset_registers``, ``rule_reset_states``,
       ``rule_register_bits``, ``rule_apb_access``
     -
   * - PSLVERR cases, PSTRB, PPROT and wait states
     - APB access
     - ``rule_apb_access``, ``apb_errors``, ``directed_apb_unaligned``,
       ``rule_register_bits``, ``rule_status_phases``, ``rule_irq_events``,
       ``rule_counter_freeze``
     -
   * - Descriptor validity, refused pushes, a queue of four frames captured
       at push
     - Registers, Frame flow
     - ``apb_errors``, ``registers``, ``rule_apb_access``, ``two_frames``,
       ``review_dr19``, ``rule_register_bits``
     -
   * - Frames strictly one after the other, and the stream accepted only in
       binning
     - Frame flow, Triangle stream
     - ``rule_status_irq`` (bus), ``rule_stream_phases`` (stream)
     - The stream rule is checked before each push, for 128 clocks of load
       and heap reset, and while writeback transfers are outstanding.
   * - STATUS fields, phase order and PARTIAL
     - Status
     - ``rule_status_phases``, ``rule_status_irq``
     - Reads are a few clocks apart, so phase 0 between queued frames is
       bounded by one read, not one clock.
   * - Interrupt and error bits, FRAME_DONE with FRAMES_DONE and
       QUEUE_LEVEL, done after the last write response
     - Interrupts and errors, Frame flow
     - ``rule_irq_events``, ``rule_status_irq``, ``registers``,
       ``malformed``, ``axi_error_clients``
     - A skew of a few clocks between the three registers, and an event in
       the clock of its clearing write, are not seen at the ports.
   * - Counter values
     - Performance counters
     - ``counters``, ``rule_counter_control``, ``rule_cull_faces``,
       ``malformed``, ``rule_counter_freeze``, ``rule_pass_counters``,
       ``rule_pass_counts``
     - Quad counts are exact only without late states and depth tests other
       than ALWAYS. Tiles rendered and partial renders are exact only with
       one tile entry per triangle, and bounded otherwise. Clocks with a
       frame active are bounded.
   * - Counter clear and freeze, and the capture register
     - Performance counters
     - ``rule_counter_control``, ``rule_counter_freeze``,
       ``rule_apb_access``
     - The capture register is checked only at 0, a known issue.
   * - Malformed triangles, culling and the sample box
     - Triangle numbering and malformed triangles, Orientation, culling and
       the sample box
     - ``malformed``, ``degenerate``, ``rule_cull_faces``, ``counters``
     -
   * - Stream beats, TUSER beats with any data, TLAST and the empty packet
     - Triangle stream
     - ``empty``, ``random``, ``random_large``
     -
   * - Outputs low in reset, accesses in the first clock after it, and a
       reset in mid-frame during binning, shading, writeback or reloads
     - Clock and reset
     - Every reset (harness check), ``reset`` (seeds 0 to 3),
       ``rule_reset_registers``, ``rule_reset_states``, ``rule_reset_push``,
       ``review_dr25``
     -
   * - A reset abandons the active frame and every queued frame
     - Clock and reset
     - ``rule_reset_queue``
     -
   * - Maximum render target
     - Builds
     - ``random_edges``, ``random_large``, ``degenerate``
     - One dimension at the maximum only, a known issue.
   * - Quads per clock, tile gap and empty entries against their targets
     - (requirements)
     - ``throughput``, ``throughput_scatter``, ``tile_gap``,
       ``tile_gap_scatter``, ``empty_entries``, ``empty_entries_boxes`` of
       ``measure.list``
     - A missed target fails ``make measure``.

Some requirements are not checked by a top-level case. The binner's rate of
one triangle per clock is measured at the binner's ports by
``test-binner``, because the AXI write port bounds the top-level rate.
Timing at 425 MHz is checked by synthesis and layout. The capture register
holds 0 in every run, because no counter passes 2^32, and FRAMES_DONE is
not run to its wrap.

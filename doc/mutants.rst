==============================
Hylia-TBR Mutation Testing
==============================

.. sectnum::

A mutant is a deliberate test bug: one line of unit RTL is changed in a
private copy of ``rtl/``, and the covering test is run against that copy. The
test must fail. The design itself is never changed, and no switch in the RTL
selects a mutant. Thirty mutants are kept in one table
(``dv/mutants/mutants.tsv``), drawn once by ``dv/mutants/draw.py`` and run by
``dv/mutants/run.py``.

Candidate lines
===============

Candidate files are the unit sources ``rtl/hy_*.sv`` that are listed in
``rtl/hy_files.f``. Packages, the RAM wrappers (``hy_ram_*``), ``hy_fifo``,
``hy_arb_rr``, the macro models and ``hy_tbr_top`` are left out. Each file
belongs to the unit whose name is the longest prefix of the file name, so
``hy_list_manager_tags.sv`` belongs to the list manager.

A candidate line is a logic line to which at least one fault operator
applies. The following lines are skipped: blank lines, comments, the module
header and port list, declarations (including typedefs, parameters and
function headers), instance port connections, loop headers, preprocessor
lines and everything between ```ifndef SYNTHESIS`` and its ```endif``. A
statement spread over several lines gives one candidate per line.

Classification
==============

Every candidate line is either control or datapath, by the following rule.

#. A line of an ``if`` or ``case`` condition is control.
#. Otherwise the target of the statement that the line belongs to is split
   into words at underscores and dots, with indices removed. For a
   ``return`` the target is the function name. The line is control if one
   of the words is in the control list, or ends in ``valid`` or ``ready``.
#. Every other line is datapath.

The control list contains the following words: valid, ready, take, req,
ack, gnt, grant, busy, idle, done, full, empty, stall, state, phase, fsm,
cnt, count, level, ptr, credit, credits, pend, pending, flag, flags, en,
start, last, first, hit, err, error, flush, fire, pop, push, sel, alloc,
free, evict, live, lock, wait, hold, stop, resume, accept, refuse, claim,
release, issue, final, partial, go, load, drain, retire, slot, allowed,
used, tready, tvalid, tlast, ok, inflight, outstanding, reject and kill.

The rule is mechanical and errs in both directions. A min or max update
written as an ``if`` counts as control, and a one-bit strobe with a plain
name (``spill_rd``) counts as datapath.

Drawing
=======

All candidates are shuffled once by ``shuf`` with a fixed random source.
The source is a SHA-256 counter stream of the seed string
``hylia-tbr-mutants-1``, so the draw can be repeated exactly. Lines are then
taken from the shuffled order in two passes.

#. For every unit in turn, the first line of that unit is taken.
#. The order is walked again, and a line is taken while its class has room
   and its unit holds fewer than four rows.

Each class holds exactly 15 rows. The fault of a line is chosen by a second
``shuf`` over all faults that apply to that line, seeded with the seed
string, the file and the line number.

The table is committed before any mutant is run. A row leaves the table only
if its mutant does not build or its line is gone. A later draw (``draw.py
--add --seed <new seed> --count <n>``) appends rows with ids above the highest
one in the table. It never draws a line that the table holds, by number or by
text, and it tops up the class that is short, so the table stays half control.
Rows already in the table count toward the limit of four per unit. The seed
of a later draw is recorded in the comment line above its rows.

Fault operators
===============

Every fault is exactly one textual change on one line. The operators are
listed in the following table.

================  ================================================  ===========================
Operator          Change                                            Not applied to
================  ================================================  ===========================
``eq_flip``       ``==`` to ``!=`` and ``!=`` to ``==``             ``===``, ``!==``
``logic_swap``    ``&&`` to ``||`` and ``||`` to ``&&``             assertion implications
``rel_boundary``  ``<`` and ``<=``, ``>`` and ``>=`` exchanged      nonblocking assignments
``arith_swap``    binary ``+`` to ``-`` and ``-`` to ``+``          unary signs, index ranges
``bitwise_swap``  binary ``&`` to ``|`` and ``|`` to ``&``          reductions, index ranges
``const_flip``    ``1'b0`` and ``1'b1``, ``'0`` and ``'1`` flipped  wider literals
``not_drop``      a unary ``!`` or ``~`` removed                    ``!=``
``ternary_swap``  the two branches of a one-line ``? :`` swapped    ternaries split over lines
``index_shift``   a literal index ``[n]`` to ``[n-1]``, ``[0]`` to  part selects, variable
                  ``[1]``                                           indices
================  ================================================  ===========================

Table
=====

The table is tab-separated, begins with a comment line stating that its rows
are deliberate test bugs, and has the columns listed below.

============  ===============================================================
Column        Content
============  ===============================================================
id            ``M01`` onwards, never reused
file          source file, relative to the repository root
line          line number in that file at the time of the draw
unit          owning unit
class         ``control`` or ``datapath``
operator      fault operator
old           the line as drawn, without its indentation
new           the line with the fault applied
test          the case that must fail with the fault in place: a build, a
              top-level test and a seed (``large mesh 1``), a unit target
              (``test-list-manager``), or ``eqy`` or ``miter`` for a proved
              equivalence
status        ``open``, ``killed``, ``survived``, ``equivalent``, ``waived``
              or ``known``
============  ===============================================================

Running
=======

``run.py`` takes mutant ids or units. For each row it links the repository
into ``build/mutants/<id>/tree``, copies ``rtl/`` there and applies the
fault, after checking that the line still reads exactly as the ``old``
column. A line that later edits have moved is found again when exactly one
line of the file has the same tokens as ``old``, so a change of spacing alone
(a reformat) still matches, and the fault is then made on that line's own
spacing. If several lines match, the row is reported stale until its line
column is corrected. If none matches, the line is gone. Because the copy takes
the place of ``rtl/`` in that tree, no make fragment needs a separate RTL
directory variable, and a fragment cannot test the unchanged RTL by mistake.

A row is built first and run second, so a fault that does not compile is
never read as a kill.

* A top-level row builds one testbench (``mutant-build-large`` or
  ``mutant-build-small``) and runs its one case as ``make test-top`` does.
  The case kills the mutant if it prints ``FAIL`` (a watchdog included) or
  stops on a failed assertion. Before any row runs, the unchanged design is
  built the same way, and every case named in the table must pass on it, or
  the rows that name it are reported as errors.
* A unit row makes its unit target and is stopped at the first ``FAIL``
  line.
* An ``eqy`` row proves the module of the faulted file equal to the original
  with ``eqy`` (strategy ``sat``, temporal induction on every partition). The
  modules it instantiates are black boxes matched by instance, unless eqy
  would have to resize a box port, and then the whole subtree is read. The
  net that the faulted line assigns is left unmatched, so that it is compared
  only through the logic it drives.
* A ``miter`` row proves the faulted module equal to the original with
  SymbiYosys in prove mode, by PDR (``abc pdr``), once for each build. The
  faulted copy is renamed ``<module>_mutant`` and read beside the original.
  The harness ``dv/mutants/<module>_miter.sv`` places both in the context
  that the argument for equivalence needs, starts in reset and asserts that
  their outputs agree from then on. It is used where eqy cannot match the
  two designs, such as a changed reset value that only the surrounding logic
  keeps from being read.
* A ``waived`` row is not run.

Top-level mutant builds are cheap because they share the work of the
baseline build through ``ccache``, kept in ``build/mutants/ccache``. The
model is built with ``-fno-inline -fno-dfg --output-groups 0``, so that every
module has its own C++ files and a one-line fault changes only the files of
its module, and at ``-O0``. A mutant build then runs Verilator and compiles
only the faulted module's files. Unit rows share the Verilator runtime and
testbench objects the same way. Wall-clock limits are 1,800 s per build and
600 s per case.

The verdicts are listed in the following table and collected in
``build/mutants/results.tsv``.

==================  ================================================  =========
Verdict             Meaning                                           Kill
==================  ================================================  =========
``killed``          the case failed, a watchdog or an assertion       yes
                    included
``equivalent``      eqy or the miter proved the faulted module equal  no
``waived``          not run, the row is listed under waivers          no
``known``           not run, a survivor listed as a known issue       no
``survived``        the case passed                                   no
``not-equivalent``  eqy or the miter found a difference               no
``build-error``     the copy did not build, so the row leaves         no
``timeout``         a wall-clock limit expired                        no
``stale``           no line reads as ``old``, or several do           no
``error``           no verdict, or the case fails on the unchanged    no
                    design
==================  ================================================  =========

``run.py --record`` writes killed, survived and equivalent verdicts into the
status column. A survivor gets a new test, or is proved equivalent with eqy
or a miter and marked ``equivalent``. At most two rows may be marked
``waived``, and each waiver is listed with its reason in the section below.
The directed tests written for survivors are in ``dv/tb/tb_directed.cpp``
and run in ``make test`` from ``dv/tests/cases/top.list``.

Continuous integration
======================

``make mutants`` runs every row of the table, ``MUTANT_JOBS`` rows at a time
(``NPROC`` by default), and fails unless every row is killed, proved
equivalent or waived. ``make mutants-check`` applies every row without running it, to find rows whose
line has changed.

Results
=======

The results below were produced by ``make NPROC=2 MUTANT_JOBS=1 mutants``
in a working copy of the design with the side-read wait test and the miter
row in place, which ended with 24 rows killed, 4 proved equivalent and 2
waived. M10 and M17 were first run on their own by ``python3
dv/mutants/run.py <row> --record``, as stated with each below. After that
run, M18 left the table with its line, and M35, drawn in its place, was run
on its own in the same way (killed in 176 s). ``.ci/run`` on a clean clone
of the final code then ran every row and gave the same result for each.
Later, the binner area change removed the lines of M03 and M13. M36 and M37
were drawn in their place, and they, M17 and M32 were run on their own by
``python3 dv/mutants/run.py <rows>`` with the results given below. The
arbiter's change to held-back reserves then removed the line of M02, and
M38, drawn in its place, was run on its own by ``python3 dv/mutants/run.py
M38 --record`` (killed in 153 s). A case
that let a drawn row survive is named with the row. Rows that have left the
table and the rows drawn in their place are listed in the following table.

=====  ===========================================================  =====================
Row    Change                                                       Seed of the draw
=====  ===========================================================  =====================
M28    left, a fix removed its line                                 ``hylia-tbr-mutants-1``
M31    drawn in place of M28 (control class)                        ``hylia-tbr-mutants-2``
M21    left, the 4x4-pixel sample window replaced its 2x2 test      ``hylia-tbr-mutants-1``
M32    drawn in place of M21 (datapath class)                       ``hylia-tbr-mutants-3``
M12    left, the writeback buffer rewrite removed its line          ``hylia-tbr-mutants-1``
M16    left, the writeback buffer rewrite removed its line          ``hylia-tbr-mutants-1``
M33    drawn in place of M12 (datapath class)                       ``hylia-tbr-mutants-4``
M34    drawn in place of M16 (datapath class)                       ``hylia-tbr-mutants-4``
M18    left, the blend lane rewrite removed its line                ``hylia-tbr-mutants-1``
M35    drawn in place of M18 (datapath class)                       ``hylia-tbr-mutants-5``
M03    left, the binner area change removed its line                ``hylia-tbr-mutants-1``
M13    left, the binner area change removed its line                ``hylia-tbr-mutants-1``
M36    drawn in place of M03 (datapath class)                       ``hylia-tbr-mutants-6``
M37    drawn in place of M13 (datapath class)                       ``hylia-tbr-mutants-6``
M02    left, the arbiter's held-back reserves removed its line      ``hylia-tbr-mutants-1``
M38    drawn in place of M02 (control class)                        ``hylia-tbr-mutants-7``
=====  ===========================================================  =====================

The result of every row is given in the following table. A case name is the
build, the top-level test and its seed.

===  =================  ========  ===================================  ==========  ====================
Row  Unit               Class     Case                                 Result      Caught by
===  =================  ========  ===================================  ==========  ====================
M01  control            datapath  ``large directed_apb_unaligned 1``   killed      APB response check
M04  list manager       control   ``make test-list-manager``           killed      unit testbench check
M05  tile scheduler     datapath  -                                    waived
M06  setup              datapath  ``large random 7``                   killed      image or list check
M07  raster             datapath  ``large single 1``                   killed      assertion
M08  quad order         datapath  ``make test-quad-order``             killed      unit testbench check
M09  depth stencil      datapath  ``large review_dr5 1``               killed      image or list check
M10  blend              control   ``large directed_side_read_wait 1``  killed      assertion
M11  resolve writeback  control   ``large exhaustion 1``               killed      watchdog
M14  tile scheduler     control   ``large single 1``                   killed      image or list check
M15  blend              control   ``large single 1``                   killed      assertion
M17  binner             datapath  ``miter``                            equivalent  PDR miter
M19  tile scheduler     control   ``large degenerate 1``               killed      image or list check
M20  control            control   ``eqy``                              equivalent  eqy
M22  list manager       control   ``make test-list-manager``           killed      unit testbench check
M23  control            datapath  ``large exhaustion 1``               killed      watchdog
M24  axi arbiter        control   ``large single 1``                   killed      assertion
M25  list manager       datapath  ``make test-list-manager``           killed      unit testbench check
M26  resolve writeback  control   ``large single 1``                   killed      assertion
M27  list manager       control   ``make test-list-manager``           killed      unit testbench check
M29  raster             control   ``large single 1``                   killed      assertion
M30  control            control   ``large single 1``                   killed      watchdog
M31  tile scheduler     control   ``large single 1``                   killed      assertion
M32  binner             datapath  ``large directed_box_gaps 1``        killed      image or list check
M33  setup              datapath  ``large single 1``                   killed      image or list check
M34  raster             datapath  ``large single 1``                   killed      image or list check
M35  setup              datapath  ``large single 1``                   killed      image or list check
M36  depth stencil      datapath  ``large overdraw 1``                 killed      watchdog
M37  resolve writeback  datapath  ``large empty 1``                    killed      assertion
M38  blend              control   ``large single 1``                   killed      assertion
===  =================  ========  ===================================  ==========  ====================

Of the 30 rows, 27 are killed, 2 are proved equivalent and 1 is waived.

M36 lets the early depth test report a lane as busy from its last tested
quad after that quad has moved on. It survived ``large single 1`` and
``large partial_reload 1``. In ``large overdraw 1`` a later quad at the same
address waits for the stale entry, which never clears, and the watchdog
stops the case after 100,000 clocks without a transfer (142 s). M37 swaps
the write strobes of a color fill, so the words inside the render target
are not written. It survived ``large single 1``, and ``large empty 1`` stops on the writeback assertion at line 311 of
``hy_resolve_writeback_wr.sv`` (41 s). M32 was killed again by its case
(163 s), and M17 was proved again in both builds (20 s), with the walker
as it now is. M38 resets the side-read pending flag of the blend
memory to one, so read data can come back for a side read that was never
made, and ``large single 1`` stops on the walk's assertion that read data is
expected (line 647 of ``hy_resolve_writeback_walk.sv``).

M10 inverts the reset test of the blender's side-read fairness counter, so
the counter stays at zero and never forces a waiting resolve read past the
blend pipeline. It survived ``large blend_rgba8 1``, ``random 1``,
``overdraw 1``, ``review_dr22 1``, ``random_large 1``, ``order_forward 1``,
``throughput 1``, ``backpressure 2`` and ``small blend_rgba8 1``, because a
resolve read is granted member by member and none of those cases refused
every member for the eight clocks that engage the counter. The directed test
``directed_side_read_wait`` was written for it. One tile holds 96 one-pixel
triangles at the bank-0 quads (even quad column and row) of its upper half,
and the shader model holds their responses until the last quad has been
requested and then returns them in request order. They blend at one quad
per clock while the resolve reads the empty lower half, so the bank-0
member of a resolve square is refused until the counter forces it. The test
requires a run of eight refused clocks, which it reaches in both builds. With
M10 applied the run reaches nine clocks and the assertion ``p_rd_wait_max``
(then in ``hy_blend.sv``, now in ``hy_blend_mem.sv``) failed at clock 4,338 of
the large build
(``python3 dv/mutants/run.py M10 --record --make-jobs 2``, 384 s). The same
row run in the small build, from a copy of the table whose case names the
small build, failed the same assertion at clock 4,476. The row now names
the line in ``hy_blend_mem.sv``, where the counter moved with the tile
buffers.

M17 sets the binner emitter's ``sent_r`` to one at reset. The register is
read only for a window that does not start a triangle. After reset the
walker issues no window until it has loaded a descriptor, which sets its
first-window flag, so the first window that reaches the emitter starts a
triangle. That window either forms a beat, which sets ``sent_r``, or clears
``sent_r``, so the reset value is never read. The harness
``dv/mutants/hy_binner_emit_miter.sv`` feeds the original and the faulted
emitter from one walker, with descriptors, list manager room and later
resets left free, and PDR proves in both builds that their ready, push and
busy outputs and every pushed beat agree (``python3 dv/mutants/run.py M17
--record``, 43 s). k-induction (smtbmc with yices, depth 20) failed its
induction step on the same miter, because a window stalled by list manager
room keeps an unreachable difference alive for any depth, so it is not
used. As a check of the harness, the fault that sets
``sent_r`` instead of clearing it at a first window without hits (line 103)
was run through the same row type and found not equivalent.

The run time is given in the following table. The machine was shared, with
about ten runnable processes on 8 cores during the run, so a run on 8 free
cores was not measured. The CPU time divided by 8 is the least such a run
can take, and the unit rows (about 300 s each at one job) and the eqy proofs
set how close it comes.

=================================  ===============  ===========================
Figure                             Value            Measured by
=================================  ===============  ===========================
Wall time, ``NPROC=3``, shared     18 min 57 s      ``make mutants``
CPU time, user and system          3,186 s          ``make mutants``
CPU time over 8 cores              6 min 38 s       computed
=================================  ===============  ===========================

These figures are from the earlier run with ``NPROC=3``. The run that
produced the results above took about 65 minutes of wall time with one row
at a time (``MUTANT_JOBS=1``) on the shared machine. Its CPU time was not
measured. The five unit rows took 242 s to 437 s each, and the top-level
rows 32 s to 161 s once the baseline build had filled the cache.

Waivers
=======

One row is waived. It is equivalent in the design by an argument that
reaches outside the faulted module, which eqy cannot take in, because eqy
matches registers and proves every partition by induction on its own. M05
survived the 47 listed cases it was run against in the large build, before
the tests added by the merge.

=====  ========================================================================
Row    Reason
=====  ========================================================================
M05    The fault changes the reset value of the tile scheduler's list state. A
       slot's list state is written when the slot is allocated, before its
       valid bit is set, and every read of it is qualified by that bit or by
       data that only an allocated slot can have in flight, so the reset value
       is never read. eqy sees two different reset values of one register.
=====  ========================================================================

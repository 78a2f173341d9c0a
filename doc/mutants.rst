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
--add --seed <new seed>``) appends rows with new ids and never draws a line
that the table already holds.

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
test          make target that must fail with the fault in place
status        ``open``, ``killed``, ``survived``, ``equivalent`` or ``waived``
============  ===============================================================

Running
=======

``run.py`` takes mutant ids or units. For each row it links the repository
into ``build/mutants/<id>/tree``, copies ``rtl/`` there and applies the
fault, after checking that the line still reads exactly as the ``old``
column. A line that later edits have moved is found again when exactly one
line of the file reads as ``old``, and the verdict gives the new line
number. If several lines read as ``old``, the row is reported stale until
its line column is corrected. Because the copy takes the place of ``rtl/`` in that tree, no make
fragment needs a separate RTL directory variable, and a fragment cannot test
the unchanged RTL by mistake. The covering test's build goal
(``mutant-build-<test>`` in ``dv/mutants/mutants.mk``) is made first and the
test second, each under a wall-clock limit. A unit test is stopped at its
first ``FAIL`` line. A top-level list prints its verdicts only at the end and
always runs whole. The verdicts are listed in the following table and
collected in ``build/mutants/results.tsv``.

===============  ================================================  =========
Verdict          Meaning                                           Kill
===============  ================================================  =========
``killed``       the test printed ``FAIL`` (a watchdog included)   yes
``survived``     the test passed                                   no
``build-error``  the copy did not build, so the row leaves         no
``timeout``      a wall-clock limit expired, or a top-level case   no
                 ended without a verdict
``stale``        no line reads as ``old``, or several do           no
``error``        make failed without a ``FAIL`` line               no
===============  ================================================  =========

``run.py --record`` writes killed and survived verdicts into the status
column. A survivor gets a new test, or is proved equivalent with eqy or mcy
and marked ``equivalent``. At most two rows may be marked ``waived``, and
each waiver is listed with its reason in the section below.

Continuous integration
======================

``make mutants`` runs the rows of the units named in ``MUTANT_UNITS`` and
fails unless every one of them is killed. A unit is added to the list in the
landing where its own tests first pass on the unchanged design. The units in
CI are listed in the following table.

==============  =====================  =======================================
Unit            Covering test          Reason
==============  =====================  =======================================
list manager    ``test-list-manager``  the unit testbench passes
quad order      ``test-quad-order``    the unit testbench passes
==============  =====================  =======================================

The rows of the other units are covered by ``test-top`` and wait until the
top-level tests pass. ``make mutants-check`` applies every row without running it, to find
rows whose line has changed.

Waivers
=======

No row is waived.

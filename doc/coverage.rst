===========================
Code coverage and proofs
===========================

1. Coverage measurement
=======================

Code coverage is taken with Verilator's line coverage (``--coverage-line``).
It places a line point on every block of procedural code and a branch point
on every arm of an ``if``, a ``case`` and a conditional operator inside
procedural code. Continuous assignments carry no point, and toggle coverage
is not taken. The design is the file list ``rtl/aq_rtl.f``. Bound checkers,
testbenches and the ASAP7 RAM tiles are outside the figures.

Every simulation of ``make test`` runs once, with assertions on, and all but
the runs named below Table 1 also have coverage on, so the tests and the
coverage report share their runs. The
top-level, transform and detect runners compile their models with
``--coverage-line --coverage-user``, and each simulation writes its own data
file into ``$AQ_BUILD/coverage/data/TEST``, where ``dv/run_tests.py`` points
it for the test list entry TEST. ``make coverage`` then runs
``scripts/coverage.py``, which reads no simulation of its own. It merges the
data files of the entries that passed with ``verilator_coverage``, adds the
points of every specialization and instance of one source line together, and
gives the figures of each unit through ``verilator_coverage``. A point is
therefore hit when any build, size or test reaches it. The data of a failing
entry, a listed known failure included, is left out and named.

Table 1 lists the runs that feed the figures.

.. table:: Table 1. Coverage runs

   ================  ========================================  ==================================
   Testbench         Tests                                     Builds
   ================  ========================================  ==================================
   ``tb_top``        Every ``top_`` entry of                   Narrowband and wideband
                     ``dv/testlist.txt`` that simulates on
                     a model with coverage
   ``tb_transform``  Every ``transform_`` entry except         8x25, 8x125, 32x25, 8x625, 32x625
                     ``transform_kernels``
   ``tb_detect``     Every ``detect_`` entry                   nb_200, wb_800, nb_5000, wb_20000
   ================  ========================================  ==================================

The sweep parts (``top_sweep.1`` to ``top_sweep.4``, in ``make nb-sweep-200``),
``top_speed_long``, ``top_wb_t15`` and ``top_wb_sweep`` run on the models
without coverage, so
they are not in the figures, and neither are ``make wb-sweep-200`` and the
``model`` test, which
simulates nothing. The paths they take are also taken by other tests.

Coverage builds are compiled with ``-O1`` instead of ``-O2``, because gcc
takes over 20 minutes at ``-O2`` on the instrumented top-level model and under
a minute at ``-O1``.

2. Targets and checks
=====================

At least 90 % of the line points and 90 % of the branch points must be hit,
in every unit (a folder of ``rtl``) and in total. The cover points of the
top-level test plan are checked by the tests themselves, and a test that
misses one fails.

The labeled cover properties of the bound checkers (a label that begins
``cp_``) and the bins of testbench covergroups whose name begins ``cg_`` are
listed with their hit counts for each build, narrowband and wideband, from
the merged data of that build's top-level runs and of the transform
testbench runs at that build's size (8 x 625 for the narrowband build and
32 x 625 for the wideband build). At its build's size the transform
testbench holds the same module, parameters and bound checker as the build,
so its hits of the transform's cover points count for the build. Verilator writes a cover
property as a point of type ``user`` named by its label, and a covergroup bin
as a point of type ``covergroup``. A point with no hit fails the run unless
an exclusion names it. A build whose data holds none of these points is
reported as having 0 cover points.

``make coverage`` also fails when the test results of ``make test`` are
missing, when an entry that simulates has not run, when one that passed left
no data file, when a design module with procedural code has no point, when an
exclusion has no reason or excludes nothing, and when ``verilator_coverage``
gives no summary.

3. Exclusions
=============

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, with the
file, the lines (a number, a range, a regular expression on the source line,
or the ``cp_`` label of a cover point) and the reason. A suffix such as
``@else`` or ``@cond_then`` on the lines keeps only the points of that kind,
so that the other arm of the same line stays in the figures. An entry on a
checker file names an RTL cover point by its label or by the line of its
``cover property`` statement. Checkers are not in the design list, so the line
and branch figures do not apply these entries and do not require them to
exclude anything. The suffix ``@nb`` or ``@wb`` limits an exclusion of a cover
point to the cover point list of that build.
Table 2 groups the line and branch exclusions.

.. table:: Table 2. Exclusions

   ======  ============================================  ==========================================
   Points  Where                                         Reason
   ======  ============================================  ==========================================
   6       ``default`` arm of the state case in          Every state of the enum has its own arm,
           ``aq_host_fetch``, ``aq_host_record``,        and the register is reset
           ``aq_seq_job``, ``aq_seq_loop``,
           ``aq_seq_slots`` and ``aq_xf_sequencer``
   3       ``code_chip`` and ``code_words`` in           Called only with constants, so Verilator
           ``aq_replica``                                evaluates them at elaboration
   4       ``rows_after`` and ``tree_levels`` in         Only set localparams and the sizes of the
           ``aq_mul``                                    tree levels, so Verilator evaluates them
                                                         at elaboration
   2       ``known_offset`` in ``aq_host_regs``          The arm ends in ``return``, and it is
                                                         taken by every mapped register access
                                                         and every unmapped offset of the
                                                         registers test
   4       Arms 0 to 3 of ``quarter_words`` in           The arm ends in ``return``. Arm 0 is
           ``aq_capture_writer``                         taken at every aligned capture start, and
                                                         arms 1 to 3 at the ends of blocks 0 to 2
                                                         of every aligned group
   6       Arms 1 to 3 of ``regrid`` in                  The arm ends in ``return``. The test
           ``aq_capture_writer``, with the ``if`` in     ``unaligned_start`` opens a stream in each
           each                                          of these quarters and checks the blocks
                                                         written through them against the model
   3       ``else`` of the ``if`` in arms 1 to 3 of      The grid offset is 16, 32 or 48 bits in
           ``regrid``                                    narrowband, and wideband only passes
                                                         part 0
   2       Clip of a stored component in                 Needs a transform output of 2^19 - 8 or
           ``aq_spectrum_store`` and                     more. The last pass is radix-5 without
           ``aq_store_narrow``                           twiddles, at most 5 sqrt(2) m under a
                                                         shift set for 8 m, so below 0.89 x 2^19
   2       Stored exponent above 127, for the code       At most 7 (wideband data,
           spectrum and for a slot                       -15 + 2 + 16 + 4)
   ======  ============================================  ==========================================

Note that Verilator 5.052 does not count a ``case`` or ``if`` arm whose body
ends in ``return``, because the counter follows the jump. Such an arm is
excluded only where a passing test is known to execute it. Written with a
result variable instead of ``return``, these arms could be measured.

The store exclusions follow from the growth bounds of the transform, the
source scaling of the replica and the range of the samples, so no input on
the ports reaches them. For the same reason no data, code or correlation
transform clips in its first pass (the largest first-pass output is 491,529
against a clip at 524,287), and no pass after the first can clip.

The same bounds exclude three cover points. The first pass shifts by the
source's src_shift, which is 0, 2 or 3, never negative. The SATURATED flag of
a record needs a clip, a source exponent out of range or a saturated
detector. By the spectrum store and detect specification (section 2.3),
src_exp of nonzero spectra lies in -79 to 33, and by the transform
specification (section 6) a correlation with a nonzero output then ends at
an exponent of at most 56. A correlation whose first pass writes only zeros,
as for an all-zero block, can end held at -128, and the transform does not
flag it. One whose first pass writes a nonzero value stays within 20 of
src_exp + 3 and is never held. The detector saturates on an accumulator sum
of 2^30 - 1 or a transform exponent above 57, while a power word is at most
50 x 2^17.

4. Coverage figures
===================

``make coverage`` prints the figures of every unit and the total as
``FIGURE: coverage`` lines, then every point not hit. The README gives the
figures of the last run, measured by the entry ``coverage``.

5. Points not hit
=================

Table 3 lists the points that no run reached, with the condition that would
reach them.

.. table:: Table 3. Points not hit

   ==============================  ==============================================================
   Where                           Condition
   ==============================  ==============================================================
   ``aq_spectrum_store``           The clamp of the correlation source exponent to the 8-bit
                                   range. The exponents and tops of the stored spectra keep it
                                   well inside that range, but no exclusion is written for it.
   ``aq_seq_job``                  ABORT while the job waits for its blocks, and a job that
                                   reaches the flush while the slot setup is still busy
   ``aq_seq_loop``                 A code transform held back by a pending command or a halt,
                                   and a saturated transform or spectrum read
   ``aq_host_regs``                A read of DESC_PROD and of RES_CONS
   ``aq_host_fetch``               A descriptor pushed and popped in one clock with two queued
   ``aq_replica``                  A correlation kind on the replica command port
   ``aq_detect_merge``             A cell without a valid second peak, and an all-zero cell
                                   after cells of nonzero power in the same job
   ``aq_detect_lane``              Not analysed
   ``aq_xf_twiddle_rom``           Entries 5, 7 and 11 of the 25-point table, 25, 35, 50, 55
                                   and 58 of the 125-point table, and the out-of-range default
                                   of every table
   ==============================  ==============================================================

``scripts/coverage.py`` writes the merged data, the data of each unit and of
each build's top-level runs, and sources annotated with the hit counts by
``verilator_coverage --annotate``, to ``$AQ_BUILD/coverage/report``.

6. Formal proofs
================

``make formal`` runs ``scripts/formal.sh``, which runs every
``dv/formal/*/run_formal.sh`` (the sequencer and transform folders) into its
own output folder and reads the status
file of every task of every ``.sby`` file in that folder. A task passes only
with the status PASS. FAIL, UNKNOWN, ERROR, a missing status and a folder that
runs past ``FORMAL_TIMEOUT`` (1,800 s by default) fail the run. The line of
each task gives its mode and depth. A prove task is a k-induction proof and
holds for any length when it passes. A cover task searches to its depth.

Three proofs have no ``run_formal.sh`` and run only as entries of
``dv/testlist.txt``: ``formal_store_saturated`` (``dv/formal/store``, depth 4,
described in the store datasheet), and ``formal_seq_saturated`` and
``formal_fetch_chip`` (``dv/mutants``, depths 24 and 8, described in the
mutation test document). ``make formal`` does not run them.

Table 4 gives the results measured by ``make formal``. The run took 8
minutes with two parallel jobs.

.. table:: Table 4. Proofs (``make formal``)

   ==========  ==================  ==========================  ==========  ======
   Folder      Proof file          Tasks                       Depth       Result
   ==========  ==================  ==========================  ==========  ======
   sequencer   aq_seq_job.sby      prove                       24          PASS
   sequencer   aq_seq_job.sby      bound (prove)               60          PASS
   sequencer   aq_seq_job.sby      reach (cover)               60          PASS
   transform   aq_xf_address.sby   11 prove tasks              8           PASS
   transform   aq_xf_address.sby   11 cover tasks              64          PASS
   ==========  ==================  ==========================  ==========  ======

7. Running
==========

Table 5 gives the commands.

.. table:: Table 5. Commands

   ==============================================  ==============================================
   Command                                         Runs
   ==============================================  ==============================================
   ``make test``                                   Every test, with coverage data, then the
                                                   ``coverage`` and ``cover_points`` entries
   ``make coverage``                               The figures and cover points from the data
                                                   that ``make test`` left
   ``scripts/coverage.py lines``                   The line and branch figures alone (entry
                                                   ``coverage``)
   ``scripts/coverage.py points``                  The cover point lists alone (entry
                                                   ``cover_points``)
   ``scripts/cover_table.py``                      Table 14 of the top-level verification
                                                   document, rewritten from the same data
   ``make formal``                                 The proofs of ``dv/formal/sequencer`` and
                                                   ``dv/formal/transform``
   ==============================================  ==============================================

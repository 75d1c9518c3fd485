===============
Mutation tests
===============

1. Mutants
==========

A mutant is a deliberate test bug: one line of the RTL changed by one fixed
operator. ``scripts/mutants.py`` plants each mutant in a copy of the sources
under the build folder and runs the test named for it on that copy. The
files under ``rtl`` never carry a mutant, and the design has no switch that
selects one. A mutant is killed when its test fails.

The mutants are kept in one table, ``dv/mutants/mutants.tsv``. A row is
committed before its first run. Rows 9 to 23 are the exception, because they
were committed together with the results of their first run (section 3.3).
Table 1 lists the columns of the table.

.. table:: Table 1. Columns of the mutant table

   ==========  ==============================================================
   Column      Content
   ==========  ==============================================================
   id          Row number, never reused
   unit        Unit whose folder holds the line
   class       ``control`` or ``datapath``
   file        Source file, from the repository root
   line        Line number of the row's statement
   operator    Operator that made the fault
   old         Line as drawn, without its comment
   new         Line with the fault
   test        Test that must fail on the mutant
   ==========  ==============================================================

1.1 Drawing
-----------

``python3 scripts/mutants_draw.py UNIT`` adds rows until the unit holds its
share of control and datapath rows. The candidates are the code lines of the
unit's ``.sv`` files. Packages, bound checkers (``*_chk.sv``), generated
tables and the ASAP7 RAM tiles are left out, and so are declarations, port
lists and lines that only open or close a block. A line is control or datapath
by the words of its identifiers (for example ``valid``, ``state`` and
``count`` against ``re``, ``sum`` and ``data``). A line with as many of one as
of the other is not drawn.

A line is free when no row of ``mutants.tsv`` or ``removed.tsv`` holds it.
A draw puts every candidate line of a unit and class in order with ``shuf``
and a fixed random source, and the first free lines in that order that take
an operator become rows. Lines that hold rows stay in the list, so a later
draw of the same sources goes on with the order of the first one. Row 23
was drawn before the script worked this way, from an order of the free lines
alone (section 3.3). The operator of a line is chosen from
the operators that apply to it by a hash of its file, number and text. Table 2
lists the operators.

.. table:: Table 2. Operators

   ==========================  =================================================
   Operator                    Change
   ==========================  =================================================
   ``invert_condition``        ``if (c)`` becomes ``if (!(c))``
   ``swap_equality``           First ``==`` becomes ``!=``, or ``!=`` becomes ``==``
   ``widen_compare``           First ``<`` or ``>`` becomes ``<=`` or ``>=``
   ``increment_to_decrement``  First ``+ 1`` becomes ``- 1``
   ``flip_constant``           First one-bit constant is inverted
   ``drop_term``               A term after ``&&`` or ``||`` is removed
   ``stuck_at_zero``           Right-hand side of an assignment becomes ``'0``
   ``add_to_subtract``         First ``+`` becomes ``-``, datapath lines only
   ==========================  =================================================

The test of a row comes from the unit's entry in ``UNITS`` of the draw
script. A file can have its own test, other lines get the test of their
class, and a line that names ``rst_n`` or sits under ``if (!rst_n)`` gets the
unit's reset test. The test may be set by hand before the row's first run
where the rule picks a test that does not reach the line.

The test of a row names an entry of ``dv/testlist.txt``. A row of the
transform or detect unit runs the entry ``transform_TEST`` or
``detect_TEST``, and any other row the entry ``TEST``, ``top_TEST`` or
``formal_TEST``, whichever exists first. The mutant runs exactly the command
that CI runs for that entry.

1.2 Table rules
---------------

Rows are only added. A row leaves the table only when its mutant does not
build or its line is gone from the sources, and it then moves to
``dv/mutants/removed.tsv`` with the reason, so that a later draw skips its
line. When a change moves the statement of a row, the row's line number is
moved to the line that now holds the unchanged statement. Until then,
``scripts/mutants.py`` plants the row on the only line that holds its old
text. A row whose mutant survives keeps its line and gets a test that kills
it, or is shown equivalent in
``dv/mutants/waivers.tsv``, which may hold at most two rows, each with a
reason.

1.3 Shares
----------

The 30 rows are split over the units as Table 3 shows. Half of them are
control rows. A unit's rows join the run once its own tests pass.

.. table:: Table 3. Shares of the units

   ================================  =======  ========  =========
   Unit                              Control  Datapath  State
   ================================  =======  ========  =========
   Transform                         4        4         Drawn
   Sequencer                         3        1         Drawn
   Host                              3        1         Drawn
   Capture                           2        2         Drawn
   Common wrappers (``rtl/common``)  1        1         Drawn
   Detect                            1        3         Drawn
   Spectrum store                    1        1         Drawn
   Replica                           0        2         Drawn
   Total                             15       15
   ================================  =======  ========  =========

The detect, store and replica rows were drawn after the timing changes of
those units and committed before their first run. Detect rows run the detect
testbench (``dv/detect/run_detect_tests.py``) at the ``nb_200`` size, and the
store and replica rows run top-level tests.

2. Runs
=======

``make ci`` runs the whole table in five entries of ``dv/testlist.txt``.
``mutants.1`` to ``mutants.4`` each run one part of the rows
(``python3 scripts/mutants.py run --part K/4``), a part taking whole tests
so that each baseline runs once, and ``mutants`` gives the verdict over the
four parts (``scripts/mutants.py report --parts 4``) and prints the counts.
``make mutants`` runs the same five entries alone, and
``scripts/mutants.py run`` runs every row in one process (``--rows`` picks
rows by id).

2.1 Schema copy
---------------

Every row whose test runs through the top-level, transform or detect runner
is planted in one copy of ``rtl``, ``dv``, ``scripts`` and the ``Makefile``,
the schema copy under ``$AQ_BUILD/mutants/schema``. There each row's line
holds both its fault and its old text, and a selector picks one. The
selector is the variable ``aq_mutant_pkg::active``, read from the plusarg
``+aq_mutant=ID`` at time zero, and zero without it. The package that holds
it is added to the copy's ``aq_pkg.sv``. The runners pass the environment
variable ``AQ_SIM_PLUSARGS`` to every simulation, which is how a run selects
its row. Table 4 gives the forms of a line in the schema copy.

.. table:: Table 4. Lines of the schema copy

   =================================  =======================================================
   Old line                           Line in the schema copy
   =================================  =======================================================
   Statement ``S;``                   ``begin if (active == ID) F; else S; end``
   ``if (C) S;``                      ``if (C) begin if (active == ID) F; else S; end``
   ``if (C) begin``                   ``if ((active == ID) ? (F) : (C)) begin``
   ``assign X = E;``                  ``assign X = (active == ID) ? F : (E);``
   =================================  =======================================================

Here ``F`` is the row's faulty statement, condition or expression, and
``active`` is ``aq_mutant_pkg::active``.

The faulty statement keeps the width and form it has in the mutant, so a
selected row behaves as its one-line copy would. A row whose line has
another form gets the result ``no-schema``, which is not a kill. The
files under ``rtl`` never hold a selector. The copy is made once for a given
table and source tree, and its stamp lists the rows it holds.

Each model is built once for the schema copy, and every run of a row is then
one simulation. Top-level tests run there on models without coverage
(``--no-coverage``), which simulate twice as fast with the same checks and
assertions, compiled at -O1 (``--quick-build``) because each serves only a
few short runs. A test first runs on the schema copy with the selector at zero
(the baseline). Its rows run only when that baseline passes, one after the
other, with the build folder of the schema copy.

2.2 Own copies
--------------

The rows of the two proofs and of the wrapper testbenches (Table 5) are
planted each in its own copy, with its own build folder, and run the command
of the test's entry. The baseline of such a test runs on an unchanged copy.
Every build of an own copy goes through one ccache folder,
``$AQ_BUILD/mutants/ccache``.

Most tests are those of the unit runners. Table 5 lists the other tests that
rows name, for the shared wrappers and for rows that no runner test could
kill.

.. table:: Table 5. Tests outside the unit runners

   ==================  =======================================  ============================================
   Test                Source                                   Check
   ==================  =======================================  ============================================
   ``async_fifo``      ``dv/common/tb_aq_async_fifo.sv``        Asynchronous FIFO testbench, seeds 1 to 3
   ``sync``            ``dv/mutants/tb_aq_sync.sv``             Three ``aq_sync`` builds with non-zero reset
                                                                values against a delay-line model under
                                                                random resets, seeds 1 and 2
   ``seq_saturated``   ``dv/mutants/aq_seq_job_sat.sby``        k-induction proof (depth 24) that a record
                                                                carries SATURATED as the loop and detect
                                                                flags gave it with the detect result
   ``fetch_chip``      ``dv/mutants/aq_host_fetch_chip.sby``    k-induction proof (depth 8) that
                                                                ``aq_host_fetch`` writes the chip buffer
                                                                once per chip beat, in the next clock and
                                                                with the beat's data, and never otherwise
   ``zero_power``      ``dv/mutants/top_mutant_tests.py``       Wideband job on all-zero input: ZERO_POWER
                                                                in the record, in IRQ_STATUS and on ``irq``
   ``abort_waiting``   ``dv/mutants/top_mutant_tests.py``       Abort of a job that waits for its block:
                                                                ABORTED record and ABORT_SEQ
   ==================  =======================================  ============================================

A mutant has a wall-clock limit of four times its baseline time, and at least
300 s. Table 6 lists the results a row can get.

.. table:: Table 6. Results

   ==================  ==============================================================
   Result              Meaning
   ==================  ==============================================================
   killed              The test failed, an assertion or a testbench cycle watchdog
                       included, or the proof found a counterexample
   survived            The test passed on the mutant
   timeout             The wall-clock limit of the run or of the test runner ran out
   no-build            The copy that holds the mutant did not compile
   undecided           The proof neither failed nor passed
   line-gone           The old text is not found in the copy
   no-schema           The row's line has a form that the schema copy does not take
   baseline-fail       The test fails without the mutant, so the row is not run
                       (likewise ``baseline-timeout``, ``baseline-no-build`` and
                       ``baseline-undecided``)
   ==================  ==============================================================

Only ``killed`` counts as a kill, and a crash of the script fails the run.
The verdict passes only when every row is killed or listed in
``waivers.tsv``, and the waiver file holds at most two rows, each with a
reason. A part writes ``results_partK.tsv`` (a whole run ``results_all.tsv``)
and a log per baseline and per mutant under ``$AQ_BUILD/mutants``, and the
verdict prints the figures ``mutants killed`` per unit and in total.

3. Results
==========

Table 7 lists the rows and their results in the last complete run of the
mutant entries, the ``mutants`` entries of a ``.ci/run`` on three cores on
the present RTL. All 30 rows were killed, and none is waived. The run before
it, ``make mutants JOBS=2`` with the top-level models of the schema copy
compiled at -O2 (before ``--quick-build``), killed every row as well, with
rows 13 and 14 on lines 177 and 244. The first failures of those two runs
were not compared.

.. table:: Table 7. Mutants and results

   ==  =========  ========  ======================  ===================================  ==============  ======  ================
   id  Unit       Class     Operator                Line                                 Test            Copy    Result
   ==  =========  ========  ======================  ===================================  ==============  ======  ================
   1   Transform  control   flip_constant           aq_xf_locate.sv:84                   reset           schema  killed
   2   Transform  control   increment_to_decrement  aq_xf_walk.sv:133                    reduced         schema  killed
   3   Transform  control   stuck_at_zero           aq_xf_bank_xbar.sv:125               reduced         schema  killed
   4   Transform  control   invert_condition        aq_xf_compute.sv:215                 reset           schema  killed
   5   Transform  datapath  stuck_at_zero           aq_xf_p16.sv:335                     reduced         schema  killed
   6   Transform  datapath  add_to_subtract         aq_xf_p16.sv:185                     reduced         schema  killed
   7   Transform  datapath  stuck_at_zero           aq_xf_r5.sv:171                      corners         schema  killed
   8   Transform  datapath  widen_compare           aq_xf_r5.sv:136                      corners         schema  killed
   9   Sequencer  control   stuck_at_zero           aq_seq_loop.sv:248                   back_to_back    schema  killed
   10  Sequencer  control   stuck_at_zero           aq_seq_slots.sv:224                  disparate       schema  killed
   12  Sequencer  datapath  stuck_at_zero           aq_seq_job.sv:497                    seq_saturated   own     killed
   13  Host       control   invert_condition        aq_host_regs.sv:176                  reset_engine    schema  killed
   14  Host       control   stuck_at_zero           aq_host_regs.sv:245                  registers       schema  killed
   15  Host       control   flip_constant           aq_host_fetch.sv:274                 fetch_chip      own     killed
   16  Host       datapath  stuck_at_zero           aq_host.sv:141                       zero_power      schema  killed
   17  Capture    control   flip_constant           aq_capture_writer.sv:420             reset_frontend  schema  killed
   18  Capture    control   invert_condition        aq_capture_writer.sv:419             reset_frontend  schema  killed
   19  Capture    datapath  stuck_at_zero           aq_capture_packer.sv:95              basic           schema  killed
   20  Capture    datapath  stuck_at_zero           aq_capture.sv:235                    basic           schema  killed
   21  Common     control   stuck_at_zero           aq_async_fifo.sv:141                 async_fifo      own     killed
   22  Common     datapath  stuck_at_zero           aq_sync.sv:56                        sync            own     killed
   23  Sequencer  control   stuck_at_zero           aq_seq_job.sv:297                    abort_waiting   schema  killed
   24  Detect     control   flip_constant           aq_detect_lane.sv:81                 nb_200          schema  killed
   25  Detect     datapath  add_to_subtract         aq_detect_lane.sv:232                nb_200          schema  killed
   26  Detect     datapath  stuck_at_zero           aq_detect_merge.sv:236               nb_200          schema  killed
   27  Detect     datapath  stuck_at_zero           aq_detect_lane.sv:240                nb_200          schema  killed
   28  Replica    datapath  flip_constant           aq_replica_carrier.sv:68             basic           schema  killed
   29  Replica    datapath  stuck_at_zero           aq_replica.sv:84                     basic           schema  killed
   30  Store      control   invert_condition        aq_spectrum_store.sv:623             back_to_back    schema  killed
   31  Common     datapath  stuck_at_zero           aq_mul.sv:174                        basic           schema  killed
   ==  =========  ========  ======================  ===================================  ==============  ======  ================

The run took 945 s of wall time with two jobs and 1,836 s of processor
time, on eight cores that a layout shared. In the last ``.ci/run``, with the
models of the schema copy compiled at -O1, the four parts again killed all
30 rows and took 1,785 s of processor time on eight cores shared with a
layout, and 1,488 s in the run on two cores. The four parts took 520, 376,
777 and 164 s of processor time. Most of it went to the three model builds
of the schema copy and to the tests ``reset_frontend`` (its baseline and
row 18, which fails only at the end, 231 s and 170 s) and ``zero_power``
(its baseline with the wideband build, 226 s).

3.1 Survivors
-------------

Six rows survived their first test. Rows 10, 12, 15, 16 and 22 now name a
test that kills them, and row 28 keeps ``basic``, which was made stricter.

* Row 10 sets the slot probe index to zero, which only matters in a group of
  more than one block. ``back_to_back`` runs jobs of one block only, so the row
  now names ``disparate`` (T = 4).
* Row 12 clears the SATURATED flag of the record. Every passing top-level
  test expects the flag clear, and ``clip_reuse``, which allows either value,
  is a known issue, so no top-level test can see the fault. The row now names
  ``seq_saturated``, a
  k-induction proof (depth 24) of ``aq_seq_job`` that the record carries
  SATURATED exactly when the loop or detect flag was set with the detect
  result. It uses the harness of the sequencer proofs and binds its own
  checker, ``dv/mutants/aq_seq_job_sat_prove.sv``, into it.
* Row 15 resets ``chip_wr.valid`` to 1, which writes one word into the
  replica chip buffer in the first clock after reset. Every job refills its
  buffer before the replica reads it, so no top-level test can see it. The
  row now names ``fetch_chip``, a k-induction proof over ``aq_host_fetch``
  alone with free AXI read, job queue and reset inputs.
* Row 16 clears the ZERO_POWER interrupt event. Narrowband samples are never
  zero, so only a wideband job on all-zero input gives a zero grid, and the
  only such test (``wb_zero_constant``) was a known issue when the row was
  drawn. The row now names
  ``zero_power`` in ``dv/mutants/top_mutant_tests.py``, which runs that job
  alone and checks the record, IRQ_STATUS and the ``irq`` output.
* Row 22 resets the synchronizer stages to zero instead of RESET_VALUE. Every
  instance in the design uses the default of zero, so the FIFO testbenches
  cannot see it. The row now names ``sync``, the testbench
  ``dv/mutants/tb_aq_sync.sv``, which checks three ``aq_sync`` builds with
  non-zero reset values against a delay-line model under random resets.

* Row 28 inverts the carry out of the low half of the carrier phase. At the
  offset words of ``basic`` the carrier drifts by about 34 Hz, which moves the
  record by less than its tolerance, and the data transforms still matched
  their wipe-off to the 0.999 correlation that names a transform's kind. The
  top-level checker now also compares every code and data transform input
  with the model's replica and wipe-off and asks for 40 dB (55 dB is measured
  on the design), so ``basic`` kills the row (32 dB on the mutant).

Row 11 did not build (``'0`` assigned to an enum state) and moved to
``removed.tsv``. A second draw of the sequencer's control lines then added
row 23. Its rule test was ``back_to_back``, which has no abort, so it was set
to ``abort_waiting`` in ``dv/mutants/top_mutant_tests.py`` before its first
run. That test aborts a job that waits for its block and checks the ABORTED
record and ABORT_SEQ.

3.2 Waivers
-----------

No row is waived, and ``dv/mutants/waivers.tsv`` holds only its header.

3.3 Table history
-----------------

No row has been redrawn. When every multiplier became two-stage, rows 7, 27
and 31 took the same fault on the line that now does their job, with a new
text or file (Table 8), and row 31 now counts as a common row, although it was
drawn as a store row. Every other row keeps the file, old text and new text
that it had when it was first committed, and rows have only been added. Row 11 is the only row that left the table, because its mutant
did not build, so it never ran against its test. No survivor left the table,
so no row has come back.

Rows 9 to 31 are exactly the rows that the draw gives on the committed
sources they were drawn from, with row 23 drawn once row 11 is in
``removed.tsv``. Row 23 is not the line that came next in the first order of
the sequencer's control lines (line 310 of ``aq_seq_loop.sv``), because the
second draw shuffled the free lines again. The draw script now keeps the
first order, with the lines of earlier rows in it, so a later draw of the
same sources goes on where the first one stopped. Rows 1 to 8 cannot be
reproduced in this way. The draw does not give them from the transform RTL of the time
they were committed, and line 76, where row 1 was first recorded, never held
its statement in a committed source.

Rows 9 to 23 were committed together with the results of their first run,
the tests written for their survivors and the removal of row 11, so their
rule tests appear in no commit. Rows 1 to 8 and 24 to 31 were committed
before any recorded run. No run log is committed, and the results of every
run, the survivals of section 3.1 included, are recorded in this document
only.

Table 8 lists every change to a row after its draw. A line change keeps the
statement's text, and the old text sits on the new line.

.. table:: Table 8. Changes to rows after their draw

   ===  ==========  ============  =============  =========================================
   Row  Change      Before        After          Reason
   ===  ==========  ============  =============  =========================================
   1    Line        76            84             Line 76 never held the statement
   5    Line        337           327            Three-stage multipliers and the shared
                                                 kernel pipeline
   6    Line        199           187            As row 5
   7    Line        182           168            Shared kernel pipeline
   8    Line        146           132            Shared kernel pipeline
   10   Test        back_to_back  disparate      Survived its first run
   12   Line        464           497            Epoch counter
   12   Test        basic         seq_saturated  Survived its first run
   15   Test        reset_engine  fetch_chip     Survived its first run
   16   Test        basic         zero_power     Survived its first run
   17   Line        376           380            Eight-bit CAP_BLOCKS
   18   Line        375           379            Eight-bit CAP_BLOCKS
   20   Line        223           226, then 225  Epoch counter, then the registered
                                                 snapshot read
   22   Test        async_fifo    sync           Survived its first run
   23   Line        264           297            Epoch counter
   23   Test        back_to_back  abort_waiting  Rule test has no abort, set before the
                                                 first run
   28   Test check  basic         basic          Survived its first run, so ``basic``
                                                 gained the transform input check
   30   Line        622           623            Store shift views indexed by unsigned
                                                 bits
   5    Line        327           335            Two-stage multipliers
   6    Line        187           185            Two-stage multipliers
   7    Line, text  168           171            Two-stage multipliers, and the formatter
                                                 dropped the alignment spaces of the
                                                 statement
   8    Line        132           136            Two-stage multipliers
   24   Line        88            81             Two-stage lane power
   25   Line        292           232            Two-stage lane power
   27   Line, text  300           240            Two-stage lane power, so the saturation
                                                 stage is now ``valid[5]``
   28   Line        69            68             Two-stage wipe-off
   13   Line        162           168            ABORT write answered after its outcome
   14   Line        229           235            As row 13
   13   Line        168           174            START held while the sample FIFO is in
                                                 reset
   14   Line        235           241            As row 13
   17   Line        380           420            Words cut at a block end
   18   Line        379           419            As row 17
   19   Line        57            95             As row 17
   20   Line        225           235            As row 17
   13   Line        174           177            Reads wait on an offered write
   14   Line        241           244            As row 13
   31   File, unit  41            153            The store's products are formed in the
                                                 shared multiplier, so the row moved from
                                                 ``aq_store_mult.sv`` (store) to the
                                                 product register of ``aq_mul.sv``
                                                 (common), which now does its job
   31   Line        153           174            The shared multiplier's tree is built by
                                                 generate loops
   13   Line        177           176            START refused with SLVERR rather than
                                                 held
   14   Line        244           245            As row 13
   ===  ==========  ============  =============  =========================================

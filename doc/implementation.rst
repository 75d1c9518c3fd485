=========================================
Anticosti-ACQ implementation and sign-off
=========================================

1. Design
=========

Anticosti-ACQ is signed off on the ASAP7 PDK with the stock OpenROAD flow
scripts, which the targets of Table 1 run from ``$FLOW_HOME`` with the
configuration ``syn/config.mk`` and the constraints ``syn/constraints.sdc``.
The engine clock clk runs at 600 MHz (1,666 ps), and fe_clk at 5 MHz
(200,000 ps) in the narrowband build or 20 MHz (50,000 ps) in the wideband
build. When ``AQ_ASAP7`` is defined, the RAM wrappers map every array of more
than 4,096 bits to the platform's RAM macros, and smaller arrays are built
from flip-flops. Synthesis is timed at the slow corner (WC), and a layout at
WC and at the fast corner (BC).

The whole design of each build has been synthesized and simulated at gate
level, but it has not been laid out. A layout of 60,000 cells needs about
18 GB, so the design is laid out in partitions of up to about 50,000 cells
(section 4). A release needs a passing layout of every unit, whole or through
partitions that together hold all of its logic. None of these steps is part
of ``make ci``, whose run time is given in section 5.

Table 1 lists the steps and the targets that run them.

.. table:: Table 1. Sign-off steps

   ==============================  ==============================================  =======
   Step                            Target                                          Section
   ==============================  ==============================================  =======
   Synthesis of aq_top             ``make synth``, ``make synth SYN_BUILD=wb``     2
   Netlist from X through reset    ``make gate-reset``                             3
   Top-level tests on the netlist  ``make gate-top``                               3
   Layout of one partition         ``make pnr``                                    4
   Check of a finished layout      ``make pnr-report``                             4
   Run time of make ci             ``.ci/run``                                     5
   ==============================  ==============================================  =======

2. Synthesis
============

``make synth`` runs the flow up to a timing report at the slow corner.
``SYN_BUILD`` selects the narrowband (``nb``, the default) or wideband
(``wb``) ``aq_top``, with its file list, ``WIDEBAND`` value and fe_clk period,
and the netlist and logs are left in ``build/syn/aq_top_nb`` or
``build/syn/aq_top_wb``. ``SYN_TOP``, ``SYN_FLIST`` and ``SYN_PARAMS`` select
another top, such as a unit through its flat-port shell, which is how the
partitions of section 4 are sized.

The report ``syn/report.tcl`` compares the period of clk, and of fe_clk where
the top has that port, with the sign-off periods of section 1 for the build.
``syn/config.mk`` exports these as ``AQ_SIGNOFF_CLK_PERIOD`` and
``AQ_SIGNOFF_FE_PERIOD``, with the build taken from ``WIDEBAND=1`` in
``SYN_PARAMS`` or the file list. They do not follow ``SYN_CLK_PERIOD`` or
``SYN_FE_PERIOD`` and cannot be set on the command line. A missing clock, or
a period more than 0.01 ps from its sign-off value, fails the report, which
ends with ``RESULT: synth <top> pass`` or ``fail``, and ``make synth`` fails
unless it reads the pass. The period is the only pass condition of
synthesis. Slack before placement is reported and does not fail the run.
``make synth`` and ``make pnr`` take the fe_clk period from ``WIDEBAND=1``
in ``SYN_PARAMS`` in the same way.

Table 2 gives the figures of ``make synth`` and ``make synth SYN_BUILD=wb`` on
the full-size designs, before placement and with ideal clocks. Both runs are
of the RTL with the repaired capture, the refusal of a START while the sample
FIFO is in reset and the generate-loop form of ``aq_mul`` (commit
``9ec89f9``). Paths from the reset ports are left out of the setup figures,
because placement buffers the reset nets.

.. table:: Table 2. Synthesis of aq_top

   ============================================  ==============================  ======================================  ==================
   Figure                                        Narrowband, ``make synth``      Wideband, ``make synth SYN_BUILD=wb``   Target
   ============================================  ==============================  ======================================  ==================
   Standard cells                                374,295                         384,497                                 None
   Macros                                        405 (85 fakeram7_2048x39, 320   413 (90 fakeram7_2048x39, 323           None
                                                 fakeregfile_128x64)             fakeregfile_128x64)
   Area                                          428,119 um2 (macros 377,780     447,181 um2 (macros 395,557 um2)        None
                                                 um2)
   Worst setup slack at 600 MHz                  +130.6 ps                       +117.5 ps                               0 ps or better
   Setup TNS                                     0 ps, no failing endpoint       0 ps, no failing endpoint               0 ps
   Worst hold slack, fast corner, ideal clocks   -6.8 ps                         -6.8 ps                                 Repaired in layout
   Run time and peak memory of ``make synth``    30 min, 1.9 GB                  31 min, 2.2 GB                          None
   Clock periods, checked by the report          clk 1,666 ps, fe_clk            clk 1,666 ps, fe_clk 50,000 ps          Those of section 1
                                                 200,000 ps
   ============================================  ==============================  ======================================  ==================

Run times are wall-clock times on a shared eight-core machine, with
``SYN_CORES=2`` and a layout running beside them. The reset ports, left out
above, have a worst setup slack of +20.5 ps (narrowband) and +61.8 ps
(wideband) before placement buffers their nets.

In both builds the worst path is a port-to-port path of the register port,
from ``s_axil_awvalid`` to ``s_axil_arready``, which the default budgets of
40 % on both sides leave 333 ps. A read waits for a write offered in the same
clock, so the write valids reach the read handshake. No address or data bit
reaches a ready output, because the refusal of a START gates registers only.
The worst register paths are the first stages of the radix-5 twiddle
multipliers, from the Winograd core's ``out_re`` to ``low_s1`` of
``u_mul_re`` in ``g_cmul[2]`` (+154.0 ps, narrowband), and the sixteen-point
kernel's sum to its result register (+159.5 ps, wideband). These paths were
listed by a timing script run on the netlists of the two runs, outside the
make targets.

The same RTL with the START decoded into the handshake instead (the register
port then held the START write while the FIFO was in reset) met the clock by
+17.9 ps in the narrowband build and missed it by 29.2 ps in the wideband
build, on ``s_axil_awaddr[7]`` to ``s_axil_wready``, before the
generate-loop form of ``aq_mul``. A first run of the refusal (commit
``c85d8ea``), which also refused a stop written with the START bit, gave
+29.9 ps (373,863 cells) and +152.0 ps (384,724 cells) on the same
port-to-port path, so that path moves by about 100 ps between netlists of
nearly the same logic.

Before every multiplier spanned two stages, the narrowband build met the
clock by only +30.8 ps (374,790 cells) and the wideband build by +113.6 ps
(387,007 cells). The worst narrowband path then ran in lane 3 of the store's
conjugate product, from the read register ``x_word`` through the first stage
of a multiplier to its ``low_product`` register.

An earlier narrowband run missed 600 MHz by 2,096 ps, mostly on the detect
lane index, the transform multipliers and the store bank enables, and those
paths were then pipelined or duplicated.

``aq_top`` has not been laid out, so a path between units is timed only here,
before placement. The layout partitions see their neighbours only through
the port budgets of section 4.3.

The runs of Table 2 were checked by the period check, and so were the rerun
of the cell sum (section 4.1), the host row of Table 7, the host layout of
Table 9 and the fifth capture layout (section 4.6). Every other run recorded in this document predates it. The periods of those runs are known only as the defaults of the
commands given. Before the check, no command in this document or in the
history of the repository set ``SYN_CLK_PERIOD`` or ``SYN_FE_PERIOD``.
``SYN_CLK_PERIOD`` has been 1,666 ps in ``syn/config.mk`` since the flow was
added, and ``make synth SYN_BUILD=wb`` has passed an fe_clk period of
50,000 ps since ``SYN_BUILD`` was added, before the first wideband run was
recorded. The reports of these runs printed the clk period beside the worst
setup slack but compared none, and no run log is kept, so no committed record
shows that they used the defaults. The periods that the tables of sections 2
and 4 give for them are those defaults.

3. Gate-level simulation
========================

Two checks run on the netlist that ``make synth`` leaves, with behavioral
models of the two RAM macros in ``syn/models``. Both need ``FLOW_HOME`` and a
finished ``make synth`` of the same build. ``GATE_BUILD`` selects the build,
as Table 3 gives.

.. table:: Table 3. Gate-level builds

   ==================  ==============================  ==================================  ========================================  ==================
   ``GATE_BUILD``      Netlist from                    Top-level tests (``GATE_TESTS``)    Reset register list (``GATE_REGISTERS``)  Output folder
   ==================  ==============================  ==================================  ========================================  ==================
   ``nb`` (default)    ``make synth``                  ``registers``, ``basic``            ``dv/gate/reset_registers.txt``           ``build/gate``
   ``wb``              ``make synth SYN_BUILD=wb``     ``wb_registers``, ``wb_basic``      ``dv/gate/reset_registers.txt``           ``build/gate_wb``
   ==================  ==============================  ==================================  ========================================  ==================

``make gate-top`` fails a test of the other build before it reads the
netlist. A netlist of the wrong build also fails ``registers`` and
``wb_registers``, which read the build register.

3.1 Results
-----------

Table 4 gives the last run of each check. Both netlists are those of
section 2, made from the present RTL (374,790 standard cells and 405 macros
narrowband, 387,007 and 413 wideband).

.. table:: Table 4. Gate-level runs

   ============================  ================================================  ==========================  ==========================  ==============================  ===========
   Check                         Target                                            Simulator and cells         Result                      Run time                        Peak memory
   ============================  ================================================  ==========================  ==========================  ==============================  ===========
   Reset from X, narrowband      ``make gate-reset``                               Icarus Verilog, the flow's  Pass, 2,337 checks, none    2.6 min (compile 89 s, run 61   4.2 GB
                                                                                   ASAP7 Verilog cell models   unknown                     s)
   Top-level test registers      ``make gate-top GATE_TESTS="registers basic"``    Verilator, flat netlist of  Pass, 495 cycles            29 min (netlist rewrite 178 s,  5.1 GB
                                                                                   Liberty functions                                       model build 1,543 s, run 2 s)
   Top-level test basic          The same run                                      Verilator, flat netlist of  Pass, one job from          742 s (model of the run above)  0.03 GB
                                                                                   Liberty functions           descriptor to record,
                                                                                                               261,976 cycles
   Reset from X, wideband        ``make gate-reset GATE_BUILD=wb``                 Icarus Verilog, the flow's  Pass, 2,333 checks, none    2.4 min (compile 78 s, run 60   4.4 GB
                                                                                   ASAP7 Verilog cell models   unknown                     s)
   Top-level test wb_registers   ``make gate-top GATE_BUILD=wb``                   Verilator, flat netlist of  Pass, 495 cycles            33 min (netlist rewrite 178 s,  5.6 GB
                                                                                   Liberty functions                                       model build 1,823 s, run 2 s)
   Top-level test wb_basic       The same run                                      Verilator, flat netlist of  Pass, one job from          37 min (model of the run        0.03 GB
                                                                                   Liberty functions           descriptor to record,       above)
                                                                                                               1,251,581 cycles
   ============================  ================================================  ==========================  ==========================  ==============================  ===========

Both narrowband tests ran in one ``make gate-top`` of 41 minutes and both
wideband tests in one ``make gate-top GATE_BUILD=wb`` of 71 minutes, in which
the second test used the model built for the first. The records of ``basic``
and ``wb_basic`` match the float64 model in every field but the power
mantissas, which differ by at most 0.0036 dB. On the shared machine the
narrowband model simulated 353 cycles per second and the wideband model 558,
where an earlier, less loaded run of the narrowband model gave 1,042. Run
times are wall-clock times on the shared machine of section 2, with two cores
allowed. Peak memory is the largest resident set of one process, from
``/usr/bin/time -v`` and from sampling every 2 s.

No other top-level test has run on a netlist. A model build with the netlist
rewrite takes 29 minutes (narrowband) and 33 minutes (wideband), and the
models simulate a few hundred to about 1,000 cycles per second, so the longer
top-level tests have not been run at gate level.

3.2 Reset check
---------------

``make gate-reset`` starts every flip-flop and macro output at X in Icarus
Verilog, with the ASAP7 cell models of the flow, holds the inputs idle, and
releases ``rst_n`` after 16 clocks and ``fe_rst_n`` after 4 front-end clocks.
It then requires every output port of ``aq_top`` to be known at the release
and over the next 64 clocks, and the flip-flops of the control registers in
``dv/gate/reset_registers.txt`` to be known at the release and at the end.
The list holds 29 registers of the sequencer, the host fetch, record and
register units, the capture writer and packer, and the transform sequencer,
and a listed name that matches no flip-flop fails the check. The registers
have the same names in both builds and come to 96 flip-flops in the
narrowband netlist and 94 in the wideband netlist, whose packer fill count is
two bits narrower.

On copies of the testbench with one output (``m_axi_arvalid``) or one state
bit (``u_sequencer.u_job.state[2]``) forced to X, the check failed on the
narrowband netlist as it should. On the wideband netlist a copy with that
state bit forced to X and a copy of the list with one name that matches no
flip-flop failed together in one run, with the name reported and 338 of 2,333
checks unknown, among them three bits of the job state and the write address
and write data outputs.

3.3 Top-level tests on the netlist
----------------------------------

``make gate-top`` runs the top-level tests of ``GATE_TESTS`` on the netlist
with the testbench of the RTL tests. The transform monitor and the bound
checkers are left out, because they bind into RTL hierarchy that the netlist
no longer has. The records are still compared with the float64 model, and the
memory traffic, register port and interrupt checks stay on. The transform
SQNR, span and schedule checks and the exact detect check therefore run on
the RTL only, and a test that waits on the transform monitor (``WAITXF``)
fails at gate level. In ``basic`` the record names cell 27 and code phase
index 1,235, and in ``wb_basic`` cell 27 and code phase index 4,938, as the
model does. ``GATE_WALL_LIMIT`` sets the wall-clock limit of each simulation
(4 hours by default).

Verilator does not get through the flow's Verilog cell models, which make the
netlist hundreds of thousands of instances of small modules. A build with
them was still in module inlining after 90 minutes. ``make gate-top``
therefore has Yosys rewrite the netlist first, in the model folder
(``tb_nb_gate`` or ``tb_wb_gate`` under ``build/models/top``):

1. The Liberty files that synthesis maps to (the ASAP7 RVT files of the slow
   corner in the flow's platform folder) are read with their cell functions.
2. Every cell of the netlist is replaced by its Liberty function, and the
   netlist is flattened into one module of gates and flip-flops. A cell left
   without a function fails the step.
3. ``opt_clean -purge`` removes what drives nothing, which is the inverted
   state that each flip-flop's Liberty view also declares, and the names of
   the cell pins.
4. The module is written as assignments and always blocks, with the macros
   left as instances of the models in ``syn/models``.

No cell function is changed, and the Verilog cell models are not used. The
step gives one flip-flop for each DFFHQx4 cell of the netlist, as Table 5
gives.

.. table:: Table 5. Netlist rewrite

   ==========  ==========  ===========  ==============  ===========
   Netlist     Flip-flops  Assignments  Processor time  Peak memory
   ==========  ==========  ===========  ==============  ===========
   Narrowband  51,527      892,102      189 s           4.2 GB
   Wideband    51,124      980,140      177 s           4.2 GB
   ==========  ==========  ===========  ==============  ===========

Verilator then writes the narrowband model as 197 C++ files (179 MB) in
408 s and 5.0 GB, and the files are compiled with two processes in 1,087 s,
at -O1 for the code of each cycle and -O0 for the start-up code. By default
Verilator joins its C++ files into one file per build job, and an earlier
build with one job did not finish the compile of its single file of 92 MB.
``make gate-top`` therefore passes ``--output-groups 0``, so that every file
is compiled on its own. ``GATE_BUILD_JOBS`` sets Verilator's threads and
compiler processes (2 by default). The wideband model came to 224 files
(204 MB), written in 458 s and 5.3 GB and compiled with two processes in
1,840 s, while other jobs held the load average of the machine near 14.

3.4 Probe of an earlier netlist
-------------------------------

A probe run of ``basic`` on the netlist of an earlier RTL gave a wrong record
(cell 0 and exponent 26 against the model's cell 27 and exponent 12). That
RTL predates the unsigned index of the spectrum store's shift views, without
which synthesis leaves the read settings of negative shifts undefined while
Verilator simulates them as intended. This is the likely cause, and it was
fixed before the narrowband netlist of section 3.1 was made, but it was not
confirmed as the cause. The RTL of that netlist with the ASAP7 RAM wrappers
and the macro models in place of the behavioral RAMs passed ``registers`` and
``basic`` in Verilator. The present RTL, built the same way with the bound
checkers (the files of ``rtl/aq_rtl.f`` and ``dv/aq_chk.f``, the ASAP7
wrappers, the macro models and ``AQ_ASAP7`` defined, given to
``dv/top/run_top_tests.py`` through ``--standin``), passed ``registers``,
``basic`` and ``wb_basic``.

4. Layout
=========

4.1 Flow and pass conditions
----------------------------

``make pnr`` takes one partition through the flow to a routed layout, with
the configuration and constraints that ``make synth`` uses. The variables of
``make synth`` select the partition, for example a unit through its
flat-port shell in ``rtl/lint``::

   make pnr SYN_TOP=aq_sequencer_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0"

The flow runs under ``build/pnr/<top>`` (``PNR_WORK`` moves it) with
``PNR_CORES`` threads (4 by default). The script ``syn/pnr_report.tcl`` then
loads the final database with the extracted parasitics and prints the figures
of sections 4.4 and 4.5, and ``make pnr`` fails unless it ends with a pass.
``make pnr-report`` repeats the check on a finished run. A run passes only if
every condition of Table 6 holds, and a missing report, section or figure is
a failure.

.. table:: Table 6. Layout pass conditions

   ==========================  ================================================================================
   Check                       Pass condition
   ==========================  ================================================================================
   Routing                     Every signal net with two or more pins has a route
   Router DRC                  Zero violations in the last router iteration and in ``5_route_drc.rpt``
   Setup and hold, WC and BC   Worst slack 0 ps or better, with propagated clocks and extracted parasitics
   Clocks                      clk at 1,666 ps (600 MHz) and, where the partition has the port fe_clk, fe_clk
                               at 200,000 ps (5 MHz) or, in the wideband build, 50,000 ps (20 MHz), each within
                               0.01 ps. A missing clock fails.
   Port delays                 Every connected port that is not tied to a constant starts or ends a setup path
                               and a hold path, from its own minimum and maximum delay
   Clock crossings             Where fe_clk exists, every crossing bound of the constraints finds at least one
                               register
   ==========================  ================================================================================

The clock check reads the periods from the final constraints of the run and
compares them with the sign-off periods that ``syn/config.mk`` exports for
the build (section 2), which ``SYN_CLK_PERIOD`` and ``SYN_FE_PERIOD`` do not
change. A layout made at another period therefore fails even where it meets
timing, and so does ``make pnr-report`` on such a run, with or without the
override on its command line.

The cell sum was laid out again with the check, and the command below passes
with clk at 1,666 ps in 12 minutes and 1.4 GB. It gives every figure of the
cell sum column of Table 9 again. The same command with
``SYN_CLK_PERIOD=2000`` and its own ``PNR_WORK`` meets setup and hold at both
corners at 2,000 ps (+789.0 ps setup at WC, +58.7 ps hold at BC) and fails
the clock check::

   make pnr PNR_CORES=2 SYN_TOP=aq_detect_cell_sum SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS=

The host layout of Table 9 and the fifth capture run of section 4.6 were
checked as well. Every other run of
sections 4.2 to 4.7 predates the check. Those runs were
made by the commands given, which set no period, and ``make pnr`` has never
passed a period to the flow. The periods that the tables give for them are
therefore the defaults of ``syn/config.mk`` (section 2). The reports of the
runs that reached the final check printed the periods without comparing
them, and no run log is kept, so no committed record shows that the defaults
were used. The rerun of the cell sum repeats its slack figures, which a clk
period other than 1,666 ps would have changed, and that column at least
agrees with 1,666 ps.

The macros of a partition are placed by ``syn/macro_place.tcl``, which the
flow runs just before its own macro placer. The macros stand in columns of
back-to-back pairs, one in R0 and one in MY, so that the pin edge of every
macro faces a channel, and each column holds as many tiers as the core height
allows. The spare width and height are shared evenly among the channels and
the gaps between tiers, the core edges included. The script stops with an
error when a channel would be narrower than the two halos plus one vertical
routing track for each pin that faces it. Every macro is fixed, so the flow's
own placer finds nothing to place and skips. A partition without macros does
not run the script.

4.2 Partitions
--------------

A partition is a unit through its flat-port shell, possibly at reduced
parameters, or one of a unit's own sub-modules, which has flat ports and the
narrowband parameters by default. Table 7 gives the size of each candidate
from ``make synth`` with ``SYN_FLIST=syn/aq_syn_units.f`` and the top and
parameters shown, before placement and with ideal clocks, with the port
budgets of section 4.3 and the default clock periods of section 2. The rows
of the carrier lane, the transform kernels and twiddle multiplier, the store
product lane, the detect lane and result and the host are of the two-stage
multipliers in the earlier form of the ``aq_mul`` tree (section 5.1), except
the host, which is of the present RTL. The other rows (capture, whole replica, transform, radix-5 kernel,
store, detect, top-K list, cell sum, merge and sequencer) were run before
every multiplier spanned two stages, and the whole units among them contain
multipliers that have changed since. The capture and the cell sum were
synthesized again with the period check, and both passed with the figures
of their rows.

.. table:: Table 7. Synthesis of the candidate partitions

   =============================  ==============================================================  ==============  ======  =================  ===============================
   Unit or sub-module             Top and parameters                                              Standard cells  Macros  Worst setup slack  Clock periods
   =============================  ==============================================================  ==============  ======  =================  ===============================
   Capture, with the fe_clk side  ``aq_capture_flat``, ``WIDEBAND=0``                             13,518          40      +535.7 ps          clk 1,666 ps, fe_clk 200,000 ps
   Replica                        ``aq_replica_flat``, ``WIDEBAND=0``                             38,489          0       +280.1 ps          clk 1,666 ps
   Replica carrier lane           ``aq_replica_carrier``                                          3,140           0       +497.1 ps          clk 1,666 ps
   Transform                      ``aq_transform_flat``, ``N1=8 R5_DIGITS=4``                     122,955         40      +674.7 ps          clk 1,666 ps
   Transform                      ``aq_transform_flat``, ``N1=8 R5_DIGITS=2``                     154,368         0       +676.9 ps          clk 1,666 ps
   Radix-5 kernel                 ``aq_xf_r5``, ``N2=25``                                         75,795          0       +793.7 ps          clk 1,666 ps
   Radix-5 twiddle multiplier     ``aq_xf_cmul``, ``TW_W=19``                                     12,411          0       +260.0 ps          clk 1,666 ps
   Radix-5 Winograd core          ``aq_xf_wino5``                                                 16,619          0       +129.3 ps          clk 1,666 ps
   Eight-point kernel             ``aq_xf_p8``                                                    21,269          0       +743.9 ps          clk 1,666 ps
   Sixteen-point kernel           ``aq_xf_p16``                                                   66,283          0       +654.1 ps          clk 1,666 ps
   Two-point kernel               ``aq_xf_p2``                                                    23,859          0       +494.3 ps          clk 1,666 ps
   Spectrum store                 ``aq_spectrum_store_flat``, ``WIDEBAND=0``                      83,241          45      +251.6 ps          clk 1,666 ps
   Spectrum store                 ``aq_spectrum_store_flat``, ``WIDEBAND=0 R5_DIGITS=2``          106,340         5       +78.0 ps           clk 1,666 ps
   Spectrum store                 ``aq_spectrum_store_flat``, ``WIDEBAND=1 R5_DIGITS=2``          58,147          10      +188.3 ps          clk 1,666 ps
   Store product lane             ``aq_store_cmul``, ``LEFT_MAX=16 AMOUNT_W=5``                   7,853           0       +695.8 ps          clk 1,666 ps
   Detect                         ``aq_detect_flat``, ``WIDEBAND=0``                              104,975         280     +558.4 ps          clk 1,666 ps
   Detect                         ``aq_detect_flat``, ``WIDEBAND=1 R5_DIGITS=2``                  59,117          10      +454.8 ps          clk 1,666 ps
   Detect lane                    ``aq_detect_lane``                                              9,942           56      +710.4 ps          clk 1,666 ps
   Detect top-K list              ``aq_detect_topk``                                              6,041           0       +571.0 ps          clk 1,666 ps
   Detect cell sum                ``aq_detect_cell_sum``                                          1,267           0       +739.9 ps          clk 1,666 ps
   Detect merge                   ``aq_detect_merge``                                             19,419          0       +661.9 ps          clk 1,666 ps
   Detect result                  ``aq_detect_result``                                            9,536           0       +317.7 ps          clk 1,666 ps
   Sequencer                      ``aq_sequencer_flat``, ``WIDEBAND=0``                           11,533          0       +155.4 ps          clk 1,666 ps
   Host                           ``aq_host_flat``, ``WIDEBAND=0``                                8,646           0       +121.9 ps          clk 1,666 ps
   =============================  ==============================================================  ==============  ======  =================  ===============================

Fewer transform points do not make a unit smaller. An array of 4,096 bits or
less is built from flip-flops instead of a macro, so the store at 200 points
has more cells than at 5,000. The radix-5 kernel alone has 75,795 cells at
its shortest length, and the wideband detect still has 59,117. The transform
and detect are therefore split at their sub-modules. The replica and the
store are represented by one of the five identical lanes of their own
sub-modules, the carrier lane and the conjugate product, because the whole
replica (38,489 cells) and the smallest store whose banks are all macros (the
wideband build at 800 points, 58,147 cells) would each take longer than the
other partitions together.

Table 8 lists each partition, the reason for it and the state of its layout.

.. table:: Table 8. Partitions

   ==============================  ==============================================  ========================================  ==================================================
   Partition                       Top and parameters                              Why                                       Layout
   ==============================  ==============================================  ========================================  ==================================================
   Sequencer                       ``aq_sequencer_flat``, ``WIDEBAND=0``           Whole unit                                Pass, present constraints (second run)
   Host                            ``aq_host_flat``, ``WIDEBAND=0``                Whole unit, with the AXI ports            Pass, present RTL and constraints
   Capture                         ``aq_capture_flat``, ``WIDEBAND=0``             Whole unit with its 40 snapshot macros,   Pass, present RTL and constraints (fifth run,
                                                                                   the only partition with fe_clk and the    section 4.6)
                                                                                   clock crossings
   Replica carrier lane            ``aq_replica_carrier``                          One of five carrier NCO and wipe-off      Pass, two-stage multipliers (third run)
                                                                                   lanes
   Transform twiddle multiplier    ``aq_xf_cmul``, ``TW_W=19``                     One of the four identical multipliers of  Pass, two-stage multipliers
                                                                                   the radix-5 kernel
   Transform eight-point kernel    ``aq_xf_p8``                                    The narrowband power-of-two kernel        Pass, earlier constraints and RTL. Not laid
                                                                                                                             out on the two-stage multipliers
   Transform Winograd core         ``aq_xf_wino5``                                 The rest of the radix-5 kernel's          Pass, two-stage multipliers (third run; the first
                                                                                   arithmetic                                failed hold at BC by 1.4 ps)
   Transform two-point kernel      ``aq_xf_p2``                                    The two twiddled radix-2 butterflies of   Pass, present constraints, before the two-stage
                                                                                   the wideband 32-point pass                multipliers. Not laid out again
   Transform sixteen-point kernel  ``aq_xf_p16``                                   The split-radix 16-point kernel of the    Not run
                                                                                   wideband build
   Store product lane              ``aq_store_cmul``, ``LEFT_MAX=16 AMOUNT_W=5``   One of five conjugate multipliers, with   Pass, two-stage multipliers (third run)
                                                                                   the parameters of the store
   Detect lane                     ``aq_detect_lane``                              One of five lanes, at full size with      Pass, two-stage multipliers (third run; the first
                                                                                   seven accumulator slots of 1,000 words    was stopped in detailed routing)
   Detect merge                    ``aq_detect_merge``                             Whole sub-module                          Pass, present constraints
   Detect result                   ``aq_detect_result``                            Whole sub-module                          Pass, earlier constraints and RTL. Not laid out
                                                                                                                             on the two-stage multipliers
   Detect top-K list               ``aq_detect_topk``                              One of five lists                         Pass, present constraints (second run)
   Detect cell sum                 ``aq_detect_cell_sum``                          Whole sub-module                          Pass, present constraints
   ==============================  ==============================================  ========================================  ==================================================

Some logic is in no partition, because it shares a module with a larger
sub-module or its partition was not run. It comprises the transform's own
sequencer, address generator, bank crossbar, banks and maximum tracker, the
rounding and twiddle lookup of the kernels and the Winograd core, the
replica's word fetch, code generators and beat control, the store's banks,
settings table, narrowing and scan, and the merge, job state, exponent table
and context registers of ``aq_detect``. The hierarchical layouts of
section 4.7 would cover it, and have not been run.

The whole replica (38,489 cells), the whole store (58,147 cells at 800
points) and the wideband sixteen-point kernel have not been laid out. Of the
partitions whose RTL changed when every multiplier became two-stage, the
twiddle multiplier, Winograd core, detect lane, store product lane and
carrier lane have been laid out again and pass (Table 11). The
eight-point and two-point kernels and the detect result have not been laid
out again. The host was laid out again on the present RTL (Table 9).

4.3 Port budgets of partitions
------------------------------

A partition sees its neighbours only through the port budgets of the
constraints, 40 % of the cycle on each side by default. The store alone fails
with these budgets on the path from the port ``cmd_read_slot`` through the
settings table to the port ``cmd_src_exp``, which leaves 333 ps for the
table. In ``aq_top`` this path is real, but it starts at the sequencer's
read-field registers and ends at the transform's exponent register, after
only the sequencer's source mux. The constraints therefore give the store's
read fields 10 % and its read settings 25 % of the cycle, and with those
budgets the full-size store meets the clock before placement (+251.6 ps in
Table 7). The threshold ratio of ``aq_detect_result`` comes straight from a
register of ``aq_detect`` and gets 10 % for the same reason, and so do the
operands and shift amount of the store's product lane (``aq_store_cmul``),
which come from the store's read registers. The data, twiddles and unit flag
of the twiddle multiplier (``aq_xf_cmul``) come from the output registers of
the Winograd core or the radix-2 kernel and from the twiddle registers, and
the lane beat of the detect lane from the beat registers of ``aq_detect``, so
they get 10 % as well, because the first stage of a two-stage multiplier
takes the rest of the cycle. Each override names its reason in
``syn/port_delays.tcl``. The whole path across the sequencer, store and
transform is timed only by ``make synth`` on ``aq_top``, before placement,
because ``aq_top`` has no layout.

The budgets count from the clock edge at the neighbours' registers, which sit
behind a clock tree as deep as the partition's own. While clocks are ideal,
the engine-domain ports are timed against a virtual clock ``clk_io`` with the
period of ``clk``. After clock tree synthesis the hook
``syn/cts_io_latency.tcl`` sets the same budgets again (both read them from
``syn/port_delays.tcl``), now counted from the arrival of ``clk`` at the
partition's median register clock pin (``-reference_pin``). OpenSTA takes
that arrival from the built tree at each corner and for early and late paths
alike, so setup and hold at WC and BC each see the port clock where the
partition's own registers see theirs. The hook then runs the timing repair
that the flow would otherwise have run before the budgets were known
(``SKIP_CTS_REPAIR_TIMING``). The flow log prints the pin and its arrival as
``io latency:``. The period of ``clk`` is unchanged.

The minimum delays make one contract across a partition boundary. An output
holds its value for 50 ps after the edge, and an input is taken to change no
sooner than 50 ps after it. Hold is repaired with a margin of 60 ps
(``HOLD_SLACK_MARGIN``), because the extracted parasitics after routing took
up to 31 ps from output paths that the repair had left at +30 ps on its
estimates. Every output driven straight from a register needs hold buffers
for that, which in a small partition is more than the repair's default cap of
20 % of the instances, so the hook raises the cap to 60 %.

An earlier form of the hook set a source latency on ``clk_io`` instead, the
latest median arrival for setup and the earliest for hold. OpenSTA applies
the late value to every late clock and the early one to every early clock,
whatever the corner, so the difference between the WC and BC trees (303 ps in
the capture) landed on every port path. That alone explains the port-to-port
setup failure of the capture's third run (section 4.6), and it caused part of
that run's hold failures on outputs. The first runs of the Winograd core and
of the cell sum had that form as well.

The partitions laid out before either form (sequencer, host, detect result,
top-K list, twiddle multiplier, eight-point kernel, carrier lane and store
product lane) were timed from the ideal edge with no clock latency on the
ports. Their figures are in section 4.5. Those laid out again with the
present constraints are in Table 10, and the others have not been rerun.

4.4 Results with the present constraints
----------------------------------------

``make pnr`` prints the figures below for each partition whose run has
finished. Slacks are the worst slack and the total negative slack with
propagated clocks and extracted parasitics. Every run of this section is of
the present constraints, whose port budgets count from the median register
pin (section 4.3) and whose hold repair aims 60 ps past zero. Table 9 gives
six partitions. The host column is of the present RTL, with the refusal of a
START, from ``make pnr SYN_TOP=aq_host_flat SYN_FLIST=syn/aq_syn_units.f
SYN_PARAMS="WIDEBAND=0" PNR_CORES=4``, and its report compared the clk period
with the sign-off period. The other columns predate that check.

.. table:: Table 9. Layout with the present constraints

   ==========================================  ========================  ========================  ========================  ========================  ========================  ========================
   Figure                                      Host                      Detect cell sum           Detect merge              Wideband two-point        Radix-5 Winograd core     Detect lane
                                                                                                                             kernel
   ==========================================  ========================  ========================  ========================  ========================  ========================  ========================
   Top and parameters                          ``aq_host_flat``,         ``aq_detect_cell_sum``    ``aq_detect_merge``       ``aq_xf_p2``              ``aq_xf_wino5``           ``aq_detect_lane``
                                               ``WIDEBAND=0``
   Result                                      Pass                      Pass                      Pass                      Pass                      Pass                      Pass
   Clock periods, defaults of the command      clk 1,666 ps              clk 1,666 ps              clk 1,666 ps              clk 1,666 ps              clk 1,666 ps              clk 1,666 ps
   Port reference pin, arrival late and early  192.8 ps, 110.7 ps        133.9 ps, 67.0 ps         244.0 ps, 147.1 ps        253.4 ps, 158.4 ps        229.8 ps, 136.3 ps        450.6 ps, 291.6 ps
   Hold buffers after clock tree synthesis     1,949                     511                       2,960                     4,677                     3,306                     2,564
   Standard cells                              10,777                    1,990                     24,097                    29,828                    21,684                    19,325
   Macros                                      0                         0                         0                         0                         0                         56
   Area, cells and macros                      1,391 um2                 298 um2                   3,292 um2                 4,151 um2                 3,120 um2                 17,589 um2
   Die area                                    3,440 um2                 811 um2                   7,794 um2                 10,134 um2                7,671 um2                 44,045 um2
   Setup at WC, worst and TNS                  +63.4 ps, 0.0 ps          +595.3 ps, 0.0 ps         +332.4 ps, 0.0 ps         +525.1 ps, 0.0 ps         +257.0 ps, 0.0 ps         +25.8 ps, 0.0 ps
   Setup at BC, worst and TNS                  +212.5 ps, 0.0 ps         +816.5 ps, 0.0 ps         +627.3 ps, 0.0 ps         +804.5 ps, 0.0 ps         +655.8 ps, 0.0 ps         +530.1 ps, 0.0 ps
   Hold at WC, worst and TNS                   +81.6 ps, 0.0 ps          +70.3 ps, 0.0 ps          +68.4 ps, 0.0 ps          +83.6 ps, 0.0 ps          +75.0 ps, 0.0 ps          +71.3 ps, 0.0 ps
   Hold at BC, worst and TNS                   +54.5 ps, 0.0 ps          +57.2 ps, 0.0 ps          +56.7 ps, 0.0 ps          +53.8 ps, 0.0 ps          +52.5 ps, 0.0 ps          +37.8 ps, 0.0 ps
   Routed nets                                 11,231 of 11,231          2,128 of 2,128            26,014 of 26,014          29,843 of 29,843          21,743 of 21,743          21,004 of 21,004
   Router DRC violations                       0                         0                         0                         0                         0                         0
   Ports with both delays                      951 (60 constant, 22      197 (0 constant, 0        2,282 (0 constant, 0      342 (0 constant, 0        470 (10 constant, 0       117 (0 constant, 0
                                               unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)
   Run time and peak memory                    19 min, 4.2 GB,           8 min, 2.2 GB,            82 min, 8.6 GB,           65 min, 9.9 GB,           50 min, 7.4 GB,           74 min, 12.9 GB,
                                               ``PNR_CORES=4``           ``PNR_CORES=5``           ``PNR_CORES=6``           ``PNR_CORES=6``           ``PNR_CORES=4``           ``PNR_CORES=4``
   ==========================================  ========================  ========================  ========================  ========================  ========================  ========================

Table 10 gives four partitions that had passed with earlier constraints and
were laid out again with the present ones.

.. table:: Table 10. Partitions laid out again

   ==========================================  ========================  ========================  ============================  ========================
   Figure                                      Replica carrier lane      Detect top-K list         Store product lane            Sequencer
   ==========================================  ========================  ========================  ============================  ========================
   Top and parameters                          ``aq_replica_carrier``    ``aq_detect_topk``        ``aq_store_cmul``,            ``aq_sequencer_flat``,
                                                                                                   ``LEFT_MAX=16 AMOUNT_W=5``    ``WIDEBAND=0``
   Result                                      Pass                      Pass                      Pass                          Pass
   Clock periods, defaults of the command      clk 1,666 ps              clk 1,666 ps              clk 1,666 ps                  clk 1,666 ps
   Port reference pin, arrival late and early  134.0 ps, 67.3 ps         151.9 ps, 85.3 ps         147.0 ps, 85.8 ps             201.9 ps, 118.9 ps
   Hold buffers after clock tree synthesis     339                       1,505                     347                           2,902
   Standard cells                              3,241                     7,589                     8,782                         14,706
   Macros                                      0                         0                         0                             0
   Area, cells and macros                      379 um2                   963 um2                   1,103 um2                     1,998 um2
   Die area                                    1,136 um2                 2,450 um2                 3,114 um2                     4,809 um2
   Setup at WC, worst and TNS                  +129.6 ps, 0.0 ps         +466.5 ps, 0.0 ps         +166.7 ps, 0.0 ps             +91.2 ps, 0.0 ps
   Setup at BC, worst and TNS                  +592.8 ps, 0.0 ps         +752.5 ps, 0.0 ps         +870.9 ps, 0.0 ps             +220.1 ps, 0.0 ps
   Hold at WC, worst and TNS                   +82.3 ps, 0.0 ps          +79.0 ps, 0.0 ps          +104.2 ps, 0.0 ps             +80.3 ps, 0.0 ps
   Hold at BC, worst and TNS                   +58.3 ps, 0.0 ps          +55.0 ps, 0.0 ps          +58.3 ps, 0.0 ps              +54.6 ps, 0.0 ps
   Routed nets                                 3,363 of 3,363            7,587 of 7,587            8,824 of 8,824                15,048 of 15,048
   Router DRC violations                       0                         0                         0                             0
   Ports with both delays                      177 (0 constant, 0        454 (0 constant, 0        110 (0 constant, 0            928 (7 constant, 0
                                               unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)       unconnected, 0 untimed)
   Run time and peak memory                    23 min, 2.4 GB,           25 min, 3.3 GB,           20 min, 3.7 GB,               40 min, 5.4 GB,
                                               ``PNR_CORES=4``           ``PNR_CORES=4``           ``PNR_CORES=4``               ``PNR_CORES=4``
   ==========================================  ========================  ========================  ============================  ========================

The hold buffers are most of the growth over the cell counts of synthesis.
Every port is now held for 50 ps plus the 60 ps margin against a clock that
arrives with the partition's own registers, so every register-driven output
and every short input path gets a chain of buffers. The earlier runs of the
cell sum gave +546.7 ps and +13.6 ps at BC hold with a ``clk_io`` source
latency and a 30 ps margin, and +644.8 ps and +10.0 ps at WC with no port
clock latency. The earlier host run is in Table 12.

Table 11 gives the partitions laid out again after every multiplier of the
datapath became one two-stage ``aq_mul`` (Anticosti-ACQ design review,
case 21). Their columns in Tables 9 and 10 are of the RTL before that
change. The twiddle multiplier is laid out with ``TW_W=19``, the twiddle
width of its four instances in the radix-5 kernel, and its operands, like
those of the detect lane, have the input budget of register outputs
(section 4.3).

.. table:: Table 11. Partitions laid out on the two-stage multipliers

   ==========================================  ==========================  ==========================  ==========================  ==========================  ==========================
   Figure                                      Twiddle multiplier          Radix-5 Winograd core       Detect lane                 Store product lane          Replica carrier lane
   ==========================================  ==========================  ==========================  ==========================  ==========================  ==========================
   Top and parameters                          ``aq_xf_cmul``,             ``aq_xf_wino5``             ``aq_detect_lane``          ``aq_store_cmul``,          ``aq_replica_carrier``
                                               ``TW_W=19``                                                                         ``LEFT_MAX=16 AMOUNT_W=5``
   Result                                      Pass                        Pass                        Pass                        Pass                        Pass
   Clock periods, defaults of the command      clk 1,666 ps                clk 1,666 ps                clk 1,666 ps                clk 1,666 ps                clk 1,666 ps
   Port reference pin, arrival late and early  167.2 ps, 104.9 ps          212.0 ps, 125.3 ps          461.1 ps, 300.9 ps          136.2 ps, 79.9 ps           136.2 ps, 69.3 ps
   Hold buffers after clock tree synthesis     141                         2,010                       2,245                       253                         281
   Standard cells                              12,575                      18,596                      19,270                      7,960                       3,324
   Macros                                      0                           0                           56                          0                           0
   Area, cells and macros                      1,584 um2                   2,610 um2                   17,581 um2                  1,000 um2                   398 um2
   Die area                                    4,416 um2                   6,657 um2                   44,098 um2                  2,891 um2                   1,212 um2
   Setup at WC, worst and TNS                  +68.6 ps, 0.0 ps            +33.8 ps, 0.0 ps            +407.9 ps, 0.0 ps           +468.0 ps, 0.0 ps           +453.4 ps, 0.0 ps
   Setup at BC, worst and TNS                  +819.5 ps, 0.0 ps           +545.8 ps, 0.0 ps           +772.2 ps, 0.0 ps           +879.9 ps, 0.0 ps           +740.9 ps, 0.0 ps
   Hold at WC, worst and TNS                   +75.7 ps, 0.0 ps            +86.6 ps, 0.0 ps            +55.5 ps, 0.0 ps            +123.4 ps, 0.0 ps           +90.9 ps, 0.0 ps
   Hold at BC, worst and TNS                   +56.9 ps, 0.0 ps            +53.9 ps, 0.0 ps            +43.7 ps, 0.0 ps            +54.9 ps, 0.0 ps            +58.0 ps, 0.0 ps
   Routed nets                                 12,655 of 12,655            18,695 of 18,695            20,964 of 20,964            8,015 of 8,015              3,450 of 3,450
   Router DRC violations                       0                           0                           0                           0                           0
   Ports with both delays                      159 (0 constant, 0          470 (10 constant, 0         128 (0 constant, 0          110 (0 constant, 0          177 (0 constant, 0
                                               unconnected, 0 untimed)     unconnected, 0 untimed)     unconnected, 0 untimed)     unconnected, 0 untimed)     unconnected, 0 untimed)
   Run time and peak memory                    20 min, 5.5 GB,             27 min, 7.1 GB,             50 min, 13.5 GB,            14 min, 3.6 GB,             15 min, 3.2 GB,
                                               ``PNR_CORES=6``             ``PNR_CORES=6``             ``PNR_CORES=6``             ``PNR_CORES=4``             ``PNR_CORES=4``
   ==========================================  ==========================  ==========================  ==========================  ==========================  ==========================

The eight-point and two-point kernels and the detect result, whose
multipliers changed as well, have not been laid out again. Their synthesis
on the present RTL meets the clock by +743.9 ps, +494.3 ps and +317.7 ps
(Table 7). The host has not been laid out since the change to its ABORT
write response, and its synthesis gives +132.5 ps.

4.5 Results with earlier constraints
------------------------------------

Tables 12 to 14 give the runs with earlier constraints. The sequencer, the
host, the detect result and the top-K list were timed from the ideal edge
with no clock latency on the ports, and the host run is of the RTL before
CAP_BLOCKS was widened to eight bits, which adds one flip-flop and one
register read bit to the host.

.. table:: Table 12. Earlier constraints, sequencer, host and result

   ==========================================  ========================  ========================  ========================
   Figure                                      Sequencer                 Host, earlier run         Detect result
   ==========================================  ========================  ========================  ========================
   Result                                      Pass                      Pass                      Pass
   Clock periods, defaults of the command      clk 1,666 ps              clk 1,666 ps              clk 1,666 ps
   Standard cells                              12,352                    9,354                     9,825
   Macros                                      0                         0                         0
   Area, cells and macros                      1,826 um2                 1,286 um2                 1,376 um2
   Die area                                    4,809 um2                 3,437 um2                 3,818 um2
   Setup at WC, worst and TNS                  +98.5 ps, 0.0 ps          +91.8 ps, 0.0 ps          +202.6 ps, 0.0 ps
   Setup at BC, worst and TNS                  +223.2 ps, 0.0 ps         +219.0 ps, 0.0 ps         +653.1 ps, 0.0 ps
   Hold at WC, worst and TNS                   +27.8 ps, 0.0 ps          +24.7 ps, 0.0 ps          +27.8 ps, 0.0 ps
   Hold at BC, worst and TNS                   +46.3 ps, 0.0 ps          +39.6 ps, 0.0 ps          +28.7 ps, 0.0 ps
   Routed nets                                 12,694 of 12,694          9,811 of 9,811            9,921 of 9,921
   Router DRC violations                       0                         0                         0
   Ports with both delays                      928 (7 constant, 0        950 (60 constant, 22      262 (0 constant, 0
                                               unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)
   ==========================================  ========================  ========================  ========================

Table 13 gives the top-K list and the first run of the Winograd core, which
was laid out with the ``clk_io`` source latency and a hold margin of 30 ps.

.. table:: Table 13. Earlier constraints, top-K list and Winograd core

   ==========================================  ========================  ========================
   Figure                                      Detect top-K list         Transform Winograd core
   ==========================================  ========================  ========================
   Result                                      Pass                      Fail, hold at BC
   Clock periods, defaults of the command      clk 1,666 ps              clk 1,666 ps
   Port clock, late and early                  Ideal edge                ``clk_io`` latency,
                                                                         229.8 ps, 137.4 ps
   Standard cells                              6,163                     21,444
   Macros                                      0                         0
   Area, cells and macros                      859 um2                   3,102 um2
   Die area                                    2,450 um2                 7,671 um2
   Setup at WC, worst and TNS                  +533.9 ps, 0.0 ps         +205.9 ps, 0.0 ps
   Setup at BC, worst and TNS                  +770.1 ps, 0.0 ps         +527.8 ps, 0.0 ps
   Hold at WC, worst and TNS                   +21.7 ps, 0.0 ps          +60.0 ps, 0.0 ps
   Hold at BC, worst and TNS                   +49.6 ps, 0.0 ps          -1.4 ps, -4.4 ps (5
                                                                         endpoints)
   Routed nets                                 6,161 of 6,161            21,503 of 21,503
   Router DRC violations                       0                         0
   Ports with both delays                      454 (0 constant, 0        470 (10 constant, 0
                                               unconnected, 0 untimed)   unconnected, 0 untimed)
   Run time and peak memory                    28 min, ``PNR_CORES=2``   92 min, 7.6 GB,
                                                                         ``PNR_CORES=4``
   ==========================================  ========================  ========================

The Winograd core failed hold at BC by 1.4 ps on five outputs driven straight
from registers (``out_re[19]`` the worst), which the repair had left at
+30 ps on estimated parasitics. Its second run, with the present constraints
and the 60 ps hold margin, passes (Table 9).

Table 14 gives the transform, replica and store partitions.

.. table:: Table 14. Earlier constraints, transform, replica and store

   ==========================================  ========================  ========================  ========================  ========================
   Figure                                      Transform twiddle         Transform eight-point     Replica carrier lane      Store product lane
                                               multiplier                kernel
   ==========================================  ========================  ========================  ========================  ========================
   Result                                      Pass                      Pass                      Pass                      Pass
   Clock periods, defaults of the command      clk 1,666 ps              clk 1,666 ps              clk 1,666 ps              clk 1,666 ps
   Standard cells                              12,577                    23,845                    2,900                     8,435
   Macros                                      0                         0                         0                         0
   Area, cells and macros                      1,803 um2                 3,616 um2                 354 um2                   1,077 um2
   Die area                                    4,950 um2                 9,103 um2                 1,136 um2                 3,114 um2
   Setup at WC, worst and TNS                  +307.5 ps, 0.0 ps         +458.4 ps, 0.0 ps         +116.8 ps, 0.0 ps         +290.3 ps, 0.0 ps
   Setup at BC, worst and TNS                  +681.0 ps, 0.0 ps         +732.4 ps, 0.0 ps         +582.7 ps, 0.0 ps         +869.8 ps, 0.0 ps
   Hold at WC, worst and TNS                   +30.5 ps, 0.0 ps          +55.6 ps, 0.0 ps          +15.2 ps, 0.0 ps          +44.2 ps, 0.0 ps
   Hold at BC, worst and TNS                   +30.8 ps, 0.0 ps          +23.6 ps, 0.0 ps          +30.1 ps, 0.0 ps          +33.1 ps, 0.0 ps
   Routed nets                                 12,615 of 12,615          23,982 of 23,982          3,022 of 3,022            8,477 of 8,477
   Router DRC violations                       0                         0                         0                         0
   Ports with both delays                      158 (0 constant, 0        652 (0 constant, 0        177 (0 constant, 0        110 (0 constant, 0
                                               unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)   unconnected, 0 untimed)
   ==========================================  ========================  ========================  ========================  ========================

The sequencer and host figures of Table 12 come from ``make pnr-report`` on
their finished ``make pnr`` runs, repeated after a fix to the port check of
``syn/pnr_report.tcl``. The other figures of Tables 12 to 14 come from
``make pnr`` itself, on two cores each (``PNR_CORES=2``) that other jobs
shared, in 28 minutes (top-K list and carrier lane), 47 minutes (detect
result), 54 minutes (twiddle multiplier), 61 minutes (store product lane) and
2 hours 15 minutes (eight-point kernel, 7.9 GB at its peak in detailed
routing). The eight-point kernel and the twiddle multiplier passed on their
second runs. Their first runs were stopped in detailed routing, with 5,927
and 1,171 violations after the first router iteration, to free cores for a CI
measurement.

4.6 Capture and detect lane
---------------------------

The capture and the detect lane are the partitions with macros. None of the
runs of Table 15 (two cores each, ``PNR_CORES=2``) reached the final check,
so their figures come from the logs and from the flow's clock tree report
``4_cts_final.rpt``, with estimated parasitics and propagated clocks. A first
run of the capture, before ``syn/macro_place.tcl`` existed, was stopped after
more than an hour in the flow's own macro placer.

.. table:: Table 15. Capture and detect lane runs without a final check

   =========================================================  ========================================  ========================================
   Figure                                                     Capture                                   Detect lane
   =========================================================  ========================================  ========================================
   Macros, placement                                          40 in 7 pairs of 3 tiers, channels of     56 in 6 pairs of 5 tiers, channels of
                                                              35.7 um                                   13.3 um
   Clock periods, defaults of the command                     clk 1,666 ps, fe_clk 200,000 ps           clk 1,666 ps
   Setup at WC, worst and TNS                                 -1,286.7 ps, -140,818 ps                  +46.7 ps, 0.0 ps
   Hold, worst over WC and BC                                 +0.1 ps                                   +0.1 ps
   Clock latency on the worst skew path, register and macro   513 ps and 881 ps                         530 ps and 358 ps
   End of the run                                             Stopped in the timing repair after        Stopped in detailed routing at 20 % of
                                                              global routing, at -964.5 ps with 504     the first iteration, with no violation
                                                              failing endpoints                         and over 8 GB of memory
   =========================================================  ========================================  ========================================

The capture runs failed on paths from clk registers to output ports. Its 40
macros span most of the 589 um die, so the clock reaches them late, and the
tree adds six delay buffers ahead of the registers to match. An output port
leaves about 1,000 ps of the cycle, and on the worst path the clock reaches
the ``read_row`` register only after 1,032 ps. The snapshot read path to
``snap_rdata`` then takes about 1,250 ps, through the multiplexer over the 20
macro rows. Hold repair after clock tree synthesis found 1,035 failing
endpoints and inserted 3,819 hold buffers. No other macro placement of the
capture has been run to the end.

Since those runs the snapshot read data are registered twice after the
macros. The row multiplexer is split into groups of four rows ahead of the
first register and the five groups ahead of the second, and each group has
its own copy of the row select, so ``snap_rdata`` leaves from a register and
no path runs from a macro output to a port of the capture. In ``aq_top`` the
replica's fetch takes the read data from that register. A snapshot read now
returns four clocks after its grant instead of two, and the fetch takes that
latency from its parameter ``SNAP_LATENCY`` (Capture and replica units,
sections 2.5 and 3.1). The first beat of a data transform leaves two clocks
later, which adds four or five cycles per code per block to the narrowband
search in ``top_speed``, and the records that test writes are the same, word
for word, as before the change.

The read paths of the other macro wrappers were timed at synthesis in the
same way (``make synth`` on ``aq_detect_lane`` and on
``aq_spectrum_store_flat`` with ``WIDEBAND=0``). There the row multiplexer of
``aq_ram_1r1w_asap7`` (detect accumulators) and of ``aq_ram_sp_asap7`` (store
banks) ends at a register inside the partition, and no macro output reaches a
port. The worst macro read path is the row select of the store's slot banks,
at +989.7 ps before placement, and the detect accumulators' read path has
+1,201.9 ps. The transform banks, whose read data ``aq_xf_bank_xbar``
registers, and the wideband replica's chip buffer were read in the RTL only,
not timed. No read register was added to these wrappers. The worst paths of
the detect lane run from its input ports to its first multiplier stage
(+125.8 ps), with no macro on them.

A third run of the capture (``make pnr``, ``PNR_CORES=4``) took the
registered read path and the ``clk_io`` source latency of the constraints of
that time. Its clock tree put the median register at 969.0 ps (late) and
666.6 ps (early), and those became the latency of the port clock. After the
repair that follows global routing, with estimated parasitics, one setup path
was left failing, by 41.6 ps at WC. It runs from ``snap_req`` to
``snap_gnt``, a gate across the die between an input and an output port,
which the default budgets of 40 % on each side leave 333 ps. In ``aq_top``
the request comes straight from a register of the replica's fetch, so that
budget is smaller than the design's. No override had been given for it at
the time, and ``snap_req`` now has the budget of a register output.

Hold on outputs was left failing by up to 293.2 ps (``ctl_oldest_epoch[18]``
the worst) after 731 hold buffers. The hold check of those outputs took the
port clock at its late latency of 969.0 ps, from placement and WC, against a
launch at BC with the parasitics of global routing. Those parasitics make the
whole tree about 200 ps faster at BC than the estimate from placement, and
the register of ``ctl_oldest_epoch[18]`` is then clocked at 461.4 ps against
468.8 ps at the median register pin, so it is not early against the median.
At that stage no path from the macros to ``snap_rdata`` failed, where the
earlier runs failed by up to 964.5 ps. The run was still in detailed routing
when these figures were taken, so it has no routed result.

Clock tree synthesis was run again on the placement of the third run with the
present constraints (the flow's ``cts`` target on its ``3_place.odb``, with
the SDC written by the flow's ``synth`` target from the same netlist).
Table 16 gives the figures after the repair of ``syn/cts_io_latency.tcl``,
with estimated parasitics, for the flow's default clustering and for the
clustering of each macro pair alone, which ``syn/config.mk`` now selects for
the capture. Arrivals are those of the rising edge of clk at the clock pins.

.. table:: Table 16. Capture clock tree with the present constraints

   ==========================================  ========================  ==========================
   Figure                                      Default clustering        Macros clustered in pairs
   ==========================================  ========================  ==========================
   Port reference pin, arrival late and early  969.0 ps, 666.6 ps        954.6 ps, 662.2 ps
   Register clock pins, WC late                890.2 ps to 1,269.6 ps    875.8 ps to 1,255.2 ps
   Register clock pins, BC early               604.5 ps to 889.9 ps      600.1 ps to 885.5 ps
   Macro clock pins, WC late                   775.8 ps to 1,280.3 ps    780.8 ps to 1,157.7 ps
   Macro clock pins, BC early                  557.1 ps to 934.1 ps      547.0 ps to 815.0 ps
   Hold buffers                                3,812                     3,240
   Setup at WC, worst and TNS                  +113.5 ps, 0.0 ps         +121.9 ps, 0.0 ps
   Setup at BC, worst and TNS                  +549.9 ps, 0.0 ps         +549.1 ps, 0.0 ps
   Hold at WC, worst and TNS                   +60.4 ps, 0.0 ps          +61.1 ps, 0.0 ps
   Hold at BC, worst and TNS                   +56.1 ps, 0.0 ps          +59.7 ps, 0.0 ps
   Clock periods, defaults of the command      clk 1,666 ps, fe_clk      clk 1,666 ps, fe_clk
                                               200,000 ps                200,000 ps
   ==========================================  ========================  ==========================

With the default clustering and before the repair, the 169 registers that
drive output ports were clocked at BC between 34.5 ps ahead of the reference
pin and 37.0 ps behind it, and the worst output hold slack was +5.9 ps. Most
hold buffers go elsewhere. In both trees 1,084 follow the outputs of the
sample FIFO's 1,088 slot registers, whose loops back through their own enable
multiplexers have 52.1 ps to 60.8 ps of hold slack at BC, below the 60 ps
margin although both ends share the clock. The write data registers get 856
with the default clustering and 294 with the pairs, for the macros' late
clock and their hold time of 50 ps. The fe_clk inputs count from the ideal
edge of fe_clk, whose tree adds at least 458 ps at BC, so they need hold
buffers as well. With the pairs, two buffers of the macro tree exceed the
slew limit of 320 ps with estimated parasitics, by up to 19.6 ps, where the
default tree has one, by 4.4 ps, and one register leaf exceeds it by 0.6 ps
in both. Global routing was not run on either tree. On the global routing of
the third run, whose tree is the default one, every register pin arrives
169 ps to 291 ps earlier at BC than on the estimate from placement, and the
reference pin 201 ps earlier, so the port budgets move with the registers
that face the ports.

Setup and hold are therefore met at both corners after clock tree synthesis
with the present constraints, with estimated parasitics and 3,240 hold
buffers.

A fourth run of the capture, on the RTL with the cut words of a narrowband
block end and the present constraints, met setup (+0.75 ps at WC) and hold
after global routing, and its detailed router was stopped by the system's
out-of-memory handler at 19.0 GB when other jobs started beside it. The fifth
run, of the same RTL, constraints and flow, passes, with syntheses and test
runs of at most about 3 GB beside it. Table 17 gives its figures from
``make pnr SYN_TOP=aq_capture_flat SYN_FLIST=syn/aq_syn_units.f
SYN_PARAMS="WIDEBAND=0" PNR_CORES=5`` on commit ``844a1bf``. The capture's
RTL and the flow have not changed since that commit.

.. table:: Table 17. Capture layout with the present constraints

   ==========================================  ============================================
   Figure                                      Capture
   ==========================================  ============================================
   Top and parameters                          ``aq_capture_flat``, ``WIDEBAND=0``
   Result                                      Pass
   Clock periods, checked by the report        clk 1,666 ps, fe_clk 200,000 ps
   Port reference pin, arrival late and early  1,022.2 ps, 729.4 ps
   Hold buffers                                274 after clock tree synthesis, 166 after
                                               global routing
   Standard cells                              21,639
   Macros                                      40
   Area, cells and macros                      138,049 um2 (macros 135,479 um2)
   Die area                                    348,153 um2
   Setup at WC, worst and TNS                  +22.8 ps, 0.0 ps
   Setup at BC, worst and TNS                  +160.0 ps, 0.0 ps
   Hold at WC, worst and TNS                   +100.0 ps, 0.0 ps
   Hold at BC, worst and TNS                   +45.4 ps, 0.0 ps
   Routed nets                                 22,895 of 22,895
   Router DRC violations                       0, after four iterations of the detailed
                                               router (3,780, 438, 229 and 0 left)
   Ports with both delays                      303 (0 constant, 6 unconnected, 0 untimed)
   Registers of the clock crossings            1,123 (FIFO words 1,104, Gray pointers 10,
                                               flags 6, stream state 3)
   Run time and peak memory                    2 h 51 min, 19.2 GB, ``PNR_CORES=5``
   ==========================================  ============================================

The worst setup path at WC runs from the input port ``ctl_start`` to
``oldest_epoch[31]`` of the writer. The worst hold path at BC runs from the write data register
``ram_wr_data[14]`` to the ``wd_in`` pin of a snapshot macro, whose hold time
is 50 ps. The six unconnected ports are the wideband bits of ``fe_data``,
which the narrowband build ignores. These paths were listed by a timing
script run on the routed layout, outside the make targets.

The first detect lane run of Table 15 met setup and hold after clock tree
synthesis, with no global routing overflow, but its router grew past the
memory allowed for the run and was stopped. Its second run, with the present
constraints and alone on the machine, passes (Table 9). Its router reached
12.9 GB, and its worst setup path at WC has +25.8 ps.

4.7 Hard blocks
---------------

``PNR_BLOCKS`` lays out a unit whole, with some of its sub-modules as hard
macros, through the flow's hierarchical mode (``BLOCKS``). ``make pnr`` first
lays out each named sub-module once, alone and flat, in the run
``<top>_<block>`` under ``build/pnr/<top>``, with the port budgets of its own
partition and with its default parameters or those that ``syn/config.mk``
gives it (``SYN_BLOCK_PARAMS``). Each block run ends with an abstract, a LEF
view and a Liberty timing model per corner. The top is then synthesized with
every instance of a block left unelaborated, and ``syn/synth_blocks.tcl``
stops the synthesis unless each instance has exactly the parameters that the
block was built with. The top sees a block only through its timing model, so
the paths inside a block are checked in the block's own run alone.
``syn/pnr_report.tcl`` therefore checks every block run and then the top,
where it also requires an instance of each block and a timing model at each
corner, and ``make pnr`` passes only if all of them pass.

A block keeps its wiring and power grid at M5 and below
(``syn/pdn_block.tcl``), and its top straps M6 across it
(``syn/pdn_parent.tcl``). In a top with blocks the flow's own macro placer
places the blocks and the RAM macros, because ``syn/macro_place.tcl`` needs
the pins of every macro on one vertical edge and the pin placer puts a
block's pins on all four sides. The flow takes one level of blocks. A block
is laid out flat, and the platform's power grids have one level for a block
and one for its parent. The transform therefore has the four twiddle
multipliers of the radix-5 kernel and the eight-point kernel as blocks, with
the rest of the radix-5 kernel in the top, and the radix-5 kernel with its
multipliers as blocks is a partition of its own.

The commands for the three units and the radix-5 kernel are given below.
Each builds its own blocks before its top, and they can run in any order::

   make pnr SYN_TOP=aq_spectrum_store_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0" \
            PNR_BLOCKS=aq_store_cmul
   make pnr SYN_TOP=aq_detect_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0" \
            PNR_BLOCKS="aq_detect_lane aq_detect_topk"
   make pnr SYN_TOP=aq_transform_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="N1=8 R5_DIGITS=4" \
            PNR_BLOCKS="aq_xf_cmul aq_xf_p8"
   make pnr SYN_TOP=aq_xf_r5 SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS= PNR_BLOCKS=aq_xf_cmul

No hierarchical layout has been run. The synthesis of each unit's top with
its blocks has been run (the flow's ``synth`` target with the variables of
``make pnr``), on abstracts taken from the blocks' pin placement instead of a
routed layout, and gave the figures below before placement, with ideal
clocks. Every instance of a block was found and kept, and the setup slack
includes the paths into and out of the blocks through their models. These
runs are of the RTL before every multiplier became two-stage. Since then the
detect lane has two more ports (the beat a clock ahead, for the bank read),
and the twiddle multiplier block is built with ``TW_W=19``
(``syn/config.mk``), and neither has been through this synthesis.

Table 18 gives the top of each unit, with the blocks left out. The flat
counts are those of Table 7, on the same RTL.

.. table:: Table 18. Tops with hard blocks

   ================================================  ==============  ============================  =================  ======================  ==============
   Top                                               Standard cells  Macros                        Worst setup slack  Flat standard cells     Clock periods
   ================================================  ==============  ============================  =================  ======================  ==============
   ``aq_spectrum_store_flat``, ``WIDEBAND=0``        42,321          45 RAM macros and 5 blocks    +197.5 ps          83,241                  clk 1,666 ps
   ``aq_detect_flat``, ``WIDEBAND=0``                29,752          10 blocks                     +441.9 ps          104,975                 clk 1,666 ps
   ``aq_transform_flat``, ``N1=8 R5_DIGITS=4``       53,307          40 RAM macros and 5 blocks    +594.7 ps          122,955                 clk 1,666 ps
   ``aq_xf_r5`` (625 points)                         33,257          4 blocks                      +594.7 ps          Not run at this length  clk 1,666 ps
   ================================================  ==============  ============================  =================  ======================  ==============

Table 19 gives the blocks, each laid out once for all its instances.

.. table:: Table 19. Hard blocks

   ================================================  ==========================================  ==============  ======  ==============
   Block                                             Instances                                   Standard cells  Macros  Clock periods
   ================================================  ==========================================  ==============  ======  ==============
   ``aq_store_cmul``, ``LEFT_MAX=16 AMOUNT_W=5``     5 in the store                              8,613           0       clk 1,666 ps
   ``aq_detect_lane``                                5 in the detect                             9,702           56      clk 1,666 ps
   ``aq_detect_topk``                                5 in the detect                             6,041           0       clk 1,666 ps
   ``aq_xf_cmul``                                    4 in the transform or the radix-5 kernel    12,537          0       clk 1,666 ps
   ``aq_xf_p8``                                      1 in the transform                          21,627          0       clk 1,666 ps
   ================================================  ==========================================  ==============  ======  ==============

With their blocks the store comes to 85,386 standard cells against 83,241
flat, the detect to 108,467 against 104,975 and the transform to 125,082
against 122,955, so each unit is within 4 % of its flat count.

The floorplan of the detect top was started on the same abstracts, on one
core (``NUM_CORES=1``). Its die came to 773.7 um square, and the flow's macro
placer was stopped after 3.5 minutes on the 10 blocks, because it was using
more than the one core it was given.

Several limits stand in the way of these runs. Blocks cannot contain blocks,
so the radix-5 kernel is not a block of the transform. In a top with blocks
the flow's own macro placer places the 45 macros of the store or the
transform, and that placer was stopped after more than an hour on the
capture's 40 macros. The transform top has 53,307 cells, more than the 50,000
that other partitions were kept to. The detect lane as a block routes on M2
to M5 only, while its flat layout on M2 to M7 took 12.9 GB and 74 minutes,
most of it in detailed routing. A store product lane as a block has about
3,600 cells more than in the flat store.

5. CI run time
==============

``.ci/run`` checks and installs the tools and then calls ``make ci``.
``dv/run_tests.py`` prints the wall time and processor time of each entry and
of the whole run. The order in which it starts the entries is given in
Anticosti-ACQ top-level verification, section 10. Table 20 gives the last two
measured runs, each in a clean clone with ``CI=true`` and an empty ``HOME``.

.. table:: Table 20. make ci run times

   ========================================  ========================================  ============================================
   Figure                                    Eight cores                               Two cores
   ========================================  ========================================  ============================================
   Cores                                     Eight, with a four-thread layout beside   ``taskset -c 6,7``, with a layout and other
                                             the run throughout                        work on the other six cores
   Time of ``.ci/run``                       27 minutes 4 seconds                      92 minutes 54 seconds
   Wall time in the runner's tests           1,623 s                                   5,574 s
   Processor time in the runner's tests      11,157 s                                  11,045 s
   Processor time of the four mutant parts   1,785 s                                   1,488 s
   Entries                                   91 passed, none failed, the known         89 passed, none failed, the two known
                                             failure ``top_clip_reuse`` failed as      failures of that commit (``top_clip_reuse``
                                             listed                                    and ``cover_points``) failed as listed
   ========================================  ========================================  ============================================

The eight-core run was not alone on the machine, so the time of ``make ci``
on eight free cores is not known. Its mutant verdict printed 30 of 30 killed,
none waived. The two-core run was made with the mutant entries in the suite,
on a commit that did not yet have ``transform_p8_shift`` (2 s) or the count
of the transform testbench in ``cover_points``. Its 92 minutes 54 seconds
leave 27 minutes of the 120-minute limit.

The runs of Table 20 predate the two-stage multipliers. The next
``.ci/run``, in a clean clone on eight cores with a three-thread layout
beside it, took 38 minutes 51 seconds, with 2,325 s of wall time and 16,045 s
of processor time in the runner's tests. It gave 92 passed, none failed, the
known failure ``top_clip_reuse`` as listed, and 30 of 30 mutants killed.
``top_corners`` took 426 s on that RTL against 237 s on the RTL before the
two-stage multipliers, both run side by side on the same machine. Scaled by
the processor time, the two-core ``.ci/run`` would have exceeded the
120-minute limit.

5.1 Carry-save tree of the shared multiplier
--------------------------------------------

``aq_mul`` first built its partial product rows and its 3:2 levels in loops
inside one ``always_comb``. Verilator did not unroll these loops, so the
simulation ran them on every evaluation, called ``rows_after`` for every
loop bound and counted a coverage point on every pass. Each row was chosen
by a conditional, which the coverage build turns into two branch points and a
jump. The tree is now built by generate loops, with one generate block and
its own rows for each level, and each row is the multiplicand masked by its
bit of b. One array for the whole tree is not an option, because Verilator
takes it as circular logic. The function, the registers and their names, the
two stages, the ports, the parameters and the latency are those of the
earlier form.

``scripts/mul_equiv.sh b01cdf8 build/mul_equiv`` proves the two forms
equivalent in Yosys. It elaborates ``aq_top`` of both builds with ``aq_mul``
as a black box to list the parameter sets of its instances, 20 in all, and
for each set pairs the registers of the two forms with ``equiv_make`` and
proves every output and register input with ``equiv_simple -seq 2``,
``equiv_induct -seq 2`` and ``equiv_status -assert``. All 20 sets passed,
with no unproven cell. The five shapes of the ``mul`` testbench that no
instance has were proven in the same way from a sets file, and a copy of the
new form with one carry term changed failed with 36 of 133 cells unproven.

Table 21 gives the synthesis of the two partitions that hold only
multipliers, before and after the change, from ``make synth`` with
``SYN_FLIST=syn/aq_syn_units.f``.

.. table:: Table 21. Synthesis of the multiplier partitions before and after the generate-loop tree

   ================================================  ================  ================  ==================  ==================
   Top and parameters                                Standard cells    Standard cells    Worst setup slack   Worst setup slack
                                                     before            after             before              after
   ================================================  ================  ================  ==================  ==================
   ``aq_xf_cmul``, ``TW_W=19``                       12,411            12,367            +260.0 ps           +284.3 ps
   ``aq_store_cmul``, ``LEFT_MAX=16 AMOUNT_W=5``     7,853             7,840             +695.8 ps           +685.5 ps
   ================================================  ================  ================  ==================  ==================

The areas went from 1,560 to 1,553 um2 and from 991 to 986 um2, and setup
TNS stayed at 0 ps. The logic is proven the same, so the difference lies in
how the flow maps it. A second run of the earlier form, and a run with one
comment line added to it, gave the twiddle multiplier's netlist again, line
for line apart from its source attributes. The generate-loop form with
conditionals in its rows gave 12,487 cells and +206.7 ps for the twiddle
multiplier and 7,841 cells and +676.8 ps for the store product lane, so no
form tried here reproduces the earlier netlists.
The layouts of section 4 that hold ``aq_mul`` (the twiddle multiplier,
Winograd core, detect lane, store product lane and carrier lane of Table 11)
and the rows of Table 7 with multipliers are of the earlier form of the tree.
None has been laid out or synthesized again apart from Table 21.

In the coverage data of ``make ci``, ``aq_mul`` now has 3 line points and 2
branch points instead of 11 and 12, all hit before and after. The four
points of ``rows_after`` and ``tree_levels`` are excluded, because both
functions now only set localparams and sizes.

5.2 Run time on the present RTL
-------------------------------

Table 22 gives the processor time of a set of entries, run with
``dv/run_tests.py -j 3 --only ...`` in fresh build folders. The first run of
the earlier form started on a quiet machine. Its second run and the run of
the present form followed each other with a layout and other simulations on
the machine.

.. table:: Table 22. Processor time of single entries

   ==========================  ==================  ==================  ==================
   Entry                       Earlier form,       Earlier form,       Present form
                               first run           second run
   ==========================  ==================  ==================  ==================
   ``top_build_nb``            163.0 s             200.9 s             143.1 s
   ``top_corners``             323.8 s             317.6 s             227.3 s
   ``top_stored_after_wrap``   113.5 s             108.7 s             79.3 s
   ``mul``                     53.1 s              56.2 s              44.3 s
   ``transform_sqnr_5000``     73.1 s              103.4 s             60.9 s
   ``detect_nb_5000``          70.0 s              91.0 s              65.3 s
   ``store_saturation``        159.9 s             153.3 s             65.3 s
   Total                       957 s               1,031 s             685 s
   ==========================  ==================  ==================  ==================

The transform and detect entries spend most of their time building their
models, so they gain little. ``store_saturation``, whose model is compiled at
-O0, gained the most. The record logs of ``top_corners``
and ``top_stored_after_wrap``, which hold every AXI transfer with its cycle,
and the outputs of ``transform_sqnr_5000`` and ``detect_nb_5000`` are the
same in both forms. Run side by side with ``run_top_tests.py corners``, the
earlier form simulated ``corners`` in 306 s and the present form in 241 s.
A scratch copy with native multiplies in place of the tree, built only for
this comparison, took 218 s of processor time against 242 s for the present
form in a second side-by-side run, so the tree is now about a tenth of that
simulation.

``make ci JOBS=3`` on the present RTL, on eight cores shared with a
six-thread layout and other simulations, gave 92 passed, none failed, the
known failure ``top_clip_reuse`` as listed, 30 of 30 mutants killed, and
99.0 % of lines and 98.8 % of branches. It took 3,355 s of wall time and
10,657 s of processor time in the runner's tests, against 16,045 s in the
last ``.ci/run`` on the earlier form. The longest entries were ``top_speed``
(1,263 s), ``top_wb_schedule`` (943 s), ``mutants.3`` (782 s) and
``formal_transform`` (515 s), and the four mutant parts took 1,615 s.

A ``.ci/run`` of the same commit in a clean clone with ``CI=true`` and an
empty ``HOME``, held to two cores by ``taskset -c 0,1`` while the rest of the
machine stayed near a load of two, took 82 minutes 36 seconds, with 4,955 s
of wall time and 9,890 s of processor time in the runner's tests. It gave 92
passed, the known failure as listed and 30 of 30 mutants killed. Before that
run, the two-core time had been estimated as follows. Started in list order on two slots with
the processor times of that run, the entries end after 5,340 s, against
5,328 s for the processor time split evenly, so the order keeps both cores
busy. With the ratio of wall time to processor time of the two-core run of
Table 20, this estimates the tests of ``.ci/run`` on two cores at about 90
minutes. This is an estimate, not a measurement.

The last ``.ci/run``, in a clean clone with ``CI=true`` and an empty
``HOME``, after the refusal of a START was added, was held to three cores by
``taskset -c 5-7`` while a five-thread layout and two syntheses ran beside
it. It took 58 minutes 49 seconds, with 3,528 s of wall time and 10,545 s of
processor time in the runner's tests. It gave 99 passed, none failed, the
known failure ``top_clip_reuse`` as listed, 30 of 30 mutants killed, and
99.0 % of lines and 98.8 % of branches. Its processor time, split evenly over
two cores, gives 88 minutes for the tests alone. The two-core time has not
been measured on this suite.

The long runs and the sweeps stay out of ``make ci``, which would otherwise
take far longer than its time on two cores. They are ``make long``
(``top_speed_long``, ``top_wb_t15`` and ``top_wb_sweep``), ``make
nb-sweep-200`` (``top_sweep.1`` to ``top_sweep.4`` and ``top_sweep``, about
2,300 s of processor time) and ``make wb-sweep-200`` (about 2.7 CPU-hours).
CI therefore does not check the detection rate of either build on each
landing.

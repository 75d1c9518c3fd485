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
level. It is laid out in the partitions of section 4, which together hold
the logic of every unit, because the layout of the capture alone, with
21,639 cells and 40 RAMs, took 19.2 GB of the layout machine's 24 GB, and
the whole design has 374,295 cells and 405 RAMs. A release needs a passing
layout of every partition. None of these steps is part of ``make ci``, whose
run time is given in section 5.

Table 1 lists the steps and the targets that run them.

.. table:: Table 1. Sign-off steps

   ==============================  ==============================================  =======
   Step                            Target                                          Section
   ==============================  ==============================================  =======
   Synthesis of aq_top             ``make synth``, ``make synth SYN_BUILD=wb``     2
   Netlist from X through reset    ``make gate-reset``                             3
   Top-level tests on the netlist  ``make gate-top``                               3
   Layout of every partition       ``make pnr``                                    4
   Check of finished layouts       ``make pnr-report``                             4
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

``aq_top`` is laid out only in partitions, so a path between units is timed
only here, before placement. The layout partitions see their neighbours only
through the port budgets of section 4.3.

The runs of Table 2 and every layout of section 4 were checked by the period
check. Most flat sizes of Table 8 predate it, and their periods are the
defaults of ``syn/config.mk``, 1,666 ps for clk since the flow was added.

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

``make pnr`` lays out the partitions of Table 7 one after another, each in
``build/pnr/<partition>`` with its log in ``build/pnr/<partition>.log``, and
passes only if every partition passes. A failing partition does not stop the
others, and the run ends with a line per partition and ``RESULT: pnr N of M
partitions pass``. ``PNR_PARTS`` selects some of the partitions, and
``make -j2 pnr`` runs two at once. Each partition runs the flow with the
configuration and constraints of ``make synth`` through routing, with
``PNR_CORES`` threads (4 by default). The script ``syn/pnr_report.tcl`` then
loads the final database with the extracted parasitics and prints the
figures of section 4.5, and a partition passes only if every condition of
Table 6 holds for its top and for each of its hard blocks. A missing report,
section or figure is a failure. ``make pnr-report`` repeats the checks on
finished runs.

Another top is laid out alone by giving it as ``make synth`` takes it, and
its run is then made in ``build/pnr/<top>`` (``PNR_WORK`` moves it)::

   make pnr SYN_TOP=aq_detect_lane SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS=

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
timing.

The macros of a partition are placed by ``syn/macro_place.tcl``, which the
flow runs just before its own macro placer. The RAM macros stand in columns
of back-to-back pairs, one in R0 and one in MY, so that the pin edge of every
RAM faces a channel, and each column holds as many tiers as the core height
allows. The spare width and height are shared evenly among the channels and
the gaps between tiers, the core edges included. The script stops with an
error when a channel would be narrower than the two halos plus one vertical
routing track for each pin that faces it. Hard blocks (section 4.4) have
pins on every edge and stand in their own columns at the right edge of the
core. Each is kept from its neighbours and the core edge by the two halos
plus one routing track for each pin on the facing edge, and the RAM columns
take the width to their left. Every macro and block is fixed, so the flow's
own placer finds nothing to place and skips. A partition without macros does
not run the script. The RAM placement of a partition without blocks is the
one the script gave before it took blocks, which the floorplans of the
capture with both forms of the script showed macro by macro.

4.2 Partitions
--------------

A unit is laid out whole where its synthesis (Table 8) has fewer than 40,000
cells. A larger unit is laid out at a reduced size where that size holds all
of its logic, and with its larger sub-modules laid out first as hard blocks
(section 4.4), so that the partitions of Table 7 together hold all the logic
of every unit of the narrowband build. The lane multiplexer of ``aq_top``, its only logic
outside the units, is placed in front of the transform in the transform's
shell (``rtl/lint/aq_transform_flat.sv``). The wideband build differs from
the narrowband one in its parameters, except for the sixteen-point and
two-point kernels of its 32-point pass, which only it contains, and those
two are partitions of their own. The store is laid out as the wideband build
at 800 points. The wideband units at their own full sizes are not laid out.

Table 7 lists the partitions of ``make pnr``. Every top is read with
``SYN_FLIST=syn/aq_syn_units.f``, and the blocks are built with the
parameters shown, which ``syn/synth_blocks.tcl`` checks against every
instance.

.. table:: Table 7. Partitions of make pnr

   ==============  ================================  ==============================================  ========================================
   Partition       Top and parameters                Hard blocks and their parameters                Holds
   ==============  ================================  ==============================================  ========================================
   ``sequencer``   ``aq_sequencer_flat``,            None                                            The whole sequencer
                   ``WIDEBAND=0``
   ``host``        ``aq_host_flat``, ``WIDEBAND=0``  None                                            The whole host with its AXI ports
   ``capture``     ``aq_capture_flat``,              None                                            The whole capture with its 40 snapshot
                   ``WIDEBAND=0``                                                                    RAMs, the only partition with fe_clk
   ``replica``     ``aq_replica_flat``,              None                                            The whole replica
                   ``WIDEBAND=0``
   ``transform``   ``aq_transform_flat``,            ``aq_xf_cmul`` (``TW_W=19``, 4 instances),      The whole transform at 5,000 points and
                   ``N1=8 R5_DIGITS=4``              ``aq_xf_p8``, ``aq_xf_wino5``                   the lane multiplexer of ``aq_top``
   ``store``       ``aq_spectrum_store_flat``,       ``aq_store_cmul`` (``LEFT_MAX=16 AMOUNT_W=5``,  The whole store at 800 points, with 4
                   ``WIDEBAND=1 R5_DIGITS=2``        5 instances)                                    slots
   ``detect``      ``aq_detect_flat``,               ``aq_detect_lane`` (``BEATS=200 SLOTS=7         The whole detect at 1,000 points, with
                   ``WIDEBAND=0 R5_DIGITS=3``        ACC_W=30 AMOUNT_W=6``, 5 instances),            7 accumulator slots
                                                     ``aq_detect_topk`` (``DEPTH=10 VALUE_W=30
                                                     INDEX_W=8``, 5 instances)
   ``p16``         ``aq_xf_p16``                     ``aq_xf_wino8`` (``IN_W=21 FRAC_W=5             The wideband sixteen-point kernel
                                                     OUT_W=30``)
   ``p2``          ``aq_xf_p2``                      None                                            The wideband two-point kernel
   ==============  ================================  ==============================================  ========================================

Table 8 gives the flat sizes that decide how each unit is laid out, from
``make synth`` with ``SYN_FLIST=syn/aq_syn_units.f``, before placement. These
syntheses are of the RTL before every multiplier became one two-stage
``aq_mul``, which changes the counts by a few percent, and the host row is
of the present RTL.

.. table:: Table 8. Flat sizes of the units and kernels

   ===========================  ===============================================  ==============  ======
   Unit or kernel               Top and parameters                               Standard cells  Macros
   ===========================  ===============================================  ==============  ======
   Capture                      ``aq_capture_flat``, ``WIDEBAND=0``              13,518          40
   Replica                      ``aq_replica_flat``, ``WIDEBAND=0``              38,489          0
   Transform                    ``aq_transform_flat``, ``N1=8 R5_DIGITS=4``      122,955         40
   Transform at 200 points      ``aq_transform_flat``, ``N1=8 R5_DIGITS=2``      154,368         0
   Store                        ``aq_spectrum_store_flat``, ``WIDEBAND=0``       83,241          45
   Store at 800 points          ``aq_spectrum_store_flat``,                      58,147          10
                                ``WIDEBAND=1 R5_DIGITS=2``
   Detect                       ``aq_detect_flat``, ``WIDEBAND=0``               104,975         280
   Sequencer                    ``aq_sequencer_flat``, ``WIDEBAND=0``            11,533          0
   Host                         ``aq_host_flat``, ``WIDEBAND=0``                 8,646           0
   Sixteen-point kernel         ``aq_xf_p16``                                    66,283          0
   Two-point kernel             ``aq_xf_p2``                                     23,859          0
   ===========================  ===============================================  ==============  ======

Fewer points do not make a unit smaller where an array falls to 4,096 bits
or less, because it is then built from flip-flops instead of a macro. The
transform is therefore laid out at full size, where its 40 RAMs are small
register files, and the store and detect at the sizes of Table 7, where every
array that is a macro at full size is still one. At full size the store holds 45 RAMs of the
size of the capture's 40, whose layout took 19.2 GB (section 4.6), and the
detect holds 280.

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
budgets the full-size store meets the clock before placement by +251.6 ps. The threshold ratio of ``aq_detect_result`` comes straight from a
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

4.4 Hard blocks
---------------

``PNR_BLOCKS`` names sub-modules of a partition that are laid out first, each
once and alone, in the run ``<top>_<block>`` under the partition's run, and
then placed in the partition as hard macros through the flow's hierarchical
mode (``BLOCKS``). A block is built with its default parameters, those that
``syn/config.mk`` gives it (``SYN_BLOCK_PARAMS``), or those of the partition
in the Makefile (``PNR_BLOCK_PARAMS``), and with the port budgets of its own
name (section 4.3). Each block run ends with an abstract, a LEF view and a
Liberty timing model per corner. The top is then synthesized with every
instance of a block left unelaborated, and ``syn/synth_blocks.tcl`` stops
the synthesis unless each instance has exactly the parameters that the
block was built with. The top sees a block only through its timing model, so
the paths inside a block are checked in the block's own run alone.
``syn/pnr_report.tcl`` checks every block run and then the top, where it
also requires an instance of each block and a timing model at each corner.

A block keeps its wiring and power grid at M5 and below
(``syn/pdn_block.tcl``), and its top straps M6 across it
(``syn/pdn_parent.tcl``). The flow takes one level of blocks. The detect lane
as a block is built at 25 % core utilization instead of 40 %, because its
RAMs cover M1 to M4, so only M5 crosses them. At 40 % the global router's
maze stage stopped with GRT-0183 on a net between the RAM columns of a full
size lane.

4.5 Results
-----------

Table 9 gives the last run of each partition of ``make pnr``. Slacks are the
worst slack from ``syn/pnr_report.tcl`` on the routed layout, with propagated
clocks and extracted parasitics, or the worst slack that the flow reported
after global routing where a run ended before the report. Every partition
that passes also meets the other conditions of Table 6, with every net
routed, no router DRC violation, clk at 1,666 ps and every connected port
timed from both its delays. All runs are of the present RTL and constraints.
``store`` and ``detect`` were run by ``make pnr PNR_PARTS=store`` and
``make pnr PNR_PARTS=detect``. The other partitions were run by
``make pnr SYN_TOP=...`` with the top, parameters and blocks of Table 7,
which is the recipe that each partition of ``make pnr`` runs. The runs shared
one eight-core machine of 24 GB and were paused in turn when memory ran
short, so their run times are not given, and the peak memory is the largest
of any step of the run.

``make pnr`` therefore fails, with 5 of its 9 partitions passing. The host
and capture runs predate the partition mode of ``make pnr``, and their RTL,
constraints and flow settings are those of the present commit. The capture's
macro placement with the present ``syn/macro_place.tcl`` was checked against
that of its run, by taking the capture through floorplanning with both
scripts, and every RAM lands on the same position. ``transform`` and ``p16``
were not run to the end in the time given to the layouts, and the runs of
``store`` and ``detect`` failed.

The worst setup path of the ``store`` top after global routing runs from the
input port ``wr_re[64]`` through the rounding carry and clip test of
``aq_store_narrow`` and the OR of the ten clip flags to ``clip_sticky``, and
five endpoints fail. The worst path of the ``detect`` top runs from an output
of the lane block ``gen_lane[3].u_lane`` across the 552.5 um die to the
output port ``ctl_ready``. Neither top has passed global routing on timing,
and the detailed router of each grew past the memory left beside the other
runs and was stopped by the system. Table 10 gives the hard blocks, each of
which passes on its own.

.. table:: Table 9. Partitions of make pnr

   =============  ============================================  ============  =============  ===========  ===========  ===========  ==============
   Partition      Result                                        Standard      Setup at WC    Setup at BC  Hold at WC   Hold at BC   Peak memory
                                                                cells
   =============  ============================================  ============  =============  ===========  ===========  ===========  ==============
   ``sequencer``  Pass, present RTL                             14,706        +91.2 ps       +220.1 ps    +80.3 ps     +54.6 ps     4.6 GB
   ``host``       Pass, present RTL, run before the partition   10,777        +63.4 ps       +212.5 ps    +81.6 ps     +54.5 ps     4.2 GB
                  mode of make pnr
   ``capture``    Pass, present RTL, run before the partition   21,639 and    +22.8 ps       +160.0 ps    +100.0 ps    +45.4 ps     19.2 GB
                  mode of make pnr (section 4.6)                40 RAMs
   ``replica``    Pass, present RTL                             43,157        +125.5 ps      +238.9 ps    +90.6 ps     +55.8 ps     12.4 GB
   ``transform``  Not run to the end. Its blocks aq_xf_cmul     None          None           None         None         None         8.9 GB
                  and aq_xf_p8 pass (Table 10), and the run                                                                         (aq_xf_p8)
                  was stopped in the clock tree step of the
                  aq_xf_wino5 block
   ``store``      Fail. After global routing setup at WC        Not routed    -19.4 ps       Not routed   Not routed   Not routed   13.3 GB
                  misses by 19.4 ps, and the detailed router                  after global
                  was stopped by the out-of-memory handler at                 routing
                  20 % of its first iteration. Its block
                  passes
   ``detect``     Fail. After global routing setup at WC        Not routed    -313.6 ps      Not routed   Not routed   Not routed   17.4 GB
                  misses by 313.6 ps, and the detailed router                 after global
                  was stopped by the out-of-memory handler at                 routing
                  60 % of its first iteration. Its blocks pass
   ``p16``        Not run to the end. Its block passes, and     58,638        +248.2 ps      Not routed   Not routed   Not routed   16.4 GB, still
                  the top was in detailed routing when the      placed        after global                                          routing
                  runs were collected                                         routing
   ``p2``         Pass, present RTL                             25,896        +285.9 ps      +786.6 ps    +76.0 ps     +55.5 ps     7.3 GB
   =============  ============================================  ============  =============  ===========  ===========  ===========  ==============

The sequencer gives the same figures as its run before the two-stage
multipliers, and the detect result, laid out alone on the present RTL with
``make pnr SYN_TOP=aq_detect_result SYN_FLIST=syn/aq_syn_units.f
SYN_PARAMS=``, passes with +193.6 ps setup at WC and +56.8 ps hold at BC.

.. table:: Table 10. Hard blocks

   ==================  =============  ============  ===========  ===========  ===========  ===========  ===========
   Block               Partition      Standard      Setup at WC  Setup at BC  Hold at WC   Hold at BC   Peak memory
                                      cells
   ==================  =============  ============  ===========  ===========  ===========  ===========  ===========
   ``aq_xf_cmul``      ``transform``  12,529        +114.2 ps    +835.4 ps    +73.9 ps     +54.8 ps     4.0 GB
   ``aq_xf_p8``        ``transform``  25,841        +409.4 ps    +815.5 ps    +71.5 ps     +53.2 ps     8.9 GB
   ``aq_store_cmul``   ``store``      7,965         +447.2 ps    +877.6 ps    +120.0 ps    +58.0 ps     3.8 GB
   ``aq_detect_lane``  ``detect``     10,911 and    +502.4 ps    +818.4 ps    +69.2 ps     +48.4 ps     8.1 GB
                                      14 RAMs
   ``aq_detect_topk``  ``detect``     7,481         +483.3 ps    +760.3 ps    +78.0 ps     +55.4 ps     2.8 GB
   ``aq_xf_wino8``     ``p16``        17,587        +46.6 ps     +561.1 ps    +80.5 ps     +54.1 ps     5.2 GB
   ==================  =============  ============  ===========  ===========  ===========  ===========  ===========

4.6 Capture
-----------

The capture is the partition with fe_clk and the clock crossings, and its 40
snapshot RAMs span most of its die. The snapshot read data are registered
twice after the RAMs, so no path runs from a RAM output to a port, and the
clock tree clusters each pair of RAMs alone (``syn/config.mk``), so that the
RAM clocks stay close to the write data registers that feed them. Table 11
gives its layout from ``make pnr SYN_TOP=aq_capture_flat
SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0" PNR_CORES=5``, on the
present RTL and constraints.

.. table:: Table 11. Capture layout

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


5. CI run time
==============

``.ci/run`` checks and installs the tools and then calls ``make ci``.
``dv/run_tests.py`` prints the wall time and processor time of each entry and
of the whole run. The order in which it starts the entries is given in
Anticosti-ACQ top-level verification, section 10. Table 12 gives the last two
measured runs, each in a clean clone with ``CI=true`` and an empty ``HOME``.

.. table:: Table 12. make ci run times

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

The runs of Table 12 predate the two-stage multipliers. The next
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

Table 13 gives the synthesis of the two partitions that hold only
multipliers, before and after the change, from ``make synth`` with
``SYN_FLIST=syn/aq_syn_units.f``.

.. table:: Table 13. Synthesis of the multiplier partitions before and after the generate-loop tree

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
The layouts of section 4 are of the present form. The flat sizes of
Table 8 are of the earlier form or older RTL.

In the coverage data of ``make ci``, ``aq_mul`` now has 3 line points and 2
branch points instead of 11 and 12, all hit before and after. The four
points of ``rows_after`` and ``tree_levels`` are excluded, because both
functions now only set localparams and sizes.

5.2 Run time on the present RTL
-------------------------------

Table 14 gives the processor time of a set of entries, run with
``dv/run_tests.py -j 3 --only ...`` in fresh build folders. The first run of
the earlier form started on a quiet machine. Its second run and the run of
the present form followed each other with a layout and other simulations on
the machine.

.. table:: Table 14. Processor time of single entries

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
Table 12, this estimates the tests of ``.ci/run`` on two cores at about 90
minutes. This is an estimate, not a measurement.

The last ``.ci/run``, in a clean clone with ``CI=true`` and an empty
``HOME``, after the refusal of a START was added, was held to three cores by
``taskset -c 5-7`` while a five-thread layout and two syntheses ran beside
it. It took 58 minutes 49 seconds, with 3,528 s of wall time and 10,545 s of
processor time in the runner's tests. It gave 99 passed, none failed, the
known failure ``top_clip_reuse`` as listed, 30 of 30 mutants killed, and
99.0 % of lines and 98.8 % of branches. Its processor time, split evenly over
two cores, gives 88 minutes for the tests alone.

The suite was then run on two cores. The last ``.ci/run``, in a clean clone
with ``CI=true`` and an empty ``HOME`` and ccache folder, held to two cores
by ``taskset -c 6,7`` while layouts ran on the other six, took 68 minutes
36 seconds, with 4,116 s of wall time and 8,207 s of processor time in the
runner's tests. It gave 99 passed, none failed, the known failure
``top_clip_reuse`` as listed, 30 of 30 mutants killed, and 99.0 % of lines
and 98.8 % of branches. That leaves 51 minutes of the 120-minute limit. A
run of the commit before, with the layouts on every core for its first 28
minutes, took 68 minutes 52 seconds with the same results.

The long runs and the sweeps stay out of ``make ci``, which would otherwise
take far longer than its time on two cores. They are ``make long``
(``top_speed_long``, ``top_wb_t15`` and ``top_wb_sweep``), ``make
nb-sweep-200`` (``top_sweep.1`` to ``top_sweep.4`` and ``top_sweep``, about
2,300 s of processor time) and ``make wb-sweep-200`` (about 2.7 CPU-hours).
CI therefore does not check the detection rate of either build on each
landing.

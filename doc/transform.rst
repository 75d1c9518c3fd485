==============================
Anticosti-ACQ transform engine
==============================

1. Design
=========

``aq_transform`` computes the forward DFT X[k] = sum x[n] exp(-2 pi i n k / N)
of one block of N = N1 x N2 complex points, with N1 = 8 (narrowband) or 32
(wideband) and N2 = 5^D. The full builds use D = 4, so N is 5,000 or 20,000.
The sign convention and the absence of scaling match ``numpy.fft.fft``, and
the true result is the output times 2^out_exp.

The Good-Thomas (prime factor) map splits the transform into an N1-point and
an N2-point transform with no twiddles between them. Input point n is held at
(n1, n2) = (n mod N1, n mod N2), and the result at (k1, k2) is frequency
k = (N2 k1 + N1 k2) mod N. The N2 factor is done as D decimation-in-frequency
radix-5 passes over the base-5 digits of n2, most significant digit first,
each a 5-point Winograd module followed by twiddles. The N1 factor is one
pass of 8-point Winograd modules in the narrowband build, and a pass of
split-radix 16-point modules followed by a twiddled radix-2 pass in the
wideband build. The power-of-two passes sit between the first and the last
radix-5 pass. The prime factor split and the Winograd modules follow
"Optimized FFT Algorithm and its Application to Fast GPS Signal Acquisition",
sections 4.4 and 4.5.

Data are 20-bit signed I and Q held in five single-read single-write banks of
N/5 words of 40 bits. Every pass works in place and moves five points per
clock (radix-5) or four points per clock (power-of-two), with one read and one
write per bank per clock and no bank conflict. The first pass takes its
points straight from the input lanes, and the last pass sends its results
straight to the output lanes, so a transform has no load or unload phase.

Every pass has its own shift, chosen from the largest value written by the
pass before, so that no pass after the first can overflow (section 6).

Table 1 lists the modules.

.. table:: Table 1. Modules

   ====================  ==============================================================
   Module                Function
   ====================  ==============================================================
   aq_transform          Top level, working memory banks
   aq_xf_sequencer       Pass schedule, pass shifts, exponent, saturation, completion
   aq_xf_address         Read and write point generation, twiddle exponents, lane
                         order of the first pass, output map of the last pass
   aq_xf_walk            Digit counters that step through one pass
   aq_xf_locate          Bank and address of every point of a step
   aq_xf_bank_xbar       Bank routing, lane rotation, read and write alignment
   aq_xf_compute         Kernel feed, kernels, write steps
   aq_xf_max             Largest magnitude written by a pass
   aq_xf_pass_pkg        Pass kinds, schedule functions, residue mod 5
   aq_xf_r5              Radix-5 Winograd butterfly with output twiddles
   aq_xf_p8              8-point Winograd module (narrowband)
   aq_xf_p16, aq_xf_p2   Split-radix 16-point module and twiddled radix-2 pair
                         (wideband)
   aq_xf_kernel_pipe     Valid, tag and shift pipelines of a kernel
   ====================  ==============================================================

The kernels round once at their output, with convergent rounding, clip to
20 bits and flag any clip. Each kernel passes its valid bit and a tag from
input to output through ``aq_xf_kernel_pipe``, so the engine holds no kernel
latency constant. The same module delays the pass shift to the kernel's
rounding stage.

2. Ports
========

The parameters are ``N1`` (8 or 32) and ``R5_DIGITS`` (D, 2 to 4). Table 2
lists the ports. The index width of both lane interfaces is
$clog2(N/5) (10 at 5,000 points, 12 at 20,000).

.. table:: Table 2. Ports

   ==================  =========  ==============================================================
   Port                Direction  Function
   ==================  =========  ==============================================================
   clk                 in         Engine clock
   rst_n               in         Synchronous reset, active low
   ctl.ready           out        A start can be accepted
   ctl.start           in         One-cycle start pulse, only while ``ready``
   ctl.in_shift        in         Signed right shift of the first pass (negative is a left
                                  shift), sampled with ``start``
   ctl.in_exp          in         Signed exponent of the input, sampled with ``start``
   ctl.out_exp         out        in_exp plus the sum of all pass shifts, valid from the first
                                  output beat of a transform to the first of the next
   ctl.done            out        One-cycle pulse in the cycle after the last output beat
   ctl.done_sat        out        A kernel clipped during the transform, valid with ``done``
                                  and held until the next ``done``
   in_lane             in         N/5 beats after ``start``, index 0, 1, ... N/5 - 1, lane j
                                  holding x[index + j N/5]; bubbles allowed, no backpressure
   out_lane            out        N/5 beats, each index once in any order, lane j holding
                                  X[index + j N/5]; no backpressure
   ==================  =========  ==============================================================

The first input beat may come in the cycle after ``start``. ``ready`` is high
after reset and rises again in the ``done`` cycle, and a start accepted there
is handled normally.

3. Pass schedule
================

A radix-5 pass on digit p (t = D - 1 - p passes have gone before it) takes
the five points that differ only in digit p of n2, computes their 5-point DFT,
and multiplies output q by W_N2^(q r 5^t), where r is n2 mod 5^p. Output q is
written where digit p equals q, so the n2 digits end up reversed relative to
k2. The narrowband power-of-two pass is an 8-point DFT over n1, in natural
order. In the wideband build the 16-point pass transforms the even and the odd
n1 separately and writes Y_r[k'] to n1 = 2k' + r, and the radix-2 pass forms
X1[k' + 16q] = Y_0[k'] + (-1)^q W32^(k') Y_1[k'] and writes it to n1 = 2k' + q.

Table 3 gives the pass schedule of the full builds. A radix-5 pass takes N/5
clocks, the 8-point pass two clocks per column of n2, and the 16-point and
radix-2 passes eight clocks per column.

.. table:: Table 3. Pass schedule, D = 4

   =====  ======================  ================  ======================  ================
   Pass   Narrowband              Clocks            Wideband                Clocks
   =====  ======================  ================  ======================  ================
   0      Radix-5 first, digit 3  1,000             Radix-5 first, digit 3  4,000
   1      Radix-5, digit 2        1,000             Radix-5, digit 2        4,000
   2      8-point                 1,250             16-point                5,000
   3      Radix-5, digit 1        1,000             Radix-2                 5,000
   4      Radix-5 last, digit 0   1,000             Radix-5, digit 1        4,000
   5                                                Radix-5 last, digit 0   4,000
   Sum                            5,250                                     26,000
   =====  ======================  ================  ======================  ================

The reduced sizes keep the same order. With D = 3 the passes are radix-5
first (digit 2), radix-5 (digit 1), the power-of-two passes and radix-5 last
(digit 0). With D = 2 they are radix-5 first (digit 1), the power-of-two
passes and radix-5 last (digit 0).

Each pass drains completely before the next one starts, because the next
shift depends on the largest value the pass wrote. The sequencer then loads
both walkers of ``aq_xf_address`` with the next pass kind and digit.

4. Working memory
=================

4.1 Bank map
------------

Point (n1, n2) is held in bank (n1 + sum of the base-5 digits of n2) mod 5 at
address n1 N2/5 + floor(n2/5). For a fixed n1 and fixed upper digits of n2,
the five values of digit 0 land in five banks at one address, so every bank
word holds exactly one point.

Table 4 lists the points that one clock moves in each pass kind. In the
table, s is the digit sum of n2 mod 5, taken without digit p in the radix-5
row.

.. table:: Table 4. Points per clock

   ===========  =============================================  ==============================
   Pass kind    Points of one clock                            Banks
   ===========  =============================================  ==============================
   Radix-5      n2 with digit p = q for q = 0 to 4, n1 fixed   (n1 + s + q) mod 5
   8-point      n1 = 4h + i of one column, i = 0 to 3          (s + 4h + i) mod 5
   16-point     n1 = 2 (4g + i) + r of one column, i = 0 to 3  (s + r + 3g + 2i) mod 5
   Radix-2      n1 = 4c + i of one column, i = 0 to 3          (s + 4c + i) mod 5
   ===========  =============================================  ==============================

In every row the points of one clock fall in distinct banks, because q or i
enters with a factor of 1 or 2, and both are invertible mod 5. Each pass is in place, and the points of different steps of
a pass are disjoint, so the read and the write of one clock, which always
belong to different steps, never meet at one bank address.

4.2 Walk order
--------------

``aq_xf_walk`` steps through a pass with one counter per base-5 digit of n2
and a group counter. No divide or modulo operator is applied to a signal, and
the residue mod 5 of a digit sum is formed by conditional subtraction. Table 5
gives the step order.

.. table:: Table 5. Step order

   ===============  ====================================================================
   Pass kind        Order, fastest first
   ===============  ====================================================================
   Radix-5 first    Input index n0: n1 and all digits of n2 count together (n0 mod N1,
                    n0 mod N2)
   Radix-5 other    Digits of n2 other than p, highest first, then n1 (the last pass
                    counts k1, read at n1 = k1 in narrowband and n1 = 2 (k1 mod 16) +
                    floor(k1 / 16) in wideband)
   8-point          h, then the column n2
   16-point         g, then r, then the column n2
   Radix-2          c, then the column n2
   ===============  ====================================================================

``aq_xf_address`` holds two walkers. The read walker steps once per clock, or
once per input beat in the first pass. The write walker steps once per write
step of the kernels, which return results in order, so it replays the same
sequence. ``aq_xf_locate`` turns the walker state into the bank and address of
each of the five slots in three pipeline stages.

5. Lanes
========

5.1 First pass
--------------

The five points of input beat n0 differ only in the top digit of n2, because
N/5 mod N2 = (N1 mod 5) 5^(D-1). Lane j has top digit (d + c j) mod 5, where
d is the top digit of n0 mod N2 and c = N1 mod 5 (3 in narrowband, 2 in
wideband). Butterfly input m therefore takes lane ((m - d) c') mod 5, with c'
the inverse of c mod 5 (2 in narrowband, 3 in wideband). The lane select is
computed from the read walker and applied by a registered multiplexer in
``aq_xf_bank_xbar``.

5.2 Last pass
-------------

The butterfly of the last pass at (k1, c), with c being k2 without its top
digit, produces frequencies k = base + q N/5 for outputs q = 0 to 4, where
base = (N2 k1 + N1 c) mod N. Output q goes to lane (L + q) mod 5 at index
base mod N/5, with L = floor(base / (N/5)). The write side keeps (index, L)
as a counter that adds N1 per butterfly and wraps at N/5, and reloads it from
a second counter that adds N2 per k1. A registered multiplexer rotates the
butterfly outputs onto the lanes.

6. Block floating point
=======================

Pass 0 divides its results by 2^in_shift. Every later pass p gets the shift

   s_p = g_p + b_(p-1) - 19

where b_(p-1) is the bit length of the OR, over every I and Q written by the
pass before, of x XOR (sign of x) (x itself when positive, ``|x| - 1`` when
negative), and g_p is the log2 growth bound of the pass in Table 6. Every
written value then satisfies ``|x| <= 2^b``, the pass output stays below
2^(g + b) before the shift, and no pass after the first can clip. A negative
shift is a left shift that uses the full range when the data are small.

.. table:: Table 6. Growth bounds

   ==============================  =================  ===
   Pass kind                       Bound              g
   ==============================  =================  ===
   Radix-5 with twiddles           5 sqrt(2) m < 8 m  3
   8-point                         < 16 m             4
   16-point                        < 32 m             5
   Radix-2 with twiddle            < 4 m              2
   ==============================  =================  ===

The output exponent is out_exp = in_exp + s_0 + s_1 + ..., in 8-bit two's
complement. A clip in any kernel sets the sticky saturation flag that is
reported as ``done_sat``.

7. Pipeline
===========

Table 7 gives the stages of one step, counted from the clock in which the
walker steps. RAM outputs, lane multiplexers, bank multiplexers, the maximum
and the shift choice are all registered.

.. table:: Table 7. Pipeline stages

   ======  ==================================================================
   Stage   Work
   ======  ==================================================================
   S0      Read walker steps (on ``in_lane.valid`` in the first pass)
   S1      Slot coordinates, twiddle base, lane select; input lanes registered
   S2      Row, column and digit sum per slot, twiddles W^(q r 5^t)
   S3      Slot bank (mod 5) and address; first pass: lanes rotated onto the
           kernel feed
   S4      Read requests routed to the banks
   S5      RAM read
   S6      RAM output registered
   S7      Bank data rotated onto the kernel feed
   T0      Kernel result, write walker steps
   T1      Write step registered, maximum OR, output map registered
   T2      Output lanes rotated and registered
   T3      Write bank and address, maximum accumulated
   T4      Bank write; bit length of the pass maximum
   T5      Next shift registered, next pass loaded
   ======  ==================================================================

The kernel latency lies between S7 and T0. Every multiplier in the kernels
spans three stages: a carry-save tree of the partial products, the add of
the low half of the product and the add of the high half with the
registered carry. A twiddle multiply adds two stages, which form the real
and imaginary sums in two halves in the same way, and the conjugate and
unit-twiddle select follows the high half. The latency of each kernel is
listed in the kernel testbench description.

8. Cycle counts
===============

Table 8 gives the cycles from the first input beat to the last output beat of
the full builds, with no input bubbles, as measured by the tests
``transform_sqnr_5000`` and ``transform_sqnr_20000`` of ``make test``
(``python3 dv/transform/run_transform_tests.py sqnr_5000 sqnr_20000``). The
figures include the latency of the kernels.

.. table:: Table 8. Transform cycles

   ===========  ================  ============================  ======
   Points       Butterfly clocks  First input to last output    Limit
   ===========  ================  ============================  ======
   5,000        5,250             5,374                         6,000
   20,000       26,000            26,150                        27,500
   ===========  ================  ============================  ======

The difference is the drain at the pass boundaries and the latency of the
last pass. With the next start in the ``done`` cycle, the same tests measured
a start every 5,375 cycles at 5,000 points and every 26,151 cycles at 20,000
points. Bubbles on ``in_lane`` lengthen only the first pass. The accuracy
figures of the same tests are in the transform verification document.

9. Reduced sizes
================

The sizes 8 x 25, 8 x 125 and 32 x 25 run the same RTL with ``R5_DIGITS`` of
2 or 3, for simulation and for the proofs of section 10.

The size 8 x 5 is not built. Its single radix-5 digit leaves room for one
radix-5 pass only, but the first pass (input lanes to banks) and the last pass
(banks to output lanes) are distinct radix-5 passes, with the power-of-two
passes between them. 8 x 25 is therefore the smallest size.

10. Verification
================

10.1 Assertions
---------------

``aq_transform_chk`` is bound into every ``aq_transform`` and holds the
concurrent assertions of Table 9.

.. table:: Table 9. Bound assertions

   ==================================  ===========================================================
   Assertion                           Rule
   ==================================  ===========================================================
   reads_in_distinct_banks             Enabled read slots of one clock are in distinct banks
   writes_in_distinct_banks            Enabled write slots of one clock are in distinct banks
   no_read_write_same_address          No bank reads and writes one address in one clock
   read_reaches_bank                   Every read slot reaches its bank with its address
   write_reaches_bank                  Every write slot reaches its bank with its address
   read_in_range, write_in_range       Bank below 5, address below N/5
   pass_order                          Pass kinds and digits in the schedule of section 3
   pass_count_per_build                No more passes than the build has
   every_point_once_per_pass           Every pass reads and writes exactly N points (the first
                                       pass writes only, the last pass reads only)
   last_pass_points                    The same for the last pass, checked at ``done``
   load_after_drain                    A pass is loaded only when both walkers are idle
   kernel_outputs_match_walker         No write step arrives after the write walker finished
   last_write_ends_walk                The kernel tag of the last write ends the write walk
   no_clip_after_first_pass            Only pass 0 may clip
   input_in_first_pass                 Input beats come only in the first pass, N/5 of them
   input_index_in_order                Input indices 0 to N/5 - 1 in order
   output_in_last_pass                 Output beats come only in the last pass
   output_index_in_range               Output index below N/5
   output_index_once                   Every output index once per transform
   output_exponent                     out_exp = in_exp + sum of pass shifts at every output beat
   done_after_last_beat                ``done`` in the cycle after the N/5-th output beat
   done_only_after_last_beat           ``done`` at no other time
   start_only_when_ready               ``start`` only while ``ready``
   start_loads_first_pass              ``start`` loads the first radix-5 pass
   ready_at_done                       ``ready`` is high in the ``done`` cycle
   ==================================  ===========================================================

10.2 Proofs
-----------

``dv/formal/transform/aq_xf_address.sby`` proves bank-conflict freedom of
``aq_xf_address`` for every pass kind at the reduced sizes. The harness
``aq_xf_address_prove`` loads one pass kind, lets the input lanes bubble
freely, and lets a write step come at any time after the read of the same
step has left the generator. It asserts, as immediate assertions, that the
enabled slots of one clock are in distinct banks on the read and on the write
side, that no read and write of one clock share a bank address, and that the
bank and address of every slot equal the bank map of section 4.1 applied to
the point that a reference walk (written with divide and modulo in the
harness) gives for the same step. Walker invariants against the reference
walk make the proof inductive. Cover tasks show that a read and a write meet
in one clock and, at 8 x 25, that a whole pass completes.

.. table:: Table 10. Proof tasks

   =============  ===============================================  ==========================
   Size           Pass kinds                                       Result
   =============  ===============================================  ==========================
   8 x 25         Radix-5 first, radix-5 last, 8-point             Proved, k-induction
   8 x 125        Radix-5 first, middle, last, 8-point             Proved, k-induction
   32 x 25        Radix-5 first, radix-5 last, 16-point, radix-2   Proved, k-induction
   =============  ===============================================  ==========================

The proofs are unbounded (k-induction with smtbmc and yices, induction depth
8). ``dv/formal/transform/run_formal.sh`` runs all proof and cover tasks and
exits non-zero unless every task reports PASS.

10.3 Coverage of the proofs
---------------------------

The proofs cover the address generator only, at the reduced sizes. Conflict
freedom at 5,000 and 20,000 points, the bank routing in ``aq_xf_bank_xbar``
and the kernels rely on the assertions of Table 9 in simulation.

11. Known limitations
=====================

* The first-pass shift comes from the source. An input much smaller than full
  scale with a large ``in_shift`` loses precision in pass 0 that later passes
  cannot recover.
* ``out_exp`` wraps in 8 bits, and no flag is raised when it does.
* Timing of the pipeline in Table 7 is measured by ``make synth`` before
  placement only. Layout has not been run, so wire loads after placement are
  not in the figures.

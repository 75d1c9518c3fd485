========================
Transform verification
========================

1. Testbench
============

The transform has a testbench of its own, ``tb_transform``
(``dv/transform/tb_transform.sv``). It instantiates ``aq_transform`` at one
size per build, set by the parameters ``N1`` and ``R5_DIGITS``, and connects
it through ``aq_xform_ctl_if`` and two ``aq_lane_if`` instances. Verilator
builds it with ``--timing`` and ``--assert``, with ``--x-assign unique`` and
``--x-initial unique``, and every run starts from a random state
(``+verilator+rand+reset+2``). The design's own bound checkers are compiled
in.

The script ``dv/transform/run_transform_tests.py`` writes a job file for each
run, builds the size it needs once, runs the simulation and checks the result
file against the reference model ``dv/model/aq_xf_ref.py``. It prints its
figures as ``FIGURE:`` lines and exits with a nonzero status on any failure,
including a missing or short result file, a missing pass line, a build error
or a wall-clock time-out.

1.1 Driver
----------

A job gives the first-pass shift ``in_shift``, the input exponent ``in_exp``,
a bubble rate, a largest bubble length, a start delay, a seed, an optional
reset and the N input points. The driver pulses ``start`` in the first cycle in which ``ready`` is
high and the start delay has passed. With a zero delay, transforms therefore
run back to back. It then sends N/5 beats with ``index`` 0 to N/5 - 1 in
order, lane j of beat n0 holding x[n0 + j N/5]. The first beat comes in the
cycle after ``start`` at the earliest. Bubbles are inserted before any beat,
the first included, in bursts of 1 to the largest bubble length. Inputs that
are not qualified by ``start`` or ``valid`` carry random values, so that the
design is seen to ignore them.

A job can also end in a reset of four cycles, applied after a given number of
input beats, a given number of cycles after the last input beat, or a given
number of output beats. The reset closes the transform without a result, and
the next job starts when ``ready`` is high again.

1.2 Monitor
-----------

The monitor samples the interfaces on every rising clock edge. Table 1 lists
its checks. A failed check is printed with its cycle, and the run stops after
20 failures.

.. table:: Table 1. Monitor checks

   ===========================  ===============================================================
   Item                         Check
   ===========================  ===============================================================
   Ready after reset            ``ready`` is high in the first cycle after ``rst_n`` is released
   Output beats                 Only while a transform is open, ``index`` below N/5, each index
                                exactly once per transform, in any order
   ``done``                     One-cycle pulse in the cycle after the last output beat, never
                                outside a transform
   ``out_exp``                  Taken at the first output beat and unchanged until the first
                                output beat of the next transform
   ``done_sat``                 Taken at ``done`` and unchanged until the next ``start``
   ``ready`` after ``done``     High in the cycle after ``done``, unless a start was taken in
                                the ``done`` cycle
   Watchdog                     The run fails after 4 N + 1,000 cycles without a start, an
                                input beat, an output beat or ``done`` while a transform is
                                open or the driver waits for ``ready``
   ===========================  ===============================================================

For every transform the result file holds ``out_exp``, ``done_sat``, the
cycles of the start, of the first and last input beats, of the first and last
output beats and of ``done``, the beat counts, a flag for a transform closed
by a reset, and the N output points in frequency order. The
transform time is counted from the first input beat to the last output beat,
both included.

2. Reference model
==================

The reference is NumPy's float64 FFT of the true input, X = fft(x 2^in_exp),
which has the sign convention and the missing scaling of the transform. The
hardware result is X_hw = out 2^out_exp. The error figure is taken over all N
bins of one transform::

   SQNR = 10 log10( sum |X|^2 / sum |X - X_hw|^2 )

All vectors are drawn from fixed seeds.
Table 2 lists the vector kinds.

.. table:: Table 2. Vector kinds

   =================  ==========================================================================
   Kind               Content
   =================  ==========================================================================
   Uniform            I and Q uniform integers over the whole 20-bit range, -2^19 to 2^19 - 1
   Gaussian           I and Q normal with sigma = 2^19 / 5, rounded and clipped to 20 bits. A
                      component clips with probability 5.7e-7, about once in 170 vectors of
                      5,000 points. The clipped vector is the reference input.
   Corner tone        Every component at -2^19 or 2^19 - 1, set by the signs of cos and sin of a
                      tone at one bin
   Impulse            One nonzero point
   Constant           The same point everywhere
   =================  ==========================================================================

Full-scale input uses ``in_shift`` = 3, because the first radix-5 pass can
grow a component by up to 5 sqrt(2), which is less than 2^3. All vectors use
``in_exp`` = 0 except the exponent vectors of section 4.

For a transform whose pass 0 writes only zeros the model also gives
``out_exp`` exactly. Every later pass then shifts by g - 19, and
``zero_out_exp`` in the model adds these shifts to in_exp + in_shift with
each step held to -128 .. 127, as the transform specification (section 6)
states.

``pass_model`` follows the pass schedule and the shift rule of the transform
specification (sections 3 and 6) one pass at a time. It computes each pass
exactly in float64, shifts, rounds half to even and clips to 20 bits, and
returns the output mantissas in frequency order, ``out_exp`` and the shift
and bit length b of every pass. The kernels use 18-bit constants and
twiddles, so a value that goes through a constant multiply can differ from
the model by an LSB. Values that need no constant multiply, such as an
impulse at x0 with unit twiddles, are exact.

3. Tests
========

Each test is one argument of ``run_transform_tests.py``. Table 3 lists them.

.. table:: Table 3. Transform tests

   ===========  ======================  =======================================  ==========================================
   Test         Size                    Vectors                                  Pass condition
   ===========  ======================  =======================================  ==========================================
   sqnr_5000    8 x 625                 100 uniform, 100 Gaussian, back to back  Every SQNR >= 70 dB, no saturation, every
                                        with no bubbles                          transform <= 6,000 cycles
   sqnr_20000   32 x 625                Same                                     Every SQNR >= 70 dB, no saturation, every
                                                                                 transform <= 27,500 cycles
   reduced      8 x 25, 8 x 125,        36 each, uniform and Gaussian, random    Every SQNR >= 70 dB, no saturation
                32 x 25                 bubbles and start delays
   corners      8 x 125, 8 x 625        Zero, impulses, constants, corner        Section 4
                                        tones, full-scale random, clipping
                                        shifts, input exponents
   bubbles      8 x 625                 4 vectors, each without bubbles and      Every result equal bit for bit to the run
                                        with 4 bubble patterns, gaps up to 200   without bubbles, SQNR >= 70 dB
   reset        8 x 125, 32 x 25,       10 resets in the input, the middle       Monitor checks after each reset, SQNR >= 70
                8 x 625                 passes and the output, each followed     dB and no saturation on every following
                                        by a full transform                      transform
   p8_shift     8 x 125, 8 x 625        5 impulses, one simulation each          Section 5
   ===========  ======================  =======================================  ==========================================

The 200 vectors of the SQNR tests are split over two simulations that run at
the same time. Each simulation still runs its transforms back to back.

4. Corner vectors
=================

The corner test runs the vectors of Table 4 at 8 x 125 and at 5,000 points.
The vectors with ``in_exp`` 5, -7, 123 and 127 run at 5,000 points only.

.. table:: Table 4. Corner vectors

   =========================  ==========================================  ==================================================
   Vector                     ``in_shift``                                Expected
   =========================  ==========================================  ==================================================
   All zero                   3                                           Every output exactly zero, ``done_sat`` low,
                                                                          ``out_exp`` from the model
   Impulse at 6 positions     3                                           SQNR >= 70 dB, every bin within 2^-10 of the
                                                                          impulse magnitude, ``done_sat`` low
   Impulse (300, -200)        -9                                          Same, with the first pass scaled up
   Constant (3 values)        3                                           SQNR >= 70 dB, bin 0 within 2^-12, every other
                                                                          bin below 2^-12 of bin 0, ``done_sat`` low
   Corner tones (15)          3                                           SQNR >= 70 dB, ``done_sat`` low
   Uniform and Gaussian (4)   3                                           SQNR >= 70 dB, ``done_sat`` low
   Uniform                    0 and 1                                     ``done_sat`` high
   Constant (-2^19, -2^19)    2                                           ``done_sat`` high, the first pass gives 5/4 of
                                                                          full scale
   Uniform, in_exp 5 and -7   3                                           Mantissas equal to ``in_exp`` = 0, ``out_exp``
                                                                          larger by ``in_exp``
   Uniform, in_exp 127 and    3                                           Exponent held high at the start and in a later
   123                                                                    pass, ``done_sat`` high, mantissas equal to
                                                                          ``in_exp`` = 0
   All zero, in_exp -100      3                                           Held low in later passes, as for all zero
   All zero, in_exp -128      -9                                          Held low at the start, as for all zero
   Impulse (1, 0), in_exp     5                                           Pass 0 rounds it to zero, held low, as for all
   -120                                                                   zero
   Impulse (300, -200),       -9                                          Held low at the start, ``done_sat`` high,
   in_exp -128                                                            mantissas equal to ``in_exp`` = 0
   Impulse (1, 0), in_exp 0   0                                           ``done_sat`` low. The mantissas are the reference
                                                                          of the next row, and the first pass loses too
                                                                          much to check the SQNR
   Impulse (1, 0), in_exp     0                                           Held low in pass 1, ``done_sat`` high, mantissas
   -128                                                                   equal to ``in_exp`` = 0
   =========================  ==========================================  ==================================================

An impulse or a constant puts the whole signal in one point, so the SQNR sum
alone would let a few wrong bins pass. These vectors are also checked bin by
bin. The tolerances are 128 to 512 times the resolution of a 20-bit result
(2^-19 of full scale), which leaves room for the rounding of every pass and
for the 18-bit constants, while a misplaced or wrongly rotated bin is off by
the full magnitude.

5. Eight-point shift vectors
============================

The 8-point pass shifts by 4 + b - 19, where b is the bit length of the
radix-5 pass before it. That pass writes a component of at least 2^14.5, so
the shift is 0 only when every component it writes lies in -2^15 .. 2^15 - 1.
Because the bit length of a negative component is taken from ``|x| - 1``, a
largest magnitude of exactly 2^15 on a negative component gives b = 15. An
impulse at n2 = 0 with a component just below -2^(18 + in_shift) produces it,
because the radix-5 passes before the 8-point pass copy the impulse with
unit twiddles and the second one rounds it to -2^15.

The shift does not change the outputs of these vectors, so each runs in a
simulation of its own, and its coverage data must show the 8-point cover
point (``cp_xf_p8_shift_positive``, ``_zero`` or ``_negative``) of the
model's shift, and no other. Table 5 lists the vectors with the pass shifts
of the model at 8 x 625. They run at 8 x 125 and 8 x 625, and the last one
is a control with shift 1.

.. table:: Table 5. Eight-point shift vectors

   =========================  ========  =================  ============================
   Impulse                    in_shift  Shifts, 8 x 625    8-point cover point
   =========================  ========  =================  ============================
   x[0] = (-262145, 0)        0         0, 3, 0, -1, 0     ``cp_xf_p8_shift_zero``
   x[0] = (-262148, -262148)  0         0, 3, 0, -1, 0     ``cp_xf_p8_shift_zero``
   x[N2] = (0, -262146)       1         1, 2, 0, 0, 0      ``cp_xf_p8_shift_zero``
   x[0] = (0, -262148)        2         2, 1, 0, -1, 0     ``cp_xf_p8_shift_zero``
   x[0] = (262144, 0)         0         0, 3, 1, -1, 0     ``cp_xf_p8_shift_positive``
   =========================  ========  =================  ============================

The second and fourth vectors put the second radix-5 result exactly on
-32,768.5, which rounding half to even takes to -32,768. Every vector must also give
``done_sat`` low, an SQNR of at least 70 dB, the model's ``out_exp`` and
every output component within 1 LSB of the model. The vector at N2 has
n1 = 1, so the 8-point pass turns it by every power of W8.

6. Results
==========

Table 6 gives the figures printed by ``make test`` (tests
``transform_sqnr_5000``, ``transform_sqnr_20000``, ``transform_reduced``,
``transform_corners``, ``transform_bubbles``, ``transform_reset`` and
``transform_p8_shift``).

.. table:: Table 6. Measured figures

   ============  ============================================  ==================  ==================
   Test          Figure                                        Measured            Target
   ============  ============================================  ==================  ==================
   sqnr_5000     Worst SQNR, uniform                           89.95 dB            >= 70 dB
   sqnr_5000     Worst SQNR, Gaussian                          88.74 dB            >= 70 dB
   sqnr_5000     Cycles per transform, first input to last     5,357               <= 6,000
                 output
   sqnr_20000    Worst SQNR, uniform                           88.73 dB            >= 70 dB
   sqnr_20000    Worst SQNR, Gaussian                          86.72 dB            >= 70 dB
   sqnr_20000    Cycles per transform, first input to last     26,130              <= 27,500
                 output
   reduced       Worst SQNR at 8 x 25, 8 x 125, 32 x 25        92.81, 90.19,       >= 70 dB
                                                               87.33 dB
   corners       Worst SQNR at 8 x 125, 8 x 625                87.65, 81.23 dB     >= 70 dB
   corners       Worst impulse bin error at 8 x 125, 8 x 625   7.1e-5, 8.1e-5      <= 2^-10
   corners       Worst constant bin error at 8 x 125, 8 x 625  2.3e-6, 4.0e-6      <= 2^-12
   bubbles       Runs equal to the run without bubbles         16 of 16            All
   reset         Resets in input, middle passes and output     3, 4, 3 at each     None
                                                               size
   reset         Worst SQNR after reset at 8 x 125, 32 x 25,   90.59, 90.32,       >= 70 dB
                 8 x 625                                       89.89 dB
   p8_shift      Vectors that hit ``cp_xf_p8_shift_zero`` at   4 and 4 of 5        The 4 vectors of
                 8 x 125 and 8 x 625                                               shift 0
   ============  ============================================  ==================  ==================

Back to back, a new transform starts every 5,358 cycles at 5,000 points and
every 26,131 cycles at 20,000 points.

7. Running
==========

A single test is run from the repository root as follows::

   python3 dv/transform/run_transform_tests.py sqnr_5000

The argument ``all`` runs the seven tests in turn. Builds are placed in
``$AQ_BUILD/transform`` (``build/transform`` by default), one folder per size,
and a size is rebuilt only when a source or the build command changes. The
option ``--jobs`` sets how many simulations an SQNR test runs at once (2).
When ``ccache`` is installed, the Verilator runtime is compiled once for all
sizes.

====================================
Anticosti-ACQ top-level verification
====================================

1. Testbench
============

The top-level testbench ``tb_top`` drives ``aq_top`` through its flat ports
only. A test is a folder of plain files written by ``dv/top/run_top_tests.py``:
a command script for the testbench, sample files for the front end, an image
of system memory with chip sequences, the descriptors and the expected records.
The simulator runs the script, and the Python side compares what the engine
wrote to system memory with the reference model of section 2. Table 1 lists
the parts of the testbench.

.. table:: Table 1. Testbench parts

   ======================  ====================================================================
   Part                    Function
   ======================  ====================================================================
   tb_top                  Clocks, resets, register driver, interrupt watcher, cycle watchdog,
                           command interpreter
   aq_tb_axi_mem           AXI4 system memory with INCR bursts, random backpressure on every
                           channel, read and write latency, SLVERR and DECERR injection on
                           address ranges, the manager's protocol checks and stall counts
   aq_tb_frontend          Plays sample files on ``fe_clk``, with optional gaps in
                           ``fe_valid``, and applies ``fe_rst_n`` with samples still offered,
                           optionally also at the edge that samples ``fe_rst_n`` high
   aq_tb_xf_monitor        Bound into every ``aq_transform``. Records the input beats,
                           ``in_exp``, output beats, ``out_exp`` and ``done_sat`` of each
                           transform and checks the transform protocol
   aq_tb_pkg               State shared by the parts
   aq_top_check.py         Log parsing, record extraction and the transform check
   aq_detect_check.py      Exact check of every OK record against the detect reference
                           (section 3.1)
   aq_model.py             Float64 search model, descriptor and record layouts
   aq_detect_ref.py        Fixed-point model of the detect scaling, shared with the detect
                           testbench
   aq_schedule.py          Replay of the search loop and the spectrum slot tags
   aq_scenario.py          Codes, satellites, noise, quantization and case folders
   aq_miss.py              Analysis of the sweep misses (section 9)
   ======================  ====================================================================

The engine clock runs at 600 MHz. The front-end clock runs at 5 MHz
(narrowband) or 20 MHz (wideband) where a test is about the front end, and at
1.3 engine clocks per sample elsewhere, which shortens capture by a factor of
92 (narrowband) or 23 (wideband) without changing what the engine sees per
sample. Where capture must run while a job searches, the front end leaves 9
of 10 ``fe_clk`` cycles idle. The tests of section 6.2 run it at 4.5 or 8
engine clocks per sample, or at 5 MHz.
Every build is compiled once with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``, and every run starts from ``+verilator+rand+reset+2``
with a fixed seed.

The memory model enforces the manager rules of the interface specification
at every handshake. Table 2 lists them. A broken rule is a testbench error, and
any testbench error fails the test. A run also fails when the simulator exits
with a nonzero code, or when its closing ``TB_DONE`` line counts more errors
than it printed.

.. table:: Table 2. Manager rules checked by the memory model

   ========================================  ===================================================
   Rule                                      Check
   ========================================  ===================================================
   ID 0, size 3, INCR, lock 0, cache 0011,   Every AR and AW handshake
   prot 0
   At most 16 beats, no 4 KB crossing        Every AR and AW handshake
   At most four outstanding reads            Count of accepted AR less completed R bursts
   VALID and payload held until READY        AR, AW and W, every clock, for the address,
                                             length, write data and WLAST (the fixed fields
                                             are checked at the handshake only)
   WLAST on the last beat only, all strobes  Every W beat
   No VALID while ``rst_n`` is low           From the second clock of every reset
   Reads only of descriptors and chips       Every R beat reads a written address, and every
                                             AR lies in the descriptor ring or a chip sequence
   One four-beat burst per descriptor        Every AR in the descriptor ring
   Writes only to the result ring            Every W burst
   ========================================  ===================================================

The memory model also counts the handshakes of every channel for three
kinds of transfer: descriptor reads (the ring given by the test), chip reads
(every other read) and record writes. A handshake counts as stalled when the
model's backpressure held it back: an AR, AW or W handshake after a clock
with READY low, or an R beat or B response that was due and withheld. At the
end of the run the model writes one ``STALL`` line per kind and channel,
with the stalled and the total count, into the log.

The register driver randomizes the skew between AW and W, the ready delays on
B and R, ``wstrb`` and the protection bits, which the register port ignores.
Both the register driver and the memory model reset with ``rst_n``, because
``rst_n`` is the ARESETn of both AXI interfaces. The register driver can also
hold a read and a write valid while ``rst_n`` rises, so that both reach the
engine in its first clock out of reset. The register port is checked
for stable B and R responses, for responses only to open requests, and for no
response VALID during reset. A checked register access that a reset or a
time-out cuts short fails, because its response was never compared.

Two commands time the register port to a few clocks. A fast poll reads a
register with no gap between reads and logs the clocks at which its last two
reads were accepted and at which the last was answered. A timed write is
written again after every SLVERR until it gets OKAY, within a clock limit of
its own, and logs every attempt and the clock that accepted the OKAY one (the
later of its AW and W handshakes). It also logs the sample on the front-end
pins at a given rising edge of ``fe_clk`` after that clock, where an edge at
the very time of the clock edge does not count, and it can run a read of
another register beside the write. A logged write is a single write that
takes any response and logs its clocks. The front end logs the clock count at
the ``fe_clk`` edge that takes the last sample of every play. The register
driver issues one write at a time and waits for its response.

The interrupt watcher logs every edge of ``irq``. A test that expects a level
allows 16 clocks for it after the register access that changes it, because
the specification gives no latency for ``irq``.

The transform monitor checks each transform against the transform contract:
a start only while ``ready``, exactly N/5 input beats in index order after the
start, exactly N/5 output beats with each index once, ``done`` in the clock
after the last output beat, and ``out_exp`` unchanged from the first output
beat to ``done``. It also logs the clock of each transform's start, first
input beat, last output beat and ``done``, and the clock at which a transform
still open at a reset is abandoned. A transform that starts and is neither
done nor abandoned by the end of the run fails the test.

2. Reference model
==================

The model in ``dv/model/aq_model.py`` computes the search of the interface
specification in float64 NumPy, from the same quantized samples that the
front end plays. For block b and cell c it forms the wiped block with the
exact 32-bit phase ``((CENTRE_FREQ + F_off) n) mod 2^32``, the code replica
``chip[floor(n R / 2^32) mod L]`` with the rounded code rate word R, the
N-point DFTs X_b and C, and the power of every code phase tau::

  P_c[tau] = sum over b of | FFT_m( conj(X_b[(m + k_c) mod N]) C[m] )[tau] |^2

These are the record's absolute units. The peak is the first maximum in
cell-major order, so ties go to the lowest cell and then to the lowest tau.
The second peak is the largest value of the peak's cell more than E samples
away in circular distance. The floor is the mean of all 42 N values.
Detection needs a nonzero floor and peak > RATIO / 256 x floor. An all-zero
grid gives ZERO_POWER and zero PEAK, SECOND and FLOOR.

The model was checked on its own: a noise-free satellite planted at a code
phase and a Doppler frequency peaks at that phase and in the expected cell
(1,234 samples at 3,100 Hz in cell 27, 4,999 samples at -10,250 Hz in cell 0,
0 samples at +10,250 Hz in cell 41), a replica correlated with itself gives
N^4, and record and descriptor layouts survive a round trip. These checks run
as the test ``model``, together with a test of the transform checker on an
exact and a corrupted dump, on two abandoned transforms and on a transform
that never ends.

The expected record of a job follows from its descriptor and the interface
specification. Table 3 gives the expected status of each case.

.. table:: Table 3. Expected status

   ====================================================  ================
   Case                                                  Status
   ====================================================  ================
   Descriptor read gets SLVERR or DECERR on any beat     DESC_ERROR
   T is 0, above the build maximum, or a reserved bit    BAD_DESCRIPTOR
   Chip read gets SLVERR on any beat                     CODE_ERROR
   Block older than OLDEST_EPOCH, or capture stopped     DATA_UNAVAILABLE
   or restarted while the job waits
   Abort written while the job searches                  ABORTED
   Otherwise                                             OK, with the model's values
   ====================================================  ================

Records other than OK must carry zero in every result field and no flag
except SATURATED on an ABORTED record. TAG and START_EPOCH are not compared
on a DESC_ERROR record, because the descriptor they come from could not be
read.

3. Tolerances
=============

The engine computes P with a 1,024-entry carrier table and block floating
point, so its values differ from the model by rounding. Table 4 gives the
tolerances applied to an OK record and the reason for each.

.. table:: Table 4. Record tolerances

   =======================  ===============================  ======================================
   Field                    Tolerance                        Reason
   =======================  ===============================  ======================================
   PEAK, SECOND, FLOOR      0.1 dB, or 2 LSB of the shared   The requirement's figure for the
                            exponent for small values        peak-to-floor ratio
   Peak-to-floor ratio      0.1 dB                           Requirement
   PEAK_CELL, PEAK_INDEX    Exact, or any position whose     Rounding can reorder values this
                            model power is within 0.02 dB    close, and nothing farther
                            of the model peak
   SECOND_INDEX             Exact, or within 0.02 dB, for    As above
                            the peak position reported
   DETECT                   Exact, unless the model peak     The flag may flip within the power
                            is within 0.1 dB of the          tolerance
                            threshold
   ZERO_POWER, status,      Exact                            Defined without rounding
   TAG, SEQ, DESC_INDEX,
   START_EPOCH
   SATURATED                Clear, except where a test       The test inputs cannot clip a
                            forces clipping or aborts        transform whose shifts follow the
                                                             growth bounds
   =======================  ===============================  ======================================

Every transform of every run is compared with ``numpy.fft.fft`` of its
recorded input, scaled by ``2^in_exp`` and ``2^out_exp``. The top level has
no full-scale random vectors, whose 70 dB target belongs to the transform's
own test. Its inputs are code replicas, wiped sample blocks and correlation
products, and each transform must reach 50 dB. An error 50 dB below the
signal changes the power of a bin holding all the signal energy by at most
0.63 % (0.03 dB), a third of the record tolerance, and the limit leaves 20 dB
for inputs that use only part of the 20-bit range. The checker names each
transform's kind by matching its input against the case's code replicas and
wiped blocks, and the worst SQNR of each kind is printed. The input of every
code and data transform must also be within 40 dB of the model's code replica
or wipe-off after one complex scale factor. The design reaches 55 dB on data
inputs.

A transform that matches neither a code replica nor a wiped block is taken
for a correlation, whose input is not compared with the model. A code or data
transform whose input is farther than about 27 dB from the model is therefore
counted as a correlation. Only the tests with the schedule check of section 4
(``basic``, ``wb_basic``, ``speed``, ``speed_long``, the sweeps,
``wb_schedule``, ``wb_t15`` and ``stored_after_wrap``) then fail, on the
changed counts, and the other tests catch such an input through the record
tolerances alone.

3.1 Exact detect check
----------------------

Every OK record is also compared bit for bit with
``dv/model/aq_detect_ref.py``, the fixed-point model of the detect scaling
written from Spectrum store and detect, section 3, which the detect testbench
also uses. Its input is the correlation outputs that the transform monitor
recorded, each with the ``out_exp`` of its first output beat and its
``done_sat``. The record is therefore held exactly to the detect arithmetic
on the design's own transform outputs, while the float64 comparison of
Table 4, which still runs, holds those outputs to the model. A tie of the
design's own values must go to the lowest cell and then to the lowest index.

The transforms of a run are split into searches. A code transform opens a
search, and the next code transform or an engine reset ends it. A transform
with an all-zero input cannot be named by its input, so it is taken as a
correlation when its ``in_shift`` is 3, the shift of every correlation source
in Spectrum store and detect, Table 2, and as a data transform otherwise.
Within each reset segment the searches are matched in order with the jobs.
The job of an OK record takes a search of its own code with exactly 42 T
correlation transforms. An ABORTED job, or a job lost at a reset, takes a
search of its own code with at most 42 T, or none, and every other job takes
none. The test fails when no such matching exists, which covers an OK record
without a captured search, a search that no job explains and a correlation
transform outside any search. The correlation transforms of a search are
given, in start order, the cell, accumulator slot and block of the loop order
in Sequencer, section 4.1, with the first block at b = 0 and the last at
b = T - 1. Table 5 gives the expected value of each record field.

.. table:: Table 5. Exact detect comparison

   ==================================  ==========================================================
   Record field                        Expected value
   ==================================  ==========================================================
   PEAK, EXP, SECOND, FLOOR            peak_mant, power_exp, second_mant and floor_mant of the
                                       reference
   PEAK_INDEX, PEAK_CELL,              peak_index, peak_cell and second_index of the reference
   SECOND_INDEX
   DETECT, ZERO_POWER                  detected and zero_power of the reference
   SATURATED                           Set when the reference saturates, when a transform of the
                                       search ends with ``done_sat``, or when a code or data
                                       output of the search would clip in the store (a component
                                       of 524,280 or more, or ``out_exp`` above 123)
   ==================================  ==========================================================

The store's ``read_sat`` is not seen at the ports. SATURATED is therefore not
compared when it is expected clear but a correlation transform of the search
started with ``in_exp`` at -128 or 127, where the source exponent may have
been held, or a code or data transform earlier in the reset segment would
have clipped in the store. The test then prints a line for the job.

A mismatch fails the test with the field, the job and both values. Records of
any other status carry no search result and are not checked exactly. Each
test prints how many records it checked exactly and, by status, the jobs it
did not check, jobs lost at an engine reset included. At gate level the
transform monitor is left out, so the records are compared with the float64
model only. The test ``model`` runs the check on made-up transforms, where a
correct T = 2 record with a tie of cells 5 and 36 must pass, and a change of
each field, the higher cell of the tie, a missing search and a short search
must fail.

The check took 0.07 s of processor time in ``top_basic`` and 0.35 s in
``top_wb_basic``, whose simulations took 19 to 22 s and 78 to 91 s in the
same runs. Among the top-level entries of ``make ci`` it took longest in
``top_wb_schedule``, 1.23 s.

The sweeps and the long runs carry the same check. It has run in every
top-level entry of ``make ci``, in ``top_speed_long``, ``top_wb_t15`` and
``top_wb_sweep`` of ``make long``, and in ``make nb-sweep-200`` and
``make wb-sweep-200``. Reduced sweeps of 8 narrowband and 4 wideband trials
(``run_top_tests.py sweep --count 8 --batches 1`` and ``run_top_tests.py
wb_sweep --count 4 --batches 1``) passed it on every record, in 0.53 s and
1.37 s.

3.2 Deliberate test bugs
------------------------

The exact check was tried on the deliberate test bugs of Table 6. Each was
applied to the detect RTL of a scratch copy of the repository, outside the
project, and the tests of Table 7 were run on that copy with models built
from it. None of these bugs is in the project.

.. table:: Table 6. Deliberate test bugs

   ===  =======================  ============================================================
   Bug  Module                   Change
   ===  =======================  ============================================================
   1    aq_detect_merge          Ties between lane list heads, for the cell peak and for the
                                 second peak, go to the higher index
   2    aq_detect_merge          Ties with the job best go to the higher cell
   3    aq_detect                The first block of cell 5 is taken as zero when T > 1, so the
                                 block is left out of the cell's sum
   4    aq_detect                Lane 2 drops one bit more than the other lanes from the power
                                 of every later block whose exponent is not above its slot's
   5    aq_detect                As bug 4, but only for a block aligned down to the slot's
                                 exponent
   6    aq_detect_topk           Ties within a lane list go to the higher index
   ===  =======================  ============================================================

Table 7 gives the outcome of each test on each bug, with the first field that
the exact check named and what the float64 comparison of Table 4 found. The
test ``clip_reuse`` failed on both bugs it ran with only on its known issue.

.. table:: Table 7. Outcome of the deliberate test bugs

   ===  ===============================  ============================================  ===========================
   Bug  Tests                            Exact check                                   Float64 comparison
   ===  ===============================  ============================================  ===========================
   1    peak_corners                     PEAK_INDEX 3,300 against 800, and             Passes
                                         SECOND_INDEX
   1    zero_power, wb_zero_constant     PEAK_INDEX 16,000 against 0, and              Passes
                                         SECOND_INDEX
   1    zero_constant, wb_peak_corners,  Passes                                        Passes
        clip_reuse
   2    zero_power, wb_zero_constant     PEAK_CELL 41 against 0                        Passes
   2    peak_corners, zero_constant,     Passes                                        Passes
        wb_peak_corners, clip_reuse
   3    disparate                        FLOOR 76,630,596 against 77,460,570           Passes
   3    corners                          FLOOR of both T = 4 jobs                      Passes
   4    disparate, corners               FLOOR                                         FLOOR and ratio, 0.24 to
                                                                                       0.28 dB
   5    disparate                        FLOOR 76,661,314 against 77,460,570           Passes
   5    corners                          FLOOR of both T = 4 jobs                      FLOOR and ratio, 0.12 to
                                                                                       0.13 dB
   6    zero_power, wb_zero_constant     PEAK_INDEX 3,999 against 0, and               Passes
                                         SECOND_INDEX
   6    peak_corners, zero_constant,     Passes                                        Passes
        wb_peak_corners
   ===  ===============================  ============================================  ===========================

Every bug was caught by at least one test. Bugs 1, 2, 3 and 6 passed the
float64 comparison in every test, and bug 5 passed it in ``disparate``. A tie
decides a record only where the design's own values tie at the job's peak.
Among the tests of Table 7 that happens for the lane heads at indexes 800 and
3,300 of ``peak_corners`` and on the all-zero grids of the wideband tests
``zero_power`` and ``wb_zero_constant``. Bugs 2 and 6 therefore passed every
narrowband test of the table, and no test of the table has a tie of nonzero
values between two cells or within one lane list. On the copies of bugs 2
and 6 the detect testbench entries ``detect_nb_200`` and ``detect_wb_800``
failed on their tie jobs.

The tests ``ties``, ``wb_ties`` and ``wb_lane_ties`` of section 3.3 were
written after these runs. They reach ties of nonzero powers between two cells
and within one lane list, at the peak and for the second peak, in both
builds. Bugs 2 and 6 were then planted again in copies of the present RTL
and run with the three tests, with the outcomes of Table 8. Both bugs are
caught in both builds, by the exact check and by the tests' own tie rule.

.. table:: Table 8. Outcome of bugs 2 and 6 in the tie tests

   ===  ==============  ===============================================  =======
   Bug  Test            Exact check                                      Outcome
   ===  ==============  ===============================================  =======
   2    ties            PEAK_CELL 26 against 15                          Fails
   2    wb_ties         PEAK_CELL 26 against 15                          Fails
   2    wb_lane_ties    Passes, no job ties two cells                    Passes
   6    ties            PEAK_INDEX 999 against 0 (cell tie job),         Fails
                        725 against 100 (lane 0 job), SECOND_INDEX
                        1,750 against 1,125 (lane 1 job)
   6    wb_ties         PEAK_INDEX 3,999 against 0, and SECOND_INDEX     Fails
   6    wb_lane_ties    PEAK_INDEX 3,850 against 100, SECOND_INDEX       Fails
                        3,225 against 725
   ===  ==============  ===============================================  =======

3.3 Ties of nonzero powers
--------------------------

The tests ``ties``, ``wb_ties`` and ``wb_lane_ties`` give records that only
the tie rule decides, with nonzero powers, in jobs of one block. They use two
constructions.

A block of period N2 = 625, searched with the even cells wiped off at 0 Hz,
depends on n2 alone. The radix-5 passes before the power-of-two pass then
give every n1 the same values, and the power-of-two pass gives exactly zero
for every k1 but 0, so the stored data spectrum has bins only at multiples
of N1. The correlation input of cell 20, whose shift is 0, is then nonzero
only at multiples of N1, where n1 is 0. Every output of the power-of-two
pass takes that one input, the passes after it repeat the same arithmetic
for every k1, and output (k1, k2) is frequency (N2 k1 + N1 k2) mod N, so the
powers of cell 20 repeat exactly every 625 points. The block holds the signs
of the code folded onto one period, turned so that the peak falls at a
chosen residue. The narrowband job with residue 100 ties the peak with index
725 in lane 0, and the job with residue 500 ties the second peak at 1,125
with index 1,750 in lane 1. The wideband job with residue 100 has seven tied
values in lane 0, more than its list of four holds.

The constant code has bin 0 alone, so each correlation input is one data bin
times that code bin, and the correlation transform of it gives every index
of the cell the same value. A real square wave of three cycles per block,
searched at centre word 0, is wiped off with conjugate carriers at the two
offsets, so in the model the data bin of cell 15 (odd) is the conjugate of
that of cell 26 (even) and the two cells tie. In the design the two bins come
from different transforms, so this tie is not exact by construction. It
holds in the design's power words, after the rounding of the store, the
scaling by the pair top and the power rounding. The even cells are searched
first, so the lower cell of this tie is the one searched later.

Each test takes the power words of every cell from the captured correlation
outputs and checks that they tie where the model's values tie: the same tied
cells at the peak, the same tied peak indexes and the same tied second
indexes, with a nonzero peak. Where a job aims at a tie in a lane list, at
least two tied values must lie in the lane of the peak or of the second
peak. Model values within a relative 10^-9 of each other count as tied.
PEAK_CELL, PEAK_INDEX and SECOND_INDEX must be the lowest cell and the lowest
indexes of the model's ties. A tie that the design's powers do not reach
fails the test, so a change of rounding that breaks one is reported. The
test ``model`` runs these checks on made-up powers, where a missing cell,
peak or second tie and the higher cell of a tie must fail.

Every tie that these tests reach is in a job of one block, so none of them
ties powers summed over several blocks. The detect testbench compares its
own tie jobs with its bit-exact reference (Spectrum store and detect,
section 4).

A single nonzero sample at the start of a wideband block gives both offsets
the same wiped block and a constant data spectrum, so every cell has the same
correlation. With a code of +1 and -1 chips that correlation has the same
magnitude at every index in the model. In a trial run of that job the
design's powers tied between cells, but the peak of cell 0 was a single
index, because the stored code spectrum is rounded. The tests therefore use
the constant code for the cell tie.

4. Schedule and transform speed
===============================

The checker lists the transforms of a run in start order, with the kind of
each and, for a data transform, its epoch and offset. A code transform opens
every OK job, so the list splits into jobs. ``dv/model/aq_schedule.py``
replays the search loop and the slot rules of the sequencer specification
for the same jobs in the same order. A hit keeps its slot. A miss goes to the
first slot after the last one written that the group does not hit, and when
2T <= S also one that holds none of the job's spectra at the other offset.
Tags carry over from job to job. The transforms of each job must match the
replay in order, kind, epoch and offset, and the data and correlation counts
are printed beside the replay's counts.

The test ``model`` checks the replay against the closed form of the
sequencer's table of data transforms for every T of both builds, checks that
a repeated job with 2T <= S runs no data transform, and checks that the order
check fails on an extra or a swapped data transform. The plan's table
gives 2 x (21/A) x T data transforms for every T > S, which is an upper bound
for S < T < 2S, because the later cell sets still find part of the first
group stored. At T = 17 the bound is 102, and the design runs 42 because it
reuses the tagged slots. The printed figure and Table 9 mark that value "at
most".

Table 9 gives the counts that the tests reach. The repeated jobs follow a
job on the same blocks with the same centre word and differ only in code.

.. table:: Table 9. Transform counts per job

   =====  =================  ====  ===========  ===========  ================================
   Build  Job                Data  Correlation  Plan's data  Tests
   =====  =================  ====  ===========  ===========  ================================
   NB     T = 1              2     42           2            basic, speed, sweep
   NB     T = 1, repeated    0     42           2            sweep
   NB     T = 8              16    336          16           speed
   NB     T = 8, repeated    0     336          16           speed
   NB     T = 9              18    378          18           speed
   NB     T = 9, repeated    4     378          18           speed
   NB     T = 16             32    672          32           speed
   NB     T = 17             42    714          at most 102  speed
   NB     T = 64             384   2,688        384          speed_long
   WB     T = 1              2     42           2            wb_basic, wb_schedule, wb_sweep
   WB     T = 1, repeated    0     42           2            wb_schedule, wb_sweep
   WB     T = 4              8     168          8            wb_schedule
   WB     T = 5              90    210          at most 210  wb_schedule
   WB     T = 15             630   630          630          wb_t15
   =====  =================  ====  ===========  ===========  ================================

The repeated T = 9 job runs 4 data transforms. The first job's refill at the
second offset displaced blocks 0 and 1 of the first offset, and their refill
in the repeat displaces blocks 0 and 1 of the second offset.

A transform's span runs from the clock of its first input beat to the clock
of its last output beat, both counted. It must not exceed the requirement's
transform speed, 6,000 clocks in the narrowband build and 27,500 in the
wideband build, in any test, and the longest span of each kind is printed.

5. Scenarios
============

``dv/model/aq_scenario.py`` generates the samples. The 1,023-chip codes are
members of a Gold family from two ten-stage registers, and the 10,230-chip
codes are the sum of two fourteen-stage maximal sequences with a delay per
code, cut to length. The generator checks the register periods and the
three-valued cross-correlation of the Gold family. Each satellite has a code
phase, a Doppler frequency with matching code Doppler, a carrier phase, a
carrier-to-noise density and 50 bit/s data whose edges fall on its own code
epochs. Table 10 gives the front-end models.

.. table:: Table 10. Front-end models

   ==================  ========================================  ===================================
   Build               Signal                                    Quantization
   ==================  ========================================  ===================================
   Narrowband          Real, IF 1.253 MHz, unit noise, carrier   Sign and magnitude, threshold at
                       amplitude 2 sqrt(C/N0 / fs)               one noise sigma, values -3 to +3
   Wideband            Complex baseband, unit noise per          Rounded to 2.5 LSB per sigma,
                       component, amplitude sqrt(2 C/N0 / fs)    clipped to -8 to +7
   ==================  ========================================  ===================================

Special streams hold constant, all-zero, periodic or alternating loud and
quiet blocks. A periodic stream repeats one block exactly, so that a job
after a capture restart sees the same block whatever epoch the restart
chose.

6. Test plan
============

Each test is one command, ``dv/top/run_top_tests.py NAME``, and ``all`` runs
the default set. Table 11 gives the plan. A cover point that a test does not
reach fails that test.

.. table:: Table 11. Test plan

   ========================  ==========================  ======  ==============================================  ==========================================
   Feature                   Test                        Build   Check                                           Cover point
   ========================  ==========================  ======  ==============================================  ==========================================
   Model                     model                       None    Planted satellites, N^4, layouts, checker,      Checker fails a corrupted transform, a
                                                                 schedule replay against the sequencer's table   span of 6,001 and a transform that never
                                                                                                                 ends
   Registers                 registers,                  NB, WB  ID, BUILD, masks, RO writes, unmapped SLVERR,   Read accepted in or after the write's
                             wb_registers                        ring registers locked while enabled, W1C, irq,  clock
                                                                 read and write in one clock, CAP_BLOCKS of 128
                                                                 to 255 read back, one-shot K = 0 CAPTURE_DONE
   Search, three satellites  basic, wb_basic             NB, WB  Record against model, RECORD interrupt,         One OK record
                                                                 transform order
   Detection agreement       sweep                       NB      Peak position agreement, ratio within 0.1 dB,   200 trials at 40 dB-Hz, 4 codes per
                                                                 transform order                                 snapshot
   Wideband detection        wb_sweep,                   WB      As sweep                                        40 trials, or 200 in five groups of 40 of
                             wb_sweep_long                                                                       which the first is that of wb_sweep, at
                                                                                                                 40 dB-Hz, 4 codes per snapshot
   Search speed              speed, speed_long           NB      Cycles per code per block at T = 1, 8, 9, 16    T above S (17) and T = 64
                                                                 and 17, and at T = 64
   Transform schedule        speed, speed_long           NB      Transform order of Table 9 at T = 1, 8, 9, 16,  T between S/2 and S, T between S and 2S,
                                                                 17 and 64, and of repeated T = 8 and T = 9      stored spectra reused
                                                                 jobs
   Wideband schedule         wb_schedule,                WB      Transform order of Table 9 at T = 1, 4, 5 and   T above S (5) and T = 15
                             wb_t15                              15, and of a repeated T = 1 job
   Code phase wrap           corners                     NB      Peak at 4,999 and across 4,999 to 0             Model peak at 4,999 and at 4,999 or 0
   Doppler edges, midway     corners                     NB      Cells 0 and 41, midway between 22 and 23        Model peak in those cells
   Strong and weak           corners                     NB      Two codes 20 dB apart, T = 4                    Both records OK
   Zero and constant input   zero_constant,              NB, WB  No detection, ZERO_POWER for all-zero wideband  ZERO_POWER interrupt (wideband)
                             wb_zero_constant                    input
   Disparate exponents       disparate                   NB      T = 4 with loud and quiet blocks                Record OK
   All-zero block            wb_zero_block               WB      T = 2 with one all-zero block, record against   Model of the job equal to the search of
                                                                 the model                                       the nonzero block
   Back-to-back jobs         back_to_back                NB      Four queued jobs, different codes, slow memory  Stalled chip and descriptor AR and R,
                                                                 on every channel, stall counts of the memory    stalled record AW, W and B handshakes
                                                                 model
   Clipped spectrum reuse    clip_reuse                  NB      Both records SATURATED                          A data transform with ``done_sat``
   Descriptor error          desc_error                  NB      DESC_ERROR for SLVERR and one DECERR beat       Jobs before and after are OK
   Chip error                code_error                  NB      CODE_ERROR, next job OK                         SLVERR on the last chip word
   Bad descriptor            bad_descriptor,             NB, WB  BAD_DESCRIPTOR for T = 0, T above maximum, 127  Every reserved field, both rings of four
                             wb_limits                           and reserved bits in each word, ring indexes    entries wrap
                                                                 in DESC_INDEX
   Data unavailable          data_unavailable            NB      Older than OLDEST_EPOCH, across a restart,      A job waiting when capture stops
                                                                 after one-shot, waiting when capture stops
   Record write error        record_error                NB      HALTED, ERROR, no write while halted, the same  One failed write at entry 1
                                                                 record rewritten after RESUME
   Result ring full          ring_full                   NB      Engine waits until RES_CONS moves               Ring of two entries, wrap
   Abort                     abort                       NB      Idle, after the last transform start and        Each case reached by transform count or
                                                                 in the record write are dropped, and            write address
                                                                 mid-search only the target is ABORTED
   Engine reset              reset_engine                NB      Register access in the first clock, reset       Reset inside a read burst and inside a
                                                                 values, full job after                          record write burst
   Front-end reset           reset_frontend              NB      CAPTURE_GAP, old epochs dropped, restart at     Reset mid-block, mid-job and while a job
                                                                 the next aligned epoch, first sample at the     waits
                                                                 eighth edge, running job OK, waiting job
                                                                 DATA_UNAVAILABLE
   Stored spectra and gaps   tag_gap                     NB      Job on epochs 2 to 5 across a front-end reset   Job on stored epochs after a front-end
                                                                 DATA_UNAVAILABLE although 2 and 3 are stored,   reset
                                                                 OLDEST_EPOCH at the restart epoch 4 or 8, job
                                                                 after the gap OK
   Capture modes             capture_modes               NB      One-shot K, CAPTURE_DONE, continuous, stop      A job waiting for blocks being captured
                                                                 drops the partial block
   Residency                 residency,                  NB, WB  Job at OLDEST_EPOCH OK, one older               Pause inside the block overwriting
                             wb_residency                        DATA_UNAVAILABLE, OVERRUN                       OLDEST_EPOCH - 1
   Wideband limits           wb_limits, wb_t15           WB      T = 16 BAD_DESCRIPTOR, T = 15 OK in continuous  OVERRUN during the T = 15 job
                                                                 capture
   Overrun restart           overrun_restart             NB      Window held while a pinned job pauses capture,  Jobs on epochs dropped in the pause and
                                                                 restart at the next aligned epoch, later job    one after the restart
                                                                 OK against the model
   Unaligned start           unaligned_start             NB      START at epochs 1, 6 and 11 restarts at 4, 8    Jobs on counted but unwritten blocks
                                                                 and 12, window registers, records
   Front-end overflow        fe_overflow                 NB      CAPTURE_OVERFLOW, CAPTURE_GAP and irq, window   A word dropped at a full FIFO
                                                                 cleared, later job OK
   Past block                past_epoch                  NB      DATA_UNAVAILABLE at once for a past block that  Job taken while the window is empty
                                                                 is not resident, one-shot of K = 200 with
                                                                 CAPTURE_DONE, window and a job on its last
                                                                 block
   Block completion          capture_end_one_shot        NB      Every block complete within the bound of        Last block of a one-shot ending 0, 8, 16
                                                                 section 6.2, each one-shot stopped with         and 24 samples into a word, starts in
                                                                 CAPTURE_DONE, window registers, job on a block  every quarter of the aligned group
                                                                 followed by nothing
   Block completion in       capture_end_continuous      NB      As capture_end_one_shot, block kept by a stop   fe_valid low after every block end
   continuous capture                                            2,000 clocks after its last sample, jobs on     position, blocks back to back, starts in
                                                                 blocks whose first word holds the end of the    every quarter
                                                                 block before
   Wideband block            wb_capture_end              WB      As capture_end_one_shot for a one-shot and for  Blocks ending on a word
   completion                                                    a stop after one block, job on the kept block
   START after rst_n         capture_start_reset,        NB, WB  Every START attempt answered within 12 clocks,  rst_n for 4 clocks in mid-block, START
                             capture_start_reset_fast,           SLVERR only up to 8 fe_clk periods after rst_n  about 8 clocks after it with samples at
                             wb_capture_start_reset              rises and OKAY within that and one retry (24    every edge and written again after each
                                                                 clocks), the STATUS read beside it answered     SLVERR, fe_clk at 5 MHz and at 8 clk
                                                                 within 12 clocks, record of a job on the        periods
                                                                 one-shot block against the block from sample 0
                                                                 (section 6.2), read and write in the first
                                                                 clock answered
   START during fe_rst_n     capture_start_fe_reset      NB      While fe_rst_n is low a START answered SLVERR   START and MODE writes from 3 fe_clk
                                                                 within 12 clocks, CAP_CTRL keeping its MODE     periods into a front-end reset of 40
                                                                 and CAPTURE_RUNNING 0, MODE 1 and MODE 0        periods, START written again after each
                                                                 writes answered OKAY, the STATUS read beside    SLVERR
                                                                 the repeated START answered, OKAY at most 6
                                                                 fe_clk periods and one retry after fe_rst_n
                                                                 rises, record against the block from sample 0,
                                                                 no CAPTURE_GAP
   Zero power                zero_power                  WB      ZERO_POWER in the record, IRQ_STATUS and irq    All-zero wideband block
   Abort while waiting       abort_waiting               NB      ABORTED record and ABORT_SEQ                    Job waiting for its block
   Abort states              abort_states,               NB, WB  Idle abort dropped, aborts swept over the       Aborts inside the first descriptor read,
                             wb_abort_states                     descriptor and chip fetches give an ABORTED     the first chip read and a correlation
                                                                 record or ABORT_DROPPED and an OK record, a     transform, and (NB) between the last done
                                                                 correlation abort taken with the searched       and the record write and inside the
                                                                 job's ABORT_SEQ, later ones dropped             record write
   Early abort               abort_early                 NB      ABORTED records with the searched job's         Aborts in a code and in a data transform
                                                                 ABORT_SEQ, a later job OK
   Descriptor queue full     abort_states,               NB, WB  DESC_CONS at most two ahead of the searched     Four jobs queued behind an idle engine
                             wb_abort_states                     job, the fourth descriptor read only after
                                                                 its abort, queued jobs untouched
   Transfer errors           axi_errors,                 NB, WB  DESC_ERROR for DECERR on every beat,            Chip burst past a 4 KB boundary, beat in
                             wb_axi_errors                       CODE_ERROR for DECERR and SLVERR, HALTED on a   the last chip burst, two halts in one run
                                                                 DECERR and a SLVERR record write, the same
                                                                 record rewritten after RESUME
   Record corners            peak_corners,               NB, WB  Record against the model, and the model grid    Peak at index 0 in cell 41, second peak
                             wb_peak_corners                     checked for the property aimed at               at distance E + 1 below an excluded
                                                                                                                 point, tie of cells 5 and 36, tie of
                                                                                                                 indexes 800 and 3,300 (NB)
   Capture mode changes      capture_changes             NB      Stop of a one-shot, continuous, one-shot and    One-shot stopped, one-shot started while
                                                                 continuous started while capture runs, window   continuous or one-shot runs, continuous
                                                                 registers, CAPTURE_DONE, jobs on the newest     started while one-shot runs
                                                                 and on dropped blocks
   Front-end reset by mode   fe_reset_modes              NB      Running job OK across a reset in one-shot and   Sample offered at the edge that samples
                                                                 in stopped capture, CAPTURE_GAP only while      ``fe_rst_n`` high, first sample at the
                                                                 capture runs, window kept while stopped         eighth edge, job on the restarted block
   First clock after reset   reset_first_clock           NB      ID read and IRQ_ENABLE write valid as rst_n     Both requests valid in the first clock,
                                                                 rises answered OKAY with the right values,      records before and after the reset
                                                                 reset values, a job after
   Stored spectra reuse      stored_after_wrap           NB      Job on a block that left the ring, OK from      Epoch 0 older than OLDEST_EPOCH, another
                                                                 its stored spectra with no data transform       centre DATA_UNAVAILABLE
   Wideband host corners     wb_host_cover               WB      Reset values after rst_n with requests valid    Requests in the first clock, rst_n in a
                                                                 as it rises and in a read and a write burst,    descriptor read and a record write,
                                                                 ring of two entries, ABORTED records and        backpressure on AR, AW and W, ring full,
                                                                 ABORT_SEQ, DESC_ERROR, T = 2 OK after them,     aborts while waiting, in a code and a data
                                                                 a job on epoch 0 after it left the ring OK      transform, after the last done and in the
                                                                 with no data transform, late aborts dropped     record write, descriptor SLVERR, group of
                                                                                                                 S/2 blocks, model peak at N - 1
   Wideband capture corners  wb_capture_cover            WB      One job OK across fe_rst_n in continuous,       fe_rst_n in each mode with the job
                                                                 one-shot and stopped capture, CAPTURE_GAP       searched, sample at the edge that samples
                                                                 only while capture runs, window kept while      ``fe_rst_n`` high, continuous to one-shot,
                                                                 stopped, DATA_UNAVAILABLE for the same centre   one-shot to continuous and continuous to
                                                                 across the gaps, a later job OK                 stop, tags flushed after the gaps
   Sparse spectra            sparse_spectra              NB      Constant code and blocks with no data bin at    Correlations with an all-zero input, tie
                                                                 most cells, records against the model, and      of cells 12 and 28, ZERO_POWER record
                                                                 the zero-power record where every data bin      and interrupt (narrowband)
                                                                 of the cells is below 2^-19 of the largest
   All-zero block            wb_zero_block               WB      T = 2 with an all-zero block, record against    Correlations of the zero block with
                                                                 the model                                       their exponent held at -128
   Ties of nonzero powers    ties                        NB      Cells 15 and 26 tied at every index, cell 20    Ties in the captured powers at the peak
                                                                 tied every 625 points with the peak at 100 and  and for the second peak, the same as the
                                                                 725 in lane 0, and with the second peak at      model's
                                                                 1,125 and 1,750 in lane 1, record positions by
                                                                 the tie rule on the model's ties (section 3.3)
   Wideband ties             wb_ties,                    WB      Cells 15 and 26 tied at every index, and cell   As ties
                             wb_lane_ties                        20 tied every 625 points with seven tied
                                                                 values in lane 0, as ties
   Every transform           every test                  NB, WB  SQNR of 50 dB against ``numpy.fft.fft``, span   Code, data and correlation kinds
                                                                 within the transform speed, transform
                                                                 protocol, code and data inputs within 40 dB of
                                                                 the model's replica and wipe-off
   Every OK record           every test                  NB, WB  Exact against the detect reference on the       None
                                                                 captured correlation outputs (section 3.1)
   ========================  ==========================  ======  ==============================================  ==========================================

The tests ``speed_long``, ``wb_residency``, ``wb_t15``, ``wb_sweep`` and
``wb_sweep_long`` are long and run with the argument ``long``.

The top-level tests do not cover an interrupt event that meets its W1C clear
in the same clock, because it cannot be placed from the ports at a known
clock. No test runs a wideband one-shot with K above D - 1. The tests
``overrun_restart``, ``unaligned_start``, ``fe_overflow``, ``past_epoch`` and
the tests of section 6.2 are in ``dv/top/top_capture_tests.py``, and
``zero_power`` and
``abort_waiting`` in ``dv/mutants/top_mutant_tests.py``, which runs them with
its own command.
The tests ``abort_states``, ``wb_abort_states``, ``abort_early``,
``axi_errors``, ``wb_axi_errors``, ``reset_first_clock``, ``peak_corners``,
``wb_peak_corners``, ``capture_changes``, ``fe_reset_modes``,
``stored_after_wrap`` and ``sparse_spectra`` are in
``dv/top/top_cover_tests.py``.
The tests ``wb_host_cover``, ``wb_capture_cover`` and ``wb_zero_block`` are in
``dv/top/top_wb_cover_tests.py``, and ``ties``, ``wb_ties`` and
``wb_lane_ties`` in ``dv/top/top_tie_tests.py``. The first two each run the wideband versions
of several of these narrowband tests in one simulation, with the shortest
jobs that reach their points, because a wideband job takes about four times
as long.

6.1 Scenarios of the cover points
---------------------------------

Table 12 gives the test that creates each scenario of the cover points. A
scenario timed from the ports by a sweep is checked after the run against
the logged reads, writes and transforms, and the test fails if no abort of
the sweep fell in the state aimed at. An abort aimed at a transform must be
written between the start of a transform of the kind aimed at and its done
or abandon, as recorded by the transform monitor, or the test fails.

.. table:: Table 12. Scenarios and tests

   ==========================================  ===========================================================
   Scenario                                    Tests
   ==========================================  ===========================================================
   Status OK, DESC_ERROR, CODE_ERROR           basic, desc_error, code_error, axi_errors, wb_axi_errors
   Status BAD_DESCRIPTOR                       bad_descriptor, wb_limits, abort_states, axi_errors
   Status DATA_UNAVAILABLE                     data_unavailable, capture_changes, stored_after_wrap,
                                               wb_host_cover, wb_capture_cover
   Status ABORTED                              abort, abort_states, wb_abort_states, abort_waiting,
                                               wb_host_cover
   Flag DETECT set and clear                   basic, back_to_back, zero_constant
   Flag SATURATED                              None, excluded (Table 13)
   Flag ZERO_POWER, zero floor                 sparse_spectra, zero_power, wb_zero_constant
   Abort with no job                           abort, abort_states, wb_abort_states
   Abort in the descriptor and chip fetch      abort_states, wb_abort_states
   Abort in the code and data transforms       abort_early, wb_host_cover
   Abort in a correlation transform            abort, abort_states, wb_abort_states
   Abort after the last correlation, in the    abort, abort_states, wb_host_cover
   result and in the record write
   Abort while the job waits for a block       abort_waiting, wb_host_cover
   Abort with jobs queued                      abort, abort_states, wb_abort_states
   ABORT_DROPPED                               abort, abort_states, wb_abort_states
   Descriptor queue full while a job runs      abort_states, wb_abort_states, back_to_back
   Result ring full                            ring_full, wb_host_cover
   Record write error, then RESUME             record_error, axi_errors, wb_axi_errors
   SLVERR and DECERR, descriptor read          desc_error, axi_errors, wb_axi_errors, wb_host_cover
   SLVERR and DECERR, chip read                code_error, axi_errors, wb_axi_errors
   SLVERR and DECERR, record write             record_error, axi_errors, wb_axi_errors
   Backpressure on AR, R, AW, W and B          back_to_back, reset_engine, wb_host_cover
   Backpressure on AXI4-Lite B and R           Every test (random ready delays of the register driver)
   Request in the first clock after rst_n      reset_first_clock, wb_host_cover
   Sample at the first edge after fe_rst_n     fe_reset_modes, wb_capture_cover
   fe_rst_n with a job running                 reset_frontend (continuous), fe_reset_modes (one-shot,
                                               stopped), wb_capture_cover (all three)
   rst_n in a read and in a write burst        reset_engine, wb_host_cover
   Capture modes and changes                   capture_modes, capture_changes, unaligned_start,
                                               wb_capture_cover
   Pin abandons a block in progress, overrun   residency, wb_residency, overrun_restart, wb_t15
   Gap, then tag invalidation                  tag_gap, wb_capture_cover
   Job on the oldest resident epoch            residency, wb_residency
   Refill in groups of S and of S/2            speed (T = 16 and 17, T = 8), wb_schedule, wb_host_cover
                                               (T = 2)
   Tag hit and tag miss                        speed, sweep, wb_schedule
   Stored spectrum after its block left        stored_after_wrap, wb_host_cover
   the ring
   Peak at index 0 and N - 1                   peak_corners, wb_peak_corners, corners, wb_host_cover
   Peak in cells 0 and 41                      corners, peak_corners, wb_peak_corners
   Ties broken by cell and by index            peak_corners, sparse_spectra
   Correlation input all zero, 8-point and     sparse_spectra
   last radix-5 shifts below 0
   Second peak just past the exclusion         peak_corners, wb_peak_corners
   ==========================================  ===========================================================

The AXI4-Lite AW, W and AR channels are held by the engine's own ready
signals, which the testbench does not control.
The engine computes the tied values with its own rounding, so the float64
comparison holds the record of a planted tie to the tolerance of Table 4
around the model's peak. The exact check of section 3.1 holds it to the lower
cell and index where the design's own values tie.

6.2 Capture timing
------------------

Seven tests time two capture rules of the interface specification at the
ports. A block is complete, and EPOCH_VALID and NEWEST_EPOCH show it, within
one ``fe_clk`` period and 8 clk periods of the ``fe_clk`` edge that takes its
last sample, whatever follows on ``fe_valid``. A stream's sample 0 is the
sample at the third rising edge of ``fe_clk`` after the ``clk`` edge that
follows the one accepting the START write with OKAY, or the first sample
taken after a front-end reset when that comes later. While the ``clk`` side
of the sample FIFO is in reset, the register port answers a START with
SLVERR and ignores it, for at most eight ``fe_clk`` periods after rst_n rises
and six after fe_rst_n rises.

Each block is played on its own, and the fast poll (section 1) reads the
register that shows it while it plays, STATUS for the first block of a stream
and NEWEST_EPOCH for the others. The delay runs from the ``fe_clk`` edge of
the block's last sample to the answer of the first read that shows the
block, which bounds it from above, and the read before gives the lower
bound, about three clocks less. A test fails when the upper bound exceeds the
limit, and prints the worst upper bound as ``block_complete_delay_worst``.

The snapshot words of a stream start at its restart epoch, so a narrowband
block ends 8, 16, 24 or 0 samples into a word as its epoch is 4k, 4k + 1,
4k + 2 or 4k + 3. ``capture_end_one_shot`` runs the front end at 4.5 clk
periods. It first takes a one-shot of one block from epoch 0 with
``fe_valid`` low after it, then a job on that block and a stop write, so a
block that never completes ends its job with DATA_UNAVAILABLE. rst_n then
returns the epoch counter to 0, and one-shots of 3, 1, 2 and 4 blocks start
at epochs 0, 3, 5 and 10, one in each quarter of the aligned group, so that
their last blocks end at every position in a word.
``capture_end_continuous``, at the same rate, opens streams at epochs 0, 6,
12 and 13, with ``fe_valid`` low for 600 clocks after every block or with
blocks back to back. Its jobs on epochs 9, 10 and 11 take blocks whose first
word also holds the end of the block before, captured with ``fe_valid`` low
at every block end and idle cycles inside the plays. A last stream of one
block from epoch 19 is stopped 2,000 clocks after its last sample, and a job
on the block must be OK. The streams and one-shots between the first and the
last end with a third of a block more, which a stopped capture drops. A
design that needs later samples to complete a block then fails the timing of
that stream only, and its epoch counter keeps to the specification for the
streams after it. ``wb_capture_end`` runs a one-shot of one block and a
stream stopped after one block in the wideband build, whose blocks end on a
word.

The START tests write the one-shot START of one block with the timed write
while samples flow at every ``fe_clk`` edge, and take sample 0 from the
sample that the timed write logs at the third edge after the ``clk`` edge
that follows the accepting one, or from the first sample taken after a
front-end reset when that edge comes earlier. The expected record of
the job on that block is computed after the run from the block that starts
there. With one satellite and no data bit, a stream that opens late gives a
PEAK_INDEX that differs from the model's by the samples missed.
``capture_start_reset`` (5 MHz), ``capture_start_reset_fast`` and
``wb_capture_start_reset`` (8 clk periods) hold rst_n low for 4 clocks 300
samples into a block of continuous capture, with a read of ID and a write of
IRQ_ENABLE in the first clock after it, and write CAP_BLOCKS and the START
at once. Every attempt must be answered within 12 clocks of being offered,
which allows for the driver's own delays, since the specification gives no
register latency. No attempt accepted more than eight ``fe_clk`` periods
after rst_n rises may be refused, and the OKAY attempt must come within that
bound and one retry of 24 clocks. A read of STATUS starts 4 clocks after the
START is first offered and must be answered within 12 clocks, with
CAPTURE_RUNNING 0 when it is accepted before the OKAY attempt and 1 when it
is accepted after its response. ``capture_start_fe_reset`` (8 clk periods)
holds ``fe_rst_n`` low for 40 cycles with junk offered. Four periods into
the reset it writes MODE 1 alone, a START of MODE 2 and MODE 0 with the START
bit, each as a logged write answered within 12 clocks while ``fe_rst_n`` is
low. The MODE writes must get OKAY and read back, and the START must get
SLVERR and leave CAP_CTRL and CAPTURE_RUNNING as they were. The START is then
written again until it is taken. At least one attempt must be refused while
``fe_rst_n`` is low, the OKAY attempt must come after the rise and within six
periods and one retry, the STATUS read must be answered while ``fe_rst_n`` is
low, and CAPTURE_GAP must stay clear, because capture was stopped while the
reset lasted. Each test prints its attempts as ``start_accept`` and
``start_refusal``.

The block end tests time each block by the clock that accepted the read
that first shows it. On the present RTL the worst is 11 clk after the
``fe_clk`` edge of the last sample in narrowband and 9 clk in wideband,
against a limit of 12.5 clk at 4.5 clk periods. A START first written 8 or
9 clk after rst_n rises is refused 162 times and taken with OKAY 838 clk
(7.0 ``fe_clk`` periods) after the rise at 5 MHz, and refused 8 times and
taken 51 clk (6.4 periods) after it at 8 clk periods in both builds. A START
written into a front-end reset is refused 54 times while ``fe_rst_n`` is low
and 6 times after, and taken 35 clk (4.4 periods) after the rise, and the
stream opens with the first sample taken after the reset. Every refusal is
answered 2 to 7 clk after its attempt is offered, and the STATUS read beside
it is accepted in the clock after it is offered. These
figures come from the entries ``top_capture_end_one_shot``,
``top_capture_end_continuous``, ``top_wb_capture_end``,
``top_capture_start_reset``, ``top_capture_start_reset_fast``,
``top_wb_capture_start_reset`` and ``top_capture_start_fe_reset`` of
``make ci``, run on their own.

7. RTL cover points
===================

The RTL cover points are labeled concurrent ``cover property`` statements in
the bound checkers, beside the assertions of the unit they observe, so they
need no testbench code. Every label begins with ``cp_`` and names its event.
Events seen only at the flat ports of ``aq_top`` (AXI handshakes and resets)
and the abort phases, which span the host and the sequencer, are in
``aq_top_chk``. The checkers form sequences with small helper registers of
their own, because Verilator accepts the operators ``or``, ``within`` and
``[->N]`` without checking them.

A build with ``--coverage-user`` writes the count of every point into its
coverage data file. The entry of a point has type ``user``, the label in its
``o`` field, and as its line the line of the ``cover property`` keyword,
which follows the line of the label. A point counts clocks, so an event that
lasts several clocks adds several hits. Detect results and records are
counted once each. The narrowband and wideband builds share one checker
source, and a transform pass kind that exists in one build only is placed
under a generate on ``N1``. The ZERO_POWER and zero floor points are in both
builds. Narrowband samples are never zero, so a narrowband grid has zero
power only when every data bin that the cells read is stored as zero, which
``sparse_spectra`` arranges with the constant code (section 11).

Seven points cannot be reached from the ports and are listed in
``dv/coverage/exclusions.txt`` with their reasons. Table 13 gives them.

.. table:: Table 13. Excluded cover points

   =============================  ==================================================================
   Point                          Reason
   =============================  ==================================================================
   cp_axi_r_backpressure          RREADY is high in every fetch state that expects a beat
   cp_axi_b_backpressure          BREADY is high from the clock after the AW and last W handshakes
                                  until the response, and a response may not come earlier
   cp_store_component_clipped     The growth bounds keep every stored component below the clip
   cp_xf_p16_shift_zero           At 32 x 625 the radix-5 pass before the 16-point pass writes a
                                  component of at least 2^14.5 whenever the first pass writes a
                                  nonzero value of either sign, so the 16-point shift is at least 1.
                                  A first pass of zeros gives -14
   cp_xf_r5_first_shift_negative  The first pass shifts by the source's src_shift, which is 0, 2
                                  or 3
   cp_xf_pass_saturated           Only the first pass can clip, and the source scaling keeps it at
                                  491,529 or less, against the clip at 524,287
   cp_record_flag_saturated       No transform or stored spectrum clips, src_exp of nonzero spectra
                                  stays in -79 to 33, a correlation with a nonzero output ends at an
                                  exponent of at most 56, a correlation held at -128 has a first
                                  pass of zeros and sets no flag, and a power word is below 2^23
   =============================  ==================================================================

The stall of the R and B channels by the memory is covered by
``cp_axi_r_stall`` and ``cp_axi_b_stall`` instead. The clip of a pass and a
negative first-pass shift are reached only by the transform testbench
(``transform_corners``), which ``make coverage`` also runs. The SATURATED
flag needs a clip, a source exponent out of range or a saturated detector.
The coverage specification gives the bounds of the first two. A power word
is at most 50 x 2^17, because the last pass is radix-5 without twiddles and
keeps every output at or below 5 sqrt(2) x 2^16 in magnitude, so 64 blocks
sum to less than 2^29. Only output 0 of a butterfly whose five inputs are all
(-2^b, -2^b) reaches that bound. A clipped record mantissa needs a transform
exponent above 57, and a correlation with a nonzero output ends at most at
33 + 3 + 20. A correlation whose first pass writes only zeros, as for an
all-zero block, can end held at -128, and the transform does not flag it.
One whose first pass writes a nonzero value stays within 20 of src_exp + 3
and is never held.

One point of a build where it applies is reached only by the transform
testbench: the 8-point pass with shift 0. Its shift is 4 + b - 19, where b is the
bit length of the largest component that the radix-5 pass before it writes.
That pass writes a component of at least 2^14.5 after its own shift, so b is
at least 15 and the shift at least 0, or -15 when the first pass writes only zeros. Shift 0
needs every component that the pass writes to lie in -2^15 .. 2^15 - 1. The
bit length of a negative component is taken from ``|x| - 1``, so -2^15 gives
b = 15. The sparse correlation inputs of the top-level tests give a single
nonzero point per butterfly and leave b at 16.

The transform testbench reaches the point with impulses at n2 = 0, such as
x[0] = (-262145, 0) with ``in_shift`` 0, which the radix-5 pass before the
8-point pass writes as -32,768 (Transform verification, section 5). In one
run of ``transform_p8_shift`` alone
(``python3 dv/transform/run_transform_tests.py p8_shift``),
``cp_xf_p8_shift_zero`` was hit once in each of the four simulations of
shift 0 at 8 x 625 and at 8 x 125, and not in the control.
``cover_points`` counts the transform testbench runs at the narrowband size
(8 x 625) with the narrowband build's data (Coverage, section 2), so these
hits count there. The bounds do not rule
out a top-level input that gives b = 15, but none of the top-level tests
gives it. A search with a float64 model of the narrowband passes on data
blocks at the offset carrier word, where the inputs are real multiples of
{1, 3}, left the largest second-pass component at best 4 % above the value
that gives b = 15 (8.33 against 8.0 input units). Code and correlation
inputs were shown to give b = 16 by their value sets.

Table 14 lists every point with the builds in which it applies, its hit
count in each build and the entries whose simulations hit it. A build's
count holds its top-level runs and the transform testbench runs at its size,
as ``cover_points`` counts them. The figures come from the coverage data of
the ``.ci/run`` on three cores of the present suite (every ``top_``,
``transform_`` and ``detect_`` entry of ``make ci``, ``transform_p8_shift``
included, without the entries that run on the models without coverage), and
``scripts/cover_table.py`` writes them into the table. As in
``cover_points``, the data of the known failure ``clip_reuse`` is left out. Of the 97 points, 90 are hit in every build
where they apply and 7 are excluded. Two of the excluded points,
``cp_xf_r5_first_shift_negative`` and ``cp_xf_pass_saturated``, are hit in
the narrowband count by ``transform_corners``, whose inputs go beyond what
the sources give, so their exclusions apply to the wideband build alone.

.. table:: Table 14. Cover points

   ============================================  ====================================================  =======  ===========  ===========  ====================================
   Point                                         Event                                                 Build    NB hits      WB hits      Tests with hits
   ============================================  ====================================================  =======  ===========  ===========  ====================================
   cp_record_status_ok                           Record with status OK                                 NB, WB   82           22           abort, abort_early, abort_states, 47
                                                                                                                                          more
   cp_record_status_desc_error                   Record with DESC_ERROR                                NB, WB   3            2            axi_errors, desc_error,
                                                                                                                                          wb_axi_errors, 1 more
   cp_record_status_code_error                   Record with CODE_ERROR                                NB, WB   3            2            axi_errors, code_error,
                                                                                                                                          wb_axi_errors
   cp_record_status_bad_descriptor               Record with BAD_DESCRIPTOR                            NB, WB   17           20           abort_states, axi_errors,
                                                                                                                                          bad_descriptor, 5 more
   cp_record_status_data_unavailable             Record with DATA_UNAVAILABLE                          NB, WB   19           3            capture_changes, data_unavailable,
                                                                                                                                          fe_overflow, 10 more
   cp_record_status_aborted                      Record with ABORTED                                   NB, WB   5            4            abort, abort_early, abort_states, 3
                                                                                                                                          more
   cp_record_flag_detect                         Record with DETECT                                    NB, WB   60           16           abort, abort_early, abort_states, 40
                                                                                                                                          more
   cp_record_flag_saturated                      Record with SATURATED                                 NB, WB   0            0            None
   cp_record_flag_zero_power                     Record with ZERO_POWER                                NB, WB   1            2            sparse_spectra, wb_zero_constant,
                                                                                                                                          zero_power
   cp_seq_abort_in_descriptor_wait               Abort while no job runs and no chip read is open      NB, WB   9            9            abort, abort_states, registers, 3
                                                                                                                                          more
   cp_seq_abort_in_chip_fetch                    Abort while no job runs and a chip read is open       NB, WB   2            2            abort_states, wb_abort_states
   cp_seq_abort_in_block_wait                    Abort while a pinned job waits to start its search    NB, WB   1            1            abort_waiting, wb_host_cover
   cp_seq_abort_in_code_transform                Abort during a code transform                         NB, WB   1            1            abort_early, wb_host_cover
   cp_seq_abort_in_refill                        Abort during a data transform                         NB, WB   1            1            abort_early, wb_host_cover
   cp_seq_abort_in_correlation                   Abort during a correlation transform                  NB, WB   3            1            abort, abort_states, wb_abort_states
   cp_seq_abort_in_result                        Abort between the last transform and the record       NB, WB   4            4            abort_states, wb_host_cover
   cp_seq_abort_in_record_write                  Abort during the AXI write of a record                NB, WB   3            2            abort, abort_states, wb_host_cover
   cp_seq_abort_with_job_queued                  Abort with a job in the descriptor queue              NB, WB   4            2            abort, abort_early, abort_states, 2
                                                                                                                                          more
   cp_seq_abort_dropped                          ABORT_DROPPED event                                   NB, WB   16           15           abort, abort_states, registers, 3
                                                                                                                                          more
   cp_host_queue_full_with_job_running           Descriptor queue holds two jobs while a job runs      NB, WB   5,741,647    1,358,301    abort, abort_states, axi_errors, 17
                                                                                                                                          more
   cp_host_result_ring_full                      Record waits for result ring space                    NB, WB   2,046,534    10,043       ring_full, wb_host_cover
   cp_host_record_error_then_resume              RESUME while halted after a record write error        NB, WB   3            2            axi_errors, record_error,
                                                                                                                                          wb_axi_errors
   cp_host_start_refused                         Capture START refused while the sample FIFO is in     NB, WB   231          8            capture_start_fe_reset,
                                                 reset                                                                                    capture_start_reset,
                                                                                                                                          capture_start_reset_fast, 1 more
   cp_host_descriptor_read_slverr                SLVERR beat on a descriptor read                      NB, WB   4            4            desc_error, wb_host_cover
   cp_host_descriptor_read_decerr                DECERR beat on a descriptor read                      NB, WB   5            4            axi_errors, desc_error,
                                                                                                                                          wb_axi_errors
   cp_host_chip_read_slverr                      SLVERR beat on a chip read                            NB, WB   2            1            axi_errors, code_error,
                                                                                                                                          wb_axi_errors
   cp_host_chip_read_decerr                      DECERR beat on a chip read                            NB, WB   1            1            axi_errors, wb_axi_errors
   cp_host_record_write_slverr                   SLVERR response to a record write                     NB, WB   2            1            axi_errors, record_error,
                                                                                                                                          wb_axi_errors
   cp_host_record_write_decerr                   DECERR response to a record write                     NB, WB   1            1            axi_errors, wb_axi_errors
   cp_axi_ar_backpressure                        ARVALID held with ARREADY low                         NB, WB   8            31           back_to_back, wb_host_cover
   cp_axi_aw_backpressure                        AWVALID held with AWREADY low                         NB, WB   6            28           back_to_back, wb_host_cover
   cp_axi_w_backpressure                         WVALID held with WREADY low                           NB, WB   51           37           back_to_back, reset_engine,
                                                                                                                                          wb_host_cover
   cp_axi_r_backpressure                         RVALID held with RREADY low                           NB, WB   0            0            None
   cp_axi_b_backpressure                         BVALID held with BREADY low                           NB, WB   0            0            None
   cp_axi_r_stall                                RREADY high with no beat from the memory              NB, WB   7,245        3,433        abort, abort_early, abort_states, 51
                                                                                                                                          more
   cp_axi_b_stall                                BREADY high with no response from the memory          NB, WB   4,640        406          abort, abort_early, abort_states, 51
                                                                                                                                          more
   cp_axil_aw_backpressure                       Register AWVALID with AWREADY low                     NB, WB   317          113          abort, abort_early, abort_states, 53
                                                                                                                                          more
   cp_axil_w_backpressure                        Register WVALID with WREADY low                       NB, WB   305          95           abort, abort_early, abort_states, 53
                                                                                                                                          more
   cp_axil_b_backpressure                        Register BVALID with BREADY low                       NB, WB   1,194        389          abort, abort_early, abort_states, 53
                                                                                                                                          more
   cp_axil_ar_backpressure                       Register ARVALID with ARREADY low                     NB, WB   11           7            capture_end_one_shot,
                                                                                                                                          capture_start_reset,
                                                                                                                                          capture_start_reset_fast, 5 more
   cp_axil_r_backpressure                        Register RVALID with RREADY low                       NB, WB   566          253          abort, abort_early, abort_states, 53
                                                                                                                                          more
   cp_axil_request_first_cycle_after_reset       Register request in the first clock after rst_n       NB, WB   4            2            capture_end_one_shot,
                                                                                                                                          capture_start_reset,
                                                                                                                                          capture_start_reset_fast, 3 more
   cp_fe_sample_first_cycle_after_fe_reset       fe_valid in the first fe_clk after fe_rst_n           NB, WB   2            3            fe_reset_modes, wb_capture_cover
   cp_reset_in_read_burst                        rst_n alone with a read burst open                    NB, WB   1            1            reset_engine, wb_host_cover
   cp_reset_in_write_burst                       rst_n alone with a write burst open                   NB, WB   1            1            reset_engine, wb_host_cover
   cp_fe_reset_in_stop_with_job                  fe_rst_n alone, capture stopped, job running          NB, WB   1            1            fe_reset_modes, wb_capture_cover
   cp_fe_reset_in_continuous_with_job            fe_rst_n alone, continuous capture, job running       NB, WB   2            1            reset_frontend, wb_capture_cover
   cp_fe_reset_in_one_shot_with_job              fe_rst_n alone, one-shot capture, job running         NB, WB   1            1            fe_reset_modes, wb_capture_cover
   cp_capture_mode_stop                          Capture stops                                         NB, WB   47           16           abort, abort_early, abort_states, 41
                                                                                                                                          more
   cp_capture_mode_continuous                    Continuous capture                                    NB, WB   18,206,510   5,174,538    abort_waiting, capture_changes,
                                                                                                                                          capture_end_continuous, 17 more
   cp_capture_mode_one_shot                      One-shot capture                                      NB, WB   5,259,019    1,096,790    abort, abort_early, abort_states, 37
                                                                                                                                          more
   cp_capture_stop_to_continuous                 Stop to continuous                                    NB, WB   19           6            abort_waiting, capture_changes,
                                                                                                                                          capture_end_continuous, 17 more
   cp_capture_stop_to_one_shot                   Stop to one-shot                                      NB, WB   36           12           abort, abort_early, abort_states, 36
                                                                                                                                          more
   cp_capture_continuous_to_stop                 Continuous to stop                                    NB, WB   11           4            abort_waiting, capture_changes,
                                                                                                                                          capture_end_continuous, 7 more
   cp_capture_continuous_to_one_shot             Continuous to one-shot                                NB, WB   1            1            capture_changes, wb_capture_cover
   cp_capture_one_shot_to_stop                   One-shot to stop, by STOP or at its end               NB, WB   36           12           abort, abort_early, abort_states, 36
                                                                                                                                          more
   cp_capture_one_shot_to_continuous             One-shot to continuous                                NB, WB   1            1            capture_changes, wb_capture_cover
   cp_capture_pin_abandons_block                 Pin stops the writer inside a block                   NB, WB   2            1            overrun_restart, residency,
                                                                                                                                          wb_residency
   cp_capture_overrun                            OVERRUN event                                         NB, WB   2            1            overrun_restart, residency,
                                                                                                                                          wb_residency
   cp_capture_gap                                CAPTURE_GAP event                                     NB, WB   37           2            fe_overflow, fe_reset_modes,
                                                                                                                                          reset_frontend, 2 more
   cp_seq_gap_then_tag_invalidation              Tag flush after a gap with a valid tag                NB, WB   9            1            capture_end_continuous,
                                                                                                                                          capture_modes, data_unavailable, 6
                                                                                                                                          more
   cp_seq_job_on_oldest_epoch                    Search starts at OLDEST_EPOCH                         NB, WB   50           16           abort, abort_early, abort_states, 43
                                                                                                                                          more
   cp_seq_refill_group_of_slots                  Group of S blocks, offsets not kept together          NB, WB   12           84           speed, wb_schedule
   cp_seq_refill_group_of_half_slots             Group of S/2 blocks with both offsets kept            NB, WB   12           84           speed, wb_host_cover, wb_zero_block
   cp_seq_tag_hit                                Slot tag hit                                          NB, WB   744          1,172        abort, abort_early, abort_states, 47
                                                                                                                                          more
   cp_seq_tag_miss                               Slot tag miss                                         NB, WB   391          166          abort, abort_early, abort_states, 48
                                                                                                                                          more
   cp_seq_spectrum_reused_after_block_left_ring  Search starts on a block older than OLDEST_EPOCH      NB, WB   1            1            stored_after_wrap, wb_host_cover
   cp_xf_r5_first_shift_positive                 First radix-5 pass, shift above 0                     NB, WB   7,194        1,643        abort, abort_early, abort_states, 54
                                                                                                                                          more
   cp_xf_r5_first_shift_zero                     First radix-5 pass, shift 0                           NB, WB   366          25           abort, abort_early, abort_states, 49
                                                                                                                                          more
   cp_xf_r5_first_shift_negative                 First radix-5 pass, shift below 0                     NB, WB   3            0            transform_corners
   cp_xf_r5_mid_shift_positive                   Middle radix-5 pass, shift above 0                    NB, WB   1,439        1,894        abort, abort_early, abort_states, 54
                                                                                                                                          more
   cp_xf_r5_mid_shift_zero                       Middle radix-5 pass, shift 0                          NB, WB   6,304        14           abort, abort_early, abort_states, 38
                                                                                                                                          more
   cp_xf_r5_mid_shift_negative                   Middle radix-5 pass, shift below 0                    NB, WB   7,373        1,428        abort, abort_early, abort_states, 49
                                                                                                                                          more
   cp_xf_r5_last_shift_positive                  Last radix-5 pass, shift above 0                      NB, WB   7,120        1,417        abort, abort_early, abort_states, 53
                                                                                                                                          more
   cp_xf_r5_last_shift_zero                      Last radix-5 pass, shift 0                            NB, WB   352          119          abort_early, capture_changes,
                                                                                                                                          corners, 15 more
   cp_xf_r5_last_shift_negative                  Last radix-5 pass, shift below 0                      NB, WB   85           132          sparse_spectra, transform_corners,
                                                                                                                                          transform_p8_shift, 3 more
   cp_xf_p8_shift_positive                       8-point pass, shift above 0                           NB       7,469        -            abort, abort_early, abort_states, 38
                                                                                                                                          more
   cp_xf_p8_shift_zero                           8-point pass, shift 0                                 NB       4            -            transform_p8_shift
   cp_xf_p8_shift_negative                       8-point pass, shift below 0                           NB       85           -            sparse_spectra, transform_corners
   cp_xf_p16_shift_positive                      16-point pass, shift above 0                          WB       -            1,536        transform_reduced, transform_reset,
                                                                                                                                          transform_sqnr_20000, 15 more
   cp_xf_p16_shift_zero                          16-point pass, shift 0                                WB       -            0            None
   cp_xf_p16_shift_negative                      16-point pass, shift below 0                          WB       -            132          wb_zero_block, wb_zero_constant,
                                                                                                                                          zero_power
   cp_xf_p2_shift_positive                       Radix-2 pass, shift above 0                           WB       -            9            wb_lane_ties, wb_ties,
                                                                                                                                          wb_zero_constant
   cp_xf_p2_shift_zero                           Radix-2 pass, shift 0                                 WB       -            24           transform_reduced, transform_reset,
                                                                                                                                          transform_sqnr_20000, 5 more
   cp_xf_p2_shift_negative                       Radix-2 pass, shift below 0                           WB       -            1,635        transform_reduced, transform_reset,
                                                                                                                                          transform_sqnr_20000, 15 more
   cp_xf_pass_saturated                          A pass clips                                          NB, WB   2,808        0            transform_corners
   cp_store_component_clipped                    Stored component clips                                NB, WB   0            0            None
   cp_detect_peak_index_first                    Peak at sample index 0                                NB, WB   5            2            corners, detect_nb_200,
                                                                                                                                          detect_wb_800, 5 more
   cp_detect_peak_index_last                     Peak at sample index N - 1                            NB, WB   1            1            corners, detect_nb_200,
                                                                                                                                          detect_nb_5000, 3 more
   cp_detect_peak_cell_first                     Peak in cell 0                                        NB, WB   2            2            corners, detect_nb_200,
                                                                                                                                          detect_wb_800, 3 more
   cp_detect_peak_cell_last                      Peak in cell 41                                       NB, WB   4            1            corners, peak_corners,
                                                                                                                                          wb_peak_corners, 1 more
   cp_detect_peak_tie_broken_by_index            Equal largest values in one cell                      NB, WB   234          105          detect_nb_200, detect_wb_800,
                                                                                                                                          peak_corners, 6 more
   cp_detect_peak_tie_broken_by_cell             Cell peak equal to the job best of another cell       NB, WB   2            2            detect_nb_200, detect_wb_800,
                                                                                                                                          sparse_spectra, 3 more
   cp_detect_second_peak_outside_exclusion       Second peak at distance E + 1                         NB, WB   4            2            detect_nb_200, detect_nb_5000,
                                                                                                                                          detect_wb_20000, 6 more
   cp_detect_detection_set                       Result with detection                                 NB, WB   62           17           abort, abort_early, abort_states, 44
                                                                                                                                          more
   cp_detect_detection_clear                     Result without detection                              NB, WB   24           8            abort, abort_early, back_to_back, 14
                                                                                                                                          more
   cp_detect_zero_floor                          Result with a zero floor                              NB, WB   3            4            abort_early, detect_nb_200,
                                                                                                                                          detect_wb_800, 4 more
   ============================================  ====================================================  =======  ===========  ===========  ====================================

8. Figures
==========

The tests print each figure on a line starting with ``FIGURE:``. Table 15 gives
where each is measured. Each test runs as the entry ``top_NAME`` of
``dv/testlist.txt`` in ``make test`` and ``make ci``, except ``speed_long``,
``wb_t15`` and ``wb_sweep``, which run in ``make long``, ``sweep``, whose
parts and combining check run in ``make nb-sweep-200``, and
``wb_sweep_long``, which runs in ``make wb-sweep-200``.

.. table:: Table 15. Figures

   ==================================  ==================  ===============================================
   Figure                              Test                Target
   ==================================  ==================  ===============================================
   search_cycles_per_block, T = 1      speed,              At most 280,000 cycles per code per block
   to 64                               speed_long
   search_cycles_per_block, wideband   wb_schedule         None, printed for information
   detection_agreement                 sweep, wb_sweep,    At least 99 % of the trials at 40 dB-Hz (200
                                       wb_sweep_long       in sweep and wb_sweep_long, 40 in wb_sweep)
   peak_to_floor_error_worst           sweep, wb_sweep,    Within 0.1 dB on every trial
                                       wb_sweep_long
   detection_miss                      sweep, wb_sweep,    None, one line per miss with the model's gap,
                                       wb_sweep_long       the resolution and the cause (section 9)
   transform_sqnr_worst, per kind      every test          At least 50 dB
   transform_cycles_worst, per kind    every test          At most 6,000 (NB) or 27,500 (WB) clocks
   data_transforms,                    Table 9             Equal to the replay, printed beside it and
   correlation_transforms                                  beside the plan's count
   block_complete_delay_worst          Section 6.2         At most one fe_clk period and 8 clk periods
                                                           after the fe_clk edge of the last sample
   start_accept                        Section 6.2         None, printed for information
   ==================================  ==================  ===============================================

A search is timed from the DESC_PROD write to the write response of its
record, with all of its blocks captured beforehand and none of its spectra
stored, and divided by T.

8.1 Sweep runs
--------------

The requirement sets the agreement target on 200 trials. ``make
nb-sweep-200`` runs the narrowband ``sweep`` of 200 trials as four parts
(``top_sweep.1`` to ``top_sweep.4``), each holding every fourth batch with
its trials saved, and the combining entry ``top_sweep``, which checks the
trials of all four. The five entries take about 2,300 s of processor time on
the narrowband model without coverage.

``make -j3 wb-sweep-200`` runs ``wb_sweep_long`` over the 200 wideband
trials. They are drawn in five groups of 40 on the seeds 2024 to 2028, and
the first group is exactly the 40 trials of ``wb_sweep``. The target runs 20
parts of one simulation each, of 8 or 12 trials, as many at once as ``-j``
allows, with their logs in ``build/top/wb_sweep_long.K.log``. A failing part
does not stop the others, because its failures are saved with its trials.
The combining run then fails when a part left no trials or saved failures.
On the wideband model without coverage a part of 8 trials took 364 to 397
CPU-seconds and a part of 12 took 568 to 677, about 48 CPU-seconds per
trial, so the 200 trials take about 2.7 CPU-hours. The last complete run
took parts 1 and 3 to 10 on the model with coverage, which gives the same
records at about 1.5 times the time.

``wb_sweep`` applies the same 99 % to its 40 trials, where it allows no miss,
so it is a quicker and stricter screen than ``wb_sweep_long``, not a
measurement of the requirement. It runs as ``top_wb_sweep`` in ``make long``
and is a known failure (section 10.2).

9. Detection misses
===================

A miss is a sweep trial whose record names another grid position than the
model's peak. The sweep keeps the transform dump and the block of every job
that misses, and the run that checks the sweep's trials (the combining run
when the sweep runs in parts) follows the two positions through the design
with ``dv/top/aq_miss.py``. Every sweep job has T = 1, so the design's value
at a position is the power of one correlation output.

The model's gap is the model's value at its own peak over its value at the
record's peak, in dB. The two values are then formed again after each stage
of Table 16 from the design's own numbers at that stage, which are found in
the dump by their inputs, with every later stage computed in float64. The
gap after the last stage is the design's own, and the stage that lowers the
gap most is the one that moves the choice.

.. table:: Table 16. Stages of the miss analysis

   ========================  ====================================================
   Stage                     Design's numbers taken
   ========================  ====================================================
   Wipe-off and code input   Inputs of the data and code transforms
   Data and code transforms  Their 20-bit outputs with the output exponents
   Stored spectra            round(v / 16) of those outputs, clipped at 2^15 - 1
   Product scaling           Input of the correlation transform
   Correlation transform     Its output
   Power rounding            The power word after 15 bits are dropped
   Record                    PEAK of the record at the record's position
   ========================  ====================================================

The resolution is the rms error of the gap that the rounding of the stored
spectra and of the power word gives at the two positions. Each rounding is
taken as uniform over one step, so a stored spectrum of step q adds q^2 / 6
of error power to every product term, an output error of power E moves a
value P by sqrt(2 E / P) in relative terms, and the power word adds its step
over sqrt(12). A miss is a near-tie when the model's gap is below three times
the resolution and the design's own values also favour the record's
position. Any other miss is an arithmetic difference in the design, at the
stage that lowers the gap most, or at the peak search when the design's own
values favour the model's position.

Table 17 lists the misses of the runs that finished, with the model's gap,
the resolution and the gap after the wipe-off and after the last stage. Both
misses are near-ties. In both, the wipe-off input moves the gap most, through
the phase rounding of the 1,024-entry carrier table that the specification
prescribes, and each later stage moves it by no more than about the
resolution. Neither miss points to an arithmetic fault of the design. The
stage figures of Table 17 come from runs on the RTL before the registered
snapshot read and the held exponent sum of the transform. Both sweeps were
run again on the present RTL and gave the same rates, the same misses and
the same gap and resolution at each. The narrowband figures come from a
rerun of the sweep part that holds snapshot 3011 (``top_sweep.4``, 838
CPU-seconds for its 48 trials) and its combining run.

.. table:: Table 17. Misses

   =====  ==================  ===========  ===========  ==========  ==========  ==========  ==========  ========  ====================
   Build  Trial               Record       Model        Model gap   Resolution  After       Design's    Cause     Run
                              cell, index  cell, index  (dB)        (dB rms)    wipe-off    gap (dB)
                                                                                (dB)
   =====  ==================  ===========  ===========  ==========  ==========  ==========  ==========  ========  ====================
   NB     Snapshot 3011,      25, 3,021    7, 3,396     0.00187     0.00068     -0.00230    -0.00185    Near-tie  ``top_sweep.4``
          PRN 30                                                                                                  and ``top_sweep``
   WB     Snapshot 2000,      29, 15,586   40, 2,682    0.00028     0.00063     -0.00040    -0.00078    Near-tie  ``make
          PRN 46                                                                                                  wb-sweep-200``,
                                                                                                                  part 3
   =====  ==================  ===========  ===========  ==========  ==========  ==========  ==========  ========  ====================

10. Running the tests
=====================

The tests run on one Verilator model of the testbench per build and write
their case folders under ``build/top_verify``, or under the folder given by
``--build-dir``. Table 18 gives the commands.

.. table:: Table 18. Commands

   ===================================================  ==============================================
   Command                                              Runs
   ===================================================  ==============================================
   ``dv/top/run_top_tests.py``                          The default set
   ``dv/top/run_top_tests.py long``                     The long tests, ``speed_long`` and the
                                                        wideband ones
   ``dv/top/run_top_tests.py sweep --count 200``        The sweep with a given number of trials
   ``dv/top/run_top_tests.py wb_sweep``                 The short wideband sweep of 40 trials
   ``dv/top/run_top_tests.py --list``                   The list of tests
   ``dv/top/run_top_tests.py sweep --part 2/4``         Every fourth batch of the sweep from the
                                                        second, with its trials saved
   ``dv/top/run_top_tests.py sweep --combine 4``        The sweep's checks over the trials of its four
                                                        saved parts
   ``dv/top/run_top_tests.py --build-only nb``          The shared narrowband model only
   ``make long``                                        The entries ``top_speed_long``, ``top_wb_t15``
                                                        and ``top_wb_sweep``, on the models without
                                                        coverage
   ``make nb-sweep-200``                                The entries ``top_sweep.1`` to ``top_sweep.4``
                                                        and ``top_sweep`` (section 8.1)
   ``make -j3 wb-sweep-200``                            ``wb_sweep_long`` in 20 parts, three at a
                                                        time, and its combining run (section 8.1)
   ===================================================  ==============================================

Every test builds on the shared model of its build in ``$AQ_BUILD/models/top``
(``build/models/top`` by default). The model is built once, under a file lock,
so tests in separate processes wait for the first build and then reuse it.
It is compiled with assertions and with line and user coverage, and every
simulation writes its own coverage data file (Code coverage and proofs,
section 1). Coverage halves the simulation speed, so the sweeps and the long
runs, whose paths the other tests also take, use a second model of their
build without coverage (``--no-coverage``), compiled at -O2.

In ``dv/testlist.txt`` each top-level test is an entry of its own, and the
narrowband sweep runs as four parts and a combining entry. ``dv/run_tests.py``
runs the entries that a make target selects, as many at once as there are
usable cores (``nproc``, or ``JOBS=N``), in list order, so the longest
entries are listed first. An entry whose command begins with ``after:GLOB``
starts once the selected entries that match the globs are done. The entries
``top_build_nb`` and ``top_build_wb`` build the shared models with coverage
before the tests that wait for them, and ``top_build_nb_plain`` and
``top_build_wb_plain`` build the models without coverage. Every simulation
runs once, with assertions on, and the run ends with the line
``N passed, N failed``.

``make test`` leaves the coverage data of every simulating entry that runs
on a model with coverage in ``build/coverage/data``. ``make coverage``
reports from that data and fails when it is missing. Two entries at the end
of the list run its parts: ``coverage`` checks the line and branch figures,
and ``cover_points`` lists the cover points of the test plan with their hits
in each build.

``make long``, ``make nb-sweep-200`` and ``make wb-sweep-200`` run outside
``make ci``, for its time on two cores (Anticosti-ACQ implementation and
sign-off, section 5). Every entry of these targets and of ``make mutants``
has run on the present RTL. ``top_wb_sweep`` fails as listed in section 10.2,
and the others pass.

The shared pieces also have testbenches of their own in ``dv/common``, run
by the entries ``fifo``, ``async_fifo``, ``async_fifo_jitter`` and ``mul``.
``mul`` runs the seven shapes in which the datapath uses ``aq_mul`` (twiddle
multiply, Winograd constant, detect power, floor and ratio, store conjugate
product and replica wipe-off) side by side against a 64-bit model of the
rounded sum of products. It drives every combination of the extreme operand
values, then random operands, random bypass cycles and held operands, and
requires the exact result two clocks after the operands and never one clock
after. A shape fails on any mismatch or on fewer than 10,000 checks.

10.1 Adding a test
------------------

A new test is one line of ``dv/testlist.txt``, a name and a command. A
top-level test takes the form ::

  top_NAME   after:top_build_nb python3 dv/top/run_top_tests.py NAME --build-dir $AQ_BUILD/top/NAME --jobs 1

with ``top_build_wb`` for a wideband test. It then runs on the shared model,
and its simulations write their coverage data where ``make coverage`` reads
it. A long test goes near the top of the list.

10.2 Known failures
-------------------

A test that is expected to fail is listed by its entry name in
``dv/known_failures.txt`` with its reason. It still runs, and
``dv/run_tests.py`` reports it as XFAIL on the closing lines, where it does
not fail the run. A listed entry that passes is reported as XPASS and must
then be taken off the list. A new test that fails is listed there with its
reason. Table 19 gives the list.

.. table:: Table 19. Known failures

   ================================  =============  ============================================================
   Entry                             Target         Reason
   ================================  =============  ============================================================
   ``top_clip_reuse``                ``make ci``    No data transform clips on full-scale constant input, and
                                                    the bounds of the specification keep every first pass below
                                                    the clip, so the reuse of a clipped spectrum cannot be
                                                    exercised from the ports
   ``top_wb_sweep``                  ``make long``  Applies the 99 % agreement target to the first 40 wideband
                                                    trials alone, where it allows no miss, and misses the
                                                    near-tie of PRN 46 of snapshot 2000 (section 9)
   ================================  =============  ============================================================

No data transform of ``clip_reuse`` clips, so the test cannot show that a
clipped spectrum is reused with SATURATED (section 11). The two halves of
that path are checked apart. The proof ``formal_seq_saturated`` checks the
sequencer's part, that a record carries SATURATED when the loop or detect
flag was set. The testbench ``store_saturation`` checks the store's part at
its own ports: a clipped write sets the slot's bit, every later read of the
slot gives ``read_sat``, and a clean write of the slot clears it.
``formal_store_saturated`` proves the store's part at 8 x 25 and 32 x 25
points with transform exponents kept to -40 .. 40. No test joins the two
parts with a clipped spectrum at the top level.

On the present RTL ``wb_sweep`` gives a peak-cell agreement of 97.50 % (39
of 40 trials), with the near-tie of PRN 46 of snapshot 2000 as its only miss
(a model gap of 0.00028 dB against a resolution of 0.00063 dB rms), and its
40 OK records equal the exact detect reference (section 3.1).
``make wb-sweep-200`` measures the requirement over all 200 trials and
passes (section 8.1).

11. Questions on the specification
==================================

The tests take the following readings where the interface specification
leaves a choice. They are avoided by the stimulus where possible.

* The epoch numbering after a front-end reset is not fixed to a sample. The
  tests restart there only at an aligned epoch with no partial block, or use
  periodic streams. After a START it is fixed by sample 0 (section 6.2).
* A one-shot started at an unaligned epoch counts its K blocks from the
  restart epoch, so that the window then holds the K blocks, as section 8.1
  of the interface specification says. ``capture_end_one_shot`` takes this
  reading.
* The record of a DESC_ERROR job has no defined TAG or START_EPOCH.
* The outcome of a descriptor whose CHIP_ADDR has bits [2:0] set is not given,
  and no test writes one.
* The value of BUILD bits [31:24] is not given. The test requires a nonzero
  value that divides the 21 cells of one offset.
* The reset value of CTRL.ENABLE is not given and is not checked.
* The tests other than those of section 6.2 play half a block more after
  every one-shot capture, as a real front end would, so they do not depend on
  how soon a block that ends inside a snapshot word completes.
* Inputs that follow the front-end format cannot make a transform clip when
  every pass is scaled by its growth bound. If no data transform clips in
  ``clip_reuse``, the test fails, because the reuse of a clipped spectrum is
  then not exercised. The bound that keeps the clip of the spectrum store out
  of reach is given in the store specification, and the saturation bits of
  the store are tested at its own ports by ``store_saturation``.
* Constant input gives a nonzero grid, so its record has no ZERO_POWER flag.
  The float64 grid is zero only for all-zero wideband input, because
  narrowband samples are never zero. The engine's grid is also zero when
  every data bin that the cells read rounds to zero in the spectrum store
  and the code spectrum is zero elsewhere. ``sparse_spectra`` expects
  ZERO_POWER for a narrowband block whose data bins at both offsets lie below
  2^-19 of the largest component. The transform output of such a bin is
  below one LSB, and the store rounds anything below eight LSB to zero.

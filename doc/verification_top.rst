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
                           address ranges, and the manager's protocol checks
   aq_tb_frontend          Plays sample files on ``fe_clk``, with optional gaps in
                           ``fe_valid``, and applies ``fe_rst_n`` with samples still offered
   aq_tb_xf_monitor        Bound into every ``aq_transform``. Records the input beats,
                           ``in_exp``, output beats, ``out_exp`` and ``done_sat`` of each
                           transform and checks the transform protocol
   aq_tb_pkg               State shared by the parts
   aq_top_check.py         Log parsing, record extraction and the transform check
   aq_model.py             Float64 search model, descriptor and record layouts
   aq_scenario.py          Codes, satellites, noise, quantization and case folders
   ======================  ====================================================================

The engine clock runs at 600 MHz. The front-end clock runs at 5 MHz
(narrowband) or 20 MHz (wideband) where a test is about the front end, and at
1.3 engine clocks per sample elsewhere, which shortens capture by a factor of
92 (narrowband) or 23 (wideband) without changing what the engine sees per
sample. Where capture must run while a job searches, the front end leaves 9
of 10 ``fe_clk`` cycles idle.
Every build is compiled once with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``, and every run starts from ``+verilator+rand+reset+2``
with a fixed seed.

The memory model enforces the manager rules of the interface specification
at every handshake. Table 2 lists them. A broken rule is a testbench error, and
any testbench error fails the test.

.. table:: Table 2. Manager rules checked by the memory model

   ========================================  ===================================================
   Rule                                      Check
   ========================================  ===================================================
   ID 0, size 3, INCR, lock 0, cache 0011,   Every AR and AW handshake
   prot 0
   At most 16 beats, no 4 KB crossing        Every AR and AW handshake
   At most four outstanding reads            Count of accepted AR less completed R bursts
   VALID and payload held until READY        AR, AW and W, every clock
   WLAST on the last beat only, all strobes  Every W beat
   No VALID while ``rst_n`` is low           From the second clock of every reset
   Reads only of descriptors and chips       Every R beat reads a written address, and every
                                             AR lies in the descriptor ring or a chip sequence
   One four-beat burst per descriptor        Every AR in the descriptor ring
   Writes only to the result ring            Every W burst
   ========================================  ===================================================

The register driver randomizes the skew between AW and W, the ready delays on
B and R, ``wstrb`` and the protection bits, which the register port ignores.
Both the register driver and the memory model reset with ``rst_n``, because
``rst_n`` is the ARESETn of both AXI interfaces. The register port is checked
for stable B and R responses, for responses only to open requests, and for no
response VALID during reset.

The interrupt watcher logs every edge of ``irq``. A test that expects a level
allows 16 clocks for it after the register access that changes it, because
the specification gives no latency for ``irq``.

The transform monitor checks each transform against the transform contract:
a start only while ``ready``, exactly N/5 input beats in index order after the
start, exactly N/5 output beats with each index once, ``done`` in the clock
after the last output beat, and ``out_exp`` unchanged from the first output
beat to ``done``.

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
exact and a corrupted dump.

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
wiped blocks, and the worst SQNR of each kind is printed.

4. Scenarios
============

``dv/model/aq_scenario.py`` generates the samples. The 1,023-chip codes are
members of a Gold family from two ten-stage registers, and the 10,230-chip
codes are the sum of two fourteen-stage maximal sequences with a delay per
code, cut to length. The generator checks the register periods and the
three-valued cross-correlation of the Gold family. Each satellite has a code
phase, a Doppler frequency with matching code Doppler, a carrier phase, a
carrier-to-noise density and 50 bit/s data whose edges fall on its own code
epochs. Table 5 gives the front-end models.

.. table:: Table 5. Front-end models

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

5. Test plan
============

Each test is one command, ``dv/top/run_top_tests.py NAME``, and ``all`` runs
the default set. Table 6 gives the plan. A cover point that a test does not
reach fails that test.

.. table:: Table 6. Test plan

   ========================  ==================  ==============================================  ==========================================
   Feature                   Test                Check                                           Cover point
   ========================  ==================  ==============================================  ==========================================
   Model                     model               Planted satellites, N^4, layouts, checker       Checker fails a corrupted transform
   Registers                 registers           ID, BUILD, masks, RO writes, unmapped SLVERR,   Read accepted in or after the write's
                                                 ring registers locked while enabled, W1C, irq,  clock
                                                 read and write in one clock
   Search, three satellites  basic               Record against model, RECORD interrupt          One OK record
   Detection agreement       sweep               Peak position agreement, ratio within 0.1 dB    200 trials at 40 dB-Hz, 4 codes per
                                                                                                 snapshot
   Search speed              speed, speed_long   Cycles per code per block at T = 1, 8, 16 and   T above S (17) and T = 64
                                                 17, and at T = 64
   Code phase wrap           corners             Peak at 4,999 and across 4,999 to 0             Model peak at 4,999 and at 4,999 or 0
   Doppler edges, midway     corners             Cells 0 and 41, midway between 22 and 23        Model peak in those cells
   Strong and weak           corners             Two codes 20 dB apart, T = 4                    Both records OK
   Zero and constant input   zero_constant,      No detection, ZERO_POWER for all-zero           ZERO_POWER interrupt (wideband)
                             wb_zero_constant    wideband input
   Disparate exponents       disparate           T = 4 with loud and quiet blocks                Record OK
   Back-to-back jobs         back_to_back        Four queued jobs, different codes, slow         Chip reads under backpressure
                                                 memory on every channel
   Clipped spectrum reuse    clip_reuse          Both records SATURATED                          A data transform with ``done_sat``
   Descriptor error          desc_error          DESC_ERROR for SLVERR and one DECERR beat       Jobs before and after are OK
   Chip error                code_error          CODE_ERROR, next job OK                         SLVERR on the last chip word
   Bad descriptor            bad_descriptor,     BAD_DESCRIPTOR for T = 0, T above maximum,      Every reserved field, both rings of four
                             wb_limits           127 and reserved bits in each word, ring        entries wrap
                                                 indexes in DESC_INDEX
   Data unavailable          data_unavailable    Older than OLDEST_EPOCH, across a restart,      A job waiting when capture stops
                                                 after one-shot, waiting when capture stops
   Record write error        record_error        HALTED, ERROR, no write while halted, the       One failed write at entry 1
                                                 same record rewritten after RESUME
   Result ring full          ring_full           Engine waits until RES_CONS moves               Ring of two entries, wrap
   Abort                     abort               Idle, after the last transform start and        Each case reached by transform count
                                                 during the record write are dropped; mid-       or write address
                                                 search only the target is ABORTED
   Engine reset              reset_engine        Register access in the first clock, reset       Reset inside a read burst and inside a
                                                 values, full job after                          record write burst
   Front-end reset           reset_frontend      CAPTURE_GAP, old epochs dropped, restart at     Reset mid-block, mid-job and while a
                                                 the next aligned epoch, first sample at the     job waits
                                                 eighth edge, running job OK, waiting job
                                                 DATA_UNAVAILABLE
   Capture modes             capture_modes       One-shot K, CAPTURE_DONE, continuous, stop      A job waiting for blocks being captured
                                                 drops the partial block
   Residency                 residency,          Job at OLDEST_EPOCH OK, one older               Pause inside the block overwriting
                             wb_residency        DATA_UNAVAILABLE, OVERRUN                       OLDEST_EPOCH - 1
   Wideband limits           wb_limits, wb_t15   T = 16 BAD_DESCRIPTOR, T = 15 OK in             OVERRUN during the T = 15 job
                                                 continuous capture
   Every transform           every test          SQNR of 50 dB against ``numpy.fft.fft``,        Code, data and correlation kinds
                                                 transform protocol
   ========================  ==================  ==============================================  ==========================================

The tests ``speed_long``, ``wb_residency``, ``wb_t15`` and ``wb_sweep`` are
long and run with the argument ``long``.

The top-level tests do not cover CAPTURE_OVERFLOW or an interrupt event that
meets its W1C clear in the same clock, because neither can be placed from the
ports at a known clock.

6. Figures
==========

The tests print each figure on a line starting with ``FIGURE:``. Table 7 gives
where each is measured. The default set is measured by ``make test`` through
``dv/top/run_top_tests.py``, and ``speed_long`` by the same script with the
argument ``long``.

.. table:: Table 7. Figures

   ==================================  =============  ===============================================
   Figure                              Test           Target
   ==================================  =============  ===============================================
   search_cycles_per_block, T = 1      speed,         At most 280,000 cycles per code per block
   to 64                               speed_long
   detection_agreement                 sweep          At least 99 % of 200 trials at 40 dB-Hz
   peak_to_floor_error_worst           sweep          Within 0.1 dB on every trial
   transform_sqnr_worst, per kind      every test     At least 50 dB
   ==================================  =============  ===============================================

A search is timed from the DESC_PROD write to the write response of its
record, with all of its blocks captured beforehand and none of its spectra
stored, and divided by T.

7. Running the tests
====================

The tests build the testbench once per build under ``build/top_verify`` with
Verilator. Table 8 gives the commands.

.. table:: Table 8. Commands

   ===================================================  ==============================================
   Command                                              Runs
   ===================================================  ==============================================
   ``dv/top/run_top_tests.py``                          The default set
   ``dv/top/run_top_tests.py long``                     The long wideband tests
   ``dv/top/run_top_tests.py sweep --count 200``        The sweep with a given number of trials
   ``dv/top/run_top_tests.py --list``                   The list of tests
   ===================================================  ==============================================

A test listed in ``dv/top/known_issues.txt``, one name and reason per line,
still runs and is reported as KNOWN instead of failing the run.

8. Questions on the specification
=================================

The tests take the following readings where the interface specification
leaves a choice. They are avoided by the stimulus where possible.

* The epoch numbering after a START while stopped at an unaligned epoch, or
  after a front-end reset, is not fixed to a sample. The tests restart only at
  an aligned epoch with no partial block, or use periodic streams.
* The record of a DESC_ERROR job has no defined TAG or START_EPOCH.
* The outcome of a descriptor whose CHIP_ADDR has bits [2:0] set is not given,
  and no test writes one.
* The value of BUILD bits [31:24] is not given. The test requires a nonzero
  value that divides the 21 cells of one offset.
* The reset value of CTRL.ENABLE is not given and is not checked.
* Whether a block may need samples after its own last sample to complete is
  not given. A narrowband block ends inside a snapshot word unless its epoch
  plus one is a multiple of 4, so the front-end model plays half a block more
  after every one-shot capture, as a real front end would.
* CAP_BLOCKS has seven bits, so a one-shot capture takes at most 127 blocks,
  not D - 1 = 255, in the narrowband build.
* Inputs that follow the front-end format cannot make a transform clip when
  every pass is scaled by its growth bound. If no data transform clips in
  ``clip_reuse``, the test fails, because the reuse of a clipped spectrum is
  then not exercised.
* Constant input gives a nonzero grid, so its record has no ZERO_POWER flag.
  Only all-zero wideband input gives ZERO_POWER, because narrowband samples
  are never zero.

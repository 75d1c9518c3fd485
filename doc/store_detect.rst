=============================
Spectrum store and detect
=============================

1. Design
=========

The spectrum store keeps the data spectra and the code spectrum between
transforms and feeds the correlation transforms. It writes the output beats of
a code or data transform into its banks. For a correlation transform it reads
one stored spectrum, shifted by the cell's bin offset, and streams its
conjugate times the code spectrum into the transform at one beat per clock.

Detect takes the output beats of every correlation transform. It forms the
power of each point, accumulates the blocks of a cell in its accumulator, and
on the cell's last block passes the final values through five sorted lists,
one per lane, and a cell sum. From the lists it finds the cell's peak and
exact second peak, compares the peak with the best of the job and adds the
cell sum to the floor. At the end of the job it gives the result in record
format.

Both units are built for the narrowband and the wideband build by the
parameter ``WIDEBAND``, and for a reduced transform size by ``R5_DIGITS``
(N = N1 x 5^R5_DIGITS). In the text, N is the transform size and N/5 the
number of beats of a transform.

2. Spectrum store
=================

2.1 Storage
-----------

Table 1 lists the RAMs. Every RAM is a single-port aq_ram_sp. A stored value
is a 16-bit I and a 16-bit Q in one 32-bit word (I in the upper half). The
slot address is the slot number above the index, so a slot takes
2^ceil(log2(N/5)) words. In both shipped builds the slot banks need eight
2,048-word macros either way.

.. table:: Table 1. Spectrum store RAMs

   ==============  =====  ======================  ==================================
   RAM             Count  Words                   Contents
   ==============  =====  ======================  ==================================
   Slot bank j     5      S x 2^ceil(log2 N/5)    X[a + j N/5] of slot s at {s, a}
   Code bank j     5      N/5                     C[a + j N/5] at a
   ==============  =====  ======================  ==================================

Each slot and the code spectrum also have a signed 8-bit exponent and a
sticky saturation bit in registers, and each slot has 21 pair tops of 5 bits
(section 2.4). All of them are 0 after reset.

2.2 Writing a spectrum
----------------------

``cmd.arm`` is given in the cycle of the transform start, with ``arm_code``
or ``arm_slot``. The next N/5 beats on ``wr_lane`` are written, lane j into
bank j at the beat's index, in any index order. Each 20-bit component v is
stored as round(v / 16) with round half to even. Only the largest positive
values can round to 2^15, and they are clipped to 2^15 - 1.

A component clips from v = 2^19 - 8 = 524,280 upwards, and a transform that
follows the growth bounds of the transform specification never gives such a
value. Its last pass is the radix-5 pass on digit 0, whose inputs are at most
2^b in each part. Each output part is a sum of five such inputs turned by
roots of unity, so it is at most 5 sqrt(2) x 2^b before the pass shift
s = 3 + b - 19. After the shift it is at most 5 sqrt(2) x 2^16 = 463,409.5,
which is about 60,870 below the clip. The kernel's own error is far smaller. The
intermediate rounding of the radix-5 kernel is at most 3 sqrt(2) x 2^-6 +
2 x 2^-8 (about 0.074 LSB of the unshifted result), and
``transform_kernels`` checks every output at every shift code against that
bound plus half an LSB. Even at the largest left shift of 16 the error is
therefore below 5,000 LSB. A clipped write cannot be made from the ports of
the engine, and the saturation bits of the store are tested at its own ports
(section 4).

At ``xf.done`` the exponent out_exp + 4 is stored with the saturation bit,
which is the OR of ``xf.done_sat``, any clip of the conversion and an exponent
above 127 (the exponent is then held at 127). A data spectrum is then scanned
against the code spectrum, and a new code spectrum is followed by a scan of
every slot written since reset.

2.3 Correlation read
--------------------

``cmd.read_start`` with ``read_slot`` and ``read_shift`` k (-10 to +10)
starts a stream of N/5 beats, index m0 = 0, 1, ..., N/5 - 1, one per clock
with no bubble. Lane j of beat m0 carries, with m = m0 + j N/5,

  Y[m] = round(conj(X[(m + k) mod N]) C[m] x 2^(16 - a)),

where a is the pair top of the slot for shift k and the rounding is half to
even. X[(m + k) mod N] is at address (m0 + k) mod N/5 of slot bank
(j + r) mod 5, where r is -1, 0 or +1 depending on whether m0 + k is below
0, in range or at N/5 or above. The five reads of one beat therefore fall in
five distinct banks. The code word of lane j comes from code bank j at
address m0.

The source settings of Table 2 are combinational from ``read_slot`` and
``read_shift``. Each slot holds its settings for the 21 shifts in registers,
which its scan writes (section 2.4), so a read only selects them.

In the engine src_exp stays inside its range. The transforms of nonzero
spectra end within 20 of -15 or -13 (data) and -16 (code), as the transform
specification (section 6) shows, so the stored exponents lie between -31 and
11 for data and between -32 and 8 for the code. With a pair top of 0 to 30,
src_exp lies between -79 and 33. An all-zero wideband block is stored with
exponent -88, and its pair tops are the tops of the code spectrum alone.
The largest code component is at least sqrt(N/2) by Parseval's relation and
at most N, so src_exp lies between -98 and -90, and read_sat stays clear.
The correlations of such a block are zero and end with their exponent held
at -128.

.. table:: Table 2. Correlation source settings

   ==============  =========================================================================
   Output          Value
   ==============  =========================================================================
   src_exp         slot exponent + code exponent + a - 16, held to -128 .. 127
   src_shift       3, because Y is below 2^19 and a radix-5 pass grows it by less than 8
   read_sat        slot saturation OR code saturation OR src_exp out of range
   (other slots)   src_exp 0 and read_sat set for a read_slot of S or above
   ==============  =========================================================================

2.4 Pair tops
-------------

The top t of a bin is the position of the leading one of the larger
magnitude of I and Q, and 0 for a zero bin, so both components are below
2^(t + 1). For shift k, the pair top of a slot is the largest sum
t_X(m + k) + t_C(m) over all m. Each part of conj(X[m + k]) C[m] is then
below 2^(a + 3), which puts Y below 2^19, so the product never clips.

The scaling follows the bins that actually meet in the product. A bound
taken from the largest X and the largest C alone is loose by up to 7 bits
when X has one strong bin, as for a constant block, because that bin then
meets small code bins, and the first pass of the correlation transform then
works on a few bits.

A scan reads the slot from m0 + k = -10 for N/5 + 20 steps, with the same
bank rotation as a read, and the code spectrum 20 steps behind. Each lane
keeps the tops of its last 21 slot bins, so that every code bin meets the 21
slot bins within 10 of it, and the sums are reduced to one maximum per shift.
At its end the scan writes the pair tops of the slot and the settings of
Table 2 for each shift. A scan takes N/5 + 29 clocks, and ``cmd.ready`` is
low from ``xf.done`` until every scan that is due has finished. A new code
spectrum therefore costs up to S scans, which is 16,464 clocks in the
narrowband build and 16,116 in the wideband build.

2.5 Ports and timing
--------------------

Table 3 lists the ports of ``aq_spectrum_store``.

.. table:: Table 3. Ports of aq_spectrum_store

   ========  =======================  =====================================================
   Port      Type                     Use
   ========  =======================  =====================================================
   clk       input logic              Clock
   rst_n     input logic              Synchronous reset, active low
   cmd       aq_store_cmd_if.store    Arming, correlation reads, source settings, ready
   xf        aq_xform_ctl_if.monitor  out_exp, done and done_sat of the transform
   wr_lane   aq_lane_if.sink          Transform output beats
   rd_lane   aq_lane_if.source        Correlation input beats
   ========  =======================  =====================================================

The first ``rd_lane`` beat comes 7 clocks after ``read_start``. Beat 0 is
addressed from the command fields in the start cycle. Every RAM pin is driven
by a register of its own bank. Each part of conj(X) C is formed exactly as one
sum of two 16 x 16-bit products by the shared two-stage multiplier
``aq_mul``, whose operands are the read registers. The scaling and the
rounding take one stage each after it.
``cmd.ready`` is low from ``arm`` until the exponent is stored at
``xf.done``, while scans are due, and from ``read_start`` until the last beat
has left. Reads, writes and scans never overlap, and the bound checker asserts
it together with the range of every scaled product.

3. Detect
=========

3.1 Storage
-----------

Each lane has its own accumulator of 30-bit words in aq_ram_1r1w banks of at
most 1,024 words. Bank g of accumulator slot a holds the indices g x 1024 to
g x 1024 + 1023 of the lane, at the index modulo 1024. A is 7 in the
narrowband build, with one bank of 1,000 words per slot, and 1 in the
wideband build, with banks of 1,024, 1,024, 1,024 and 928 words. On ASAP7 a
bank is at most eight register file macros, and every bank has its own
address, enable and write data registers. Each accumulator slot has one
signed exponent register.

3.2 Power and accumulation
--------------------------

For an output point (I, Q) of a transform with exponent e, the power
I^2 + Q^2 (below 2^40) is rounded half to even to a word p after dropping 15
bits, so p is at most 2^24 and its exponent is 2e + 15. The record powers are
p x 2^(2e + 15), which are the absolute units of the interface specification
when the exponents of the sources are correct.

The first block of a cell writes p with its exponent. A later block compares
its exponent b with the slot's exponent a. When b >= a, the stored word is
rounded after dropping b - a bits and the slot takes exponent b. When b < a,
p is rounded after dropping a - b bits more. All rounding is half to even, and
a drop of 63 bits or more gives 0. The sum is held at 2^30 - 1 and sets the
saturation flag. A sum of 64 blocks of 2^24 just reaches 2^30, so
saturation needs the full-scale corner of the transform in every block.
The block exponent lies between -241 and 269, and detect keeps its exponents
in 12 bits and their differences in 13, so none of them wraps.

A block whose correlation is zero adds nothing to the cell, but its exponent
still takes part in the alignment. Far above the exponents of the other
blocks, it would round their powers to zero. The correlations of an all-zero
wideband block end at -128 (section 2.3). A zero correlation of a nonzero
block has a pair top of at most 15, because a product of two nonzero bins
at the pair top does not round to zero. Its exponent is then at most
E_X + E_C - 61 (narrowband) or E_X + E_C - 77 (wideband), where E_X and E_C
are the stored exponents of its slot and of the code, while a nonzero
correlation of the same cell ends above E_X' + E_C - 33. The data exponents
of two nonzero blocks differ by less than 16 in the narrowband build and 26
in the wideband build, so a zero correlation never lies above a nonzero one
of its cell.

Because there is only one exponent per slot, every stored word of the slot
is realigned during the read-modify-write of the block, before any word is
written with the new exponent. The pipeline is seven stages deep after the
registered beat. The power is one aq_mul with two terms and takes two
stages, its alignment two, the sum and the saturation one each, and the
write-back the last. The bank address and enable registers are loaded from
the arriving beat together with the power operands, so the banks are read in
stage 0 and the stored word meets the power in stage 2. The banks are written
in stage 7, and the next block starts only after ``ctl.ready``, which waits
for the pipeline to drain, so a read never meets a pending write of the block
before. The bound checker asserts this.

3.3 Lane lists and the exact second peak
----------------------------------------

On a cell's last block the final values are not written back. They are
registered once more and enter one systolic list per lane, of K = 2E + 2
entries (10 narrowband, 4 wideband). An entry holds a value and its index.
An arriving value moves one entry per clock, and each entry keeps the better
of its own value and the passing value and hands the other on. Values are
ordered by size, and equal values by the lower index. After the stream the
list holds the K best values of the lane in order.

An entry registers its old value, the last arrival and the outcome of their
compare, and resolves the pair a clock later. The next arrival is compared
with both candidates, and the registered outcome picks the result. The
update loop of an entry therefore holds one compare and two multiplexers,
and register copies of the outcome drive the wide multiplexers.

The union of the five lists contains the cell's peak P and its second peak S,
the best value at a circular distance of more than E from P. P is the best
value of its lane, so it heads that lane's list. S belongs to some lane L.
If S were missing from the list of L, the list would hold K = 2E + 2 values
of L better than S. A lane holds consecutive indices, so at most 2E + 1 of
them lie within E of P, and one of the K values would lie outside the window
and be better than S, which contradicts the choice of S.

3.4 Merge, job best and floor
-----------------------------

The lists are copied to the merge max(K, 5) clocks after the last final
value, when the lists and the cell sum have settled, and the merge runs while
the next transform starts. It takes the cell peak from the
five list heads, scans the lists for the first entry of each lane outside the
window of P, and takes the best of those five as the second peak. Ties go to
the lower index.

The cell peak v with exponent c is normalised to a 30-bit mantissa with its
top bit set and compared with the job best. A nonzero value beats zero, then
the larger exponent, then the larger mantissa, then the lower cell and the
lower index. Zero values are ordered by cell and index only. The best keeps
its cell, index, second peak and exponent.

The cell sum of the N final values is kept in carry-save form while the
values stream, and the two words are added in three parts over three clocks.
The cell sum, with exponent c, is added to the job sum after the smaller
exponent is aligned to the larger with rounding half to even. A zero term
keeps the exponent of the other term.

3.5 Result
----------

``ctl.job_finish`` is given after ``xf.done`` of the last correlation
transform. Detect waits for the last merge and then forms the record fields
of Table 4, which stay valid with ``ctl.result_valid`` until the next
``ctl.job_start``.

.. table:: Table 4. Detect results

   ============  ========================================================================
   Output        Value
   ============  ========================================================================
   power_exp     EXP = c + t - 31 of the best value (t = top bit position), held to -128 .. 127
   peak_mant     v x 2^(c - EXP), bit 31 set
   second_mant   second peak x 2^(c - EXP)
   floor_mant    mean of the 42 N values at EXP, rounded half to even
   peak_index    Index of the best value
   peak_cell     Cell of the best value
   second_index  Index of the second peak in the peak's cell
   detected      floor_mant > 0 and 256 x peak_mant > ratio x floor_mant
   zero_power    Every value is zero: mantissas, power_exp and detected are 0
   saturated     Live sticky flag of the job (section 3.6)
   ============  ========================================================================

The floor is computed from the job sum, cut to its top 24 bits, times the
constant round(2^R / (42 N)) of 18 bits, where R = 17 + ceil(log2(42 N)). The
relative error of the constant and the cut is below 2^-17. This product and
the product of the ratio and the floor mantissa are exact, and each takes two
stages in aq_mul.

When all values are zero the tie rules give peak cell 0, peak index 0 and
second index E + 1. When EXP would be below -128, it is held at -128 and the
mantissas are shifted right with rounding, so the peak loses bit 31. When it
would be above 127, it is held at 127, the mantissas are clipped to
2^32 - 1 and the saturation flag is set. The high case needs a transform
exponent above 57 and the low case one below -56.

A job that is finished before the last block of any cell, as an aborted job
can be, has no values. Its result has ``zero_power`` set and every other
output zero except ``saturated``, so its peak index and second index are
both 0.

3.6 Saturation
--------------

The saturation flag is set by ``xf.done_sat`` of a correlation transform that
detect was given a context for, by an accumulator sum held at 2^30 - 1, and by
a clipped record mantissa. It is cleared by ``ctl.job_start`` and is valid at
any time, so that the record of an aborted job can take it. Detect ignores
``done_sat`` of other transforms.

3.7 Ports and timing
--------------------

Table 5 lists the ports of ``aq_detect``.

.. table:: Table 5. Ports of aq_detect

   =====  =======================  =====================================================
   Port   Type                     Use
   =====  =======================  =====================================================
   clk    input logic              Clock
   rst_n  input logic              Synchronous reset, active low
   ctl    aq_detect_ctl_if.detect  Job control, transform context, results
   xf     aq_xform_ctl_if.monitor  out_exp, done and done_sat of the transform
   lane   aq_lane_if.sink          Transform output beats
   =====  =======================  =====================================================

``ctl.context_valid`` is accepted while ``ctl.ready`` is high, in the cycle of
the transform start. Detect uses the next N/5 beats and ignores beats of
transforms without a context. The block exponent is taken from ``xf.out_exp``
at the first beat. ``ctl.ready`` is low from the context until the pipeline has
drained, and after a last block until the lists are copied to the merge.
``ctl.job_start`` clears the job and drops any work in flight, so a job can be
abandoned at any point.

3.8 Timing at 600 MHz
---------------------

Detect alone, in the narrowband build, meets the 1,666 ps clock after
synthesis on ASAP7 at the slow corner, with a worst setup slack of 418 ps and
no failing endpoint (``make synth SYN_TOP=aq_detect_flat
SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0"``, through the flat-port
shell ``rtl/lint/aq_detect_flat.sv``). Nets are not buffered before
placement, which is why the lanes, banks and lists drive wide loads from
register copies. The wideband detect has been synthesized alone only at the
reduced size 32 x 25, with a worst setup slack of 378 ps (``make synth
SYN_TOP=aq_detect_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=1
R5_DIGITS=2"``), and at full size only within the wideband ``aq_top``
(``make synth SYN_BUILD=wb``). In both runs the worst path goes from the
``xf_out_exp`` port, with the default input delay of 40 % of the cycle, through
the block exponent and gap adders. In ``aq_top`` that port is driven straight
from the exponent register of the transform.

4. Verification
===============

The detect testbench drives the lane, transform and control interfaces and
compares every record field with a model of the scaling of section 3, and the
peak, second peak, floor and detection with a float64 search written from the
interface specification. It runs with ``python3 dv/detect/run_detect_tests.py``,
which builds under ``build/detect`` (``--build-dir`` to move it) and exits
nonzero on any failure. The bound checkers aq_detect_chk and
aq_spectrum_store_chk are compiled in, and the testbench has a cycle watchdog.

Table 6 lists the scenarios at the reduced sizes 8 x 25 and 32 x 25. The full
sizes run a random job, a peak at index N - 1 and a full window.

.. table:: Table 6. Detect scenarios

   ====================================  ====================================================
   Scenario                              Check
   ====================================  ====================================================
   Random grids, 1 to 4 blocks           Float64 search within 10^-3
   Peak at index 0 and N - 1             Second peak at distance E + 1, not E
   Full window around the peak           Second peak is the 2E + 2-th value of its lane
   Ties in a lane, across lanes, cells   Lowest cell, then lowest index
   Tie after normalisation               Lower cell wins at equal power
   All-zero grid                         zero_power, zero mantissas, no detection
   Exponents rising, falling, far apart  Float64 search where the spread is small
   done_sat, other kinds' done_sat       Saturation set, and not set
   64 blocks of full scale               Accumulator saturation
   Exponent held high and low            power_exp 127 with saturation, and -128
   Ratio at the threshold                Detection just below and at the ratio
   Abandoned jobs, back to back          Next job correct
   Finished with no cell                 zero_power, zero outputs and indexes
   Reset in mid-stream                   Ready in the first clock after it, next job correct
   ====================================  ====================================================

Table 7 gives the figures measured by ``dv/detect/run_detect_tests.py`` in the
entries ``detect_nb_200`` (8 x 25), ``detect_wb_800`` (32 x 25),
``detect_nb_5000`` and ``detect_wb_20000`` of ``dv/testlist.txt``. The
errors are the largest relative differences between the record and the
float64 search over the jobs compared.

.. table:: Table 7. Detect figures

   ===============================  =============  =============  ============  ============
   Figure                           8 x 25         32 x 25        5,000         20,000
   ===============================  =============  =============  ============  ============
   Peak relative error              5.4e-6         2.7e-6         6.1e-8        7.6e-8
   Floor relative error             1.7e-6         3.2e-6         1.2e-6        1.2e-6
   Peak-to-floor error (dB)         2.3e-5         1.4e-5         5.1e-6        4.9e-6
   job_finish to result_valid       54 clocks      43 clocks      54 clocks     43 clocks
   xf.done to ctl.ready, at most    18 clocks      13 clocks      18 clocks     13 clocks
   ===============================  =============  =============  ============  ============

The saturation bits of the spectrum store have a testbench of their own,
``dv/store/tb_aq_store_sat.sv``, because a clipped write cannot be made from
the ports of the engine (section 2.2). It drives ``aq_spectrum_store`` at its
ports in the narrowband and the wideband build at the reduced size 25 (8 x 25
and 32 x 25 points), with aq_spectrum_store_chk compiled in and a cycle
watchdog. At every ``read_start`` it compares ``read_sat`` and ``src_exp`` with
a model written from sections 2.2 to 2.4, which rounds and clips every
component, keeps the saturation bit and exponent of every slot and of the code
spectrum, and forms the pair tops from the stored values. Table 8 lists the
writes and reads. The fixed start of the sequence makes every write of the
table in the narrowband build. The test fails unless it also reads clipped
slots, slots cleared by a clean rewrite, clean slots, slots with the code
spectrum saturated and exponents out of range, and in the wideband build slot
numbers of S and above. It runs as ``store_saturation`` in
``dv/testlist.txt`` on two seeds.

.. table:: Table 8. Store saturation scenarios

   ========================================  ==============================================
   Scenario                                  Check
   ========================================  ==============================================
   One component at 524,280 to 524,287       read_sat at every later read of the slot
   Components at 524,279 and -2^19           No saturation
   ``done_sat`` with the write               read_sat at every later read of the slot
   out_exp above 123                         Exponent held at 127, read_sat
   Random out_exp, -128 to 127               src_exp held, read_sat when out of range
   Clean write over a saturated slot         read_sat clear again
   Saturated code spectrum                   read_sat for every slot until a clean one
   ``xf.done`` with ``done_sat``, no write   Nothing changes
   read_slot of S or above (wideband)        read_sat set, src_exp 0
   300 random writes, reads and completions  As above, at random shifts
   ========================================  ==============================================

The same rule is proved by k-induction (SymbiYosys with yices, depth 4) at
8 x 25 and 32 x 25 points, as ``formal_store_saturated`` in
``dv/testlist.txt``. The proof reads the store through the Yosys slang front
end, binds ``dv/formal/store/aq_store_sat_prove.sv`` into it and replaces the
RAMs by ones with free read data, so it holds for any stored values. All
ports are free apart from the rules of Table 9.

.. table:: Table 9. Assumptions of the store saturation proof

   ==============================  ==============================================
   Input                           Rule
   ==============================  ==============================================
   ``arm``, ``read_start``         Only while ``ready``, never together
   ``arm_slot`` of a data write    Below S
   ``read_shift``                  -10 to +10
   ``out_exp`` with ``xf.done``    -40 to +40
   ==============================  ==============================================

With the exponents so limited, no exponent leaves its range, and the proof
asserts that ``read_sat`` at every ``read_start`` of a written slot equals the
saturation bit of the slot's last write OR that of the code spectrum, as given
by a model of section 2.2 that finds clips from the ``wr_lane`` values
themselves. A ``read_slot`` of S or above must give ``read_sat``. Exponents
out of range are left to the testbench. The proof has no cover statement,
so it does not show that a read of a clipped slot is reachable. Such a trace
is more than 100 clocks long, and the testbench reaches those reads.

The other functions of the store are exercised by the top-level tests, and
section 5 gives their figures for the store. Section 3.8 gives the timing of
detect.

5. Spectrum store figures
=========================

Table 10 gives the worst SQNR of the correlation transforms, measured by the
top-level testbench against NumPy on the transform's own input. The limit of
that check is 50 dB. The constant inputs are the cases that need the pair
tops of section 2.4.

.. table:: Table 10. Correlation transform SQNR, worst over the test

   ==================================  ============  ======================
   Test                                SQNR          Test list entry
   ==================================  ============  ======================
   zero_constant (narrowband)          61.6 dB       top_zero_constant
   basic (narrowband)                  76.0 dB       top_basic
   disparate (narrowband)              74.3 dB       top_disparate
   wb_zero_constant (wideband)         55.1 dB       top_wb_zero_constant
   wb_basic (wideband)                 75.4 dB       top_wb_basic
   ==================================  ============  ======================

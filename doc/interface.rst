=====================================
Anticosti-ACQ interface specification
=====================================

1. Design
=========

Anticosti-ACQ searches one millisecond block of front-end samples, or up to
T consecutive blocks, for one spreading code over every code phase and 42
Doppler cells, and writes one result record per job. The host places job
descriptors and chip sequences in system memory, the engine fetches them over
its AXI4 manager port, and the result record goes back over the same port.
Samples arrive on the front-end port in their own clock domain and are
captured into a snapshot ring, from which jobs read their blocks.

The engine is built in one of two builds, selected by the top-level parameter
``WIDEBAND``. Table 1 lists the figures that differ.

.. table:: Table 1. Build figures

   ===============================  ==================  ==================
   Figure                           Narrowband (0)      Wideband (1)
   ===============================  ==================  ==================
   Sample format                    2-bit real low-IF   4-bit I, 4-bit Q
   Sample rate fs                   5 Msps              20 Msps
   Points per block N               5,000               20,000
   Code length L (chips)            1,023               10,230
   Snapshot ring depth D (blocks)   256                 16
   Maximum integration T            64                  15
   Spectrum slots S                 16                  4
   Second-peak exclusion E          4 samples           1 sample
   Chip words per code              16                  160
   ===============================  ==================  ==================

The wideband limit on T follows from the 2.56-Mbit snapshot. It holds 16
wideband blocks, one of which is always the slot being written, so at most
15 blocks are resident.

2. Ports
========

All ports except the front-end port are synchronous to ``clk``. Table 2
lists the ports of ``aq_top``.

.. table:: Table 2. Ports of aq_top

   ==================  =====  =======  ==================================================
   Port                Dir    Width    Function
   ==================  =====  =======  ==================================================
   clk                 in     1        Engine clock, 600 MHz
   rst_n               in     1        Engine reset, active low, synchronous to clk
   fe_clk              in     1        Front-end sample clock (5 or 20 MHz)
   fe_rst_n            in     1        Front-end reset, active low, synchronous to fe_clk
   fe_valid            in     1        A sample is present on fe_data
   fe_data             in     8        Sample (section 3)
   s_axil_*            --     --       AXI4-Lite subordinate, 12-bit address, 32-bit data
   m_axi_*             --     --       AXI4 manager, 32-bit address, 64-bit data, ID 4 bits
   irq                 out    1        Interrupt, active high level
   ==================  =====  =======  ==================================================

``rst_n`` is the ARESETn of both AXI interfaces. The AXI4-Lite port carries
AW, W, B, AR and R channels with ``awprot`` and ``arprot`` (ignored). The
AXI4 manager carries ``id``, ``addr``, ``len``, ``size``, ``burst``,
``lock``, ``cache``, ``prot`` on AW and AR, ``data``, ``strb``, ``last`` on
W, ``id``, ``resp`` on B and ``id``, ``data``, ``resp``, ``last`` on R. The
manager always drives ID 0, ``size`` 3 (8 bytes), ``burst`` INCR, ``lock``
0, ``cache`` 4'b0011 and ``prot`` 0.

3. Front-end sample port
========================

One sample is taken on each rising edge of ``fe_clk`` with ``fe_valid``
high. ``fe_clk`` may have any period of at least four ``clk`` periods. In the
narrowband build ``fe_data[1]`` is the sign (1 = negative) and
``fe_data[0]`` the magnitude (1 = 3), so the sample values are -3, -1, +1
and +3. In the wideband build ``fe_data[3:0]`` is I and ``fe_data[7:4]`` is
Q, each two's complement from -8 to +7. Unused bits are ignored.

Block boundaries are counted in samples from the first sample taken after
capture starts or restarts. Every N consecutive samples form one block.
Sample 0 of a stream is the sample at the third rising edge of ``fe_clk``
after the rising edge of ``clk`` that follows the one at which the register
port accepts the START write (the later of its AW and W handshakes) with
OKAY. When that edge comes before the first edge that takes a sample after a
front-end reset (section 10), sample 0 is the sample at that first edge.

4. Registers
============

Registers are 32 bits wide at the byte offsets of Table 3. Every access is a
full 32-bit word (``wstrb`` is ignored), and address bits [1:0] are ignored.
A read of an unmapped offset returns zero with SLVERR, a write to an unmapped
offset is ignored with SLVERR, and a write to a read-only register is ignored
with OKAY. A CAP_CTRL write with START set can be refused with SLVERR as
section 8.1 describes. Every register other than ID and BUILD reads 0 after
rst_n.

.. table:: Table 3. Register map

   ======  ============  ====  ===========================================================
   Offset  Name          Type  Fields
   ======  ============  ====  ===========================================================
   0x000   ID            RO    0x4151_0100
   0x004   BUILD         RO    [0] WIDEBAND, [15:8] maximum T, [23:16] S, [31:24] cells per set
   0x008   CTRL          RW    [0] ENABLE, [1] RESUME (write 1, reads 0)
   0x00C   STATUS        RO    [0] BUSY, [1] HALTED, [2] CAPTURE_RUNNING, [3] EPOCH_VALID
   0x010   IRQ_STATUS    W1C   Event bits of Table 4
   0x014   IRQ_ENABLE    RW    Enable bits of Table 4
   0x020   DESC_BASE     RW    Descriptor ring base, bits [4:0] read as zero
   0x024   DESC_SIZE     RW    [15:0] descriptor ring entries, 1 to 65,535
   0x028   DESC_PROD     RW    [15:0] producer index, written by the host
   0x02C   DESC_CONS     RO    [15:0] consumer index, kept by the engine
   0x030   RES_BASE      RW    Result ring base, bits [4:0] read as zero
   0x034   RES_SIZE      RW    [15:0] result ring entries, 2 to 65,535
   0x038   RES_CONS      RW    [15:0] consumer index, written by the host
   0x03C   RES_PROD      RO    [15:0] producer index, kept by the engine
   0x040   CAP_CTRL      RW    [1:0] MODE (0 stop, 1 continuous, 2 one-shot), [4] START (write 1, reads 0)
   0x044   CAP_BLOCKS    RW    [7:0] K, blocks of a one-shot capture, 1 to D - 1
   0x048   NEWEST_EPOCH  RO    Epoch of the newest complete block
   0x04C   OLDEST_EPOCH  RO    Epoch of the oldest resident block
   0x050   ABORT         WO    Any write requests an abort, reads 0
   0x054   ABORT_SEQ     RO    Sequence number captured by the last accepted abort
   0x058   JOB_SEQ       RO    Sequence number of the last job taken
   ======  ============  ====  ===========================================================

Table 4 lists the bits of IRQ_STATUS and IRQ_ENABLE. A status bit is set by
its event and cleared by writing 1 to it. When an event and a clearing write
fall in the same clock the bit stays set.

.. table:: Table 4. Interrupt and event bits

   ===  ================  ==================================================================
   Bit  Name              Set when
   ===  ================  ==================================================================
   0    RECORD            A result record has been written and RES_PROD advanced
   1    ERROR             A record write got SLVERR or DECERR and the engine halted
   2    CAPTURE_DONE      A one-shot capture completed its K blocks
   3    CAPTURE_OVERFLOW  The sample FIFO was full and samples were dropped
   4    ABORT_DROPPED     An abort was written while no job could take it
   5    CAPTURE_GAP       Capture restarted after a front-end reset or an overflow
   6    OVERRUN           Capture paused so as not to overwrite a block pinned by a job
   7    ZERO_POWER        A job's whole search grid had zero power
   ===  ================  ==================================================================

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

DESC_BASE, DESC_SIZE, RES_BASE and RES_SIZE can be written only while
CTRL.ENABLE is 0 and STATUS.BUSY is 0. Writes at other times are ignored
with OKAY. BUSY is high while a descriptor is being fetched or a fetched
descriptor's record has not yet been written. Ring indexes run from 0 to
size - 1 and wrap to 0. Writing a ring's base or size keeps its indexes, so a
new size must be larger than both.

5. Descriptors and chip sequences
=================================

A descriptor is 32 bytes, four little-endian 64-bit words, at
DESC_BASE + 32 x index. The engine fetches descriptors while DESC_CONS
differs from DESC_PROD and CTRL.ENABLE is 1. Clearing ENABLE starts no further
fetch, and descriptors already fetched or being fetched still run. DESC_CONS
advances as soon as a descriptor has been read, so the host can reuse the
entry from then on. Table 5 gives the layout.

.. table:: Table 5. Descriptor layout

   ====  =======  ===============================================================
   Word  Bits     Field
   ====  =======  ===============================================================
   0     31:0     START_EPOCH, epoch of the first block
   0     38:32    T, number of blocks, 1 to the build maximum
   0     47:39    Reserved, must be zero
   0     63:48    TAG, copied into the record
   1     31:0     CENTRE_FREQ, carrier frequency word of the search centre
   1     47:32    RATIO, detection threshold, unsigned 8.8
   1     63:48    Reserved, must be zero
   2     31:0     CHIP_ADDR, address of the chip sequence, bits [2:0] must be zero
   2     63:32    Reserved, must be zero
   3     63:0     Reserved, must be zero
   ====  =======  ===============================================================

CENTRE_FREQ is the phase increment per sample of the carrier to remove, so
that a carrier at f Hz is removed by round(f x 2^32 / fs) modulo 2^32. In the
narrowband build it includes the intermediate frequency.

A chip sequence occupies 16 (narrowband) or 160 (wideband) 64-bit words at
CHIP_ADDR. Chip i is bit i mod 64 of word floor(i / 64), and a bit value of 0
stands for +1 and 1 for -1. Bits past chip L - 1 are ignored.

6. Search
=========

6.1 Doppler cells
-----------------

Cell c, from 0 to 41, is the Doppler frequency -10,250 + 500 c Hz from the
search centre. Even cells are searched on the spectrum wiped off at -250 Hz
and odd cells on the spectrum wiped off at +250 Hz, with the offset word
F_off = round(250 x 2^32 / fs), which is 214,748 narrowband and 53,687
wideband. Cell c is then the circular shift of that spectrum by
k_c = floor(c / 2) - 10 bins, one bin being 1 kHz.

6.2 Correlation power
---------------------

For block b (epoch START_EPOCH + b) and sample n from 0 to N - 1 of the
block, let s_b[n] be the sample (real in narrowband, I + jQ in wideband) and ::

  x_b[n] = s_b[n] exp(-j 2 pi ((CENTRE_FREQ + F_off) n mod 2^32) / 2^32),

with F_off negative for even cells. The code replica is
c[n] = chip[floor(n R / 2^32) mod L] as +1 or -1, with the code rate word
R = round(L / N x 2^32), which is 878,750,309 narrowband and 2,196,875,772
wideband. With X_b and C the N-point DFTs of x_b and c, the power of cell c
at code phase tau is ::

  P_c[tau] = sum over b of | sum over m of conj(X_b[(m + k_c) mod N]) C[m] exp(-j 2 pi m tau / N) |^2,

which equals N^2 times the squared magnitude of the circular correlation of
the Doppler-wiped block with the code at lag tau. A satellite whose code
starts tau samples after the block start peaks at index tau. Record powers
are in these units.

The engine computes P with a 1,024-entry carrier table and block floating
point arithmetic, so its values differ from the float64 definition by the
rounding of the table and of the transforms.

6.3 Peak, second peak and floor
-------------------------------

The peak is the largest P_c[tau] over the whole grid of 42 cells and N code
phases. Ties go to the lowest cell, then to the lowest tau. The second peak is
the largest value of the peak's cell whose circular distance from the peak
index is more than E samples. The floor is the mean of all 42 N values. The
detection flag is set when the floor is nonzero and peak > RATIO / 256 x
floor. When every value is zero, the record has the ZERO_POWER flag, no
detection, and zero peak, second peak and floor.

7. Result records
=================

A record is 32 bytes, four little-endian 64-bit words, written at
RES_BASE + 32 x RES_PROD in one four-beat burst. RES_PROD advances after the
write response is OKAY. The engine writes only while the ring is not full,
that is while (RES_PROD + 1) mod RES_SIZE differs from RES_CONS, and waits
otherwise. Table 6 gives the layout.

.. table:: Table 6. Record layout

   ====  =======  ===============================================================
   Word  Bits     Field
   ====  =======  ===============================================================
   0     7:0      STATUS code (Table 7)
   0     15:8     FLAGS: [8] DETECT, [9] SATURATED, [10] ZERO_POWER
   0     31:16    TAG from the descriptor
   0     63:32    SEQ, the job sequence number
   1     31:0     PEAK, mantissa of the peak power
   1     47:32    PEAK_INDEX, code phase tau of the peak
   1     53:48    PEAK_CELL
   1     55:54    Zero
   1     63:56    EXP, signed exponent shared by PEAK, SECOND and FLOOR
   2     31:0     SECOND, mantissa of the second peak
   2     47:32    SECOND_INDEX
   2     63:48    DESC_INDEX, ring index of the descriptor
   3     31:0     FLOOR, mantissa of the floor
   3     63:32    START_EPOCH from the descriptor
   ====  =======  ===============================================================

A power is its mantissa times 2^EXP. A nonzero PEAK has bit 31 set, except
when EXP is held at -128, where the mantissas are shifted right instead. Job
sequence numbers count descriptors in ring order from 0 after reset, one per
descriptor, whatever its outcome.

Table 7 lists the status codes. Only an OK record carries search results.
Every other record has zero in PEAK, PEAK_INDEX, PEAK_CELL, EXP, SECOND,
SECOND_INDEX and FLOOR, and FLAGS zero except SATURATED where Table 7 says.
A DESC_ERROR record also has TAG and START_EPOCH zero.

.. table:: Table 7. Status codes

   ====  ================  ==========================================================
   Code  Name              Cause
   ====  ================  ==========================================================
   0     OK                The search completed
   1     DESC_ERROR        The descriptor read got SLVERR or DECERR
   2     CODE_ERROR        A chip sequence read got SLVERR or DECERR. No search
   3     BAD_DESCRIPTOR    T is 0 or above the build maximum, or a reserved field is set
   4     DATA_UNAVAILABLE  A block is not resident and will not arrive (section 8)
   5     ABORTED           The job was aborted (section 9). SATURATED as seen so far
   ====  ================  ==========================================================

The SATURATED flag is set when any transform of the job clipped, when the
accumulator of any cell saturated, or when the job used a stored spectrum
whose own transform clipped. A saturated value is never reported without it.

Every job yields exactly one record, in submission order, whatever its
outcome. When a record write gets SLVERR or DECERR, RES_PROD does not advance,
and STATUS.HALTED and IRQ_STATUS.ERROR are set. While HALTED no record is
written, and descriptors are still fetched and jobs searched until their
records wait. Writing CTRL.RESUME writes the same record again to the same
entry and record writing continues, so no record is lost or duplicated.

8. Capture and the snapshot
===========================

8.1 Capture modes
-----------------

Writing CAP_CTRL with START set starts capture in the mode given by MODE in
the same write. While the ``clk`` side of the sample FIFO is in reset, the
register port answers such a write with SLVERR and ignores it whole, MODE
included, and software writes it again. After rst_n alone the refusal lasts
until the FIFO's reset handshake ends, at most eight ``fe_clk`` periods after
rst_n rises. A front-end reset starts it once the reset reaches the ``clk``
domain, within one ``fe_clk`` period and three ``clk`` periods after fe_rst_n
falls, and ends it at most six ``fe_clk`` periods after fe_rst_n rises. A
CAP_CTRL write without START or with MODE 0 is never refused, and a refused
write holds no other access back. Continuous capture runs until stopped. One-shot capture takes K blocks and
then stops with CAPTURE_DONE, K being the value of CAP_BLOCKS at the START
write. The blocks are counted from the last start or restart
(section 8.4), so the window then holds the K blocks. Writing MODE 0 (stop)
stops capture at once, and the partial block is dropped. A write of MODE 1
or 2 without START changes only the MODE read back. STATUS.CAPTURE_RUNNING
is high from an accepted START write until capture stops.

CAP_BLOCKS holds any value from 0 to 255 in both builds. A one-shot START with
K = 0 clears the window like any START, leaves capture stopped and sets
CAPTURE_DONE at once. A K above D - 1, which only the wideband build allows,
captures K blocks like continuous capture and then stops with CAPTURE_DONE,
and the window then holds the D - 1 newest of them.

8.2 Epochs and residency
------------------------

Blocks are numbered by a 32-bit epoch counter, which is 0 after rst_n and
counts every block boundary of the sample stream while capture runs, also
blocks that are not written because of an overrun. The counter holds the epoch
of the block in progress, and it moves from e to e + 1 at the last sample of
block e. A stop or a front-end reset leaves it at the epoch of the dropped
partial block. A block is complete when its last sample is in the snapshot,
and EPOCH_VALID and NEWEST_EPOCH show it at most one ``fe_clk`` period and
eight ``clk`` periods after the rising edge of ``fe_clk`` that takes that
sample, whatever samples follow.
Capture starts or restarts only at an aligned epoch, a multiple of 4 in the
narrowband build, because a narrowband block is 156.25 snapshot words and the
snapshot has no write mask. The first epoch written after a start or restart
is the restart epoch.

Epoch e is resident when it is complete, not older than the restart epoch,
and one of the D - 1 newest complete blocks. OLDEST_EPOCH and NEWEST_EPOCH
give this window, and STATUS.EPOCH_VALID says whether it holds any block.
NEWEST_EPOCH and OLDEST_EPOCH have no meaning while EPOCH_VALID is 0. The
block after the newest is never resident, because the writer is already
overwriting its slot.

Residency is checked when a job starts. Epoch e is in the future when e is
at or after the counter, and in the past when it is before the counter, by
the sign of their difference modulo 2^32. A job waits for blocks in the
future while capture runs. A job ends with DATA_UNAVAILABLE when one of its
blocks is in the past and not resident when the job starts, or when capture
stops or restarts while the job still waits for a block. Blocks found
resident stay readable for the whole job, because they are pinned
(section 8.3), even if a restart makes them non-resident for later jobs.

8.3 Pinning and overrun
-----------------------

A running job pins its blocks. The writer does not start a block whose
completion would push a pinned block out of the resident window, and if such
a block is already in progress when the job starts, it is abandoned. In both
cases capture pauses, OVERRUN is set, and capture resumes at the next aligned
block boundary after the job ends, as a restart. So a job never reads a block
that changes under it, and a wideband job of 15 blocks completes in
continuous capture.

8.4 Gaps and spectrum reuse
---------------------------

A restart makes every earlier epoch non-resident and invalidates every stored
spectrum for later jobs. The running job goes on with the spectra it has
computed. The causes of a restart are a START write, a front-end reset while
capture runs, a FIFO overflow and the end of an overrun pause. A later job
with the same epochs and CENTRE_FREQ as an earlier one finds the earlier
spectra still stored when no restart came between them, and skips their
transforms. When the job has at most half as many blocks as the store has
slots (8 in the narrowband build, 2 in the wideband build), its spectra of
both offsets stay stored, and a stored spectrum makes its block available to
such a job even after the block has left the snapshot ring. A longer job
transforms every block again for each offset or cell set, so every one of
its blocks must still be resident.

9. Abort
========

A write to ABORT captures the sequence number of the job being searched, into
ABORT_SEQ. That job stops at its next transform boundary and writes an ABORTED
record. An abort written while no job is searching, or after the last
correlation transform of the job has started, is dropped and sets
ABORT_DROPPED. An abort never affects a queued job. The engine takes the next
job once the record of the job before has gone to the record writer, so a
job can be searched, and aborted, while an earlier record waits for ring
space or RESUME.

The write response of ABORT comes two clocks later than that of other
registers, once ABORT_SEQ or the ABORT_DROPPED bit of IRQ_STATUS holds the
outcome, and the register port accepts no other access in between. A read
accepted after the write response therefore sees the outcome.

10. Resets
==========

A rst_n reset returns every register, queue, pointer and counter of the clk
domain to its reset value, stops capture, and resets both sides of the sample
FIFO. No AXI port accepts a transfer while rst_n is low. Because rst_n is
the ARESETn of both AXI interfaces, the interconnect and the register port's
manager reset with it, and no transaction is left half done. Capture stays
stopped until the host starts it again.

A fe_rst_n reset alone drops the partial block and resets both sides of the
sample FIFO, so no stale word crosses. If capture was running, CAPTURE_GAP is
set, and the window cleared, once the reset reaches the clk domain, which can
be before fe_rst_n rises. Capture then restarts after the reset ends. The
restart epoch is the epoch of the dropped partial block when that epoch is
aligned, and the next aligned epoch otherwise. The first sample taken after
the reset is the one at the eighth rising edge of fe_clk, counting the first
edge that samples fe_rst_n high as edge 1, and the samples at the seven edges
before it are dropped. A reset sampled at the edge after a block's last
sample can drop that block too, before it is complete, and the restart then
keeps its epoch. The clk domain, the registers and a running job are
otherwise unaffected, except as section 8 describes.

11. Requests that meet
======================

Table 8 gives the outcome where two requests meet on one resource.

.. table:: Table 8. Concurrent requests

   ==========================================  ============================================================
   Requests                                    Outcome
   ==========================================  ============================================================
   AXI4-Lite read and write in the same clock  The write is performed first and the read returns the new value
   IRQ event and W1C clear of the same bit     The bit stays set
   Abort and the start of a job's last         The abort is dropped if the last correlation transform has
   correlation transform                       started in or before the clock of the write
   Abort while the record of the job is        Dropped, ABORT_DROPPED set
   being written
   DESC_PROD write while a fetch is under way  The fetch sees the old or the new value, either is safe
   RES_CONS write while the ring is full       The waiting record is written once space is seen
   Ring base or size write while enabled       Ignored
   Capture START while capture runs            Restart at the next aligned block, earlier epochs dropped
   Capture START while the clk side of the     Ignored with SLVERR until that side leaves reset
   sample FIFO is in reset                     (section 8.1)
   Capture START and the start of a front-end  A front-end reset while capture runs, with CAPTURE_GAP
   reset                                       (section 10)
   ==========================================  ============================================================

12. AXI4 manager rules
======================

The manager uses one ID, bursts of at most 16 beats of 8 bytes that never
cross a 4 KB boundary, and up to four outstanding reads. Descriptors are
read in one four-beat burst each. Up to two fetched descriptors wait behind
the job that the engine holds. Chips are fetched into a buffer of two codes,
so the next job's chips are fetched while the current job runs, and a buffer
is refilled only after its job's code transform has read it. Writes carry all
strobes.

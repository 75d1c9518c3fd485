==========================
Capture and replica units
==========================

1. Design
=========

``aq_capture`` takes front-end samples in the ``fe_clk`` domain, packs them
into 64-bit words and passes the words through ``aq_async_fifo`` into the
``clk`` domain, where a writer places them in a ring of D blocks in the
40,000 x 64 single-port snapshot RAM. The writer numbers blocks with the
epoch counter, keeps the residency window and honours the pin of the running
job. The same RAM serves reads for the replica through the snapshot read
port.

``aq_replica`` is the source of the code and data transforms. It runs five
lanes, one per fifth of the block, and sends one lane beat per clock. Code
lanes resample the chip sequence with a code NCO. Data lanes read the block
from the snapshot and remove the carrier with a carrier NCO and a cosine and
sine table. Both units take the build parameter ``WIDEBAND`` and have no
other parameter.

2. Capture
==========

2.1 Packing
-----------

The packer shifts samples into a word in arrival order, so sample n of a word
sits in the bits given by Table 1. A stream is the run of samples from a
start or restart. Its first word carries a start flag, and every word carries
the two-bit stream generation. A word is sent when it is full, and also when
a block of the stream ends inside it. Such a cut word carries a flag and
holds the samples up to the block end in its low bits, and the same word is
sent again once it is full. The packer finds these ends by counting the words
of the stream in groups of four blocks (625 words). A wideband block ends on
a word, so the wideband packer sends no cut word.

.. table:: Table 1. Snapshot word formats

   ==========  ================  ================  ====================================
   Build       Samples per word  Sample n bits     Sample fields
   ==========  ================  ================  ====================================
   Narrowband  32                [2n+1:2n]         [1] sign, [0] magnitude 3
   Wideband    8                 [8n+7:8n]         [3:0] I, [7:4] Q
   ==========  ================  ================  ====================================

The ``clk`` side drives two signals to the packer through ``aq_sync``: the
capture run flag and a Gray-coded generation that steps at every START. A
synchronized Gray value is always one the ``clk`` side has held, so the
packer opens a new stream when the value it sees changes, and the writer
drops every word whose generation differs from its own. Words still in the
FIFO from before a START are discarded that way.

The register file raises ``start`` in the clock after the one in which the
register port accepts the START write with OKAY, and the writer steps the
generation at the end of that clock. The packer sees the new generation at
the third rising edge of ``fe_clk`` after that (two synchronizer stages), and
the sample taken at that edge is sample 0 of the new stream. A testbench that
holds ``fe_valid`` low for four ``fe_clk`` cycles after START therefore knows
that the next sample opens the stream. The packer drops samples while the
sample FIFO is in reset, so the capture shows ``start_ready`` low on its
control interface in that time, and the register port answers a START write
with SLVERR and ignores it until ``start_ready`` rises. After a front-end
reset the stream opens with the first sample taken once the sample FIFO has
left reset, which takes a few clocks of both domains.

When a complete word finds the FIFO full, the word is lost and the next word
opens a new stream with the overflow flag set. The writer reports
CAPTURE_OVERFLOW when that word arrives. The writer takes at most one word
every second clock, so the FIFO fills only if the front-end sample rate
exceeds about four times (wideband) or sixteen times (narrowband) the
``clk`` rate.

2.2 Snapshot layout
-------------------

Epoch e is stored in slot e mod D, and sample n of the epoch at ring sample
position (e mod D) N + n. Table 2 gives the layout.

.. table:: Table 2. Snapshot ring layout

   ==========  ====  ===============  ===============================  ===================
   Build       D     Words per block  First word of slot s             Offset in that word
   ==========  ====  ===============  ===============================  ===================
   Narrowband  256   156.25           156 s + floor(s / 4)             8 (s mod 4) samples
   Wideband    16    2,500            2,500 s                          0
   ==========  ====  ===============  ===============================  ===================

In the narrowband build three of every four block boundaries fall inside a
word. Such a word belongs to the earlier block. It is written when the
block's last sample is in, with zeros above the block end, and that write
completes the block. It is written
again once the next block's first samples are in. Writing it overwrites the
first samples of the next slot, so the block after the newest is never
resident, and the second write keeps the samples of the earlier block.

A stream that starts at an epoch that is not a multiple of 4 has its word
grid offset from the ring's by 8 (e mod 4) samples. The writer rebuilds ring
words from the current and the previous stream word with a fixed shift of 16,
32 or 48 bits, chosen once per stream. It counts the words of each block
(157, 156, 156 and 156 in a narrowband group of four, 2,500 in wideband) to
find block ends, and divides nothing. A cut word does not enter the previous
word register, and the full word sent after it writes the same ring word
again.

Where the block's last ring word takes the block's last samples from the high
part of a stream word, which happens when the block's position in its group
of four is below the stream's start position, that stream word yields the
ring word before the last. The writer then writes the last ring word itself,
from that stream word alone, in the clock that follows, and takes no word
from the FIFO in that clock. Table 3 gives the words that follow a block end
until the next block's first word. Only the last of them is written, over
the block's last ring word.

.. table:: Table 3. Words after a block end, narrowband

   ====================================  =================  ======================================
   Block end                             Word with the end  Words after it
   ====================================  =================  ======================================
   On a stream word                      Full               None
   Inside the low part of a stream word  Cut                The same word, full, written again
   At the top of the high part           Full, then tail    The next word, written over the tail
   Inside the high part                  Cut, then tail     The same word, full, not written, then
                                                            the next word, written over the tail
   ====================================  =================  ======================================

2.3 Epochs and residency
------------------------

The epoch counter is 0 after ``rst_n`` and holds the number of the block in
progress. It steps at every block end of the current stream, whether the
block is written or not. A partial block dropped by a stop or a restart does
not step it, so the next stream starts with the same number.

The writer writes a block only if it has written every earlier block since
the last restart, or if the block is the first aligned block (a multiple of 4
in narrowband, any block in wideband) after a restart. A block is complete
when the ring word that holds its last sample is written for the first time,
from a full or cut stream word or as the tail. The window then becomes [max(R, e - (D - 2)),
e] for the newest complete block e and the restart epoch R.

The window takes in a block in the clock after the decision on its last word,
which is one clock before that word is presented to the RAM. A read cannot
overtake the word, because the write holds the snapshot port in that clock
and the RAM serves its requests in order. Table 4 lists what happens to the
window on each cause.

.. table:: Table 4. Window and event rules

   ===============================  ===========================  ===================================
   Cause                            Window                       Events
   ===============================  ===========================  ===================================
   START (any mode but stop)        Cleared at once              epoch gap
   Stop, or MODE 0 with START       Kept, partial block dropped  none
   One-shot reaches K blocks        Kept                         CAPTURE_DONE
   Front-end reset while running    Cleared                      epoch gap, CAPTURE_GAP
   FIFO overflow while running      Cleared                      epoch gap, CAPTURE_GAP, CAPTURE_OVERFLOW
   Block start refused by the pin   Kept, capture pauses         OVERRUN
   Block in progress loses the pin  Kept, block abandoned        OVERRUN
   Pause ends at an aligned block   Cleared                      epoch gap
   ===============================  ===========================  ===================================

A one-shot capture counts complete blocks from its last restart, so after
CAPTURE_DONE the window holds exactly K blocks, or the D - 1 newest when K is
above D - 1. K and the count have ``CAP_BLOCKS_W`` (8) bits in both builds. A
one-shot START with K = 0 clears the window and stops at once with
CAPTURE_DONE. The four events of ``aq_capture_ctl_if`` are one-clock pulses
and at most one of them is high in any clock. Events raised in the same clock
wait in a pending bit and leave in the order done, overflow, gap, overrun.
The epoch gap (``aq_epoch_if.gap``) is a separate one-clock pulse in the
first clock that shows the cleared window.

2.4 Pinning
-----------

Block w may be started, and a block w in progress may continue, only while
``pin_valid`` is low or ``pin_epoch`` >= w - (D - 2), compared as a signed
32-bit difference. Otherwise capture pauses with OVERRUN. While paused the
epoch counter keeps counting, and at each aligned block start the writer
resumes if the pin allows it. The resume is a restart.

The pin compare is registered. Word decisions use the pin of the previous
clock, so a pin raised in clock t governs every decision from clock t + 1.
The window shown in clock t + 1 already includes every block end decided
without the pin, so a job that checks the window in clock t + 1 or later and
finds its blocks resident keeps them.

2.5 Snapshot read port
----------------------

A reader holds ``req`` and ``addr`` until ``gnt``. ``gnt`` is high in the
same clock as ``req`` unless the writer uses the port in that clock. At the
front-end rates of the specification the writer takes at most one clock in
240, or two clocks in a row where a narrowband block ends with a tail word. ``rvalid`` and ``rdata`` come exactly four clocks after a granted
clock, a latency that ``aq_pkg`` gives as ``SNAP_READ_LATENCY``. The request
is registered before the RAM, and the RAM wrapper ``aq_ram_sp`` is built with
``READ_LATENCY`` 3 (``SNAP_RAM_LATENCY``), so the read data pass two
registers after the RAM and the port is driven from a register. The other
RAMs of the design, behind ``aq_ram_sp`` with its default ``READ_LATENCY``
of 1 or behind ``aq_ram_1r1w``, return their data one clock after the read.
The ``rd_data`` of ``aq_ram_1r1w`` holds the last word read while no read is
made. A read and a write of the same address in one clock are not allowed in
``aq_ram_1r1w``, because the ASAP7 macros promise no result for them. The
behavioral model returns the old word, and its checker flags the collision.

On ASAP7 the snapshot maps to 20 rows of two 2,048 x 39 macros. In the layout
of the capture partition (``make pnr``) the read path through a multiplexer
over all 20 rows took about 1,250 ps, more than the 1,666 ps cycle leaves
after the macro's clock-to-output time (218 ps) and the later clock of the
spread macros. The multiplexer is therefore split over the two registers,
four rows to a group in the first and the five groups in the second, and each
group has its own copy of the row select. Table 5 gives the stages of a read
granted in clock t.

.. table:: Table 5. Snapshot read stages on ASAP7

   =====  ========================================================================
   Clock  Stage
   =====  ========================================================================
   t      ``gnt`` high, address and enable registered
   t + 1  RAM access
   t + 2  Macro output, row chosen within its group and registered
   t + 3  Group chosen and registered
   t + 4  ``rvalid`` high and ``rdata`` valid
   =====  ========================================================================

The group registers load only on a read, so ``rdata`` holds the last word
read through writes and idle clocks, as in the behavioral model, which
delays its read register by two clocks.

The split removes the macro outputs from the paths to the port, and the
capture passes its layout at 600 MHz with it (Anticosti-ACQ implementation
and sign-off, section 4.6).

2.6 Ports
---------

Table 6 lists the ports of ``aq_capture``.

.. table:: Table 6. Ports of aq_capture

   ========  ==========================  =====  ==============================================
   Port      Type                        Width  Function
   ========  ==========================  =====  ==============================================
   clk       input                       1      Engine clock
   rst_n     input                       1      Engine reset, synchronous, active low
   fe_clk    input                       1      Front-end clock
   fe_rst_n  input                       1      Front-end reset, synchronous to fe_clk
   fe_valid  input                       1      Sample present, fe_clk domain
   fe_data   input                       8      Sample, fe_clk domain
   ctl       aq_capture_ctl_if.capture   n/a    Mode, start, stop, status and events
   epoch     aq_epoch_if.capture         n/a    Window, epoch counter, run flag, gap, pin
   snap      aq_snap_rd_if.server        n/a    Snapshot read port
   ========  ==========================  =====  ==============================================

3. Replica
==========

3.1 Commands and lanes
----------------------

A start with kind XF_CODE or XF_DATA is taken while ``ready`` is high, and
``ready`` falls in the next clock. Starts of other kinds are ignored. After
six clocks of setup the lanes fetch their first words. The first beat of a
code command leaves 21 clocks after the start, and that of a data command 23
clocks after it when no snapshot read is refused, because a snapshot word
takes two clocks longer than a chip word. The beats
carry index 0 to N/5 - 1 in order. A beat leaves in every clock in which all
five lanes hold a word, so bubbles appear only when snapshot reads are
refused for long. ``ready`` rises in the clock after the last beat.

Each lane has a four-word FIFO (``aq_fifo``) and takes a credit when its read
is chosen, so a returning word always finds room. The credit comes back when
the word leaves the FIFO, so the credits bound the words held and in flight
together, whatever the read latency. One request register serves the snapshot
port (data) or the chip buffer (code), and lanes are chosen round robin. The
lane of each read travels down a tag line, which the chip buffer taps two
clocks after its read and the snapshot ``SNAP_LATENCY`` clocks after its
grant. ``SNAP_LATENCY`` is a parameter of ``aq_replica_fetch``, and its
default is ``SNAP_READ_LATENCY``. A word chosen in clock t reaches the head
of its FIFO in clock t + 6 (data) or t + 4 (code). A wideband data command
needs five reads in eight clocks, a narrowband one five in 32, and no lane
uses more than one word in eight clocks, so four credits cover the round
trip. Every lane reads exactly the words it uses, and the last beat drops the
words still held, so the FIFOs are empty between commands. Snapshot reads
stay inside the commanded block.

3.2 Code NCO
------------

Chip i of the chip buffer is bit i mod 64 of word i / 64. The buffer holds
two codes in one ``aq_ram_1r1w``, code b at words b x 16 (narrowband) or
b x 160 (wideband). Lane j starts at sample n0 = j N/5 with chip
floor(n0 R / 2^32) mod L and fraction n0 R mod 2^32, constants of the build.
R is L/N x 2^32 rounded to nearest (878,750,309 narrowband, 2,196,875,772
wideband).

The fraction accumulator runs one sample ahead of the chip counter, and the
carry it produces is registered. The chip counter then steps on a flop and
wraps at L with an increment and a compare. In both builds n R / 2^32 stays
below L for n < N, so the wrap never occurs within a block, but it is kept to
match the definition of the replica. A code lane value is +2^16 for chip bit
0 and -2^16 for bit 1, with zero imaginary part.

3.3 Carrier NCO and table
-------------------------

Each data lane keeps its own 32-bit phase, started at (j N/5) F mod 2^32 plus
2^21 and stepped by F = CENTRE_FREQ + F_off or - F_off per beat. The start
values are formed with shifts and adds (N/5 = 125 N1). Because of the 2^21
start offset, the top 10 phase bits are the table index rounded to nearest.
The phase is held as two 16-bit halves, and the carry out of the low half is
added to the high half one beat later, so no 32-bit add follows the
frequency register. The pending carry is added back to the top 10 bits
before the table lookup, which leaves the index sequence unchanged.

The table has 1,024 entries of round(2^15 cos(2 pi k / 1024)) and
round(2^15 sin(2 pi k / 1024)), clipped to +-32,767. The symmetric clip
makes the table odd-symmetric, so it is held as one quarter wave of 257
values of 15 bits, read through two 256-entry ROMs (``aq_replica_sine``, the
second holding entries 1 to 256). The lane folds the quadrant into the signs
of the sample components. The table is generated by ``scripts/gen_sine.py``.
Compared with a table clipped at the positive end only, it differs at
k = 512 (cosine) and k = 768 (sine), where it holds -32,767 instead of
-32,768.

The index rounding leaves a phase error spread evenly over +-pi/1024, about
1.8 mrad rms, which is about 55 dB below the signal. Amplitude rounding
adds an error more than 40 dB smaller than that.

The wipe-off is (I + jQ)(cos - j sin) = (I cos + Q sin) + j(Q cos - I sin),
with Q = 0 in the narrowband build. Each part is one sum of two products in
the shared two-stage multiplier ``aq_mul``, with the 16-bit table value as
multiplicand and the 5-bit signed sample as multiplier. Its operands are the
registers of the quadrant fold, and its product register drives the lane.
Because the magnitude of I + jQ is at most 8 sqrt(2), both sums are exact in
20 bits. A data beat leaves six clocks after the lanes advance.

3.4 Scaling
-----------

``src_exp`` and ``src_shift`` are decoded from ``cmd.kind`` alone. A true
lane value is the lane value times 2^src_exp. The first radix-5 pass forms a
5-point DFT of five lane values and turns outputs by twiddles. Its output
magnitude is therefore at most five times the largest input magnitude, and
no component exceeds the magnitude. Table 7 gives the constants and the
resulting bound, which must stay below 2^19 - 1 = 524,287.

.. table:: Table 7. Source scaling

   ==================  ==========================  =======  =========  ===================
   Kind                Largest lane magnitude      src_exp  src_shift  First-pass bound
   ==================  ==========================  =======  =========  ===================
   CODE                2^16                        -16      0          327,680
   DATA, narrowband    3 x 32,768.6 = 98,306       -15      0          491,529
   DATA, wideband      8 sqrt(2) x 32,768.6        -15      2          463,418
   ==================  ==========================  =======  =========  ===================

The largest radius of the table is 32,768.6. The bound uses magnitudes rather than the per-component growth
of 8, which would cost the narrowband data transform one bit for no gain.
The margin of at least 6% covers the rounding inside the first pass.

3.5 Ports
---------

Table 8 lists the ports of ``aq_replica``. The lane interface must be built
with INDEX_W = $clog2(N/5), which is 10 narrowband and 12 wideband.

.. table:: Table 8. Ports of aq_replica

   =======  =========================  =====  ================================================
   Port     Type                       Width  Function
   =======  =========================  =====  ================================================
   clk      input                      1      Engine clock
   rst_n    input                      1      Engine reset, synchronous, active low
   cmd      aq_replica_cmd_if.replica  n/a    Start, kind, epoch, offset, centre, buffer, scaling
   snap     aq_snap_rd_if.reader       n/a    Snapshot reads, to aq_capture
   chip_wr  aq_chip_wr_if.store        n/a    Chip buffer writes from the host
   lane     aq_lane_if.source          n/a    Lane beats to the transform
   =======  =========================  =====  ================================================

4. Assertions
=============

The bound checkers ``aq_capture_chk``, ``aq_replica_chk`` and
``aq_replica_fetch_chk`` carry their own ``bind`` statements and are for
simulation only. Table 9 lists what they check.

.. table:: Table 9. Checker properties

   ====================  ==============================================================
   Checker               Properties
   ====================  ==============================================================
   aq_capture_chk        Window span at most D - 2, opens on one block, ends step by at
                         most one, idle while stopped. No RAM write into the slot of a
                         pinned block that was resident, once the pin settled, in the
                         clock the write was decided, and such a block never leaves the
                         window except by a restart. A pin on a block not yet captured
                         allows the writes that complete it. The second write of a
                         block's last word goes to the word that completed the newest
                         block and keeps that block's samples, and it is the only write
                         allowed into a pinned block, when that block is the newest. A
                         cut word only in the narrowband build, never as a repeat, and
                         only as a block's last word or the word before its tail. Grant
                         only on request,
                         always when the port is free, never with a write. Read data
                         exactly ``SNAP_READ_LATENCY`` clocks after a grant and at no
                         other time. Addresses below 40,000. Events one-hot and one
                         clock long. A one-shot takes fewer than K blocks into the
                         window while it runs, and exactly K since the last clear when
                         it stops by itself.
   aq_replica_chk        Start only while ready and only for code or data. Beats only
                         while a command runs, indexes 0 to N/5 - 1 in order, all of
                         them before ready. Snapshot reads only for data commands, held
                         until granted, inside the commanded block, and their data only
                         while a data command runs. Chip reads only for code commands
                         and only of the commanded buffer. Lane FIFOs never refuse a
                         word, and nothing is held or in flight while ready.
   aq_replica_fetch_chk  Snapshot data exactly ``SNAP_LATENCY`` clocks after a granted
                         request and at no other time. Every returning word goes to the
                         lane of the oldest read still due, and no more reads are due
                         than the latency of the source. The credits of a lane equal
                         its held words, its words in flight and its waiting request,
                         and never exceed the FIFO depth.
   ====================  ==============================================================

=============================
Anticosti-ACQ design review
=============================

1. Findings
===========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it,
recomputed its budgets, and reported faults with their failing cases. A second
review of the plan added cases 14 to 16. Table 1 keeps each finding with its
severity, the fix now in the design, and the test or run that covers it. The
state of each covering test is in the README and the verification
documents.

.. table:: Table 1. Review findings

   ===  ====================================================================  ========  ==================================================================  ==========================================
   #    Failing case                                                          Severity  Fix                                                                 Covering test or run
   ===  ====================================================================  ========  ==================================================================  ==========================================
   1    Wideband, continuous capture, T from 5 to 15. Every cell set          high      A running job pins its blocks. Capture does not start a block       ``wb_t15`` in ``top_wb_t15``
        re-reads its T blocks over tens of milliseconds while the 16-block              that would push a pinned block out, sets OVERRUN and resumes
        ring overwrites them, so the job always ends DATA_UNAVAILABLE.                  after the job.
   2    Continuous capture. The epoch just older than the newest D - 1        high      Only the D - 1 newest complete blocks are resident, together with   ``residency``, ``wb_residency``
        blocks counts as resident while its slot is overwritten, and a job              pinning.
        reads spliced samples with an OK record.
   3    A clk-domain reset during a record burst or a chip read. New beats    high      rst_n is the ARESETn of both AXI interfaces, so the interconnect    ``reset_engine``
        complete the old burst, or stale read data is taken as a                        resets with the engine. The interface specification says so.
        descriptor.
   4    Abort written after the last correlation transform of a job has       medium    The abort write captures the sequence number of the job being       ``abort``
        started, or while idle. The abort lands on a queued job, or the                 searched. Otherwise it is dropped with ABORT_DROPPED.
        running job gets two records.
   5    All-zero input gives peak 0 and floor 0, and peak >= ratio x floor    medium    Detection needs floor > 0 and peak > ratio x floor. A zero grid     ``zero_constant``, ``wb_zero_constant``
        reports a detection.                                                            sets ZERO_POWER.
   6    One chip buffer holds one code while two queued jobs prefetch         medium    The chip buffer holds two codes, and a buffer is refilled only      ``back_to_back``
        chips. A later job's chips replace the current job's before its                 after its job's code transform has read it.
        code transform, which then reports OK against the wrong code.
   7    18-bit working data with worst-case scaling gives 66 to 68 dB on      high      20-bit I and Q in the working memory.                               ``transform_sqnr_5000``, ``transform_sqnr_20000``
        full-scale vectors, below the 70 dB target.
   8    A clipped spectrum is reused by a later job through its slot tag,     low       Sticky saturation bit per slot, taken into every job that reads     ``clip_reuse``
        and the later record has no SATURATED flag.                                     the slot.
   9    The reduced size 8 x 5 cannot exist, because the first and last       low       8 x 25 is the smallest size. 8 x 5 is not built.                    ``transform_reduced``, ``formal_transform``
        passes are distinct radix-5 passes.
   10   Up to 64 ms of integration is asked for, but the 2.56-Mbit            medium    Wideband T is limited to 15 by the snapshot size. A larger T gets   ``wb_limits``, ``wb_t15``
        snapshot holds 16 wideband blocks, one of them the write slot.                  BAD_DESCRIPTOR.
   11   The 200-scenario detection sweep costs 50 to 170 million engine       medium    Several codes per snapshot, a faster front-end clock where the      ``top_sweep`` run time
        cycles, against a CI that aims at ten minutes.                                  test is not about the front end, parallel simulations.
   12   Top-K insertion of a 30-bit value against ten entries in one cycle,   low       Systolic top-K insertion, chip carry computed a cycle ahead.        ``make synth`` timing report
        and the code NCO carry followed by the wrap at L, each need about
        1.5 ns of the 1.67 ns period.
   13   A truncated code rate word puts nine wideband samples on the wrong    low       R = L / N x 2^32 rounded to nearest.                                ``basic``, ``wb_basic``, with every code transform checked against NumPy
        chip.
   14   Wideband, continuous capture. A 15-block job pins its blocks and      high      Every restart, whatever its cause, sets a restart epoch, and        ``residency``, ``overrun_restart``
        capture halts, then resumes tens of milliseconds later. A later job             earlier epochs are not resident. Narrowband restarts at a
        integrates across the gap, or epochs that were never written pass               multiple of four.
        the range check, and the record says OK.
   15   Narrowband. A job leaves spectra of epochs 102 and 103 in the         high      Every restart invalidates every slot tag for later jobs. A tag      ``tag_gap``
        slots, a front-end reset follows, and a second job on 102 to 105                hit that remains makes its block available, even after the block
        mixes tag hits from before the gap with new blocks after it.                    has left the snapshot ring.
   16   Wideband, continuous capture, newest epoch 14, a T = 15 job on 0 to   high      When a job pins its blocks, a block in progress whose completion    ``wb_t15`` in ``top_wb_t15``
        14. The pin only stops a block from starting, block 15 completes                would evict one of them is abandoned, as an overrun.
        within a millisecond, and epoch 0 is gone before the second cell
        set reads it.
   ===  ====================================================================  ========  ==================================================================  ==========================================


2. Review of later changes
==========================

Two later changes were reviewed in the same way, from the documents alone:
the snapshot read path with two registers after the macros and a four-clock
read latency, and the held exponent sum of the transform. The reviewers
worked through the read stages, the first beat of a command, the lane
credits at the wideband rate, the address extremes, reads around a write,
resets in mid-read and the speed budget for the first change, and the
exponent fall of zero data, nonzero data near both bounds, zero and nonzero
correlations in one cell, the store and detect ranges and the flag path for
the second. They showed no functional fault. Table 2 keeps the faults they
did show and the two faults that led to the changes. Case 23 came from the
capture layout of case 18, read against the timing reports. Cases 24 and 25
came from a rerun of the capture's clock tree synthesis on the placement of
that layout and from a search of the transform's pass model for the cover
point that no test had hit.

Cases 27 to 29 are faults in the capture and in the sign-off reports, each
found with its failing case at the ports or in a run. Their repair was
reviewed from the specification, the capture notes and the RTL, with a
testbench of the capture and the register file that checked every block
sample by sample. The reviewer worked streams from each position of a
narrowband group across the ring wrap, wideband streams, one-shots that end
at the last sample, pins taken near block ends and between the two writes of
a shared word, stops, STARTs and front-end resets near block ends, and found
no wrong sample, window, pin or pointer. Cases 30 to 33 are the faults that
the review showed. The repair of case 28 then changed from a hold of the
register port to the refusal of a START while the sample FIFO is in reset,
which also repairs case 30. The refusal was reviewed by reading the register
file, the capture's reset path and the specification, without simulation,
and cases 34 and 35 are what that review showed. Case 36 comes from a run
of ``make synth`` and ``make pnr`` from a clean checkout.

.. table:: Table 2. Findings on later changes

   ===  ====================================================================  ========  ==================================================================  ==========================================
   #    Failing case                                                          Severity  Fix                                                                 Covering test or run
   ===  ====================================================================  ========  ==================================================================  ==========================================
   17   Capture layout. The snapshot macros are clocked about 881 ps late     high      Read data registered twice after the macros, the row multiplexer    ``make pnr`` on ``aq_capture_flat``,
        and the 20-row read multiplexer drives ``snap.rdata`` straight into             split over the two registers, read latency 4. The replica fetch     ``ram_asap7``, ``basic``, ``speed``
        the replica's fetch, about 1,250 ps in a 1,666 ps cycle.                        takes the latency from its own parameter.
   18   The closure of case 17 is not shown. A port register clocked at       medium    Port budgets count from a virtual clock at the partition's median   ``make pnr`` on ``aq_capture_flat``
        1,032 ps misses a 1,000 ps output budget however little logic                   insertion delay. The capture layout result is in Anticosti-ACQ
        follows it.                                                                     implementation and sign-off, section 4.6.
   19   Wideband, T = 2, one all-zero block. Its correlations fall to         high      The exponent sum is held at -128 and 127. A hold sets the           ``wb_zero_block``, ``transform_corners``
        exponent -171, which wraps to 85 in eight bits, and detect drops                saturation flag unless the first pass wrote only zeros.
        the other block. The record says ZERO_POWER.
   20   An impulse of value -1 at in_exp -128. Pass 0 writes only -1, its     low       None yet. Code and data transforms are never held, and a nonzero    None (README known issues)
        bit count b is 0 as for zeros, and the transform takes b = 0 as a               correlation input makes pass 0 write a component of 2^12 or more,
        pass of zeros, so a held sum goes unflagged.                                    so the case is not reachable from the ports.
   21   The kernel multipliers of the transform span three pipeline stages    medium    One multiplier, ``aq_mul``, forms every product in two register     ``mul``, ``make synth`` and ``make pnr``
        and a twiddle multiply adds two, the detect power spans four, the               stages. A sum of two products is folded into its carry-save tree,   on the changed partitions
        detect floor and ratio multipliers three, and the replica forms its             the twiddle conjugate is applied at the operand register and the
        products in one stage and adds them after a delay register, where               unit bypass at the product register.
        every multiplier is to span two.
   22   Documents still listed ``wb_zero_block`` as failing and gave the      low       Documents corrected.                                                None
        old exponent ranges for the SATURATED exclusion.
   23   Capture layout with the fix of case 18. The port clock's late         medium    Port budgets count from the clock's arrival at the partition's      ``make pnr`` on ``aq_detect_cell_sum``
        latency comes from the WC tree and its early latency from the BC                median register pin (``-reference_pin``), which OpenSTA takes at    (pass), then the other partitions
        tree, and OpenSTA applies the late value to every late clock at                 each corner. ``snap_req`` gets the budget of a register output.
        both corners. ``snap_req`` to ``snap_gnt`` fails setup by 41.6 ps
        and register outputs fail hold by up to 293.2 ps.
   24   Capture clock tree with the present constraints. The tree clusters    low       The macros are clustered in their pairs for clock tree synthesis    CTS on the capture placement; ``make pnr``
        the snapshot macros in fours across up to 333 um, so the macro                  (``syn/config.mk``). Setup and hold are met after the repair, with  on ``aq_capture_flat`` not yet run
        clock spreads by 377 ps at BC, and the hold repair pays for it on               estimated parasitics, with 3,240 hold buffers instead of 3,812.
        every write path into the macros (856 buffers).
   25   The argument that the 8-point pass never shifts by 0 took the bit     low       None in the RTL. Impulses such as x[0] = (-262145, 0) reach the     ``transform_p8_shift``, ``cover_points``
        length of -2^15 as 16. It is 15 (from ``|x| - 1``), so the point                point in the transform testbench, which ``cover_points`` now
        ``cp_xf_p8_shift_zero`` can be reached.                                         counts at the build's own size.
   26   A read of ABORT_SEQ issued as soon as the ABORT write response        medium    The ABORT write is answered once the sequencer has taken or         ``abort``
        arrives. The register is loaded two clocks after the write, so the              dropped the abort, and the register port accepts no other access
        read returns the old value. It was seen when the shorter pipelines              in between.
        of the two-stage multipliers moved the test's register accesses.
   27   Narrowband, a block that ends inside a snapshot word, with fe_valid   high      The packer sends the word cut at each block end inside a word,      ``capture_end_one_shot``,
        low after its last sample. The block completes only when the                    and again once full. The writer completes the block on the cut      ``capture_end_continuous``,
        shared word is full, so a one-shot never ends and its job waits                 word or on a tail word of its own, and writes the shared word       ``wb_capture_end``
        until DATA_UNAVAILABLE, and a stop soon after the block end drops               again with the next block's first samples.
        the block. Streams from unaligned epochs miss word-aligned block
        ends the same way.
   28   A capture START about 10 clocks after rst_n. The sample FIFO's        high      The register port refuses a START write with SLVERR while the       ``capture_start_reset``,
        reset handshake holds its write side for about eight fe_clk edges,              FIFO's clk side is in reset. The write is ignored whole, and        ``capture_start_reset_fast``,
        and the packer drops samples until then, so the stream opens 4 to 6             software writes it again. When the START comes before the first     ``wb_capture_start_reset``,
        samples late with an OK record and every code phase wrong.                      sample after a front-end reset, that sample is sample 0.            ``capture_start_fe_reset``
   29   The layout and synthesis reports did not compare the clock periods,   medium    Both reports fail unless clk and fe_clk run at the build's          ``make synth`` and ``make pnr`` of
        so a run at a relaxed period passed.                                            sign-off periods, which ``syn/config.mk`` sets apart from the       ``aq_detect_cell_sum`` at 1,666 ps (pass)
                                                                                        overridable ones.                                                   and 2,000 ps (fail)
   30   A START written while fe_rst_n is held low waits, with every access   medium    A START written while the FIFO's clk side is in reset is refused    ``capture_start_fe_reset``,
        after it, until the reset ends and the FIFO's handshake completes,              with SLVERR and ignored, as for case 28, so no access waits on the  ``capture_start_reset``,
        so a front end held in reset, or an fe_clk that stops, holds the                front end. The interface specification states the refusal.          ``capture_start_reset_fast``,
        register port.                                                                                                                                      ``wb_capture_start_reset``
   31   The exemption of the second write of a shared word in                 medium    The exemption needs the pinned block to be the newest, and          ``capture_end_continuous`` on the same
        ``pin_respected`` was keyed on the address alone. A deliberate test             ``rewrite_keeps_block`` checks that the second write goes to the    deliberate test bug (fails)
        bug in a copy that zeroes the previous word of that write changed               word that completed the newest block and keeps that block's bits.
        pinned resident blocks, and no assertion fired.                                 A cut word that arrives as a repeat is flagged.
   32   The clk side of the sample FIFO leaves a front-end reset about three  low       The interface specification makes that first sample sample 0 when   ``capture_start_fe_reset``
        fe_clk edges before the fe_clk side, so a START accepted as soon as             it comes later.
        the clk side leaves the reset has its third edge before the first
        sample that the reset lets through.
   33   A front-end reset sampled at the edge after a block's last sample     low       None in the RTL, because a repair would race the FIFO flush. The    None
        drops the block's cut word, so the block is lost and the restart                interface specification states it.
        keeps its epoch.
   34   A stop written with the START bit set (CAP_CTRL = 0x10) while the     medium    Only a START with a MODE other than 0 is refused. A write without   ``capture_start_fe_reset`` (MODE 0 with
        FIFO's clk side is in reset was refused like a START, so capture                START or with MODE 0 is always taken.                               the START bit during the reset)
        kept running.
   35   No assertion covered the refusal of a START.                          low       ``aq_host_chk`` checks that START reaches the capture only in the   The four START tests, with the checkers
                                                                                        clock after ``start_ready`` was high, that a refused write is       bound
                                                                                        answered SLVERR and changes neither MODE nor START, and that a
                                                                                        write response is held until taken. A cover point counts refused
                                                                                        STARTs.
   36   ``make pnr`` with no variables laid out ``aq_top`` whole,             medium    ``make pnr`` lays out the partitions that together hold the         ``make pnr``, Anticosti-ACQ
        and its 405 RAMs left the macro columns channels of                             logic of every unit, some with hard blocks placed by the            implementation and sign-off,
        -12.0 um, so it stopped at macro placement. The partitions                      column script, and fails unless every partition passes.             section 4.5
        were laid out by commands of their own, so no target failed
        when a unit was missing.
   ===  ====================================================================  ========  ==================================================================  ==========================================

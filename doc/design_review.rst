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
state of each covering test is in the README.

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


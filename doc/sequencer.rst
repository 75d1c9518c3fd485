=========
Sequencer
=========

1. Design
=========

``aq_sequencer`` takes the jobs fetched by the host one at a time, checks
that their blocks are resident, pins them, drives the transform engine
through the search loop and hands exactly one record per job back to the
host, in submission order. It has no RAM. It is built from three modules:
``aq_seq_job`` (intake, residency, pin, abort, records), ``aq_seq_loop``
(loop counters and transform issue) and ``aq_seq_slots`` (spectrum slot
tags and slot assignment).

A job of status OK goes through these steps:

1. The slot tags are cleared if capture has restarted since they were
   last cleared.
2. The blocks that must come from the snapshot are found, and their range
   is checked against the resident window.
3. The oldest of these blocks is pinned, and the job waits until every one
   of them is complete.
4. Detect is started, and the loop issues the code transform, the data
   transforms and the 42 T correlation transforms.
5. Detect is finished, the pin is released and the record is handed over.

A job of any other status gets its record at once, without a search.

2. Ports
========

The ports of ``aq_sequencer`` are listed in Table 1. The build parameter
``WIDEBAND`` (default 0) selects the slot count S, the cells per set A and
the maximum T from ``aq_pkg``.

.. table:: Table 1. Ports of aq_sequencer

   ============  =========================  ==================================================
   Port          Type                       Use
   ============  =========================  ==================================================
   clk           input logic                Engine clock
   rst_n         input logic                Synchronous reset, active low
   job           aq_job_if.sequencer        Jobs from the host, chip buffer release
   rec           aq_record_if.sequencer     Records, abort request and answer, BUSY, JOB_SEQ
   epoch         aq_epoch_if.sequencer      Resident window, epoch counter, restarts, pin
   xf            aq_xform_ctl_if.control    Transform start and completion (out_exp unused)
   replica       aq_replica_cmd_if.control  Code and data transform source
   store         aq_store_cmd_if.control    Slot arming, correlation reads, source scaling
   detect        aq_detect_ctl_if.control   Job start and finish, context, results
   source_kind   output xform_kind_e        Lane multiplexer select in aq_top
   ============  =========================  ==================================================

``job.ready`` is high only while no job is held. ``rec.busy`` is high from
the cycle after a job is taken until its record is taken. ``rec.current_seq``
holds the sequence number of the last job taken.

3. Job outcomes
===============

Table 2 gives the outcome of each kind of job. The chip buffer release is a
one-cycle pulse on ``job.chip_release``. Jobs take buffers in order, so the
host frees its oldest buffer on each pulse.

.. table:: Table 2. Job outcomes

   =============================  ======================  ==================================
   Job                            Record status           Chip buffer release
   =============================  ======================  ==================================
   DESC_ERROR, CODE_ERROR,        Copied from the job     None (the host frees a CODE_ERROR
   BAD_DESCRIPTOR                                         buffer itself)
   OK, search completes           OK                      After the code transform's done
   OK, block unavailable          DATA_UNAVAILABLE        With the record
   OK, abort taken                ABORTED                 After the code transform's done,
                                                          or with the record if it never ran
   =============================  ======================  ==================================

Every record carries TAG, SEQ, DESC_INDEX and START_EPOCH of its job. The
status and flags come from Table 7 of the interface specification, and
section 9 of this document gives the fields of an OK record.

4. Search loop
==============

4.1 Loop order
--------------

The loop runs as follows, with S slots and A cells per set:

.. code-block:: text

   code transform
   for offset o = 0 (-250 Hz), 1 (+250 Hz)
     for set s = 0 .. 21/A - 1              cells c = 2 (A s + i) + o, i = 0 .. A-1
       for group g = 0 .. ceil(T/S) - 1     blocks g S .. min(T, (g+1) S) - 1
         data transforms of the group's blocks whose tag misses, in block order
         for i = 0 .. A-1
           for each block b of the group: correlation transform of cell c, block b

A correlation transform reads slot ``slot(b)`` with ``read_shift`` =
floor(c/2) - 10. Its detect context is ``doppler_cell`` = c, ``acc_slot`` =
i, ``first_block`` = (b = 0) and ``last_block`` = (b = T - 1). Each cell
takes its blocks in ascending order, and every (cell, block) pair is visited
exactly once. A group holds at most S blocks, so a group of T <= S is the
whole job. When 2T <= S both offsets stay in the slots (section 5).

4.2 Transform counts
--------------------

Every job of status OK that completes runs one code transform and 42 T
correlation transforms. Table 3 gives the data transforms of a job whose
spectra are not stored yet. Stored spectra lower the count (section 5).

.. table:: Table 3. Data transforms per job with no stored spectra

   ================  =========================================  =======================
   Range of T        Data transforms                            Examples
   ================  =========================================  =======================
   T <= S            2 T                                        NB T = 1, 8, 9, 16:
                                                                2, 16, 18, 32.
                                                                WB T = 1, 4: 2, 8
   S < T < 2 S       2 (T + (21/A - 1) x 2 (T - S))             NB T = 17: 42.
                                                                WB T = 5: 90
   T >= 2 S          2 x (21/A) x T                             NB T = 40, 64: 240, 384.
                                                                WB T = 9, 15: 378, 630
   ================  =========================================  =======================

For S < T < 2S the later sets of an offset find the first group's blocks
that the short last group did not displace, and refill only the 2 (T - S)
others. From 2S on, every group of a later set has been displaced and is
refilled.

5. Spectrum slots
=================

``aq_seq_slots`` keeps one tag per slot: a valid bit, the epoch, the offset
and the centre frequency word. Tags are registers and are compared in
parallel. A group setup looks up the group's blocks one per cycle. The
centre frequency compare is taken once at the start of a setup, and the
32-bit epoch compare has a pipeline stage of its own. A setup of a group of
G blocks with M misses takes about G + M + 4 cycles and runs while the
previous transform is busy.

A hit reuses its slot. A miss is placed in a slot that the group does not
hit, and when 2T <= S also in a slot that holds no spectrum of the job's
blocks at the other offset. Among the free slots the first one at or after
the slot following the last one written is taken, in round-robin order, so
that a job does not displace the spectra that the previous job left behind.
The tag is written in the cycle after the start of the data transform
that fills the slot, and a group setup waits until the last data transform
of the group before has written its tag, so no spectrum is ever tagged
twice.

A restart (``epoch.gap``) marks the tags for invalidation. They are cleared
when the next job starts, so the job running at the restart keeps every
spectrum it could use when it started and every spectrum it computes. A
later job with the same epochs and CENTRE_FREQ skips the data transforms of
the spectra that are still stored, and a job whose every block has both
spectra stored (possible only when 2T <= S) runs no data transform.

6. Residency and pinning
========================

Only the blocks that need the snapshot are checked. When 2T <= S, a block
whose spectra at both offsets are stored is covered and needs no snapshot,
even if it has left the ring. Otherwise every block of the job needs the
snapshot. The check uses the first needed epoch P, the last needed epoch
Q and the capture's epoch counter C (``epoch.current_epoch``), which is the
epoch of the block in progress. Every block before C is complete or was
skipped, so it is either resident or will never arrive. Epochs compare
modulo 2^32 by the sign of their difference, so a block more than 2^31
epochs after NEWEST_EPOCH counts as older than the window.

Table 4 gives the result of a check. A check takes three cycles.

.. table:: Table 4. Window check

   ===============================================  ============  ===========
   Condition                                        Result        Applies at
   ===============================================  ============  ===========
   EPOCH_VALID and OLDEST <= P and Q <= NEWEST      All resident  Every check
   EPOCH_VALID and P < OLDEST                       Unavailable   Every check
   EPOCH_VALID low and P < C                        Unavailable   First check
   EPOCH_VALID, P < C, NEWEST < Q, NEWEST + 1 < C   Unavailable   First check
   Capture stopped and not all resident             Unavailable   Every check
   Otherwise                                        Wait          Every check
   ===============================================  ============  ===========

The job is checked once before the pin is raised, so a job that needs a
past block that is not resident ends with DATA_UNAVAILABLE without pausing
capture.
This first check samples the window 3 cycles after the job is taken, and
the pin follows 3 cycles later, so a job for the oldest resident block
fails if the window moves within those cycles.
Otherwise ``epoch.pin_epoch`` is set to P and ``epoch.pin_valid`` is raised.
The check is repeated every cycle from 8 cycles after the pin, and the job
starts once all its needed blocks are resident. Capture must honour the pin
and update its window within 6 cycles of the pin being raised. The pin is
held until the loop has finished and is dropped with the record of a job
that ends without a search.

A waiting job ends with DATA_UNAVAILABLE when capture stops before its
blocks are complete, or when a restart has come since the job was taken.
A needed block that passes C unwritten during an overrun pause does not end
it earlier. The job then ends at the restart that closes the pause, so the
next job is taken after that restart and can wait for blocks written after
it. While the window is empty and capture runs, a job that passed its first
check waits. A job whose every block is covered by stored spectra is not
pinned and does not wait.

7. Transform issue
==================

The loop prepares the next transform while the current one runs. At the
current transform's ``xf.done`` the next command is loaded into the
command fields (``source_kind``, the replica fields, the store slot and
shift, the detect context), which change in the following cycle. The start pulses are then raised in
the first cycle in which ``xf.ready`` and the source and sink readies are
all high: ``replica.ready`` and ``store.ready`` for code and data
transforms, ``store.ready`` and ``detect.ready`` for correlation
transforms. The starts of the transform, the source and the sink are
combinational from these readies and fall in one cycle. ``xf.in_shift`` and
``xf.in_exp`` are taken combinationally from the selected source's
``src_shift`` and ``src_exp``. The command fields hold from the start until
the cycle after ``xf.done``.

With every ready high the next start falls in the cycle after
``xf.done``. A group setup and the preparation of the next command run
while a transform is busy, so they add no cycles between transforms of
full size.

8. Abort
========

An abort is taken while the job is being searched, that is from the cycle
after it is taken until its last correlation transform starts. A request
in the start cycle of the last correlation transform is dropped, and so is
one while no job is held, while a job of non-OK status is held, or while its
own record waits. Table 5 lists the cases.

.. table:: Table 5. Abort timing

   ===================================================  ===========================================
   Request falls                                        Outcome
   ===================================================  ===========================================
   During the check or the wait of the job              Taken, ABORTED record at once, no transform
   During the search, before the last correlation       Taken, the transform started in or before
   transform starts                                     that cycle completes, no later start,
                                                        ABORTED record
   In or after the start cycle of the last              Dropped, OK record
   correlation transform
   With no job of status OK being searched              Dropped
   ===================================================  ===========================================

``rec.abort_taken`` with ``rec.abort_seq`` or ``rec.abort_dropped`` is a
one-cycle pulse in the cycle after the request. Once an abort is taken no
transform starts after the cycle of the request. Detect is still finished,
so the ABORTED record carries SATURATED as seen so far, including
accumulator saturation.

9. Records
==========

The record goes out on ``rec.data`` with ``rec.valid`` held until
``rec.ready``. Table 6 gives the source of each field of an OK record.

.. table:: Table 6. Record fields

   ==========  ============================================================
   Field       Source
   ==========  ============================================================
   STATUS      0 (OK)
   DETECT      ``detect.detected``
   SATURATED   Any ``xf.done_sat`` of the job, any ``store.read_sat`` of a
               correlation read, or ``detect.saturated``
   ZERO_POWER  ``detect.zero_power``
   PEAK, EXP   ``detect.peak_mant``, ``detect.power_exp``
   PEAK_INDEX  ``detect.peak_index``
   PEAK_CELL   ``detect.peak_cell``
   SECOND      ``detect.second_mant``, ``detect.second_index``
   FLOOR       ``detect.floor_mant``
   ==========  ============================================================

Records of any other status have zero in these fields except SATURATED,
which an ABORTED record carries as described in section 8.

10. Assertions and proof
========================

``aq_sequencer_chk`` is bound to ``aq_sequencer`` and checks in simulation:
one job held at a time, records in order with SEQ rising by one from 0,
valid slot tags all distinct, every (cell, block) pair read exactly once
per job and all 42 T of them in an OK record, each correlation read from a slot that holds the right
epoch, offset and centre frequency and is not stale after a restart,
starts only with every ready, one transform at a time, data blocks complete
and pinned, the pin held for the search, no start after a taken abort, and
one chip buffer release per OK job.

The job module is proved with SymbiYosys (``dv/formal/sequencer``,
``run_formal.sh``) in the wideband build, with abstract models of the slot
tags, the loop, detect, capture and the host in which every answer comes
within 2 cycles. Task ``prove`` shows by k-induction (depth 24, so for
every length of run) that records leave in submission order, one per job,
with the job's status, that ABORTED records match taken aborts, that each
abort request gets exactly one answer and that an OK job releases its chip
buffer exactly once. Task ``bound`` shows by k-induction (depth 60) that
every job gets its record within 48 cycles. Task ``reach`` covers OK,
ABORTED, DATA_UNAVAILABLE and CODE_ERROR records, a dropped abort and a
third record. The loop and the slot tags are not in the proof, because a
job runs at least 1 + 42 T transforms, far deeper than the solver reaches.
They are checked by the assertions above in simulation only.

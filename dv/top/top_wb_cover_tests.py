#!/usr/bin/env python3
# =============================================================================
# top_wb_cover_tests.py  Wideband top-level tests for the cover points
# =============================================================================

import numpy as np

import top_cover_tests as cover


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def reset_checks(base, host):
    host.read(base.ID, base.ID_VALUE)
    host.read(base.STATUS, 0, 0xF)
    host.read(base.IRQ_STATUS, 0, 0xFF)
    host.read(base.DESC_CONS, 0, base.MASK16)
    host.read(base.RES_PROD, 0, base.MASK16)


def engine_reset(base, host, timeout):
    host.cmd("SPIN", base.STATUS, timeout)
    host.spend(timeout)
    host.segment += 1
    host.reset_state()


def transforms_after_last_code(case):
    kinds = [kind for _, kind, _ in case.transforms.sequence]
    last = len(kinds) - 1 - kinds[::-1].index("code") if "code" in kinds else None
    return None if last is None else kinds[last + 1:]


# -----------------------------------------------------------------------------
# Host side: resets, ring full, aborts, descriptor SLVERR, stored spectra
# -----------------------------------------------------------------------------
def test_wb_host_cover(base, ctx):
    scenario = base.scenario
    model = base.model
    name = "wb_host_cover"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, True, fe_half_ps=cover.FE_FILL_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    depth = build.ring_blocks
    quick = 20000

    # Register read and write valid as rst_n rises
    enables = base.IRQ_ABORT_DROPPED | base.IRQ_OVERRUN
    host.setup(desc_size=4, res_size=4)
    spare = host.code(3)
    host.submit(host.descriptor(0, 0, spare), label="T = 0 before the first reset")
    host.wait_records(quick)
    cover.register_request_at_reset(base, host, enables)

    # Reset in the descriptor read burst, with slow memory on every channel
    host.setup(irq_enable=enables)
    host.cmd("LAT", 100, 300, 100, 300)
    host.cmd("BP", 300, 800, 300, 800, 300)
    host.submit(host.descriptor(0, 0, spare), label="cut by reset in a read burst",
                lost_ok=True)
    host.cmd("RSTBEAT", 0, 2, 20, quick)
    engine_reset(base, host, quick)
    reset_checks(base, host)
    host.cmd("LAT", 2, 2, 2, 2)
    host.cmd("BP", 0, 0, 0, 0, 0)

    # A ring of two entries holds one record, so the engine waits for RES_CONS.
    # AWREADY is low on most clocks from here, so that one of the few record
    # writes meets it.
    host.cmd("BP", 0, 0, 900, 0, 0)
    host.setup(res_size=2)
    host.submit([host.descriptor(0, 0, spare) for _ in range(3)],
                label=["ring first", "ring second", "ring third"])
    host.poll(base.RES_PROD, 1, base.MASK16, quick)
    host.wait(5000)
    host.read(base.RES_PROD, 1, base.MASK16)
    host.consume(1)
    host.poll(base.RES_PROD, 0, base.MASK16, quick)
    host.wait(5000)
    host.read(base.RES_PROD, 0, base.MASK16)
    host.consume(1)
    host.poll(base.RES_PROD, 1, base.MASK16, quick)
    host.read(base.STATUS, 0, base.BUSY)
    host.consume(1)

    # Reset in the record write burst
    host.cmd("BP", 0, 0, 900, 950, 0)
    host.submit(host.descriptor(0, 0, spare), label="cut by reset in the record write",
                lost_ok=True)
    host.cmd("RSTBEAT", 1, 1, 20, quick)
    engine_reset(base, host, quick)
    reset_checks(base, host)
    host.cmd("BP", 0, 0, 0, 0, 0)

    # Stream with a code at phase N - 1, and the three basic satellites
    corner = scenario.Satellite(5, n - 1.0, 1700.0, 50.0, 0.4, data=False,
                                code_doppler=False)
    sats = [corner] + base.satellites_basic(build, cn0=47.0)
    played = depth + 2
    values = scenario.stream(build, sats, played + 1, seed=281)
    host.setup(desc_size=8)
    codes = {sat.prn: host.code(sat.prn) for sat in sats}
    file = host.add_samples(values)
    host.start_capture(base.CAP_CONTINUOUS)
    aborts = cover.Aborts(base, host)

    # Half of block 0 arrives, so a job on block 1 waits
    host.fe_wait(host.play(file, 0, n // 2))
    waiting = host.submit(host.descriptor(1, 1, codes[11]), status=model.ABORTED,
                          label="aborted while waiting for its block")[0]
    host.wait(quick)
    host.read(base.STATUS, base.BUSY, base.BUSY)
    host.read(base.RES_PROD, 0, base.MASK16)
    aborts.write("waiting for its block", "taken", waiting)
    host.wait_records(quick)

    # Aborts in a code and a data transform, a descriptor SLVERR, then T = 2,
    # whose one group of S/2 blocks keeps both offsets in the slots
    host.fe_wait(host.play(file, n // 2, 2 * n - n // 2 + n // 3))
    host.read(base.NEWEST_EPOCH, 1)
    host.map_epochs(0, values[:played * n])
    bad = base.DESC_RING + 32 * ((host.desc_prod + 2) % host.desc_size)
    host.cmd("ERR", 0, bad, bad + 32, 0, base.SLVERR, 0xFFFFFFFF)
    host.cmd("XFMARK")
    jobs = host.submit([host.descriptor(0, 1, codes[11]), host.descriptor(1, 1, codes[19]),
                        host.descriptor(0, 1, codes[3]), host.descriptor(0, 2, codes[3])],
                       status=[model.ABORTED, model.ABORTED, model.DESC_ERROR, None],
                       label=["aborted in the code transform", "aborted in a data transform",
                              "descriptor SLVERR", "T = 2 after two aborts and a SLVERR"])
    host.cmd("WAITXF", 1, base.job_budget(build))
    aborts.write("code transform", "taken", jobs[0])
    host.cmd("XFMARK")
    host.cmd("WAITXF", 2, base.job_budget(build))
    aborts.write("data transform", "taken", jobs[1])
    host.wait_records(base.job_budget(build, 3))

    # The ring moves on until epoch 0 is no longer resident
    host.fe_wait(host.play(file, 2 * n + n // 3, played * n - 2 * n))
    host.read(base.OLDEST_EPOCH, played - 1 - (depth - 2))
    host.write(base.CAP_CTRL, base.CAP_STOP)

    # Epoch 0 from its stored spectra under backpressure, with aborts after
    # the last done and inside the record write
    host.cmd("LAT", 2, 2, cover.SLOW_WRITE, cover.SLOW_WRITE)
    host.cmd("BP", 600, 0, 600, 700, 0)
    host.cmd("WATCH", base.RESULT_RING, base.RESULT_RING + 32 * 64)
    host.cmd("XFMARK")
    reuse = host.submit(host.descriptor(0, 1, codes[5]),
                        label="epoch 0 from its stored spectra, peak at N - 1")[0]
    host.cmd("WAITXFDONE", 1 + model.CELLS, base.job_budget(build))
    late = []
    for gap in (0, 0, 4, 12, 40, 120, 200):
        if gap:
            host.wait(gap)
        late.append(len(host.lines))
        host.abort()
    host.cmd("WAITAW", 1, base.job_budget(build))
    for _ in range(2):
        late.append(len(host.lines))
        host.abort()
    host.wait_records()
    host.log_read(base.ABORT_SEQ)
    host.read(base.IRQ_STATUS, base.IRQ_ABORT_DROPPED, base.IRQ_ABORT_DROPPED)
    host.write(base.IRQ_STATUS, base.IRQ_ABORT_DROPPED)
    host.cmd("LAT", 2, 2, 2, 2)
    host.cmd("BP", 0, 0, 0, 0, 0)
    host.submit(host.descriptor(0, 1, codes[5], centre=scenario.centre_word(build, 1000.0)),
                status=model.DATA_UNAVAILABLE, label="epoch 0 at another centre")
    host.wait_records(quick)

    # Run and check
    case.run(outcome)
    if case.log is None:
        return outcome
    if len(case.log.reset_cycles()) != 3:
        outcome.fail("expected three engine resets, saw %d" % len(case.log.reset_cycles()))
    if not aborts.resolve(case, outcome):
        return outcome
    case.check_records(outcome)
    cover.check_in_transform(case, outcome, aborts.entries[1], "code")
    cover.check_in_transform(case, outcome, aborts.entries[2], "data")
    cover.check_late_aborts(base, case, outcome, late, reuse.seq, jobs[1].seq)

    # No record went into the full ring
    segments = case.segment_writes()
    ring = [w for w in segments[2] if w.resp == base.OKAY] if len(segments) > 2 else []
    consumes = [c for c, op in base.command_cycles(case, "WR") if op == base.RES_CONS]
    if len(ring) < 3 or len(consumes) < 2:
        outcome.fail("ring full: %d records and %d RES_CONS writes logged" % (len(ring),
                                                                            len(consumes)))
    elif ring[1].cycle < consumes[0] or ring[2].cycle < consumes[1]:
        outcome.fail("a record was written into a full ring")

    # The reused job runs on stored spectra alone, and its peak is at N - 1
    after = transforms_after_last_code(case) if case.transforms is not None else None
    if after is None:
        outcome.fail("no code transform of the reused job in the transform report")
    else:
        data = after.count("data")
        correlations = after.count("correlation")
        outcome.figure("data_transforms wb T=1 %d (schedule 0), epoch 0 after it left the "
                       "ring" % data)
        if data or correlations != model.CELLS:
            outcome.fail("job on epoch 0 after it left the ring ran %d data and %d correlation "
                         "transforms, expected 0 and %d" % (data, correlations, model.CELLS))
    result = reuse.result
    if result is None:
        outcome.fail("no model result for '%s'" % reuse.label)
    else:
        if result.peak_index != n - 1:
            outcome.fail("scenario: model peak of '%s' at index %d, not %d" % (
                reuse.label, result.peak_index, n - 1))
        outcome.note("%s: model cell %d index %d" % (reuse.label, result.peak_cell,
                                                     result.peak_index))
    return outcome


# -----------------------------------------------------------------------------
# Capture side: fe_rst_n in each mode with a job running, mode changes, gap
# -----------------------------------------------------------------------------
def test_wb_capture_cover(base, ctx):
    scenario = base.scenario
    model = base.model
    name = "wb_capture_cover"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, True, fe_half_ps=cover.FE_FOUR_CLK_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    values, intermediate = base.periodic_values(build, 291, 6)
    centre = scenario.centre_word(build, intermediate=intermediate)
    host.setup(irq_enable=base.IRQ_CAPTURE_GAP)
    code = host.code(14)
    file = host.add_samples(values)
    window = base.CAPTURE_RUNNING | base.EPOCH_VALID
    step = n + n // 3

    def gap_seen():
        host.read(base.IRQ_STATUS, base.IRQ_CAPTURE_GAP, base.IRQ_CAPTURE_GAP)
        host.cmd("IRQ", 1)
        host.write(base.IRQ_STATUS, base.IRQ_CAPTURE_GAP)
        host.cmd("IRQ", 0)

    # Continuous capture, a job on epoch 0 while epoch 1 is captured
    host.start_capture(base.CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, step))
    host.read(base.NEWEST_EPOCH, 0)
    host.epochs[0] = values[:n]
    host.cmd("XFMARK")
    running = host.submit(host.descriptor(0, 1, code, centre=centre),
                          label="fe_rst_n in each capture mode")[0]
    host.cmd("WAITXF", 4, base.job_budget(build))

    # Continuous: junk offered up to and at the edge that samples fe_rst_n high
    host.cmd("FERSTFIRST", 24, 2, file, 6)
    host.fe_wait(host.play(file, 0, step))
    gap_seen()
    host.read(base.STATUS, window, window)

    # Continuous to one-shot, then fe_rst_n in one-shot
    host.start_capture(base.CAP_ONE_SHOT, 4)
    host.read(base.STATUS, base.CAPTURE_RUNNING, base.CAPTURE_RUNNING)
    host.fe_wait(host.play(file, 0, step))
    host.cmd("FERST", 24, 2)
    host.fe_wait(host.play(file, 0, step))
    gap_seen()

    # One-shot to continuous, then continuous to stop
    host.start_capture(base.CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, step))
    host.read(base.STATUS, window, window)
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.log_read(base.OLDEST_EPOCH)
    host.log_read(base.NEWEST_EPOCH)

    # fe_rst_n while stopped: no gap, the window stays
    host.cmd("FERST", 24, 2)
    host.fe_wait(host.play(file, 0, n // 2))
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.log_read(base.OLDEST_EPOCH)
    host.log_read(base.NEWEST_EPOCH)
    host.wait_records(base.job_budget(build))

    # Four blocks from a new start. Each front-end reset may restart at the
    # partial epoch or the one after it, and epoch 8 is complete either way.
    host.start_capture(base.CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.log_read(base.OLDEST_EPOCH)
    host.log_read(base.NEWEST_EPOCH)
    host.epochs[8] = values[:n]
    host.submit([host.descriptor(0, 1, code, centre=centre),
                 host.descriptor(8, 1, code, centre=centre)],
                status=[model.DATA_UNAVAILABLE, None],
                label=["same centre across the gaps", "epoch after the gaps"])
    host.wait_records(base.job_budget(build, 2))
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW
              | base.IRQ_OVERRUN)

    # Run and check
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    # Every front-end reset fell while the first job was being searched
    started = case.log.xf_progress[0][0] if case.log.xf_progress else None
    ended = case.record_cycle(running)
    resets = [c for c, level in case.log.fe_resets if level == 0]
    if started is None or ended is None:
        outcome.fail("the first job's search or record was not logged")
    elif len(resets) != 3:
        outcome.fail("%d front-end resets logged, 3 issued" % len(resets))
    else:
        outside = [c for c in resets if not started < c < ended]
        outcome.note("front-end resets at %s, job searched from %d to its record at %d" % (
            resets, started, ended))
        if outside:
            outcome.fail("front-end resets at %s outside the job's search" % outside)

    # The stopped reset keeps the window, and the last start holds epoch 8
    oldest = case.log.read_values(base.OLDEST_EPOCH)
    newest = case.log.read_values(base.NEWEST_EPOCH)
    if len(oldest) != 3 or len(newest) != 3:
        outcome.fail("window registers not read three times")
        return outcome
    outcome.note("window %d to %d after the stop, %d to %d after the stopped reset, %d to %d "
                 "after the last start" % (oldest[0], newest[0], oldest[1], newest[1],
                                           oldest[2], newest[2]))
    if (oldest[1], newest[1]) != (oldest[0], newest[0]):
        outcome.fail("a front-end reset while stopped moved the window")
    if not oldest[2] <= 8 <= newest[2]:
        outcome.fail("epoch 8 outside the window %d to %d" % (oldest[2], newest[2]))
    return outcome


# -----------------------------------------------------------------------------
# An all-zero block in a job of two blocks
# -----------------------------------------------------------------------------
def test_wb_zero_block(base, ctx):
    scenario = base.scenario
    model = base.model
    name = "wb_zero_block"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, True)
    host = case.host
    build = case.build

    # The correlations of an all-zero block have no value, so the record must
    # equal the search of the other block alone
    sats = base.satellites_basic(build, cn0=50.0)
    signal = scenario.stream(build, sats, 1, seed=11)
    zero = scenario.constant_stream(build, 0, 1)
    host.setup()
    code = host.code(sats[0].prn)
    host.one_shot(np.concatenate([zero, signal]))
    host.submit(host.descriptor(0, 2, code), label="all-zero block, then three satellites")
    host.wait_records(base.job_budget(build, 2))
    case.run(outcome)
    if case.log is None:
        return outcome

    # The job's model must be the search of the second block alone
    job = host.jobs[0]
    if job.blocks is None or np.any(job.blocks[0]) or not np.any(job.blocks[1]):
        outcome.fail("the job does not hold an all-zero block and a nonzero block")
    else:
        alone = model.search(job.blocks[1:], scenario.code_bits(job.prn, build),
                             job.desc.centre_freq, job.desc.ratio, build, keep_grid=False)
        whole = job.result
        same = ((whole.peak_cell, whole.peak_index, whole.second_index, whole.zero_power) ==
                (alone.peak_cell, alone.peak_index, alone.second_index, alone.zero_power) and
                np.isclose(whole.peak, alone.peak, rtol=1e-12, atol=0.0) and
                np.isclose(whole.second, alone.second, rtol=1e-12, atol=0.0) and
                np.isclose(whole.floor, alone.floor, rtol=1e-12, atol=0.0))
        if not same or alone.zero_power:
            outcome.fail("model of the job differs from the search of the nonzero block")
    case.check_records(outcome)
    for job in host.jobs:
        if job.record is not None:
            outcome.note("%s: record %r" % (job.label, job.record))
    return outcome


def tests(base):
    return [
        ("wb_host_cover", lambda ctx: test_wb_host_cover(base, ctx), False,
         "wideband resets in bursts, ring full, aborts, SLVERR, T = 2, stored reuse"),
        ("wb_capture_cover", lambda ctx: test_wb_capture_cover(base, ctx), False,
         "wideband fe_rst_n in each capture mode, mode changes, gap"),
        ("wb_zero_block", lambda ctx: test_wb_zero_block(base, ctx), False,
         "wideband T = 2 with an all-zero block"),
    ]

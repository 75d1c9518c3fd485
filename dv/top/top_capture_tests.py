#!/usr/bin/env python3
# =============================================================================
# top_capture_tests.py  Top-level capture and snapshot window tests
# =============================================================================

# One-shot length above the seven bits of T, narrowband only (D - 1 = 255)
LONG_ONE_SHOT_BLOCKS = 200

# Front-end clock for the overflow test, 25 ps half period (about 33 times the
# clk rate, above the narrowband overflow rate of about 16 times)
FE_OVERFLOW_HALF_PS = 25

# Idle share per mille of the overflow test's plays, one sample every 100
# fe_clk cycles (one word every 96 clk cycles), so only the burst overflows
OVERFLOW_SLOW_GAP = 990


# -----------------------------------------------------------------------------
# Overrun pause and restart
# -----------------------------------------------------------------------------
def test_overrun_restart(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("overrun_restart")
    case = base.new_case(ctx, "overrun_restart")
    host = case.host
    build = case.build
    n = build.points
    depth = build.ring_blocks
    played = depth + 4
    oldest = played - 1 - (depth - 2)
    dropped = played + 1
    paused = played + 2
    restart = played + 4
    sats = base.satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, restart + 3, seed=211)
    host.setup(irq_enable=base.IRQ_OVERRUN)
    code = host.code(sats[1].prn)
    host.start_capture(base.CAP_CONTINUOUS)
    file = host.add_samples(values)

    # Ring full, front end idle in the middle of epoch played
    head = played * n + n // 2
    host.fe_wait(host.play(file, 0, head))
    host.read(base.NEWEST_EPOCH, played - 1)
    host.read(base.OLDEST_EPOCH, oldest)
    host.read(base.IRQ_STATUS, 0, base.IRQ_OVERRUN | base.IRQ_CAPTURE_GAP)
    host.map_epochs(0, values[:played * n])
    for epoch in (restart, restart + 1):
        host.epochs[epoch] = values[epoch * n:(epoch + 1) * n]

    # A long job pins OLDEST_EPOCH, three jobs wait behind it
    host.cmd("XFMARK")
    jobs = host.submit([host.descriptor(oldest, 2, code),
                 host.descriptor(dropped, 1, code),
                 host.descriptor(paused, 1, code),
                 host.descriptor(restart, 2, code)],
                       status=[None, model.DATA_UNAVAILABLE, model.DATA_UNAVAILABLE, None],
                       label=["pins OLDEST_EPOCH", "block refused in the pause",
                              "block in progress when the pause ends",
                              "blocks after the restart"])
    host.cmd("WAITXF", 2, base.job_budget(build))

    # Samples up to the middle of epoch paused while the pin holds. Nothing is
    # written in the pause, so the front end may run at its full rate here.
    middle = paused * n + n // 2
    host.fe_wait(host.play(file, head, middle - head))
    host.read(base.RES_PROD, 0, base.MASK16)
    host.cmd("IRQ", 1)
    host.read(base.IRQ_STATUS, base.IRQ_OVERRUN, base.IRQ_OVERRUN)
    host.read(base.STATUS, base.CAPTURE_RUNNING | base.EPOCH_VALID,
              base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.read(base.NEWEST_EPOCH, played - 1)
    host.read(base.OLDEST_EPOCH, oldest)

    # The window is kept while paused. The jobs on blocks of the pause may
    # end at once or wait for the restart, so only the first record is awaited.
    host.poll(base.IRQ_STATUS, base.IRQ_RECORD, base.IRQ_RECORD, base.job_budget(build, 2))
    host.read(base.NEWEST_EPOCH, played - 1)
    host.read(base.OLDEST_EPOCH, oldest)

    # Restart at the next aligned epoch, then two blocks for the last job
    tail = (restart + 2) * n + n // 2
    host.fe_wait(host.play(file, middle, tail - middle, gap=host.slow_gap()))
    host.wait_records(base.job_budget(build, 2))
    host.read(base.NEWEST_EPOCH, restart + 1)
    host.read(base.OLDEST_EPOCH, restart)
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW)

    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    outcome.note("overrun_restart: records at cycles %s" % ", ".join(
        str(case.record_cycle(job)) for job in jobs))
    return outcome


# -----------------------------------------------------------------------------
# Past epoch with an empty window, then a long one-shot
# -----------------------------------------------------------------------------
def test_past_epoch(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("past_epoch")
    case = base.new_case(ctx, "past_epoch")
    host = case.host
    build = case.build
    sats = base.satellites_basic(build, cn0=47.0)
    host.setup()
    code = host.code(sats[0].prn)
    host.one_shot(scenario.stream(build, sats, 4, seed=231))
    host.read(base.OLDEST_EPOCH, 0)

    # START with the front end idle clears the window at epoch 4. Epoch 2 is
    # then neither resident nor in the future, so its job must end at once
    # and not wait for a block to complete.
    host.start_capture(base.CAP_CONTINUOUS)
    host.read(base.STATUS, base.CAPTURE_RUNNING, base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.submit(host.descriptor(2, 1, code), status=model.DATA_UNAVAILABLE,
                label="past epoch, empty window")
    host.wait_records(20000)
    host.write(base.CAP_CTRL, base.CAP_STOP)

    # One-shot of 200 blocks from epoch 4, and a job on its last block
    host.write(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE)
    first = host.one_shot(scenario.stream(build, sats, LONG_ONE_SHOT_BLOCKS, seed=232))
    last = first + LONG_ONE_SHOT_BLOCKS - 1
    host.read(base.CAP_BLOCKS, LONG_ONE_SHOT_BLOCKS, base.CAP_BLOCKS_MASK)
    host.read(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE, base.IRQ_CAPTURE_DONE)
    host.read(base.STATUS, base.EPOCH_VALID, base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.read(base.OLDEST_EPOCH, first)
    host.submit(host.descriptor(last, 1, code), label="last block of a 200-block one-shot")
    host.wait_records(base.job_budget(build))

    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Capture starts at unaligned epochs
# -----------------------------------------------------------------------------
def test_unaligned_start(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("unaligned_start")
    case = base.new_case(ctx, "unaligned_start")
    host = case.host
    build = case.build
    n = build.points
    align = build.align
    sats = base.satellites_basic(build, cn0=47.0)
    host.setup(irq_enable=base.IRQ_CAPTURE_GAP)
    code = host.code(sats[0].prn)

    # First stream from epoch 0, stopped a third into epoch 1
    host.start_capture(base.CAP_CONTINUOUS)
    first = host.add_samples(scenario.stream(build, sats, 2, seed=201))
    host.fe_wait(host.play(first, 0, n + n // 3))
    host.read(base.NEWEST_EPOCH, 0)
    host.read(base.OLDEST_EPOCH, 0)

    # One START in each quarter of the aligned group. The stream opens at the
    # epoch of the dropped partial block and is written from the next aligned
    # epoch on, so its word grid is offset by 8, 16 and 24 samples. Each
    # stream ends a third into the epoch that opens the next one.
    for epoch, blocks in ((1, 5), (6, 5), (11, 3)):
        quarter = epoch % align
        restart = epoch + align - quarter
        newest = epoch + blocks - 1
        label = "START at epoch %d" % epoch
        values = scenario.stream(build, sats, blocks + 1, seed=200 + epoch)
        file = host.add_samples(values)
        host.start_capture(base.CAP_CONTINUOUS)
        host.read(base.STATUS, base.CAPTURE_RUNNING, base.CAPTURE_RUNNING | base.EPOCH_VALID)

        # Blocks before the restart epoch are counted but never written
        skipped = (restart - epoch) * n + n // 3
        host.fe_wait(host.play(file, 0, skipped))
        host.read(base.STATUS, base.CAPTURE_RUNNING, base.CAPTURE_RUNNING | base.EPOCH_VALID)

        host.fe_wait(host.play(file, skipped, blocks * n + n // 3 - skipped))
        host.read(base.STATUS, base.CAPTURE_RUNNING | base.EPOCH_VALID,
                  base.CAPTURE_RUNNING | base.EPOCH_VALID)
        host.read(base.NEWEST_EPOCH, newest)
        host.read(base.OLDEST_EPOCH, restart)
        for block in range(blocks):
            host.epochs[epoch + block] = values[block * n:(block + 1) * n]
        host.submit([host.descriptor(restart, 2, code),
                     host.descriptor(restart - 1, 1, code)],
                    status=[None, model.DATA_UNAVAILABLE],
                    label=[label + ", restart epoch", label + ", counted but not written"])
        host.wait_records(base.job_budget(build, 2))

    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW
              | base.IRQ_OVERRUN)
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Sample FIFO overflow
# -----------------------------------------------------------------------------
def test_fe_overflow(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("fe_overflow")
    case = base.new_case(ctx, "fe_overflow", fe_half_ps=FE_OVERFLOW_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    sats = base.satellites_basic(build, cn0=47.0)
    events = base.IRQ_CAPTURE_OVERFLOW | base.IRQ_CAPTURE_GAP
    host.setup(irq_enable=events)
    code = host.code(sats[2].prn)
    values = scenario.stream(build, sats, 8, seed=221)
    file = host.add_samples(values)

    # Four blocks at a rate the writer drains, 200 samples into epoch 4
    lead = 4 * n + 200
    host.start_capture(base.CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, lead, gap=OVERFLOW_SLOW_GAP))
    host.read(base.NEWEST_EPOCH, 3)
    host.read(base.OLDEST_EPOCH, 0)
    host.read(base.IRQ_STATUS, 0, events)
    host.map_epochs(0, values[:4 * n])
    host.submit(host.descriptor(4, 1, code), status=model.DATA_UNAVAILABLE,
                label="waiting across the overflow")
    host.wait(20000)
    host.read(base.RES_PROD, 0, base.MASK16)

    # Burst at the full fe_clk rate. Words are dropped, and the stream that
    # follows the last drop restarts at epoch 4, which is aligned. The burst
    # keeps every stream shorter than a block, so the epoch does not step.
    burst = 3000
    host.fe_wait(host.play(file, lead, burst))
    host.cmd("IRQ", 1)
    host.read(base.IRQ_STATUS, events, events)
    host.read(base.STATUS, base.CAPTURE_RUNNING, base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.wait_records(base.job_budget(build))

    # The stream after the last drop holds 11,000 to 14,000 samples here, so
    # it completes epochs 4 and 5 whatever the drop point. Its first word may
    # come from this play, so the events are cleared only after it.
    more = 2 * n + 1000
    host.fe_wait(host.play(file, lead + burst, more, gap=OVERFLOW_SLOW_GAP))
    host.read(base.STATUS, base.CAPTURE_RUNNING | base.EPOCH_VALID,
              base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.read(base.NEWEST_EPOCH, 5)
    host.read(base.OLDEST_EPOCH, 4)
    host.write(base.IRQ_STATUS, events)
    host.cmd("IRQ", 0)
    host.submit(host.descriptor(2, 1, code), status=model.DATA_UNAVAILABLE,
                label="epoch before the overflow")
    host.wait_records(base.job_budget(build))

    # A START aligns the stream again: the partial epoch 6 restarts, and the
    # restart epoch is 8
    later = scenario.stream(build, sats, 5, seed=222)
    host.start_capture(base.CAP_CONTINUOUS)
    again = host.add_samples(later)
    host.fe_wait(host.play(again, 0, 4 * n + n // 3, gap=OVERFLOW_SLOW_GAP))
    host.read(base.NEWEST_EPOCH, 9)
    host.read(base.OLDEST_EPOCH, 8)
    host.map_epochs(6, later[:4 * n])
    host.submit(host.descriptor(8, 2, code), label="after the overflow and a START")
    host.wait_records(base.job_budget(build, 2))
    host.read(base.IRQ_STATUS, 0, events)

    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Test table
# -----------------------------------------------------------------------------
def tests(base):
    """Entries in the form of TESTS in run_top_tests.py."""
    return [
        ("overrun_restart", lambda ctx: test_overrun_restart(base, ctx), False,
         "job across an overrun pause, restart at the next aligned epoch"),
        ("unaligned_start", lambda ctx: test_unaligned_start(base, ctx), False,
         "START at epochs 1, 2 and 3 mod 4, window and records"),
        ("fe_overflow", lambda ctx: test_fe_overflow(base, ctx), False,
         "sample FIFO overflow, window cleared, later job"),
        ("past_epoch", lambda ctx: test_past_epoch(base, ctx), False,
         "job on a past epoch while the window is empty, one-shot of 200 blocks"),
    ]

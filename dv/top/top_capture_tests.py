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

# Front-end clock of the block end tests, 4.5 clk periods
FE_BLOCK_END_HALF_PS = 3750

# A block is complete, and EPOCH_VALID and NEWEST_EPOCH show it, within one
# fe_clk period and eight clk periods of the fe_clk edge that takes its last
# sample. The read that shows it is timed by the clock that accepted it.
COMPLETE_FE_PERIODS = 1
COMPLETE_CLK_PERIODS = 8

# Clocks of fe_valid low after a block's last sample, before the next play
BLOCK_END_GAP = 600

# Clocks from a block's last sample to the stop write, and allowed for a
# one-shot to stop after its last block
STOP_DELAY = 2000
ONE_SHOT_STOP = 20000

# Samples per snapshot word. The words of a stream start at its restart epoch.
WORD_SAMPLES = {False: 32, True: 8}

# K of the one-shots of the block end test after its first one-shot of one
# block. From epoch 0 they start at epochs 0, 3, 5 and 10, one in each quarter
# of the aligned group, and their last blocks end 24, 8, 16 and 0 samples into
# a snapshot word.
END_ONE_SHOTS = (3, 1, 2, 4)

# Continuous streams of the block end test: K, plays of one block back to back
# (or with fe_valid low between them), and the idle share per mille inside the
# plays. They start at epochs 0, 6, 12 and 13, and a last stream of one block
# from epoch 19 is stopped 2,000 clocks after its last sample.
END_STREAMS = ((6, False, 0), (4, False, 200), (1, False, 0), (3, True, 0))

# Sample 0 of a stream is the sample at this rising edge of fe_clk after the
# clk edge that follows the one accepting the START write
START_EDGE = 3

# After a front-end reset no sample is taken before this rising edge of
# fe_clk, counting the first that samples fe_rst_n high as edge 1. The plays
# after a reset start at edge 2.
FIRST_EDGE_AFTER_FE_RESET = 8
PLAY_EDGE_AFTER_FE_RESET = 2

# rst_n low this many clocks, this many samples into a block
RESET_CLOCKS = 4
RESET_LEAD = 300

# fe_clk periods that the testbench lets a START be written again after SLVERR,
# past the end of any front-end reset
START_RETRY_LIMIT = 64

# The START is refused at most this many fe_clk periods after rst_n rises, and
# after fe_rst_n rises
REFUSAL_AFTER_RESET = 8
REFUSAL_AFTER_FE_RESET = 6

# Clocks from offering a register access to its response that count as no
# hold. The driver adds up to 2 clocks before AWVALID and WVALID and 3 before
# BREADY, which leaves 7 clocks for the register port's own latency. The
# specification gives no figure for it.
ANSWER_CLOCKS = 12

# Time of one retry. A refusal can end just after an attempt is accepted. That
# attempt is answered SLVERR within ANSWER_CLOCKS of being offered, the next is
# offered in the clock of that response, and it is accepted within
# ANSWER_CLOCKS again, so the OKAY acceptance can come two answers after the
# refusal ends.
RETRY_CLOCKS = 2 * ANSWER_CLOCKS

# Front-end half period of eight clk periods, so no fe_clk edge meets a clk edge
FE_EIGHT_CLK_HALF_PS = 6664

# fe_clk cycles of the front-end reset that a START is written into, and the
# fe_clk periods into it at which the accesses begin
START_FE_RESET_EDGES = 40
START_FE_RESET_LEAD = 4

# CAP_CTRL bits that read back
CAP_CTRL_READ = 0x13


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
# Block completion at its last sample
# -----------------------------------------------------------------------------
def end_satellites(scenario, build):
    # One satellite at a known code phase and no data bit, whose peak moves
    # with any sample taken out of place
    scale = build.points / 5000
    return [scenario.Satellite(7, 1733.3 * scale, 2400.0, 50.0, 0.6, data=False)]


def aligned(epoch, build):
    return -(-epoch // build.align) * build.align


def play_clocks(base, case, count, gap=0):
    # Clocks that a play of count samples takes, with a tenth to spare
    period = 2.0 * case.fe_half_ps / base.CLK_PERIOD_PS
    return int(count * period * 1000.0 / (1000 - gap) * 1.1)


class Completions:
    """Blocks timed from the fe_clk edge of their last sample to the read that shows them."""

    def __init__(self, base, case):
        self.base = base
        self.case = case
        self.blocks = []
        self.stops = []

    # Issued once the block's play is queued, so the poll runs while it plays.
    # Play is the index of that play, and the timeout counts from the end of the
    # poll before. Written counts the blocks from the restart epoch up to this
    # one.
    def expect(self, epoch, written, first, play, timeout, label):
        base = self.base
        host = self.case.host
        build = self.case.build
        if first:
            poll = host.poll_now(base.STATUS, base.EPOCH_VALID, base.EPOCH_VALID, timeout)
        else:
            poll = host.poll_now(base.NEWEST_EPOCH, epoch, base.MASK32, timeout)
        position = written * build.points % WORD_SAMPLES[build.wideband]
        self.blocks.append((label, epoch, position, play, poll))

    # One-shot capture stopped after the last block
    def expect_stop(self, timeout, label):
        base = self.base
        poll = self.case.host.poll_now(base.STATUS, base.EPOCH_VALID,
                                       base.CAPTURE_RUNNING | base.EPOCH_VALID, timeout)
        self.stops.append((label, self.case.host.last_play(), poll))

    def delay(self, outcome, label, play, poll):
        log = self.case.log
        if play >= len(log.fe_last) or poll >= len(log.polls_now):
            outcome.fail("%s: no log line of the last sample or of the poll" % label)
            return None
        last = log.fe_last[play]
        seen = log.polls_now[poll]
        if not seen.matched:
            outcome.fail("%s: not seen %d clocks after the fe_clk edge of the last sample" % (
                label, seen.answered - last.cycle))
            return None
        if seen.accepted <= last.cycle:
            outcome.fail("%s: shown by a read accepted at cycle %d, before the fe_clk edge of "
                         "the last sample at %d" % (label, seen.accepted, last.cycle))
            return None

        # The read before the last was accepted before the change
        earliest = max(seen.previous - last.cycle, 0) if seen.reads > 1 else 0
        return earliest, seen.accepted - last.cycle

    def check(self, outcome):
        build = self.case.build
        period = 2.0 * self.case.fe_half_ps / self.base.CLK_PERIOD_PS
        bound = COMPLETE_FE_PERIODS * period + COMPLETE_CLK_PERIODS
        worst = None
        for label, epoch, position, play, poll in self.blocks:
            found = self.delay(outcome, "%s, epoch %d ending %d samples into a word" % (
                label, epoch, position), play, poll)
            if found is None:
                continue
            earliest, latest = found
            outcome.note("%s: epoch %d, ending %d samples into a word, seen %d to %d clk after "
                         "its last sample" % (label, epoch, position, earliest, latest))
            worst = latest if worst is None else max(worst, latest)
            if latest > bound:
                outcome.fail("%s: epoch %d seen up to %d clk after its last sample, above "
                             "%.1f (%d fe_clk and %d clk periods)" % (
                                 label, epoch, latest, bound, COMPLETE_FE_PERIODS,
                                 COMPLETE_CLK_PERIODS))
        if worst is not None:
            outcome.figure("block_complete_delay_worst %s %s %d clk after the last sample's "
                           "edge, fe_clk period %.2f clk (limit %.1f)" % (
                               build.name, self.case.name, worst, period, bound))
        for label, play, poll in self.stops:
            found = self.delay(outcome, "%s, stop" % label, play, poll)
            if found is not None:
                outcome.note("%s: capture stopped %d to %d clk after the last sample" % (
                    label, found[0], found[1]))


def test_capture_end_one_shot(base, ctx):
    scenario = base.scenario
    outcome = base.Outcome("capture_end_one_shot")
    case = base.new_case(ctx, "capture_end_one_shot", fe_half_ps=FE_BLOCK_END_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    sats = end_satellites(scenario, build)
    done = base.IRQ_CAPTURE_DONE
    host.setup(irq_enable=done)
    code = host.code(sats[0].prn)
    completions = Completions(base, case)

    def one_shot(counter, blocks, seed):
        # fe_valid stays low from the START write to the first play
        restart = aligned(counter, build)
        skipped = restart - counter
        last = restart + blocks - 1
        label = "one-shot of %d from epoch %d" % (blocks, counter)
        values = scenario.stream(build, sats, skipped + blocks + 1, seed=seed)
        file = host.add_samples(values)
        host.start_capture(base.CAP_ONE_SHOT, blocks)
        pending = host.play(file, 0, skipped * n) if skipped else 0
        plays = []
        for block in range(blocks):
            pending += host.play(file, (skipped + block) * n, n)
            plays.append(host.last_play())
        ahead = play_clocks(base, case, skipped * n)
        for block in range(blocks):
            ahead += play_clocks(base, case, n)
            completions.expect(restart + block, block + 1, block == 0, plays[block],
                               ahead + STOP_DELAY, label)
            ahead = 0
        completions.expect_stop(ONE_SHOT_STOP, label)
        host.fe_wait(pending)
        host.read(base.IRQ_STATUS, done, done)
        host.read(base.STATUS, base.EPOCH_VALID, base.CAPTURE_RUNNING | base.EPOCH_VALID)
        host.read(base.NEWEST_EPOCH, last)
        host.read(base.OLDEST_EPOCH, restart)
        host.write(base.IRQ_STATUS, done)
        host.map_epochs(restart, values[skipped * n:(skipped + blocks) * n])
        return values, file, skipped + blocks

    # One block with fe_valid low after it. The stop write ends a job that
    # still waits for the block, so a block that never completes gives
    # DATA_UNAVAILABLE instead of a hang.
    one_shot(0, 1, 300)
    host.submit(host.descriptor(0, 1, code), label="epoch 0, one-shot ending inside a word")
    host.wait(STOP_DELAY)
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.wait_records(base.job_budget(build))

    # rst_n brings the epoch counter back to 0 whatever the capture above did.
    # The next START waits out the refusal that follows rst_n.
    host.reset_with_requests(RESET_CLOCKS, base.IRQ_ENABLE, done)
    host.setup(irq_enable=done)
    host.wait(int((REFUSAL_AFTER_RESET + 1) * 2.0 * FE_BLOCK_END_HALF_PS / base.CLK_PERIOD_PS))

    # Every later one-shot is followed by a third of a block, which a stopped
    # capture ignores. A design that needs them to complete its last block
    # then still counts the epochs of the specification.
    counter = 0
    for number, blocks in enumerate(END_ONE_SHOTS):
        values, file, played = one_shot(counter, blocks, 301 + number)
        host.fe_wait(host.play(file, played * n, n // 3))
        counter = aligned(counter, build) + blocks

    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW
              | base.IRQ_OVERRUN)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    completions.check(outcome)
    return outcome


def test_capture_end_continuous(base, ctx, wideband=False):
    scenario = base.scenario
    name = "wb_capture_end" if wideband else "capture_end_continuous"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband, fe_half_ps=FE_BLOCK_END_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    sats = end_satellites(scenario, build)
    window = base.CAPTURE_RUNNING | base.EPOCH_VALID
    host.setup(irq_enable=base.IRQ_CAPTURE_DONE)
    code = host.code(sats[0].prn)
    completions = Completions(base, case)

    # Wideband blocks end on a word, so one one-shot of a block comes first
    counter = 0
    if wideband:
        values = scenario.stream(build, sats, 1, seed=320)
        file = host.add_samples(values)
        host.start_capture(base.CAP_ONE_SHOT, 1)
        pending = host.play(file)
        completions.expect(0, 1, True, host.last_play(), play_clocks(base, case, n) + STOP_DELAY,
                           "one-shot of 1")
        completions.expect_stop(ONE_SHOT_STOP, "one-shot of 1")
        host.fe_wait(pending)
        host.read(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE, base.IRQ_CAPTURE_DONE)
        host.read(base.NEWEST_EPOCH, 0)
        host.read(base.OLDEST_EPOCH, 0)
        host.write(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE)
        counter = 1

    # Streams from epochs 0, 6, 12 and 13. Each ends with a third of a block
    # after fe_valid has been low, and a stop that drops it, so a design that
    # needs later samples to complete a block still counts the epochs of the
    # specification.
    for number, (blocks, joined, gap) in enumerate(() if wideband else END_STREAMS):
        restart = aligned(counter, build)
        skipped = restart - counter
        label = "continuous from epoch %d" % counter
        values = scenario.stream(build, sats, skipped + blocks + 1, seed=330 + number)
        file = host.add_samples(values)
        host.start_capture(base.CAP_CONTINUOUS)
        pending = host.play(file, 0, skipped * n) if skipped else 0
        ahead = play_clocks(base, case, skipped * n)
        groups = [list(range(blocks))] if joined else [[block] for block in range(blocks)]
        for group in groups:
            plays = []
            for block in group:
                pending += host.play(file, (skipped + block) * n, n, gap=gap)
                plays.append(host.last_play())
            for block, play in zip(group, plays):
                ahead += play_clocks(base, case, n, gap)
                completions.expect(restart + block, block + 1, block == 0, play,
                                   ahead + BLOCK_END_GAP, label)
                ahead = 0
            host.fe_wait(pending)
            pending = 0
            host.wait(BLOCK_END_GAP)
        host.fe_wait(host.play(file, (skipped + blocks) * n, n // 3, gap=gap))
        host.read(base.STATUS, window, window)
        host.read(base.NEWEST_EPOCH, restart + blocks - 1)
        host.read(base.OLDEST_EPOCH, restart)
        host.write(base.CAP_CTRL, base.CAP_STOP)
        host.read(base.STATUS, base.EPOCH_VALID, window)
        host.map_epochs(restart, values[skipped * n:(skipped + blocks) * n])

        # Jobs on the blocks that share their first word with the block before
        if number == 1:
            shared = [restart + k for k in range(1, blocks)
                      if k * n % WORD_SAMPLES[build.wideband]]
            host.submit([host.descriptor(e, 1, code) for e in shared],
                        label=["epoch %d, first word shared, fe_valid low at the block ends"
                               % e for e in shared])
            host.wait_records(base.job_budget(build, len(shared)))
        counter = restart + blocks

    # One block, fe_valid low, and the stop 2,000 clocks after its last sample
    restart = aligned(counter, build)
    skipped = restart - counter
    label = "continuous from epoch %d, stopped after one block" % counter
    values = scenario.stream(build, sats, skipped + 1, seed=321)
    file = host.add_samples(values)
    host.start_capture(base.CAP_CONTINUOUS)
    pending = host.play(file)
    completions.expect(restart, 1, True, host.last_play(),
                       play_clocks(base, case, (skipped + 1) * n) + STOP_DELAY, label)
    host.fe_wait(pending)
    host.wait(STOP_DELAY)
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.read(base.NEWEST_EPOCH, restart)
    host.read(base.OLDEST_EPOCH, restart)
    host.epochs[restart] = values[skipped * n:]
    host.submit(host.descriptor(restart, 1, code), label="epoch %d, kept by a stop" % restart)
    host.wait_records(base.job_budget(build))
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW
              | base.IRQ_OVERRUN)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    completions.check(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Capture START soon after a reset
# -----------------------------------------------------------------------------
def start_satellite(scenario, build):
    scale = build.points / 5000
    return scenario.Satellite(21, 2345.3 * scale, -1750.0, 50.0, 1.3, data=False)


def place_stream(case, outcome, timed, file, values, epoch, jobs, not_before=0):
    # Sample 0 of the stream from the sample on the pins at the START edge, or
    # the first sample that a front-end reset lets through, whichever is later
    log = case.log
    n = case.build.points
    edge = log.timed_writes[timed].edge if timed < len(log.timed_writes) else None
    if edge is None:
        outcome.fail("no log line of the sample at fe_clk edge %d after the START" % START_EDGE)
        return []
    first = edge.index
    if first < not_before:
        outcome.note("%s: fe_clk edge %d after the START comes before the first edge that "
                     "takes a sample after the front-end reset, so sample 0 is sample %d" % (
                         case.name, START_EDGE, not_before))
        first = not_before
    elif not edge.valid or edge.file != file:
        outcome.fail("fe_clk edge %d after the START at cycle %d takes no sample of the "
                     "stream (fe_valid %d, file %d)" % (START_EDGE, edge.accept, edge.valid,
                                                        edge.file))
        return []
    if first + n > len(values):
        outcome.fail("sample 0 at %d leaves less than a block in the file" % first)
        return []
    block = values[first:first + n]
    case.host.epochs[epoch] = block
    for job in jobs:
        job.blocks = [block]
    outcome.note("%s: START accepted with OKAY at cycle %d, sample 0 is sample %d of the "
                 "stream" % (case.name, edge.accept, first))
    return jobs


def check_refusals(base, outcome, write, rise, bound, period):
    # Every attempt answered at once, SLVERR only within the bound after the
    # reset rises, and the OKAY attempt accepted within it and one retry
    if not write.okay or not write.attempts:
        outcome.fail("START at cycle %d never answered OKAY" % write.issued)
        return False
    last = write.attempts[-1]
    if last.resp != base.OKAY or last.accepted != write.accepted:
        outcome.fail("the last START attempt (response %d at cycle %d) is not the OKAY one "
                     "at %d" % (last.resp, last.answered, write.accepted))
    for attempt in write.attempts[:-1]:
        if attempt.resp != base.SLVERR:
            outcome.fail("START attempt at cycle %d answered %d before the OKAY one" % (
                attempt.issued, attempt.resp))
    slow = [a for a in write.attempts if a.answered - a.issued > ANSWER_CLOCKS]
    for attempt in slow[:5]:
        outcome.fail("START attempt offered at cycle %d accepted at %d and answered %d at %d, "
                     "%d clk, above %d" % (attempt.issued, attempt.accepted, attempt.resp,
                                           attempt.answered, attempt.answered - attempt.issued,
                                           ANSWER_CLOCKS))
    limit = rise + bound * period
    late = [a for a in write.refused if a.accepted > limit]
    for attempt in late[:5]:
        outcome.fail("START attempt accepted at cycle %d refused, %.1f fe_clk periods after "
                     "the reset rose, above %d" % (attempt.accepted,
                                                   (attempt.accepted - rise) / period, bound))
    if write.accepted > limit + RETRY_CLOCKS:
        outcome.fail("START accepted with OKAY %d clk after the reset rose, above %d fe_clk "
                     "periods and one retry (%.0f clk)" % (write.accepted - rise, bound,
                                                            bound * period + RETRY_CLOCKS))
    return True


def check_probe(base, outcome, write):
    # A read offered beside the refused attempts is answered at once. It sees
    # capture stopped when accepted before the START is, and running when
    # accepted after the START's response.
    if not write.probed:
        outcome.fail("no probe read beside the START")
        return
    waited = write.probe_accepted - write.probe_offered
    answered = write.probe_answered - write.probe_offered
    if waited > ANSWER_CLOCKS or answered > ANSWER_CLOCKS:
        outcome.fail("probe read offered at cycle %d accepted %d clk and answered %d clk later, "
                     "above %d" % (write.probe_offered, waited, answered, ANSWER_CLOCKS))
    running = write.probe_data & base.CAPTURE_RUNNING
    if not write.okay:
        return
    if write.probe_accepted < write.accepted and running:
        outcome.fail("probe read accepted at cycle %d, before the START was accepted at %d, "
                     "shows CAPTURE_RUNNING" % (write.probe_accepted, write.accepted))
    elif write.probe_accepted > write.attempts[-1].answered and not running:
        outcome.fail("probe read accepted at cycle %d, after the START was answered OKAY at "
                     "%d, shows capture stopped" % (write.probe_accepted,
                                                     write.attempts[-1].answered))
    outcome.note("probe read of STATUS offered at cycle %d, accepted %d clk later, %s the "
                 "OKAY attempt" % (write.probe_offered, waited,
                                   "before" if write.probe_accepted < write.accepted
                                   else "after"))


def start_one_shot(base, case, file, values, limit, not_before=0):
    # One-shot START of one block while samples flow, then a job on the block
    host = case.host
    build = case.build
    window = base.CAPTURE_RUNNING | base.EPOCH_VALID
    timed = host.write_timed(base.CAP_CTRL, base.CAP_START | base.CAP_ONE_SHOT, limit,
                             START_EDGE, probe=base.STATUS)
    host.poll(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE, base.IRQ_CAPTURE_DONE,
              base.capture_budget(build.points, case.fe_half_ps) + ONE_SHOT_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.read(base.NEWEST_EPOCH, 0)
    host.read(base.OLDEST_EPOCH, 0)
    host.setup()
    sat = start_satellite(base.scenario, build)
    code = host.code(sat.prn)

    # The block is known once the log gives sample 0
    host.epochs[0] = values[:build.points]
    jobs = host.submit(host.descriptor(0, 1, code), label="epoch 0, %s" % sat.describe())
    host.wait_records(base.job_budget(build))
    case.resolve = lambda case, outcome: place_stream(case, outcome, timed, file, values, 0,
                                                      jobs, not_before)
    return timed, jobs[0]


def note_record(outcome, job):
    if job.record is not None and job.result is not None:
        outcome.figure("start_record %s PEAK_INDEX %d, model %d for sample 0 of the "
                       "specification" % (outcome.name, job.record.peak_index,
                                          job.result.peak_index))
    else:
        outcome.fail("no record of the job on the captured block to compare")


def test_capture_start_reset(base, ctx, name, wideband, fe_half_ps):
    scenario = base.scenario
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband, fe_half_ps=fe_half_ps)
    host = case.host
    build = case.build
    period = 2.0 * fe_half_ps / base.CLK_PERIOD_PS
    values = scenario.stream(build, [start_satellite(scenario, build)], 2, seed=341)
    file = host.add_samples(values)

    # Continuous capture with a sample at every fe_clk edge
    host.start_capture(base.CAP_CONTINUOUS)
    host.play(file)
    host.wait(int(RESET_LEAD * period))

    # rst_n in mid-block, with a read and a write in its first clock
    host.reset_with_requests(RESET_CLOCKS, base.IRQ_ENABLE, base.IRQ_CAPTURE_DONE)
    host.write(base.CAP_BLOCKS, 1)
    timed, job = start_one_shot(base, case, file, values, int(START_RETRY_LIMIT * period))
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    log = case.log
    rises = [c for c, level in log.resets if level == 1]
    if not rises or timed >= len(log.timed_writes):
        outcome.fail("no log of the reset or of the START")
        return outcome
    rise = rises[-1]
    write = log.timed_writes[timed]
    if check_refusals(base, outcome, write, rise, REFUSAL_AFTER_RESET, period):
        refused = write.refused
        outcome.figure("start_accept %s %s offered %d clk after rst_n rose, refused %d times "
                       "(last accepted %s clk after it), accepted with OKAY %d clk (%.1f fe_clk "
                       "periods) after it" % (
                           build.name, name, write.issued - rise, len(refused),
                           refused[-1].accepted - rise if refused else "none",
                           write.accepted - rise, (write.accepted - rise) / period))
        if refused:
            outcome.figure("start_refusal %s answered in %d to %d clk" % (
                name, min(a.answered - a.issued for a in refused),
                max(a.answered - a.issued for a in refused)))
    check_probe(base, outcome, write)
    note_record(outcome, job)
    return outcome


def check_logged(base, outcome, log, index, resp, rise, label):
    # One write during the front-end reset, answered at once with the given response
    if index >= len(log.logged_writes):
        outcome.fail("no log of the %s" % label)
        return
    write = log.logged_writes[index]
    if write.resp != resp:
        outcome.fail("%s answered %d, expected %d" % (label, write.resp, resp))
    if write.answered - write.issued > ANSWER_CLOCKS:
        outcome.fail("%s offered at cycle %d answered %d clk later, above %d" % (
            label, write.issued, write.answered - write.issued, ANSWER_CLOCKS))
    if write.answered >= rise:
        outcome.fail("%s answered at cycle %d, not while fe_rst_n was low (it rose at %d)" % (
            label, write.answered, rise))


def test_capture_start_fe_reset(base, ctx):
    scenario = base.scenario
    name = "capture_start_fe_reset"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, fe_half_ps=FE_EIGHT_CLK_HALF_PS)
    host = case.host
    build = case.build
    period = 2.0 * FE_EIGHT_CLK_HALF_PS / base.CLK_PERIOD_PS
    values = scenario.stream(build, [start_satellite(scenario, build)], 2, seed=351)
    file = host.add_samples(values)
    host.write(base.CAP_BLOCKS, 1)

    # fe_rst_n with junk offered, then samples at every edge
    host.cmd("FERST", START_FE_RESET_EDGES, 1)
    host.play(file)
    host.wait(int(START_FE_RESET_LEAD * period))

    # While fe_rst_n is low a START is refused and changes nothing, and writes
    # of MODE alone, or of MODE 0 with the START bit, are taken
    mode_one = host.write_logged(base.CAP_CTRL, base.CAP_CONTINUOUS)
    host.read(base.CAP_CTRL, base.CAP_CONTINUOUS, CAP_CTRL_READ)
    refused = host.write_logged(base.CAP_CTRL, base.CAP_START | base.CAP_ONE_SHOT)
    host.read(base.CAP_CTRL, base.CAP_CONTINUOUS, CAP_CTRL_READ)
    host.read(base.STATUS, 0, base.CAPTURE_RUNNING)
    mode_zero = host.write_logged(base.CAP_CTRL, base.CAP_START | base.CAP_STOP)
    host.read(base.CAP_CTRL, base.CAP_STOP, CAP_CTRL_READ)
    host.read(base.STATUS, 0, base.CAPTURE_RUNNING)
    done = host.mark()

    # The START again, written until it is taken after the reset
    timed, job = start_one_shot(base, case, file, values,
                                int((START_FE_RESET_EDGES + START_RETRY_LIMIT) * period),
                                FIRST_EDGE_AFTER_FE_RESET - PLAY_EDGE_AFTER_FE_RESET)
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    log = case.log
    falls = [c for c, level in log.fe_resets if level == 0]
    rises = [c for c, level in log.fe_resets if level == 1]
    if len(falls) != 1 or len(rises) != 1 or timed >= len(log.timed_writes):
        outcome.fail("no log of the front-end reset or of the START")
        return outcome
    fall = falls[0]
    rise = rises[0]
    check_logged(base, outcome, log, mode_one, base.OKAY, rise, "MODE 1 write")
    check_logged(base, outcome, log, refused, base.SLVERR, rise, "START write")
    check_logged(base, outcome, log, mode_zero, base.OKAY, rise, "MODE 0 write with START")
    if done not in log.marks or not fall < log.marks[done] < rise:
        outcome.fail("the writes and reads of CAP_CTRL and STATUS did not all end while "
                     "fe_rst_n was low (from %d to %d)" % (fall, rise))

    write = log.timed_writes[timed]
    if not fall < write.issued < rise:
        outcome.fail("START offered at cycle %d, outside fe_rst_n low from %d to %d" % (
            write.issued, fall, rise))
    if write.okay and write.accepted <= rise:
        outcome.fail("START accepted with OKAY at cycle %d while fe_rst_n was low (it rose at "
                     "%d)" % (write.accepted, rise))
    if check_refusals(base, outcome, write, rise, REFUSAL_AFTER_FE_RESET, period):
        during = [a for a in write.refused if a.accepted <= rise]
        after = [a for a in write.refused if a.accepted > rise]
        if not during:
            outcome.fail("no START attempt refused while fe_rst_n was low")
        outcome.figure("start_accept %s %s offered %d clk %s fe_rst_n rose, refused %d "
                       "times while it was low and %d times after, accepted with OKAY %d clk "
                       "(%.1f fe_clk periods) after it" % (
                           build.name, name, abs(rise - write.issued),
                           "before" if write.issued < rise else "after", len(during),
                           len(after), write.accepted - rise, (write.accepted - rise) / period))
        if write.refused:
            outcome.figure("start_refusal %s answered in %d to %d clk" % (
                name, min(a.answered - a.issued for a in write.refused),
                max(a.answered - a.issued for a in write.refused)))
    check_probe(base, outcome, write)
    if write.probed and write.probe_answered >= rise:
        outcome.fail("probe read answered at cycle %d, not while fe_rst_n was low" %
                     write.probe_answered)
    note_record(outcome, job)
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
        ("capture_end_one_shot", lambda ctx: test_capture_end_one_shot(base, ctx), False,
         "one-shots ending at every word position, timed completion, job on epoch 0"),
        ("capture_end_continuous", lambda ctx: test_capture_end_continuous(base, ctx), False,
         "stop after a block, streams from unaligned epochs, jobs on shared words"),
        ("wb_capture_end", lambda ctx: test_capture_end_continuous(base, ctx, True), False,
         "wideband one-shot and stop after exact blocks, timed completion"),
        ("capture_start_reset",
         lambda ctx: test_capture_start_reset(base, ctx, "capture_start_reset", False,
                                              base.FE_REAL_HALF_PS[False]), False,
         "START refused soon after rst_n at 5 MHz, sample 0 from the OKAY attempt"),
        ("capture_start_reset_fast",
         lambda ctx: test_capture_start_reset(base, ctx, "capture_start_reset_fast", False,
                                              FE_EIGHT_CLK_HALF_PS), False,
         "START refused soon after rst_n, fe_clk at 8 clk periods"),
        ("wb_capture_start_reset",
         lambda ctx: test_capture_start_reset(base, ctx, "wb_capture_start_reset", True,
                                              FE_EIGHT_CLK_HALF_PS), False,
         "wideband START refused soon after rst_n, fe_clk at 8 clk periods"),
        ("capture_start_fe_reset", lambda ctx: test_capture_start_fe_reset(base, ctx), False,
         "START refused while fe_rst_n is low, MODE writes taken, START taken after it"),
    ]

#!/usr/bin/env python3
# =============================================================================
# top_cover_tests.py  Top-level tests for the test plan's cover points
# =============================================================================

import numpy as np

# Front-end half period of four clk periods and a little more, the slowest
# rate at which the first sample after fe_rst_n is fixed to the eighth edge
FE_FOUR_CLK_HALF_PS = 3400

# Read latency that stretches the descriptor and chip fetches of a job
SLOW_READ = 1500

# Write latency that stretches a record write
SLOW_WRITE = 300

# Front-end half period that fills the snapshot ring at about two samples per
# clk, well below the sample FIFO's overflow rate
FE_FILL_HALF_PS = 400


# -----------------------------------------------------------------------------
# Log helpers
# -----------------------------------------------------------------------------
def log_lines(case):
    return [line.split() for line in (case.folder / "log.txt").read_text().splitlines()]


def command_times(case):
    # Cycle at which each command of host.lines started, from the command echo
    lines = case.host.lines
    times = {}
    k = 0
    for entry in log_lines(case):
        if not entry or entry[0] != "C":
            continue
        while k < len(lines) and lines[k].split()[0] != entry[2]:
            k += 1
        if k >= len(lines):
            break
        times[k] = int(entry[1])
        k += 1
    return times


def read_completions(case):
    # Completed read bursts as (cycle, address)
    return [(int(f[1]), int(f[2], 16)) for f in log_lines(case) if f and f[0] == "RB"]


def fetch_windows(case, low, high):
    # Spans from the AR of a read in [low, high) to its last data beat
    done = [c for c in read_completions(case) if low <= c[1] < high]
    windows = []
    for cycle, addr, _ in [r for r in case.log.reads if low <= r[1] < high]:
        later = [d for d in done if d[1] == addr and d[0] >= cycle]
        if later:
            windows.append((cycle, later[0][0]))
            done.remove(later[0])
    return windows


class Aborts:
    # Abort writes, each followed by logged reads of ABORT_SEQ and IRQ_STATUS
    def __init__(self, base, host):
        self.base = base
        self.host = host
        self.entries = []
        self.reads = []

    def write(self, label, expect, job=None):
        base = self.base
        line = len(self.host.lines)
        self.host.abort()
        self.host.log_read(base.ABORT_SEQ)
        self.host.log_read(base.IRQ_STATUS)
        self.host.write(base.IRQ_STATUS, base.IRQ_ABORT_DROPPED)
        self.reads += [base.ABORT_SEQ, base.IRQ_STATUS]
        self.entries.append({"label": label, "expect": expect, "job": job, "line": line})

    def resolve(self, case, outcome):
        # Answer of every abort from the reads that follow it
        base = self.base
        logged = [r for r in case.log.logged_reads if r[1] in (base.ABORT_SEQ, base.IRQ_STATUS)]
        if len(logged) < len(self.reads):
            outcome.fail("%d abort answers logged, %d expected" % (len(logged) // 2,
                                                                   len(self.entries)))
            return False
        times = command_times(case)
        previous = None
        for k, entry in enumerate(self.entries):
            seq_read = logged[2 * k]
            irq_read = logged[2 * k + 1]
            if seq_read[1] != base.ABORT_SEQ or irq_read[1] != base.IRQ_STATUS \
                    or seq_read[4] or irq_read[4]:
                outcome.fail("abort '%s': answer reads out of order" % entry["label"])
                return False
            entry["dropped"] = bool(irq_read[2] & base.IRQ_ABORT_DROPPED)
            entry["seq"] = seq_read[2]
            entry["start"] = times.get(entry["line"])
            entry["end"] = times.get(entry["line"] + 1)
            if entry["dropped"] and previous is not None and entry["seq"] != previous:
                outcome.fail("abort '%s' dropped but ABORT_SEQ moved from %d to %d" % (
                    entry["label"], previous, entry["seq"]))
            job = entry["job"]
            if entry["expect"] == "taken":
                if entry["dropped"]:
                    outcome.fail("abort '%s' dropped, the specification takes it" %
                                 entry["label"])
                elif job is not None and entry["seq"] != job.seq:
                    outcome.fail("abort '%s' captured ABORT_SEQ %d, the job searched is %d" % (
                        entry["label"], entry["seq"], job.seq))
            elif entry["expect"] == "dropped" and not entry["dropped"]:
                outcome.fail("abort '%s' taken with ABORT_SEQ %d, the specification drops it"
                             % (entry["label"], entry["seq"]))
            elif entry["expect"] == "either" and not entry["dropped"] and job is not None:
                if entry["seq"] != job.seq:
                    outcome.fail("abort '%s' captured ABORT_SEQ %d, the only job is %d" % (
                        entry["label"], entry["seq"], job.seq))
                elif job.status != base.model.ABORTED:
                    job.status = base.model.ABORTED
                    job.result = None
            outcome.note("abort '%s': %s, ABORT_SEQ %d, write between cycles %s and %s" % (
                entry["label"], "dropped" if entry["dropped"] else "taken", entry["seq"],
                entry["start"], entry["end"]))
            previous = entry["seq"]
        return True


def inside(entry, windows):
    if entry.get("start") is None or entry.get("end") is None:
        return False
    return any(low <= entry["start"] and entry["end"] <= high for low, high in windows)


def check_in_transform(case, outcome, entry, kind):
    # The abort write must fall between the start and the end of a transform of this kind
    if case.transforms is None:
        outcome.fail("abort '%s': no transform report to place it in" % entry["label"])
        return
    windows = case.transforms.windows(kind)
    hits = [w for w in windows if inside(entry, [w])]
    if hits:
        outcome.note("abort '%s' inside the %s transform of cycles %d to %d" % (
            entry["label"], kind, hits[0][0], hits[0][1]))
    else:
        outcome.fail("abort '%s' written between cycles %s and %s, inside none of %d %s "
                     "transforms" % (entry["label"], entry.get("start"), entry.get("end"),
                                     len(windows), kind))


# -----------------------------------------------------------------------------
# Abort in each sequencer state, the descriptor queue full
# -----------------------------------------------------------------------------
def test_abort_states(base, ctx, wideband=False):
    scenario = base.scenario
    model = base.model
    name = "wb_abort_states" if wideband else "abort_states"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    sats = base.satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 2, seed=231)
    host.setup(desc_size=8)
    codes = [host.code(sat.prn) for sat in sats]
    host.one_shot(values)
    aborts = Aborts(base, host)

    # No job: the sequencer waits for a descriptor
    aborts.write("no job, waiting for a descriptor", "dropped")

    # Swept over the descriptor and chip fetches of a job taken while idle
    host.cmd("LAT", SLOW_READ, SLOW_READ, 2, 2)
    first = host.submit(host.descriptor(0, 1, codes[0]), label="abort swept over the fetches")[0]
    host.wait(200)
    aborts.write("during the descriptor read", "either", first)
    host.wait(SLOW_READ)
    aborts.write("early in the chip read", "either", first)
    host.wait(SLOW_READ // 2)
    aborts.write("late in the chip read", "either", first)
    host.cmd("LAT", 2, 2, 2, 2)
    host.poll(base.RES_PROD, 1, base.MASK16, base.job_budget(build))

    # Four jobs queued at once: at most two are fetched ahead of the one searched
    host.cmd("XFMARK")
    queue = host.submit([host.descriptor(1, 1, codes[1]), host.descriptor(0, 0, codes[2]),
                         host.descriptor(0, build.max_blocks + 1, codes[0]),
                         host.descriptor(0, 0, codes[1])],
                        status=[model.ABORTED, None, None, None],
                        label=["aborted in a correlation transform, three queued behind",
                               "T = 0 in the queue", "T above maximum in the queue",
                               "T = 0 fetched after the abort"])
    host.cmd("WAITXF", 4, base.job_budget(build))
    host.log_read(base.DESC_CONS)
    queue_abort = len(host.lines)
    aborts.write("correlation transform", "taken", queue[0])
    host.poll(base.RES_PROD, 5, base.MASK16, base.job_budget(build))

    # After the last correlation transform is done: detect finishes, then the
    # record. The narrowband build alone runs this part, because it does not
    # differ by build and a wideband job is four times longer.
    late = []
    if wideband:
        return finish_abort_states(base, case, outcome, aborts, first, codes, queue,
                                   queue_abort, late, None)
    host.cmd("LAT", 2, 2, SLOW_WRITE, SLOW_WRITE)
    host.cmd("XFMARK")
    centre = scenario.centre_word(build, doppler=1000.0)
    last = host.submit(host.descriptor(1, 1, codes[1], centre=centre),
                       label="aborts after its last transform")[0]
    host.cmd("WAITXFDONE", 1 + 2 + model.CELLS, base.job_budget(build))
    for gap in (0, 0, 4, 12, 40, 120, 200):
        if gap:
            host.wait(gap)
        late.append(len(host.lines))
        host.abort()
    host.wait_records()
    host.log_read(base.ABORT_SEQ)
    host.read(base.IRQ_STATUS, base.IRQ_ABORT_DROPPED, base.IRQ_ABORT_DROPPED)
    host.cmd("LAT", 2, 2, 2, 2)
    return finish_abort_states(base, case, outcome, aborts, first, codes, queue, queue_abort,
                               late, last)


def finish_abort_states(base, case, outcome, aborts, first, codes, queue, queue_abort, late,
                        last):
    model = base.model
    host = case.host
    build = case.build
    case.run(outcome)
    if case.log is None:
        return outcome
    if not aborts.resolve(case, outcome):
        return outcome
    for job in host.jobs:
        case.expect(job)
    case.check_records(outcome)
    check_in_transform(case, outcome, aborts.entries[4], "correlation")

    # The swept aborts must have met the fetches they were aimed at
    desc_windows = fetch_windows(case, base.DESC_RING, base.DESC_RING + 32 * 8)
    chip_windows = fetch_windows(case, codes[0], codes[0] + 8 * build.chip_words)
    swept = aborts.entries[1:4]
    if not inside(swept[0], desc_windows[:1]):
        outcome.fail("no abort fell inside the first descriptor read %s" % desc_windows[:1])
    if not any(inside(entry, chip_windows) for entry in swept[1:]):
        outcome.fail("no abort fell inside a chip read of the first job %s" % chip_windows)
    outcome.note("first job %s after aborts in its fetches" % model.STATUS_NAMES[first.status])

    # Queue: DESC_CONS while the first queued job is searched, and the fourth
    # descriptor read only after that job's abort
    cons = case.log.read_values(base.DESC_CONS)
    ahead = queue[0].index + 3
    if not cons or cons[0] > ahead:
        outcome.fail("DESC_CONS %s while job %d was searched, at most %d allowed" % (
            cons[:1], queue[0].seq, ahead))
    else:
        outcome.note("DESC_CONS %d while job %d was searched" % (cons[0], queue[0].seq))
    times = command_times(case)
    fourth = base.DESC_RING + 32 * queue[3].index
    fourth_reads = [r[0] for r in case.log.reads if r[1] == fourth]
    if not fourth_reads or queue_abort not in times:
        outcome.fail("descriptor %d never read" % queue[3].index)
    elif fourth_reads[0] < times[queue_abort]:
        outcome.fail("descriptor %d read at cycle %d, before the abort of job %d at %d, so "
                     "three were fetched ahead of a searched job" % (
                         queue[3].index, fourth_reads[0], queue[0].seq, times[queue_abort]))

    if last is not None:
        check_late_aborts(base, case, outcome, late, last.seq, queue[0].seq)
    return outcome


def check_late_aborts(base, case, outcome, late, record_seq, taken_seq):
    # Late aborts, placed between the last done and the record's write response
    model = base.model
    times = command_times(case)
    seqs = case.log.read_values(base.ABORT_SEQ)
    if not seqs or seqs[-1] != taken_seq:
        outcome.fail("ABORT_SEQ %s after the late aborts, expected %d" % (seqs[-1:], taken_seq))
    done_cycle = case.log.xf_progress[-1][0] if case.log.xf_progress else None
    record = [w for w in case.log.writes if w.resp == base.OKAY and w.data
              and model.Record.from_words(w.data).seq == record_seq]
    if done_cycle is None or not record or record[0].response_cycle is None:
        outcome.fail("the last job's done or record write was not logged")
        return
    in_result = in_write = 0
    for line in late:
        start, end = times.get(line), times.get(line + 1)
        if start is None or end is None or start < done_cycle:
            outcome.fail("late abort at line %d not timed after the last done" % line)
        elif end <= record[0].accepted:
            in_result += 1
        elif start >= record[0].accepted and end <= record[0].response_cycle:
            in_write += 1
    outcome.note("late aborts: %d before the record's AW, %d inside the record write, last "
                 "done at %d, AW at %d, B at %d" % (in_result, in_write, done_cycle,
                                                    record[0].accepted,
                                                    record[0].response_cycle))
    if in_result == 0:
        outcome.fail("no abort fell between the last transform's done and the record write")
    if in_write == 0:
        outcome.fail("no abort fell inside the record write")


# -----------------------------------------------------------------------------
# Abort before the first correlation transform
# -----------------------------------------------------------------------------
def test_abort_early(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("abort_early")
    case = base.new_case(ctx, "abort_early")
    host = case.host
    build = case.build
    sats = base.satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 2, seed=232)
    host.setup(desc_size=8)
    codes = [host.code(sat.prn) for sat in sats]
    host.one_shot(values)
    aborts = Aborts(base, host)

    # The code transform of the first job and the first data transform of the
    # second are running when the abort is written
    host.cmd("XFMARK")
    jobs = host.submit([host.descriptor(0, 1, codes[0]), host.descriptor(1, 1, codes[1]),
                        host.descriptor(0, 1, codes[2])],
                       status=[model.ABORTED, model.ABORTED, None],
                       label=["aborted in the code transform", "aborted in a data transform",
                              "searched after two aborts"])
    host.cmd("WAITXF", 1, base.job_budget(build))
    aborts.write("code transform", "taken", jobs[0])
    host.cmd("XFMARK")
    host.cmd("WAITXF", 2, base.job_budget(build))
    aborts.write("data transform", "taken", jobs[1])
    host.wait_records(base.job_budget(build, 2))
    case.run(outcome)
    if case.log is None:
        return outcome
    if aborts.resolve(case, outcome):
        case.check_records(outcome)
        check_in_transform(case, outcome, aborts.entries[0], "code")
        check_in_transform(case, outcome, aborts.entries[1], "data")
    return outcome


# -----------------------------------------------------------------------------
# DECERR and SLVERR on descriptor, chip and record transfers
# -----------------------------------------------------------------------------
def test_axi_errors(base, ctx, wideband=False):
    model = base.model
    name = "wb_axi_errors" if wideband else "axi_errors"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    words = build.chip_words
    host.setup(irq_enable=base.IRQ_ERROR)

    # Two bad codes, the first crossing a 4 KB boundary so it takes two bursts
    straddle = base.BAD_CHIP_AREA + 0x1000 - 8 * (words // 2)
    late = base.BAD_CHIP_AREA + 0x4000
    for addr in (straddle, late):
        image = model.chip_words(base.scenario.code_bits(1, build), build)
        for i, word in enumerate(image):
            host.image[addr + 8 * i] = word
    good = host.code(3)

    # Error ranges: a whole descriptor, the second burst of one code, a beat in
    # the last burst of the other, and two record entries once each
    last_burst = ((words - 1) // 16) * 16
    host.cmd("ERR", 0, base.DESC_RING, base.DESC_RING + 32, 0, base.DECERR, 0xFFFFFFFF)
    host.cmd("ERR", 1, base.BAD_CHIP_AREA + 0x1000, base.BAD_CHIP_AREA + 0x1008, 0, base.DECERR,
             0xFFFFFFFF)
    host.cmd("ERR", 2, late + 8 * (last_burst + 1), late + 8 * (last_burst + 2), 0, base.SLVERR,
             0xFFFFFFFF)
    host.cmd("ERR", 3, base.RESULT_RING + 32, base.RESULT_RING + 64, 1, base.DECERR, 1)
    host.cmd("ERR", 4, base.RESULT_RING + 96, base.RESULT_RING + 128, 1, base.SLVERR, 1)
    descs = [host.descriptor(0, 1, good), host.descriptor(0, 1, straddle),
             host.descriptor(0, build.max_blocks + 1, good), host.descriptor(0, 1, late),
             host.descriptor(0, 0, good)]
    host.submit(descs, status=[model.DESC_ERROR, model.CODE_ERROR, None, model.CODE_ERROR, None],
                label=["descriptor DECERR on every beat", "chip DECERR past the 4 KB boundary",
                       "T above maximum, queued behind a halt",
                       "chip SLVERR in the last burst", "T = 0"])

    # Halt on the DECERR record write, nothing written while halted
    for entry in (1, 3):
        host.cmd("WAITIRQ", 200000)
        host.spend(200000)
        host.read(base.STATUS, base.HALTED, base.HALTED)
        host.read(base.IRQ_STATUS, base.IRQ_ERROR, base.IRQ_ERROR)
        host.read(base.RES_PROD, entry, base.MASK16)
        host.wait(5000)
        host.read(base.RES_PROD, entry, base.MASK16)
        host.read(base.STATUS, base.HALTED, base.HALTED)
        host.write(base.IRQ_STATUS, base.IRQ_ERROR)
        host.cmd("IRQ", 0)
        host.write(base.CTRL, base.ENABLE | base.RESUME)
    host.wait_records(200000)
    host.read(base.STATUS, 0, base.HALTED)
    case.run(outcome, expect_transforms=False)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    # Each failed write is repeated once, unchanged, at the same entry
    failed = [w for w in case.log.writes if w.resp != base.OKAY]
    want = [(base.RESULT_RING + 32, base.DECERR), (base.RESULT_RING + 96, base.SLVERR)]
    if [(w.addr, w.resp) for w in failed] != want:
        outcome.fail("failed record writes %s, expected %s" % (
            [("%08x" % w.addr, w.resp) for w in failed], [("%08x" % a, r) for a, r in want]))
        return outcome
    for burst in failed:
        again = [w for w in case.log.writes if w.resp == base.OKAY and w.addr == burst.addr]
        if len(again) != 1 or again[0].data != burst.data:
            outcome.fail("the record at %08x was not written again unchanged" % burst.addr)
            continue
        between = [w for w in case.log.writes if burst.cycle < w.cycle < again[0].cycle]
        if between:
            outcome.fail("%d record writes while halted" % len(between))

    # The chip errors must have hit a real chip burst
    chip_reads = [r for r in case.log.reads if base.BAD_CHIP_AREA <= r[1]]
    outcome.note("%d chip read bursts of the bad codes" % len(chip_reads))
    for addr in (base.BAD_CHIP_AREA + 0x1000, late + 8 * (last_burst + 1)):
        if not any(low <= addr < low + 8 * beats for _, low, beats in chip_reads):
            outcome.fail("no chip read burst covers the error beat at %08x" % addr)
    return outcome


# -----------------------------------------------------------------------------
# Register requests in the first clock after rst_n
# -----------------------------------------------------------------------------
def register_request_at_reset(base, host, enables):
    # A read of ID and a write of IRQ_ENABLE valid as rst_n rises
    host.reset_with_requests(20, base.IRQ_ENABLE, enables)
    host.read(base.IRQ_ENABLE, enables, 0xFF)
    host.read(base.STATUS, 0, 0xF)
    host.read(base.DESC_CONS, 0, base.MASK16)
    host.read(base.RES_PROD, 0, base.MASK16)


def test_reset_first_clock(base, ctx):
    outcome = base.Outcome("reset_first_clock")
    case = base.new_case(ctx, "reset_first_clock")
    host = case.host
    enables = base.IRQ_ABORT_DROPPED | base.IRQ_OVERRUN
    host.setup(desc_size=4, res_size=4)
    code = host.code(3)
    host.submit(host.descriptor(0, 0, code), label="T = 0 before the reset")
    host.wait_records(20000)

    register_request_at_reset(base, host, enables)
    host.setup(desc_size=4, res_size=4, irq_enable=enables)
    host.submit(host.descriptor(0, 0, code), label="T = 0 after the reset")
    host.wait_records(20000)
    case.run(outcome, expect_transforms=False)
    if case.log is None:
        return outcome
    if len(case.log.reset_cycles()) != 1:
        outcome.fail("expected one engine reset, saw %d" % len(case.log.reset_cycles()))
    case.check_records(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Record fields at their corners
# -----------------------------------------------------------------------------
def test_peak_corners(base, ctx, wideband=False):
    scenario = base.scenario
    model = base.model
    name = "wb_peak_corners" if wideband else "peak_corners"
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    n = build.points
    apart = build.exclusion + 1

    # Peak at index 0 in cell 41, and a weaker copy of the code just past the
    # exclusion, so the second peak sits at distance E + 1 while the excluded
    # points next to the peak are larger than it
    corner = [scenario.Satellite(5, 0.0, 10250.0, 55.0, 0.4, data=False, code_doppler=False),
              scenario.Satellite(5, float(apart), 10250.0, 49.0, 0.4, data=False,
                                 code_doppler=False)]
    blocks = [scenario.stream(build, corner, 1, seed=241)]
    centres = [scenario.centre_word(build)]
    labels = ["peak at index 0 in cell 41, second at distance E + 1"]
    intents = ["corner"]

    if not wideband:
        # Real baseband block searched around 0 Hz: cells c and 41 - c are equal
        mirror = [scenario.Satellite(9, 1500.0, model.cell_frequency(5), 55.0, 1.2, data=False,
                                     code_doppler=False)]
        blocks.append(scenario.stream(build, mirror, 1, seed=242, intermediate=0.0))
        centres.append(0)
        labels.append("tie between cells 5 and 36")
        intents.append("cell tie")

        # A block made of two equal halves, searched with the even cells wiped
        # off at fs/4 exactly, so the carrier turns a whole number of half
        # cycles in N/2 samples and every index of an even cell ties with
        # index + N/2
        halves = [scenario.Satellite(12, 800.0, 1000.0, 58.0, 2.1, data=False,
                                     code_doppler=False)]
        half = scenario.stream(build, halves, 1, seed=244, intermediate=1.25e6)[:n // 2]
        blocks.append(np.concatenate([half, half]))
        centres.append((1 << 30) + build.offset_word)
        labels.append("tie between indexes 800 and 3300")
        intents.append("index tie")

    values = np.concatenate(blocks)
    host.setup()
    prns = [5] + ([9, 12] if not wideband else [])
    code = {prn: host.code(prn) for prn in prns}
    host.one_shot(values)
    host.submit([host.descriptor(k, 1, code[prns[k]], centre=centres[k])
                 for k in range(len(blocks))], label=labels)
    host.wait_records(base.job_budget(build, len(blocks)))

    # The scenario must give the model's grid the property aimed at
    for k, intent in enumerate(intents):
        job = host.jobs[k]
        result = model.search(job.blocks, scenario.code_bits(job.prn, build),
                              job.desc.centre_freq, job.desc.ratio, build)
        grid = result.grid
        cell, index = result.peak_cell, result.peak_index
        outcome.note("%s: model peak cell %d index %d, second index %d" % (
            labels[k], cell, index, result.second_index))
        if intent == "corner":
            distance = int(model.circular_distance(result.second_index, index, n))
            near = [grid[cell, (index + d) % n] for d in range(-build.exclusion,
                                                               build.exclusion + 1) if d]
            if index != 0 or cell != 41:
                outcome.fail("scenario: model peak in cell %d at index %d, not 41 and 0" % (
                    cell, index))
            if distance != apart:
                outcome.fail("scenario: model second peak at distance %d, not %d" % (distance,
                                                                                    apart))
            if not max(near) > result.second:
                outcome.fail("scenario: no excluded point above the second peak")
        elif intent == "cell tie":
            other = 41 - cell
            if cell not in (5, 36) or abs(grid[other, index] - result.peak) > 1e-9 * result.peak:
                outcome.fail("scenario: model peak in cell %d, cell %d at %.6g of it" % (
                    cell, other, grid[other, index] / result.peak))
        elif intent == "index tie":
            other = (index + n // 2) % n
            if index not in (800, 3300) or \
                    abs(grid[cell, other] - result.peak) > 1e-9 * result.peak:
                outcome.fail("scenario: model peak at index %d, index %d at %.6g of it" % (
                    index, other, grid[cell, other] / result.peak))
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    for job in host.jobs:
        if job.record is not None:
            outcome.note("%s: record cell %d index %d, second index %d" % (
                job.label, job.record.peak_cell, job.record.peak_index,
                job.record.second_index))
    return outcome


# -----------------------------------------------------------------------------
# Capture mode changes
# -----------------------------------------------------------------------------
def test_capture_changes(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("capture_changes")
    case = base.new_case(ctx, "capture_changes")
    host = case.host
    build = case.build
    n = build.points
    sats = base.satellites_basic(build, cn0=47.0)
    host.setup(irq_enable=base.IRQ_CAPTURE_DONE)
    code = host.code(sats[0].prn)
    running = base.CAPTURE_RUNNING
    window = base.CAPTURE_RUNNING | base.EPOCH_VALID

    def stream(seed, blocks):
        values = scenario.stream(build, sats, blocks, seed=seed)
        return values, host.add_samples(values)

    # One-shot of 8 stopped after 4 blocks: the partial block 4 is dropped
    values, file = stream(251, 5)
    host.start_capture(base.CAP_ONE_SHOT, 8)
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.read(base.STATUS, window, window)
    host.read(base.NEWEST_EPOCH, 3)
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.fe_wait(host.play(file, 4 * n + n // 3, n // 2))
    host.read(base.NEWEST_EPOCH, 3)
    host.read(base.OLDEST_EPOCH, 0)
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_DONE)

    # Continuous from the dropped epoch 4
    values, file = stream(252, 5)
    host.write(base.CAP_CTRL, base.CAP_START | base.CAP_CONTINUOUS)
    host.wait(host.settle_cycles())
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.read(base.STATUS, window, window)
    host.read(base.OLDEST_EPOCH, 4)
    host.read(base.NEWEST_EPOCH, 7)

    # One-shot of 4 started while continuous runs, from the dropped epoch 8
    values, file = stream(253, 4)
    host.start_capture(base.CAP_ONE_SHOT, 4)
    host.read(base.STATUS, running, running)
    host.cmd("IRQ", 0)
    host.fe_wait(host.play(file, 0, 4 * n))
    host.fe_wait(host.play(file, 0, n // 2))
    host.cmd("WAITIRQ", 20000)
    host.read(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE, base.IRQ_CAPTURE_DONE)
    host.write(base.IRQ_STATUS, base.IRQ_CAPTURE_DONE)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    host.read(base.OLDEST_EPOCH, 8)
    host.read(base.NEWEST_EPOCH, 11)
    kept = values

    # One-shot of 8 from epoch 12, another one-shot of 8 started while it runs,
    # then continuous started while the second one runs
    values, file = stream(254, 5)
    host.start_capture(base.CAP_ONE_SHOT, 8)
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.read(base.NEWEST_EPOCH, 15)
    host.read(base.OLDEST_EPOCH, 12)
    cut, file = stream(256, 5)
    host.start_capture(base.CAP_ONE_SHOT, 8)
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.read(base.STATUS, window, window)
    host.read(base.OLDEST_EPOCH, 16)
    host.read(base.NEWEST_EPOCH, 19)
    last, file = stream(255, 3)
    host.start_capture(base.CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, 2 * n + n // 3))
    host.read(base.STATUS, window, window)
    host.read(base.OLDEST_EPOCH, 20)
    host.read(base.NEWEST_EPOCH, 21)
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_DONE | base.IRQ_CAPTURE_GAP
              | base.IRQ_CAPTURE_OVERFLOW | base.IRQ_OVERRUN)

    # Jobs: the newest stream searched, the earlier ones gone
    host.map_epochs(20, last[:2 * n])
    host.map_epochs(8, kept)
    host.submit([host.descriptor(20, 2, code), host.descriptor(8, 1, code),
                 host.descriptor(19, 1, code)],
                status=[None, model.DATA_UNAVAILABLE, model.DATA_UNAVAILABLE],
                label=["continuous after one-shot", "one-shot before three restarts",
                       "one-shot cut by a START"])
    host.wait_records(base.job_budget(build, 2))
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, window)
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Front-end reset in one-shot and stopped capture with a job running
# -----------------------------------------------------------------------------
def test_fe_reset_modes(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("fe_reset_modes")
    case = base.new_case(ctx, "fe_reset_modes", fe_half_ps=FE_FOUR_CLK_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    values, intermediate = base.periodic_values(build, 261, 8)
    centre = scenario.centre_word(build, intermediate=intermediate)
    host.setup(irq_enable=base.IRQ_CAPTURE_GAP)
    code = host.code(14)
    file = host.add_samples(values)
    gap = 600

    # One-shot of 12, a job on epoch 0 while epoch 2 is captured
    host.start_capture(base.CAP_ONE_SHOT, 12)
    host.fe_wait(host.play(file, 0, 2 * n + n // 3))
    host.read(base.NEWEST_EPOCH, 1)
    host.epochs[0] = values[:n]
    host.cmd("XFMARK")
    host.submit(host.descriptor(0, 1, code, centre=centre), label="one-shot, fe_rst_n mid-job")
    host.cmd("WAITXF", 4, base.job_budget(build))

    # Reset with junk offered up to and at the edge that samples fe_rst_n high.
    # The first taken sample is the seventh played, as in every reset.
    first_taken = 6
    host.cmd("FERSTFIRST", 24, 2, file, first_taken)
    head = 64
    host.fe_wait(host.play(file, 0, head))
    host.fe_wait(host.play(file, head, 4 * n + n // 3 - head, gap=gap))
    host.wait_records(base.job_budget(build))
    host.read(base.IRQ_STATUS, base.IRQ_CAPTURE_GAP, base.IRQ_CAPTURE_GAP)
    host.cmd("IRQ", 1)
    host.write(base.IRQ_STATUS, base.IRQ_CAPTURE_GAP)
    host.cmd("IRQ", 0)
    host.log_read(base.OLDEST_EPOCH)
    host.log_read(base.NEWEST_EPOCH)

    # Stopped capture, a job on epoch 5 across a reset
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.read(base.STATUS, base.EPOCH_VALID, base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.epochs[5] = values[first_taken:first_taken + n]
    host.cmd("XFMARK")
    host.submit(host.descriptor(5, 1, code, centre=centre), label="stopped, fe_rst_n mid-job")
    host.cmd("WAITXF", 4, base.job_budget(build))
    host.cmd("FERST", 24, 2)
    host.fe_wait(host.play(file, 0, n // 2))
    host.wait_records(base.job_budget(build))
    host.read(base.IRQ_STATUS, 0, base.IRQ_CAPTURE_GAP | base.IRQ_CAPTURE_OVERFLOW)
    host.read(base.STATUS, base.EPOCH_VALID, base.CAPTURE_RUNNING | base.EPOCH_VALID)
    host.log_read(base.OLDEST_EPOCH)
    host.log_read(base.NEWEST_EPOCH)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    # The window after the restart holds epoch 5, and the stopped reset keeps it
    oldest = case.log.read_values(base.OLDEST_EPOCH)
    newest = case.log.read_values(base.NEWEST_EPOCH)
    if len(oldest) != 2 or len(newest) != 2:
        outcome.fail("window registers not read twice")
        return outcome
    outcome.note("window %d to %d after the one-shot restart, %d to %d after the stopped "
                 "reset" % (oldest[0], newest[0], oldest[1], newest[1]))
    if oldest[0] not in (4,) or not newest[0] >= 5:
        outcome.fail("window %d to %d after the restart, expected 4 to at least 5" % (
            oldest[0], newest[0]))
    if (oldest[1], newest[1]) != (oldest[0], newest[0]):
        outcome.fail("a front-end reset while stopped moved the window")
    return outcome


# -----------------------------------------------------------------------------
# Stored spectra used after their block left the ring
# -----------------------------------------------------------------------------
def test_stored_after_wrap(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("stored_after_wrap")
    case = base.new_case(ctx, "stored_after_wrap", fe_half_ps=FE_FILL_HALF_PS)
    host = case.host
    build = case.build
    n = build.points
    depth = build.ring_blocks
    sats = base.satellites_basic(build, cn0=47.0)
    played = depth + 2
    values = scenario.stream(build, sats, played + 1, seed=271)
    host.setup()
    codes = [host.code(sat.prn) for sat in sats]
    file = host.add_samples(values)
    host.start_capture(base.CAP_CONTINUOUS)

    # Both spectra of epoch 0 stored by a T = 1 job
    host.fe_wait(host.play(file, 0, n + n // 3))
    host.map_epochs(0, values[:n])
    host.submit(host.descriptor(0, 1, codes[0]), label="stores epoch 0")
    host.wait_records(base.job_budget(build))

    # The ring moves on until epoch 0 is no longer resident
    host.fe_wait(host.play(file, n + n // 3, played * n - n))
    host.read(base.OLDEST_EPOCH, played - 1 - (depth - 2))
    host.write(base.CAP_CTRL, base.CAP_STOP)
    host.submit([host.descriptor(0, 1, codes[1]),
                 host.descriptor(0, 1, codes[1], centre=scenario.centre_word(build, 1000.0))],
                status=[None, model.DATA_UNAVAILABLE],
                label=["epoch 0 from its stored spectra", "epoch 0 at another centre"])
    host.wait_records(base.job_budget(build))
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    case.check_schedule(outcome)
    return outcome


# -----------------------------------------------------------------------------
# Sparse spectra: correlations with no input, a tie between cells, zero power
# -----------------------------------------------------------------------------
# Centre word of the zero-power job. A search over words near 0 Hz found it to
# leave the carrier table's spurs lowest at the bins of the cells.
ZERO_POWER_CENTRE = 3279796

# Largest data bin of the cells' range, relative to the largest component of
# the block's spectrum, that the store must round to zero. The transform
# output of such a bin is below one LSB, and the store rounds anything below
# eight LSB to zero.
ZERO_BIN_LEVEL = 2.0 ** -19

# One period of the Thue-Morse signs, whose spectrum has a null of third order
# at 0 Hz, so that its lines leave almost nothing at the bins near 0 Hz
THUE_MORSE_8 = np.array([1, -1, -1, 1, -1, 1, 1, -1])


def table_wipe_off(samples, word, n):
    # Data lane values of the replica: table index rounded from the phase, and
    # the quarter-wave table clipped to +-32,767
    entries = np.arange(1024)
    cos = np.clip(np.round(32768.0 * np.cos(2.0 * np.pi * entries / 1024)), -32767, 32767)
    sin = np.clip(np.round(32768.0 * np.sin(2.0 * np.pi * entries / 1024)), -32767, 32767)
    phase = (np.arange(n, dtype=np.int64) * word + (1 << 21)) % (1 << 32)
    index = phase >> 22
    return np.asarray(samples) * (cos[index] - 1j * sin[index])


def zero_input_transforms(base, case):
    # Finished transforms whose every input beat is zero, from the monitor's dump
    check = base.check
    raw = np.fromfile(case.folder / "xf.bin", dtype="<i4")
    rows = raw[:raw.size - raw.size % 13].reshape(-1, 13)
    done = set(rows[rows[:, 0] == check.TAG_DONE][:, 1].tolist())
    inputs = rows[rows[:, 0] == check.TAG_IN]
    nonzero = set(inputs[np.any(inputs[:, 3:13] != 0, axis=1)][:, 1].tolist())
    started = set(inputs[:, 1].tolist())
    return sorted((done & started) - nonzero)


def test_sparse_spectra(base, ctx):
    scenario = base.scenario
    model = base.model
    outcome = base.Outcome("sparse_spectra")
    case = base.new_case(ctx, "sparse_spectra")
    case.keep_dump = True
    host = case.host
    build = case.build
    n = build.points
    cell_of_shift = {k: 2 * (k + 10) for k in range(-10, 11)}

    # The constant code has bin 0 alone, so the correlation input of cell c is
    # one data bin, X[k_c], times the code bin, and it is zero wherever the
    # stored data bin is. With the even cells wiped off at 0 Hz, a block of
    # period 8 has no bin between -10 and 10 but 0, and a square wave of 4
    # cycles per block none but -4 and +4, whose equal magnitudes tie cells 12
    # and 28. A Thue-Morse block searched at ZERO_POWER_CENTRE leaves every bin
    # of both offsets below ZERO_BIN_LEVEL, so every cell has zero power.
    tone = 4
    period = np.array([3, 3, 1, 3, -1, 3, 1, 3])
    square = np.where(np.arange(n) % (n // tone) < n // tone // 2, 3, -3)
    blocks = [np.tile(period, n // len(period)), square, np.tile(3 * THUE_MORSE_8, n // 8)]
    centres = [build.offset_word, build.offset_word, ZERO_POWER_CENTRE]
    live = [{0}, {-tone, tone}, None]
    labels = ["period of 8 samples", "square wave of %d cycles" % tone,
              "Thue-Morse block, all cells zero"]

    host.setup(irq_enable=base.IRQ_ZERO_POWER)
    code = host.code(scenario.CONSTANT_PRN)
    host.one_shot(np.concatenate(blocks))
    host.submit([host.descriptor(k, 1, code, centre=centres[k]) for k in range(len(blocks))],
                label=labels)
    host.wait_records(base.job_budget(build, len(blocks)))
    host.read(base.IRQ_STATUS, base.IRQ_ZERO_POWER, base.IRQ_ZERO_POWER)
    host.cmd("IRQ", 1)

    # The model's grid must have the zero cells and the tie aimed at
    zero_cells = 0
    for k, job in enumerate(host.jobs[:2]):
        result = model.search(job.blocks, scenario.code_bits(job.prn, build),
                              job.desc.centre_freq, job.desc.ratio, build)
        cells = result.grid.max(axis=1)
        quiet = [cell_of_shift[shift] for shift in range(-10, 11) if shift not in live[k]]
        loud = max(cells[quiet]) / result.peak
        zero_cells += len(quiet)
        outcome.note("%s: model peak cell %d, even cells without a bin at %.2g of it" % (
            labels[k], result.peak_cell, loud))
        if not loud < 1e-12:
            outcome.fail("scenario: %s gives even cells without a data bin %.2g of the peak"
                         % (labels[k], loud))
        if k == 1:
            pair = [cell_of_shift[-tone], cell_of_shift[tone]]
            if result.peak_cell not in pair or \
                    abs(cells[pair[0]] - cells[pair[1]]) > 1e-9 * result.peak:
                outcome.fail("scenario: model peak in cell %d, cells %d and %d at %.9g and %.9g"
                             % (result.peak_cell, pair[0], pair[1], cells[pair[0]],
                                cells[pair[1]]))

    # Data bins of the zero-power job at both offsets, from the replica's table
    quiet = host.jobs[2]
    near = np.r_[0:11, n - 10:n]
    for sign in (-1, 1):
        word = model.offset_word(quiet.desc.centre_freq, sign, build)
        spectrum = np.fft.fft(table_wipe_off(quiet.blocks[0], word, n))
        largest = max(np.abs(spectrum.real).max(), np.abs(spectrum.imag).max())
        level = np.abs(spectrum[near]).max() / largest
        outcome.note("%s: offset %+d bins of the cells at 2^%.1f of the largest component" % (
            labels[2], sign, np.log2(level)))
        if not level < ZERO_BIN_LEVEL:
            outcome.fail("scenario: %s leaves a bin of the cells at 2^%.1f, above 2^%.0f" % (
                labels[2], np.log2(level), np.log2(ZERO_BIN_LEVEL)))
    zero_cells += model.CELLS

    case.run(outcome)
    if case.log is None:
        return outcome

    # The float64 grid of the zero-power job is not exactly zero, but every
    # stored data bin the cells read is, so the record has zero power
    quiet.result = model.SearchResult(np.zeros((model.CELLS, n)), quiet.desc.ratio, build)
    quiet.expected = model.expected_record(quiet.desc, quiet.seq, quiet.index, quiet.status,
                                           quiet.result, quiet.saturated)
    case.check_records(outcome)
    for job in host.jobs:
        if job.record is not None:
            outcome.note("%s: record cell %d index %d, flags %02x" % (
                job.label, job.record.peak_cell, job.record.peak_index, job.record.flags))

    # Correlations of the cells without a data bin take an all-zero input
    dump = case.folder / "xf.bin"
    if not dump.exists():
        outcome.fail("no transform dump to look for zero inputs in")
        return outcome
    zero = zero_input_transforms(base, case)
    dump.unlink()
    outcome.figure("zero_input_correlations nb %d of %d cells without a data bin" % (
        len(zero), zero_cells))
    if not zero:
        outcome.fail("no correlation transform had an all-zero input")
    return outcome


def tests(base):
    return [
        ("abort_states", lambda ctx: test_abort_states(base, ctx), False,
         "abort in each sequencer state, descriptor queue full"),
        ("wb_abort_states", lambda ctx: test_abort_states(base, ctx, True), False,
         "wideband abort in the fetches and a correlation, queue full"),
        ("abort_early", lambda ctx: test_abort_early(base, ctx), False,
         "abort in a code and in a data transform"),
        ("axi_errors", lambda ctx: test_axi_errors(base, ctx), False,
         "DECERR and SLVERR on descriptor, chip and record transfers"),
        ("wb_axi_errors", lambda ctx: test_axi_errors(base, ctx, True), False,
         "wideband DECERR and SLVERR on descriptor, chip and record transfers"),
        ("reset_first_clock", lambda ctx: test_reset_first_clock(base, ctx), False,
         "register read and write in the first clock after rst_n"),
        ("peak_corners", lambda ctx: test_peak_corners(base, ctx), False,
         "peak at index 0, ties by cell and by index, second peak past the exclusion"),
        ("wb_peak_corners", lambda ctx: test_peak_corners(base, ctx, True), False,
         "wideband peak at index 0, second peak past the exclusion"),
        ("capture_changes", lambda ctx: test_capture_changes(base, ctx), False,
         "every change between capture modes"),
        ("fe_reset_modes", lambda ctx: test_fe_reset_modes(base, ctx), False,
         "fe_rst_n in one-shot and stopped capture with a job running"),
        ("stored_after_wrap", lambda ctx: test_stored_after_wrap(base, ctx), False,
         "stored spectra used after their block left the ring"),
        ("sparse_spectra", lambda ctx: test_sparse_spectra(base, ctx), False,
         "correlations with an all-zero input, tie between cells, zero power"),
    ]

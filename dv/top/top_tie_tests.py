#!/usr/bin/env python3
# =============================================================================
# top_tie_tests.py  Records decided by exact ties of nonzero powers
# =============================================================================

from types import SimpleNamespace

import numpy as np

import aq_detect_check as exact
import aq_detect_ref as ref
import aq_schedule as schedule

# N2 = 5^4 in both builds. A block of this period has data bins only at
# multiples of N1, and the correlations of cell 20 then repeat every N2 points.
PERIOD = 625

# Model values within this share of the model peak count as tied, far above
# the float64 rounding and far below any real difference
MODEL_TIE = 1e-9

CELL_TIE = "cell"
PEAK_LANE = "peak lane"
SECOND_LANE = "second lane"


# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------
def periodic_block(base, build, prn, residue):
    # Signs of the code folded onto one period, turned so that cell 20 peaks
    # at the residue and at every residue + k x 625
    code = base.model.code_replica(base.scenario.code_bits(prn, build), build)
    folded = code.reshape(-1, PERIOD).sum(axis=0)
    pattern = np.where(np.roll(folded, residue) >= 0, 1, -1)
    amplitude = 7 if build.wideband else 3
    return np.tile(amplitude * pattern, build.points // PERIOD)


def square_block(build, cycles):
    n = build.points
    amplitude = 7 if build.wideband else 3
    return np.where((np.arange(n) * 2 * cycles // n) % 2 == 0, amplitude, -amplitude)


# -----------------------------------------------------------------------------
# Tie rule
# -----------------------------------------------------------------------------
class Choice:
    """Tied cells, tied peak indexes of the first cell and tied second indexes."""

    def __init__(self, cells, indexes, seconds, value=None, second_value=None):
        self.cells = [int(c) for c in cells]
        self.indexes = [int(i) for i in indexes]
        self.seconds = [int(i) for i in seconds]
        self.cell = self.cells[0]
        self.index = self.indexes[0]
        self.second = self.seconds[0]
        self.value = value
        self.second_value = second_value

    def describe(self):
        return "cells %s, peak indexes %s, second indexes %s" % (
            short(self.cells), short(self.indexes), short(self.seconds))


def short(values, count=8):
    if len(values) <= count:
        return "%s" % values
    return "%s ... (%d)" % (values[:count], len(values))


def lane_of(index, build):
    return index // (build.points // 5)


def model_choice(grid, build):
    peak = grid.max()
    cells = np.nonzero(grid.max(axis=1) >= peak * (1.0 - MODEL_TIE))[0]
    row = grid[cells[0]]
    indexes = np.nonzero(row >= peak * (1.0 - MODEL_TIE))[0]
    far = np.where(ref.circular_outside(build.points, indexes[0], build.exclusion), row, -1.0)
    seconds = np.nonzero(far >= far.max() * (1.0 - MODEL_TIE))[0]
    return Choice(cells, indexes, seconds)


def design_powers(report, search, build):
    # One block per cell, so each cell's final values are its power words
    powers = {}
    for (cell, _, _), seq in zip(schedule.correlation_order(1, build), search.correlations):
        re, im = (part.astype(np.int64) for part in report.outputs[seq])
        exponent = 2 * report.finished[seq].out_exp + ref.POWER_SHIFT
        powers[cell] = (ref.round_shift(re * re + im * im, ref.POWER_SHIFT), exponent)
    return powers


def design_choice(powers, build):
    # Cells compare by normalised peak, as detect compares them with the job best
    keys = {cell: ref.normalised_key(int(row.max()), exp) for cell, (row, exp) in powers.items()}
    best = max(keys.values())
    cells = sorted(cell for cell, key in keys.items() if key == best)
    row = powers[cells[0]][0]
    value = int(row.max())
    indexes = np.nonzero(row == value)[0]
    far = np.where(ref.circular_outside(build.points, indexes[0], build.exclusion), row, -1)
    second_value = int(far.max())
    seconds = np.nonzero(far == second_value)[0]
    return Choice(cells, indexes, seconds, value, second_value)


def check_tie(outcome, label, intents, want, seen, build):
    """The tie aimed at must be in the design's own powers, as in the model."""
    if not seen.value:
        outcome.fail("%s: the design's peak power is zero" % label)
    if seen.cells != want.cells:
        outcome.fail("%s: design ties cells %s at the peak, model %s" % (
            label, short(seen.cells), short(want.cells)))
    if seen.indexes != want.indexes:
        outcome.fail("%s: design ties peak indexes %s, model %s" % (
            label, short(seen.indexes), short(want.indexes)))
    if seen.seconds != want.seconds:
        outcome.fail("%s: design ties second indexes %s, model %s" % (
            label, short(seen.seconds), short(want.seconds)))
    if CELL_TIE in intents and len(seen.cells) < 2:
        outcome.fail("%s: no tie between cells at the peak" % label)
    lane = [i for i in seen.indexes if lane_of(i, build) == lane_of(seen.index, build)]
    if PEAK_LANE in intents and len(lane) < 2:
        outcome.fail("%s: peak index %d ties with no other index of lane %d" % (
            label, seen.index, lane_of(seen.index, build)))
    lane = [i for i in seen.seconds if lane_of(i, build) == lane_of(seen.second, build)]
    if SECOND_LANE in intents and len(lane) < 2:
        outcome.fail("%s: second index %d ties with no other index of lane %d outside the "
                     "exclusion" % (label, seen.second, lane_of(seen.second, build)))


def check_fields(outcome, job, want):
    record = job.record
    if record is None or record.status != job.expected.status:
        return
    for name, seen, value in (("PEAK_CELL", record.peak_cell, want.cell),
                              ("PEAK_INDEX", record.peak_index, want.index),
                              ("SECOND_INDEX", record.second_index, want.second)):
        if seen != value:
            outcome.fail("%s: %s %d, tie rule on the model's ties %d" % (
                job.describe(), name, seen, value))


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
def run_ties(base, ctx, name, wideband, jobs):
    """jobs: (label, block, prn, centre word, intents), one block each"""
    model = base.model
    outcome = base.Outcome(name)
    case = base.new_case(ctx, name, wideband)
    host = case.host
    build = case.build

    host.setup()
    codes = {prn: host.code(prn) for prn in sorted({job[2] for job in jobs})}
    host.one_shot(np.concatenate([job[1] for job in jobs]))
    host.submit([host.descriptor(k, 1, codes[job[2]], centre=job[3])
                 for k, job in enumerate(jobs)], label=[job[0] for job in jobs])
    host.wait_records(base.job_budget(build, len(jobs)))
    case.run(outcome)
    if case.log is None:
        return outcome

    # Expected positions from the model's ties and the tie rule
    wanted = []
    for job in host.jobs:
        want = model_choice(job.result.grid, build)
        wanted.append(want)
        outcome.note("%s: model ties %s" % (job.label, want.describe()))

    # The design's powers at the peak, before the exact check releases them
    report = case.transforms
    if report is None or report.outputs is None:
        outcome.fail("no captured correlation outputs to find the ties in")
    else:
        searches, _ = exact.searches_of(report, case.log.reset_cycles())
        if len(searches) != len(jobs):
            outcome.fail("%d searches captured for %d jobs" % (len(searches), len(jobs)))
        for job, search, want, entry in zip(host.jobs, searches, wanted, jobs):
            if search.prn != job.prn or len(search.correlations) != model.CELLS:
                outcome.fail("%s: captured search of prn %s with %d correlation transforms" % (
                    job.label, search.prn, len(search.correlations)))
                continue
            seen = design_choice(design_powers(report, search, build), build)
            outcome.note("%s: design ties %s at power word %d, second %d" % (
                job.label, seen.describe(), seen.value, seen.second_value))
            check_tie(outcome, job.label, entry[4], want, seen, build)

    case.check_records(outcome)
    for job, want in zip(host.jobs, wanted):
        check_fields(outcome, job, want)
        if job.record is not None:
            outcome.note("%s: record cell %d index %d, second index %d" % (
                job.label, job.record.peak_cell, job.record.peak_index,
                job.record.second_index))
    return outcome


def test_ties(base, ctx):
    build = base.model.build_of(False)
    constant = base.scenario.CONSTANT_PRN
    jobs = [("cells 15 and 26", square_block(build, 3), constant, 0,
             [CELL_TIE, PEAK_LANE, SECOND_LANE]),
            ("indexes 100 and 725 in lane 0", periodic_block(base, build, 7, 100), 7,
             build.offset_word, [PEAK_LANE]),
            ("second indexes 1125 and 1750 in lane 1", periodic_block(base, build, 7, 500), 7,
             build.offset_word, [SECOND_LANE])]
    return run_ties(base, ctx, "ties", False, jobs)


def test_wb_ties(base, ctx):
    build = base.model.build_of(True)
    jobs = [("cells 15 and 26", square_block(build, 3), base.scenario.CONSTANT_PRN, 0,
             [CELL_TIE, PEAK_LANE, SECOND_LANE])]
    return run_ties(base, ctx, "wb_ties", True, jobs)


def test_wb_lane_ties(base, ctx):
    build = base.model.build_of(True)
    jobs = [("indexes 100 to 3850 in lane 0", periodic_block(base, build, 7, 100), 7,
             build.offset_word, [PEAK_LANE, SECOND_LANE])]
    return run_ties(base, ctx, "wb_lane_ties", True, jobs)


# -----------------------------------------------------------------------------
# Self-test on made-up powers
# -----------------------------------------------------------------------------
def self_test(base):
    """The tie checks must fail where the tie aimed at is missing."""
    model = base.model
    build = model.build_of(False)
    problems = []

    def powers(peaks, seconds=()):
        rows = {cell: (np.full(build.points, 10, dtype=np.int64), 0)
                for cell in range(model.CELLS)}
        for cell, index, value in list(peaks) + list(seconds):
            rows[cell][0][index] = value
        return rows

    def failures(intents, rows, want):
        probe = base.Outcome("tie self-test")
        check_tie(probe, "made-up job", intents, want, design_choice(rows, build), build)
        return probe.failures

    tied = powers([(6, 100, 900), (34, 100, 900), (6, 725, 900), (34, 725, 900),
                   (6, 1125, 800), (6, 1750, 800)])
    want = design_choice(tied, build)
    if (want.cells, want.indexes, want.seconds) != ([6, 34], [100, 725], [725]):
        problems.append("tie self-test: made-up ties give %s" % want.describe())
    if failures([CELL_TIE, PEAK_LANE], tied, want):
        problems.append("tie self-test fails a job with the ties aimed at")
    cases = [([CELL_TIE], powers([(6, 100, 900), (34, 100, 899)]), "cells"),
             ([PEAK_LANE], powers([(6, 100, 900), (6, 1350, 900)]), "peak lane"),
             ([SECOND_LANE], powers([(6, 100, 900), (6, 725, 800), (6, 1750, 800)]),
              "second lane")]
    for intents, rows, text in cases:
        if not failures(intents, rows, design_choice(rows, build)):
            problems.append("tie self-test passes a job without a %s tie" % text)
    if not failures([CELL_TIE], powers([(6, 100, 900), (34, 100, 899)]), want):
        problems.append("tie self-test passes a job whose ties differ from the model's")

    record = SimpleNamespace(status=model.OK, peak_cell=34, peak_index=100, second_index=725)
    job = SimpleNamespace(record=record, expected=SimpleNamespace(status=model.OK),
                          describe=lambda: "made-up job")
    probe = base.Outcome("tie self-test")
    check_fields(probe, job, want)
    if not any("PEAK_CELL 34" in line for line in probe.failures):
        problems.append("tie self-test passes the higher cell of a tie")
    return problems


def tests(base):
    return [
        ("ties", lambda ctx: test_ties(base, ctx), False,
         "ties of nonzero powers between cells and within lane lists"),
        ("wb_ties", lambda ctx: test_wb_ties(base, ctx), False,
         "wideband tie of nonzero powers between cells"),
        ("wb_lane_ties", lambda ctx: test_wb_lane_ties(base, ctx), False,
         "wideband ties of nonzero powers within lane lists"),
    ]

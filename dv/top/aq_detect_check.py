# =============================================================================
# aq_detect_check.py  Exact detect check of the top-level records
# =============================================================================

import bisect
import time
from types import SimpleNamespace

import numpy as np

import aq_detect_ref as ref
import aq_model as model
import aq_schedule as schedule

# Both builds have N = N1 x 5^4
R5_DIGITS = 4
HELD_EXPONENTS = (ref.EXP_MIN, ref.EXP_MAX)

REQUIRED = "required"
OPTIONAL = "optional"

# Record field, record attribute, reference attribute
FIELDS = (("PEAK", "peak", "peak_mant"),
          ("PEAK_INDEX", "peak_index", "peak_index"),
          ("PEAK_CELL", "peak_cell", "peak_cell"),
          ("EXP", "exp", "power_exp"),
          ("SECOND", "second", "second_mant"),
          ("SECOND_INDEX", "second_index", "second_index"),
          ("FLOOR", "floor", "floor_mant"))
FLAGS = (("DETECT", model.FLAG_DETECT, "detected"),
         ("ZERO_POWER", model.FLAG_ZERO_POWER, "zero_power"))

DETECT_BUILDS = {False: ref.Build(False, R5_DIGITS), True: ref.Build(True, R5_DIGITS)}


# -----------------------------------------------------------------------------
# Searches in the transform report
# -----------------------------------------------------------------------------
class Search:
    def __init__(self, seq, prn, start, segment):
        self.seq = seq
        self.prn = prn
        self.start = start
        self.segment = segment
        self.members = [seq]
        self.correlations = []

    def describe(self):
        return "search of prn %s from transform %d (%d correlation transforms)" % (
            self.prn, self.seq, len(self.correlations))


def searches_of(report, resets):
    # A code transform opens each search, and an engine reset ends it
    searches = []
    stray = []
    for seq, _, label in report.sequence:
        info = report.finished[seq]
        kind = info.kind
        segment = bisect.bisect_left(resets, info.start)
        if kind == schedule.CODE:
            searches.append(Search(seq, int(label.split(":")[1]), info.start, segment))
        elif searches and searches[-1].segment == segment:
            searches[-1].members.append(seq)
            if kind == schedule.CORRELATION:
                searches[-1].correlations.append(seq)
        elif kind == schedule.CORRELATION:
            stray.append(seq)
    return searches, stray


def role_of(job):
    # Only OK and ABORTED jobs run transforms, and only an OK record is checked
    if job.status not in (model.OK, model.ABORTED) or job.prn is None:
        return None
    if job.status == model.OK and job.record is not None and job.record.status == model.OK:
        return REQUIRED
    return OPTIONAL


def fits(job, role, search):
    if search.prn != job.prn:
        return False
    count = model.CELLS * job.desc.blocks
    if role == REQUIRED:
        return len(search.correlations) == count
    return len(search.correlations) <= count


def align(jobs, searches):
    """Search of each job in submission order, or None when no alignment exists."""
    roles = [role_of(job) for job in jobs]
    memo = {}

    def solve(i, j):
        if i == len(jobs):
            return [] if j == len(searches) else None
        if (i, j) in memo:
            return memo[(i, j)]
        answer = None
        role = roles[i]
        if role is not None and j < len(searches) and fits(jobs[i], role, searches[j]):
            rest = solve(i + 1, j + 1)
            if rest is not None:
                answer = [searches[j]] + rest
        if answer is None and role != REQUIRED:
            rest = solve(i + 1, j)
            if rest is not None:
                answer = [None] + rest
        memo[(i, j)] = answer
        return answer

    return solve(0, 0)


# -----------------------------------------------------------------------------
# Reference record of one search
# -----------------------------------------------------------------------------
def detect_inputs(report, search, blocks, build):
    order = schedule.correlation_order(blocks, build)
    for (cell, slot, block), seq in zip(order, search.correlations):
        re, im = report.outputs[seq]
        info = report.finished[seq]
        yield ref.Transform(cell, slot, block == 0, block == blocks - 1, re, im, info.out_exp,
                            info.done_sat)


def saturation(report, search, result, earlier_store_sat):
    """Expected SATURATED, or None when the ports cannot decide it."""
    members = [report.finished[seq] for seq in search.members]
    if result.saturated or any(info.done_sat or info.store_sat for info in members):
        return True

    # A held source exponent or an earlier clipped spectrum may set read_sat unseen
    held = any(info.in_exp in HELD_EXPONENTS for info in members
               if info.kind == schedule.CORRELATION)
    if held or earlier_store_sat:
        return None
    return False


def compare(job, result, saturated):
    record = job.record
    errors = []
    for name, field, attribute in FIELDS:
        seen = getattr(record, field)
        want = getattr(result, attribute)
        if seen != want:
            errors.append("%s %d, reference %d" % (name, seen, want))
    for name, mask, attribute in FLAGS:
        seen = int(bool(record.flags & mask))
        want = int(getattr(result, attribute))
        if seen != want:
            errors.append("%s %d, reference %d" % (name, seen, want))
    if saturated is not None:
        seen = int(bool(record.flags & model.FLAG_SATURATED))
        if seen != int(saturated):
            errors.append("SATURATED %d, reference %d" % (seen, int(saturated)))
    return errors


# -----------------------------------------------------------------------------
# Check of every record of a run
# -----------------------------------------------------------------------------
def check(outcome, name, jobs, report, resets, build):
    started = time.process_time()
    detect_build = DETECT_BUILDS[build.wideband]
    searches, stray = searches_of(report, resets)
    for seq in stray[:5]:
        outcome.fail("exact detect check: correlation transform %d belongs to no search" % seq)

    checked = 0
    uncertain = []
    skipped = {}
    segments = sorted({job.segment for job in jobs} | {s.segment for s in searches})
    for segment in segments:
        group = [job for job in jobs if job.segment == segment]
        found = [s for s in searches if s.segment == segment]
        owners = align(group, found)
        if owners is None:
            outcome.fail("exact detect check: the %d searches of reset segment %d (%s) do not "
                         "match its jobs" % (len(found), segment,
                                            ", ".join(s.describe() for s in found) or "none"))
            for job in group:
                if role_of(job) == REQUIRED:
                    outcome.fail("%s: exact detect check: no captured search with %d "
                                 "correlation transforms" % (job.describe(),
                                                             model.CELLS * job.desc.blocks))
            continue

        for job, search in zip(group, owners):
            if role_of(job) != REQUIRED:
                if job.record is None:
                    status = "no record"
                elif job.record.status == model.OK:
                    status = "OK against an expected %s" % model.STATUS_NAMES[job.status]
                else:
                    status = job.record.status_name()
                skipped[status] = skipped.get(status, 0) + 1
            else:
                if any(report.outputs[seq][0].size != build.points
                       for seq in search.correlations):
                    outcome.fail("%s: exact detect check: a correlation transform is not %d "
                                 "points" % (job.describe(), build.points))
                    continue
                earlier_store_sat = any(
                    info.kind != schedule.CORRELATION and info.store_sat
                    and info.start < search.start
                    and bisect.bisect_left(resets, info.start) == segment
                    for info in report.finished.values())
                result = ref.fixed_search(detect_build,
                                          detect_inputs(report, search, job.desc.blocks, build),
                                          job.desc.ratio)
                saturated = saturation(report, search, result, earlier_store_sat)
                if saturated is None:
                    uncertain.append(job)
                for error in compare(job, result, saturated):
                    outcome.fail("%s: exact detect check: %s" % (job.describe(), error))
                checked += 1

    for job in uncertain:
        outcome.note("%s: SATURATED not checked exactly, because a held source exponent or an "
                     "earlier clipped spectrum may set it" % job.describe())
    if skipped:
        counts = ", ".join("%s %d" % item for item in sorted(skipped.items()))
        outcome.note("%s: jobs with no OK record, so not checked exactly: %s" % (name, counts))
    outcome.note("%s: OK records checked against the exact detect reference: %d, in %.2f s" % (
        name, checked, time.process_time() - started))
    return checked


def check_case(outcome, case):
    jobs = case.host.jobs
    wanted = [job for job in jobs if role_of(job) == REQUIRED]
    if case.ctx.gate:
        outcome.note("%s: gate level, %d OK records compared with the float64 model only, "
                     "not with the exact detect reference" % (case.name, len(wanted)))
        return
    report = case.transforms
    if report is None or report.outputs is None:
        for job in wanted:
            outcome.fail("%s: exact detect check: no captured correlation transforms" %
                         job.describe())
        return
    check(outcome, case.name, jobs, report, case.log.reset_cycles(), case.build)

    # The outputs are large, and every record of the case has now been checked
    report.release_outputs()


# -----------------------------------------------------------------------------
# Self-test on made-up transforms
# -----------------------------------------------------------------------------
def _report(searches):
    # searches: (prn, correlation outputs) with outputs a list of (re, im, out_exp)
    report = SimpleNamespace(sequence=[], finished={}, outputs={})
    seq = 0
    for prn, outputs in searches:
        report.sequence.append((seq, schedule.CODE, "code:%d" % prn))
        report.finished[seq] = SimpleNamespace(kind=schedule.CODE, start=1000 * seq, in_exp=0,
                                               out_exp=0, done_sat=False, store_sat=False)
        seq += 1
        for re, im, out_exp in outputs:
            report.sequence.append((seq, schedule.CORRELATION, None))
            report.finished[seq] = SimpleNamespace(kind=schedule.CORRELATION, start=1000 * seq,
                                                   in_exp=-20, out_exp=out_exp, done_sat=False,
                                                   store_sat=False)
            report.outputs[seq] = (re, im)
            seq += 1
    return report


def _job(blocks, prn, result, seq, status=model.OK):
    desc = model.Descriptor(0, blocks, 0, 0x0E00, 0x30000000)
    record = None
    if result is not None:
        record = model.Record(status=model.OK, seq=seq, peak=result.peak_mant,
                              peak_index=result.peak_index, peak_cell=result.peak_cell,
                              exp=result.power_exp, second=result.second_mant,
                              second_index=result.second_index, floor=result.floor_mant,
                              flags=(model.FLAG_DETECT if result.detected else 0)
                              | (model.FLAG_ZERO_POWER if result.zero_power else 0))
    job = SimpleNamespace(segment=0, status=status, record=record, prn=prn, desc=desc, seq=seq)
    job.describe = lambda: "self-test job %d" % seq
    return job


def self_test(new_outcome):
    problems = []
    build = model.build_of(False)
    detect_build = DETECT_BUILDS[False]
    rng = np.random.default_rng(3)

    # One T = 2 job, with a tie of equal largest values in cells 5 and 36
    blocks = 2
    outputs = []
    for cell, slot, block in schedule.correlation_order(blocks, build):
        re = rng.integers(-3000, 3000, build.points).astype(np.int32)
        im = rng.integers(-3000, 3000, build.points).astype(np.int32)
        if cell in (5, 36):
            re[1200] = im[1200] = 200000
        outputs.append((re, im, 3 + block))
    report = _report([(9, []), (7, outputs)])
    searches, _ = searches_of(report, [])
    result = ref.fixed_search(detect_build, detect_inputs(report, searches[1], blocks, build),
                              0x0E00)
    if (result.peak_cell, result.peak_index) != (5, 1200):
        problems.append("exact check self-test: tie gives cell %d index %d, not 5 and 1200" % (
            result.peak_cell, result.peak_index))

    # An aborted job with an empty search, then the OK job
    aborted = _job(1, 9, None, 0, model.ABORTED)
    good = _job(blocks, 7, result, 1)
    probe = new_outcome()
    if check(probe, "self-test", [aborted, good], report, [], build) != 1 or probe.failures:
        problems.append("exact check self-test fails a correct record: %s" % probe.failures)

    # Each changed field must fail and be named
    for name, field, _ in FIELDS:
        job = _job(blocks, 7, result, 1)
        setattr(job.record, field, getattr(job.record, field) + 1)
        probe = new_outcome()
        check(probe, "self-test", [aborted, job], report, [], build)
        if not any(" %s " % name in line for line in probe.failures):
            problems.append("exact check self-test passes a wrong %s" % name)
    job = _job(blocks, 7, result, 1)
    job.record.peak_cell = 36
    probe = new_outcome()
    check(probe, "self-test", [aborted, job], report, [], build)
    if not any("PEAK_CELL 36, reference 5" in line for line in probe.failures):
        problems.append("exact check self-test passes the higher cell of a tie")
    job = _job(blocks, 7, result, 1)
    job.record.flags ^= model.FLAG_DETECT
    probe = new_outcome()
    check(probe, "self-test", [aborted, job], report, [], build)
    if not any("DETECT" in line for line in probe.failures):
        problems.append("exact check self-test passes a wrong DETECT")

    # A job whose search is missing or short must fail
    for searches_given in ([(9, [])], [(9, []), (7, outputs[:-1])]):
        probe = new_outcome()
        short = _report(searches_given)
        check(probe, "self-test", [aborted, _job(blocks, 7, result, 1)], short, [], build)
        if not probe.failures:
            problems.append("exact check self-test passes a job with %d of %d correlation "
                            "transforms" % (len(searches_given[-1][1]), len(outputs)))
    return problems

#!/usr/bin/env python3
# =============================================================================
# top_mutant_tests.py  Top-level tests added for surviving mutants
# =============================================================================

import argparse
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "top"))

import run_top_tests as top  # noqa: E402

model = top.model
scenario = top.scenario


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_zero_power(ctx):
    """All-zero input raises ZERO_POWER in the record, in IRQ_STATUS and on irq."""
    # Narrowband samples are never zero, so only the wideband build can give a zero grid
    outcome = top.Outcome("zero_power")
    case = top.new_case(ctx, "zero_power", wideband=True)
    host = case.host
    build = case.build
    host.setup(irq_enable=top.IRQ_ZERO_POWER)
    code = host.code(4)
    host.one_shot(scenario.constant_stream(build, 0, 1))
    host.read(top.IRQ_STATUS, 0, top.IRQ_ZERO_POWER)
    host.submit(host.descriptor(0, 1, code), label="all-zero input")
    host.wait_records(top.job_budget(build))
    host.read(top.IRQ_STATUS, top.IRQ_ZERO_POWER, top.IRQ_ZERO_POWER)
    host.cmd("IRQ", 1)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    # The scenario must give the model a zero grid
    for job in host.jobs:
        if job.result is None or not job.result.zero_power or job.result.detect:
            outcome.fail("scenario: model of '%s' gives no zero power" % job.label)
        elif not job.expected.flags & model.FLAG_ZERO_POWER:
            outcome.fail("scenario: expected record of '%s' has no ZERO_POWER" % job.label)
    return outcome


def test_abort_waiting(ctx):
    """An abort of a job that waits for its block gives an ABORTED record."""
    outcome = top.Outcome("abort_waiting")
    case = top.new_case(ctx, "abort_waiting")
    host = case.host
    build = case.build
    sats = top.satellites_basic(build, cn0=47.0)
    host.setup(irq_enable=top.IRQ_ABORT_DROPPED)
    code = host.code(sats[0].prn)

    # Half of block 0 arrives, so a job on block 1 waits
    host.start_capture(top.CAP_CONTINUOUS)
    file = host.add_samples(scenario.stream(build, sats, 1, seed=141))
    host.fe_wait(host.play(file, 0, build.points // 2))
    target = host.seq
    host.submit(host.descriptor(1, 1, code), status=model.ABORTED,
                label="aborted while waiting for its block")
    host.wait(20000)
    host.read(top.STATUS, top.BUSY, top.BUSY)
    host.read(top.RES_PROD, 0, top.MASK16)

    host.abort()
    host.read(top.ABORT_SEQ, target)
    host.wait_records()
    host.read(top.IRQ_STATUS, 0, top.IRQ_ABORT_DROPPED)
    host.write(top.CAP_CTRL, top.CAP_STOP)
    host.read(top.STATUS, 0, top.CAPTURE_RUNNING)
    case.run(outcome, expect_transforms=False)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    return outcome


TESTS = {
    "abort_waiting": test_abort_waiting,
    "zero_power": test_zero_power,
}


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="top-level tests added for surviving mutants")
    parser.add_argument("tests", nargs="+", choices=sorted(TESTS))
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "top_mutants")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--wall-limit", type=int, default=3600)
    parser.add_argument("--no-coverage", action="store_true",
                        help="use a model without coverage, which simulates twice as fast")
    parser.add_argument("--quick-build", action="store_true",
                        help="with --no-coverage, compile the model at -O1")
    args = parser.parse_args()

    # Settings of the top-level runner that these tests do not change
    args.build_dir = args.build_dir.resolve()
    args.jobs = max(1, min(args.jobs, 2))
    args.seed = top.SIM_SEED
    args.keep = False
    args.count = None
    args.batches = 1
    args.speed_blocks = list(top.SPEED_BLOCKS)
    args.standin = []
    ctx = top.Context(args)

    failed = 0
    for name in args.tests:
        started = time.time()
        try:
            outcome = TESTS[name](ctx)
        except Exception as error:  # a crash is a failure, never a skip
            outcome = top.Outcome(name)
            outcome.fail("test crashed: %s: %s" % (type(error).__name__, error))
        for line in outcome.notes:
            print("  %s" % line)
        for line in outcome.figures:
            print("FIGURE: %s" % line)
        for line in outcome.failures[:40]:
            print("  %s" % line)
        print("%s %s (%.0f s)" % ("FAIL" if outcome.failures else "PASS", name,
                                  time.time() - started), flush=True)
        failed += bool(outcome.failures)
    print("%d passed, %d failed" % (len(args.tests) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

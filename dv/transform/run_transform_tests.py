#!/usr/bin/env python3
# =============================================================================
# run_transform_tests.py  Build, run and check the transform tests
# =============================================================================

import argparse
import fcntl
import hashlib
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

import aq_xf_ref as ref  # noqa: E402

# -----------------------------------------------------------------------------
# Targets and tolerances
# -----------------------------------------------------------------------------
SQNR_MIN_DB = 70.0
CYCLES_5000 = 6000
CYCLES_20000 = 27500

# Impulse and constant vectors put all their energy in one point, so a single
# wrong bin cannot hide in the SQNR sum. Bins are also checked one by one:
# an impulse bin must be within 2^-10 of the impulse magnitude, and a constant
# input must give bin 0 within 2^-12 and every other bin below 2^-12 of bin 0.
# The 20-bit words hold these values to 2^-19, so the margin is 128 to 512 LSB.
IMPULSE_BIN_TOL = 2.0 ** -10
CONSTANT_BIN_TOL = 2.0 ** -12

SIZES = {
    "8x25": (8, 2),
    "8x125": (8, 3),
    "32x25": (32, 2),
    "8x625": (8, 4),
    "32x625": (32, 4),
}

SIM_TIMEOUT_S = 1800
SIM_SEED = 7


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def file_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            entries += file_list(REPO / line[3:].strip())
        elif line and not line.startswith("-"):
            entries.append(REPO / line)
    return entries


def design_sources(args):
    shared = [REPO / "rtl" / "pkg" / "aq_pkg.sv",
              REPO / "rtl" / "if" / "aq_lane_if.sv",
              REPO / "rtl" / "if" / "aq_xform_ctl_if.sv"]
    if args.design:
        files = []
        for item in args.design:
            path = Path(item).resolve()
            files += sorted(path.glob("*.sv")) if path.is_dir() else [path]
        return shared + files

    # Project file lists first, then the transform folder if the lists do not name it yet
    listed = []
    for name in ("rtl/aq_rtl.f", "dv/aq_chk.f"):
        if (REPO / name).exists():
            listed += file_list(REPO / name)
    folders = [REPO / "rtl" / part for part in ("pkg", "if", "common", "transform")]
    files = []
    for path in listed:
        if path.parent in folders and path not in files:
            files.append(path)
    transform = REPO / "rtl" / "transform"
    if transform / "aq_transform.sv" not in files:
        files += [path for path in sorted(transform.glob("*.sv")) if path not in files]
    if transform / "aq_transform.sv" not in files:
        raise SystemExit("FAIL: rtl/transform/aq_transform.sv not found")
    files = [path for path in files if path not in shared]
    packages = [path for path in files if path.name.endswith("_pkg.sv")]
    return shared + packages + [path for path in files if path not in packages]


def build(args, size):
    n1, digits = SIZES[size]
    folder = args.build_dir / ("tb_" + size)
    folder.mkdir(parents=True, exist_ok=True)
    sources = design_sources(args)
    sources += [REPO / "dv" / "transform" / "tb_transform.sv"]
    command = ["verilator", "--binary", "--timing", "--assert", "-O3",
               "--coverage-line", "--coverage-user",
               "--x-assign", "unique", "--timescale", "1ns/1ps", "--x-initial", "unique",
               "-Wno-fatal", "-j", "2",
               "--top-module", "tb_transform",
               "-GN1=%d" % n1, "-GR5_DIGITS=%d" % digits,
               "--output-split", "4000",
               "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1",
               "--Mdir", str(folder / "obj"), "-o", "tb_transform"]
    command += [str(path) for path in sources]

    # Tests of one size may run at once: the first builds, the others wait
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return build_locked(args, size, folder, command, sources)


def build_locked(args, size, folder, command, sources):
    digest = hashlib.sha256(" ".join(command).encode())
    for path in sources:
        digest.update(path.read_bytes())
    stamp = folder / "build.stamp"
    binary = folder / "obj" / "tb_transform"
    if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        return binary
    if stamp.exists():
        stamp.unlink()

    # The Verilator runtime is the same in every size, so ccache saves most of
    # its compile time after the first build.
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", str(args.build_dir / "ccache"))

    print("build %s" % size, flush=True)
    started = time.time()
    with open(folder / "build.log", "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, cwd=folder,
                               env=environment)
    if code != 0 or not binary.exists():
        raise SystemExit("FAIL: build %s, see %s" % (size, folder / "build.log"))
    stamp.write_text(digest.hexdigest())
    print("build %s took %.0f s" % (size, time.time() - started), flush=True)
    return binary


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
def coverage_file(results, name):
    """Data file of one simulation, in the runner's coverage folder when it gives one."""
    folder = os.environ.get("AQ_COVERAGE_DIR")
    if not folder:
        return results.with_suffix(".dat")
    Path(folder).mkdir(parents=True, exist_ok=True)
    return Path(folder) / (name + ".dat")


def simulate(binary, folder, tag, n, jobs):
    vectors = folder / (tag + ".vec")
    results = folder / (tag + ".out")
    log_path = folder / (tag + ".log")
    ref.write_jobs(vectors, n, jobs)
    if results.exists():
        results.unlink()
    command = [str(binary), "+vectors=" + str(vectors), "+results=" + str(results),
               "+verilator+rand+reset+2", "+verilator+seed+%d" % SIM_SEED,
               "+verilator+coverage+file+%s" % coverage_file(results, folder.name + "_" + tag)]
    command += os.environ.get("AQ_SIM_PLUSARGS", "").split()
    with open(log_path, "w") as log:
        try:
            code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=SIM_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            code = "timeout"
    text = log_path.read_text()
    problems = []
    if code != 0:
        problems.append("simulation exit %s" % code)
    if "tb_transform: PASS" not in text:
        problems.append("no PASS line")
    found = []
    if results.exists():
        try:
            found = ref.read_results(results, n)
        except ValueError as error:
            problems.append(str(error))
    if len(found) != len(jobs):
        problems.append("%d of %d results" % (len(found), len(jobs)))
    elif [result.job for result in found] != list(range(len(jobs))):
        problems.append("results out of order")
    if problems:
        tail = [line for line in text.splitlines() if "ERROR" in line or "%" in line][:12]
        for line in tail:
            print("    " + line)
    return found, problems, log_path


def run_size(args, size, tag, jobs, split=1):
    n = ref.points(*SIZES[size])
    binary = build(args, size)
    folder = binary.parent.parent
    parts = [jobs[index::split] for index in range(split)]
    with ThreadPoolExecutor(max_workers=max(1, min(split, args.jobs))) as pool:
        futures = [pool.submit(simulate, binary, folder, "%s_%d" % (tag, index), n, part)
                   for index, part in enumerate(parts)]
        outcomes = [future.result() for future in futures]
    results = [None] * len(jobs)
    problems = []
    for index, (found, part_problems, log_path) in enumerate(outcomes):
        for problem in part_problems:
            problems.append("%s: %s (%s)" % (tag, problem, log_path))
        for position, result in enumerate(found):
            results[index + position * split] = result
    return results, problems


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
class Check:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.figures = []

    def fail(self, text):
        self.failures.append(text)

    def figure(self, text):
        self.figures.append(text)

    def finish(self):
        for text in self.figures:
            print("FIGURE: %s %s" % (self.name, text))
        for text in self.failures[:40]:
            print("  FAIL %s" % text)
        if len(self.failures) > 40:
            print("  ... %d more failures" % (len(self.failures) - 40))
        print("%s: %s" % (self.name, "FAIL" if self.failures else "PASS"), flush=True)
        return not self.failures


def describe(job):
    return "%s (in_shift %d, in_exp %d)" % (job.label, job.in_shift, job.in_exp)


def job_sqnr(job, result):
    expected = ref.reference(job.re, job.im, job.in_exp)
    seen = ref.hardware_spectrum(result.out_re, result.out_im, result.out_exp)
    return ref.sqnr_db(expected, seen), expected, seen


def check_accuracy(check, job, result, expect_sat=False):
    if result is None:
        check.fail("%s: no result" % describe(job))
        return None
    if result.aborted:
        check.fail("%s: closed by a reset" % describe(job))
        return None
    if bool(result.done_sat) != expect_sat:
        check.fail("%s: done_sat %d, expected %d" % (describe(job), result.done_sat, expect_sat))
    if expect_sat:
        return None
    sqnr, expected, seen = job_sqnr(job, result)
    if not sqnr >= SQNR_MIN_DB:
        check.fail("%s: SQNR %.2f dB below %.0f dB (out_exp %d)" % (describe(job), sqnr,
                                                                   SQNR_MIN_DB, result.out_exp))
    return sqnr, expected, seen


# -----------------------------------------------------------------------------
# Test 1 and 2: full-scale SQNR and speed
# -----------------------------------------------------------------------------
def full_scale_jobs(n, count, seed):
    jobs = []
    clipped_total = 0
    for index in range(count):
        rng = np.random.default_rng([seed, index])
        if index < count // 2:
            re, im = ref.uniform_vector(rng, n)
            label = "uniform %d" % index
        else:
            re, im, clipped = ref.gaussian_vector(rng, n)
            clipped_total += clipped
            label = "gaussian %d" % (index - count // 2)
        jobs.append(ref.Job(re, im, label=label, seed=index + 1))
    return jobs, clipped_total


def test_sqnr(args, size, budget, name):
    check = Check(name)
    n = ref.points(*SIZES[size])
    jobs, clipped = full_scale_jobs(n, 200, 5000 if size == "8x625" else 20000)
    results, problems = run_size(args, size, name, jobs, split=args.jobs)
    for problem in problems:
        check.fail(problem)
    sqnr = {"uniform": [], "gaussian": []}
    cycles = []
    for job, result in zip(jobs, results):
        outcome = check_accuracy(check, job, result)
        if outcome is None:
            continue
        sqnr[job.label.split()[0]].append(outcome[0])
        cycles.append(result.cycles)
        if result.cycles > budget:
            check.fail("%s: %d cycles, budget %d" % (describe(job), result.cycles, budget))
    periods = [later.start - earlier.start for earlier, later in zip(results, results[args.jobs:])
               if earlier is not None and later is not None]
    for kind, values in sqnr.items():
        if values:
            check.figure("%-8s %3d vectors  worst %.2f dB  mean %.2f dB" %
                         (kind, len(values), min(values), float(np.mean(values))))
    if cycles:
        check.figure("cycles first input to last output  max %d  min %d  (budget %d)" %
                     (max(cycles), min(cycles), budget))
    if periods:
        check.figure("start to start period  max %d  min %d" % (max(periods), min(periods)))
    check.figure("Gaussian sigma %.1f LSB, %d components clipped at input" %
                 (ref.GAUSS_SIGMA, clipped))
    if len(cycles) != len(jobs):
        check.fail("%d of %d vectors measured" % (len(cycles), len(jobs)))
    return check.finish()


# -----------------------------------------------------------------------------
# Test 3: reduced sizes with bubbles
# -----------------------------------------------------------------------------
def random_jobs(n, count, seed):
    rng = np.random.default_rng(seed)
    jobs = []
    for index in range(count):
        if index % 2 == 0:
            re, im = ref.uniform_vector(rng, n)
            label = "uniform %d" % index
        else:
            re, im, _ = ref.gaussian_vector(rng, n)
            label = "gaussian %d" % index
        jobs.append(ref.Job(re, im, label=label, seed=int(rng.integers(1, 1 << 30)),
                            bubble_permille=int(rng.choice([0, 50, 200, 500, 800])),
                            max_gap=int(rng.choice([1, 3, 16])),
                            start_delay=int(rng.choice([0, 0, 5, 37]))))
    return jobs


def test_reduced(args):
    check = Check("reduced")
    for number, size in enumerate(("8x25", "8x125", "32x25")):
        n = ref.points(*SIZES[size])
        jobs = random_jobs(n, 36, 300 + number)
        results, problems = run_size(args, size, "reduced", jobs)
        for problem in problems:
            check.fail(problem)
        values = []
        for job, result in zip(jobs, results):
            outcome = check_accuracy(check, job, result)
            if outcome is not None:
                values.append(outcome[0])
        if values:
            check.figure("%-6s %2d vectors  worst %.2f dB" % (size, len(values), min(values)))
        if len(values) != len(jobs):
            check.fail("%s: %d of %d vectors checked" % (size, len(values), len(jobs)))
    return check.finish()


# -----------------------------------------------------------------------------
# Test 4: corner vectors
# -----------------------------------------------------------------------------
def corner_jobs(n, with_exponent):
    rng = np.random.default_rng(400 + n)
    zeros = np.zeros(n, dtype=np.int64)
    beats = n // 5
    jobs = []

    def add(re, im, label, kind, **options):
        job = ref.Job(re, im, label=label, seed=len(jobs) + 1, **options)
        job.kind = kind
        jobs.append(job)
        return job

    add(zeros, zeros, "all zero", "zero")

    impulses = [(0, ref.DATA_MAX, 0), (1, ref.DATA_MIN, ref.DATA_MIN), (7, 0, ref.DATA_MAX),
                (beats, ref.DATA_MAX, ref.DATA_MIN), (n - 1, -300000, 411111),
                (int(rng.integers(n)), ref.DATA_MIN, 0)]
    for position, value_re, value_im in impulses:
        re, im = zeros.copy(), zeros.copy()
        re[position], im[position] = value_re, value_im
        add(re, im, "impulse at %d of (%d, %d)" % (position, value_re, value_im), "impulse")
    # Small impulse, first pass scaled up by 2^9
    re, im = zeros.copy(), zeros.copy()
    re[3], im[3] = 300, -200
    small = add(re, im, "impulse at 3 of (300, -200)", "impulse", in_shift=-9)

    for value_re, value_im in [(ref.DATA_MAX, 0), (ref.DATA_MIN, ref.DATA_MIN), (-123456, 234567)]:
        add(np.full(n, value_re), np.full(n, value_im),
            "constant (%d, %d)" % (value_re, value_im), "constant")

    for bin_index in [1, beats, n // 2, 3 * n // 8 + 1, int(rng.integers(n))]:
        for phase in [0.0, np.pi / 4, float(rng.uniform(0.0, 2.0 * np.pi))]:
            re, im = ref.corner_tone(n, bin_index, phase)
            add(re, im, "corner tone bin %d phase %.3f" % (bin_index, phase), "full")
    for index in range(2):
        re, im = ref.uniform_vector(rng, n)
        add(re, im, "uniform %d" % index, "full")
        re, im, _ = ref.gaussian_vector(rng, n)
        add(re, im, "gaussian %d" % index, "full")

    for in_shift in [0, 1]:
        re, im = ref.uniform_vector(rng, n)
        add(re, im, "uniform", "clip", in_shift=in_shift)
    add(np.full(n, ref.DATA_MIN), np.full(n, ref.DATA_MIN), "constant (-524288, -524288)",
        "clip", in_shift=2)

    if with_exponent:
        re, im = ref.uniform_vector(rng, n)
        base = add(re, im, "exponent base", "full")
        for in_exp in [5, -7]:
            job = add(re, im, "exponent %+d" % in_exp, "exponent", in_exp=in_exp)
            job.base = base
        for in_exp in [ref.EXP_MAX, ref.EXP_MAX - 4]:
            job = add(re, im, "exponent %+d, held high" % in_exp, "held", in_exp=in_exp)
            job.base = base

    # Exponent held at its bounds, exact for zeros and flagged otherwise
    add(zeros, zeros, "all zero, held low in later passes", "zero", in_exp=-100)
    add(zeros, zeros, "all zero, held low at start", "zero", in_exp=ref.EXP_MIN, in_shift=-9)
    re, im = zeros.copy(), zeros.copy()
    re[3] = 1
    add(re, im, "impulse at 3 of (1, 0) rounded to zero, held low", "zero", in_exp=-120,
        in_shift=5)
    job = add(small.re, small.im, "impulse at 3 of (300, -200), held low at start", "held",
              in_exp=ref.EXP_MIN, in_shift=-9)
    job.base = small
    base = add(re, im, "impulse at 3 of (1, 0)", "base", in_shift=0)
    job = add(re, im, "impulse at 3 of (1, 0), held low in pass 1", "held", in_exp=ref.EXP_MIN,
              in_shift=0)
    job.base = base
    return jobs


def check_corner(check, job, result, by_job, worst, size):
    if job.kind == "zero":
        if result.done_sat:
            check.fail("%s: done_sat set" % describe(job))
        if np.any(result.out_re) or np.any(result.out_im):
            count = int(np.count_nonzero(result.out_re) + np.count_nonzero(result.out_im))
            check.fail("%s: %d nonzero output components" % (describe(job), count))
        expected = ref.zero_out_exp(*SIZES[size], job.in_exp, job.in_shift)
        if result.out_exp != expected:
            check.fail("%s: out_exp %d, expected %d" % (describe(job), result.out_exp, expected))
        return
    if job.kind == "clip":
        check_accuracy(check, job, result, expect_sat=True)
        return
    if job.kind == "base":
        if result.done_sat:
            check.fail("%s: done_sat set" % describe(job))
        return
    if job.kind == "held":
        check_accuracy(check, job, result, expect_sat=True)
        base = by_job[id(job.base)]
        if base is None:
            check.fail("%s: no result for %s" % (describe(job), job.base.label))
        elif not (np.array_equal(result.out_re, base.out_re) and
                  np.array_equal(result.out_im, base.out_im)):
            check.fail("%s: mantissas differ from %s" % (describe(job), job.base.label))
        elif not (np.any(result.out_re) or np.any(result.out_im)):
            check.fail("%s: all outputs zero" % describe(job))
        return
    outcome = check_accuracy(check, job, result)
    if outcome is None:
        return
    sqnr, expected, seen = outcome
    worst["sqnr"] = min(worst["sqnr"], sqnr)
    error = np.abs(seen - expected)
    if job.kind == "impulse":
        magnitude = float(np.max(np.abs(expected)))
        relative = float(np.max(error)) / magnitude
        worst["impulse"] = max(worst["impulse"], relative)
        if relative > IMPULSE_BIN_TOL:
            k = int(np.argmax(error))
            check.fail("%s: bin %d error %.3g of impulse magnitude (tolerance %.3g), "
                       "expected %s seen %s" % (describe(job), k, relative, IMPULSE_BIN_TOL,
                                                expected[k], seen[k]))
    if job.kind == "constant":
        peak = abs(expected[0])
        if error[0] > CONSTANT_BIN_TOL * peak:
            check.fail("%s: bin 0 expected %s seen %s" % (describe(job), expected[0], seen[0]))
        leak = float(np.max(np.abs(seen[1:]))) / peak
        worst["constant"] = max(worst["constant"], leak, error[0] / peak)
        if leak > CONSTANT_BIN_TOL:
            k = 1 + int(np.argmax(np.abs(seen[1:])))
            check.fail("%s: bin %d holds %.3g of bin 0 (tolerance %.3g)" %
                       (describe(job), k, leak, CONSTANT_BIN_TOL))
    if job.kind == "exponent":
        base = by_job[id(job.base)]
        if result.out_exp - base.out_exp != job.in_exp:
            check.fail("%s: out_exp %d against %d at in_exp 0" %
                       (describe(job), result.out_exp, base.out_exp))
        if not (np.array_equal(result.out_re, base.out_re) and
                np.array_equal(result.out_im, base.out_im)):
            check.fail("%s: mantissas differ from in_exp 0" % describe(job))


def test_corners(args):
    check = Check("corners")
    for size in ("8x125", "8x625"):
        n = ref.points(*SIZES[size])
        jobs = corner_jobs(n, with_exponent=(size == "8x625"))
        results, problems = run_size(args, size, "corners", jobs)
        for problem in problems:
            check.fail(problem)
        by_job = {id(job): result for job, result in zip(jobs, results)}
        worst = {"sqnr": float("inf"), "impulse": 0.0, "constant": 0.0}
        for job, result in zip(jobs, results):
            if result is None:
                check.fail("%s at %s: no result" % (describe(job), size))
                continue
            before = len(check.failures)
            check_corner(check, job, result, by_job, worst, size)
            for position in range(before, len(check.failures)):
                check.failures[position] = "%s: %s" % (size, check.failures[position])
        check.figure("%-6s %2d vectors  worst SQNR %.2f dB  impulse bin error %.2g  "
                     "constant bin error %.2g" % (size, len(jobs), worst["sqnr"],
                                                  worst["impulse"], worst["constant"]))
    return check.finish()


# -----------------------------------------------------------------------------
# Test 5: input bubbles give identical results
# -----------------------------------------------------------------------------
BUBBLE_PATTERNS = [(0, 1, 0), (100, 1, 0), (500, 4, 3), (30, 200, 11), (900, 2, 0)]


def test_bubbles(args):
    check = Check("bubbles")
    size = "8x625"
    n = ref.points(*SIZES[size])
    rng = np.random.default_rng(500)
    vectors = []
    for index in range(4):
        if index % 2 == 0:
            re, im = ref.uniform_vector(rng, n)
        else:
            re, im, _ = ref.gaussian_vector(rng, n)
        vectors.append((re, im))
    jobs = []
    for permille, max_gap, delay in BUBBLE_PATTERNS:
        for index, (re, im) in enumerate(vectors):
            jobs.append(ref.Job(re, im, label="vector %d bubbles %d/1000 gap %d" %
                                (index, permille, max_gap),
                                bubble_permille=permille, max_gap=max_gap, start_delay=delay,
                                seed=int(rng.integers(1, 1 << 30))))
    results, problems = run_size(args, size, "bubbles", jobs)
    for problem in problems:
        check.fail(problem)
    count = len(vectors)
    compared = 0
    for position, (job, result) in enumerate(zip(jobs, results)):
        if result is None:
            check.fail("%s: no result" % describe(job))
            continue
        check_accuracy(check, job, result)
        base = results[position % count]
        if position < count or base is None:
            continue
        same = (result.out_exp == base.out_exp and result.done_sat == base.done_sat and
                np.array_equal(result.out_re, base.out_re) and
                np.array_equal(result.out_im, base.out_im))
        if not same:
            differ = int(np.count_nonzero((result.out_re != base.out_re) |
                                          (result.out_im != base.out_im)))
            check.fail("%s: differs from the run without bubbles (out_exp %d vs %d, "
                       "%d points differ)" % (describe(job), result.out_exp, base.out_exp, differ))
        compared += 1
    spans = [result.last_in - result.first_in + 1 for result in results if result is not None]
    check.figure("%d runs compared bit for bit, input spans %d to %d cycles" %
                 (compared, min(spans, default=0), max(spans, default=0)))
    if compared != len(jobs) - count:
        check.fail("%d of %d runs compared" % (compared, len(jobs) - count))
    return check.finish()


# -----------------------------------------------------------------------------
# Test 6: reset during a transform
# -----------------------------------------------------------------------------
def reset_jobs(n, seed):
    beats = n // 5
    rng = np.random.default_rng(seed)
    plan = [(ref.RESET_AFTER_INPUT_BEATS, 0), (ref.RESET_AFTER_INPUT_BEATS, beats // 2),
            (ref.RESET_AFTER_INPUT_BEATS, beats - 1), (ref.RESET_AFTER_LAST_INPUT, 0),
            (ref.RESET_AFTER_LAST_INPUT, 3), (ref.RESET_AFTER_LAST_INPUT, beats),
            (ref.RESET_AFTER_LAST_INPUT, 2 * beats), (ref.RESET_AFTER_OUTPUT_BEATS, 1),
            (ref.RESET_AFTER_OUTPUT_BEATS, beats // 2), (ref.RESET_AFTER_OUTPUT_BEATS, beats - 1)]
    jobs = []
    for number, (event, count) in enumerate(plan):
        re, im = ref.uniform_vector(rng, n)
        job = ref.Job(re, im, label="reset event %d after %d" % (event, count),
                      seed=2 * number + 1, reset_event=event, reset_count=count)
        job.kind = "reset"
        jobs.append(job)
        if number % 2 == 0:
            re, im = ref.uniform_vector(rng, n)
        else:
            re, im, _ = ref.gaussian_vector(rng, n)
        job = ref.Job(re, im, label="after reset %d" % number, seed=2 * number + 2,
                      bubble_permille=int(rng.choice([0, 200])), max_gap=3)
        job.kind = "full"
        jobs.append(job)
    return jobs


def test_reset(args):
    check = Check("reset")
    for size in ("8x125", "32x25", "8x625"):
        n = ref.points(*SIZES[size])
        beats = n // 5
        jobs = reset_jobs(n, 600 + n)
        results, problems = run_size(args, size, "reset", jobs)
        for problem in problems:
            check.fail(problem)
        phases = {"input": 0, "compute": 0, "output": 0, "after done": 0}
        values = []
        for job, result in zip(jobs, results):
            if result is None:
                check.fail("%s at %s: no result" % (describe(job), size))
                continue
            if job.kind == "reset" and result.aborted:
                if result.out_beats > 0:
                    phases["output"] += 1
                elif result.in_beats < beats:
                    phases["input"] += 1
                else:
                    phases["compute"] += 1
                continue
            if job.kind == "reset":
                phases["after done"] += 1
            outcome = check_accuracy(check, job, result)
            if outcome is not None:
                values.append(outcome[0])
        check.figure("%-6s resets in input %d, compute %d, output %d, after done %d; "
                     "worst SQNR after reset %.2f dB" % (
                         size, phases["input"], phases["compute"], phases["output"],
                         phases["after done"], min(values, default=float("nan"))))
        if len(values) < len(jobs) // 2:
            check.fail("%s: %d transforms after reset checked, %d expected" %
                       (size, len(values), len(jobs) // 2))
    return check.finish()


# -----------------------------------------------------------------------------
# Test 7: 8-point pass with shift 0
# -----------------------------------------------------------------------------
# Section 6 of the transform specification takes the bit length of a negative
# component from |x| - 1, so a pass that writes -2^15 as its largest magnitude
# has b = 15 and the 8-point pass after it shifts by 0. An impulse at n2 = 0
# with a component just below -2^(18 + in_shift) reaches it: the two radix-5
# passes before the 8-point pass copy it with unit twiddles, and the second
# one rounds it to -2^15. The outputs are the same with an 8-point shift of 0
# or 1, so the shift is seen only in the cover points, one simulation per
# vector.
P8_POINTS = {-1: "cp_xf_p8_shift_negative", 0: "cp_xf_p8_shift_zero",
             1: "cp_xf_p8_shift_positive"}
P8_VECTORS = [
    # position (N2 stands for n = N2), I, Q, in_shift, model 8-point shift
    (0, -262145, 0, 0, 0),
    (0, -262148, -262148, 0, 0),
    ("N2", 0, -262146, 1, 0),
    (0, 0, -262148, 2, 0),
    (0, 262144, 0, 0, 1),
]
MODEL_LSB_TOL = 1


def point_hits(path):
    hits = {}
    for line in path.read_text().splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
        if fields.get("t") == "user":
            label = fields.get("o", "")
            hits[label] = hits.get(label, 0) + int(count)
    return hits


def p8_shift_jobs(n1, r5_digits):
    n = ref.points(n1, r5_digits)
    jobs = []
    for position, value_re, value_im, in_shift, shift in P8_VECTORS:
        position = 5 ** r5_digits if position == "N2" else position
        re, im = np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64)
        re[position], im[position] = value_re, value_im
        job = ref.Job(re, im, in_shift=in_shift, seed=len(jobs) + 1,
                      label="impulse at %d of (%d, %d)" % (position, value_re, value_im))
        job.p8_shift = shift
        jobs.append(job)
    return jobs


def test_p8_shift(args):
    check = Check("p8_shift")
    for size in ("8x125", "8x625"):
        n1, r5_digits = SIZES[size]
        jobs = p8_shift_jobs(n1, r5_digits)
        folder = args.build_dir / ("tb_" + size)
        tags = ["p8_shift_%d" % index for index in range(len(jobs))]
        data_files = [coverage_file(folder / (tag + ".out"), folder.name + "_" + tag)
                      for tag in tags]
        for data in data_files:
            if data.exists():
                data.unlink()
        results, problems = run_size(args, size, "p8_shift", jobs, split=len(jobs))
        for problem in problems:
            check.fail(problem)
        for job, result, data in zip(jobs, results, data_files):
            name = "%s %s" % (size, describe(job))
            out_re, out_im, out_exp, passes = ref.pass_model(job.re, job.im, n1, r5_digits,
                                                             job.in_shift, job.in_exp)
            shifts = [shift for _, shift, _ in passes]
            model_shift = [shift for kind, shift, _ in passes if kind == "p8"][0]
            if model_shift != job.p8_shift:
                check.fail("%s: model 8-point shift %d, vector chosen for %d" %
                           (name, model_shift, job.p8_shift))

            # Outputs against the pass model
            if result is None:
                check.fail("%s: no result" % name)
                continue
            check_accuracy(check, job, result)
            if result.out_exp != out_exp:
                check.fail("%s: out_exp %d, model %d" % (name, result.out_exp, out_exp))
            worst = int(max(np.max(np.abs(result.out_re - out_re)),
                            np.max(np.abs(result.out_im - out_im))))
            if worst > MODEL_LSB_TOL:
                check.fail("%s: output %d LSB from the model" % (name, worst))

            # Cover points of this simulation alone
            hits = point_hits(data) if data.exists() else {}
            expected = P8_POINTS[int(np.sign(model_shift))]
            for label in P8_POINTS.values():
                if label not in hits:
                    check.fail("%s: no %s in %s" % (name, label, data))
                elif (hits[label] > 0) != (label == expected):
                    check.fail("%s: %s hit %d times, model 8-point shift %d" %
                               (name, label, hits[label], model_shift))
            check.figure("%-6s %-34s in_shift %d  model shifts %-16s out_exp %d  "
                         "%s hits %s" % (size, job.label, job.in_shift,
                                         " ".join(map(str, shifts)), result.out_exp,
                                         P8_POINTS[0], hits.get(P8_POINTS[0])))
    return check.finish()


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
TESTS = {
    "sqnr_5000": lambda args: test_sqnr(args, "8x625", CYCLES_5000, "sqnr_5000"),
    "sqnr_20000": lambda args: test_sqnr(args, "32x625", CYCLES_20000, "sqnr_20000"),
    "reduced": test_reduced,
    "corners": test_corners,
    "bubbles": test_bubbles,
    "reset": test_reset,
    "p8_shift": test_p8_shift,
}


def main():
    parser = argparse.ArgumentParser(description="aq_transform tests")
    parser.add_argument("tests", nargs="+", choices=list(TESTS) + ["all"])
    parser.add_argument("--build-dir", type=Path,
                        default=Path(os.environ.get("AQ_BUILD", REPO / "build")) / "transform")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--design", action="append",
                        help="design file or folder instead of rtl/common and rtl/transform")
    args = parser.parse_args()
    args.build_dir = args.build_dir.resolve()
    names = list(TESTS) if "all" in args.tests else args.tests
    started = time.time()
    passed = True
    for name in names:
        print("== %s" % name, flush=True)
        test_started = time.time()
        passed = TESTS[name](args) and passed
        print("   %.0f s" % (time.time() - test_started), flush=True)
    print("transform tests %s in %.0f s" % ("PASS" if passed else "FAIL", time.time() - started))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

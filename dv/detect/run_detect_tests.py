#!/usr/bin/env python3
# =============================================================================
# run_detect_tests.py  Build, run and check the aq_detect tests
# =============================================================================

import argparse
import hashlib
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

import aq_detect_ref as ref  # noqa: E402

# -----------------------------------------------------------------------------
# Builds and tolerances
# -----------------------------------------------------------------------------
SIZES = {
    "nb_200": (0, 2),
    "wb_800": (1, 2),
    "nb_5000": (0, 4),
    "wb_20000": (1, 4),
}

# Against the float64 search, on jobs whose powers sit in the upper part of
# the 20-bit range: relative error of peak, second and floor.
SPEC_TOLERANCE = 1e-3

DETECT_RTL = REPO / "rtl" / "detect"
SIM_TIMEOUT_S = 1800
SIM_SEED = 11


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
class Item:
    """A transform as driven: kind 1 correlation (with context), kind 0 other."""

    def __init__(self, transform, kind=1, start_delay=0, beat_delay=0, bubble_permille=0,
                 seed=1, order=0):
        self.transform = transform
        self.order = order
        self.kind = kind
        self.start_delay = start_delay
        self.beat_delay = beat_delay
        self.bubble_permille = bubble_permille
        self.seed = seed


class Job:
    def __init__(self, label, ratio, items, precise=False, abandon=False, finish_delay=0,
                 hold=4, expect=None):
        self.label = label
        self.ratio = ratio
        self.items = items
        self.precise = precise
        self.abandon = abandon
        self.finish_delay = finish_delay
        self.hold = hold
        self.expect = expect or {}
        self.reset = False
        self.model = None
        self.spec = None

    @property
    def mode(self):
        return 2 if self.reset else int(self.abandon)

    def transforms(self):
        return [item.transform for item in self.items if item.kind == 1]


def schedule(build, blocks, group=None):
    """Context order: offset, cell set, block group, cell of the set, block."""
    order = []
    group = group or blocks
    for offset in (0, 1):
        cells = [cell for cell in range(ref.CELLS) if cell % 2 == offset]
        for first in range(0, len(cells), build.acc_cells):
            cell_set = cells[first:first + build.acc_cells]
            for start in range(0, blocks, group):
                for slot, cell in enumerate(cell_set):
                    for block in range(start, min(start + group, blocks)):
                        order.append((cell, slot, block))
    return order


def noise(rng, n, sigma):
    values = np.rint(rng.normal(0.0, sigma, size=(2, n)))
    return np.clip(values, ref.DATA_MIN, ref.DATA_MAX).astype(np.int64)


def timing(rng, fast=False):
    if fast:
        return dict(start_delay=0, beat_delay=0, bubble_permille=0)
    return dict(start_delay=int(rng.choice([0, 0, 0, 1, 3, 25])),
                beat_delay=int(rng.choice([0, 0, 1, 2, 7])),
                bubble_permille=int(rng.choice([0, 0, 50, 300])),
                order=int(rng.choice([0, 0, 0, 1, 2])))


def make_job(build, rng, label, ratio, blocks, block_data, group=None, foreign=0.0, fast=False,
             **options):
    """block_data(cell, block) -> (re, im, out_exp, done_sat)."""
    items = []
    for cell, slot, block in schedule(build, blocks, group):
        re, im, out_exp, done_sat = block_data(cell, block)
        transform = ref.Transform(cell, slot, block == 0, block == blocks - 1, re, im, out_exp,
                                  done_sat)
        if foreign and rng.random() < foreign:
            other_re, other_im = noise(rng, build.points, 2.0 ** 18)
            other = ref.Transform(0, 0, False, False, other_re, other_im,
                                  int(rng.integers(-20, 20)), bool(rng.integers(2)))
            items.append(Item(other, kind=0, seed=int(rng.integers(1, 1 << 30)),
                              **timing(rng, fast)))
        items.append(Item(transform, seed=int(rng.integers(1, 1 << 30)), **timing(rng, fast)))
    return Job(label, ratio, items, **options)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def random_job(build, rng, label, blocks=None, exp_spread=6, foreign=0.2):
    blocks = blocks or int(rng.integers(1, 5))
    group = int(rng.integers(1, blocks + 1))
    sigma = 2.0 ** rng.uniform(13.0, 15.5)
    peak_cell = int(rng.integers(ref.CELLS))
    peak_index = int(rng.integers(build.points))
    second_index = (peak_index + int(rng.integers(build.exclusion + 1, build.points // 2))) \
        % build.points
    base_exp = int(rng.integers(-10, 10))
    exps = {}

    def data(cell, block):
        re, im = noise(rng, build.points, sigma)
        if cell == peak_cell:
            angle = rng.uniform(0, 2 * np.pi)
            re[peak_index] = int(2 ** 18.9 * np.cos(angle))
            im[peak_index] = int(2 ** 18.9 * np.sin(angle))
            re[second_index] = int(2 ** 18.3 * np.cos(angle + 1))
            im[second_index] = int(2 ** 18.3 * np.sin(angle + 1))
        exps[(cell, block)] = base_exp + int(rng.integers(0, exp_spread + 1))
        return re, im, exps[(cell, block)], False

    ratio = int(rng.integers(256, 6000))
    return make_job(build, rng, label, ratio, blocks, data, group, foreign=foreign, precise=True)


def wrap_job(build, rng, peak_index, side):
    """Peak at the wrap, a larger value at distance E and a smaller one at E + 1."""
    n, e = build.points, build.exclusion
    peak_cell = int(rng.integers(ref.CELLS))
    near = (peak_index + side * e) % n
    far = (peak_index + side * (e + 1)) % n
    other_far = (peak_index - side * (e + 1)) % n

    def data(cell, block):
        re, im = noise(rng, n, 2.0 ** 12)
        if cell == peak_cell:
            re[peak_index], im[peak_index] = 500000, 100000
            re[near], im[near] = 400000, 0
            re[far], im[far] = 300000, 0
            re[other_far], im[other_far] = 250000, 0
        return re, im, 2, False

    expect = dict(peak_cell=peak_cell, peak_index=peak_index, second_index=far)
    return make_job(build, rng, "wrap peak %d side %+d" % (peak_index, side), 1000, 1, data,
                    foreign=0.1, precise=True, expect=expect)


def window_job(build, rng, peak_index, order=None):
    """Every value within E of the peak ranks above the second peak, in the same lane.

    A lane list shorter than 2E + 2 would hold only the window and lose the
    second peak, which sits at distance E + 1. With ascending beats and the
    second peak on the last index of its lane, it is also the last value to
    settle in its list.
    """
    n, e = build.points, build.exclusion
    peak_cell = int(rng.integers(ref.CELLS))
    second = (peak_index + e + 1) % n

    def data(cell, block):
        re, im = noise(rng, n, 2.0 ** 12)
        if cell == peak_cell:
            for offset in range(-e, e + 1):
                re[(peak_index + offset) % n], im[(peak_index + offset) % n] = \
                    500000 - 1000 * abs(offset), 0
            re[second], im[second] = 300000, 0
        return re, im, 0, False

    expect = dict(peak_cell=peak_cell, peak_index=peak_index, second_index=second)
    job = make_job(build, rng, "full window at %d" % peak_index, 1000, 1, data, precise=True,
                   expect=expect)
    if order is not None:
        for item in job.items:
            item.order = order
            item.bubble_permille = 0
    return job


def full_scale_job(build, rng):
    """Near full-scale values everywhere, so that the cell sums pass 2^32."""
    def data(cell, block):
        angle = rng.uniform(0, 2 * np.pi, size=build.points)
        radius = rng.uniform(0.9, 1.0, size=build.points) * (2 ** 19 - 1)
        re = np.rint(radius * np.cos(angle)).astype(np.int64)
        im = np.rint(radius * np.sin(angle)).astype(np.int64)
        return re, im, int(rng.integers(0, 3)), False

    return make_job(build, rng, "full-scale grid", 256, 3, data, precise=True)


def tie_jobs(build, rng):
    n, beats = build.points, build.beats
    jobs = []

    # Same lane, the later index arrives first half of the time
    first_index = int(rng.integers(beats // 2))
    second_index = first_index + beats // 2

    def same_lane(cell, block):
        re, im = noise(rng, n, 2.0 ** 12)
        if cell == 17:
            re[first_index], im[first_index] = 300000, -200000
            re[second_index], im[second_index] = -200000, 300000
        return re, im, 0, False

    jobs.append(make_job(build, rng, "tie in one lane", 500, 1, same_lane,
                         expect=dict(peak_cell=17, peak_index=first_index)))

    # Across lanes
    low_index = 3 * beats + 5
    high_index = 4 * beats + 1

    def cross_lane(cell, block):
        re, im = noise(rng, n, 2.0 ** 12)
        if cell == 20:
            re[high_index], im[high_index] = 400000, 0
            re[low_index], im[low_index] = 0, -400000
        return re, im, 1, False

    jobs.append(make_job(build, rng, "tie across lanes", 500, 1, cross_lane,
                         expect=dict(peak_cell=20, peak_index=low_index)))

    # Across cells: even cell 40 is merged before odd cell 3, which must still win
    def cross_cell(cell, block):
        re, im = noise(rng, n, 2.0 ** 12)
        if cell in (40, 3):
            re[7], im[7] = 300000, 300000
        return re, im, 4, False

    jobs.append(make_job(build, rng, "tie across cells", 500, 1, cross_cell,
                         expect=dict(peak_cell=3, peak_index=7)))

    # Equal after normalisation: cell 9 at half the value and one more exponent
    def normalised(cell, block):
        re, im = noise(rng, n, 2.0 ** 11)
        exp = 3
        if cell == 30:
            re[11], im[11] = 1024 * 300, -1024 * 170
        if cell == 9:
            re[11], im[11] = 512 * 300, -512 * 170
            exp = 4
        return re, im, exp, False

    jobs.append(make_job(build, rng, "tie after normalisation", 500, 1, normalised,
                         expect=dict(peak_cell=9, peak_index=11)))

    # One LSB apart after normalisation, the higher cell wins
    def near_tie(cell, block):
        re, im = noise(rng, n, 2.0 ** 11)
        exp = 3
        if cell == 30:
            re[11], im[11] = 1024 * 300, -1024 * 170 - 1024
        if cell == 9:
            re[11], im[11] = 512 * 300, -512 * 170
            exp = 4
        return re, im, exp, False

    jobs.append(make_job(build, rng, "near tie after normalisation", 500, 1, near_tie,
                         expect=dict(peak_cell=30, peak_index=11)))
    return jobs


def zero_job(build, rng, label, exps=True, done_sat=False):
    zeros = np.zeros(build.points, dtype=np.int64)

    def data(cell, block):
        exp = int(rng.integers(-60, 60)) if exps else 0
        return zeros, zeros, exp, done_sat and cell == 5

    expect = dict(zero_power=1, peak_mant=0, second_mant=0, floor_mant=0, detected=0,
                  saturated=int(done_sat))
    return make_job(build, rng, label, 256, int(rng.integers(1, 3)), data, foreign=0.2,
                    expect=expect)


def constant_job(build, rng):
    def data(cell, block):
        re = np.full(build.points, 123456, dtype=np.int64)
        im = np.full(build.points, -65432, dtype=np.int64)
        return re, im, -3, False

    return make_job(build, rng, "constant grid", 256, 2, data, precise=True,
                    expect=dict(peak_cell=0, peak_index=0, second_index=build.exclusion + 1,
                                detected=0))


def exponent_job(build, rng, label, sequence):
    blocks = len(sequence)
    peak_cell = int(rng.integers(ref.CELLS))
    peak_index = int(rng.integers(build.points))

    def data(cell, block):
        re, im = noise(rng, build.points, 2.0 ** 15)
        if cell == peak_cell:
            re[peak_index], im[peak_index] = 480000, -300000
        return re, im, sequence[block] + (cell % 3), False

    return make_job(build, rng, label, 2000, blocks, data, group=int(rng.integers(1, blocks + 1)),
                    precise=max(sequence) - min(sequence) < 10)


def saturation_job(build, rng):
    """Full-scale value at one index in every block of one cell."""
    blocks = 64
    peak_index = int(rng.integers(build.points))

    def data(cell, block):
        re, im = noise(rng, build.points, 2.0 ** 10)
        if cell == 12:
            re[peak_index], im[peak_index] = ref.DATA_MIN, ref.DATA_MIN
        return re, im, 0, False

    return make_job(build, rng, "accumulator saturation, 64 blocks", 256, blocks, data,
                    group=16, fast=True,
                    expect=dict(saturated=1, peak_cell=12, peak_index=peak_index))


def done_sat_job(build, rng):
    target = int(rng.integers(ref.CELLS))

    def data(cell, block):
        re, im = noise(rng, build.points, 2.0 ** 14)
        return re, im, 1, cell == target and block == 1

    return make_job(build, rng, "done_sat of one transform", 300, 2, data, foreign=0.0,
                    expect=dict(saturated=1))


def foreign_sat_job(build, rng):
    """Transforms of other kinds clip, correlation transforms do not."""
    def data(cell, block):
        re, im = noise(rng, build.points, 2.0 ** 14)
        return re, im, 1, False

    job = make_job(build, rng, "done_sat of other transforms only", 300, 1, data, foreign=0.0,
                   expect=dict(saturated=0))
    items = []
    for item in job.items:
        re, im = noise(rng, build.points, 2.0 ** 18)
        other = ref.Transform(0, 0, False, False, re, im, 50, True)
        items.append(Item(other, kind=0, seed=int(rng.integers(1, 1 << 30))))
        items.append(item)
    job.items = items
    return job


def clamp_job(build, rng, high):
    exp = 70 if high else -80

    def data(cell, block):
        re, im = noise(rng, build.points, 2.0 ** 15)
        return re, im, exp, False

    expect = dict(power_exp=127, saturated=1) if high else dict(power_exp=-128)
    return make_job(build, rng, "record exponent clamped %s" % ("high" if high else "low"),
                    256, 1, data, expect=expect)


def threshold_jobs(build, rng):
    """Ratios just below and at the peak-to-floor ratio of the record."""
    jobs = []
    peak_cell = int(rng.integers(ref.CELLS))
    peak_index = int(rng.integers(build.points))
    noise_seed = int(rng.integers(1 << 30))
    # Peak power about 50 times the mean noise power 2 sigma^2
    amplitude = 10.0 * 2.0 ** 14

    def data_for(seed):
        local = np.random.default_rng(seed)

        def data(cell, block):
            re, im = noise(local, build.points, 2.0 ** 14)
            if cell == peak_cell:
                re[peak_index] = min(int(amplitude), ref.DATA_MAX)
            return re, im, 0, False
        return data

    probe = make_job(build, np.random.default_rng(1), "probe", 256, 1, data_for(noise_seed))
    result = ref.fixed_search(build, probe.transforms(), 256)
    ratio_exact = result.peak_mant * ref.RATIO_ONE / result.floor_mant
    if ratio_exact >= 65535:
        raise SystemExit("threshold probe: ratio %.1f does not fit 8.8" % ratio_exact)
    below = int(np.floor(ratio_exact))
    at = below if below * result.floor_mant == result.peak_mant * ref.RATIO_ONE else below + 1
    for ratio, detected in ((below - 1, 1), (below, int(below < ratio_exact)), (at, 0)):
        jobs.append(make_job(build, rng, "threshold ratio %d (exact %.3f)" % (ratio, ratio_exact),
                             ratio, 1, data_for(noise_seed), expect=dict(detected=detected)))
    return jobs


def abandon_pair(build, rng, finish_delay):
    """A job cut short, followed by a complete job."""
    abandoned = random_job(build, rng, "abandoned after %d clocks" % finish_delay, blocks=2,
                           foreign=0.0)
    cut = int(rng.integers(len(abandoned.items) // 3, len(abandoned.items)))
    # End on a last block so that the merge is in flight when the next job starts
    while cut > 1 and not abandoned.items[cut - 1].transform.last:
        cut -= 1
    abandoned.items = abandoned.items[:cut]
    abandoned.abandon = True
    abandoned.finish_delay = finish_delay
    follow = random_job(build, rng, "after an abandoned job", blocks=2)
    return [abandoned, follow]


def no_cell_jobs(build, rng):
    """Jobs finished before any cell's last block, as after an early abort."""
    expect = dict(zero_power=1, peak_mant=0, peak_index=0, peak_cell=0, second_mant=0,
                  second_index=0, floor_mant=0, detected=0, power_exp=0)
    empty = Job("finished with no transform", 256, [], expect=expect)
    other_re, other_im = noise(rng, build.points, 2.0 ** 16)
    other = ref.Transform(0, 0, False, False, other_re, other_im, 3, True)
    block_re, block_im = noise(rng, build.points, 2.0 ** 16)
    block = ref.Transform(4, 0, True, False, block_re, block_im, 2, True)
    partial = Job("finished inside the first cell", 256,
                  [Item(other, kind=0, seed=11), Item(block, seed=12)],
                  expect=dict(expect, saturated=1))
    return [empty, partial]


def reset_pair(build, rng):
    """A reset in the middle of a job, then a job started in the first cycle after it."""
    cut = random_job(build, rng, "reset in mid-stream", blocks=2, foreign=0.0)
    cut.items = cut.items[:int(rng.integers(2, len(cut.items)))]
    cut.abandon = True
    cut.reset = True
    follow = random_job(build, rng, "first job after a reset", blocks=2)
    return [cut, follow]


def scenarios(build, name, seed):
    rng = np.random.default_rng(seed)
    jobs = []
    count = 10 if build.points <= 1000 else 1
    for index in range(count):
        jobs.append(random_job(build, rng, "random %d" % index,
                               blocks=None if build.points <= 1000 else 2 - build.wideband))
    if build.points > 1000:
        jobs.append(wrap_job(build, rng, build.points - 1, 1))
        jobs.append(window_job(build, rng, build.beats - build.exclusion - 2, order=1))
        return jobs
    for peak_index in (0, build.points - 1):
        for side in (1, -1):
            jobs.append(wrap_job(build, rng, peak_index, side))
    jobs.append(window_job(build, rng, build.beats // 2))
    jobs.append(window_job(build, rng, build.beats - build.exclusion - 1))
    jobs.append(window_job(build, rng, build.beats - build.exclusion - 2, order=1))
    jobs.append(full_scale_job(build, rng))
    jobs += tie_jobs(build, rng)
    jobs.append(zero_job(build, rng, "all-zero grid, random exponents"))
    jobs.append(zero_job(build, rng, "all-zero grid with done_sat", done_sat=True))
    jobs.append(constant_job(build, rng))
    jobs.append(exponent_job(build, rng, "rising exponents", [0, 1, 2, 3, 5]))
    jobs.append(exponent_job(build, rng, "falling exponents", [6, 4, 3, 1, 0]))
    jobs.append(exponent_job(build, rng, "exponent steps past the word", [0, 40, 3, -35]))
    jobs.append(exponent_job(build, rng, "alternating exponents", [2, -2, 2, -2, 2, -2]))
    jobs.append(done_sat_job(build, rng))
    jobs.append(foreign_sat_job(build, rng))
    jobs.append(clamp_job(build, rng, high=True))
    jobs.append(clamp_job(build, rng, high=False))
    jobs += threshold_jobs(build, rng)
    for delay in (0, 3, 40):
        jobs += abandon_pair(build, rng, delay)
    jobs += reset_pair(build, rng)
    fast = random_job(build, rng, "back to back, no bubbles", blocks=3, foreign=0.0)
    for item in fast.items:
        item.start_delay = item.beat_delay = item.bubble_permille = 0
    jobs.append(fast)
    if not build.wideband:
        jobs.append(saturation_job(build, rng))
    jobs += no_cell_jobs(build, rng)
    return jobs


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_vectors(path, build, jobs):
    with open(path, "w") as out:
        out.write("%d %d\n" % (build.points, len(jobs)))
        for number, job in enumerate(jobs):
            out.write("J %d %d %d %d %d %d\n" % (number, job.ratio, len(job.items),
                                                 job.mode, job.finish_delay, job.hold))
            for item in job.items:
                t = item.transform
                out.write("T %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                    item.kind, t.cell, t.slot, int(t.first), int(t.last), t.out_exp,
                    int(t.done_sat), item.start_delay, item.beat_delay, item.bubble_permille,
                    item.order, item.seed))
                out.write("\n".join("%d %d" % pair for pair in zip(t.re, t.im)))
                out.write("\n")


def read_results(path):
    found = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "A":
            found[int(words[1])] = "abandoned"
        elif words[0] == "R":
            values = [int(word) for word in words[1:]]
            job, latency = values[0], values[1]
            fields = dict(zip(ref.Result.FIELDS, values[2:12]))
            found[job] = (ref.Result(**fields), latency, values[12])
        else:
            raise ValueError("unparsed result line: %s" % line)
    return found


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def sources():
    files = [REPO / "rtl" / "pkg" / "aq_pkg.sv",
             REPO / "rtl" / "if" / "aq_lane_if.sv",
             REPO / "rtl" / "if" / "aq_xform_ctl_if.sv",
             REPO / "rtl" / "if" / "aq_detect_ctl_if.sv",
             REPO / "rtl" / "common" / "aq_ram_1r1w.sv",
             REPO / "rtl" / "common" / "aq_ram_1r1w_chk.sv",
             REPO / "rtl" / "common" / "aq_mul.sv"]
    files += sorted(DETECT_RTL.glob("*.sv"))
    files.append(REPO / "dv" / "detect" / "tb_detect.sv")
    for path in files:
        if not path.exists():
            raise SystemExit("FAIL: %s not found" % path)
    return files


def build_tb(args, name):
    wideband, digits = SIZES[name]
    folder = args.build_dir / name
    folder.mkdir(parents=True, exist_ok=True)
    files = sources()
    command = ["verilator", "--binary", "--timing", "--assert", "-O3",
               "--coverage-line", "--coverage-user",
               "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
               "-Wno-fatal", "-j", str(args.build_jobs), "--build-jobs", str(args.build_jobs),
               "--top-module", "tb_detect",
               "-GWIDEBAND=%d" % wideband, "-GR5_DIGITS=%d" % digits,
               "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2",
               "--Mdir", str(folder / "obj"), "-o", "tb_detect"]
    command += [str(path) for path in files]
    digest = hashlib.sha256(" ".join(command).encode())
    for path in files:
        digest.update(path.read_bytes())
    stamp = folder / "build.stamp"
    binary = folder / "obj" / "tb_detect"
    if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        return binary
    print("build %s" % name, flush=True)
    started = time.time()
    with open(folder / "build.log", "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, cwd=folder)
    if code != 0 or not binary.exists():
        raise SystemExit("FAIL: build %s, see %s" % (name, folder / "build.log"))
    stamp.write_text(digest.hexdigest())
    print("build %s took %.0f s" % (name, time.time() - started), flush=True)
    return binary


def coverage_file(results, name):
    """Data file of one simulation, in the runner's coverage folder when it gives one."""
    folder = os.environ.get("AQ_COVERAGE_DIR")
    if not folder:
        return results.with_suffix(".dat")
    Path(folder).mkdir(parents=True, exist_ok=True)
    return Path(folder) / (name + ".dat")


def simulate(binary, folder, tag, build, jobs):
    vectors = folder / (tag + ".vec")
    results = folder / (tag + ".out")
    log_path = folder / (tag + ".log")
    write_vectors(vectors, build, jobs)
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
    if "tb_detect: PASS" not in text:
        problems.append("no PASS line")
    for line in text.splitlines():
        if "ERROR" in line or "%Error" in line or "Assertion failed" in line \
                or "%Warning" in line:
            problems.append(line.strip())
    found = {}
    if results.exists():
        try:
            found = read_results(results)
        except ValueError as error:
            problems.append(str(error))
    else:
        problems.append("no results file")
    return found, problems, log_path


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
            print("  %s" % text)
        for text in self.failures[:40]:
            print("  FAIL %s" % text)
        if len(self.failures) > 40:
            print("  ... %d more failures" % (len(self.failures) - 40))
        print("%s: %s" % (self.name, "FAIL" if self.failures else "PASS"), flush=True)
        return not self.failures


def relative(seen, expected):
    if expected == 0.0:
        return 0.0 if seen == 0.0 else float("inf")
    return abs(seen - expected) / expected


def check_job(check, build, job, outcome, errors):
    if job.abandon:
        if outcome != "abandoned":
            check.fail("%s: no abandon marker" % job.label)
        return
    if outcome is None or outcome == "abandoned":
        check.fail("%s: no result" % job.label)
        return
    seen, latency, ready_worst = outcome
    expected = job.model
    for name, got, want in seen.differences(expected):
        check.fail("%s: %s %d, model %d" % (job.label, name, got, want))
    for name, want in job.expect.items():
        if getattr(seen, name) != want:
            check.fail("%s: %s %d, scenario expects %d" % (job.label, name,
                                                          getattr(seen, name), want))
    errors["latency"] = max(errors["latency"], latency)
    errors["ready"] = max(errors["ready"], ready_worst)

    if not job.precise:
        return
    spec = job.spec
    exp = seen.power_exp
    peak = ref.record_value(seen.peak_mant, exp)
    second = ref.record_value(seen.second_mant, exp)
    floor = ref.record_value(seen.floor_mant, exp)
    flat = np.sort(spec.grid.ravel())[::-1]
    margin = (flat[0] - flat[1]) / flat[0] if flat[0] > 0 else 0.0
    if margin > SPEC_TOLERANCE:
        if (seen.peak_cell, seen.peak_index) != (spec.peak_cell, spec.peak_index):
            check.fail("%s: peak at cell %d index %d, float64 search cell %d index %d" %
                       (job.label, seen.peak_cell, seen.peak_index, spec.peak_cell,
                        spec.peak_index))
        if seen.second_index == spec.second_index:
            errors["second"] = max(errors["second"], relative(second, spec.second))
    for key, got, want in (("peak", peak, spec.peak), ("floor", floor, spec.floor)):
        error = relative(got, want)
        errors[key] = max(errors[key], error)
        if error > SPEC_TOLERANCE:
            check.fail("%s: %s %.6g, float64 %.6g (relative %.2e)" % (job.label, key, got, want,
                                                                     error))
    if spec.floor > 0:
        ratio_db = 10 * np.log10((peak / floor) / (spec.peak / spec.floor))
        errors["ratio_db"] = max(errors["ratio_db"], abs(ratio_db))
        threshold = job.ratio / ref.RATIO_ONE
        if abs(spec.peak / spec.floor - threshold) > SPEC_TOLERANCE * threshold \
                and bool(seen.detected) != spec.detected:
            check.fail("%s: detected %d, float64 search %d" % (job.label, seen.detected,
                                                              spec.detected))


def run_size(args, name):
    wideband, digits = SIZES[name]
    build = ref.Build(wideband, digits)
    check = Check("detect %s" % name)
    started = time.time()
    jobs = scenarios(build, name, 1000 + 17 * digits + wideband)
    for job in jobs:
        job.model = ref.fixed_search(build, job.transforms(), job.ratio)
        job.spec = ref.spec_search(build, job.transforms(), job.ratio)
    binary = build_tb(args, name)
    found, problems, log_path = simulate(binary, binary.parent.parent, "jobs", build, jobs)
    for problem in problems[:20]:
        check.fail("%s (%s)" % (problem, log_path))
    errors = dict(peak=0.0, second=0.0, floor=0.0, ratio_db=0.0, latency=0, ready=0)
    for number, job in enumerate(jobs):
        check_job(check, build, job, found.get(number), errors)
    transforms = sum(len(job.items) for job in jobs)
    check.figure("%d jobs, %d transforms, %.0f s" % (len(jobs), transforms,
                                                     time.time() - started))
    check.figure("against float64: peak %.2e, second %.2e, floor %.2e relative, "
                 "peak-to-floor %.2e dB" % (errors["peak"], errors["second"], errors["floor"],
                                            errors["ratio_db"]))
    check.figure("job_finish to result_valid %d clocks, done to ready at most %d clocks" %
                 (errors["latency"], errors["ready"]))
    return check.finish()


def main():
    global DETECT_RTL
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "detect")
    parser.add_argument("--sizes", nargs="+", default=["nb_200", "wb_800", "nb_5000",
                                                         "wb_20000"], choices=sorted(SIZES))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--detect-rtl", type=Path, default=DETECT_RTL,
                        help="folder of aq_detect sources, for a mutant on a copy")
    args = parser.parse_args()
    DETECT_RTL = args.detect_rtl.resolve()
    # At most two compile processes in all
    args.build_jobs = max(1, 2 // max(1, args.jobs))
    args.build_dir = args.build_dir.resolve()
    args.build_dir.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda name: run_size(args, name), args.sizes))
    passed = all(outcomes)
    print("run_detect_tests: %s" % ("PASS" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

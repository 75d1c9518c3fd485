#!/usr/bin/env python3
# =============================================================================
# kernel_vectors.py  Kernel stimuli and float64 checks
# =============================================================================
"""Write the kernel testbench stimuli, or check its results.

  kernel_vectors.py generate --dir DIR
  kernel_vectors.py check --dir DIR

Every output component is checked twice against numpy float64 results:
against the exact DFT (with exact twiddles), and against the same algorithm
evaluated with the kernel's 18-bit constants. Outputs that the kernel
computes without any constant multiply must match exactly.
"""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

SEED = 0x5A17

DATA_W = 20
DATA_MIN = -(1 << (DATA_W - 1))
DATA_MAX = (1 << (DATA_W - 1)) - 1
SHIFT_MIN = -32
SHIFT_MAX = 31
COEF_FRAC = 17
TAG_LIMIT = 1 << 16

# -----------------------------------------------------------------------------
# Kernels under test
# -----------------------------------------------------------------------------
# growth: shift that keeps full-scale input inside 20 bits (r5 < 8m, p8 < 16m,
# p16 < 32m, p2 < 4m)
KERNELS = {
    "r5_25": dict(kind="r5", points=5, twiddles=4, n2=25, growth=3),
    "r5_125": dict(kind="r5", points=5, twiddles=4, n2=125, growth=3),
    "r5_625": dict(kind="r5", points=5, twiddles=4, n2=625, growth=3),
    "p8": dict(kind="p8", points=8, twiddles=0, growth=4),
    "p16": dict(kind="p16", points=16, twiddles=0, growth=5),
    "p2": dict(kind="p2", points=4, twiddles=2, growth=2),
}

# Worst intermediate rounding error of one output component, in units of the
# unshifted result. Every constant product is rounded half up to 5 fraction
# bits (error <= 2^-6), and a twiddle multiply rounds each component, the sum
# of its two products, once to 7 fraction bits (error <= 2^-8).
#   r5:  3 products reach a Winograd output, which the twiddle scales by at
#        most |re| + |im| <= sqrt(2), and the twiddle multiply rounds once
#   p8:  2 products per odd output
#   p16: 5 products per odd output (rotations of z1 and z3 take 2 each)
#   p2:  one twiddle rounding
ROUNDING_BOUND = {
    "r5": 3 * 2.0**-6 * math.sqrt(2.0) + 2.0**-8,
    "p8": 2 * 2.0**-6,
    "p16": 5 * 2.0**-6,
    "p2": 2.0**-8,
}

# Slack for float64 evaluation of values below 2^30
FLOAT_SLACK = 1e-6


# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
def quantize(value, frac):
    return round(value * (1 << frac)) / (1 << frac)


ANGLE5 = 2.0 * math.pi / 5.0
EXACT = {
    "r5": dict(
        c2=(math.cos(ANGLE5) - math.cos(2 * ANGLE5)) / 2,
        c3=math.sin(ANGLE5),
        c4=math.sin(ANGLE5) + math.sin(2 * ANGLE5),
        c5=math.sin(2 * ANGLE5) - math.sin(ANGLE5),
    ),
    "p8": dict(c=math.cos(math.pi / 4)),
    "p16": dict(
        c=math.cos(math.pi / 4),
        s=math.sin(math.pi / 8),
        cms=math.cos(math.pi / 8) - math.sin(math.pi / 8),
        cps=math.cos(math.pi / 8) + math.sin(math.pi / 8),
    ),
}

# The kernels' constant formats: residues of the 5-point constants against
# 1/2, 1, 3/2 and -3/8 with 21, 21, 21 and 23 fraction bits, the others
# directly with 16 to 18 fraction bits.
QUANTIZED = {
    "r5": dict(
        c2=0.5 + quantize(EXACT["r5"]["c2"] - 0.5, 21),
        c3=1.0 + quantize(EXACT["r5"]["c3"] - 1.0, 21),
        c4=1.5 + quantize(EXACT["r5"]["c4"] - 1.5, 21),
        c5=-0.375 + quantize(EXACT["r5"]["c5"] + 0.375, 23),
    ),
    "p8": dict(c=quantize(EXACT["p8"]["c"], 17)),
    "p16": dict(
        c=quantize(EXACT["p16"]["c"], 17),
        s=quantize(EXACT["p16"]["s"], 18),
        cms=quantize(EXACT["p16"]["cms"], 17),
        cps=quantize(EXACT["p16"]["cps"], 16),
    ),
}


def twiddle_exact(e, n):
    e = np.asarray(e)
    w = np.exp(-2j * np.pi * e.astype(np.float64) / n)
    # Quarter turns exactly, so that exact results stay exact in float64
    quarter = (4 * e) % n == 0
    turns = (4 * e // n) % 4
    return np.where(quarter, np.array([1.0, -1j, -1.0, 1j])[turns], w)


def twiddle_quantized(e, n):
    e = np.asarray(e)
    angle = 2.0 * np.pi * e.astype(np.float64) / n
    scale = float(1 << COEF_FRAC)
    w = np.round(np.cos(angle) * scale) / scale - 1j * np.round(np.sin(angle) * scale) / scale
    return np.where(e == 0, 1.0 + 0.0j, w)


# -----------------------------------------------------------------------------
# Algorithms in float64
# -----------------------------------------------------------------------------
def wino5(x, k):
    x0, x1, x2, x3, x4 = (x[:, n] for n in range(5))
    t1 = x1 + x4
    t2 = x2 + x3
    t3 = x1 - x4
    t4 = x3 - x2
    t5 = t1 + t2
    base = x0 - t5 / 4
    m2 = k["c2"] * (t1 - t2)
    s1 = base + m2
    s2 = base - m2
    v1 = k["c3"] * (t3 + t4) - k["c4"] * t4
    v2 = k["c3"] * (t3 + t4) + k["c5"] * t3
    return np.stack([x0 + t5, s1 - 1j * v1, s2 - 1j * v2, s2 + 1j * v2, s1 + 1j * v1], axis=1)


def wino8(x, k):
    a = [x[:, n] + x[:, n + 4] for n in range(4)]
    b = [x[:, n] - x[:, n + 4] for n in range(4)]
    e0, e1 = a[0] + a[2], a[0] - a[2]
    e2, e3 = a[1] + a[3], a[1] - a[3]
    p = k["c"] * (b[1] - b[3])
    q = k["c"] * (b[1] + b[3])
    h0, h1 = b[0] + p, b[0] - p
    k0, k1 = b[2] + q, b[2] - q
    out = [e0 + e2, h0 - 1j * k0, e1 - 1j * e3, h1 + 1j * k1,
           e0 - e2, h1 - 1j * k1, e1 + 1j * e3, h0 + 1j * k0]
    return np.stack(out, axis=1)


def _rotate_w16(z, k):
    re, im = z.real, z.imag
    base = k["s"] * (re + im)
    return (base + k["cms"] * re) + 1j * (k["cps"] * im - base)


def _rotate_w16_cubed(z, k):
    re, im = z.real, z.imag
    base = k["s"] * (re + im)
    return (base + k["cms"] * im) + 1j * (base - k["cps"] * re)


def _dft4(y):
    p, q = y[0] + y[2], y[0] - y[2]
    r, t = y[1] + y[3], y[1] - y[3]
    return [p + r, q - 1j * t, p - r, q + 1j * t]


def split16(x, k):
    a = x[:, :8] + x[:, 8:]
    d = x[:, :8] - x[:, 8:]
    even = wino8(a, k)
    z = [d[:, n] - 1j * d[:, n + 4] for n in range(4)]
    zp = [d[:, n] + 1j * d[:, n + 4] for n in range(4)]
    c = k["c"]
    y = [z[0], _rotate_w16(z[1], k),
         c * ((z[2].real + z[2].imag) + 1j * (z[2].imag - z[2].real)),
         _rotate_w16_cubed(z[3], k)]
    yp = [zp[0], _rotate_w16_cubed(zp[1], k),
          -c * ((zp[2].real - zp[2].imag) + 1j * (zp[2].real + zp[2].imag)),
          -_rotate_w16(zp[3], k)]
    out = np.zeros((x.shape[0], 16), dtype=np.complex128)
    out[:, 0::2] = even
    out[:, 1::4] = np.stack(_dft4(y), axis=1)
    out[:, 3::4] = np.stack(_dft4(yp), axis=1)
    return out


def linear_map(function, points, k):
    return function(np.eye(points, dtype=np.complex128), k).T


def self_test():
    rng = np.random.default_rng(1)
    x = rng.standard_normal((64, 16)) + 1j * rng.standard_normal((64, 16))
    worst = max(
        np.abs(wino5(x[:, :5], EXACT["r5"]) - np.fft.fft(x[:, :5], axis=1)).max(),
        np.abs(wino8(x[:, :8], EXACT["p8"]) - np.fft.fft(x[:, :8], axis=1)).max(),
        np.abs(split16(x, EXACT["p16"]) - np.fft.fft(x, axis=1)).max(),
    )
    if worst > 1e-12:
        raise SystemExit(f"FAIL model self-test: algorithms differ from numpy.fft by {worst:.3e}")


# -----------------------------------------------------------------------------
# Expected results
# -----------------------------------------------------------------------------
def evaluate(config, x, twiddle):
    """Return (exact, model, coefficient_bound, exact_path), each [beats, points]."""
    kind = config["kind"]
    beats, points = x.shape
    if kind == "r5":
        n2 = config["n2"]
        e = np.concatenate([np.zeros((beats, 1), dtype=np.int64), twiddle], axis=1)
        w_exact = twiddle_exact(e, n2)
        w_model = twiddle_quantized(e, n2)
        exact = np.fft.fft(x, axis=1) * w_exact
        model = wino5(x, QUANTIZED["r5"]) * w_model
        m_model = linear_map(wino5, 5, QUANTIZED["r5"])
        m_exact = np.fft.fft(np.eye(5), axis=0)
        delta = w_model[:, :, None] * m_model[None] - w_exact[:, :, None] * m_exact[None]
        bound = np.einsum("bkn,bn->bk", np.abs(delta), np.abs(x))
        impulse = np.all(x[:, 1:] == 0, axis=1)
        exact_path = (e == 0) & impulse[:, None]
        exact_path[:, 0] = True
        return exact, model, bound, exact_path
    if kind in ("p8", "p16"):
        function = wino8 if kind == "p8" else split16
        exact = np.fft.fft(x, axis=1)
        model = function(x, QUANTIZED[kind])
        delta = linear_map(function, points, QUANTIZED[kind]) - np.fft.fft(np.eye(points), axis=0)
        bound = np.abs(x) @ np.abs(delta).T
        impulse = np.all(x[:, 1:] == 0, axis=1)
        exact_path = np.repeat(impulse[:, None], points, axis=1)
        step = 2 if kind == "p8" else 4
        exact_path[:, 0::step] = True
        return exact, model, bound, exact_path
    # p2
    top = x[:, 0::2]
    bottom = x[:, 1::2]
    w_exact = twiddle_exact(twiddle, 32)
    w_model = twiddle_quantized(twiddle, 32)
    exact = np.zeros_like(x)
    model = np.zeros_like(x)
    exact[:, 0::2] = top + w_exact * bottom
    exact[:, 1::2] = top - w_exact * bottom
    model[:, 0::2] = top + w_model * bottom
    model[:, 1::2] = top - w_model * bottom
    share = np.abs(w_model - w_exact) * np.abs(bottom)
    bound = np.repeat(share, 2, axis=1)
    path = (twiddle == 0) | (twiddle == 8) | (bottom == 0)
    exact_path = np.repeat(path, 2, axis=1)
    return exact, model, bound, exact_path


# -----------------------------------------------------------------------------
# Stimulus classes
# -----------------------------------------------------------------------------
def uniform(rng, shape, amplitude):
    low = max(DATA_MIN, -amplitude)
    high = min(DATA_MAX, amplitude - 1) if amplitude > 0 else 0
    return rng.integers(low, high, size=shape, endpoint=True)


def special_twiddles(n2):
    scale = float(1 << COEF_FRAC)
    e = np.arange(n2)
    full = np.nonzero((np.abs(np.round(np.sin(2 * np.pi * e / n2) * scale)) >= scale)
                      | (np.abs(np.round(np.cos(2 * np.pi * e / n2) * scale)) >= scale))[0]
    half = (n2 - 1) // 2
    values = {1, half, half + 1, n2 - 1} | {int(v) for v in full if v != 0}
    return sorted(values)


def pick_twiddles(rng, config, count):
    if config["kind"] == "r5":
        n2 = config["n2"]
        specials = np.array(special_twiddles(n2))
        e = rng.integers(0, n2, size=(count, 4))
        choice = rng.random((count, 4))
        e = np.where(choice < 0.2, 0, e)
        e = np.where((choice >= 0.2) & (choice < 0.3), rng.choice(specials, size=(count, 4)), e)
        return e
    if config["kind"] == "p2":
        e = rng.integers(0, 16, size=(count, 2))
        choice = rng.random((count, 2))
        e = np.where(choice < 0.15, 0, e)
        e = np.where((choice >= 0.15) & (choice < 0.3), 8, e)
        return e
    return np.zeros((count, 0), dtype=np.int64)


def make_beats(rng, config):
    points = config["points"]
    growth = config["growth"]
    groups = []

    def add(name, re, im, shift, twiddle=None):
        count = re.shape[0]
        if twiddle is None:
            twiddle = pick_twiddles(rng, config, count)
        shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), (count,)).copy()
        groups.append((name, re.astype(np.int64), im.astype(np.int64), shift, twiddle))

    # Full scale at the growth shift, one long burst
    count = 3000
    add("full_scale", uniform(rng, (count, points), 1 << 19), uniform(rng, (count, points), 1 << 19), growth)

    # Gaussian, five sigma to full scale
    count = 1000
    sigma = (1 << 19) / 5.0
    gauss = lambda: np.clip(np.rint(rng.normal(0.0, sigma, (count, points))), DATA_MIN, DATA_MAX)
    add("gaussian", gauss(), gauss(), growth)

    # Shift 0 with input small enough not to clip
    count = 2000
    amplitude = 1 << (19 - growth)
    add("shift0", uniform(rng, (count, points), amplitude), uniform(rng, (count, points), amplitude), 0)

    # Every shift code, left shifts of 20 bits or more clip any nonzero value
    count = 3000
    shift = rng.integers(SHIFT_MIN, SHIFT_MAX, size=count, endpoint=True)
    amplitude = np.where(shift >= growth, 1 << 19, 1 << np.clip(19 - growth + shift, 0, 19))
    re = np.stack([uniform(rng, points, int(a)) for a in amplitude])
    im = np.stack([uniform(rng, points, int(a)) for a in amplitude])
    add("shift_sweep", re, im, shift)

    # Forced clips, including the extreme codes
    count = 1000
    shift = rng.choice(np.r_[np.arange(growth - 4, growth), np.arange(-3, 1)], size=count)
    add("clip", uniform(rng, (count, points), 1 << 19), uniform(rng, (count, points), 1 << 19), shift)
    corners = []
    for value in (DATA_MAX, DATA_MIN):
        corners.append(np.full(points, value))
        corners.append(np.where(np.arange(points) % 2 == 0, value, -value - (value < 0)))
    corners = np.array(corners)
    for shift in (0, growth - 1, growth):
        add("corner", corners, corners[::-1].copy(), shift)
        add("corner", corners, -corners - (corners < 0), shift)

    # Impulses at x0: results are exact, so rounding ties are checked bit for bit
    count = 1000
    shift = rng.integers(1, 7, size=count, endpoint=True)
    limit = (1 << 19) >> shift
    odd = lambda: (2 * rng.integers(-limit, limit, size=count) + 1) << (shift - 1)
    re = np.zeros((count, points), dtype=np.int64)
    im = np.zeros((count, points), dtype=np.int64)
    re[:, 0] = np.clip(odd(), DATA_MIN, DATA_MAX)
    im[:, 0] = np.clip(odd(), DATA_MIN, DATA_MAX)
    if config["kind"] == "p2":
        re[:, 2] = np.clip(odd(), DATA_MIN, DATA_MAX)
        im[:, 2] = np.clip(odd(), DATA_MIN, DATA_MAX)
    twiddle = pick_twiddles(rng, config, count)
    if config["kind"] == "r5":
        twiddle[:] = 0
    add("tie", re, im, shift, twiddle)

    # Impulses with shifts of -4 to 0: exact left shifts, some of them clip
    count = 200
    shift = rng.integers(-4, 0, size=count, endpoint=True)
    re = np.zeros((count, points), dtype=np.int64)
    im = np.zeros((count, points), dtype=np.int64)
    re[:, 0] = uniform(rng, count, 1 << 19) >> rng.integers(0, 5, size=count)
    im[:, 0] = uniform(rng, count, 1 << 19) >> rng.integers(0, 5, size=count)
    twiddle = pick_twiddles(rng, config, count)
    if config["kind"] == "r5":
        twiddle[:] = 0
    add("impulse_left", re, im, shift, twiddle)

    return groups


# -----------------------------------------------------------------------------
# Generate
# -----------------------------------------------------------------------------
def generate(directory):
    directory.mkdir(parents=True, exist_ok=True)
    for index, (name, config) in enumerate(KERNELS.items()):
        rng = np.random.default_rng(SEED + index)
        groups = make_beats(rng, config)
        classes = []
        rows = []
        for label, re, im, shift, twiddle in groups:
            for b in range(re.shape[0]):
                classes.append(label)
                rows.append((shift[b], re[b], im[b], twiddle[b]))
        if len(rows) >= TAG_LIMIT:
            raise SystemExit(f"FAIL {name}: {len(rows)} beats exceed the 16-bit tag")

        points = config["points"]
        twiddles = config["twiddles"]
        tw_limit = config.get("n2", 32)

        def idle(reset):
            junk_re = rng.integers(DATA_MIN, DATA_MAX, size=points, endpoint=True)
            junk_im = rng.integers(DATA_MIN, DATA_MAX, size=points, endpoint=True)
            junk_tw = rng.integers(0, tw_limit, size=twiddles)
            junk_shift = rng.integers(SHIFT_MIN, SHIFT_MAX, endpoint=True)
            return line(0 if reset else 1, 0, 0, junk_shift, junk_re, junk_im, junk_tw)

        lines = [idle(True) for _ in range(4)]
        burst = 2000
        reset_at = len(rows) // 2
        for tag, (shift, re, im, twiddle) in enumerate(rows):
            if tag == reset_at:
                # Reset with a full pipeline: beats offered during reset are ignored
                for _ in range(3):
                    lines.append(line(0, 1, tag, shift, re, im, twiddle))
                lines.append(line(1, 1, tag, shift, re, im, twiddle))
                continue
            if tag >= burst and rng.random() < 0.2:
                for _ in range(rng.integers(1, 4)):
                    lines.append(idle(False))
            lines.append(line(1, 1, tag, shift, re, im, twiddle))
        (directory / f"{name}_stim.txt").write_text("\n".join(lines) + "\n")
        (directory / f"{name}_meta.json").write_text(json.dumps({"classes": classes}))
        print(f"generated {name}: {len(rows)} beats, {len(lines)} cycles")


def line(reset_n, valid, tag, shift, re, im, twiddle):
    fields = [int(reset_n), int(valid), int(tag), int(shift)]
    fields += [int(v) for v in re] + [int(v) for v in im] + [int(v) for v in twiddle]
    return " ".join(str(v) for v in fields)


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def read_rows(path, width):
    if not path.exists():
        raise FileNotFoundError(path)
    text = path.read_text().split("\n")
    rows = [[int(v) for v in row.split()] for row in text if row.strip()]
    for number, row in enumerate(rows):
        if len(row) != width:
            raise ValueError(f"{path.name} line {number + 1}: {len(row)} fields, expected {width}")
    return np.array(rows, dtype=np.int64).reshape(-1, width)


def clip(values):
    return np.clip(values, DATA_MIN, DATA_MAX)


def check_kernel(directory, name, config):
    points = config["points"]
    twiddles = config["twiddles"]
    kind = config["kind"]
    failures = []

    stim = read_rows(directory / f"{name}_stim.txt", 4 + 2 * points + twiddles)
    out = read_rows(directory / f"{name}_out.txt", 3 + 2 * points)
    classes = json.loads((directory / f"{name}_meta.json").read_text())["classes"]

    # Protocol: order, latency, reset and throughput
    accepted_lines = np.nonzero((stim[:, 0] == 1) & (stim[:, 1] == 1))[0]
    reset_lines = np.nonzero(stim[:, 0] == 0)[0]
    if out.shape[0] == 0:
        return [f"{name}: no outputs"], None
    out_cycle = out[:, 0]
    out_tag = out[:, 1]
    # Line i is sampled by the kernel at cycle i + 2 of the harness count
    line_of_tag = {int(stim[i, 2]): int(i) for i in accepted_lines}
    first_line = line_of_tag.get(int(out_tag[0]))
    if first_line is None:
        return [f"{name}: first output tag {out_tag[0]} was never accepted"], None
    latency = int(out_cycle[0]) - (first_line + 2)
    expected_tags = []
    for i in accepted_lines:
        killed = np.any((reset_lines > i) & (reset_lines <= i + latency - 1))
        if not killed:
            expected_tags.append(int(stim[i, 2]))
    if list(out_tag) != expected_tags:
        failures.append(f"{name}: output tags differ from the accepted, unflushed inputs "
                        f"({len(out_tag)} outputs, {len(expected_tags)} expected)")
        return failures, None
    seen_lines = np.array([line_of_tag[int(t)] for t in out_tag])
    latencies = out_cycle - (seen_lines + 2)
    if np.any(latencies != latency):
        failures.append(f"{name}: latency varies between {latencies.min()} and {latencies.max()}")
    killed_count = len(accepted_lines) - len(expected_tags)
    if killed_count == 0:
        failures.append(f"{name}: the reset flushed no beat in flight")
    run = longest = 1
    for j in range(1, len(seen_lines)):
        run = run + 1 if (seen_lines[j] == seen_lines[j - 1] + 1 and out_cycle[j] == out_cycle[j - 1] + 1) else 1
        longest = max(longest, run)

    # Values
    rows = stim[seen_lines]
    shift = rows[:, 3]
    x = rows[:, 4:4 + points] + 1j * rows[:, 4 + points:4 + 2 * points]
    twiddle = rows[:, 4 + 2 * points:]
    labels = np.array([classes[int(t)] for t in out_tag])
    exact, model, bound, exact_path = evaluate(config, x.astype(np.complex128), twiddle)
    scale = np.power(2.0, -shift.astype(np.float64))[:, None]
    got_re = out[:, 3:3 + points].astype(np.float64)
    got_im = out[:, 3 + points:3 + 2 * points].astype(np.float64)
    sat = out[:, 2]
    rounding = ROUNDING_BOUND[kind]

    report = dict(beats=len(out_tag), latency=latency, burst=longest, killed=killed_count)
    worst_exact = 0.0
    worst_model = 0.0
    worst_zero = 0.0
    worst_full = 0.0
    worst_left = 0.0
    worst_by_class = {}
    exact_checked = 0
    ties = 0
    sat_one = sat_zero = sat_open = 0

    limit_re = (exact.real * scale > DATA_MIN - 0.5) & (exact.real * scale < DATA_MAX + 0.5)
    limit_im = (exact.imag * scale > DATA_MIN - 0.5) & (exact.imag * scale < DATA_MAX + 0.5)
    unclipped_beats = np.all(limit_re & limit_im, axis=1)

    for part, got in (("re", got_re), ("im", got_im)):
        target_exact = (exact.real if part == "re" else exact.imag) * scale
        target_model = (model.real if part == "re" else model.imag) * scale
        tol_model = 0.5 + rounding * scale + FLOAT_SLACK
        tol_exact = 0.5 + (rounding + bound) * scale + FLOAT_SLACK

        # Exact paths: convergent rounding, bit for bit
        expected = clip(np.round(target_exact))
        wrong = exact_path & (got != expected)
        if np.any(wrong):
            b, k = np.argwhere(wrong)[0]
            failures.append(f"{name}: exact {part}[{k}] tag {out_tag[b]} = {got[b, k]:.0f}, "
                            f"expected {expected[b, k]:.0f} (value {target_exact[b, k]}, shift {shift[b]})")
        exact_checked += int(np.count_nonzero(exact_path))
        ties += int(np.count_nonzero(exact_path & (np.abs(target_exact - np.floor(target_exact)) == 0.5)))

        # All outputs against the model with 18-bit constants
        error_model = np.abs(got - clip(target_model))
        bad = error_model > tol_model
        if np.any(bad):
            b, k = np.argwhere(bad)[0]
            failures.append(f"{name}: {part}[{k}] tag {out_tag[b]} ({labels[b]}) = {got[b, k]:.0f}, "
                            f"model {target_model[b, k]:.3f}, shift {shift[b]}, "
                            f"error {error_model[b, k]:.3f} > {tol_model[b, 0]:.3f} LSB "
                            f"({int(np.count_nonzero(bad))} components)")

        # All outputs against the exact DFT
        error_exact = np.abs(got - clip(target_exact))
        bad = error_exact > tol_exact
        if np.any(bad):
            b, k = np.argwhere(bad)[0]
            failures.append(f"{name}: {part}[{k}] tag {out_tag[b]} ({labels[b]}) = {got[b, k]:.0f}, "
                            f"DFT {target_exact[b, k]:.3f}, error {error_exact[b, k]:.3f} > "
                            f"{tol_exact[b, k]:.3f} LSB ({int(np.count_nonzero(bad))} components)")

        # Accuracy figures over beats without any clipped component, since a
        # clipped component still adds its twiddle error to the other one.
        # Negative shifts are given in LSB of the unshifted result.
        inside = unclipped_beats[:, None] & np.ones_like(target_exact, dtype=bool)
        accuracy = np.where(inside, np.abs(got - target_exact), 0.0)
        right = (shift >= 0)[:, None]
        worst_exact = max(worst_exact, float(np.where(right, accuracy, 0.0).max()))
        worst_model = max(worst_model, float(np.where(right & inside, error_model, 0.0).max()))
        worst_zero = max(worst_zero, float(np.where((shift == 0)[:, None], accuracy, 0.0).max()))
        worst_full = max(worst_full, float(np.where((shift == config["growth"])[:, None], accuracy, 0.0).max()))
        worst_left = max(worst_left, float(np.where(right, 0.0, accuracy / scale).max()))
        for label in np.unique(labels):
            rows_of = (labels == label)[:, None] & right
            if np.any(rows_of):
                worst_by_class[label] = max(worst_by_class.get(label, 0.0),
                                            float(np.where(rows_of, accuracy, 0.0).max()))

    # Saturation flag, where the model decides it beyond the rounding bound
    margin = np.where(exact_path, 0.0, rounding * scale + FLOAT_SLACK)
    clip_sure = np.zeros(len(out_tag), dtype=bool)
    inside_sure = np.ones(len(out_tag), dtype=bool)
    for part in ("re", "im"):
        value = np.where(exact_path, (exact.real if part == "re" else exact.imag),
                         (model.real if part == "re" else model.imag)) * scale
        high_clip = value >= DATA_MAX + 0.5 + margin
        low_clip = value < DATA_MIN - 0.5 - margin
        high_safe = value < DATA_MAX + 0.5 - margin
        low_safe = value >= DATA_MIN - 0.5 + margin
        clip_sure |= np.any(high_clip | low_clip, axis=1)
        inside_sure &= np.all(high_safe & low_safe, axis=1)
    missing = clip_sure & (sat == 0)
    spurious = inside_sure & (sat == 1)
    if np.any(missing):
        failures.append(f"{name}: out_sat low on {int(np.count_nonzero(missing))} clipped results "
                        f"(first tag {out_tag[np.argmax(missing)]})")
    if np.any(spurious):
        failures.append(f"{name}: out_sat high on {int(np.count_nonzero(spurious))} unclipped results "
                        f"(first tag {out_tag[np.argmax(spurious)]})")
    sat_one = int(np.count_nonzero(clip_sure))
    sat_zero = int(np.count_nonzero(inside_sure))
    sat_open = len(out_tag) - sat_one - sat_zero

    if ties == 0:
        failures.append(f"{name}: no rounding tie was exercised")
    if sat_one == 0:
        failures.append(f"{name}: no clip was exercised")
    if longest < 1000:
        failures.append(f"{name}: longest back-to-back run is {longest} beats")

    report.update(worst_exact=worst_exact, worst_model=worst_model, worst_zero=worst_zero,
                  worst_full=worst_full, worst_left=worst_left, by_class=worst_by_class,
                  exact_checked=exact_checked, ties=ties, sat_one=sat_one, sat_zero=sat_zero,
                  sat_open=sat_open)
    return failures, report


def check(directory):
    self_test()
    all_failures = []
    for name, config in KERNELS.items():
        try:
            failures, report = check_kernel(directory, name, config)
        except (OSError, ValueError, KeyError) as error:
            failures, report = [f"{name}: cannot check ({error})"], None
        all_failures += failures
        status = "FAIL" if failures else "PASS"
        if report is None:
            print(f"{status} {name}")
            continue
        by_class = ", ".join(f"{k} {v:.3f}" for k, v in sorted(report["by_class"].items()))
        print(f"{status} {name:7s} worst error {report['worst_exact']:.3f} LSB against the float64 DFT "
              f"(shift 0: {report['worst_zero']:.3f}, full scale at shift {config['growth']}: "
              f"{report['worst_full']:.3f}), {report['worst_model']:.3f} LSB against the "
              f"18-bit-constant model")
        print(f"     {'':7s} {report['beats']} beats, latency {report['latency']}, back-to-back run "
              f"{report['burst']}, {report['killed']} flushed by reset, {report['exact_checked']} exact "
              f"components ({report['ties']} ties), out_sat expected high {report['sat_one']} / low "
              f"{report['sat_zero']} / undecided {report['sat_open']}")
        print(f"     {'':7s} negative shifts: worst {report['worst_left']:.3f} LSB of the unshifted result; "
              f"shifts >= 0 by class: {by_class}")
    for failure in all_failures:
        print(f"FAIL {failure}")
    if all_failures:
        print(f"kernel checks FAILED ({len(all_failures)} failures)")
        return 1
    print("kernel checks passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=("generate", "check"))
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    args = parser.parse_args()
    if args.action == "generate":
        self_test()
        generate(args.dir)
        return 0
    return check(args.dir)


if __name__ == "__main__":
    sys.exit(main())

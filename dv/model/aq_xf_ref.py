# =============================================================================
# aq_xf_ref.py  Float64 reference and file formats for aq_transform
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Input range
# -----------------------------------------------------------------------------
DATA_W = 20
DATA_MIN = -(1 << (DATA_W - 1))
DATA_MAX = (1 << (DATA_W - 1)) - 1

# Five sigma to full scale: a component clips with probability 5.7e-7, so a
# 5,000-point vector is clipped about once in 170 vectors.
GAUSS_SIGMA = (1 << (DATA_W - 1)) / 5.0

# Full-scale input grows by up to 5 * sqrt(2) < 2^3 in the first radix-5 pass.
FULL_SCALE_SHIFT = 3

# Signed block exponent
EXP_W = 8
EXP_MIN = -(1 << (EXP_W - 1))
EXP_MAX = (1 << (EXP_W - 1)) - 1

# Growth bounds g of the pass kinds
GROWTH_R5 = 3
GROWTH_P8 = 4
GROWTH_P16 = 5
GROWTH_P2 = 2


def points(n1, r5_digits):
    return n1 * 5 ** r5_digits


# -----------------------------------------------------------------------------
# Vector generation
# -----------------------------------------------------------------------------
def uniform_vector(rng, n):
    re = rng.integers(DATA_MIN, DATA_MAX, size=n, endpoint=True)
    im = rng.integers(DATA_MIN, DATA_MAX, size=n, endpoint=True)
    return re.astype(np.int64), im.astype(np.int64)


def gaussian_vector(rng, n, sigma=GAUSS_SIGMA):
    re = np.rint(rng.normal(0.0, sigma, size=n))
    im = np.rint(rng.normal(0.0, sigma, size=n))
    clipped = int(np.count_nonzero((re < DATA_MIN) | (re > DATA_MAX)))
    clipped += int(np.count_nonzero((im < DATA_MIN) | (im > DATA_MAX)))
    re = np.clip(re, DATA_MIN, DATA_MAX).astype(np.int64)
    im = np.clip(im, DATA_MIN, DATA_MAX).astype(np.int64)
    return re, im, clipped


def corner_value(values):
    # Map a real sign pattern onto the two extremes of the 20-bit range
    return np.where(values >= 0.0, DATA_MAX, DATA_MIN).astype(np.int64)


def corner_tone(n, bin_index, phase):
    angle = 2.0 * np.pi * bin_index * np.arange(n) / n + phase
    return corner_value(np.cos(angle)), corner_value(np.sin(angle))


# -----------------------------------------------------------------------------
# Reference transform and error
# -----------------------------------------------------------------------------
def reference(re, im, in_exp=0):
    x = (np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64))
    return np.fft.fft(x * 2.0 ** in_exp)


def hardware_spectrum(out_re, out_im, out_exp):
    x = (np.asarray(out_re, dtype=np.float64) + 1j * np.asarray(out_im, dtype=np.float64))
    return x * 2.0 ** out_exp


# -----------------------------------------------------------------------------
# Block exponent
# -----------------------------------------------------------------------------
def held_exponent(total):
    return min(max(total, EXP_MIN), EXP_MAX)


# Growth bounds of the passes after the first, in schedule order
def later_growths(n1, r5_digits):
    power_of_two = [GROWTH_P8] if n1 == 8 else [GROWTH_P16, GROWTH_P2]
    before = 1 if r5_digits >= 3 else 0
    after = r5_digits - 1 - before
    return [GROWTH_R5] * before + power_of_two + [GROWTH_R5] * after


# When the first pass writes only zeros, every later pass has b = 0 and the
# shift g - 19, and each step of the sum is held to the exponent range.
def zero_out_exp(n1, r5_digits, in_exp, in_shift):
    exponent = held_exponent(in_exp + in_shift)
    for growth in later_growths(n1, r5_digits):
        exponent = held_exponent(exponent + growth - (DATA_W - 1))
    return exponent


# -----------------------------------------------------------------------------
# Pass model
# -----------------------------------------------------------------------------
# Each pass is computed exactly in float64, then shifted, rounded half to even
# and clipped. The kernels use 18-bit constants and twiddles, so a value that
# goes through a constant multiply can be off by an LSB, and a bit length
# taken from such values can differ. Values that need no constant multiply,
# such as an impulse at x0 with unit twiddles, are exact.
def round_shift_clip(values, shift):
    return np.clip(np.rint(values * 2.0 ** -shift), DATA_MIN, DATA_MAX)


def bit_length(values):
    words = np.concatenate([values.real.ravel(), values.imag.ravel()]).astype(np.int64)
    return int(np.bitwise_or.reduce(words ^ (words >> 63))).bit_length()


def radix5_pass(data, digit, r5_digits):
    low = 5 ** digit
    blocks = data.reshape(data.shape[0], -1, 5, low)
    spectrum = np.fft.fft(blocks, axis=2)
    turns = np.outer(np.arange(5), np.arange(low)) * 5 ** (r5_digits - 1 - digit)
    spectrum = spectrum * np.exp(-2j * np.pi * turns / 5 ** r5_digits)
    return spectrum.reshape(data.shape)


def p16_pass(data):
    result = np.empty_like(data)
    result[0::2] = np.fft.fft(data[0::2], axis=0)
    result[1::2] = np.fft.fft(data[1::2], axis=0)
    return result


def p2_pass(data):
    odd = data[1::2] * np.exp(-2j * np.pi * np.arange(16) / 32)[:, None]
    result = np.empty_like(data)
    result[0::2] = data[0::2] + odd
    result[1::2] = data[0::2] - odd
    return result


def pass_model(re, im, n1, r5_digits, in_shift=FULL_SCALE_SHIFT, in_exp=0):
    """Output in frequency order, out_exp, and (kind, shift, b) of every pass."""
    n2 = 5 ** r5_digits
    index = np.arange(n1 * n2)
    data = np.zeros((n1, n2), dtype=np.complex128)
    data[index % n1, index % n2] = np.asarray(re) + 1j * np.asarray(im)

    # Pass schedule
    digits = list(range(r5_digits - 1, -1, -1))
    middle = [("r5", GROWTH_R5, lambda x, d=d: radix5_pass(x, d, r5_digits))
              for d in digits[:2 if r5_digits >= 3 else 1]]
    if n1 == 8:
        power_of_two = [("p8", GROWTH_P8, lambda x: np.fft.fft(x, axis=0))]
    else:
        power_of_two = [("p16", GROWTH_P16, p16_pass), ("p2", GROWTH_P2, p2_pass)]
    after = [("r5", GROWTH_R5, lambda x, d=d: radix5_pass(x, d, r5_digits))
             for d in digits[len(middle):]]
    schedule = middle + power_of_two + after

    # Shifts from the bit length of the pass before
    passes = []
    exponent = held_exponent(in_exp + in_shift)
    for number, (kind, growth, compute) in enumerate(schedule):
        if number == 0:
            shift = in_shift
        else:
            shift = growth + passes[-1][2] - (DATA_W - 1)
            exponent = held_exponent(exponent + shift)
        values = compute(data)
        data = round_shift_clip(values.real, shift) + 1j * round_shift_clip(values.imag, shift)
        passes.append((kind, shift, bit_length(data)))

    # Storage to frequency order
    stored = np.arange(n1) if n1 == 8 else 2 * (np.arange(n1) % 16) + np.arange(n1) // 16
    reversed_k2 = np.zeros(n2, dtype=np.int64)
    for position in range(r5_digits):
        reversed_k2 = reversed_k2 * 5 + (np.arange(n2) // 5 ** position) % 5
    k1, k2 = np.meshgrid(np.arange(n1), np.arange(n2), indexing="ij")
    out = np.empty(n1 * n2, dtype=np.complex128)
    out[(n2 * k1 + n1 * k2) % (n1 * n2)] = data[stored[k1], reversed_k2[k2]]
    return out.real.astype(np.int64), out.imag.astype(np.int64), exponent, passes


def sqnr_db(expected, seen):
    signal = float(np.sum(np.abs(expected) ** 2))
    noise = float(np.sum(np.abs(expected - seen) ** 2))
    if noise == 0.0:
        return float("inf")
    if signal == 0.0:
        return float("-inf")
    return 10.0 * np.log10(signal / noise)


# -----------------------------------------------------------------------------
# Job file (read by the testbench)
# -----------------------------------------------------------------------------
RESET_NONE = 0
RESET_AFTER_INPUT_BEATS = 1
RESET_AFTER_LAST_INPUT = 2
RESET_AFTER_OUTPUT_BEATS = 3


class Job:
    def __init__(self, re, im, in_shift=FULL_SCALE_SHIFT, in_exp=0, bubble_permille=0,
                 max_gap=1, start_delay=0, seed=1, label="", reset_event=RESET_NONE,
                 reset_count=0):
        self.re = np.asarray(re, dtype=np.int64)
        self.im = np.asarray(im, dtype=np.int64)
        self.in_shift = int(in_shift)
        self.in_exp = int(in_exp)
        self.bubble_permille = int(bubble_permille)
        self.max_gap = int(max_gap)
        self.start_delay = int(start_delay)
        self.seed = int(seed)
        self.label = label
        self.reset_event = int(reset_event)
        self.reset_count = int(reset_count)


def write_jobs(path, n, jobs):
    for job in jobs:
        if len(job.re) != n or len(job.im) != n:
            raise ValueError("job %s has %d points, expected %d" % (job.label, len(job.re), n))
        if job.re.min() < DATA_MIN or job.re.max() > DATA_MAX:
            raise ValueError("job %s I out of range" % job.label)
        if job.im.min() < DATA_MIN or job.im.max() > DATA_MAX:
            raise ValueError("job %s Q out of range" % job.label)
    with open(path, "w") as handle:
        handle.write("%d %d\n" % (n, len(jobs)))
        for job in jobs:
            handle.write("%d %d %d %d %d %d %d %d\n" % (
                job.in_shift, job.in_exp, job.bubble_permille, job.max_gap, job.start_delay,
                job.seed, job.reset_event, job.reset_count))
            pairs = np.empty(2 * n, dtype=np.int64)
            pairs[0::2] = job.re
            pairs[1::2] = job.im
            handle.write(" ".join(map(str, pairs.tolist())))
            handle.write("\n")


# -----------------------------------------------------------------------------
# Result file (written by the testbench)
# -----------------------------------------------------------------------------
RESULT_FIELDS = ("job", "out_exp", "done_sat", "start", "first_in", "last_in", "first_out",
                 "last_out", "done", "aborted", "in_beats", "out_beats")


class Result:
    def __init__(self, fields, out_re, out_im):
        for name, value in zip(RESULT_FIELDS, fields):
            setattr(self, name, int(value))
        self.out_re = out_re
        self.out_im = out_im

    @property
    def cycles(self):
        return self.last_out - self.first_in + 1


def read_results(path, n):
    with open(path) as handle:
        tokens = handle.read().split()
    results = []
    position = 0
    record = len(RESULT_FIELDS) + 1
    while position < len(tokens):
        if tokens[position] != "X":
            raise ValueError("%s: unexpected token %r at %d" % (path, tokens[position], position))
        if position + record + 2 * n > len(tokens):
            raise ValueError("%s: truncated record at token %d" % (path, position))
        fields = tokens[position + 1:position + record]
        values = np.array(tokens[position + record:position + record + 2 * n], dtype=np.int64)
        results.append(Result(fields, values[0::2], values[1::2]))
        position += record + 2 * n
    return results

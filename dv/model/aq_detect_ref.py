# =============================================================================
# aq_detect_ref.py  Search reference and scaling model for aq_detect
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Constants of the interface and of the detect scaling
# -----------------------------------------------------------------------------
CELLS = 42
LANES = 5
DATA_W = 20
DATA_MIN = -(1 << (DATA_W - 1))
DATA_MAX = (1 << (DATA_W - 1)) - 1
EXP_MIN = -128
EXP_MAX = 127
RATIO_ONE = 256

ACC_W = 30
ACC_MAX = (1 << ACC_W) - 1
POWER_SHIFT = 15
AMOUNT_MAX = 63
FLOOR_NORM_W = 24
RECIP_W = 18
MANT_W = 32
MANT_MAX = (1 << MANT_W) - 1


def clog2(value):
    return int(value - 1).bit_length()


def exclusion_of(wideband):
    return 1 if wideband else 4


def acc_cells_of(wideband):
    return 1 if wideband else 7


def points(n1, r5_digits):
    return n1 * 5 ** r5_digits


class Build:
    def __init__(self, wideband, r5_digits):
        self.wideband = bool(wideband)
        self.points = points(32 if wideband else 8, r5_digits)
        self.beats = self.points // LANES
        self.exclusion = exclusion_of(wideband)
        self.acc_cells = acc_cells_of(wideband)
        self.floor_w = ACC_W + clog2(self.points) + clog2(CELLS)
        divisor = CELLS * self.points
        self.recip_shift = RECIP_W - 1 + clog2(divisor)
        self.reciprocal = ((1 << self.recip_shift) + divisor // 2) // divisor


# -----------------------------------------------------------------------------
# Transforms as seen by detect
# -----------------------------------------------------------------------------
class Transform:
    """One correlation transform output: X[k] = (re[k] + j im[k]) * 2^out_exp."""

    def __init__(self, cell, slot, first, last, re, im, out_exp, done_sat=False):
        self.cell = cell
        self.slot = slot
        self.first = first
        self.last = last
        self.re = np.asarray(re, dtype=np.int64)
        self.im = np.asarray(im, dtype=np.int64)
        self.out_exp = int(out_exp)
        self.done_sat = bool(done_sat)


class Result:
    FIELDS = ("power_exp", "peak_mant", "peak_index", "peak_cell", "second_mant",
              "second_index", "floor_mant", "detected", "saturated", "zero_power")

    def __init__(self, **values):
        for name in self.FIELDS:
            setattr(self, name, int(values[name]))

    def differences(self, other):
        return [(name, getattr(self, name), getattr(other, name)) for name in self.FIELDS
                if getattr(self, name) != getattr(other, name)]

    def __repr__(self):
        return " ".join("%s=%d" % (name, getattr(self, name)) for name in self.FIELDS)


def circular_outside(n, peak, exclusion):
    distance = np.abs(np.arange(n) - peak)
    distance = np.minimum(distance, n - distance)
    return distance > exclusion


# -----------------------------------------------------------------------------
# Float64 search, as defined by the interface specification
# -----------------------------------------------------------------------------
class SpecResult:
    def __init__(self, peak, peak_index, peak_cell, second, second_index, floor, detected,
                 zero_power, grid):
        self.peak = peak
        self.peak_index = peak_index
        self.peak_cell = peak_cell
        self.second = second
        self.second_index = second_index
        self.floor = floor
        self.detected = detected
        self.zero_power = zero_power
        self.grid = grid


def spec_search(build, transforms, ratio):
    grid = np.zeros((CELLS, build.points), dtype=np.float64)
    for item in transforms:
        power = item.re.astype(np.float64) ** 2 + item.im.astype(np.float64) ** 2
        grid[item.cell] += power * 2.0 ** (2 * item.out_exp)
    # argmax returns the first maximum, so ties go to the lowest cell, then index
    flat = int(np.argmax(grid))
    peak_cell, peak_index = divmod(flat, build.points)
    peak = float(grid[peak_cell, peak_index])
    row = np.where(circular_outside(build.points, peak_index, build.exclusion),
                   grid[peak_cell], -1.0)
    second_index = int(np.argmax(row))
    second = float(row[second_index])
    floor = float(np.mean(grid))
    zero_power = peak == 0.0
    detected = floor > 0.0 and peak > ratio / RATIO_ONE * floor
    return SpecResult(peak, peak_index, peak_cell, second, second_index, floor, detected,
                      zero_power, grid)


# -----------------------------------------------------------------------------
# Fixed-point model of the detect scaling
# -----------------------------------------------------------------------------
def round_shift(value, amount):
    """Convergent rounding of value / 2^amount, value >= 0, amount 0..63."""
    value = np.asarray(value, dtype=np.int64)
    amount = min(int(amount), AMOUNT_MAX)
    if amount == 0:
        return value.copy()
    if amount >= 62:
        return np.zeros_like(value)
    quotient = value >> amount
    rest = value & ((1 << amount) - 1)
    half = 1 << (amount - 1)
    up = (rest > half) | ((rest == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def round_shift_scalar(value, amount):
    amount = min(int(amount), AMOUNT_MAX)
    if amount == 0:
        return value
    quotient = value >> amount
    rest = value & ((1 << amount) - 1)
    half = 1 << (amount - 1)
    return quotient + (1 if rest > half or (rest == half and quotient & 1) else 0)


def scale_mant(value, shift):
    """Mantissa of value * 2^shift, rounded and clipped to 32 bits."""
    if shift >= 0:
        amount = min(shift, AMOUNT_MAX)
        if value != 0 and (value.bit_length() - 1) + amount >= MANT_W:
            return MANT_MAX, True
        return (value << amount) & MANT_MAX, False
    rounded = round_shift_scalar(value, min(-shift, AMOUNT_MAX))
    if rounded > MANT_MAX:
        return MANT_MAX, True
    return rounded, False


def cell_peaks(build, values):
    """Peak and second peak of one cell, straight from the definition."""
    order = np.arange(build.points)
    peak = int(np.lexsort((order, -values))[0])
    outside = circular_outside(build.points, peak, build.exclusion)
    candidates = np.where(outside, values, -1)
    second = int(np.lexsort((order, -candidates))[0])
    return peak, second


def normalised_key(value, exp):
    if value == 0:
        return (0, 0, 0)
    top = value.bit_length() - 1
    return (1, exp + top, value << (ACC_W - 1 - top))


def fixed_search(build, transforms, ratio):
    acc = {}
    acc_exp = {}
    saturated = False
    best = None
    floor_sum = 0
    floor_exp = 0
    floor_valid = False

    for item in transforms:
        saturated |= item.done_sat
        power = item.re * item.re + item.im * item.im
        block_exp = 2 * item.out_exp + POWER_SHIFT
        if item.first:
            total = round_shift(power, POWER_SHIFT)
            new_exp = block_exp
        else:
            gap = block_exp - acc_exp[item.slot]
            if gap >= 0:
                total = round_shift(acc[item.slot], gap) + round_shift(power, POWER_SHIFT)
                new_exp = block_exp
            else:
                total = acc[item.slot] + round_shift(power, POWER_SHIFT - gap)
                new_exp = acc_exp[item.slot]
        if np.any(total > ACC_MAX):
            saturated = True
            total = np.minimum(total, ACC_MAX)
        if not item.last:
            acc[item.slot] = total
            acc_exp[item.slot] = new_exp
            continue

        # Cell finished
        peak, second = cell_peaks(build, total)
        value = int(total[peak])
        key = normalised_key(value, new_exp)
        candidate = (key, item.cell, peak, value, new_exp, int(total[second]), second)
        if best is None:
            best = candidate
        else:
            better_key = key[0] > best[0][0] or (key[0] == best[0][0] and key[0] == 1 and
                                                 (key[1], key[2]) > (best[0][1], best[0][2]))
            same_key = key[0] == best[0][0] and (key[0] == 0 or (key[1], key[2]) ==
                                                 (best[0][1], best[0][2]))
            if better_key or (same_key and (item.cell, peak) < (best[1], best[2])):
                best = candidate

        cell_sum = int(np.sum(total))
        if not floor_valid or floor_sum == 0:
            floor_sum, floor_exp = cell_sum, new_exp
        elif cell_sum != 0:
            gap = new_exp - floor_exp
            if gap >= 0:
                floor_sum = round_shift_scalar(floor_sum, gap) + cell_sum
                floor_exp = new_exp
            else:
                floor_sum = floor_sum + round_shift_scalar(cell_sum, -gap)
        floor_valid = True

    if best is None:
        return Result(power_exp=0, peak_mant=0, peak_index=0, peak_cell=0, second_mant=0,
                      second_index=0, floor_mant=0, detected=0, saturated=saturated,
                      zero_power=1)

    _, cell, peak, value, exp, second_value, second = best
    if value == 0:
        return Result(power_exp=0, peak_mant=0, peak_index=peak, peak_cell=cell, second_mant=0,
                      second_index=second, floor_mant=0, detected=0, saturated=saturated,
                      zero_power=1)

    natural = exp + (value.bit_length() - 1) - (MANT_W - 1)
    record_exp = min(max(natural, EXP_MIN), EXP_MAX)
    clipped = natural > EXP_MAX
    peak_mant, flag = scale_mant(value, exp - record_exp)
    clipped |= flag
    second_mant, flag = scale_mant(second_value, exp - record_exp)
    clipped |= flag

    if floor_sum == 0:
        floor_norm, floor_norm_exp = 0, 0
    else:
        lead = build.floor_w - floor_sum.bit_length()
        floor_norm = (floor_sum << lead) >> (build.floor_w - FLOOR_NORM_W)
        floor_norm_exp = floor_exp + (build.floor_w - FLOOR_NORM_W) - lead
    floor_mant, flag = scale_mant(floor_norm * build.reciprocal,
                                  floor_norm_exp - build.recip_shift - record_exp)
    clipped |= flag

    detected = floor_mant != 0 and peak_mant * RATIO_ONE > ratio * floor_mant
    return Result(power_exp=record_exp, peak_mant=peak_mant, peak_index=peak, peak_cell=cell,
                  second_mant=second_mant, second_index=second, floor_mant=floor_mant,
                  detected=detected, saturated=saturated or clipped, zero_power=0)


def record_value(mant, exp):
    return float(mant) * 2.0 ** exp

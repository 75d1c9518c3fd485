# =============================================================================
# aq_model.py  Float64 search model, descriptors and records
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Build figures
# -----------------------------------------------------------------------------
CELLS = 42
CELLS_PER_OFFSET = 21
PHASE_MOD = 1 << 32


class Build:
    def __init__(self, wideband):
        self.wideband = bool(wideband)
        self.name = "wb" if wideband else "nb"
        self.points = 20000 if wideband else 5000
        self.rate = 20.0e6 if wideband else 5.0e6
        self.code_length = 10230 if wideband else 1023
        self.ring_blocks = 16 if wideband else 256
        self.max_blocks = 15 if wideband else 64
        self.slots = 4 if wideband else 16
        self.cells_per_set = 1 if wideband else 7
        self.exclusion = 1 if wideband else 4
        self.chip_words = 160 if wideband else 16
        self.align = 1 if wideband else 4
        self.offset_word = frequency_word(250.0, self.rate)
        self.code_rate_word = int(round(self.code_length / self.points * PHASE_MOD))


def frequency_word(hz, rate):
    return int(round(hz * PHASE_MOD / rate)) % PHASE_MOD


BUILDS = {False: Build(False), True: Build(True)}


def build_of(wideband):
    return BUILDS[bool(wideband)]


def cell_frequency(cell):
    return -10250.0 + 500.0 * cell


def cell_shift(cell):
    return cell // 2 - 10


# -----------------------------------------------------------------------------
# Sample values
# -----------------------------------------------------------------------------
def nb_value(fe_data):
    data = np.asarray(fe_data, dtype=np.int64)
    sign = (data >> 1) & 1
    magnitude = data & 1
    return (1 - 2 * sign) * (1 + 2 * magnitude)


def nb_byte(values):
    values = np.asarray(values, dtype=np.int64)
    if np.any((np.abs(values) != 1) & (np.abs(values) != 3)):
        raise ValueError("narrowband samples must be -3, -1, +1 or +3")
    sign = (values < 0).astype(np.int64)
    magnitude = (np.abs(values) == 3).astype(np.int64)
    return ((sign << 1) | magnitude).astype(np.uint8)


def wb_value(fe_data):
    data = np.asarray(fe_data, dtype=np.int64)
    i = data & 0xF
    q = (data >> 4) & 0xF
    i = np.where(i >= 8, i - 16, i)
    q = np.where(q >= 8, q - 16, q)
    return i + 1j * q


def wb_byte(values):
    values = np.asarray(values)
    i = np.real(values).astype(np.int64)
    q = np.imag(values).astype(np.int64)
    if i.min(initial=0) < -8 or i.max(initial=0) > 7 or q.min(initial=0) < -8 \
            or q.max(initial=0) > 7:
        raise ValueError("wideband I and Q must lie in -8 .. +7")
    return ((i & 0xF) | ((q & 0xF) << 4)).astype(np.uint8)


def sample_bytes(values, build):
    return wb_byte(values) if build.wideband else nb_byte(values)


# -----------------------------------------------------------------------------
# Chip sequences
# -----------------------------------------------------------------------------
def chip_words(bits, build):
    bits = np.asarray(bits, dtype=np.int64) & 1
    if len(bits) != build.code_length:
        raise ValueError("code has %d chips, expected %d" % (len(bits), build.code_length))
    padded = np.zeros(build.chip_words * 64, dtype=np.int64)
    padded[:len(bits)] = bits
    words = []
    for w in range(build.chip_words):
        value = 0
        for b in range(64):
            value |= int(padded[64 * w + b]) << b
        words.append(value)
    return words


def chips_of_words(words, build):
    bits = np.zeros(build.code_length, dtype=np.int64)
    for i in range(build.code_length):
        bits[i] = (words[i // 64] >> (i % 64)) & 1
    return bits


def code_replica(bits, build):
    n = np.arange(build.points, dtype=np.int64)
    index = ((n * build.code_rate_word) >> 32) % build.code_length
    return 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)[index]


# -----------------------------------------------------------------------------
# Correlation power
# -----------------------------------------------------------------------------
def wipe_off(samples, word, build):
    n = np.arange(build.points, dtype=np.int64)
    phase = (n * (word % PHASE_MOD)) % PHASE_MOD
    return np.asarray(samples) * np.exp(-2j * np.pi * phase.astype(np.float64) / PHASE_MOD)


def offset_word(centre_freq, sign, build):
    return (centre_freq + sign * build.offset_word) % PHASE_MOD


def correlation_grid(blocks, bits, centre_freq, build):
    code_spectrum = np.fft.fft(code_replica(bits, build))
    grid = np.zeros((CELLS, build.points), dtype=np.float64)
    for sign, first_cell in ((-1, 0), (1, 1)):
        word = offset_word(centre_freq, sign, build)
        cells = np.arange(first_cell, CELLS, 2)
        shifts = np.array([cell_shift(c) for c in cells])
        index = (np.arange(build.points)[None, :] + shifts[:, None]) % build.points
        for block in blocks:
            if len(block) != build.points:
                raise ValueError("block has %d samples, expected %d" % (len(block), build.points))
            spectrum = np.fft.fft(wipe_off(block, word, build))
            product = np.conj(spectrum[index]) * code_spectrum[None, :]
            grid[cells] += np.abs(np.fft.fft(product, axis=1)) ** 2
    return grid


def circular_distance(a, b, points):
    d = np.abs(np.asarray(a) - b) % points
    return np.minimum(d, points - d)


def second_peak(grid, cell, index, build):
    row = grid[cell]
    far = circular_distance(np.arange(build.points), index, build.points) > build.exclusion
    masked = np.where(far, row, -1.0)
    second_index = int(np.argmax(masked))
    return float(row[second_index]), second_index


class SearchResult:
    def __init__(self, grid, ratio, build, keep_grid=True):
        self.build = build
        self.ratio = ratio
        flat = int(np.argmax(grid))
        self.peak_cell, self.peak_index = divmod(flat, build.points)
        self.peak = float(grid[self.peak_cell, self.peak_index])
        self.second, self.second_index = second_peak(grid, self.peak_cell, self.peak_index, build)
        self.floor = float(np.mean(grid))
        self.zero_power = not np.any(grid != 0.0)
        if self.zero_power:
            self.peak = self.second = self.floor = 0.0
            self.peak_cell = self.peak_index = self.second_index = 0
        self.detect = self.floor > 0.0 and self.peak > ratio / 256.0 * self.floor
        self.grid = grid if keep_grid else None

    def ratio_db(self):
        if self.floor <= 0.0:
            return float("nan")
        return 10.0 * np.log10(self.peak / self.floor)

    def near_peaks(self, tolerance_db):
        # Grid positions whose power lies within tolerance of the peak
        if self.zero_power:
            return [(0, 0)]
        limit = self.peak * 10.0 ** (-tolerance_db / 10.0)
        cells, taus = np.nonzero(self.grid >= limit)
        return list(zip(cells.tolist(), taus.tolist()))

    def second_for(self, cell, index):
        return second_peak(self.grid, cell, index, self.build)

    def near_seconds(self, cell, index, tolerance_db):
        value, _ = self.second_for(cell, index)
        row = self.grid[cell]
        far = circular_distance(np.arange(self.build.points), index, self.build.points) \
            > self.build.exclusion
        limit = value * 10.0 ** (-tolerance_db / 10.0)
        return np.nonzero(far & (row >= limit))[0].tolist()

    def drop_grid(self):
        self.grid = None


def search(blocks, bits, centre_freq, ratio, build, keep_grid=True):
    grid = correlation_grid(blocks, bits, centre_freq, build)
    return SearchResult(grid, ratio, build, keep_grid)


# -----------------------------------------------------------------------------
# Descriptors
# -----------------------------------------------------------------------------
MASK64 = (1 << 64) - 1


class Descriptor:
    def __init__(self, start_epoch, blocks, centre_freq, ratio, chip_addr, tag=0,
                 reserved=(0, 0, 0, 0)):
        self.start_epoch = start_epoch
        self.blocks = blocks
        self.centre_freq = centre_freq
        self.ratio = ratio
        self.chip_addr = chip_addr
        self.tag = tag
        # Reserved bits, placed as raw masks over each word
        self.reserved = tuple(reserved)

    def words(self):
        w0 = (self.start_epoch & 0xFFFFFFFF) | ((self.blocks & 0x7F) << 32) \
            | ((self.tag & 0xFFFF) << 48)
        w1 = (self.centre_freq & 0xFFFFFFFF) | ((self.ratio & 0xFFFF) << 32)
        w2 = self.chip_addr & 0xFFFFFFFF
        w3 = 0
        raw = [w0, w1, w2, w3]
        return [(word | extra) & MASK64 for word, extra in zip(raw, self.reserved)]

    def reserved_set(self):
        w0, w1, w2, w3 = self.words()
        return bool((w0 >> 39) & 0x1FF or (w1 >> 48) or (w2 >> 32) or w3)

    def bad(self, build):
        return self.blocks == 0 or self.blocks > build.max_blocks or self.reserved_set()


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
OK = 0
DESC_ERROR = 1
CODE_ERROR = 2
BAD_DESCRIPTOR = 3
DATA_UNAVAILABLE = 4
ABORTED = 5
STATUS_NAMES = {OK: "OK", DESC_ERROR: "DESC_ERROR", CODE_ERROR: "CODE_ERROR",
                BAD_DESCRIPTOR: "BAD_DESCRIPTOR", DATA_UNAVAILABLE: "DATA_UNAVAILABLE",
                ABORTED: "ABORTED"}

FLAG_DETECT = 1
FLAG_SATURATED = 2
FLAG_ZERO_POWER = 4


class Record:
    FIELDS = ("status", "flags", "tag", "seq", "peak", "peak_index", "peak_cell", "pad", "exp",
              "second", "second_index", "desc_index", "floor", "start_epoch")

    def __init__(self, **values):
        for name in self.FIELDS:
            setattr(self, name, int(values.get(name, 0)))

    @classmethod
    def from_words(cls, words):
        w0, w1, w2, w3 = [int(w) & MASK64 for w in words]
        exp = (w1 >> 56) & 0xFF
        return cls(status=w0 & 0xFF, flags=(w0 >> 8) & 0xFF, tag=(w0 >> 16) & 0xFFFF,
                   seq=w0 >> 32, peak=w1 & 0xFFFFFFFF, peak_index=(w1 >> 32) & 0xFFFF,
                   peak_cell=(w1 >> 48) & 0x3F, pad=(w1 >> 54) & 0x3,
                   exp=exp - 256 if exp >= 128 else exp, second=w2 & 0xFFFFFFFF,
                   second_index=(w2 >> 32) & 0xFFFF, desc_index=(w2 >> 48) & 0xFFFF,
                   floor=w3 & 0xFFFFFFFF, start_epoch=w3 >> 32)

    def words(self):
        w0 = (self.status & 0xFF) | ((self.flags & 0xFF) << 8) | ((self.tag & 0xFFFF) << 16) \
            | ((self.seq & 0xFFFFFFFF) << 32)
        w1 = (self.peak & 0xFFFFFFFF) | ((self.peak_index & 0xFFFF) << 32) \
            | ((self.peak_cell & 0x3F) << 48) | ((self.pad & 0x3) << 54) \
            | ((self.exp & 0xFF) << 56)
        w2 = (self.second & 0xFFFFFFFF) | ((self.second_index & 0xFFFF) << 32) \
            | ((self.desc_index & 0xFFFF) << 48)
        w3 = (self.floor & 0xFFFFFFFF) | ((self.start_epoch & 0xFFFFFFFF) << 32)
        return [w0, w1, w2, w3]

    def power(self, mantissa):
        return float(mantissa) * 2.0 ** self.exp

    def status_name(self):
        return STATUS_NAMES.get(self.status, "code %d" % self.status)

    def __repr__(self):
        text = "%s flags=%02x tag=%04x seq=%d desc=%d epoch=%d" % (
            self.status_name(), self.flags, self.tag, self.seq, self.desc_index, self.start_epoch)
        if self.status == OK:
            text += " peak=%.6g@(%d,%d) second=%.6g@%d floor=%.6g exp=%d" % (
                self.power(self.peak), self.peak_cell, self.peak_index, self.power(self.second),
                self.second_index, self.power(self.floor), self.exp)
        return text


def power_fields(peak, second, floor):
    if peak <= 0.0:
        return 0, 0, 0, 0
    exp = int(np.floor(np.log2(peak))) - 31
    scale = 2.0 ** -exp

    def mantissa(value):
        return min(int(np.floor(value * scale + 0.5)), 0xFFFFFFFF)

    return exp, mantissa(peak), mantissa(second), mantissa(floor)


def expected_record(desc, seq, desc_index, status, result=None, saturated=False):
    record = Record(status=status, tag=desc.tag, seq=seq, desc_index=desc_index,
                    start_epoch=desc.start_epoch)
    if status == OK:
        exp, peak, second, floor = power_fields(result.peak, result.second, result.floor)
        record.exp = exp
        record.peak = peak
        record.second = second
        record.floor = floor
        record.peak_index = result.peak_index
        record.peak_cell = result.peak_cell
        record.second_index = result.second_index
        record.flags = (FLAG_DETECT if result.detect else 0) \
            | (FLAG_ZERO_POWER if result.zero_power else 0) \
            | (FLAG_SATURATED if saturated else 0)
    return record


# -----------------------------------------------------------------------------
# Record comparison
# -----------------------------------------------------------------------------
# Powers and the peak-to-floor ratio must agree within the requirement's
# 0.1 dB. A grid position is accepted when its model power lies within
# 0.02 dB of the model's choice, because the engine's rounding can reorder
# values that close.
POWER_TOL_DB = 0.1
TIE_TOL_DB = 0.02


def power_close(seen, expected, exp, tolerance_db=POWER_TOL_DB):
    slack = max(expected * (10.0 ** (tolerance_db / 10.0) - 1.0), 2.0 * 2.0 ** exp)
    return abs(seen - expected) <= slack


def db_error(seen, expected):
    if seen <= 0.0 or expected <= 0.0:
        return float("inf") if seen != expected else 0.0
    return 10.0 * np.log10(seen / expected)


def compare_record(seen, expected, result=None, saturated_either=False):
    errors = []

    def check(name, want):
        got = getattr(seen, name)
        if got != want:
            errors.append("%s %d, expected %d" % (name, got, want))

    # A descriptor that could not be read has no TAG or START_EPOCH to copy
    names = ("status", "seq", "desc_index", "pad") if expected.status == DESC_ERROR \
        else ("status", "tag", "seq", "desc_index", "start_epoch", "pad")
    for name in names:
        check(name, getattr(expected, name))

    if expected.status != OK:
        for name in ("peak", "peak_index", "peak_cell", "exp", "second", "second_index",
                     "floor"):
            check(name, 0)
        allowed = FLAG_SATURATED if expected.status == ABORTED else 0
        if seen.flags & ~allowed:
            errors.append("flags %02x on a %s record" % (seen.flags, expected.status_name()))
        return errors

    saturated = bool(seen.flags & FLAG_SATURATED)
    if not saturated_either and saturated != bool(expected.flags & FLAG_SATURATED):
        errors.append("SATURATED %d, expected %d" % (saturated,
                                                     bool(expected.flags & FLAG_SATURATED)))
    if seen.flags & ~(FLAG_DETECT | FLAG_SATURATED | FLAG_ZERO_POWER):
        errors.append("undefined flag bits %02x" % seen.flags)

    zero = bool(seen.flags & FLAG_ZERO_POWER)
    if zero != result.zero_power:
        errors.append("ZERO_POWER %d, expected %d" % (zero, result.zero_power))
    if result.zero_power:
        for name in ("peak", "second", "floor"):
            check(name, 0)
        if seen.flags & FLAG_DETECT:
            errors.append("DETECT set on a zero-power grid")
        return errors

    if seen.peak == 0 or not seen.peak >> 31:
        errors.append("PEAK mantissa %08x is not normalised" % seen.peak)
        return errors

    peak = seen.power(seen.peak)
    second = seen.power(seen.second)
    floor = seen.power(seen.floor)
    if not power_close(peak, result.peak, seen.exp):
        errors.append("PEAK %.6g, model %.6g (%.3f dB)" % (peak, result.peak,
                                                           db_error(peak, result.peak)))
    if not power_close(floor, result.floor, seen.exp):
        errors.append("FLOOR %.6g, model %.6g (%.3f dB)" % (floor, result.floor,
                                                            db_error(floor, result.floor)))
    if floor > 0.0 and result.floor > 0.0:
        ratio_error = db_error(peak / floor, result.peak / result.floor)
        if abs(ratio_error) > POWER_TOL_DB:
            errors.append("peak-to-floor ratio off by %.3f dB" % ratio_error)

    position = (seen.peak_cell, seen.peak_index)
    if position != (result.peak_cell, result.peak_index):
        if result.grid is None or position not in result.near_peaks(TIE_TOL_DB):
            errors.append("peak at cell %d index %d, model cell %d index %d" % (
                seen.peak_cell, seen.peak_index, result.peak_cell, result.peak_index))
            return errors

    if result.grid is not None:
        model_second, model_index = result.second_for(*position)
        allowed = result.near_seconds(position[0], position[1], TIE_TOL_DB)
    else:
        model_second, model_index = result.second, result.second_index
        allowed = [model_index]
    if not power_close(second, model_second, seen.exp):
        errors.append("SECOND %.6g, model %.6g (%.3f dB)" % (second, model_second,
                                                             db_error(second, model_second)))
    if seen.second_index != model_index and seen.second_index not in allowed:
        errors.append("SECOND_INDEX %d, model %d" % (seen.second_index, model_index))

    detect = bool(seen.flags & FLAG_DETECT)
    if detect != result.detect:
        margin = db_error(result.peak, result.ratio / 256.0 * result.floor)
        if abs(margin) > POWER_TOL_DB:
            errors.append("DETECT %d, model %d (margin %.3f dB)" % (detect, result.detect, margin))
    return errors

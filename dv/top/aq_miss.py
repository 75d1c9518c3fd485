# =============================================================================
# aq_miss.py  Stage-by-stage analysis of a detection sweep miss
# =============================================================================

from pathlib import Path

import numpy as np

import aq_model as model
import aq_scenario as scenario
import aq_top_check as check

# -----------------------------------------------------------------------------
# Formats and limits
# -----------------------------------------------------------------------------
SPEC_DROP = 4
SPEC_MAX = (1 << 15) - 1
POWER_DROP = 15
HEAD = 64
TIE_SIGMAS = 3.0

STAGES = ("wipe-off and code input", "data and code transforms", "stored spectra",
          "product scaling", "correlation transform", "power rounding", "record")


def db(ratio):
    return 10.0 * np.log10(ratio)


# Stored value of a 20-bit transform output, round(v / 16) half to even, clipped at 2^15 - 1
def stored(y):
    def narrow(values):
        return np.minimum(np.round(values / 2.0 ** SPEC_DROP), SPEC_MAX)
    return narrow(y.real) + 1j * narrow(y.imag)


def power_word(value):
    total = int(value.real) ** 2 + int(value.imag) ** 2
    word, rest = total >> POWER_DROP, total & ((1 << POWER_DROP) - 1)
    half = 1 << (POWER_DROP - 1)
    return word + (rest > half or (rest == half and word & 1))


def power_at(product, index):
    points = len(product)
    turn = np.exp(-2j * np.pi * (np.arange(points) * index % points) / points)
    return float(abs(np.dot(product, turn)) ** 2)


# -----------------------------------------------------------------------------
# Transform dump
# -----------------------------------------------------------------------------
class Dump:
    def __init__(self, path):
        raw = np.fromfile(path, dtype="<i4")
        rows = raw[:raw.size - raw.size % 13].reshape(-1, 13)
        tags = rows[:, 0]
        self.in_exp = {int(r[1]): int(r[5]) for r in rows[tags == check.TAG_START]}
        self.out_exp = {int(r[1]): int(r[4]) for r in rows[tags == check.TAG_DONE]}
        abandoned = set(rows[tags == check.TAG_ABANDON][:, 1].tolist())
        self.ins = check._group(rows[tags == check.TAG_IN])
        self.outs = check._group(rows[tags == check.TAG_OUT])
        self.seqs = [seq for seq in sorted(self.out_exp)
                     if seq in self.in_exp and seq not in abandoned and seq in self.ins
                     and seq in self.outs and len(self.ins[seq]) == len(self.outs[seq])]
        self.heads = np.array([self.assemble(self.ins, seq)[:HEAD] for seq in self.seqs])

    def assemble(self, rows, seq):
        return check._assemble(rows[seq], len(rows[seq]))

    # Input with its exponent, raw output and output exponent of the transform fed with vector
    def find(self, vector, what):
        unit = vector / np.linalg.norm(vector)
        scores = np.abs(self.heads @ np.conj(unit[:HEAD])) \
            / np.maximum(np.linalg.norm(self.heads, axis=1), 1e-30)
        for k in np.argsort(-scores)[:8]:
            seq = self.seqs[k]
            x = self.assemble(self.ins, seq)
            if len(x) == len(unit) and abs(np.vdot(unit, x)) / np.linalg.norm(x) > check.XF_MATCH:
                return x * 2.0 ** self.in_exp[seq], self.assemble(self.outs, seq), \
                    self.out_exp[seq]
        raise ValueError("no %s transform in the dump" % what)


# -----------------------------------------------------------------------------
# Analysis
# -----------------------------------------------------------------------------
def analyse(trial):
    """Values of the record's and the model's position after every stage of the design.

    Each stage's values come from the design's own numbers at that stage, with
    every later stage exact.
    """
    build = model.build_of(trial["wideband"])
    folder = Path(trial["case"])
    block = np.load(folder / ("block_%d.npy" % trial["seq"]))
    dump = Dump(folder / "xf.bin")
    code = model.code_replica(scenario.code_bits(trial["prn"], build), build)
    x, y, exp = dump.find(code, "code")
    codes = [np.fft.fft(x), y * 2.0 ** exp, stored(y) * 2.0 ** (exp + SPEC_DROP)]
    code_step = 2.0 ** (exp + SPEC_DROP)

    values = np.zeros((len(STAGES) + 1, 2))
    variance = 0.0
    for k, (cell, index) in enumerate((trial["record"], trial["model"])):
        sign = -1 if cell % 2 == 0 else 1
        wiped = model.wipe_off(block, model.offset_word(trial["centre"], sign, build), build)
        rotate = (np.arange(build.points) + model.cell_shift(cell)) % build.points
        product = np.conj(np.fft.fft(wiped)[rotate]) * np.fft.fft(code)
        values[0, k] = power_at(product, index)

        x, y, exp = dump.find(wiped, "data")
        datas = [np.fft.fft(x), y * 2.0 ** exp, stored(y) * 2.0 ** (exp + SPEC_DROP)]
        data_step = 2.0 ** (exp + SPEC_DROP)
        for stage in range(3):
            values[stage + 1, k] = power_at(np.conj(datas[stage][rotate]) * codes[stage], index)

        x, y, exp = dump.find(product, "correlation")
        values[4, k] = power_at(x, index)
        values[5, k] = abs(y[index]) ** 2 * 2.0 ** (2 * exp)
        values[6, k] = power_word(y[index]) * 2.0 ** (2 * exp + POWER_DROP)
        values[7, k] = trial["peak"] if k == 0 else values[6, k]

        # Rounding of the stored spectra (step^2 / 6 per complex value) and of the power word
        noise = data_step ** 2 / 6 * np.sum(np.abs(codes[2]) ** 2) \
            + code_step ** 2 / 6 * np.sum(np.abs(datas[2]) ** 2)
        power_step = 2.0 ** (2 * exp + POWER_DROP)
        variance += 2 * noise / values[0, k] + power_step ** 2 / 12 / values[0, k] ** 2

    gaps = [db(model_value / record_value) for record_value, model_value in values]
    shifts = np.diff(gaps)
    sigma = np.sqrt(variance)
    result = dict(gap=gaps[0], resolution=db(1 + sigma), gaps=gaps, shifts=list(shifts),
                  stage=STAGES[int(np.argmin(shifts))])

    # A record that names the smaller of the design's own two values is a fault of the peak search
    if gaps[-1] > 0.0:
        result["stage"] = "peak search"
    if gaps[0] < db(1 + TIE_SIGMAS * sigma) and gaps[-1] <= 0.0:
        result["cause"] = "near-tie below the resolution of the stored spectra and accumulators"
    else:
        result["cause"] = "arithmetic difference in the design, at the %s" % result["stage"]
    return result


def describe(trial, result):
    lines = ["%s: record cell %d index %d, model cell %d index %d" % (
        trial["label"], *trial["record"], *trial["model"])]
    lines.append("  model gap %.5f dB, resolution %.5f dB rms, largest shift at the %s" % (
        result["gap"], result["resolution"], result["stage"]))
    lines.append("  cause: %s" % result["cause"])
    lines.append("  gap after each stage: " + ", ".join(
        "%s %+.5f dB" % (name, gap) for name, gap in zip(STAGES, result["gaps"][1:])))
    return lines

# =============================================================================
# aq_scenario.py  Generated satellites, codes, samples and case folders
# =============================================================================

import threading
from pathlib import Path

import numpy as np

import aq_model as model

# -----------------------------------------------------------------------------
# Code generators
# -----------------------------------------------------------------------------
# Ten-stage preferred pair for the 1,023-chip family.
GOLD_G1_TAPS = (3, 10)
GOLD_G2_TAPS = (2, 3, 6, 8, 9, 10)

# Two fourteen-stage maximal sequences for the 10,230-chip family. Both are
# checked for a period of 16,383 by self_test().
LONG_A_TAPS = (1, 3, 5, 14)
LONG_B_TAPS = (1, 4, 8, 14)


def lfsr_sequence(taps, stages, length, state=None):
    # Fibonacci register: output is the last stage, feedback is the XOR of the taps
    register = [1] * stages if state is None else list(state)
    out = np.zeros(length, dtype=np.int64)
    for i in range(length):
        out[i] = register[stages - 1]
        feedback = 0
        for t in taps:
            feedback ^= register[t - 1]
        register = [feedback] + register[:-1]
    return out


def lfsr_period(taps, stages):
    register = [1] * stages
    start = list(register)
    for i in range(1, (1 << stages) + 1):
        feedback = 0
        for t in taps:
            feedback ^= register[t - 1]
        register = [feedback] + register[:-1]
        if register == start:
            return i
    return None


# Sequences are made once, on first use. Tests run in threads, so the pair is
# built under a lock and published together.
_SEQUENCES = {}
_SEQUENCES_LOCK = threading.Lock()


def sequence_pair(name, first_taps, second_taps, stages, length):
    with _SEQUENCES_LOCK:
        if name not in _SEQUENCES:
            _SEQUENCES[name] = (lfsr_sequence(first_taps, stages, length),
                                lfsr_sequence(second_taps, stages, length))
        return _SEQUENCES[name]


def gold_code(prn):
    # Family member prn is G1 XOR G2 delayed by a delay of its own
    g1, g2 = sequence_pair("gold", GOLD_G1_TAPS, GOLD_G2_TAPS, 10, 1023)
    delay = (5 + 37 * prn) % 1023
    return g1 ^ np.roll(g2, delay)


def long_code(prn):
    a, b = sequence_pair("long", LONG_A_TAPS, LONG_B_TAPS, 14, 16383)
    delay = (11 + 613 * prn) % 16383
    return (a ^ np.roll(b, delay))[:10230]


# Code number of the constant chip sequence, every chip +1, whose spectrum is bin 0 alone
CONSTANT_PRN = 0


def code_bits(prn, build):
    if prn == CONSTANT_PRN:
        return np.zeros(build.code_length, dtype=np.int64)
    return long_code(prn) if build.wideband else gold_code(prn)


# -----------------------------------------------------------------------------
# Signal synthesis
# -----------------------------------------------------------------------------
CARRIER_HZ = {False: 1575.42e6, True: 1176.45e6}
NB_IF_HZ = 1.25e6 + 3.0e3
NB_MAGNITUDE_THRESHOLD = 1.0
WB_LSB_PER_SIGMA = 2.5
BIT_MS = 20


class Satellite:
    def __init__(self, prn, code_phase, doppler, cn0, carrier_phase=0.0, data=True,
                 bit_offset_ms=0, code_doppler=True, seed=0):
        self.prn = prn
        self.code_phase = float(code_phase)
        self.doppler = float(doppler)
        self.cn0 = float(cn0)
        self.carrier_phase = float(carrier_phase)
        self.data = data
        self.bit_offset_ms = int(bit_offset_ms)
        self.code_doppler = code_doppler
        self.seed = seed

    def describe(self):
        return "prn %d phase %.2f doppler %.1f cn0 %.1f" % (self.prn, self.code_phase,
                                                            self.doppler, self.cn0)


def amplitude(cn0, build, sigma=1.0):
    ratio = 10.0 ** (cn0 / 10.0)
    if build.wideband:
        return sigma * np.sqrt(2.0 * ratio / build.rate)
    return 2.0 * sigma * np.sqrt(ratio / build.rate)


def satellite_signal(sat, build, first, count, intermediate=NB_IF_HZ):
    n = np.arange(first, first + count, dtype=np.float64)
    scale = 1.0 + sat.doppler / CARRIER_HZ[build.wideband] if sat.code_doppler else 1.0
    chips_per_sample = build.code_length / build.points
    position = (n - sat.code_phase) * chips_per_sample * scale
    chip = np.floor(position).astype(np.int64) % build.code_length
    value = 1.0 - 2.0 * code_bits(sat.prn, build)[chip]
    if sat.data:
        period = np.floor(position / build.code_length).astype(np.int64) + sat.bit_offset_ms
        bit_index = np.floor_divide(period, BIT_MS)
        rng = np.random.default_rng(1000 + 7 * sat.seed + sat.prn)
        low = int(bit_index.min())
        bits = 1.0 - 2.0 * rng.integers(0, 2, size=int(bit_index.max()) - low + 1)
        value = value * bits[bit_index - low]
    a = amplitude(sat.cn0, build)
    if build.wideband:
        phase = 2.0 * np.pi * sat.doppler * n / build.rate + sat.carrier_phase
        return a * value * np.exp(1j * phase)
    phase = 2.0 * np.pi * (intermediate + sat.doppler) * n / build.rate + sat.carrier_phase
    return a * value * np.cos(phase)


def analog(build, satellites, first, count, rng, noise=True, intermediate=NB_IF_HZ):
    if build.wideband:
        signal = np.zeros(count, dtype=np.complex128)
        if noise:
            signal += rng.normal(0.0, 1.0, count) + 1j * rng.normal(0.0, 1.0, count)
    else:
        signal = np.zeros(count, dtype=np.float64)
        if noise:
            signal += rng.normal(0.0, 1.0, count)
    for sat in satellites:
        signal = signal + satellite_signal(sat, build, first, count, intermediate)
    return signal


def quantize(signal, build):
    if build.wideband:
        i = np.clip(np.rint(np.real(signal) * WB_LSB_PER_SIGMA), -8, 7)
        q = np.clip(np.rint(np.imag(signal) * WB_LSB_PER_SIGMA), -8, 7)
        return (i + 1j * q).astype(np.complex128)
    sign = np.where(signal < 0.0, -1, 1)
    magnitude = np.where(np.abs(signal) > NB_MAGNITUDE_THRESHOLD, 3, 1)
    return (sign * magnitude).astype(np.int64)


def stream(build, satellites, blocks, seed, noise=True, first=0, intermediate=NB_IF_HZ):
    rng = np.random.default_rng(seed)
    count = blocks * build.points
    return quantize(analog(build, satellites, first, count, rng, noise, intermediate), build)


def centre_word(build, doppler=0.0, intermediate=NB_IF_HZ):
    # Carrier of the search centre, intermediate frequency included in NB
    centre = doppler if build.wideband else intermediate + doppler
    return model.frequency_word(centre, build.rate)


def random_satellites(build, rng, count, cn0, prns=None):
    chosen = prns if prns is not None else rng.choice(np.arange(1, 64), size=count,
                                                      replace=False)
    sats = []
    for prn in chosen:
        sats.append(Satellite(int(prn), rng.uniform(0.0, build.points),
                              rng.uniform(-10000.0, 10000.0), cn0,
                              carrier_phase=rng.uniform(0.0, 2.0 * np.pi),
                              bit_offset_ms=int(rng.integers(0, BIT_MS)),
                              seed=int(rng.integers(0, 1 << 30))))
    return sats


# -----------------------------------------------------------------------------
# Special streams
# -----------------------------------------------------------------------------
def constant_stream(build, value, blocks):
    return np.full(blocks * build.points, value,
                   dtype=np.complex128 if build.wideband else np.int64)


def periodic_stream(block, blocks):
    return np.tile(np.asarray(block), blocks)


def blocks_of(values, build):
    values = np.asarray(values)
    if len(values) % build.points:
        raise ValueError("stream is not a whole number of blocks")
    return [values[i:i + build.points] for i in range(0, len(values), build.points)]


# -----------------------------------------------------------------------------
# Case folder
# -----------------------------------------------------------------------------
class CaseFolder:
    def __init__(self, path, build):
        self.path = Path(path)
        self.path.mkdir(parents=True, exist_ok=True)
        self.build = build
        self.sample_files = []

    def add_samples(self, values):
        index = len(self.sample_files)
        name = "samples_%d.bin" % index
        model.sample_bytes(values, self.build).tofile(self.path / name)
        self.sample_files.append(name)
        return index

    def write_chips(self, prn, words):
        with open(self.path / ("chips_%d.txt" % prn), "w") as handle:
            for word in words:
                handle.write("%016x\n" % word)

    def write_memory(self, image):
        with open(self.path / "mem.txt", "w") as handle:
            for addr in sorted(image):
                handle.write("%08x %016x\n" % (addr, image[addr]))

    def write_commands(self, lines):
        with open(self.path / "cmd.txt", "w") as handle:
            handle.write("\n".join(lines))
            handle.write("\nEND\n")

    def write_descriptors(self, entries):
        with open(self.path / "descriptors.txt", "w") as handle:
            for seq, index, desc in entries:
                handle.write("%d %d %s\n" % (seq, index,
                                             " ".join("%016x" % w for w in desc.words())))

    def write_expected(self, records):
        with open(self.path / "expected.txt", "w") as handle:
            for record in records:
                handle.write("%s  # %r\n" % (" ".join("%016x" % w for w in record.words()),
                                             record))


# -----------------------------------------------------------------------------
# Self test
# -----------------------------------------------------------------------------
def self_test():
    failures = []
    for name, taps, stages in (("gold G1", GOLD_G1_TAPS, 10), ("gold G2", GOLD_G2_TAPS, 10),
                               ("long A", LONG_A_TAPS, 14), ("long B", LONG_B_TAPS, 14)):
        period = lfsr_period(taps, stages)
        if period != (1 << stages) - 1:
            failures.append("%s period %s" % (name, period))

    # Gold family: three-valued cross-correlation -1, -65, 63
    a = 1 - 2 * gold_code(1)
    b = 1 - 2 * gold_code(2)
    cross = np.real(np.fft.ifft(np.fft.fft(a) * np.conj(np.fft.fft(b))))
    values = set(np.rint(cross).astype(int).tolist())
    if not values <= {-1, -65, 63}:
        failures.append("gold cross-correlation values %s" % sorted(values)[:6])
    auto = np.real(np.fft.ifft(np.abs(np.fft.fft(a)) ** 2))
    if int(np.rint(auto[0])) != 1023 or np.max(np.abs(auto[1:])) > 65.5:
        failures.append("gold autocorrelation")

    for wideband in (False, True):
        build = model.build_of(wideband)
        fe = np.arange(256, dtype=np.uint8)
        if wideband:
            values = model.wb_value(fe)
            if not np.array_equal(model.wb_byte(values), fe):
                failures.append("wideband byte round trip")
        else:
            values = model.nb_value(fe & 3)
            if not np.array_equal(model.nb_byte(values), fe & 3):
                failures.append("narrowband byte round trip")
        bits = code_bits(3, build)
        if not np.array_equal(model.chips_of_words(model.chip_words(bits, build), build), bits):
            failures.append("%s chip word round trip" % build.name)
    return failures


if __name__ == "__main__":
    problems = self_test()
    for line in problems:
        print("FAIL: " + line)
    print("%d passed, %d failed" % (1 if not problems else 0, 1 if problems else 0))
    raise SystemExit(1 if problems else 0)

# =============================================================================
# aq_top_check.py  Simulation log, record and transform checks
# =============================================================================

import re

import numpy as np

# -----------------------------------------------------------------------------
# Transform accuracy
# -----------------------------------------------------------------------------
# Every transform at the top level takes code, data or correlation input. An
# error vector 50 dB below the signal changes the power of a bin that holds
# the whole signal energy by at most 2 x 10^(-50/20) = 0.63 % (0.03 dB), a
# third of the 0.1 dB record tolerance, and leaves 20 dB below the 70 dB
# full-scale target for inputs that use only part of the 20-bit range.
XF_SQNR_MIN_DB = 50.0
XF_SCREEN = 64
XF_MATCH = 0.999
# Code and data inputs against the model's replica and wipe-off, after a complex scale
XF_INPUT_MIN_DB = 40.0

# Transform speed, counted from the first input beat to the last output beat
XF_CYCLES_MAX = {False: 6000, True: 27500}

TAG_START = 0x58460001
TAG_IN = 0x58460002
TAG_OUT = 0x58460003
TAG_DONE = 0x58460004
TAG_ABANDON = 0x58460005

# A stored spectrum component clips from this value, and a stored exponent above 127 is held
STORE_CLIP = (1 << 19) - 8
STORE_EXP_OFFSET = 4
EXP_MAX = 127

# The store feeds every correlation with in_shift 3, and code and data sources use 0 or 2
CORRELATION_SHIFT = 3


def sqnr_db(expected, seen):
    signal = float(np.sum(np.abs(expected) ** 2))
    noise = float(np.sum(np.abs(expected - seen) ** 2))
    if noise == 0.0:
        return float("inf")
    if signal == 0.0:
        return float("-inf")
    return 10.0 * np.log10(signal / noise)


def _group(rows):
    if len(rows) == 0:
        return {}
    if np.any(np.diff(rows[:, 1]) < 0):
        rows = rows[np.argsort(rows[:, 1], kind="stable")]
    keys, first = np.unique(rows[:, 1], return_index=True)
    bounds = list(first[1:]) + [len(rows)]
    return {int(k): rows[a:b] for k, a, b in zip(keys, first, bounds)}


def _assemble(rows, count):
    points = np.zeros(count * 5, dtype=np.complex128)
    index = rows[:, 2].astype(np.int64)
    for lane in range(5):
        points[index + lane * count] = rows[:, 3 + lane] + 1j * rows[:, 8 + lane]
    return points


class Candidates:
    # Known code and data inputs, used only to name each transform's kind
    def __init__(self):
        self.names = []
        self.vectors = []
        self.heads = {}

    def add(self, name, vector):
        vector = np.asarray(vector, dtype=np.complex128)
        norm = np.linalg.norm(vector)
        if norm > 0.0:
            self.names.append(name)
            self.vectors.append(vector / norm)
            self.heads = {}

    def input_sqnr(self, name, x):
        reference = self.vectors[self.names.index(name)]
        fitted = np.vdot(reference, x) * reference
        error = np.linalg.norm(x - fitted)
        signal = np.linalg.norm(fitted)
        if error == 0.0:
            return float("inf")
        return 20.0 * np.log10(signal / error) if signal > 0.0 else float("-inf")

    def classify(self, x):
        norm = np.linalg.norm(x)
        if norm == 0.0 or not self.vectors:
            return None
        size = len(x)
        if size not in self.heads:
            vectors = [v for v in self.vectors if len(v) == size]
            names = [n for n, v in zip(self.names, self.vectors) if len(v) == size]
            heads = np.array([v[:XF_SCREEN] for v in vectors]) if vectors else None
            self.heads[size] = (heads, names, vectors)
        heads, names, vectors = self.heads[size]
        if not vectors:
            return None
        head = x[:XF_SCREEN]
        head_norm = np.linalg.norm(head)
        if head_norm == 0.0:
            order = range(len(vectors))
        else:
            scores = np.abs(np.conj(heads) @ head) / head_norm
            order = np.argsort(-scores)[:6]
        for k in order:
            if abs(np.vdot(vectors[k], x)) / norm > XF_MATCH:
                return names[k]
        return None

    def knows_size(self, size):
        return any(len(v) == size for v in self.vectors)


def _cycle(low, high):
    return (int(low) & 0xFFFFFFFF) | ((int(high) & 0xFFFFFFFF) << 32)


class Finished:
    # What the exact detect check needs of one finished transform
    def __init__(self, kind, label, start, in_exp, out_exp, done_sat, store_sat):
        self.kind = kind
        self.label = label
        self.start = start
        self.in_exp = in_exp
        self.out_exp = out_exp
        self.done_sat = done_sat
        self.store_sat = store_sat


class TransformReport:
    def __init__(self):
        self.count = 0
        self.abandoned = 0
        self.kinds = {}
        self.worst = {}
        self.input_worst = {}
        self.failures = []
        self.saturated = []
        self.protocol = []
        self.cycles = []
        self.spans = {}
        self.sequence = []
        self.timeline = []
        self.finished = {}
        self.outputs = {}

    def windows(self, kind):
        # Start and end cycles of the finished or abandoned transforms of one kind
        return [(start, end) for _, start, end, found in self.timeline
                if found == kind and end is not None]

    def release_outputs(self):
        self.outputs = None

    def summary(self):
        parts = []
        for kind in sorted(self.kinds):
            parts.append("%s %d (worst %.1f dB)" % (kind, self.kinds[kind], self.worst[kind]))
        return ", ".join(parts) if parts else "none"


def check_transforms(path, candidates):
    report = TransformReport()
    try:
        raw = np.fromfile(path, dtype="<i4")
    except OSError as error:
        report.protocol.append("transform dump unreadable: %s" % error)
        return report
    if raw.size % 13:
        report.protocol.append("transform dump is truncated")
        raw = raw[:raw.size - raw.size % 13]
    rows = raw.reshape(-1, 13)
    tags = rows[:, 0]
    starts = {int(r[1]): r for r in rows[tags == TAG_START]}
    dones = {int(r[1]): r for r in rows[tags == TAG_DONE]}
    ins = _group(rows[tags == TAG_IN])
    outs = _group(rows[tags == TAG_OUT])
    abandoned = {int(r[1]): r for r in rows[tags == TAG_ABANDON]}
    report.abandoned = len(abandoned)
    found = {}

    for seq in sorted(dones):
        if seq in abandoned or seq not in starts:
            continue
        start = starts[seq]
        done = dones[seq]
        in_rows = ins.get(seq)
        out_rows = outs.get(seq)
        if in_rows is None or out_rows is None or len(in_rows) != len(out_rows):
            report.protocol.append("transform %d has %s input and %s output beats" % (
                seq, 0 if in_rows is None else len(in_rows),
                0 if out_rows is None else len(out_rows)))
            continue
        count = len(in_rows)
        x = _assemble(in_rows, count)
        spectrum = _assemble(out_rows, count)
        in_exp = int(start[5])
        out_exp = int(done[4])
        expected = np.fft.fft(x * 2.0 ** in_exp)
        seen = spectrum * 2.0 ** out_exp
        quality = sqnr_db(expected, seen)
        label = candidates.classify(x) if candidates is not None else None
        kind = "correlation" if label is None else label.split(":")[0]
        report.count += 1
        report.kinds[kind] = report.kinds.get(kind, 0) + 1
        report.worst[kind] = min(report.worst.get(kind, float("inf")), quality)
        if label is not None:
            accuracy = candidates.input_sqnr(label, x)
            report.input_worst[kind] = min(report.input_worst.get(kind, float("inf")), accuracy)
            if not accuracy >= XF_INPUT_MIN_DB:
                report.failures.append("transform %d (%s) input %.1f dB from the model, below "
                                       "%.0f dB" % (seq, kind, accuracy, XF_INPUT_MIN_DB))
        cycles = (int(done[2]) & 0xFFFFFFFF) - (int(start[2]) & 0xFFFFFFFF)
        report.cycles.append(cycles)
        first_in = _cycle(done[9], done[10])
        last_out = _cycle(done[11], done[12])
        if first_in == 0 or last_out < first_in:
            report.protocol.append("transform %d has no input-to-output span" % seq)
        else:
            span = last_out - first_in + 1
            report.spans[kind] = max(report.spans.get(kind, 0), span)
        report.sequence.append((seq, kind, label))
        found[seq] = kind

        # An all-zero input matches no candidate, so its source shift names it
        source = kind
        if not np.any(x):
            source = "correlation" if int(start[4]) == CORRELATION_SHIFT else "data"

        # Detect takes the exponent of the first output beat
        first_exp = int(done[8])
        if source == "correlation":
            report.outputs[seq] = (spectrum.real.astype(np.int32), spectrum.imag.astype(np.int32))
            store_sat = False
        else:
            store_sat = bool(done[5]) or first_exp + STORE_EXP_OFFSET > EXP_MAX \
                or int(out_rows[:, 3:13].max()) >= STORE_CLIP
        report.finished[seq] = Finished(source, label, _cycle(start[2], start[3]), in_exp,
                                        first_exp, bool(done[5]), store_sat)
        if done[5]:
            report.saturated.append((seq, kind))
        if not quality >= XF_SQNR_MIN_DB:
            report.failures.append("transform %d (%s, %d points) SQNR %.1f dB below %.0f dB" % (
                seq, kind, 5 * count, quality, XF_SQNR_MIN_DB))

    # Abandoned transforms are named only when their input is complete
    for seq in sorted(abandoned):
        in_rows = ins.get(seq)
        if in_rows is None or candidates is None:
            continue
        x = _assemble(in_rows, len(in_rows))
        if candidates.knows_size(len(x)):
            label = candidates.classify(x)
            found[seq] = "correlation" if label is None else label.split(":")[0]

    # Start and end cycles of every transform
    for seq in sorted(starts):
        start = _cycle(starts[seq][2], starts[seq][3])
        end = dones.get(seq, abandoned.get(seq))
        if end is not None:
            end = _cycle(end[2], end[3])
        report.timeline.append((seq, start, end, found.get(seq)))

    # A transform left open at the end of the run produced no checked output
    for seq in sorted(starts):
        if seq not in dones and seq not in abandoned:
            report.protocol.append("transform %d started and never finished" % seq)
    return report


def span_failures(report, wideband):
    limit = XF_CYCLES_MAX[bool(wideband)]
    return ["%s transforms take up to %d cycles, above %d" % (kind, span, limit)
            for kind, span in sorted(report.spans.items()) if span > limit]


# -----------------------------------------------------------------------------
# Simulation log
# -----------------------------------------------------------------------------
class WriteBurst:
    def __init__(self, fields):
        self.accepted = int(fields[1])
        self.cycle = int(fields[2])
        self.addr = int(fields[3], 16)
        self.beats = int(fields[4])
        self.resp = int(fields[5])
        self.data = [int(f, 16) for f in fields[6:]]
        self.response_cycle = None


class FrontEndLast:
    # Clock count at the fe_clk edge that took the last sample of a play
    def __init__(self, fields):
        self.cycle = int(fields[1])
        self.file = int(fields[2])
        self.index = int(fields[3])


class FrontEndEdge:
    # Sample on the front-end pins at a given fe_clk edge after a timed write
    def __init__(self, fields):
        self.accept = int(fields[1])
        self.cycle = int(fields[2])
        self.edges = int(fields[3])
        self.valid = int(fields[4])
        self.file = int(fields[5])
        self.index = int(fields[6])


class PollNow:
    # Read before the last (accepted at previous), last read accepted and answered
    def __init__(self, fields):
        self.previous = int(fields[1])
        self.accepted = int(fields[2])
        self.answered = int(fields[3])
        self.addr = int(fields[4], 16)
        self.data = int(fields[5], 16)
        self.matched = fields[6] == "1"
        self.reads = int(fields[7])


class TimedAttempt:
    # One attempt of a timed write: offered, accepted and answered clocks, response
    def __init__(self, fields):
        self.issued = int(fields[1])
        self.accepted = int(fields[2])
        self.answered = int(fields[3])
        self.resp = int(fields[4])


class TimedWrite:
    # A write repeated after SLVERR, its attempts, the sample logged after the
    # acceptance of its OKAY attempt, and the probe read beside it
    SLVERR = 2

    def __init__(self, fields, attempts, edge):
        self.issued = int(fields[1])
        self.accepted = int(fields[2])
        self.addr = int(fields[3], 16)
        self.data = int(fields[4], 16)
        self.okay = fields[5] == "1"
        self.probe_offered = int(fields[6])
        self.probe_accepted = int(fields[7])
        self.probe_answered = int(fields[8])
        self.probed = fields[9] == "1"
        self.probe_data = int(fields[10], 16)
        self.attempts = attempts
        self.refused = [a for a in attempts if a.resp == self.SLVERR]
        self.edge = edge


class LoggedWrite:
    # Write of any response, response 4 when a reset cut it short
    def __init__(self, fields):
        self.issued = int(fields[1])
        self.accepted = int(fields[2])
        self.answered = int(fields[3])
        self.addr = int(fields[4], 16)
        self.data = int(fields[5], 16)
        self.resp = int(fields[6])


class SimLog:
    def __init__(self, path):
        self.errors = []
        self.reads = []
        self.writes = []
        self.responses = []
        self.marks = {}
        self.logged_reads = []
        self.polls = []
        self.irq = []
        self.resets = []
        self.fe_resets = []
        self.concurrent = []
        self.xf_progress = []
        self.fe_last = []
        self.fe_edges = []
        self.polls_now = []
        self.timed_writes = []
        self.logged_writes = []
        self._attempts = []
        self._edge = None
        self.stalls = {}
        self.done = None
        self.unparsed = []
        with open(path, errors="replace") as handle:
            for line in handle:
                self._parse(line.rstrip("\n"))

        # Attempts of a timed write whose summary line never came
        self.unparsed += ["WRTRY %d %d %d %d" % (a.issued, a.accepted, a.answered, a.resp)
                          for a in self._attempts]
        for burst in self.writes:
            for response in self.responses:
                if response[1] == burst.addr and response[0] >= burst.cycle \
                        and response[3] is None:
                    burst.response_cycle = response[0]
                    response[3] = burst
                    break

    def _parse(self, line):
        fields = line.split()
        if not fields:
            return
        kind = fields[0]
        if kind == "ERROR":
            self.errors.append(line)
        elif kind == "AR":
            self.reads.append((int(fields[1]), int(fields[2], 16), int(fields[3])))
        elif kind == "RB":
            pass
        elif kind == "AW":
            pass
        elif kind == "W":
            self.writes.append(WriteBurst(fields))
        elif kind == "B":
            self.responses.append([int(fields[1]), int(fields[2], 16), int(fields[3]), None])
        elif kind == "MARK":
            self.marks[int(fields[1])] = int(fields[2])
        elif kind == "RDL":
            self.logged_reads.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                                      int(fields[4]), int(fields[5])))
        elif kind == "POLLED":
            self.polls.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
        elif kind == "IRQ":
            self.irq.append((int(fields[1]), int(fields[2])))
        elif kind == "RST":
            self.resets.append((int(fields[1]), int(fields[2])))
        elif kind == "FERST":
            self.fe_resets.append((int(fields[1]), int(fields[2])))
        elif kind == "WRRD":
            self.concurrent.append((int(fields[1]), int(fields[2], 16), int(fields[3]),
                                    int(fields[4]), int(fields[5], 16)))
        elif kind == "XF":
            self.xf_progress.append((int(fields[1]), int(fields[2])))
        elif kind == "FELAST":
            self.fe_last.append(FrontEndLast(fields))
        elif kind == "FEEDGE":
            self._edge = FrontEndEdge(fields)
            self.fe_edges.append(self._edge)
        elif kind == "POLLNOW":
            self.polls_now.append(PollNow(fields))
        elif kind == "WRTRY":
            self._attempts.append(TimedAttempt(fields))
        elif kind == "WRTIMED":
            self.timed_writes.append(TimedWrite(fields, self._attempts, self._edge))
            self._attempts = []
            self._edge = None
        elif kind == "WRLOG":
            self.logged_writes.append(LoggedWrite(fields))
        elif kind == "STALL" and len(fields) == 5 and fields[3].isdigit() \
                and fields[4].isdigit():
            self.stalls[(fields[1], fields[2])] = (int(fields[3]), int(fields[4]))
        elif kind == "DONE":
            self.done = (int(fields[1]), int(fields[2]), int(fields[3]))
        elif kind in ("C", "FESENT", "SPUN", "RSTBEAT", "XFRESET"):
            pass
        else:
            self.unparsed.append(line)

    def reset_cycles(self):
        # Cycles at which rst_n was asserted after the start of the run
        return [c for c, level in self.resets if level == 0]

    def read_values(self, addr):
        return [value for _, a, value, resp, aborted in self.logged_reads
                if a == addr and not aborted]


# -----------------------------------------------------------------------------
# Stdout of the simulator
# -----------------------------------------------------------------------------
DONE_LINE = re.compile(r"TB_DONE errors=(\d+) cycles=(\d+)")


def parse_stdout(text):
    errors = [line for line in text.splitlines() if line.startswith("TB_ERROR")]
    match = DONE_LINE.search(text)
    if match is None:
        return errors, None, None
    return errors, int(match.group(1)), int(match.group(2))


# -----------------------------------------------------------------------------
# Dump writer, for the checker's own test
# -----------------------------------------------------------------------------
def write_dump(path, transforms):
    # transforms: (in_exp, x, out_exp, spectrum, saturated, span) with integer I and Q,
    # out_exp None for a transform abandoned after its input, and span None for one
    # that never ends
    rows = []
    for seq, (in_exp, x, out_exp, spectrum, saturated, span) in enumerate(transforms):
        count = len(x) // 5
        first_in = 1000 + 10000 * seq
        rows.append([TAG_START, seq, first_in - 1, 0, 0, in_exp] + [0] * 7)
        for kind, values in ((TAG_IN, x), (TAG_OUT, spectrum)):
            if values is None:
                continue
            for index in range(count):
                lanes = [values[index + lane * count] for lane in range(5)]
                rows.append([kind, seq, index] + [int(np.real(v)) for v in lanes]
                            + [int(np.imag(v)) for v in lanes])
        if span is None:
            continue
        if out_exp is None:
            rows.append([TAG_ABANDON, seq, first_in + span, 0] + [0] * 9)
        else:
            rows.append([TAG_DONE, seq, first_in + span, 0, out_exp, int(saturated), count,
                         count, out_exp, first_in, 0, first_in + span - 1, 0])
    np.array(rows, dtype=np.int64).astype("<i4").tofile(path)

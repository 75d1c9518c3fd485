#!/usr/bin/env python3
# =============================================================================
# coverage.py  Line and branch coverage of the RTL
# =============================================================================

import argparse
import fnmatch
import json
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from types import SimpleNamespace

REPO = Path(__file__).resolve().parents[1]
for _folder in ("dv/top", "dv/transform", "dv/detect"):
    sys.path.insert(0, str(REPO / _folder))

import run_detect_tests as detect  # noqa: E402
import run_top_tests as top  # noqa: E402
import run_transform_tests as transform  # noqa: E402

# -----------------------------------------------------------------------------
# Targets and selection
# -----------------------------------------------------------------------------
TARGET = 90.0
FLAGS = ["--coverage-line"]

# gcc -O2 takes over 20 minutes on the instrumented top-level classes file and
# -O1 under a minute, so coverage builds override the runners' optimization.
MAKEFLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
DESIGN_LIST = "rtl/aq_rtl.f"

# Default top-level set without sweep, and speed with one job of T = 17 only.
# The full speed test and sweep would take most of the run time, and T = 17 is
# the shortest job with more blocks than there are spectrum slots.
TOP_TESTS = ["registers", "basic", "corners", "zero_constant", "disparate", "back_to_back",
             "clip_reuse", "desc_error", "code_error", "bad_descriptor", "data_unavailable",
             "record_error", "ring_full", "abort", "reset_engine", "reset_frontend",
             "capture_modes", "residency", "speed", "wb_limits", "wb_basic",
             "wb_zero_constant", "tag_gap", "overrun_restart", "unaligned_start",
             "fe_overflow"]
SPEED_BLOCKS = [17]
TRANSFORM_TESTS = list(transform.TESTS)
DETECT_SIZES = list(detect.SIZES)

POINT = re.compile(r"C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")


# -----------------------------------------------------------------------------
# Instrumented runs
# -----------------------------------------------------------------------------
class Instrumented:
    """Stands in for subprocess in the runners: every Verilator build gets the
    coverage flags and every simulation writes its own data file."""

    def __init__(self):
        self.lock = threading.Lock()
        self.data = []

    def __getattr__(self, name):
        return getattr(subprocess, name)

    def adapt(self, command):
        command = [str(part) for part in command]
        if Path(command[0]).name == "verilator":
            if "-MAKEFLAGS" in command:
                index = command.index("-MAKEFLAGS")
                del command[index:index + 2]
            return command[:1] + FLAGS + ["-MAKEFLAGS", MAKEFLAGS] + command[1:]
        data = None
        for part in command:
            if part.startswith("+results="):
                data = Path(part[len("+results="):]).with_suffix(".dat")
            elif part.startswith("+case="):
                data = Path(part[len("+case="):]) / "coverage.dat"
        if data is None:
            return command
        data.unlink(missing_ok=True)
        with self.lock:
            self.data.append(data)
        return command + ["+verilator+coverage+file+%s" % data]

    def run(self, command, *args, **kwargs):
        return subprocess.run(self.adapt(command), *args, **kwargs)

    def call(self, command, *args, **kwargs):
        return subprocess.call(self.adapt(command), *args, **kwargs)


class Result:
    def __init__(self, part, name, passed, seconds, data, failures=(), known=""):
        self.part = part
        self.name = name
        self.passed = passed
        self.seconds = seconds
        self.data = data
        self.failures = list(failures)
        self.known = known


def run_top(root, instrumented, names):
    options = SimpleNamespace(build_dir=root, standin=[], seed=top.SIM_SEED, keep=False,
                              count=top.SWEEP_COUNT, jobs=2, batches=4, wall_limit=3600,
                              speed_blocks=SPEED_BLOCKS)
    ctx = top.Context(options)
    issues = top.known_issues()
    tests = {entry[0]: entry[1] for entry in top.TESTS}

    # Both builds first, so that no compile overlaps a simulation
    for wideband in sorted({name.startswith("wb_") for name in names}):
        try:
            ctx.builder.executable(top.model.build_of(wideband))
        except top.BuildError as error:
            print("top build failed: %s" % error)

    def run(name):
        started = time.time()
        try:
            outcome = tests[name](ctx)
        except Exception as error:
            outcome = top.Outcome(name)
            outcome.fail("test crashed: %s: %s" % (type(error).__name__, error))
        data = [path for path in instrumented.data if path.parent.name == name]
        return Result("top", name, not outcome.failures, time.time() - started, data,
                      outcome.failures, issues.get(name, ""))

    with ThreadPoolExecutor(max_workers=2) as pool:
        return list(pool.map(run, names))


def run_transform(root, instrumented, names):
    options = SimpleNamespace(build_dir=root, jobs=2, design=None)
    results = []
    for name in names:
        started = time.time()
        before = len(instrumented.data)
        try:
            passed = transform.TESTS[name](options)
        except SystemExit as error:
            print(error)
            passed = False
        results.append(Result("transform", name, passed, time.time() - started,
                              instrumented.data[before:]))
    return results


def run_detect(root, instrumented, sizes):
    options = SimpleNamespace(build_dir=root, jobs=2, build_jobs=1,
                              detect_rtl=detect.DETECT_RTL)
    root.mkdir(parents=True, exist_ok=True)

    def run(size):
        started = time.time()
        try:
            passed = detect.run_size(options, size)
        except SystemExit as error:
            print(error)
            passed = False
        data = [path for path in instrumented.data if path.parent.name == size]
        return Result("detect", size, passed, time.time() - started, data)

    with ThreadPoolExecutor(max_workers=2) as pool:
        return list(pool.map(run, sizes))


# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------
def read_points(path):
    points = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError("unparsed line in %s: %s" % (path, line[:80]))
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join("\x01%s\x02%s" % item for item in fields.items())
            handle.write("C '%s' %d\n" % (key, count))


# Every specialization and instance of a module adds up into its source points
def normalise(points):
    merged = {}
    for fields, count in points:
        fields = dict(fields)
        path = Path(fields["f"])
        if path.is_absolute():
            try:
                path = path.resolve().relative_to(REPO)
            except ValueError:
                pass
        fields["f"] = str(path)
        fields["page"] = fields.get("page", "").split("__")[0]
        fields.pop("h", None)
        key = tuple(sorted(fields.items()))
        merged[key] = merged.get(key, 0) + count
    return [(dict(key), count) for key, count in merged.items()]


def read_exclusions(errors):
    entries = []
    if not EXCLUSIONS.exists():
        errors.append("%s not found" % EXCLUSIONS.relative_to(REPO))
        return entries
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            errors.append("exclusions.txt:%d: needs a file, lines or pattern, and a reason"
                          % number)
            continue
        pattern, where, reason = parts

        # A suffix such as @else keeps only the points of that kind on the lines
        kind = None
        match = re.fullmatch(r"(.+)@(\w+)", where)
        if match:
            where, kind = match.groups()
        entry = SimpleNamespace(number=number, pattern=pattern, reason=reason, hits=0,
                                low=None, high=None, regex=None, kind=kind)
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            entry.regex = re.compile(where[1:-1])
        elif re.fullmatch(r"\d+(-\d+)?", where):
            low, _, high = where.partition("-")
            entry.low, entry.high = int(low), int(high or low)
        elif where != "all":
            errors.append("exclusions.txt:%d: '%s' is not all, N, N-M or /regex/"
                          % (number, where))
            continue
        entries.append(entry)
    return entries


def excluded(entries, fields, sources):
    path = fields["f"]
    line = int(fields["l"])
    for entry in entries:
        if not fnmatch.fnmatch(path, entry.pattern):
            continue
        if entry.low is not None and not entry.low <= line <= entry.high:
            continue
        if entry.kind is not None and fields.get("o") != entry.kind:
            continue
        if entry.regex is not None:
            if path not in sources:
                sources[path] = (REPO / path).read_text().splitlines()
            text = sources[path][line - 1] if line <= len(sources[path]) else ""
            if not entry.regex.search(text):
                continue
        entry.hits += 1
        return True
    return False


def summary(path):
    result = subprocess.run(["verilator_coverage", str(path)], cwd=REPO, capture_output=True,
                            text=True)
    figures = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    if result.returncode != 0 or set(figures) != {"line", "branch"}:
        raise ValueError("verilator_coverage gave no line and branch summary for %s:\n%s"
                         % (path, result.stdout + result.stderr))
    return figures


def report(root, results, errors):
    data = [path for result in results if result.passed for path in result.data]
    for path in data:
        if not path.exists():
            errors.append("no coverage data from %s" % path)
    data = [path for path in data if path.exists()]
    if not data:
        errors.append("no coverage data at all")
        return
    folder = root / "report"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)

    # Merge
    merged = folder / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        errors.append("verilator_coverage merge failed: %s" % (result.stdout + result.stderr))
        return

    # Scope and exclusions
    scope = [name for name in top.file_list(DESIGN_LIST)]
    entries = read_exclusions(errors)
    sources = {}
    units = {}
    dropped = []
    for fields, count in normalise(read_points(merged)):
        if fields["f"] not in scope:
            continue
        if excluded(entries, fields, sources):
            dropped.append((fields, count))
            continue
        units.setdefault(Path(fields["f"]).parts[1], []).append((fields, count))
    # Entries on files outside the design list name cover points in checkers,
    # which this line and branch report does not read
    for entry in entries:
        in_scope = any(fnmatch.fnmatch(name, entry.pattern) for name in scope)
        if entry.hits == 0 and in_scope:
            errors.append("exclusions.txt:%d excludes nothing (%s)" % (entry.number,
                                                                       entry.pattern))

    # Files with procedural code but no point were never simulated
    seen = {fields["f"] for points in units.values() for fields, _ in points}
    seen |= {fields["f"] for fields, _ in dropped}
    for name in scope:
        text = (REPO / name).read_text()
        if name not in seen and re.search(r"^\s*module\b", text, re.M) \
                and re.search(r"^\s*always", text, re.M):
            errors.append("no coverage point in %s" % name)

    # Figures
    total = []
    lines = []
    for unit in sorted(units):
        total += units[unit]
        write_points(folder / (unit + ".dat"), units[unit])
    write_points(folder / "total.dat", total)
    for unit in sorted(units) + ["total"]:
        figures = summary(folder / (unit + ".dat"))
        line, branch = figures["line"], figures["branch"]
        low = [kind for kind, value in (("lines", line), ("branches", branch))
               if value[2] and 100.0 * value[1] / value[2] < TARGET]
        print("FIGURE: coverage %-10s lines %5.1f %% (%d/%d)  branches %5.1f %% (%d/%d)%s" % (
            unit, line[0], line[1], line[2], branch[0], branch[1], branch[2],
            "  below %.0f %%" % TARGET if low else ""))
        if low:
            errors.append("%s %s below %.0f %%" % (unit, " and ".join(low), TARGET))
    print("excluded %d points under %d entries of %s" % (
        len(dropped), len(entries), EXCLUSIONS.relative_to(REPO)))

    # Uncovered points per file, and annotated sources
    for unit in sorted(units):
        holes = {}
        for fields, count in units[unit]:
            if count == 0:
                holes.setdefault(fields["f"], []).append("%s %s %s" % (
                    fields["l"], fields.get("t", ""), fields.get("o", "")))
        for path in sorted(holes):
            marks = sorted(holes[path], key=lambda text: int(text.split()[0]))
            lines.append("uncovered %s: %s" % (path, ", ".join(marks)))
    (folder / "uncovered.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(folder / "total.dat")], cwd=REPO,
                   capture_output=True)
    print("uncovered points: %s, annotated sources: %s" % (folder / "uncovered.txt",
                                                           folder / "annotated"))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="line and branch coverage of the RTL")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "coverage")
    parser.add_argument("--top", nargs="*", default=TOP_TESTS, help="top-level tests")
    parser.add_argument("--transform", nargs="*", default=TRANSFORM_TESTS,
                        help="transform tests")
    parser.add_argument("--detect", nargs="*", default=DETECT_SIZES, help="detect sizes")
    parser.add_argument("--report-only", action="store_true",
                        help="figures from the data of the last run, without simulating")
    args = parser.parse_args()
    root = args.build_dir.resolve()
    runs = root / "runs.json"
    if args.report_only:
        if not runs.exists():
            print("coverage: FAIL, no earlier run in %s" % root)
            return 1
        results = [Result(**entry) for entry in json.loads(runs.read_text())]
        for result in results:
            result.data = [Path(path) for path in result.data]
        return finish(root, results, None)

    # Builds made with other flags are not reused, since the runners' stamps do not see them
    stamp = root / "flags"
    flags = " ".join(FLAGS + [MAKEFLAGS])
    if stamp.exists() and stamp.read_text() != flags:
        shutil.rmtree(root)
    root.mkdir(parents=True, exist_ok=True)
    stamp.write_text(flags)

    instrumented = Instrumented()
    for module in (top, transform, detect):
        module.subprocess = instrumented

    started = time.time()
    results = []
    for part, runner, names in (("top", run_top, args.top),
                                ("transform", run_transform, args.transform),
                                ("detect", run_detect, args.detect)):
        if not names:
            continue
        part_started = time.time()
        print("== %s: %s" % (part, " ".join(names)), flush=True)
        results += runner(root / part, instrumented, names)
        print("== %s took %.0f s" % (part, time.time() - part_started), flush=True)
    runs.write_text(json.dumps([dict(vars(result), data=[str(path) for path in result.data])
                                for result in results], indent=1))
    return finish(root, results, started)


def finish(root, results, started):
    errors = []
    for result in results:
        if result.passed:
            state = "PASS"
        elif result.known:
            state = "KNOWN"
        else:
            state = "FAIL"
            errors.append("%s %s failed" % (result.part, result.name))
        print("%s %s %s (%.0f s, %d data files)%s" % (
            state, result.part, result.name, result.seconds, len(result.data),
            "" if result.passed else ", its data is left out"))
        for line in result.failures[:10]:
            print("  %s" % line)
        for line in result.failures:
            if line.startswith("cover point:"):
                errors.append("%s %s: %s" % (result.part, result.name, line))
        if result.passed and not result.data:
            errors.append("%s %s left no coverage data" % (result.part, result.name))

    try:
        report(root, results, errors)
    except (ValueError, OSError) as error:
        errors.append(str(error))
    if started is not None:
        print("FIGURE: coverage run time %.0f s" % (time.time() - started))
    for line in errors:
        print("coverage: %s" % line)
    print("coverage: %s" % ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

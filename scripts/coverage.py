#!/usr/bin/env python3
# =============================================================================
# coverage.py  Coverage report from the data of the test runs
# =============================================================================

import fnmatch
import os
import re
import subprocess
import sys
from pathlib import Path
from types import SimpleNamespace

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "dv" / "top"))
sys.path.insert(0, str(REPO / "dv"))

import run_tests  # noqa: E402
from run_top_tests import file_list  # noqa: E402

TARGET = 90.0
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
DESIGN_LIST = "rtl/aq_rtl.f"
BUILDS = ("nb", "wb")

# The transform testbench at a build's own size runs the same module with the
# same parameters and checker as that build, so its hits count for the build
TRANSFORM_SIZES = {"nb": "tb_8x625_", "wb": "tb_32x625_"}

# Tests of these runners simulate and must leave data, unless they only build or
# combine, or run on a model without coverage
SIMULATING = re.compile(r"(run_top_tests|run_transform_tests|run_detect_tests|"
                        r"top_mutant_tests)\.py")
NOT_SIMULATING = re.compile(r"--build-only|--combine|--no-coverage|run_top_tests\.py model ")

POINT = re.compile(r"C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
# Data of the tests that passed, with every simulating test accounted for
def data_files(build, errors):
    results = build / "tests" / "results.tsv"
    if not results.exists():
        errors.append("no test results in %s, run make test first" % results)
        return []
    status = {}
    for line in results.read_text().splitlines()[1:]:
        name, state, _ = line.split("\t")
        status[name] = state
    files = []
    for name, command in run_tests.read_entries(REPO / "dv" / "testlist.txt", "test").items():
        if not SIMULATING.search(command) or NOT_SIMULATING.search(command + " "):
            continue
        state = status.get(name)
        if state not in ("PASS", "XPASS"):
            print("left out: %s (%s)" % (name, state or "not run"))
            if state is None:
                errors.append("%s has not run, so its coverage data is missing" % name)
            continue
        found = sorted((build / "coverage" / "data" / name).glob("*.dat"))
        if not found:
            errors.append("%s passed but left no coverage data" % name)
        files += found
    return files


# Instances and specializations of a module add up into its source points
def merge(files, target):
    result = subprocess.run(["verilator_coverage", "--write", str(target)] +
                            [str(path) for path in files], capture_output=True, text=True)
    if result.returncode != 0 or not target.exists():
        raise ValueError("verilator_coverage merge failed: %s" % (result.stdout + result.stderr))
    points = {}
    for line in target.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError("unparsed line in %s: %s" % (target, line[:80]))
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        path = Path(fields["f"])
        if path.is_absolute() and path.resolve().is_relative_to(REPO):
            path = path.resolve().relative_to(REPO)
        fields["f"] = str(path)
        fields["page"] = fields.get("page", "").split("__")[0]
        if fields.get("t") != "covergroup":
            fields.pop("h", None)

        # The transform testbench's build adds the statement line to a cover
        # property, which the top-level builds leave out
        if fields.get("t") == "user":
            fields.pop("S", None)
        key = tuple(sorted(fields.items()))
        points[key] = points.get(key, 0) + int(match.group(2))
    return [(dict(key), count) for key, count in points.items()]


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join("\x01%s\x02%s" % item for item in fields.items())
            handle.write("C '%s' %d\n" % (key, count))


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(errors):
    entries = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            errors.append("exclusions.txt:%d: needs a file, lines and a reason" % number)
            continue
        match = re.fullmatch(r"(.+)@(\w+)", parts[1])
        where, kind = match.groups() if match else (parts[1], None)
        entry = SimpleNamespace(number=number, pattern=parts[0], kind=kind, hits=0,
                                low=None, regex=None, label=None)
        if re.fullmatch(r"cp_\w+", where):
            entry.label = where
        elif len(where) > 2 and where.startswith("/") and where.endswith("/"):
            entry.regex = re.compile(where[1:-1])
        elif re.fullmatch(r"\d+(-\d+)?", where):
            low, _, high = where.partition("-")
            entry.low, entry.high = int(low), int(high or low)
        elif where != "all":
            errors.append("exclusions.txt:%d: '%s' is not all, N, N-M, /regex/ or a cp_ label"
                          % (number, where))
            continue
        entries.append(entry)
    return entries


# A build suffix selects a cover point list, any other the kind of point
def excluded(entries, fields, build=None):
    path, line = fields["f"], int(fields.get("l", 0))
    for entry in entries:
        if not fnmatch.fnmatch(path, entry.pattern):
            continue
        if entry.low is not None and not entry.low <= line <= entry.high:
            continue
        if entry.label is not None and fields.get("o") != entry.label:
            continue
        if entry.kind in BUILDS and entry.kind != build:
            continue
        if entry.kind not in BUILDS + (None,) and fields.get("o") != entry.kind:
            continue
        if entry.regex is not None:
            lines = (REPO / path).read_text().splitlines() if (REPO / path).exists() else []
            if not (line <= len(lines) and entry.regex.search(lines[line - 1])):
                continue
        entry.hits += 1
        return entry
    return None


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def summary(path):
    result = subprocess.run(["verilator_coverage", str(path)], cwd=REPO, capture_output=True,
                            text=True)
    figures = {}
    for match in map(SUMMARY.match, result.stdout.splitlines()):
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    if result.returncode != 0 or set(figures) != {"line", "branch"}:
        raise ValueError("verilator_coverage gave no line and branch summary for %s:\n%s"
                         % (path, result.stdout + result.stderr))
    return figures


def unit_figures(folder, points, entries, errors):
    scope = file_list(DESIGN_LIST)
    units = {}
    dropped = 0
    seen = set()
    for fields, count in points:
        if fields["f"] not in scope or fields.get("t") not in ("line", "branch"):
            continue
        seen.add(fields["f"])
        if excluded(entries, fields):
            dropped += 1
        else:
            units.setdefault(Path(fields["f"]).parts[1], []).append((fields, count))

    # Files with procedural code but no point were never simulated
    for name in scope:
        text = (REPO / name).read_text()
        if name not in seen and re.search(r"^\s*module\b", text, re.M) \
                and re.search(r"^\s*always", text, re.M):
            errors.append("no coverage point in %s" % name)

    units["total"] = [point for unit in sorted(units) for point in units[unit]]
    for unit in sorted(units, key=lambda name: (name == "total", name)):
        write_points(folder / (unit + ".dat"), units[unit])
        line, branch = (summary(folder / (unit + ".dat"))[kind] for kind in ("line", "branch"))
        low = [kind for kind, value in (("lines", line), ("branches", branch))
               if value[2] and 100.0 * value[1] / value[2] < TARGET]
        print("FIGURE: coverage %-10s lines %5.1f %% (%d/%d)  branches %5.1f %% (%d/%d)%s" % (
            unit, *line, *branch, "  below %.0f %%" % TARGET if low else ""))
        if low:
            errors.append("%s %s below %.0f %%" % (unit, " and ".join(low), TARGET))
    print("excluded %d points under %d entries of %s" % (dropped, len(entries),
                                                         EXCLUSIONS.relative_to(REPO)))
    for fields, count in units["total"]:
        if count == 0:
            print("uncovered %s:%s %s %s" % (fields["f"], fields["l"], fields.get("t"),
                                             fields.get("o", "")))
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(folder / "total.dat")], cwd=REPO,
                   capture_output=True)


# Build whose cover point list takes a data file
def build_of(path):
    for name in BUILDS:
        if path.name.startswith(("top_%s_" % name, TRANSFORM_SIZES[name])):
            return name
    return None


# Labeled cover properties (cp_) and covergroup bins (cg_) of one build's runs
def cover_points(build, points, entries, errors):
    listed = 0
    for fields, count in sorted(points, key=lambda item: (item[0]["f"], int(item[0]["l"]))):
        if fields.get("t") == "user" and fields.get("o", "").startswith("cp_"):
            name = fields["o"]
        elif fields.get("t") == "covergroup" and \
                fields.get("page", "").startswith("v_covergroup/cg_"):
            name = fields["h"]
        else:
            continue
        listed += 1
        entry = excluded(entries, fields, build) if count == 0 else None
        state = "hit" if count else ("excluded" if entry else "NOT HIT")
        print("cover %s %-40s %8d  %-8s %s:%s" % (build, name, count, state, fields["f"],
                                                  fields["l"]))
        if count == 0 and not entry:
            errors.append("cover point %s has no hit in the %s build" % (name, build))
    print("FIGURE: cover points %s %d" % (build, listed))
    if not listed:
        print("%s build: 0 cover points (no cp_ cover property or cg_ covergroup bin in the "
              "data)" % build)


def main():
    # lines: line and branch figures only, points: cover point lists only
    part = sys.argv[1] if len(sys.argv) > 1 else "all"
    if part not in ("all", "lines", "points"):
        print("usage: coverage.py [lines|points]")
        return 2
    build = Path(os.environ.get("AQ_BUILD", REPO / "build"))
    build = build if build.is_absolute() else REPO / build
    folder = build / "coverage" / ("report" if part == "all" else "report_" + part)
    folder.mkdir(parents=True, exist_ok=True)
    errors = []
    try:
        files = data_files(build, errors)
        if not files:
            raise ValueError("no coverage data at all")
        entries = read_exclusions(errors)
        if part != "points":
            unit_figures(folder, merge(files, folder / "merged.dat"), entries, errors)
        for name in BUILDS if part != "lines" else ():
            if not any(path.name.startswith("top_%s_" % name) for path in files):
                errors.append("no top-level data of the %s build" % name)
                continue
            mine = [path for path in files if build_of(path) == name]
            cover_points(name, merge(mine, folder / ("top_%s.dat" % name)), entries, errors)

        # An entry on a design file excludes line and branch points, any other a cover point
        scope = file_list(DESIGN_LIST)
        for entry in entries:
            design = any(fnmatch.fnmatch(name, entry.pattern) for name in scope)
            checked = part == "all" or (part == "lines") == design
            if entry.hits == 0 and checked:
                errors.append("exclusions.txt:%d excludes nothing (%s)" % (entry.number,
                                                                           entry.pattern))
    except (ValueError, OSError) as error:
        errors.append(str(error))
    print("merged data and annotated sources in %s" % folder)
    for line in errors:
        print("coverage: %s" % line)
    print("coverage: %s" % ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

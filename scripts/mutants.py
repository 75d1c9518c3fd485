#!/usr/bin/env python3
# =============================================================================
# mutants.py  Run the one-line RTL mutants of dv/mutants/mutants.tsv
# =============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
TESTLIST = REPO / "dv" / "testlist.txt"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
WAIVER_LIMIT = 2
PARTS = ("rtl", "dv", "scripts", "Makefile")

# A baseline gets a long wall-clock limit, a mutant four times its baseline
BASELINE_LIMIT_S = 3600.0
MUTANT_LIMIT_S = 300.0
MUTANT_LIMIT_FACTOR = 4.0

# Log lines of a failed check, a build error, a wall-clock time-out and a proof
FAIL_LINE = r"(?m)^\s*(FAIL|KNOWN)\b|tests FAIL|: FAIL\b"
NO_BUILD = (r"verilator failed|BuildError|missing sources|FAIL: build|FAIL: .* not found|"
            r"%Error: Exiting due to|%Error: Command Failed|DONE \(ERROR")
TIMEOUT_LINE = r"exceeded the wall-clock limit|simulation exit timeout|wall-clock time-out"
PROOF_PASS = r"DONE \(PASS"
PROOF_FAIL = r"DONE \(FAIL"


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def read_rows(path, columns):
    rows = []
    for line in path.read_text().splitlines() if path.exists() else []:
        if line.strip() and not line.startswith("#") and not line.startswith(columns[0] + "\t"):
            rows.append(dict(zip(columns, line.split("\t"))))
    return rows


def test_command(row):
    """Command of the test list entry of the row's test, as CI runs it."""
    tests = {}
    for line in TESTLIST.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, command = line.split(None, 1)
            tests[name] = re.sub(r"^after:\S+\s+", "", command)
    names = {"transform": ["transform_"], "detect": ["detect_"]}.get(row["unit"],
                                                                      ["", "top_", "formal_"])
    for prefix in names:
        if prefix + row["test"] in tests:
            return tests[prefix + row["test"]]
    raise SystemExit("FAIL: row %s names test %s, which has no entry in %s" % (
        row["id"], row["test"], TESTLIST.relative_to(REPO)))


# Whole tests go to one part, so a baseline runs once
def split(rows, total):
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"], []).append(row)
    parts = [[] for _ in range(total)]
    for test in sorted(by_test, key=lambda name: (-len(by_test[name]), name)):
        smallest = min(parts, key=lambda part: (len(part) + len({r["test"] for r in part})))
        smallest += by_test[test]
    return parts


# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    for part in PARTS:
        source = REPO / part
        if source.is_dir():
            shutil.copytree(source, folder / part,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            folder.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, folder / part)


def apply(row, tree):
    """Plant the row's fault in the copy. The recorded line is used when it
    still holds the old text, else the only line that does."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(True)
    matches = [index for index, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    index = int(row["line"]) - 1
    if index not in matches:
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def execute(command, tree, cache, log, timeout):
    """Run the test in the copy. Returns pass, fail, no-build, undecided or timeout."""
    environment = dict(os.environ, AQ_BUILD=str(tree / "build"), TMPDIR="/tmp",
                       CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(tree.parent),
                       CCACHE_NOHASHDIR="1",
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                         "include_file_ctime")
    environment.pop("AQ_COVERAGE_DIR", None)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    started = time.monotonic()

    # Own process group, so a time-out ends the simulator too
    process = subprocess.Popen(["bash", "-c", command], cwd=tree, env=environment,
                               stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output = (process.communicate()[0] or "") + \
            "\nwall-clock time-out after %.0f s\n" % timeout
        code = None
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text("$ %s\n%s" % (command, output))

    if code is None or re.search(TIMEOUT_LINE, output):
        status = "timeout"
    elif re.search(NO_BUILD, output):
        status = "no-build"
    elif re.search(r"\bsby\b", command):
        # A proof kills a mutant only with a counterexample, never with an undecided result
        status = "fail" if re.search(PROOF_FAIL, output) else (
            "pass" if code == 0 and re.search(PROOF_PASS, output) else "undecided")
    elif code != 0 or re.search(FAIL_LINE, output):
        status = "fail"
    else:
        status = "pass"
    return status, output, time.monotonic() - started


def first_failure(output):
    for pattern in (r"%Error|%Fatal|Assertion", r"FAIL|time-out|timeout|wall-clock"):
        for line in output.splitlines():
            if re.search(pattern, line):
                return line.strip()[:160]
    return ""


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run(rows, work, jobs, name):
    """Baseline of each test, then every row on its own copy. Writes results_NAME.tsv."""
    folder = work / name
    cache = work / "ccache"
    folder.mkdir(parents=True, exist_ok=True)
    baselines = {}
    for row in rows:
        baselines.setdefault(row["test"], test_command(row))
    print("%s: %d mutants of %d tests, %d at a time" % (name, len(rows), len(baselines), jobs),
          flush=True)

    def baseline(test):
        tree = folder / ("baseline_" + test)
        copy_tree(tree)
        status, _, seconds = execute(baselines[test], tree, cache,
                                     folder / "logs" / ("baseline-%s.log" % test),
                                     BASELINE_LIMIT_S)
        shutil.rmtree(tree)
        print("baseline %-16s %-8s %5.0f s" % (test, status, seconds), flush=True)
        return status, seconds

    def mutant(row):
        status, seconds = baseline_results[row["test"]]
        if status != "pass":
            return row, "baseline-" + status, 0.0, ""
        tree = folder / ("m" + row["id"])
        copy_tree(tree)
        if not apply(row, tree):
            shutil.rmtree(tree)
            return row, "line-gone", 0.0, ""
        status, output, elapsed = execute(baselines[row["test"]], tree, cache,
                                          folder / "logs" / ("%s-%s.log" % (row["id"],
                                                                            row["test"])),
                                          max(MUTANT_LIMIT_S, MUTANT_LIMIT_FACTOR * seconds))
        shutil.rmtree(tree)
        result = {"fail": "killed", "pass": "survived"}.get(status, status)
        return row, result, elapsed, first_failure(output) if result != "survived" else ""

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline_results = dict(zip(baselines, pool.map(baseline, baselines)))
        lines = []
        for row, result, elapsed, reason in pool.map(mutant, rows):
            print("%-4s %-9s %-8s %-22s %-9s %5.0f s  %s:%s  %s" % (
                row["id"], row["unit"], row["class"], row["operator"], result, elapsed,
                row["file"], row["line"], reason), flush=True)
            lines.append("%s\t%s\t%s\t%s\t%.0f\t%s\n" % (row["id"], row["unit"], row["test"],
                                                         result, elapsed, reason))
    (work / ("results_%s.tsv" % name)).write_text(
        "id\tunit\ttest\tresult\tseconds\treason\n" + "".join(lines))


def report(rows, work, names):
    """Verdict over the results files of the named runs."""
    results = {}
    problems = []
    for name in names:
        path = work / ("results_%s.tsv" % name)
        if not path.exists():
            problems.append("no results from %s (%s)" % (name, path))
            continue
        for entry in read_rows(path, ["id", "unit", "test", "result", "seconds", "reason"]):
            results[entry["id"]] = entry["result"]
    waivers = {entry["id"]: entry.get("reason", "").strip()
               for entry in read_rows(WAIVERS, ["id", "reason"])}
    if len(waivers) > WAIVER_LIMIT:
        problems.append("%d waivers, at most %d allowed" % (len(waivers), WAIVER_LIMIT))
    for number, reason in waivers.items():
        if number not in {row["id"] for row in rows}:
            problems.append("waiver for row %s, which is not in the table" % number)
        if not reason:
            problems.append("waiver for row %s gives no reason" % number)

    for unit in sorted({row["unit"] for row in rows}):
        mine = [results.get(row["id"]) for row in rows if row["unit"] == unit]
        print("FIGURE: mutants %s killed %d of %d" % (unit, mine.count("killed"), len(mine)))
    killed = [row["id"] for row in rows if results.get(row["id"]) == "killed"]
    waived = [row["id"] for row in rows if row["id"] not in killed and row["id"] in waivers]
    others = [row["id"] for row in rows if row["id"] not in killed and row["id"] not in waivers]
    print("FIGURE: mutants killed %d of %d, waived %d" % (len(killed), len(rows), len(waived)))
    if waived:
        print("waived: %s" % ", ".join(waived))
    if others:
        problems.append("not killed: %s" % ", ".join(
            "%s (%s)" % (number, results.get(number, "no result")) for number in others))
    for problem in problems:
        print("FAIL: %s" % problem)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    parser.add_argument("command", choices=["run", "report"])
    parser.add_argument("--part", help="run part K/N of the rows, whole tests per part")
    parser.add_argument("--parts", type=int, help="report over the results of N parts")
    parser.add_argument("--id", action="append", default=[], help="run only these rows")
    parser.add_argument("--jobs", type=int,
                        default=max(1, min(4, len(os.sched_getaffinity(0)) // 2)),
                        help="mutants run at once (default: half the usable cores, at most 4)")
    parser.add_argument("--work", type=Path,
                        default=Path(os.environ.get("AQ_BUILD", REPO / "build")) / "mutants")
    args = parser.parse_args()
    work = args.work.resolve()
    rows = [row for row in read_rows(TABLE, COLUMNS) if not args.id or row["id"] in args.id]
    if not rows:
        print("FAIL: no mutant rows")
        return 1

    if args.command == "report":
        names = ["part%d" % index for index in range(1, (args.parts or 1) + 1)] \
            if args.parts else ["all"]
        return report(rows, work, names)
    if args.part:
        index, total = (int(value) for value in args.part.split("/"))
        mine = split(rows, total)[index - 1]
        run(mine, work, 1, "part%d" % index)
        return report(mine, work, ["part%d" % index]) if mine else 0
    started = time.monotonic()
    run(rows, work, args.jobs, "all")
    print("FIGURE: mutants wall time %.0f s with %d jobs" % (time.monotonic() - started,
                                                             args.jobs))
    return report(rows, work, ["all"])


if __name__ == "__main__":
    sys.exit(main())

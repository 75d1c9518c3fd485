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
sys.path.insert(0, str(REPO / "dv"))

import run_tests  # noqa: E402

TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
RESULTS = ["id", "unit", "test", "result", "seconds", "reason"]
WAIVER_LIMIT = 2
COPIED = ("rtl", "dv", "scripts", "Makefile")

# A mutant gets four times its baseline's wall-clock time, and at least 300 s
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
    return [dict(zip(columns, line.split("\t"))) for line in path.read_text().splitlines()
            if line.strip() and not line.startswith(("#", columns[0] + "\t"))]


# A transform or detect row runs transform_TEST or detect_TEST, any other row
# the first of TEST, top_TEST and formal_TEST in the test list
def test_command(row):
    tests = run_tests.read_entries(REPO / "dv" / "testlist.txt", "test")
    prefixes = {"transform": ["transform_"], "detect": ["detect_"]}.get(
        row["unit"], ["", "top_", "formal_"])
    for prefix in prefixes:
        if prefix + row["test"] in tests:
            return run_tests.split_after(tests[prefix + row["test"]])[1]
    raise SystemExit("FAIL: row %s names test %s, which has no entry in dv/testlist.txt"
                     % (row["id"], row["test"]))


# Whole tests go to one part, so a baseline runs once
def split(rows, total):
    by_test = {}
    for row in rows:
        by_test.setdefault(row["test"], []).append(row)
    parts = [[] for _ in range(total)]
    for test in sorted(by_test, key=lambda name: (-len(by_test[name]), name)):
        smallest = min(parts, key=lambda part: len(part) + len({row["test"] for row in part}))
        smallest += by_test[test]
    return parts


# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        if (REPO / name).is_dir():
            shutil.copytree(REPO / name, tree / name,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            shutil.copy2(REPO / name, tree / name)


# The fault goes on the recorded line when it still holds the old text, else
# on the only line that does
def apply(row, tree):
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

    # A proof kills a mutant only with a counterexample, never with an undecided result
    if code is None or re.search(TIMEOUT_LINE, output):
        status = "timeout"
    elif re.search(NO_BUILD, output):
        status = "no-build"
    elif re.search(r"\bsby\b", command):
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
    folder = work / name
    cache = work / "ccache"
    folder.mkdir(parents=True, exist_ok=True)
    commands = {}
    for row in rows:
        commands.setdefault(row["test"], test_command(row))
    print("%s: %d mutants of %d tests, %d at a time" % (name, len(rows), len(commands), jobs),
          flush=True)

    # Each run gets its own copy and build folder
    def trial(test, name, limit, row=None):
        tree = folder / name
        copy_tree(tree)
        if row and not apply(row, tree):
            shutil.rmtree(tree)
            return "line-gone", "", 0.0
        log = folder / "logs" / ("%s-%s.log" % (row["id"] if row else "baseline", test))
        outcome = execute(commands[test], tree, cache, log, limit)
        shutil.rmtree(tree)
        return outcome

    def baseline(test):
        status, _, seconds = trial(test, "baseline_" + test, BASELINE_LIMIT_S)
        print("baseline %-16s %-8s %5.0f s" % (test, status, seconds), flush=True)
        return status, seconds

    def mutant(row):
        status, seconds = baselines[row["test"]]
        if status != "pass":
            return row, "baseline-" + status, 0.0, ""
        status, output, elapsed = trial(row["test"], "m" + row["id"],
                                        max(MUTANT_LIMIT_S, MUTANT_LIMIT_FACTOR * seconds), row)
        result = {"fail": "killed", "pass": "survived"}.get(status, status)
        return row, result, elapsed, first_failure(output) if result != "survived" else ""

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baselines = dict(zip(commands, pool.map(baseline, commands)))
        lines = []
        for row, result, elapsed, reason in pool.map(mutant, rows):
            print("%-4s %-9s %-8s %-22s %-9s %5.0f s  %s:%s  %s" % (
                row["id"], row["unit"], row["class"], row["operator"], result, elapsed,
                row["file"], row["line"], reason), flush=True)
            lines.append("%s\t%s\t%s\t%s\t%.0f\t%s\n" % (row["id"], row["unit"], row["test"],
                                                         result, elapsed, reason))
    (work / ("results_%s.tsv" % name)).write_text("\t".join(RESULTS) + "\n" + "".join(lines))


# Verdict over the results files of the named runs
def report(rows, work, names):
    results = {}
    problems = []
    for name in names:
        path = work / ("results_%s.tsv" % name)
        if not path.exists():
            problems.append("no results from %s (%s)" % (name, path))
            continue
        for entry in read_rows(path, RESULTS):
            results[entry["id"]] = entry["result"]

    # Waivers
    waivers = {entry["id"]: entry.get("reason", "").strip()
               for entry in read_rows(WAIVERS, ["id", "reason"])}
    if len(waivers) > WAIVER_LIMIT:
        problems.append("%d waivers, at most %d allowed" % (len(waivers), WAIVER_LIMIT))
    for number, reason in waivers.items():
        if number not in {row["id"] for row in rows}:
            problems.append("waiver for row %s, which is not in the table" % number)
        if not reason:
            problems.append("waiver for row %s gives no reason" % number)

    # Figures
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
    parser.add_argument("--parts", type=int,
                        help="report over the results of N parts (default: of the whole run)")
    parser.add_argument("--jobs", type=int, default=max(1, min(4, run_tests.core_count() // 2)),
                        help="mutants run at once (default: half the cores, at most 4)")
    args = parser.parse_args()
    work = Path(os.environ.get("AQ_BUILD", REPO / "build")).resolve() / "mutants"
    rows = read_rows(TABLE, COLUMNS)
    if not rows:
        print("FAIL: no mutant rows")
        return 1

    if args.command == "report":
        names = ["part%d" % index for index in range(1, (args.parts or 0) + 1)] or ["all"]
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

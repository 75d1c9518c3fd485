#!/usr/bin/env python3
# =============================================================================
# mutants.py  Run the one-line RTL mutants of dv/mutants/mutants.tsv
# =============================================================================

import argparse
import fcntl
import hashlib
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

# Schema copy: the runners below pass AQ_SIM_PLUSARGS to every simulation, so
# one build holds the faults of all their rows and +aq_mutant=ID selects one
SCHEMA_RUNNERS = ("dv/top/run_top_tests.py", "dv/mutants/top_mutant_tests.py",
                  "dv/transform/run_transform_tests.py", "dv/detect/run_detect_tests.py")
TOP_RUNNERS = SCHEMA_RUNNERS[:2]
SELECTOR = "aq_mutant_pkg::active"
SELECTOR_PACKAGE = """
// Mutant selector of the schema copy, 0 when no +aq_mutant is given
package aq_mutant_pkg;
  function automatic int unsigned read_active();
    int unsigned value;
    if (!$value$plusargs("aq_mutant=%d", value)) value = 0;
    return value;
  endfunction

  int unsigned active = read_active();
endpackage
"""
SCHEMA_PACKAGE_FILE = "rtl/pkg/aq_pkg.sv"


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


def uses_schema(command):
    return any(runner in command for runner in SCHEMA_RUNNERS)


# Top-level tests of the schema run on a model without coverage, compiled at -O1
def schema_command(command):
    if any(runner in command for runner in TOP_RUNNERS):
        return command + " --no-coverage --quick-build"
    return command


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
# Faults
# -----------------------------------------------------------------------------
def wrap(expression):
    expression = expression.strip()
    return expression if expression in ("'0", "'1") else "(%s)" % expression


# Text up to the end of a leading "if (...)", and the statement after it
def split_condition(text):
    if not text.startswith("if ("):
        return "", text
    depth = 0
    for index, char in enumerate(text):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if char == ")" and depth == 0:
            return text[:index + 1] + " ", text[index + 1:].strip()
    return None, text


# The row's line in the schema: the fault when the selector names the row,
# else the old text. A procedural statement becomes an if and else of the
# two statements, so neither changes its width or form. None when the line
# has a form this does not handle.
def schema_line(row):
    old, new = row["old"].strip(), row["new"].strip()
    select = "%s == %d" % (SELECTOR, int(row["id"]))
    header = re.compile(r"^if \((.*)\) begin$")
    old_if, new_if = header.match(old), header.match(new)
    if old_if and new_if:
        return "if ((%s) ? (%s) : (%s)) begin" % (select, new_if.group(1), old_if.group(1))
    if not (old.endswith(";") and new.endswith(";")):
        return None
    assign = re.compile(r"^(assign\s+[^=]+=)(.*);$")
    old_assign, new_assign = assign.match(old), assign.match(new)
    if old_assign and new_assign:
        if old_assign.group(1) != new_assign.group(1):
            return None
        return "%s (%s) ? %s : %s;" % (old_assign.group(1), select,
                                       wrap(new_assign.group(2)), wrap(old_assign.group(2)))
    old_prefix, old_statement = split_condition(old)
    new_prefix, new_statement = split_condition(new)
    if old_prefix is None or old_prefix != new_prefix or "begin" in old + new:
        return None
    return "%sbegin if (%s) %s else %s end" % (old_prefix, select, new_statement,
                                              old_statement)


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
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc", "build"))
        else:
            shutil.copy2(REPO / name, tree / name)


# The text goes on the recorded line when it still holds the old text, else
# on the only line that does
def apply(row, tree, text=None):
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(True)
    matches = [index for index, line in enumerate(lines)
               if line.split("//")[0].strip() == row["old"]]
    index = int(row["line"]) - 1
    if index not in matches:
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + (text or row["new"]) + "\n"
    path.write_text("".join(lines))
    return True


def table_digest():
    digest = hashlib.sha256(TABLE.read_bytes())
    for name in COPIED:
        for path in sorted((REPO / name).rglob("*") if (REPO / name).is_dir()
                           else [REPO / name]):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(REPO)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


# One copy for every schema row, made once per table and sources; its stamp
# lists the rows it holds
def schema_tree(rows, work):
    tree = work / "schema"
    stamp = work / "schema.stamp"
    work.mkdir(parents=True, exist_ok=True)
    digest = table_digest()
    with open(work / "schema.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and tree.exists():
            lines = stamp.read_text().splitlines()
            if lines and lines[0] == digest:
                return tree, set(lines[1].split()) if len(lines) > 1 else set()
        stamp.unlink(missing_ok=True)
        copy_tree(tree)
        with open(tree / SCHEMA_PACKAGE_FILE, "a") as package:
            package.write(SELECTOR_PACKAGE)
        held = set()
        for row in rows:
            if not uses_schema(test_command(row)):
                continue
            text = schema_line(row)
            if text and apply(row, tree, text):
                held.add(row["id"])
        stamp.write_text("%s\n%s\n" % (digest, " ".join(sorted(held, key=int))))
        return tree, held


def execute(command, tree, build, cache, log, timeout, plusargs=None):
    environment = dict(os.environ, AQ_BUILD=str(build), TMPDIR="/tmp",
                       CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(tree.parent),
                       CCACHE_NOHASHDIR="1",
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                         "include_file_ctime")
    environment.pop("AQ_COVERAGE_DIR", None)
    environment.pop("AQ_SIM_PLUSARGS", None)
    if plusargs:
        environment["AQ_SIM_PLUSARGS"] = plusargs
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
    log.write_text("$ %s%s\n%s" % ("AQ_SIM_PLUSARGS=%s " % plusargs if plusargs else "",
                                    command, output))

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
def run(rows, table, work, jobs, name):
    folder = work / name
    cache = work / "ccache"
    folder.mkdir(parents=True, exist_ok=True)
    schema, held = schema_tree(table, work)
    commands = {}
    for row in rows:
        commands.setdefault(row["test"], test_command(row))
    on_schema = {test for test in commands if uses_schema(commands[test])}
    print("%s: %d mutants of %d tests, %d at a time, %d in the schema copy" % (
        name, len(rows), len(commands), jobs,
        sum(row["test"] in on_schema for row in rows)), flush=True)

    # A schema run shares the schema copy and its build folder; tests of one
    # name run one at a time, because whole tests go to one part
    def trial(test, label, limit, row=None):
        log = folder / "logs" / ("%s-%s.log" % (row["id"] if row else "baseline", test))
        if test in on_schema:
            return execute(schema_command(commands[test]), schema, schema / "build", cache,
                           log, limit, "+aq_mutant=%s" % (row["id"] if row else "0"))

        # Any other run gets its own copy and build folder
        tree = folder / label
        copy_tree(tree)
        if row and not apply(row, tree):
            shutil.rmtree(tree)
            return "line-gone", "", 0.0
        outcome = execute(commands[test], tree, tree / "build", cache, log, limit)
        shutil.rmtree(tree)
        return outcome

    def baseline(test):
        status, _, seconds = trial(test, "baseline_" + test, BASELINE_LIMIT_S)
        print("baseline %-16s %-8s %5.0f s" % (test, status, seconds), flush=True)
        return status, seconds

    # A row of a schema test that the schema copy does not hold has a line of
    # another form (no-schema) or a line that is gone
    def mutant(row):
        status, seconds = baselines[row["test"]]
        if status != "pass":
            return row, "baseline-" + status, 0.0, ""
        if row["test"] in on_schema and row["id"] not in held:
            return row, "line-gone" if schema_line(row) else "no-schema", 0.0, ""
        status, output, elapsed = trial(row["test"], "m" + row["id"],
                                        max(MUTANT_LIMIT_S, MUTANT_LIMIT_FACTOR * seconds), row)
        result = {"fail": "killed", "pass": "survived"}.get(status, status)
        return row, result, elapsed, first_failure(output) if result != "survived" else ""

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baselines = dict(zip(commands, pool.map(baseline, commands)))
        lines = []
        for row, result, elapsed, reason in pool.map(mutant, rows):
            print("%-4s %-9s %-8s %-22s %-9s %5.0f s  %-6s %s:%s  %s" % (
                row["id"], row["unit"], row["class"], row["operator"], result, elapsed,
                "schema" if row["test"] in on_schema else "own", row["file"], row["line"],
                reason), flush=True)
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
    parser.add_argument("command", choices=["run", "report", "schema"])
    parser.add_argument("--part", help="run part K/N of the rows, whole tests per part")
    parser.add_argument("--rows", help="run only these row ids, comma-separated")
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

    if args.command == "schema":
        tree, held = schema_tree(rows, work)
        print("schema copy %s holds rows %s" % (tree, " ".join(sorted(held, key=int))))
        return 0
    if args.command == "report":
        names = ["part%d" % index for index in range(1, (args.parts or 0) + 1)] or ["all"]
        return report(rows, work, names)
    if args.rows:
        mine = [row for row in rows if row["id"] in args.rows.split(",")]
        run(mine, rows, work, args.jobs, "rows")
        return report(mine, work, ["rows"])
    if args.part:
        index, total = (int(value) for value in args.part.split("/"))
        mine = split(rows, total)[index - 1]
        run(mine, rows, work, args.jobs, "part%d" % index)
        return report(mine, work, ["part%d" % index]) if mine else 0
    started = time.monotonic()
    run(rows, rows, work, args.jobs, "all")
    print("FIGURE: mutants wall time %.0f s with %d jobs" % (time.monotonic() - started,
                                                             args.jobs))
    return report(rows, work, ["all"])


if __name__ == "__main__":
    sys.exit(main())

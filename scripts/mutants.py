#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draw and run one-line RTL mutants
# =============================================================================

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
REMOVED = REPO / "dv" / "mutants" / "removed.tsv"
WAIVER_LIMIT = 2
JOBS_LIMIT = 4
CACHE = None

# A baseline gets a long wall-clock limit, a mutant four times its baseline
BASELINE_LIMIT_S = 3600.0
MUTANT_LIMIT_S = 300.0
MUTANT_LIMIT_FACTOR = 4.0

# Lines of the runners that report a failed test or a wall-clock time-out
FAIL_LINE = r"(?m)^\s*(FAIL|KNOWN)\b|tests FAIL|: FAIL\b"
TIMEOUT_LINE = r"exceeded the wall-clock limit|simulation exit timeout|wall-clock time-out"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py",
    "# plants in a copy of the RTL under the build folder, never in rtl/, to check",
    "# that the named test fails on it. Rows are only added, and a row leaves only",
    "# when its mutant does not build or its line is gone.",
]

# -----------------------------------------------------------------------------
# Units and tests
# -----------------------------------------------------------------------------
# A draw fills a unit's share. A line gets its file's test from by_file, else
# the test of its class, and the reset test when it sits under if (!rst_n).
# Commands run in the copy with {test}, {tree} and {build} filled in. A build
# error shows in a failed build step or in a line that matches no_build.
TOP_RUNNER = "python3 dv/top/run_top_tests.py {test} --build-dir {build} --jobs 1"
TOP_NO_BUILD = r"verilator failed|BuildError|missing sources"
DETECT_RUNNER = "python3 dv/detect/run_detect_tests.py --sizes {test} --build-dir {build} --jobs 1"

# Tests outside the unit runners
COMMANDS = {
    "fifo": {
        "build": "scripts/vbuild.sh tb_aq_fifo dv/common/tb_aq_fifo.f {build}",
        "run": "scripts/vseeds.sh {build}/Vtb_aq_fifo \"1 2 3\"",
    },
    "async_fifo": {
        "build": "scripts/vbuild.sh tb_aq_async_fifo dv/common/tb_aq_async_fifo.f {build}",
        "run": "scripts/vseeds.sh {build}/Vtb_aq_async_fifo \"1 2 3\"",
    },
    "sync": {
        "build": "scripts/vbuild.sh tb_aq_sync dv/mutants/tb_aq_sync.f {build}",
        "run": "scripts/vseeds.sh {build}/Vtb_aq_sync \"1 2\"",
    },
    "abort_waiting": {
        "run": "python3 dv/mutants/top_mutant_tests.py abort_waiting --build-dir {build} --jobs 1",
    },
    # A proof kills a mutant only with a counterexample, never with an undecided result
    "seq_saturated": {
        "run": "mkdir -p {build} && cd dv/mutants && "
               "sby -f aq_seq_job_sat.sby --prefix {build}/sat",
        "no_build": r"DONE \(ERROR",
        "fail": r"DONE \(FAIL",
    },
    "fetch_chip": {
        "run": "mkdir -p {build} && cd dv/mutants && "
               "sby -f aq_host_fetch_chip.sby --prefix {build}/chip",
        "no_build": r"DONE \(ERROR",
        "fail": r"DONE \(FAIL",
    },
    "zero_power": {
        "run": "python3 dv/mutants/top_mutant_tests.py zero_power --build-dir {build} --jobs 1",
    },
}

UNITS = {
    "transform": {
        "folder": "rtl/transform",
        "share": {"control": 4, "datapath": 4},
        "runner": "python3 dv/transform/run_transform_tests.py {test} --build-dir {build} --jobs 1",
        "no_build": r"FAIL: build",
        "control": "reduced",
        "datapath": "corners",
        "reset": "reset",
        # The corner test runs the 8-point builds only
        "by_file": {"aq_xf_p16.sv": "reduced", "aq_xf_p2.sv": "reduced"},
    },
    "sequencer": {
        "folder": "rtl/sequencer",
        "share": {"control": 3, "datapath": 1},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {},
    },
    "host": {
        "folder": "rtl/host",
        "share": {"control": 3, "datapath": 1},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {"aq_host_regs.sv": "registers", "aq_host_record.sv": "record_error"},
    },
    "capture": {
        "folder": "rtl/capture",
        "share": {"control": 2, "datapath": 2},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "capture_modes",
        "datapath": "basic",
        "reset": "reset_frontend",
        "by_file": {"aq_capture_writer.sv": "residency"},
    },
    "common": {
        "folder": "rtl/common",
        "exclude": ("_asap7.sv",),
        "share": {"control": 1, "datapath": 1},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "basic",
        "datapath": "basic",
        "reset": None,
        "by_file": {"aq_fifo.sv": "fifo", "aq_async_fifo.sv": "async_fifo",
                    "aq_sync.sv": "async_fifo"},
    },
    # Not drawn yet: python3 scripts/mutants.py draw detect
    "detect": {
        "folder": "rtl/detect",
        "share": {"control": 1, "datapath": 3},
        "runner": DETECT_RUNNER,
        "no_build": r"FAIL: build|FAIL: .* not found",
        "control": "nb_200",
        "datapath": "nb_200",
        "reset": "nb_200",
        "by_file": {},
    },
    "store": {
        "folder": "rtl/store",
        "share": {"control": 1, "datapath": 1},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {},
    },
    "replica": {
        "folder": "rtl/replica",
        "share": {"control": 0, "datapath": 2},
        "runner": TOP_RUNNER,
        "no_build": TOP_NO_BUILD,
        "control": "basic",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {},
    },
}

CONTROL_WORDS = {
    "state", "valid", "ready", "start", "done", "busy", "count", "counter", "last", "first",
    "load", "step", "final", "enable", "en", "stall", "pending", "credit", "full", "empty",
    "grant", "req", "ack", "wrap", "index", "addr", "address", "bank", "sel", "rst", "kind",
    "digit", "group", "pass", "beat", "carry", "inc", "top", "slot", "pointer", "ptr",
}
DATA_WORDS = {
    "re", "im", "sum", "diff", "product", "value", "shift", "round", "rounded", "sat", "clip",
    "bits", "max", "twiddle", "coef", "exponent", "exp", "power", "acc", "data", "word",
    "sample", "phase", "amount", "quotient", "half", "sticky", "low", "negative", "increment",
    "extended", "shifted", "mask", "square", "total", "x", "y", "a", "b", "mant", "magnitude",
}
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*rst_n\s*\)")
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|int|localparam|parameter|"
    r"typedef|import|function|endfunction|task|endtask|genvar|for\b|end\b|begin\b|case|"
    r"endcase|unique|assert|\$|`|\)|\(|[A-Z_]+\s*=)")


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def closing(code, start):
    depth = 0
    for position in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return position
    return None


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    end = closing(code, match.end() - 1) if match else None
    if end is None:
        return None
    return code[:match.end()] + "!(" + code[match.end():end] + ")" + code[end:]


def swap_equality(code):
    for old, new in (("==", "!="), ("!=", "==")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def widen_compare(code):
    match = re.search(r"(?<![<>=!-])<(?![<=])|(?<![<>=-])>(?![>=])", code)
    if not match:
        return None
    return code[:match.end()] + "=" + code[match.end():]


def increment_to_decrement(code):
    new = re.sub(r"\+(\s*)1('b1|'d1)?\b", r"-\g<1>1\2", code, count=1)
    return new if new != code else None


def flip_constant(code):
    match = re.search(r"1'b[01]|(?<![\w'])'[01]\b", code)
    if not match:
        return None
    text = match.group(0)
    return code[:match.start()] + text[:-1] + ("1" if text[-1] == "0" else "0") + code[match.end():]


def drop_term(code):
    match = re.search(r"\s*(&&|\|\|)\s*", code)
    if not match:
        return None
    depth = 0
    position = match.end()
    while position < len(code):
        char = code[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (char in ";,?:" or code.startswith(("&&", "||"), position)):
            break
        position += 1
    return code[:match.start()] + code[position:]


def stuck_at_zero(code):
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+-]+\s*(<=|=)\s*)(.+);\s*$", code)
    if not match or match.group(4).strip() in ("'0", "'b0", "1'b0"):
        return None
    return match.group(1) + "'0;"


def add_to_subtract(code):
    new = re.sub(r" \+ (?!1\b|1')", " - ", code, count=1)
    return new if new != code else None


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_equality": swap_equality,
    "widen_compare": widen_compare,
    "increment_to_decrement": increment_to_decrement,
    "flip_constant": flip_constant,
    "drop_term": drop_term,
    "stuck_at_zero": stuck_at_zero,
    "add_to_subtract": add_to_subtract,
}


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[name] for name in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def unit_files(unit):
    files = []
    for path in sorted((REPO / UNITS[unit]["folder"]).glob("*.sv")):
        banner = "".join(path.read_text().splitlines(True)[:4]).lower()
        skipped = ("_pkg.sv", "_chk.sv") + UNITS[unit].get("exclude", ())
        if path.name.endswith(skipped) or "generated" in banner:
            continue
        files.append(path)
    return files


def line_class(code):
    # Literals go first, so the base letter of 1'b0 is not read as a name
    code = re.sub(r"\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|'[01xXzZ]", " ", code)
    control = data = 0
    for word in re.findall(r"[A-Za-z_]\w*", code):
        parts = set(re.sub(r"\d", "", word).lower().split("_"))
        control += bool(parts & CONTROL_WORDS)
        data += bool(parts & DATA_WORDS)
    if control == data:
        return None
    return "control" if control > data else "datapath"


def in_reset_branch(lines, index):
    """The line names rst_n or sits in the assignments under if (!rst_n)."""
    for back in range(index, -1, -1):
        code = lines[back].split("//")[0].strip()
        if back == index:
            if "rst_n" in code:
                return True
            continue
        if RESET_IF.search(code):
            return True
        if code.startswith(("end", "else", "always", "if", "case")) or code.endswith("begin"):
            return False
    return False


def mutation(path, number, code, klass):
    names = [name for name, operator in OPERATORS.items()
             if operator(code) is not None and (klass == "datapath" or name != "add_to_subtract")]
    if not names:
        return None
    digest = hashlib.sha256(("%s:%d:%s" % (path, number, code)).encode()).hexdigest()
    name = names[int(digest, 16) % len(names)]
    return name, OPERATORS[name](code)


def draw(unit, shares):
    """Add rows until the unit holds its share of control and datapath rows."""
    rows = read_table()
    used = {(row["file"], row["line"]) for row in rows + read_removed()}
    counts = {klass: share - sum(1 for row in rows if row["unit"] == unit and row["class"] == klass)
              for klass, share in shares.items()}
    candidates = {"control": [], "datapath": []}
    for path in unit_files(unit):
        relative = str(path.relative_to(REPO))
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP_START.match(code.strip()) or "begin :" in code:
                continue
            klass = line_class(code)
            if klass and (relative, str(number)) not in used:
                candidates[klass].append("%s:%d" % (relative, number))

    next_id = 1 + max([int(row["id"]) for row in rows + read_removed()] or [0])
    for klass, count in counts.items():
        if count <= 0:
            continue
        # Lines are drawn once with shuf from a fixed random source
        order = subprocess.run(["bash", "-c", "shuf --random-source=<(yes %s-%s)" % (unit, klass)],
                               input="\n".join(candidates[klass]) + "\n", capture_output=True,
                               text=True, check=True).stdout.split()
        added = 0
        for entry in order:
            if added == count:
                break
            relative, number = entry.rsplit(":", 1)
            text = (REPO / relative).read_text().splitlines()[int(number) - 1]
            code = text.split("//")[0].rstrip()
            picked = mutation(relative, int(number), code, klass)
            if picked is None:
                continue
            settings = UNITS[unit]
            test = settings["by_file"].get(Path(relative).name, settings[klass])
            if settings["reset"] and in_reset_branch((REPO / relative).read_text().splitlines(),
                                                     int(number) - 1):
                test = settings["reset"]
            rows.append({"id": str(next_id), "unit": unit, "class": klass, "file": relative,
                         "line": number, "operator": picked[0], "old": code.strip(),
                         "new": picked[1].strip(), "test": test})
            print("added %d: %s:%s %s" % (next_id, relative, number, picked[0]))
            next_id += 1
            added += 1
        if added < count:
            print("only %d %s lines of %s take an operator" % (added, klass, unit))
    write_table(rows)


# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
PARTS = ("rtl", "dv", "scripts")


def copy_tree(source, folder):
    if folder.exists():
        shutil.rmtree(folder)
    for part in PARTS:
        shutil.copytree(source / part, folder / part,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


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


def line_present(row, root=REPO):
    path = root / row["file"]
    if not path.exists():
        return False
    codes = [text.split("//")[0].strip() for text in path.read_text().splitlines()]
    index = int(row["line"]) - 1
    return (index < len(codes) and codes[index] == row["old"]) or codes.count(row["old"]) == 1


def prune(work):
    """Drop rows whose line is gone or whose mutant did not build in the last run."""
    results = work / "results.tsv"
    unbuilt = set()
    if results.exists():
        for line in results.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if fields[3] == "no-build":
                unbuilt.add(fields[0])
    rows = read_table()
    kept = []
    removed = []
    for row in rows:
        if row["id"] in unbuilt:
            removed.append(dict(row, reason="does not build"))
        elif not line_present(row):
            removed.append(dict(row, reason="line gone"))
        else:
            kept.append(row)
    for row in removed:
        print("removed %s: %s:%s, %s" % (row["id"], row["file"], row["line"], row["reason"]))
    if removed:
        # Removed rows stay on record, so a later draw skips their lines
        lines = REMOVED.read_text().splitlines() if REMOVED.exists() else [
            "# Rows removed from mutants.tsv, with the reason. A draw skips their lines.",
            "\t".join(COLUMNS + ["reason"])]
        lines += ["\t".join(row[name] for name in COLUMNS + ["reason"]) for row in removed]
        REMOVED.write_text("\n".join(lines) + "\n")
    write_table(kept)


def read_removed():
    if not REMOVED.exists():
        return []
    rows = []
    for line in REMOVED.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS + ["reason"], line.split("\t"))))
    return rows


def read_waivers():
    """Rows shown equivalent, each with its reason."""
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            number, _, reason = line.partition("\t")
            waivers[number.strip()] = reason.strip()
    return waivers


# -----------------------------------------------------------------------------
# Test commands
# -----------------------------------------------------------------------------
def steps(unit, test):
    command = COMMANDS.get(test, {"run": UNITS[unit]["runner"]})
    return [(kind, command[kind]) for kind in ("build", "run") if kind in command]


def shell(command, tree, environment, timeout):
    """Run one step in its own process group, so a time-out ends the simulator too."""
    process = subprocess.Popen(["bash", "-c", command], cwd=tree, env=environment,
                               stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, (output or "") + "\nwall-clock time-out after %.0f s\n" % timeout


def execute(unit, test, tree, build, work, log, timeout):
    """Build and run one test on a tree. Returns pass, fail, no-build, undecided or timeout."""
    environment = dict(os.environ, TMPDIR="/tmp", CCACHE_DIR=str(CACHE or work / "ccache"),
                       CCACHE_BASEDIR=str(work), CCACHE_NOHASHDIR="1",
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                         "include_file_ctime")
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    started = time.monotonic()
    output = ""
    status = "pass"
    patterns = COMMANDS.get(test, {})
    for kind, template in steps(unit, test):
        command = template.format(test=test, tree=tree, build=build)
        left = timeout - (time.monotonic() - started)
        code, text = shell(command, tree, environment, max(left, 1.0))
        output += "$ %s\n%s" % (command, text)
        if code is None or re.search(TIMEOUT_LINE, text):
            status = "timeout"
        elif kind == "build" and code != 0:
            status = "no-build"
        elif re.search(patterns.get("no_build", UNITS[unit]["no_build"]), text):
            status = "no-build"
        elif "fail" in patterns and code != 0 and not re.search(patterns["fail"], text):
            status = "undecided"
        elif code != 0 or re.search(FAIL_LINE, text):
            status = "fail"
        if status != "pass":
            break
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(output)
    return status, output, time.monotonic() - started


def first_failure(output):
    """The first assertion or error line, else the first failure line."""
    for pattern in (r"%Error|%Fatal|Assertion", r"FAIL|time-out|timeout|wall-clock"):
        for line in output.splitlines():
            if re.search(pattern, line):
                return line.strip()[:160]
    return ""


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run(units, ids, work, jobs, origin):
    """Run the rows of the units on copies of origin, in work."""
    rows = [row for row in read_table()
            if row["unit"] in units and (not ids or row["id"] in ids)]
    if not rows:
        print("FAIL: no mutant rows for %s" % ", ".join(units))
        return 1
    work.mkdir(parents=True, exist_ok=True)
    for stale in ("results.tsv",):
        if (work / stale).exists():
            (work / stale).unlink()

    # One snapshot of the sources, so every copy sees the same RTL
    source = work / "source"
    copy_tree(origin, source)
    copy_tree(source, work / "baseline")
    print("%d mutants, %d at a time" % (len(rows), jobs), flush=True)

    # One baseline per test command, shared by every row that uses it
    keys = {}
    for row in rows:
        key = (tuple(steps(row["unit"], row["test"])), row["test"])
        keys.setdefault(key, (row["unit"], row["test"], "b%d" % len(keys)))
    baselines = {}
    results = {}
    lock = threading.Lock()

    def guarded(function):
        """A crash in a worker is a result of its own, never a pass."""
        def wrapper(*args):
            try:
                return function(*args)
            except Exception as error:  # noqa: BLE001
                with lock:
                    print("FAIL: %s crashed: %s: %s" % (function.__name__, type(error).__name__,
                                                        error), flush=True)
                return "error", 0.0
        return wrapper

    @guarded
    def baseline(key):
        unit, test, name = keys[key]
        tree = work / "baseline"
        status, output, seconds = execute(unit, test, tree, tree / "build" / name, work,
                                          work / "logs" / ("baseline-%s.log" % test),
                                          BASELINE_LIMIT_S)
        with lock:
            print("baseline %-16s %-8s %5.0f s" % (test, status, seconds), flush=True)
        return status, seconds

    @guarded
    def mutant(row, future):
        with lock:
            results[row["id"]] = ("error", 0.0, "run crashed")
        status, seconds = future.result()
        reason = ""
        elapsed = 0.0
        if status != "pass":
            result = "baseline-" + status
        else:
            tree = work / ("m" + row["id"])
            copy_tree(source, tree)
            if not apply(row, tree):
                result = "line-gone"
            else:
                limit = max(MUTANT_LIMIT_S, MUTANT_LIMIT_FACTOR * seconds)
                status, output, elapsed = execute(row["unit"], row["test"], tree,
                                                  tree / "build", work,
                                                  work / "logs" / ("%s-%s.log" % (row["id"],
                                                                                  row["test"])),
                                                  limit)
                result = {"fail": "killed", "pass": "survived"}.get(status, status)
                reason = first_failure(output) if result != "survived" else ""
            shutil.rmtree(tree)
        with lock:
            results[row["id"]] = (result, elapsed, reason)
            print("%-4s %-9s %-8s %-22s %-9s %5.0f s  %s:%s  %s" % (
                row["id"], row["unit"], row["class"], row["operator"], result, elapsed,
                row["file"], row["line"], reason), flush=True)

    # The first baseline of each runner goes first and fills the ccache, so the
    # other baselines of that runner start when most of their build is cached.
    order = []
    for key in keys:
        if key[0][0][1] not in [other[0][0][1] for other in order]:
            order.append(key)
    order += [key for key in keys if key not in order]
    rank = {key: number for number, key in enumerate(order)}

    def row_key(row):
        return (tuple(steps(row["unit"], row["test"])), row["test"])

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for key in order:
            baselines[key] = pool.submit(baseline, key)
        futures = [pool.submit(mutant, row, baselines[row_key(row)])
                   for row in sorted(rows, key=lambda row: rank[row_key(row)])]
        for future in futures:
            future.result()
    wall = time.monotonic() - started

    summary = work / "results.tsv"
    summary.write_text("id\tunit\ttest\tresult\tseconds\treason\n" + "".join(
        "%s\t%s\t%s\t%s\t%.0f\t%s\n" % ((row["id"], row["unit"], row["test"]) +
                                        results[row["id"]])
        for row in rows))

    waivers = read_waivers()
    problems = []
    if len(waivers) > WAIVER_LIMIT:
        problems.append("%d waivers, at most %d allowed" % (len(waivers), WAIVER_LIMIT))
    known = {row["id"] for row in read_table()}
    for number, reason in waivers.items():
        if number not in known:
            problems.append("waiver for row %s, which is not in the table" % number)
        if not reason:
            problems.append("waiver for row %s gives no reason" % number)
    for unit in units:
        mine = [results[row["id"]][0] for row in rows if row["unit"] == unit]
        if mine:
            print("FIGURE: mutants %s killed %d of %d" % (unit, mine.count("killed"), len(mine)))
    waived = [row["id"] for row in rows
              if results[row["id"]][0] != "killed" and row["id"] in waivers]
    others = [row["id"] for row in rows
              if results[row["id"]][0] != "killed" and row["id"] not in waivers]
    killed = sum(1 for row in rows if results[row["id"]][0] == "killed")
    print("FIGURE: mutants killed %d of %d, waived %d, wall time %.0f s with %d jobs" % (
        killed, len(rows), len(waived), wall, jobs))
    if waived:
        print("waived: %s" % ", ".join(waived))
    if others:
        problems.append("not killed: %s (logs in %s)" % (", ".join(others), work / "logs"))
    for problem in problems:
        print("FAIL: %s" % problem)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="fill a unit's share of rows in the table")
    drawing.add_argument("unit", choices=sorted(UNITS))
    drawing.add_argument("control", type=int, nargs="?",
                         help="control rows the unit should hold (default: its share)")
    drawing.add_argument("datapath", type=int, nargs="?",
                         help="datapath rows the unit should hold (default: its share)")
    running = commands.add_parser("run", help="run the table's mutants on copies")
    running.add_argument("--unit", action="append", choices=sorted(UNITS))
    running.add_argument("--id", action="append", default=[])
    running.add_argument("--source", type=Path, default=REPO,
                         help="tree that holds rtl, dv and scripts (default: this repository)")
    running.add_argument("--cache", type=Path, help="ccache folder (default: WORK/ccache)")
    running.add_argument("--jobs", type=int,
                         default=max(1, min(JOBS_LIMIT, (os.cpu_count() or 2) // 2)),
                         help="mutants run at once (default: half the cores, at most %d)"
                         % JOBS_LIMIT)
    pruning = commands.add_parser("prune", help="drop rows that are gone or did not build")
    for command in (running, pruning):
        command.add_argument("--work", type=Path,
                             default=Path(os.environ.get("AQ_BUILD", REPO / "build")) / "mutants")
    args = parser.parse_args()

    if args.command == "draw":
        share = dict(UNITS[args.unit]["share"])
        for klass in ("control", "datapath"):
            if getattr(args, klass) is not None:
                share[klass] = getattr(args, klass)
        draw(args.unit, share)
        return 0
    if args.command == "prune":
        prune(args.work.resolve())
        return 0
    global CACHE
    CACHE = args.cache.resolve() if args.cache else None
    return run(args.unit or sorted(UNITS), set(args.id), args.work.resolve(), max(1, args.jobs),
               args.source.resolve())


if __name__ == "__main__":
    sys.exit(main())

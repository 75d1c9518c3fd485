#!/usr/bin/env python3
# =============================================================================
# mutants.py  Draw and run one-line RTL mutants
# =============================================================================

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py",
    "# plants in a copy of the RTL under the build folder, never in rtl/, to check",
    "# that the named test fails on it. Rows are only added, and a row leaves only",
    "# when its mutant does not build or its line is gone.",
]

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# A unit joins once its own tests pass. Its test runner is started from the
# copy, so it reads the copy's RTL. Control lines get the control test, other
# lines the datapath test, lines naming rst_n the reset test, and files listed
# under by_file their own test.
UNITS = {
    "transform": {
        "folder": "rtl/transform",
        "runner": "dv/transform/run_transform_tests.py",
        "control": "reduced",
        "datapath": "corners",
        "reset": "reset",
        # The corner test runs the 8-point builds only
        "by_file": {"aq_xf_p16.sv": "reduced", "aq_xf_p2.sv": "reduced"},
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
    lines = HEADER + ["\t".join(COLUMNS)] + ["\t".join(row[name] for name in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def unit_files(unit):
    files = []
    for path in sorted((REPO / UNITS[unit]["folder"]).glob("*.sv")):
        banner = "".join(path.read_text().splitlines(True)[:4]).lower()
        if path.name.endswith(("_pkg.sv", "_chk.sv")) or "generated" in banner:
            continue
        files.append(path)
    return files


def line_class(code):
    control = data = 0
    for word in re.findall(r"[A-Za-z_]\w*", code):
        parts = set(re.sub(r"\d", "", word).lower().split("_"))
        control += bool(parts & CONTROL_WORDS)
        data += bool(parts & DATA_WORDS)
    if control == data:
        return None
    return "control" if control > data else "datapath"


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
    used = {(row["file"], row["line"]) for row in rows}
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

    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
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
            if "rst_n" in code:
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
# Runs
# -----------------------------------------------------------------------------
def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(REPO / part, folder / part,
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


def line_present(row):
    path = REPO / row["file"]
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
    kept = [row for row in rows if line_present(row) and row["id"] not in unbuilt]
    for row in rows:
        if row not in kept:
            print("removed %s: %s:%s" % (row["id"], row["file"], row["line"]))
    write_table(kept)


def run_test(unit, test, tree, build, cache, log, timeout):
    command = [sys.executable, str(tree / UNITS[unit]["runner"]), test,
               "--build-dir", str(build), "--jobs", "2"]
    environment = dict(os.environ, TMPDIR="/tmp", CCACHE_DIR=str(cache))
    started = time.monotonic()
    try:
        process = subprocess.run(command, cwd=tree, env=environment, stdin=subprocess.DEVNULL,
                                 capture_output=True, text=True, timeout=timeout)
        output, code = process.stdout + process.stderr, process.returncode
    except subprocess.TimeoutExpired as expired:
        output, code = str(expired.stdout or "") + "\nwall-clock time-out\n", None
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(output)
    return code, output, time.monotonic() - started


def first_failure(output):
    for line in output.splitlines():
        if re.search(r"FAIL|%Error|%Fatal|Assertion|time-out", line):
            return line.strip()[:160]
    return ""


def outcome(code, output):
    if code is None or "simulation exit timeout" in output:
        return "timeout"
    if "FAIL: build" in output:
        return "no-build"
    return "survived" if code == 0 else "killed"


def run(units, ids, work):
    rows = [row for row in read_table()
            if row["unit"] in units and (not ids or row["id"] in ids)]
    results = []
    baseline_seconds = {}
    folder = work / "baseline"
    copy_tree(folder)
    for unit, test in sorted({(row["unit"], row["test"]) for row in rows}):
        code, output, seconds = run_test(unit, test, folder, folder / "build" / test, work / "ccache",
                                         work / "logs" / ("baseline-%s-%s.log" % (unit, test)), None)
        baseline_seconds[(unit, test)] = seconds
        print("baseline %s %s: %s in %.0f s" % (unit, test, "pass" if code == 0 else "FAIL", seconds),
              flush=True)
        if code != 0:
            baseline_seconds[(unit, test)] = None

    for row in rows:
        folder = work / row["id"]
        seconds = baseline_seconds[(row["unit"], row["test"])]
        reason = ""
        if seconds is None:
            result, elapsed = "baseline-fails", 0.0
        else:
            copy_tree(folder)
            if not apply(row, folder):
                result, elapsed = "line-gone", 0.0
            else:
                code, output, elapsed = run_test(row["unit"], row["test"], folder,
                                                 folder / "build" / row["test"], work / "ccache",
                                                 work / "logs" / ("%s-%s.log" % (row["id"], row["test"])),
                                                 max(600.0, 5 * seconds))
                result = outcome(code, output)
                reason = first_failure(output) if result != "survived" else ""
            shutil.rmtree(folder)
        results.append((row, result, elapsed, reason))
        print("%-4s %-9s %-8s %-22s %-8s %6.0f s  %s:%s  %s" % (
            row["id"], row["unit"], row["class"], row["operator"], result, elapsed, row["file"],
            row["line"], reason), flush=True)

    summary = work / "results.tsv"
    summary.write_text("id\tunit\ttest\tresult\tseconds\treason\n" + "".join(
        "%s\t%s\t%s\t%s\t%.0f\t%s\n" % (row["id"], row["unit"], row["test"], result, elapsed,
                                        reason)
        for row, result, elapsed, reason in results))
    for unit in units:
        mine = [result for row, result, _, _ in results if row["unit"] == unit]
        if mine:
            print("FIGURE: mutants %s killed %d of %d" % (unit, mine.count("killed"), len(mine)))
    others = [row["id"] for row, result, _, _ in results if result != "killed"]
    if others:
        print("not killed: %s (logs in %s)" % (", ".join(others), work))
    return 0 if results and not others else 1


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="fill a unit's share of rows in the table")
    drawing.add_argument("unit", choices=sorted(UNITS))
    drawing.add_argument("control", type=int, help="control rows the unit should hold")
    drawing.add_argument("datapath", type=int, help="datapath rows the unit should hold")
    running = commands.add_parser("run", help="run the table's mutants on copies")
    running.add_argument("--unit", action="append", choices=sorted(UNITS))
    running.add_argument("--id", action="append", default=[])
    pruning = commands.add_parser("prune", help="drop rows that are gone or did not build")
    for command in (running, pruning):
        command.add_argument("--work", type=Path,
                             default=Path(os.environ.get("AQ_BUILD", REPO / "build")) / "mutants")
    args = parser.parse_args()

    if args.command == "draw":
        draw(args.unit, {"control": args.control, "datapath": args.datapath})
        return 0
    if args.command == "prune":
        prune(args.work.resolve())
        return 0
    return run(args.unit or sorted(UNITS), set(args.id), args.work.resolve())


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# mutants_draw.py  Draw one-line RTL mutants into the mutant table
# =============================================================================

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
REMOVED = REPO / "dv" / "mutants" / "removed.tsv"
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
# A draw fills a unit's share. A line gets its file's test from by_file, else
# the test of its class, and the reset test when it sits under if (!rst_n).
UNITS = {
    "transform": {
        "folder": "rtl/transform",
        "share": {"control": 4, "datapath": 4},
        "control": "reduced",
        "datapath": "corners",
        "reset": "reset",
        # The corner test runs the 8-point builds only
        "by_file": {"aq_xf_p16.sv": "reduced", "aq_xf_p2.sv": "reduced"},
    },
    "sequencer": {
        "folder": "rtl/sequencer",
        "share": {"control": 3, "datapath": 1},
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {},
    },
    "host": {
        "folder": "rtl/host",
        "share": {"control": 3, "datapath": 1},
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {"aq_host_regs.sv": "registers", "aq_host_record.sv": "record_error"},
    },
    "capture": {
        "folder": "rtl/capture",
        "share": {"control": 2, "datapath": 2},
        "control": "capture_modes",
        "datapath": "basic",
        "reset": "reset_frontend",
        "by_file": {"aq_capture_writer.sv": "residency"},
    },
    "common": {
        "folder": "rtl/common",
        "exclude": ("_asap7.sv",),
        "share": {"control": 1, "datapath": 1},
        "control": "basic",
        "datapath": "basic",
        "reset": None,
        "by_file": {"aq_fifo.sv": "fifo", "aq_async_fifo.sv": "async_fifo",
                    "aq_sync.sv": "async_fifo"},
    },
    "detect": {
        "folder": "rtl/detect",
        "share": {"control": 1, "datapath": 3},
        "control": "nb_200",
        "datapath": "nb_200",
        "reset": "nb_200",
        "by_file": {},
    },
    "store": {
        "folder": "rtl/store",
        "share": {"control": 1, "datapath": 1},
        "control": "back_to_back",
        "datapath": "basic",
        "reset": "reset_engine",
        "by_file": {},
    },
    "replica": {
        "folder": "rtl/replica",
        "share": {"control": 0, "datapath": 2},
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


def read_removed():
    if not REMOVED.exists():
        return []
    rows = []
    for line in REMOVED.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS + ["reason"], line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("control", type=int, nargs="?",
                        help="control rows the unit should hold (default: its share)")
    parser.add_argument("datapath", type=int, nargs="?",
                        help="datapath rows the unit should hold (default: its share)")
    args = parser.parse_args()
    share = dict(UNITS[args.unit]["share"])
    for klass in ("control", "datapath"):
        if getattr(args, klass) is not None:
            share[klass] = getattr(args, klass)
    draw(args.unit, share)
    return 0


if __name__ == "__main__":
    sys.exit(main())

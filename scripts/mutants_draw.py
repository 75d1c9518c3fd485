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

from mutants import COLUMNS, REPO, TABLE, read_rows

REMOVED = REPO / "dv" / "mutants" / "removed.tsv"

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Each unit is the folder rtl/UNIT with its control and datapath shares, the
# test of each class, the reset test and the tests of single files. A line
# under if (!rst_n) gets the reset test.
UNITS = {
    "transform": {"share": (4, 4), "control": "reduced", "datapath": "corners",
                  "reset": "reset",
                  # The corner test runs the 8-point builds only
                  "by_file": {"aq_xf_p16.sv": "reduced", "aq_xf_p2.sv": "reduced"}},
    "sequencer": {"share": (3, 1), "control": "back_to_back", "datapath": "basic",
                  "reset": "reset_engine", "by_file": {}},
    "host":      {"share": (3, 1), "control": "back_to_back", "datapath": "basic",
                  "reset": "reset_engine",
                  "by_file": {"aq_host_regs.sv": "registers",
                              "aq_host_record.sv": "record_error"}},
    "capture":   {"share": (2, 2), "control": "capture_modes", "datapath": "basic",
                  "reset": "reset_frontend",
                  "by_file": {"aq_capture_writer.sv": "residency"}},
    "common":    {"share": (1, 1), "control": "basic", "datapath": "basic",
                  "reset": None,
                  "by_file": {"aq_fifo.sv": "fifo", "aq_async_fifo.sv": "async_fifo",
                              "aq_sync.sv": "async_fifo"}},
    "detect":    {"share": (1, 3), "control": "nb_200", "datapath": "nb_200",
                  "reset": "nb_200", "by_file": {}},
    "store":     {"share": (1, 1), "control": "back_to_back", "datapath": "basic",
                  "reset": "reset_engine", "by_file": {}},
    "replica":   {"share": (0, 2), "control": "basic", "datapath": "basic",
                  "reset": "reset_engine", "by_file": {}},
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
def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for end in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[end], 0)
        if depth == 0:
            return code[:match.end()] + "!(" + code[match.end():end] + ")" + code[end:]
    return None


def swap_equality(code):
    for old, new in (("==", "!="), ("!=", "==")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def widen_compare(code):
    match = re.search(r"(?<![<>=!-])<(?![<=])|(?<![<>=-])>(?![>=])", code)
    return code[:match.end()] + "=" + code[match.end():] if match else None


def increment_to_decrement(code):
    new = re.sub(r"\+(\s*)1('b1|'d1)?\b", r"-\g<1>1\2", code, count=1)
    return new if new != code else None


def flip_constant(code):
    match = re.search(r"1'b[01]|(?<![\w'])'[01]\b", code)
    if not match:
        return None
    text = match.group(0)
    return code[:match.start()] + text[:-1] + ("1" if text[-1] == "0" else "0") + code[match.end():]


# The term runs to the next operator, separator or unmatched closing bracket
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


OPERATORS = [invert_condition, swap_equality, widen_compare, increment_to_decrement,
             flip_constant, drop_term, stuck_at_zero, add_to_subtract]


# -----------------------------------------------------------------------------
# Lines
# -----------------------------------------------------------------------------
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


# The line names rst_n or sits in the assignments under if (!rst_n)
def in_reset_branch(lines, index):
    if "rst_n" in lines[index].split("//")[0]:
        return True
    for back in range(index - 1, -1, -1):
        code = lines[back].split("//")[0].strip()
        if RESET_IF.search(code):
            return True
        if code.startswith(("end", "else", "always", "if", "case")) or code.endswith("begin"):
            return False
    return False


# The operator comes from a hash of the line, among those that apply to it
def mutation(relative, number, code, klass):
    names = [operator for operator in OPERATORS if operator(code) is not None
             and (klass == "datapath" or operator is not add_to_subtract)]
    if not names:
        return None
    digest = hashlib.sha256(("%s:%d:%s" % (relative, number, code)).encode()).hexdigest()
    operator = names[int(digest, 16) % len(names)]
    return operator.__name__, operator(code)


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def draw(unit):
    settings = UNITS[unit]
    rows = read_rows(TABLE, COLUMNS)
    removed = read_rows(REMOVED, COLUMNS + ["reason"])
    used = {(row["file"], row["line"]) for row in rows + removed}
    next_id = 1 + max([int(row["id"]) for row in rows + removed] or [0])

    # Code lines of the unit's sources, by class
    sources = {}
    candidates = {"control": [], "datapath": []}
    for path in sorted((REPO / "rtl" / unit).glob("*.sv")):
        lines = path.read_text().splitlines()
        banner = "\n".join(lines[:4]).lower()
        if path.name.endswith(("_pkg.sv", "_chk.sv", "_asap7.sv")) or "generated" in banner:
            continue
        relative = str(path.relative_to(REPO))
        sources[relative] = lines
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP_START.match(code.strip()) or "begin :" in code:
                continue
            klass = line_class(code)
            if klass:
                candidates[klass].append("%s:%d" % (relative, number))

    added_rows = []
    for klass, share in zip(("control", "datapath"), settings["share"]):
        count = share - sum(row["unit"] == unit and row["class"] == klass for row in rows)
        if count <= 0:
            continue

        # Lines are put in order by shuf with a fixed random source. The order
        # holds the lines of earlier rows too, so a later draw of the same
        # sources goes on where the first one stopped.
        order = subprocess.run(["bash", "-c", "shuf --random-source=<(yes %s-%s)" % (unit, klass)],
                               input="\n".join(candidates[klass]) + "\n", capture_output=True,
                               text=True, check=True).stdout.split()
        added = 0
        for entry in order:
            if added == count:
                break
            relative, number = entry.rsplit(":", 1)
            if (relative, number) in used:
                continue
            lines = sources[relative]
            code = lines[int(number) - 1].split("//")[0].rstrip()
            picked = mutation(relative, int(number), code, klass)
            if picked is None:
                continue
            test = settings["by_file"].get(Path(relative).name, settings[klass])
            if settings["reset"] and in_reset_branch(lines, int(number) - 1):
                test = settings["reset"]
            added_rows.append([str(next_id), unit, klass, relative, number, picked[0],
                               code.strip(), picked[1].strip(), test])
            print("added %d: %s:%s %s" % (next_id, relative, number, picked[0]))
            next_id += 1
            added += 1
        if added < count:
            print("only %d %s lines of %s take an operator" % (added, klass, unit))

    with TABLE.open("a") as table:
        table.writelines("\t".join(row) + "\n" for row in added_rows)


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("unit", choices=sorted(UNITS))
    draw(parser.parse_args().unit)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# cover_table.py  Cover point table of the top-level verification document
# =============================================================================

import os
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "scripts"))

import coverage  # noqa: E402

DOCUMENT = REPO / "doc" / "verification_top.rst"
TITLE = re.compile(r"^\.\. table:: Table \d+\. Cover points$")
NAMES_SHOWN = 3


# Hits of every cp_ point in every data file of the tests that passed
def point_hits(build):
    errors = []
    files = coverage.data_files(build, errors)
    if errors or not files:
        raise SystemExit("cover_table: %s" % ("; ".join(errors) or "no coverage data"))
    hits = {}
    for path in files:
        test = path.parent.name
        test = test[len("top_"):] if test.startswith("top_") else test
        kind = coverage.build_of(path)
        for line in path.read_text().splitlines():
            match = coverage.POINT.match(line)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            label = fields.get("o", "")
            if fields.get("t") != "user" or not label.startswith("cp_"):
                continue
            entry = hits.setdefault(label, {"nb": 0, "wb": 0, "tests": set()})
            count = int(match.group(2))
            if kind:
                entry[kind] += count
            if count:
                entry["tests"].add(test)
    return hits


def wrap(text, width):
    lines = [""]
    for word in text.split(" "):
        if lines[-1] and len(lines[-1]) + 1 + len(word) > width:
            lines.append(word)
        else:
            lines[-1] = (lines[-1] + " " + word).strip()
    return lines


def main():
    build = Path(os.environ.get("AQ_BUILD", REPO / "build"))
    build = build if build.is_absolute() else REPO / build
    hits = point_hits(build)
    text = DOCUMENT.read_text().splitlines()
    starts = [k for k, line in enumerate(text) if TITLE.match(line.strip())]
    if len(starts) != 1:
        raise SystemExit("cover_table: cover point table not found in %s" % DOCUMENT)
    start = starts[0]
    rules = [k for k in range(start, len(text)) if re.match(r"^\s+=+(\s+=+)+\s*$", text[k])][:3]
    if len(rules) != 3:
        raise SystemExit("cover_table: cover point table not found in %s" % DOCUMENT)
    columns = [(m.start(), m.end()) for m in re.finditer(r"=+", text[rules[0]])]

    # Point, event and build of each row, with its wrapped event lines joined
    rows = []
    for line in text[rules[1] + 1:rules[2]]:
        cells = [line[a:b if k < len(columns) - 1 else None].strip()
                 for k, (a, b) in enumerate(columns)]
        if cells[0]:
            rows.append(cells[:3])
        else:
            rows[-1][1] = (rows[-1][1] + " " + cells[1]).strip()

    body = []
    for point, event, builds in rows:
        entry = hits.get(point)
        if entry is None:
            raise SystemExit("cover_table: %s has no data" % point)
        counts = ["{:,}".format(entry[name]) if name.upper() in builds else "-"
                  for name in coverage.BUILDS]
        names = sorted(entry["tests"])
        shown = ", ".join(names[:NAMES_SHOWN] + (["%d more" % (len(names) - NAMES_SHOWN)]
                                                 if len(names) > NAMES_SHOWN else []))
        cells = [[point], wrap(event, columns[1][1] - columns[1][0]), [builds],
                 [counts[0]], [counts[1]], wrap(shown or "None", columns[5][1] - columns[5][0])]
        for k in range(max(len(c) for c in cells)):
            parts = [c[k] if k < len(c) else "" for c in cells]
            line = ""
            for (a, _), part in zip(columns, parts):
                line = line.ljust(a) + part
            body.append(line.rstrip())
    text[rules[1] + 1:rules[2]] = body
    DOCUMENT.write_text("\n".join(text) + "\n")
    print("cover_table: %d points written to %s" % (len(rows), DOCUMENT.relative_to(REPO)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

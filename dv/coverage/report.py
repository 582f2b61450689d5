#!/usr/bin/env python3
# =============================================================================
# report.py  Line, branch and cover-point report from Verilator data
# =============================================================================
"""Read merged Verilator coverage data, apply the exclusions and print the
line and branch figures of every RTL file, the total, and every cover point
with its count. Fails on figures under the limit, on data that cannot be
parsed, on an exclusion that matches nothing, on an unexplained hole and on
a hole reason that matches a hit point or none."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '((?:\x01[^\x02]+\x02[^\x01]*)+)' (\d+)$")
HEADER = "# SystemC::Coverage-3"


class ParseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Data file
# -----------------------------------------------------------------------------

def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != HEADER:
                    raise ParseError(f"{path}:1: not a Verilator coverage file")
                continue
            match = POINT.match(line)
            if not match:
                raise ParseError(f"{path}:{number}: unparsed line: {line[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "page"):
                if key not in fields:
                    raise ParseError(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(fields):
    text = fields.get("S") or fields["l"]
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ParseError(f"bad line span {text!r} in {fields['f']}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions and hole reasons
# -----------------------------------------------------------------------------

def read_table(path, columns):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("\t") if part.strip()]
        if len(parts) != columns:
            raise ParseError(f"{path}:{number}: expected {columns} tab-separated columns")
        rows.append((number, parts))
    return rows


class Exclusion:
    def __init__(self, number, file_name, match, reason):
        self.number = number
        self.file_name = file_name
        self.reason = reason
        self.used = 0
        kind, _, value = match.partition(":")
        if kind == "lines":
            first, _, last = value.partition("-")
            self.lines = range(int(first), int(last or first) + 1)
            self.regex = None
        elif kind == "text":
            self.lines = None
            self.regex = re.compile(value)
        elif kind == "file":
            self.lines = None
            self.regex = None
        else:
            raise ParseError(f"exclusion {number}: match must be lines:, text: or file:")

    def matches(self, file_name, line, source):
        if file_name != self.file_name:
            return False
        if self.lines is not None:
            return line in self.lines
        if self.regex is not None:
            return bool(self.regex.search(source))
        return True


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--holes", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the list of uncovered lines and branches")
    parser.add_argument("data")
    args = parser.parse_args()
    root = Path(args.root).resolve()

    try:
        points = read_points(args.data)
        exclusions = [Exclusion(n, *cols) for n, cols in read_table(args.exclusions, 3)]
        holes = [(n, re.compile(cols[0]), cols[1], [0]) for n, cols in read_table(args.holes, 2)]
    except (OSError, ParseError, re.error, ValueError) as err:
        print(f"coverage: {err}")
        return 1
    if not points:
        print("coverage: no coverage points in the data")
        return 1

    rtl_files = sorted(str(p.relative_to(root)) for p in (root / args.rtl).glob("*.sv"))
    sources = {name: (root / name).read_text().splitlines() for name in rtl_files}

    # Points of one source location are merged over every instance and run
    line_points = defaultdict(int)
    branch_points = defaultdict(int)
    user_points = defaultdict(int)
    unknown = set()
    try:
        for fields in points:
            name = fields["f"]
            kind = fields["t"]
            if kind in ("covergroup", "user"):
                key = fields.get("h", "") if kind == "covergroup" else fields["h"]
                user_points[(kind, key, name, fields["l"])] += fields["count"]
                continue
            if name not in sources:
                continue
            if kind == "line":
                key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                       tuple(sorted(span_lines(fields))))
                line_points[key] += fields["count"]
            elif kind == "branch":
                key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                branch_points[key] += fields["count"]
            else:
                unknown.add(kind)
    except ParseError as err:
        print(f"coverage: {err}")
        return 1
    if unknown:
        print(f"coverage: point types not counted: {', '.join(sorted(unknown))}")
        return 1

    def excluded(name, line):
        text = sources[name][line - 1] if 0 < line <= len(sources[name]) else ""
        for rule in exclusions:
            if rule.matches(name, line, text):
                rule.used += 1
                return True
        return False

    # Lines: a line counts as hit when every point that spans it was hit
    line_state = {}
    for (name, _, _, _, lines), count in line_points.items():
        for line in lines:
            if excluded(name, line):
                continue
            line_state[(name, line)] = line_state.get((name, line), True) and count > 0
    branch_state = {}
    for (name, line, column, label), count in branch_points.items():
        if excluded(name, line):
            continue
        branch_state[(name, line, column, label)] = count > 0

    per_file = {name: [0, 0, 0, 0] for name in rtl_files}
    for (name, _), hit in line_state.items():
        per_file[name][0] += hit
        per_file[name][1] += 1
    for (name, _, _, _), hit in branch_state.items():
        per_file[name][2] += hit
        per_file[name][3] += 1

    status = 0
    print(f"{'File':28} {'Lines':>15} {'%':>6}  {'Branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        lh, lt, bh, bt = per_file[name]
        totals = [a + b for a, b in zip(totals, per_file[name])]
        if lt == 0 and bt == 0:
            print(f"{Path(name).name:28} {'no points':>15}")
            continue
        print(f"{Path(name).name:28} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}  "
              f"{bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")
    lh, lt, bh, bt = totals
    print(f"{'Total':28} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}  "
          f"{bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")
    print(f"line_coverage_pct={percent(lh, lt):.1f}")
    print(f"branch_coverage_pct={percent(bh, bt):.1f}")

    for rule in exclusions:
        if not rule.used:
            print(f"coverage: exclusion on line {rule.number} matches no point")
            status = 1
    if percent(lh, lt) < args.limit:
        print(f"coverage: line coverage under {args.limit}%")
        status = 1
    if percent(bh, bt) < args.limit:
        print(f"coverage: branch coverage under {args.limit}%")
        status = 1

    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for (name, line), hit in sorted(line_state.items()):
                if not hit:
                    out.write(f"line\t{name}:{line}\t{sources[name][line - 1].strip()}\n")
            for (name, line, column, label), hit in sorted(branch_state.items()):
                if not hit:
                    out.write(f"branch\t{name}:{line}:{column}\t{label}\t"
                              f"{sources[name][line - 1].strip()}\n")

    # Cover points, each with its count, and a reason for every hole
    print()
    print(f"{'Cover point':60} {'Count':>10}")
    unexplained = 0
    explained = 0
    stale = []
    for (kind, key, _, _), count in sorted(user_points.items()):
        label = key
        note = ""
        listed = [(number, reason, used) for number, pattern, reason, used in holes
                  if pattern.fullmatch(label)]
        if count == 0 and listed:
            number, reason, used = listed[0]
            used[0] += 1
            note = f"  hole: {reason}"
            explained += 1
        elif count == 0:
            note = "  hole without a listed reason"
            unexplained += 1
        elif listed:
            note = f"  hit, but listed as a hole on line {listed[0][0]}"
            stale.append(listed[0][0])
        print(f"{label:60} {count:>10}{note}")
    hit = sum(1 for count in user_points.values() if count)
    print(f"cover_points={len(user_points)} hit={hit} holes_explained={explained} "
          f"holes_unexplained={unexplained}")
    if not user_points:
        print("coverage: no cover points in the data")
        status = 1
    if unexplained:
        print("coverage: cover-point holes without a listed reason")
        status = 1
    # A listed reason that a hit point or no point at all matches is out of date
    if stale:
        print(f"coverage: hole reasons on lines {sorted(set(stale))} match cover points that are hit")
        status = 1
    for number, pattern, _, used in holes:
        if not used[0] and number not in stale:
            print(f"coverage: hole reason on line {number} matches no cover point")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

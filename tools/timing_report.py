#!/usr/bin/env python3
# =============================================================================
# timing_report.py  Worst slack and worst paths of a synthesis run
# =============================================================================
"""Reads the endpoint report that tools/synth.tcl writes and prints the worst
setup slack, the ten worst endpoints with their start points, and a count of
failing endpoints per unit. Exits 1 on a missing file, a line it cannot read
or registers that no clock reaches (SDC-003 in the log), and 2 when the worst
slack is negative."""

import re
import sys
from collections import Counter, defaultdict

WORST_RE = re.compile(r"^worst slack (-?\d+(?:\.\d+)?)$")
TNS_RE = re.compile(r"^tns (-?\d+(?:\.\d+)?)$")
END_RE = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?), from (\S+)$")
SIZE_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+)")
UNCLOCKED_RE = re.compile(r"\[SDC-003\] (.*)")
LISTED = 20000
SHOWN = 10


def unit_of(pin):
    """The top-level instance that holds a pin, or 'port'."""
    name = pin.split("/")[0]
    return name.split(".")[0] if "." in name else "port"


def fail(message):
    print(f"timing_report: {message}", file=sys.stderr)
    sys.exit(1)


def read_report(path):
    worst = tns = None
    ends = []
    try:
        with open(path, encoding="utf-8") as report:
            lines = report.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if match := WORST_RE.match(line):
            worst = float(match.group(1))
        elif match := TNS_RE.match(line):
            tns = float(match.group(1))
        elif match := END_RE.match(line):
            ends.append((float(match.group(2)), match.group(3), match.group(1)))
        else:
            fail(f"{path}:{number}: unparsed line: {line[:120]}")
    if worst is None or tns is None:
        fail(f"{path}: no worst slack or total negative slack")
    if not ends:
        fail(f"{path}: no endpoints")
    return worst, tns, ends


def read_log(path):
    """Cell count of the log, and its lines on registers that no clock reaches."""
    size = None
    unclocked = []
    try:
        with open(path, encoding="utf-8") as log:
            for line in log:
                if match := SIZE_RE.search(line):
                    size = size or match.groups()
                elif match := UNCLOCKED_RE.search(line):
                    unclocked.append(match.group(1))
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if size is None:
        fail(f"{path}: no cell count")
    return size, unclocked


def main():
    if len(sys.argv) not in (2, 3):
        fail("usage: timing_report.py TIMING_REPORT [SYNTH_LOG]")
    worst, tns, ends = read_report(sys.argv[1])
    ends.sort(key=lambda end: end[0])
    failing = [end for end in ends if end[0] < 0]

    print(f"worst setup slack  {worst:10.1f} ps")
    print(f"total negative     {tns:10.1f} ps")
    more = "+" if len(failing) == len(ends) and len(ends) >= LISTED else ""
    print(f"failing endpoints  {len(failing)}{more}")
    unclocked = []
    if len(sys.argv) == 3:
        (cells, registers, area), unclocked = read_log(sys.argv[2])
        print(f"cells              {cells} ({registers} registers)")
        print(f"cell area          {area} um2 (macros included)")

    print()
    print(f"{'slack':>10}  {'start':<60}  end")
    for slack, start, end in ends[:SHOWN]:
        print(f"{slack:10.1f}  {start:<60}  {end}")

    if failing:
        by_unit = defaultdict(list)
        for slack, start, end in failing:
            by_unit[(unit_of(start), unit_of(end))].append(slack)
        print()
        print(f"{'start unit':<12}  {'end unit':<12}  {'failing':>8}  {'worst':>10}")
        for (start, end), slacks in sorted(by_unit.items(), key=lambda item: min(item[1])):
            print(f"{start:<12}  {end:<12}  {len(slacks):8d}  {min(slacks):10.1f}")

    # Registers behind a clock gate that the clock does not pass are left
    # untimed, which would hide their paths from the slack above
    for message in unclocked:
        print(f"timing_report: untimed registers: {message}", file=sys.stderr)
    if unclocked:
        sys.exit(1)
    sys.exit(2 if worst < 0 else 0)


if __name__ == "__main__":
    main()

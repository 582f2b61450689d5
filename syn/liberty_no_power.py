#!/usr/bin/env python3
# =============================================================================
# liberty_no_power.py  Liberty copy with some cells' power taken out
# =============================================================================
"""Writes a copy of a Liberty file in which the chosen cells (all cells by
default) have no internal power, no leakage power groups and a cell leakage
of 0. Timing, functions and pin capacitances stay as they were, so a netlist
behaves and loads its nets exactly as before. The power estimate of a run on
such a copy, taken from that of the same run on the real library, is the
internal and leakage power of those cells alone.

Exits 1 on a missing file, unbalanced braces or quotes, or when no chosen cell carries
any power to take out."""

import argparse
import fnmatch
import gzip
import re
import sys
from pathlib import Path

CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)\s*\{')
POWER_GROUP_RE = re.compile(r'^\s*(internal_power|leakage_power)\s*\([^)]*\)\s*\{')
CELL_LEAKAGE_RE = re.compile(r'^(\s*cell_leakage_power\s*:\s*)[-+0-9.eE]+(\s*;.*)$')


def fail(message):
    print(f"liberty_no_power: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"no Liberty file {path}")
    if path.suffix == ".gz":
        with gzip.open(path, "rt", encoding="utf-8") as handle:
            return handle.read()
    return path.read_text(encoding="utf-8")


def brace_change(line, quoted):
    """Net change of brace depth on one line outside quoted strings, and
    whether a string is still open at its end (a statetable spans lines)."""
    depth = 0
    for char in line:
        if char == '"':
            quoted = not quoted
        elif not quoted and char == "{":
            depth += 1
        elif not quoted and char == "}":
            depth -= 1
    return depth, quoted


def strip_power(text, patterns):
    out = []
    depth = 0
    cell = None
    cell_depth = 0
    skip_depth = None
    removed = 0
    chosen = 0
    quoted = False
    for line in text.splitlines():
        starts_quoted = quoted
        change, quoted = brace_change(line, quoted)

        # Inside a power group that is being dropped
        if skip_depth is not None:
            depth += change
            if depth <= skip_depth:
                skip_depth = None
            continue

        # Cell boundaries
        if cell is None and not starts_quoted and (match := CELL_RE.match(line)):
            name = match.group(1)
            if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns):
                cell = name
                cell_depth = depth
                chosen += 1

        if cell is not None:
            if not starts_quoted and POWER_GROUP_RE.match(line):
                removed += 1
                skip_depth = depth
                depth += change
                if depth <= skip_depth:
                    skip_depth = None
                continue
            if match := CELL_LEAKAGE_RE.match(line):
                line = f"{match.group(1)}0{match.group(2)}"
                removed += 1

        depth += change
        if cell is not None and depth <= cell_depth:
            cell = None
        out.append(line)

    if depth != 0 or skip_depth is not None or quoted:
        fail("unbalanced braces or quotes")
    if not chosen:
        fail(f"no cell matches {' '.join(patterns)}")
    if not removed:
        fail(f"the cells matching {' '.join(patterns)} carry no power")
    return "\n".join(out) + "\n", chosen, removed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("liberty", type=Path, help="Liberty file, plain or gzip")
    parser.add_argument("output", type=Path, help="plain Liberty file to write")
    parser.add_argument("--cells", nargs="+", default=["*"], help="cell name patterns")
    args = parser.parse_args()

    text, chosen, removed = strip_power(read_text(args.liberty), args.cells)
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(text, encoding="utf-8")
    print(f"{args.output}: power taken out of {chosen} cells ({removed} groups and figures)")


if __name__ == "__main__":
    main()

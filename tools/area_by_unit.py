#!/usr/bin/env python3
# =============================================================================
# area_by_unit.py  Cells, registers and area per unit of a netlist
# =============================================================================
"""Reads the flat netlist that tools/synth.tcl writes, the Liberty files it
was mapped to and its area report, and prints the cells, registers, macros
and area of each top-level unit instance, with its clock gates and the
register bits whose clock pin is on the clock port itself (free clock).

gatesyn names registers, macros and clock gates by their RTL hierarchy
(u_sf.g_bank[0]...), while the combinational cells get plain numbers. Each
such cell is given the unit of the nearest named cell in its fan-out, found
by a breadth-first search back from every named cell at once. A cell that
feeds no named cell takes the unit of the nearest named cell in its fan-in,
and one that reaches neither is counted under the top level.

Exits 1 on a missing file, a netlist line it cannot read, a cell type that no
Liberty file defines, or a total that differs from the area report."""

import argparse
import gzip
import re
import sys
from collections import deque

UNITS = ["u_link", "u_admit", "u_pocq", "u_sf", "u_snp", "u_mem", "u_dbuf", "u_amo",
         "u_excl", "u_pwr", "u_regs"]
TOP = "top"

CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([^"\s)]+)"?\s*\)')
PIN_RE = re.compile(r'^\s*(?:pin|bus)\s*\(\s*"?([^"\s)]+)"?\s*\)')
DIR_RE = re.compile(r'^\s*direction\s*:\s*"?(\w+)"?\s*;?')
AREA_RE = re.compile(r'^\s*area\s*:\s*"?([\d.eE+-]+)"?\s*;?\s*$')
SEQ_RE = re.compile(r'^\s*(ff|latch)\s*\(')
ICG_RE = re.compile(r'^\s*clock_gating_integrated_cell\s*:')
CLOCK_PIN_RE = re.compile(r'^\s*clock\s*:\s*"?true"?\s*;?')

DECL_RE = re.compile(r'^  (input|output|wire) ')
INST_RE = re.compile(r'^  ([A-Za-z_][\w]*) +(\\\S+|[A-Za-z_][\w$]*) +\($')
CONN_RE = re.compile(r'^    \.([A-Za-z_][\w]*)\((.*)\),?$')
NET_RE = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?|\d+'[bBhHdD][0-9a-fA-FxXzZ_]+")
AREA_RPT_RE = re.compile(r'^area ([\d.]+)$')


def fail(message):
    print(f"area_by_unit: {message}", file=sys.stderr)
    sys.exit(1)


def open_text(path):
    try:
        if path.endswith(".gz"):
            return gzip.open(path, "rt", encoding="utf-8", errors="replace")
        return open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        fail(f"cannot read {path}: {error}")


def read_liberty(paths, macro_paths):
    """Area, output pins and kind (register, clock gate, macro, logic) of each cell."""
    cells = {}
    for path in paths + macro_paths:
        current = None
        pin = None
        depth = 0
        cell_depth = None
        with open_text(path) as lib:
            for line in lib:
                if match := CELL_RE.match(line):
                    current = {"area": None, "outputs": set(), "clocks": set(), "seq": False,
                               "icg": False, "macro": path in macro_paths, "file": path}
                    cells[match.group(1)] = current
                    cell_depth = depth
                    pin = None
                elif current is not None:
                    if match := PIN_RE.match(line):
                        pin = match.group(1)
                    elif (match := DIR_RE.match(line)) and pin is not None:
                        if match.group(1) == "output":
                            current["outputs"].add(pin)
                    elif CLOCK_PIN_RE.match(line) and pin is not None:
                        current["clocks"].add(pin)
                    elif (match := AREA_RE.match(line)) and current["area"] is None:
                        current["area"] = float(match.group(1))
                    elif SEQ_RE.match(line):
                        current["seq"] = True
                    elif ICG_RE.match(line):
                        current["icg"] = True
                depth += line.count("{") - line.count("}")
                if current is not None and depth <= cell_depth:
                    current = None
    for name, cell in cells.items():
        if cell["area"] is None:
            fail(f"cell {name} has no area in {cell['file']}")
    return cells


def unit_of(name):
    head = name.lstrip("\\").split(".")[0]
    return head if head in UNITS else None


def read_netlist(path, library):
    """Cells as (type, unit or None, input nets, output nets, clock net name), with net ids."""
    net_ids = {}
    cells = []
    ports_out = set()

    def net_id(token):
        if "'" in token:
            return None
        return net_ids.setdefault(token, len(net_ids))

    in_header = False
    current = None
    with open_text(path) as netlist:
        for number, line in enumerate(netlist, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.startswith("/*"):
                continue
            if text.startswith("module "):
                in_header = not text.endswith(");")
                continue
            if in_header:
                in_header = not text.endswith(");")
                continue
            if text == "endmodule":
                continue
            if match := DECL_RE.match(text):
                if match.group(1) == "output":
                    ports_out.add(text.rstrip(";").split()[-1])
                continue
            if match := INST_RE.match(text):
                kind, name = match.groups()
                if kind not in library:
                    fail(f"{path}:{number}: cell type {kind} is in no Liberty file")
                current = (kind, unit_of(name), [], [], [])
                continue
            if current is not None and (match := CONN_RE.match(text)):
                pin, expression = match.groups()
                nets = [net_id(token) for token in NET_RE.findall(expression)]
                nets = [net for net in nets if net is not None]
                target = current[3] if pin in library[current[0]]["outputs"] else current[2]
                target.extend(nets)
                if pin in library[current[0]]["clocks"]:
                    current[4].append(expression.strip())
                continue
            if current is not None and text == "  );":
                cells.append(current)
                current = None
                continue
            fail(f"{path}:{number}: unparsed line: {text[:120]}")
    if current is not None:
        fail(f"{path}: netlist ends inside a cell")
    return cells, net_ids, ports_out


def assign_units(cells, net_count):
    driver = [-1] * net_count
    sinks = [[] for _ in range(net_count)]
    for index, (_, _, inputs, outputs, _) in enumerate(cells):
        for net in outputs:
            driver[net] = index
        for net in inputs:
            sinks[net].append(index)

    unit = [cell[1] for cell in cells]

    # Back from every named cell through its fan-in, nearest first
    queue = deque(index for index, name in enumerate(unit) if name is not None)
    while queue:
        index = queue.popleft()
        for net in cells[index][2]:
            source = driver[net]
            if source >= 0 and unit[source] is None:
                unit[source] = unit[index]
                queue.append(source)

    # Cells that feed no named cell: forward from what they read
    queue = deque(index for index, name in enumerate(unit) if name is not None)
    while queue:
        index = queue.popleft()
        for net in cells[index][3]:
            for sink in sinks[net]:
                if unit[sink] is None:
                    unit[sink] = unit[index]
                    queue.append(sink)

    return [name if name is not None else TOP for name in unit]


def read_total_area(path):
    with open_text(path) as report:
        for line in report:
            if match := AREA_RPT_RE.match(line.strip()):
                return float(match.group(1))
    fail(f"{path}: no total area")
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--area-report", required=True)
    parser.add_argument("--lib", nargs="+", required=True, help="standard-cell Liberty files")
    parser.add_argument("--macro-lib", nargs="*", default=[], help="Liberty files of the macros")
    parser.add_argument("--clock", default="i_clk", help="clock port of the top")
    args = parser.parse_args()

    library = read_liberty(args.lib, args.macro_lib)
    cells, net_ids, _ = read_netlist(args.netlist, library)
    if not cells:
        fail(f"{args.netlist}: no cells")
    units = assign_units(cells, len(net_ids))

    rows = {name: {"cells": 0, "registers": 0, "macros": 0, "area": 0.0, "macro_area": 0.0,
                   "gates": 0, "free": 0} for name in UNITS + [TOP]}
    for (kind, _, _, _, clocks), name in zip(cells, units):
        cell = library[kind]
        row = rows[name]
        row["cells"] += 1
        row["area"] += cell["area"]
        if cell["icg"]:
            row["gates"] += 1
        if cell["seq"] and not cell["icg"]:
            row["registers"] += 1
            if not cell["macro"] and not clocks:
                fail(f"a register of type {kind} has no clock pin connected")
            if not cell["macro"] and clocks[0] == args.clock:
                row["free"] += 1
        if cell["macro"]:
            row["macros"] += 1
            row["macro_area"] += cell["area"]

    total_area = sum(row["area"] for row in rows.values())
    reported = read_total_area(args.area_report)
    if abs(total_area - reported) > max(0.01, 1e-5 * reported):
        fail(f"cell areas add to {total_area:.3f} um2, the area report gives {reported:.3f}")

    print(f"{'unit':<10} {'cells':>9} {'registers':>10} {'macros':>7} {'area um2':>11} "
          f"{'macro um2':>10} {'share':>6} {'gates':>6} {'free bits':>10}")
    for name in UNITS + [TOP]:
        row = rows[name]
        print(f"{name:<10} {row['cells']:>9,} {row['registers']:>10,} {row['macros']:>7} "
              f"{row['area']:>11,.1f} {row['macro_area']:>10,.1f} "
              f"{100.0 * row['area'] / total_area:>5.1f}% {row['gates']:>6,} {row['free']:>10,}")
    print(f"{'total':<10} {sum(r['cells'] for r in rows.values()):>9,} "
          f"{sum(r['registers'] for r in rows.values()):>10,} "
          f"{sum(r['macros'] for r in rows.values()):>7} {total_area:>11,.1f} "
          f"{sum(r['macro_area'] for r in rows.values()):>10,.1f} {100.0:>5.1f}% "
          f"{sum(r['gates'] for r in rows.values()):>6,} {sum(r['free'] for r in rows.values()):>10,}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

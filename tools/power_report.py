#!/usr/bin/env python3
# =============================================================================
# power_report.py  Idle power and energy per request, split by cell kind
# =============================================================================
"""Reads the estimates (written by tools/power.tcl from gatesyn's
report_power) and window.json (written by the test) of each run in the
folder of syn/power.mk, and prints the idle power, the power added by the
load and the energy per completed request, each split into macros,
registers, clock gates, other cells and leakage.

Every dump starts at reset, and gatesyn gives the mean power over it. The
energy of a dump is that power times its cycles and the clock period. The
idle power is the energy of the second half of the idle dump over its time,
and the energy per request is the energy of the second half of the loaded
dump less that of the idle one, over the requests completed in that half.

gatesyn splits its estimate into registers (flip-flops) and other cells
only, and counts macros and clock gates with the other cells. Each dump is
therefore estimated three times: on the real libraries (power.rpt), with
the macros' power taken out of their libraries (no_macros.rpt) and with the
clock gates' power taken out (no_gates.rpt). The same netlist runs on the
same dump in all three, so the register row and every switching figure must
come out equal, and the other cells' internal and leakage power drop by
exactly that of the macros or of the gates. The groups are:

  macros       internal power of the macro cells
  registers    internal and switching power of the flip-flops
  clock gates  internal power of the integrated clock-gate cells
  other cells  the rest of the internal and switching power, including the
               switching of the nets that macros and clock gates drive
  leakage      leakage of every cell (macros and clock gates listed apart)

gatesyn runs a large netlist on fewer clocks than a dump may hold, and says
not how many. load_short repeats the loaded run with a shorter dump, and an
estimate equal to the loaded one shows that the end was not read.

Exits 1 on a missing file, a line it cannot read, a missing row, a total
row that is not the sum of the others, a missing or zero figure, runs of
unlike length, a short run that equals the loaded one, a loaded half that
draws no more than the idle one, or estimates of one dump that differ
elsewhere than in the cells whose power was taken out. A group must be
above zero, the macros and clock gates exactly when the netlist holds such
cells, and exactly zero otherwise."""

import argparse
import fnmatch
import json
import re
import sys
from pathlib import Path

RUNS = ("idle", "idle_half", "load", "load_half", "load_short")
SPLIT_RUNS = ("idle", "idle_half", "load", "load_half")
ROWS = ("registers", "others", "total")
COLUMNS = ("internal", "switching", "leakage", "total")
GROUPS = ("macros", "registers", "clock gates", "other cells", "leakage")
NUMBER = r"([0-9.]+(?:[eE][-+]?\d+)?)"
PERIOD_RE = re.compile(rf"^period_ps {NUMBER}$")
HEADER_RE = re.compile(r"^W\s+internal\s+switching\s+leakage\s+total$")
ROW_RE = re.compile(rf"^(\w+)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}$")
INSTANCE_RE = re.compile(r"^\s*([A-Za-z_]\w*)\s+\S")

# Rounding of figures with ten significant digits, against the total
RELATIVE = 1e-8


def fail(message):
    print(f"power_report: {message}", file=sys.stderr)
    sys.exit(1)


def close(first, second, scale):
    return abs(first - second) <= RELATIVE * abs(scale)


def read_report(path):
    """Clock period in ps and {row: {column: watts}} of one report."""
    if not path.is_file():
        fail(f"no power report {path}")
    period = None
    table = {}
    header = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("generated-by:"):
            continue
        if match := PERIOD_RE.match(line):
            period = float(match.group(1))
        elif HEADER_RE.match(line):
            header = True
        elif (match := ROW_RE.match(line)) and header and match.group(1) in ROWS:
            table[match.group(1)] = dict(zip(COLUMNS, (float(v) for v in match.groups()[1:])))
        else:
            fail(f"{path}:{number}: line not understood: {line}")
    if not period:
        fail(f"{path}: no clock period")
    for row in ROWS:
        if row not in table:
            fail(f"{path}: no row '{row}'")
    for column in COLUMNS:
        parts = table["registers"][column] + table["others"][column]
        if not close(parts, table["total"][column], table["total"]["total"]):
            fail(f"{path}: total {column} {table['total'][column]} is not the sum of the rows")
    for row in ROWS:
        for column, value in table[row].items():
            if value <= 0:
                fail(f"{path}: {row} {column} is {value}")
    return period, table


def read_window(path):
    if not path.is_file():
        fail(f"no window figures {path}")
    try:
        window = json.loads(path.read_text())
        cycles = int(window["cycles"])
        requests = int(window["requests"])
    except (ValueError, KeyError, TypeError) as error:
        fail(f"{path}: {error}")
    if cycles <= 0:
        fail(f"{path}: {cycles} cycles")
    return cycles, requests


def count_cells(path, patterns):
    """Instances in the netlist whose cell name matches one of the patterns."""
    if not path.is_file():
        fail(f"no netlist {path}")
    counts = {kind: 0 for kind in patterns}
    with path.open(encoding="utf-8") as netlist:
        for line in netlist:
            if match := INSTANCE_RE.match(line):
                cell = match.group(1)
                for kind, names in patterns.items():
                    if any(fnmatch.fnmatchcase(cell, name) for name in names):
                        counts[kind] += 1
    return counts


def split(name, full, no_macros, no_gates, counts):
    """Power of each group in W, and the leakage of macros and gates, of one dump."""
    groups = {}
    leakage = {}
    for kind, reduced, label in (("macros", no_macros, "no_macros"),
                                 ("clock gates", no_gates, "no_gates")):
        scale = full["total"]["total"]
        for column in COLUMNS:
            if not close(reduced["registers"][column], full["registers"][column], scale):
                fail(f"{name}: registers {column} moved from {full['registers'][column]} "
                     f"to {reduced['registers'][column]} in {label}")
        if not close(reduced["others"]["switching"], full["others"]["switching"], scale):
            fail(f"{name}: switching moved in {label}, so the run was not the same")
        internal = full["others"]["internal"] - reduced["others"]["internal"]
        leak = full["others"]["leakage"] - reduced["others"]["leakage"]
        if counts[kind]:
            if internal <= 0 or leak <= 0:
                fail(f"{name}: {counts[kind]} {kind} in the netlist, but {label} takes "
                     f"{internal} W internal and {leak} W leakage off the estimate")
        elif internal != 0 or leak != 0:
            fail(f"{name}: no {kind} in the netlist, but {label} differs by {internal} W "
                 f"internal and {leak} W leakage")
        groups[kind] = internal
        leakage[kind] = leak

    groups["registers"] = full["registers"]["internal"] + full["registers"]["switching"]
    groups["other cells"] = (full["others"]["internal"] + full["others"]["switching"]
                             - groups["macros"] - groups["clock gates"])
    groups["leakage"] = full["total"]["leakage"]
    for group in ("registers", "other cells", "leakage"):
        if groups[group] <= 0:
            fail(f"{name}: {group} is {groups[group]} W")
    return groups, leakage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="folder with one subfolder a run")
    parser.add_argument("--netlist", type=Path, required=True, help="netlist that was estimated")
    parser.add_argument("--macro-cells", nargs="+", required=True, help="macro cell names")
    parser.add_argument("--gate-cells", nargs="+", required=True, help="clock-gate cell patterns")
    args = parser.parse_args()

    counts = count_cells(args.netlist, {"macros": args.macro_cells, "clock gates": args.gate_cells})

    runs = {}
    for name in RUNS:
        period, table = read_report(args.folder / name / "power.rpt")
        cycles, requests = read_window(args.folder / name / "window.json")
        runs[name] = {"period": period, "power": table, "cycles": cycles, "requests": requests}
        if name in SPLIT_RUNS:
            reduced = {}
            for label in ("no_macros", "no_gates"):
                other_period, reduced[label] = read_report(args.folder / name / f"{label}.rpt")
                if other_period != period:
                    fail(f"{name}: {label} has a clock of {other_period} ps, not {period}")
            runs[name]["groups"], runs[name]["leakage"] = split(
                name, table, reduced["no_macros"], reduced["no_gates"], counts)

    # Checks between runs
    periods = {run["period"] for run in runs.values()}
    if len(periods) != 1:
        fail(f"clock periods differ: {sorted(periods)} ps")
    period = periods.pop() * 1e-12
    full = runs["idle"]["cycles"]
    half = runs["idle_half"]["cycles"]
    if runs["load"]["cycles"] != full or runs["load_half"]["cycles"] != half or not 0 < half < full:
        fail("the idle and loaded dumps differ in length, or a half is not shorter")
    if runs["load_short"]["cycles"] >= full:
        fail(f"the short dump has {runs['load_short']['cycles']} cycles, the full one {full}")
    if runs["load_short"]["power"]["total"] == runs["load"]["power"]["total"]:
        fail(f"the estimates of {runs['load_short']['cycles']} and {full} cycles are equal, "
             "so the end of the dump was not read; shorten the dumps")
    requests = runs["load"]["requests"] - runs["load_half"]["requests"]
    if requests <= 0:
        fail("no request completed in the second half of the loaded dump")

    # Second halves
    time = (full - half) * period

    def second_half(name, value):
        return (value(runs[name]) * full * period - value(runs[f"{name}_half"]) * half * period) / time

    idle = {g: second_half("idle", lambda run: run["groups"][g]) for g in GROUPS}
    load = {g: second_half("load", lambda run: run["groups"][g]) for g in GROUPS}
    added = {g: load[g] - idle[g] for g in GROUPS}
    idle["total"] = second_half("idle", lambda run: run["power"]["total"]["total"])
    load["total"] = second_half("load", lambda run: run["power"]["total"]["total"])
    added["total"] = load["total"] - idle["total"]
    for power in (idle, load):
        if not close(sum(power[g] for g in GROUPS), power["total"], power["total"]):
            fail(f"the groups add up to {sum(power[g] for g in GROUPS)} W, not {power['total']} W")
    if added["total"] <= 0:
        fail(f"the loaded half draws {added['total'] * 1e3:.2f} mW more than the idle one")
    leak_idle = {k: second_half("idle", lambda run: run["leakage"][k]) for k in ("macros", "clock gates")}

    print(f"cycles              {half} to {full}, at {period * 1e12:.0f} ps "
          f"(short run {runs['load_short']['cycles']} cycles)")
    print(f"requests completed  {requests}")
    print(f"netlist             {counts['macros']} macros, {counts['clock gates']} clock gates")
    print()
    print(f"{'':<14}{'idle mW':>10}{'load mW':>10}{'added mW':>10}{'pJ/request':>12}")
    for group in GROUPS + ("total",):
        energy = added[group] * time / requests * 1e12
        print(f"{group:<14}{idle[group] * 1e3:>10.3f}{load[group] * 1e3:>10.3f}"
              f"{added[group] * 1e3:>10.3f}{energy:>12.1f}")
    print()
    print(f"idle leakage        {leak_idle['macros'] * 1e3:.2f} mW of macros, "
          f"{leak_idle['clock gates'] * 1e3:.3f} mW of clock gates")
    print(f"idle power          {idle['total'] * 1e3:.2f} mW")
    print(f"energy per request  {added['total'] * time / requests * 1e12:.1f} pJ")


if __name__ == "__main__":
    main()

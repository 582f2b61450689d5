#!/usr/bin/env python3
# =============================================================================
# power_report.py  Idle power and energy per request from the estimates
# =============================================================================
"""Reads power.rpt (written by tools/power.tcl from gatesyn's report_power)
and window.json (written by the test) of each run in the folder of
syn/power.mk, and prints idle power and the energy per completed request.

Every dump starts at reset, and gatesyn gives the mean power over it. The
energy of a dump is that power times its cycles and the clock period. The
idle power is the energy of the second half of the idle dump over its time,
and the energy per request is the energy of the second half of the loaded
dump less that of the idle one, over the requests completed in that half.

gatesyn runs a large netlist on fewer clocks than a dump may hold, and says
not how many. load_short repeats the loaded run with a shorter dump, and an
estimate equal to the loaded one shows that the end was not read.

Exits 1 on a missing file, a line it cannot read, a missing or zero figure,
runs of unlike length, a short run that equals the loaded one, or a loaded
half that draws no more than the idle one."""

import argparse
import json
import re
import sys
from pathlib import Path

RUNS = ("idle", "idle_half", "load", "load_half", "load_short")
ROWS = ("registers", "others", "total")
COLUMNS = ("internal", "switching", "leakage", "total")
NUMBER = r"([0-9.]+(?:[eE][-+]?\d+)?)"
PERIOD_RE = re.compile(rf"^period_ps {NUMBER}$")
HEADER_RE = re.compile(r"^W\s+internal\s+switching\s+leakage\s+total$")
ROW_RE = re.compile(rf"^(\w+)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}$")


def fail(message):
    print(f"power_report: {message}", file=sys.stderr)
    sys.exit(1)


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="folder with one subfolder a run")
    args = parser.parse_args()

    runs = {}
    for name in RUNS:
        period, table = read_report(args.folder / name / "power.rpt")
        cycles, requests = read_window(args.folder / name / "window.json")
        runs[name] = {"period": period, "power": table, "cycles": cycles, "requests": requests}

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

    def energy(name, row):
        return (runs[name]["power"][row]["total"] * full * period
                - runs[f"{name}_half"]["power"][row]["total"] * half * period)

    print(f"{'mW':<12}{'idle':>10}{'load':>10}{'added':>10}")
    added = {}
    for row in ROWS:
        idle = energy("idle", row) / time
        load = energy("load", row) / time
        added[row] = load - idle
        print(f"{row:<12}{idle * 1e3:>10.2f}{load * 1e3:>10.2f}{added[row] * 1e3:>10.2f}")
    if added["total"] <= 0:
        fail(f"the loaded half draws {added['total'] * 1e3:.2f} mW more than the idle one")

    leakage = runs["idle"]["power"]["total"]["leakage"]
    print()
    print(f"cycles              {half} to {full}, at {period * 1e12:.0f} ps "
          f"(short run {runs['load_short']['cycles']} cycles)")
    print(f"requests completed  {requests}")
    print(f"idle power          {energy('idle', 'total') / time * 1e3:.2f} mW "
          f"(leakage {leakage * 1e3:.2f} mW)")
    for row in ("registers", "others"):
        print(f"energy per request  {added[row] * time / requests * 1e12:.1f} pJ ({row})")
    print(f"energy per request  {added['total'] * time / requests * 1e12:.1f} pJ")


if __name__ == "__main__":
    main()

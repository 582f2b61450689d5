#!/usr/bin/env python3
# =============================================================================
# gating.py  Check that each clock-enable fault trips its hold assertion
# =============================================================================
"""Run the rows of gating.tsv, each on its own copy of the tree.

A row is caught only when its target fails and the simulator reports a failed
assertion whose scope ends in the row's label. Every other outcome fails the
check: a target that passes, a failure from other checks only, old text that
is not on exactly one line, a copy that does not build, a run that did not
finish and a time-out.
"""

import argparse
import os
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import run  # noqa: E402

sys.path.insert(0, str(run.ROOT / "tools"))
import sim_log  # noqa: E402

TABLE = HERE / "gating.tsv"
WAIVED = TABLE.parent / "gating_waived.txt"
COLUMNS = ["id", "unit", "file", "old", "new", "target", "label"]

# A broken enable can fail an assertion every cycle, so each run ends at this
# many errors to keep its log small
ERROR_LIMIT = 100


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"gating: {TABLE.name} must start with the columns {' '.join(COLUMNS)}")
    rows = []
    for line in lines[1:]:
        if not line.strip():
            continue
        fields = line.split("\t")
        row = dict(zip(COLUMNS, fields))
        if len(fields) != len(COLUMNS) or not all(row[key] for key in COLUMNS if key != "new"):
            raise SystemExit(f"gating: row without all {len(COLUMNS)} fields: {line}")
        rows.append(row)
    return rows


def matches(text, old):
    return old in (text.strip(), text.split("//")[0].strip())


def find_once(lines, row):
    hits = [index for index, text in enumerate(lines) if matches(text, row["old"])]
    return hits[0] if len(hits) == 1 else None


def count_hits(row):
    path = run.ROOT / row["file"]
    if not path.is_file():
        return 0
    return sum(matches(text, row["old"]) for text in path.read_text().split("\n"))


def failures(work):
    """Largest error count of one log, and every failed assertion in the logs."""
    logs = sorted((work / "build").rglob("*.log")) + [work / "gating.log"]
    most = 0
    found = []
    for log in logs:
        if log.is_file():
            errors, seen = sim_log.read_log(log)
            most = max(most, errors)
            found += seen
    return most, found


def run_one(row, limit):
    hits = count_hits(row)
    if hits != 1:
        return row, "no-apply", f"old text found on {hits} lines of {row['file']}, not one"
    work = run.ROOT / "build" / "gating" / row["id"]
    if not run.apply_row(row, work, find_once):
        return row, "no-apply", "old text not found in the copy"

    error = run.build_error(work)
    if error is not None:
        return row, "no-build", error

    # A top-level module ends at its first failed test. When that test did not
    # trip the row's assertion, the whole module runs again, because a later
    # test may be the one that trips it
    verdict = judge(row, work, limit, early=True)
    if verdict[1] == "other" and run.stops_early(row["target"]):
        row, verdict, note = judge(row, work, limit, early=False)
        return row, verdict, f"whole module run again: {note}"
    return verdict


def judge(row, work, limit, early):
    env = dict(os.environ, SIM_ERROR_LIMIT=str(ERROR_LIMIT))
    status, log = run.run_test(work, row["target"], "gating.log", env=env, limit=limit,
                               early=early)
    if status is None:
        return row, "time-out", f"target ran past {limit} s of wall-clock time"
    if status == 0:
        return row, "not caught", f"{row['target']} passed"

    most, found = failures(work)
    if run.unfinished(log) and most < ERROR_LIMIT:
        return row, "no-result", "simulation did not finish"
    for location, scope, message in found:
        if scope.rsplit(".", 1)[-1] == row["label"]:
            return row, "caught", f"{location} {scope}: {message}"
    labels = sorted({scope.rsplit(".", 1)[-1] for _, scope, _ in found})
    if labels:
        return row, "other", "failed assertions " + " ".join(labels[:6])
    last = [line.strip() for line in log.splitlines() if line.strip()][-3:]
    return row, "other", "no failed assertion; " + " | ".join(last)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=run.CPUS)
    parser.add_argument("--ids", nargs="*", default=None, help="only these row IDs")
    parser.add_argument("--time-limit", type=int, default=run.TIME_LIMIT,
                        help="wall-clock seconds a target may run")
    args = parser.parse_args()

    rows = read_rows()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("gating: no rows selected")
        return 1

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.time_limit), rows))

    # A waived row is a dropped term that another term of the same enable
    # always covers, with the argument in the waiver file
    waived = run.listed(WAIVED)
    caught = 0
    excused = 0
    stale = []
    for row, verdict, note in sorted(results, key=lambda item: item[0]["id"]):
        name = f"{row['id']} {row['unit']} {row['file']} {row['label']}"
        if verdict == "caught":
            caught += 1
            print(f"CAUGHT    {name} by {row['target']}: {note}")
            if row["id"] in waived:
                stale.append(row["id"])
        elif verdict == "not caught" and row["id"] in waived:
            excused += 1
            print(f"WAIVED    {name}: {waived[row['id']]}")
        elif verdict == "not caught":
            print(f"MISSED    {name}: {note}")
        elif verdict == "other":
            print(f"OTHER     {name}: {row['target']} failed without the label ({note.strip()[:300]})")
        else:
            print(f"NOT RUN   {name}: {verdict} {note.strip()[:300]}")

    print(f"gating: {caught} of {len(results)} caught by their hold assertion, {excused} waived")
    unknown = sorted(set(waived) - {row["id"] for row in read_rows()})
    if unknown:
        print(f"gating: waivers name rows that are not in the table: {' '.join(unknown)}")
    if stale:
        print(f"gating: waived rows that are caught: {' '.join(stale)}")
    if len(waived) > run.MAX_WAIVED:
        print(f"gating: {len(waived)} rows waived, at most {run.MAX_WAIVED} allowed")
    if unknown or stale or len(waived) > run.MAX_WAIVED:
        return 1
    return 0 if caught + excused == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# =============================================================================
# run_formal.py  Runs the formal proofs, one line per property
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import signal
import shutil
import subprocess
import sys
import time
from pathlib import Path


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line.strip())
    return sections


def read_units(path):
    units = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^#\s*unit\s+(\w+)\s+(\w+)\s*$", line)
        if match:
            units[match.group(1)] = match.group(2)
    return units


def read_timeouts(path):
    # A long proof names its own time limit, as in "# timeout credits 1800"
    timeouts = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^#\s*timeout\s+(\w+)\s+(\d+)\s*$", line)
        if match:
            timeouts[match.group(1)] = int(match.group(2))
    return timeouts


def task_options(lines, task):
    # A line may start with the task it applies to, as in "name: depth 8"
    options = {}
    for line in lines:
        match = re.match(r"^(\w+):\s+(.*)$", line)
        if match:
            if match.group(1) != task:
                continue
            line = match.group(2)
        key, value = line.split(None, 1)
        options[key] = value
    return options


def list_proofs(sby_files, timeout):
    proofs = []
    for sby in sby_files:
        sections = read_sections(sby)
        units = read_units(sby)
        timeouts = read_timeouts(sby)
        tasks = sections.get("tasks", [])
        if not tasks:
            raise SystemExit(f"{sby}: no [tasks] section")
        for task in timeouts:
            if task not in tasks:
                raise SystemExit(f"{sby}: time limit for {task}, which is no task")
        for task in tasks:
            if task not in units:
                raise SystemExit(f"{sby}: task {task} names no unit")
            options = task_options(sections.get("options", []), task)
            proofs.append({
                "sby": sby,
                "task": task,
                "unit": units[task],
                "mode": options.get("mode", ""),
                "depth": options.get("depth", "20"),
                "timeout": max(timeout, timeouts.get(task, 0)),
            })
    return proofs


def run_proof(proof, out_dir):
    work = out_dir / f"{proof['sby'].stem}_{proof['task']}"
    if work.exists():
        shutil.rmtree(work)
    start = time.monotonic()
    # Each run has its own process group, so a time-out also ends the solvers
    run = subprocess.Popen(
        ["sby", "-f", str(proof["sby"]), proof["task"], "-d", str(work)],
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = run.communicate(timeout=proof["timeout"])
        returncode = run.returncode
    except subprocess.TimeoutExpired:
        os.killpg(run.pid, signal.SIGKILL)
        log, _ = run.communicate()
        returncode = None
    elapsed = time.monotonic() - start
    (out_dir / f"{work.name}.log").write_text(log)

    # Only a run that ends in PASS, with its status file and exit code
    # agreeing, counts as proved
    engine = "-"
    for line in log.splitlines():
        match = re.search(r"summary: engine_\d+ \((.+?)\) returned", line)
        if match:
            engine = match.group(1)
            break
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if returncode is None:
        result = "TIMEOUT"
    elif status == "PASS" and returncode == 0 and "DONE (PASS" in log:
        result = "PASS"
    elif status in ("FAIL", "UNKNOWN"):
        result = status
    else:
        result = "ERROR"

    if result == "PASS":
        depth = "unbounded" if proof["mode"] == "prove" else f"bounded {proof['depth']}"
    else:
        depth = "-"
    return dict(proof, engine=engine, result=result, depth=depth, time=elapsed)


def main():
    parser = argparse.ArgumentParser(description="Run the formal proofs of dv/formal")
    parser.add_argument("sby", nargs="+", type=Path)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=420,
                        help="time limit of a proof that names none longer")
    parser.add_argument("--out", type=Path, default=Path("build/formal"))
    parser.add_argument("--table", type=Path)
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found on PATH")
        return 1

    args.out.mkdir(parents=True, exist_ok=True)
    proofs = list_proofs(args.sby, args.timeout)

    # The proofs with the longest limits start first, so they do not end the run alone
    order = sorted(range(len(proofs)), key=lambda i: -proofs[i]["timeout"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {i: pool.submit(run_proof, proofs[i], args.out) for i in order}
        results = [futures[i].result() for i in range(len(proofs))]

    header = ("Unit", "Property", "Engine", "Result", "Depth", "Time (s)")
    rows = [(r["unit"], r["task"], r["engine"], r["result"], r["depth"], f"{r['time']:.1f}")
            for r in results]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip(), flush=True)

    failed = [r for r in results if r["result"] != "PASS"]
    print(f"formal: {len(results) - len(failed)} of {len(results)} properties passed", flush=True)

    if args.table:
        rule = "  ".join("=" * width for width in widths)
        banner = ".. " + "=" * 76
        lines = [banner, ".. results.rst  Formal proof results, written by run_formal.py", banner, "",
                 "Formal proof results", "====================", "",
                 "The table below was written by ``make formal``. Times are wall-clock",
                 "seconds with the proofs run in parallel.", "", rule,
                 "  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip(),
                 rule]
        lines += ["  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
                  for row in rows]
        lines.append(rule)
        args.table.write_text("\n".join(lines) + "\n")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

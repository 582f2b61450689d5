#!/usr/bin/env python3
# =============================================================================
# run.py  Apply each listed mutant to a copy and run its test
# =============================================================================
"""Run every mutant of the table, or those of the named units or IDs.

Each mutant is applied to its own copy of the tree. A mutant is killed when its
test fails (an assertion, a check or the testbench's cycle watchdog). A copy
that does not build, or a simulator crash, is not a kill.
"""

import argparse
import difflib
import hashlib
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
WAIVED = HERE / "waived.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
TIME_LIMIT = 1800
MAX_WAIVED = 2
# Cores this process may run on, which can be fewer than the machine has
CPUS = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else (os.cpu_count() or 2)


def code(text):
    """A source line without its comment or indentation, as the table holds it."""
    return text.split("//")[0].strip()


def table_row(keys, line):
    """One row of the table as a dict; a row of another width stops the run."""
    fields = line.split("\t")
    if len(fields) != len(keys):
        raise SystemExit(f"{TABLE.name}: row {fields[0]} has {len(fields)} fields, "
                         f"the header {len(keys)}")
    return dict(zip(keys, fields))


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = lines[0].split("\t")
    return [table_row(keys, line) for line in lines[1:] if line.strip()]


def listed(path):
    if not path.exists():
        return {}
    out = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            out[name] = reason.strip()
    return out


def table_history():
    """Rows of the table at each commit that changed it, oldest first."""
    commits = subprocess.run(["git", "log", "--reverse", "--topo-order", "--format=%H", "--",
                              str(TABLE.relative_to(ROOT))],
                             cwd=ROOT, capture_output=True, text=True).stdout.split()
    history = []
    for commit in commits:
        text = subprocess.run(["git", "show", f"{commit}:{TABLE.relative_to(ROOT)}"], cwd=ROOT,
                              capture_output=True, text=True).stdout
        lines = [line for line in text.splitlines() if line.strip() and not line.startswith("#")]
        if not lines:
            continue
        keys = lines[0].split("\t")
        history.append((commit, {fields[0]: dict(zip(keys, fields))
                                 for fields in (line.split("\t") for line in lines[1:])}))
    return history


HISTORY = None
PLACE = ("file", "line", "old", "new")


def show(commit, name):
    shown = subprocess.run(["git", "show", f"{commit}:{name}"], cwd=ROOT,
                           capture_output=True, text=True)
    return shown.stdout.split("\n") if shown.returncode == 0 else None


def drawn_version(row):
    """The file as it was in the first commit giving the row its present place.

    A row's line number refers to the file of the commit, on whichever branch,
    that wrote its file, line and fault. None when the row is not yet
    committed, an empty list when no commit holds the drawn text at that line,
    so the row cannot be followed and counts as gone.
    """
    global HISTORY
    if HISTORY is None:
        HISTORY = table_history()
    committed = False
    for commit, rows in HISTORY:
        old = rows.get(row["id"])
        if old is None or any(old.get(key) != row[key] for key in PLACE):
            continue
        committed = True
        lines = show(commit, row["file"])
        want = int(row["line"]) - 1
        if lines and want < len(lines) and code(lines[want]) == row["old"]:
            return lines
    return [] if committed else None


def followed(lines, row):
    """Line index now holding the drawn line, followed through later edits."""
    want = int(row["line"]) - 1
    old_lines = drawn_version(row)
    if old_lines is not None:
        matcher = difflib.SequenceMatcher(None, old_lines, lines, autojunk=False)
        for tag, a0, a1, b0, _ in matcher.get_opcodes():
            if tag == "equal" and a0 <= want < a1:
                index = b0 + (want - a0)
                if code(lines[index]) == row["old"]:
                    return index
        return None
    # Not yet committed: the nearest line holding the drawn text
    hits = [i for i, text in enumerate(lines) if code(text) == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i - want))


def neighbourhood(lines, index):
    """Digest of a line and the three lines either side, without comments or indentation."""
    part = [code(text) for text in lines[max(0, index - 3):index + 4]]
    return hashlib.sha1("\n".join(part).encode()).hexdigest()[:10]


def placed(lines, index):
    """The 'now' and 'near' columns of a row found at index, or '-' for a row whose line is gone."""
    if index is None:
        return "-", "-"
    return str(index + 1), neighbourhood(lines, index)


def locate(lines, row):
    """Line index of the row in the present tree, or None.

    A row is applied at its present line (column 'now') when that line holds
    the drawn text and its neighbourhood is the recorded one (column 'near'),
    so a clone without history applies every row where a clone with it would.
    Only a table without these columns is followed through the history here.
    """
    if "now" not in row:
        return followed(lines, row)
    if row["now"] == "-":
        return None
    # The recorded line must be the only one holding the text and neighbourhood,
    # so that a copied block cannot take the row
    index = int(row["now"]) - 1
    hits = [i for i, text in enumerate(lines)
            if code(text) == row["old"] and neighbourhood(lines, i) == row["near"]]
    return index if hits == [index] else None


def has_history():
    """True when the clone holds the whole history, so rows can be followed from their draw."""
    shallow = subprocess.run(["git", "rev-parse", "--is-shallow-repository"], cwd=ROOT,
                             capture_output=True, text=True)
    return shallow.returncode == 0 and shallow.stdout.strip() == "false"


def table_problems(rows):
    """Rows whose recorded present line is not their drawn line followed through the history."""
    problems = {}
    for row in rows:
        path = ROOT / row["file"]
        if not path.is_file():
            problems[row["id"]] = f"{row['id']}: {row['file']} is not in the tree"
            continue
        lines = path.read_text().split("\n")
        index = followed(lines, row)
        if placed(lines, index) != (row["now"], row["near"]):
            now = "gone" if index is None else f"line {index + 1}"
            problems[row["id"]] = (f"{row['id']}: the table records line {row['now']} "
                                   f"(near {row['near']}) but its drawn line followed "
                                   f"through the history is {now}")
    return problems


def follow_table():
    """Rewrite the 'now' and 'near' columns from the history; the other columns stay.

    Every row whose columns change is printed, so that the moves can be read
    before they are committed.
    """
    text = TABLE.read_text().splitlines()
    keys = next(line for line in text if not line.startswith("#")).split("\t")
    out = []
    for line in text:
        fields = line.split("\t")
        if line.startswith("#") or fields == keys or not line.strip():
            out.append(line)
            continue
        row = table_row(keys, line)
        lines = (ROOT / row["file"]).read_text().split("\n")
        was = (row["now"], row["near"])
        row["now"], row["near"] = placed(lines, followed(lines, row))
        if (row["now"], row["near"]) != was:
            print(f"{row['id']} {row['file']}: line {was[0]} ({was[1]}) "
                  f"now {row['now']} ({row['near']})")
        out.append("\t".join(row[key] for key in keys))
    TABLE.write_text("\n".join(out) + "\n")


def make_copy(work):
    if work.exists():
        shutil.rmtree(work)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        if name.startswith("build/"):
            continue
        source = ROOT / name
        if source.is_file():
            target = work / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def command_for(test):
    if test.startswith("test_"):
        return ["make", "-s", "test-top", f"TESTS={test.split('.')[0]}"]
    return ["make", "-s", test, "SF_SEEDS=1", "POCQ_SEEDS=1"]


def stops_early(test):
    """True when a run of test ends its module at the first failed test.

    Only a top-level module is stopped early, and only when none of its tests
    is a known failure, because a known failure would otherwise end the module
    and fail every test after it.
    """
    if not test.startswith("test_"):
        return False
    module = test.split(".")[0]
    return not any(name.split(".")[0] == module for name in listed(KNOWN))


def apply_row(row, work, find):
    """Copy the tree to work and change the line that find picks; False if none."""
    make_copy(work)
    path = work / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().split("\n")
    index = find(lines, row)
    if index is None:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return True


def build_error(work):
    """Compiler output if the changed copy does not compile, else None."""
    build = subprocess.run(["make", "-s", "lint-quick"], cwd=work, capture_output=True, text=True)
    if build.returncode == 0:
        return None
    return build.stdout[-400:] + build.stderr[-400:]


def run_test(work, test, log_name, env=None, limit=TIME_LIMIT, early=True):
    """Exit status and output of the test in the copy; status None on a time-out."""
    # Any failed test already fails the module, so a module that stops at its
    # first failed test ends with the same verdict, sooner
    env = dict(env or os.environ)
    env.pop("COCOTB_MAX_FAILURES", None)
    if early and stops_early(test):
        env["COCOTB_MAX_FAILURES"] = "1"

    # The test runs in a session of its own, so a time-out also stops the
    # simulators that make started
    process = subprocess.Popen(command_for(test), cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True,
                               env=env, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    (work / log_name).write_text(log)
    return process.returncode, log


def unfinished(log):
    """A cocotb run that left no results file without the watchdog firing."""
    return "no results file" in log and "watchdog" not in log


def is_proof(row):
    return row["test"].split()[0] == "equivalent"


def run_one(row, problems=()):
    """Row, verdict, note and the seconds the row took."""
    start = time.monotonic()
    if row["id"] in problems:
        return row, "off its line", "recorded line differs from the history", 0.0
    try:
        verdict, note = judge(row)
    except Exception as error:  # noqa: BLE001 - one row's fault must not lose the counts
        verdict, note = "runner error", f"{type(error).__name__}: {error}"
    return row, verdict, note, time.monotonic() - start


def judge(row):
    if is_proof(row):
        import prove
        proved = prove.prove(row, jobs=max(1, CPUS // 2))
        return ("proved", "") if proved else ("not proved", "")
    work = ROOT / "build" / "mutants" / row["id"]
    if not apply_row(row, work, locate):
        return "gone", "drawn text and neighbourhood not at the recorded line"

    # A mutant that does not compile is no kill
    error = build_error(work)
    if error is not None:
        return "no-build", error

    status, log = run_test(work, row["test"], "mutant.log")
    if status is None:
        return "time-out", f"test ran past {TIME_LIMIT} s of wall-clock time"
    if status == 0:
        return "survived", ""
    if unfinished(log):
        return "no-result", "simulation did not finish"
    return "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--jobs", type=int, default=CPUS)
    parser.add_argument("--ids", nargs="*", default=None, help="only these mutant IDs")
    parser.add_argument("--test", default=None, help="run this test instead of the listed one")
    parser.add_argument("--follow", action="store_true",
                        help="write each row's present line and neighbourhood from the history")
    args = parser.parse_args()

    history = has_history()
    if args.follow:
        if not history:
            print("--follow needs the whole history, and this clone has only part of it")
            return 1
        follow_table()
        print(f"present lines of {len(read_rows())} rows written from the history")
        return 0

    waived = listed(WAIVED)
    table = read_rows()
    rows = table
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in table if row["id"] in args.ids]
        unknown_ids = sorted(set(args.ids) - {row["id"] for row in rows})
        if unknown_ids:
            print(f"not in the table: {' '.join(unknown_ids)}")
            return 1
    if args.test:
        for row in rows:
            row["test"] = args.test
    if not rows:
        print("no mutants selected")
        return 1

    # Each row's recorded present line must be its drawn line followed
    # through the history; a clone without the history applies the rows at
    # their recorded lines and checks only the text and neighbourhood there
    if history:
        problems = table_problems(rows)
        for problem in problems.values():
            print(f"TABLE     {problem}")
        print(f"table: recorded lines of {len(rows)} rows checked against the history, "
              f"{len(problems)} differ and are not run "
              f"(python3 dv/mutants/run.py --follow rewrites them)")
    else:
        problems = {}
        print("table: this clone has no whole history, so the recorded present lines "
              "were not checked against the drawn lines; each row is applied at its recorded "
              "line only if that line holds its drawn text and recorded neighbourhood")

    # Proofs are the longest rows: they start first, so that none is left
    # running alone at the end
    order = sorted(rows, key=lambda row: not is_proof(row))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, problems), order))

    killed = survived = broken = proved = excused = 0
    failing = []
    for row, verdict, note, seconds in sorted(results, key=lambda item: item[0]["id"]):
        label = (f"{row['id']} {row['unit']} {row['file']}:{row['now']} {row['operator']} "
                 f"[{seconds:.0f} s]")
        if verdict not in ("killed", "proved") and not (verdict == "survived"
                                                         and row["id"] in waived):
            failing.append(f"{row['id']} {verdict}")
        if verdict == "killed":
            killed += 1
            print(f"KILLED    {label} by {row['test']}")
        elif verdict == "proved":
            import prove
            proved += 1
            print(f"PROVED    {label} equivalent to the design {prove.claim(row['test'])}")
        elif verdict == "not proved":
            survived += 1
            print(f"SURVIVED  {label}: equivalence not proved")
        elif verdict == "survived" and row["id"] in waived:
            excused += 1
            print(f"WAIVED    {label}: {waived[row['id']]}")
        elif verdict == "survived":
            survived += 1
            print(f"SURVIVED  {label} under {row['test']}")
        else:
            broken += 1
            print(f"NOT RUN   {label}: {verdict} {note.strip()[:200]}")

    print(f"mutants: {len(results)} run, {killed} killed, {proved} proved equivalent, "
          f"{excused} waived, {survived} survived, {broken} not run")
    if failing:
        print(f"rows neither killed, proved nor waived: {', '.join(failing)}")
    unknown = sorted(set(waived) - {row["id"] for row in table})
    if unknown:
        print(f"waivers name rows that are not in the table: {' '.join(unknown)}")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    if len(waived) > MAX_WAIVED or unknown or problems:
        return 1
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

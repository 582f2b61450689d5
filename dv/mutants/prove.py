#!/usr/bin/env python3
# =============================================================================
# prove.py  Equivalence proof of a surviving mutant against the design
# =============================================================================
"""Prove with eqy that a mutant leaves its module's behaviour unchanged.

The module holding the mutated line (one module per file) is read twice, once
as drawn in the design and once with the mutant applied, and eqy compares the
two partition by partition.
"""

import argparse
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402

FILE_LIST = run.ROOT / "rtl" / "kh_hnf.f"


def macro_stubs():
    """Port-only copies of the RAM macro models, marked as black boxes."""
    text = []
    for path in sorted((run.ROOT / "syn" / "models").glob("*.sv")):
        body = path.read_text()
        start = body.index("module ")
        header = body[start:body.index(");", start) + 2]
        text.append(f"(* blackbox *)\n{header}\nendmodule\n")
    return "\n".join(text)


def settings(test):
    """Top, defines and parameters given after 'equivalent' in a row's test column.

    For example 'equivalent top=kh_ram_sp define=KH_RAM_MACROS param=DEPTH=512'.
    """
    top, defines, params = None, [], []
    for word in test.split()[1:]:
        key, _, value = word.partition("=")
        if key == "top":
            top = value
        elif key == "define":
            defines.append(value)
        elif key == "param":
            params.append(value)
        else:
            raise ValueError(f"unknown proof setting {word!r}")
    return top, defines, params


def prove(row, jobs, top=None, defines=()):
    work = run.ROOT / "build" / "proofs" / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    row_top, row_defines, params = settings(row["test"])
    top = top or row_top
    defines = list(defines) + row_defines
    sources = [line.strip() for line in FILE_LIST.read_text().splitlines()
               if line.strip() and not line.strip().startswith("#")]
    lines = (run.ROOT / row["file"]).read_text().split("\n")
    index = run.locate(lines, row)
    if index is None:
        print(f"{row['id']}: drawn line not found")
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    mutated = work / Path(row["file"]).name
    mutated.write_text("\n".join(lines))

    top = top or Path(row["file"]).stem
    flags = " ".join(["-DSYNTHESIS", "--unroll-limit=200000"]
                     + [f"-D{name}" for name in defines]
                     + [f"-G {value}" for value in params])
    gold = " ".join(str(run.ROOT / name) for name in sources)
    if "KH_RAM_MACROS" in defines:
        # The RAM macros stay black boxes, compared at their pins
        stubs = work / "macro_stubs.sv"
        stubs.write_text(macro_stubs())
        gold = f"{stubs} {gold}"
    gate = " ".join(str(mutated) if name == row["file"] else str(run.ROOT / name) for name in sources)
    if "KH_RAM_MACROS" in defines:
        gate = f"{stubs} {gate}"
    config = work / "proof.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang {flags} {gold} --top {top}\n"
        f"prep -top {top}\n\n"
        "[gate]\n"
        f"read_slang {flags} {gate} --top {top}\n"
        f"prep -top {top}\n\n"
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n")
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-j", str(jobs), "-d", "run"], cwd=work,
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    (work / "proof.log").write_text(log)
    passed = result.returncode == 0 and "DONE (PASS" in log
    print(f"{row['id']}: {'proved equivalent' if passed else 'not proved'} ({top})")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant IDs; default every row whose test is 'equivalent'")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--top", default=None, help="module compared, when not the mutated file's own")
    parser.add_argument("--define", action="append", default=[], help="build define, for example KH_CFG_REDUCED")
    args = parser.parse_args()
    rows = {row["id"]: row for row in run.read_rows()}
    wanted = args.ids or [key for key, row in rows.items() if row["test"].split()[0] == "equivalent"]
    if not wanted:
        print("no mutant to prove")
        return 1
    results = [prove(rows[key], args.jobs, args.top, args.define) for key in wanted]
    print(f"proofs: {sum(results)} proved, {len(results) - sum(results)} not proved")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())

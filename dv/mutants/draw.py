#!/usr/bin/env python3
# =============================================================================
# draw.py  Draw one-line RTL faults for mutation testing
# =============================================================================
"""Append newly drawn mutants to mutants.tsv; rows already drawn are kept.

Candidate lines of each unit are shuffled by shuf with a fixed random source,
and each line takes the first operator of the fixed list that applies to it.
"""

import argparse
import random
import re
import subprocess
import tempfile
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tfrom"
NOTE = ("# Deliberate test bugs: each row is a one-line RTL fault that the runner applies "
        "to a copy of the tree, never to the design itself")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("fill-zero-to-one", r"'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|gnt|grant|req|ack|credit|busy|free|owner|"
    r"active|pending|done|full|empty|stall|replay|hit)\w*", re.IGNORECASE)


def candidates(path):
    lines = path.read_text().splitlines()
    in_check = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_check = True
        if in_check:
            if stripped.startswith("`endif"):
                in_check = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(localparam|parameter|input|output|typedef|import|module)\b", stripped):
            continue
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, code, count=1)
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                yield number, kind, name, code.rstrip(), new.rstrip()
                break


def shuffled(items, seed):
    # shuf reads its randomness from a fixed byte stream, so a draw repeats
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        text = "\n".join(str(i) for i in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=text,
                               capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name, for example kh_sf")
    parser.add_argument("--file", default=None, help="draw from this file of the unit alone")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that is expected to catch them")
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    text = TABLE.read_text().splitlines() if TABLE.exists() else [NOTE, HEADER]
    notes = [line for line in text if line.startswith("#")]
    rows = [line for line in text if not line.startswith("#")]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in rows[1:]), default=0)

    if args.file:
        files = [ROOT / args.file]
    else:
        files = sorted((ROOT / "rtl").glob(f"{args.unit}*.sv"))
    pool = []
    for path in files:
        rel = str(path.relative_to(ROOT))
        for number, kind, name, old, new in candidates(path):
            if (rel, str(number)) not in taken:
                pool.append((rel, number, kind, name, old, new))
    if not pool:
        print(f"no candidate lines for {args.unit}", file=sys.stderr)
        return 1

    drawn = {"control": [], "data": []}
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    for item in shuffled(pool, args.seed):
        kind = item[2]
        if len(drawn[kind]) < want[kind]:
            drawn[kind].append(item)
    # Top up from the other kind where one kind is short
    picked = drawn["control"] + drawn["data"]
    for item in shuffled(pool, args.seed + 1):
        if len(picked) >= args.count:
            break
        if item not in picked:
            picked.append(item)

    for rel, number, kind, name, old, new in picked:
        rows.append("\t".join([f"M{next_id:02d}", args.unit, rel, str(number), kind, name,
                               old.strip(), new.strip(), args.test, "-"]))
        next_id += 1
    TABLE.write_text("\n".join(notes + rows) + "\n")
    print(f"drew {len(picked)} mutants for {args.unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

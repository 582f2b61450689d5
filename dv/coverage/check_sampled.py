#!/usr/bin/env python3
# =============================================================================
# check_sampled.py  Past values of generate-loop nets in assertions
# =============================================================================
"""Fail when a concurrent assertion reads the past value of a net declared
inside a generate loop. Verilator takes that value from the first copy of the
loop, so the property checks another lane than the one it names."""

import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path

# Sampled-value functions whose result depends on an earlier clock tick
PAST_CALLS = {"$past", "$stable", "$rose", "$fell", "$changed"}

# Property operators whose left side is sampled before the right side
LATE_LEFT = {"NonOverlappedImplication", "NonOverlappedFollowedBy"}
CHECKED_LEFT = {"OverlappedImplication", "OverlappedFollowedBy"}


class CheckError(Exception):
    pass


def symbol_address(named_value):
    address, _, name = named_value["symbol"].partition(" ")
    return address, name


# -----------------------------------------------------------------------------
# Declarations
# -----------------------------------------------------------------------------

def loop_locals(node, in_loop=False, found=None):
    """Addresses of every variable and net declared inside a generate loop."""
    if found is None:
        found = {}
    if isinstance(node, dict):
        kind = node.get("kind")
        if in_loop and kind in ("Variable", "Net") and "addr" in node:
            found[str(node["addr"])] = node.get("name", "")
        # A module placed in a loop has loop copies of its own only where it
        # holds a loop itself
        if kind in ("Instance", "InstanceBody"):
            inner = False
        else:
            inner = in_loop or kind == "GenerateBlockArray"
        for value in node.values():
            loop_locals(value, inner, found)
    elif isinstance(node, list):
        for value in node:
            loop_locals(value, in_loop, found)
    return found


# -----------------------------------------------------------------------------
# Assertions
# -----------------------------------------------------------------------------

def has_delay(node):
    """True when a property holds a cycle delay or a late operator."""
    if isinstance(node, dict):
        kind = node.get("kind")
        if kind == "SequenceConcat" or node.get("op") in LATE_LEFT:
            return True
        return any(has_delay(value) for value in node.values())
    if isinstance(node, list):
        return any(has_delay(value) for value in node)
    return False


def late_reads(node, late=False, reads=None):
    """Named values read at an earlier tick than the property's last check."""
    if reads is None:
        reads = []
    if isinstance(node, list):
        for value in node:
            late_reads(value, late, reads)
        return reads
    if not isinstance(node, dict):
        return reads

    kind = node.get("kind")
    if kind == "NamedValue" and late:
        reads.append(node)
        return reads
    if kind == "Call" and node.get("subroutine") in PAST_CALLS:
        late_reads(node.get("arguments", []), True, reads)
        return reads
    if kind == "Binary" and node.get("op") in LATE_LEFT | CHECKED_LEFT:
        left_late = late or node["op"] in LATE_LEFT or has_delay(node.get("right"))
        late_reads(node.get("left"), left_late, reads)
        late_reads(node.get("right"), late, reads)
        return reads
    if kind == "SequenceConcat":
        elements = node.get("elements", [])
        for index, element in enumerate(elements):
            late_reads(element, late or index < len(elements) - 1, reads)
        return reads
    for key, value in node.items():
        if key != "type":
            late_reads(value, late, reads)
    return reads


def assertions(node, found=None):
    if found is None:
        found = []
    if isinstance(node, dict):
        if node.get("kind") == "ConcurrentAssertion":
            found.append(node)
            return found
        for value in node.values():
            assertions(value, found)
    elif isinstance(node, list):
        for value in node:
            assertions(value, found)
    return found


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------

def read_tree(top, filelists, files, defines):
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / "ast.json"
        command = ["slang", "-q", "--top", top, "--ast-json", str(out), "--ast-json-source-info"]
        for filelist in filelists:
            command += ["-f", filelist]
        command += [f"-D{name}" for name in defines] + files
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode != 0 or not out.exists():
            raise CheckError(f"slang failed:\n{result.stderr[-2000:]}")
        return json.loads(out.read_text())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("-f", dest="filelists", action="append", default=[])
    parser.add_argument("-D", dest="defines", action="append", default=[])
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()

    try:
        tree = read_tree(args.top, args.filelists, args.files, args.defines)
    except (CheckError, json.JSONDecodeError) as err:
        print(f"ERROR {err}")
        return 1

    local = loop_locals(tree)
    problems = set()
    checked = 0
    for assertion in assertions(tree):
        checked += 1
        for read in late_reads(assertion.get("propertySpec")):
            address, name = symbol_address(read)
            if address in local:
                where = f"{read.get('source_file_start', '?')}:{read.get('source_line_start', '?')}"
                problems.add(f"{where}: past value of '{name}', declared in a generate loop")

    for problem in sorted(problems):
        print(f"ERROR {problem}")
    print(f"{args.top}: {checked} assertions, {len(problems)} past reads of loop nets")
    if checked == 0:
        print("ERROR no concurrent assertion found")
        return 1
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

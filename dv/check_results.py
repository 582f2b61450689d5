#!/usr/bin/env python3
# =============================================================================
# check_results.py  Verdict over cocotb result files
# =============================================================================
"""Fail on any failed, errored or missing test, except listed known issues."""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def read_assertions(path):
    """Tests charged with a simulator-reported assertion failure or error."""
    charged = {}
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, message = line.partition("\t")
            charged.setdefault(name, message)
    return charged


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default=None)
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()
    known = read_known(args.known)

    passed = failed = known_failed = 0
    problems = []
    for result in args.results:
        path = Path(result)
        module = path.parent.name
        if not path.exists():
            failed += 1
            problems.append(f"{module}: no results file (simulation did not finish)")
            continue
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError as err:
            failed += 1
            problems.append(f"{module}: unreadable results file ({err})")
            continue
        cases = list(root.iter("testcase"))
        if not cases:
            failed += 1
            problems.append(f"{module}: ran no test")
        charged = read_assertions(path.parent / "assertions.tsv")
        for name, message in charged.items():
            if not name.startswith(f"{module}.") or name.endswith((".(start)", ".(run)")):
                if name in known:
                    known_failed += 1
                    print(f"KNOWN  {name}: {known[name]}")
                else:
                    failed += 1
                    problems.append(f"{name}: {message}")
        for case in cases:
            name = f"{module}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            if name in charged:
                bad = True
                print(f"ASSERT {name}: {charged[name]}")
            if case.find("skipped") is not None:
                failed += 1
                problems.append(f"{name}: skipped")
            elif bad and name in known:
                known_failed += 1
                print(f"KNOWN  {name}: {known[name]}")
            elif bad:
                failed += 1
                problems.append(f"{name}: failed")
            elif name in known:
                passed += 1
                print(f"PASS   {name} (listed as a known issue, now passes)")
            else:
                passed += 1
                print(f"PASS   {name}")

    for problem in problems:
        print(f"FAIL   {problem}")
    print(f"known issues: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

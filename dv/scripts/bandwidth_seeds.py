#!/usr/bin/env python3
# =============================================================================
# bandwidth_seeds.py  Read bandwidth figures of the seed runs
# =============================================================================
"""Print each seed's read bandwidth and the lowest; fail below the target."""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

FIGURE = re.compile(r"^read_bandwidth_fraction=([0-9.]+)$", re.MULTILINE)
DIGEST = re.compile(r"^read_stimulus_digest=([0-9a-f]+)$", re.MULTILINE)


def read_run(folder):
    """Figure, stimulus digest and a problem text (None when the run is usable)."""
    log = folder / "sim.log"
    results = folder / "results.xml"
    if not log.exists():
        return None, None, "no simulator log"
    text = log.read_text(errors="replace")
    figures = FIGURE.findall(text)
    digests = DIGEST.findall(text)
    if len(figures) != 1:
        return None, None, f"{len(figures)} bandwidth figures in the log, expected 1"
    if len(digests) != 1:
        return None, None, f"{len(digests)} stimulus digests in the log, expected 1"
    if not results.exists():
        return float(figures[0]), digests[0], "no results file"
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError as err:
        return float(figures[0]), digests[0], f"unreadable results file ({err})"
    if not cases:
        return float(figures[0]), digests[0], "results file holds no test"
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if failed:
        return float(figures[0]), digests[0], f"test failed ({', '.join(failed)})"
    return float(figures[0]), digests[0], None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()

    ok = True
    figures = []
    digests = {}
    for name in args.folders:
        folder = Path(name)
        figure, digest, problem = read_run(folder)
        if figure is None:
            print(f"{folder.name}: no result ({problem})")
            ok = False
            continue
        figures.append(figure)
        digests.setdefault(digest, []).append(folder.name)
        verdict = "below target" if figure < args.target else "met"
        note = f", {problem}" if problem else ""
        print(f"{folder.name}: read_bandwidth_fraction={figure:.3f} {verdict}{note}")
        if figure < args.target or problem:
            ok = False

    # Two seeds that draw the same read addresses would measure the same traffic twice
    for digest, names in digests.items():
        if len(names) > 1:
            print(f"seeds {', '.join(names)} drew the same read stimulus ({digest})")
            ok = False

    if figures:
        print(f"lowest read_bandwidth_fraction={min(figures):.3f} over {len(figures)} of "
              f"{len(args.folders)} seeds, target {args.target}")
    print("bandwidth-seeds: " + ("PASS" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

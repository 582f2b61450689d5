#!/usr/bin/env python3
# =============================================================================
# sim_log.py  Failed assertions in a simulator log
# =============================================================================
"""Lists the errors that the simulator reports with a scope, one line each as
location, scope and message. Exits 1 on a file it cannot read."""

import re
import sys

ERROR_RE = re.compile(r"^ERROR: (\S+:\d+): (.*)$")
SCOPE_RE = re.compile(r"^\s+Time: \d+\s+Scope: (\S+)\s*$")


def read_log(path):
    """Error count and (location, scope, message) of every error with a scope."""
    errors = 0
    found = []
    pending = None
    with open(path, encoding="utf-8", errors="replace") as log:
        for line in log:
            scope = SCOPE_RE.match(line)
            if pending and scope:
                found.append((pending[0], scope.group(1), pending[1]))
            pending = None
            if error := ERROR_RE.match(line):
                errors += 1
                pending = error.groups()
    return errors, found


def main():
    if len(sys.argv) < 2:
        print("usage: sim_log.py LOG...", file=sys.stderr)
        return 1
    for path in sys.argv[1:]:
        try:
            _, found = read_log(path)
        except OSError as error:
            print(f"sim_log: cannot read {path}: {error}", file=sys.stderr)
            return 1
        for location, scope, message in found:
            print(f"{location}\t{scope}\t{message}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

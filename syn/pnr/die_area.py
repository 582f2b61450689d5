#!/usr/bin/env python3
# =============================================================================
# die_area.py  Die size of a block with many ports
# =============================================================================
"""Print the floorplan settings of a block: its utilization, or DIE_AREA and
CORE_AREA where its ports need more edge than the utilization gives."""

import argparse
import math
import re
import sys

# Pin places per micron of die edge on the two pin layers, with a margin
PINS_PER_UM = 8.0
CORE_MARGIN = 2.0

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(.+?);")


def count_pins(netlist):
    pins = 0
    with open(netlist) as handle:
        for line in handle:
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if not match:
                continue
            width = 1
            if match.group(2) is not None:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1
            pins += width * len(match.group(4).split(","))
    return pins


def read_area(report):
    with open(report) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and words[0] == "area":
                return float(words[1])
    raise SystemExit(f"{report}: no area line")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("area_report")
    parser.add_argument("utilization", type=float, help="core utilization in percent")
    args = parser.parse_args()

    pins = count_pins(args.netlist)
    if pins == 0:
        raise SystemExit(f"{args.netlist}: no ports found")
    core_side = math.sqrt(read_area(args.area_report) * 100.0 / args.utilization)
    die_side = core_side + 2 * CORE_MARGIN
    pin_side = pins / (4 * PINS_PER_UM)
    if pin_side <= die_side:
        print(f"CORE_UTILIZATION={args.utilization:g}")
        return 0
    side = math.ceil(pin_side)
    print(f"CORE_UTILIZATION= DIE_AREA='0 0 {side} {side}' "
          f"CORE_AREA='{CORE_MARGIN:g} {CORE_MARGIN:g} {side - CORE_MARGIN:g} {side - CORE_MARGIN:g}'")
    return 0


if __name__ == "__main__":
    sys.exit(main())

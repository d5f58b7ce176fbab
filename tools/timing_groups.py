#!/usr/bin/env python3
"""Group the failing endpoints of a gatesyn log by register, with their start points."""

import argparse
import re
import sys
from collections import defaultdict

ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?\d+\.\d+), from (\S+)$")
FIGURE = re.compile(r"(wns|tns|worst slack) (-?\d+\.\d+)$")
CELLS = re.compile(r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area (\d+\.\d+)")


def register(pin):
    """Name the register or port of a pin, without bits, cell suffix or pin."""
    name = re.sub(r"\$_.*$", "", pin)
    name = re.sub(r"/(CLK|D|QN?)$", "", name)
    name = name.replace("/", ".")
    return re.sub(r"(\[\d+\])+$", "", name)


def read_log(path):
    figures = {}
    cells = None
    failing = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.strip()
            match = FIGURE.fullmatch(line)
            if match:
                figures[match.group(1)] = float(match.group(2))
                continue
            match = CELLS.match(line)
            if match:
                cells = (int(match.group(1)), int(match.group(2)), float(match.group(3)))
                continue
            match = ENDPOINT.fullmatch(line)
            if match and float(match.group(2)) < 0:
                failing[match.group(1)] = (float(match.group(2)), match.group(3))
    return figures, cells, failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="synth.log of make synth")
    parser.add_argument("--title", default="", help="heading of the section written")
    args = parser.parse_args()

    figures, cells, failing = read_log(args.log)
    for key in ("wns", "tns", "worst slack"):
        if key not in figures:
            print(f"timing-groups: {args.log} has no '{key}' line", file=sys.stderr)
            return 1
    if cells is None:
        print(f"timing-groups: {args.log} has no FLOW-040 line with the cell count", file=sys.stderr)
        return 1
    if figures["wns"] < 0 and not failing:
        print(f"timing-groups: {args.log} misses the clock but lists no failing endpoint",
              file=sys.stderr)
        return 1

    # Group the endpoints by register, and their start points by register or port
    groups = defaultdict(lambda: {"count": 0, "worst": 0.0, "starts": defaultdict(list)})
    for endpoint, (slack, start) in failing.items():
        group = groups[register(endpoint)]
        group["count"] += 1
        group["worst"] = min(group["worst"], slack)
        group["starts"][register(start)].append(slack)

    if args.title:
        print(f"## {args.title}\n")
    print(f"Worst slack {figures['worst slack']:.1f} ps, total {figures['tns']:.1f} ps, "
          f"{cells[0]:,} cells ({cells[1]:,} registers), area {cells[2]:,.1f} um2, "
          f"{len(failing):,} failing endpoints.\n")
    if not failing:
        return 0
    if len(failing) >= 2000:
        print("The log lists only the 2,000 worst failing endpoints.\n")
    print("| Endpoint register | Endpoints | Worst (ps) | Start points (endpoints, worst ps) |")
    print("|---|---|---|---|")
    for name, group in sorted(groups.items(), key=lambda item: item[1]["worst"]):
        starts = sorted(group["starts"].items(), key=lambda item: min(item[1]))
        text = ", ".join(f"{start} ({len(slacks)}, {min(slacks):.1f})" for start, slacks in starts[:6])
        if len(starts) > 6:
            text += f", and {len(starts) - 6} more"
        print(f"| {name} | {group['count']} | {group['worst']:.1f} | {text} |")
    print()
    return 0


if __name__ == "__main__":
    sys.exit(main())

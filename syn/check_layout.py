#!/usr/bin/env python3
"""Check the layout's reports against the sign-off criteria."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SLACK_LINE = re.compile(
    r"corner (\S+) setup_ws (-?\d+\.\d+) setup_tns (-?\d+\.\d+) "
    r"hold_ws (-?\d+\.\d+) hold_tns (-?\d+\.\d+)$")
COUNT_LINE = re.compile(r"(\w+) (-?\d+(?:\.\d+)?)$")
DRC_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"srcs:.*$"),
    re.compile(r"congestion information:.*$"),
    re.compile(r"bbox = \(.*\) - \(.*\) on Layer \S+$"),
)


class ReportError(Exception):
    pass


def read_sections(path):
    """Split the sign-off report into its sections, stopping at the appended paths."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if current is None:
            match = re.fullmatch(r"section (\w+)", line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif sections and line:
                # The worst paths follow the last section and are for the reader
                break
            elif line:
                raise ReportError(f"{path}:{number}: unparsed line: {raw}")
        elif line == f"end {current}":
            current = None
        else:
            sections[current].append((number, line))
    if current is not None:
        raise ReportError(f"{path}: section {current} has no end")
    return sections


def need(sections, name, path):
    if name not in sections:
        raise ReportError(f"{path}: section {name} is missing")
    return sections[name]


def counts(lines, path, extra=None):
    values = {}
    for number, line in lines:
        if extra and extra.match(line):
            continue
        match = COUNT_LINE.fullmatch(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        values[match.group(1)] = float(match.group(2))
    return values


def count_drc(path):
    """Count the router's DRC violations, reading every line of its report."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    violations = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        if not any(pattern.fullmatch(line) for pattern in DRC_LINES):
            raise ReportError(f"{path}:{number}: unparsed line: {raw}")
        if line.startswith("violation type:"):
            violations += 1
    return violations


def main():
    if len(sys.argv) != 2:
        print("usage: syn/check_layout.py REPORTS_DIR", file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    signoff = reports / "6_zt_signoff.rpt"
    failures = []

    try:
        sections = read_sections(signoff)

        # Slack at each corner
        slack = {}
        for number, line in need(sections, "slack", signoff):
            match = SLACK_LINE.fullmatch(line)
            if not match:
                raise ReportError(f"{signoff}:{number}: unparsed line: {line}")
            slack[match.group(1)] = [float(value) for value in match.group(2, 3, 4, 5)]
        for corner in CORNERS:
            if corner not in slack:
                raise ReportError(f"{signoff}: corner {corner} is missing")
            setup_ws, setup_tns, hold_ws, hold_tns = slack[corner]
            print(f"check-layout: {corner} setup {setup_ws:.2f} ps (TNS {setup_tns:.2f}), "
                  f"hold {hold_ws:.2f} ps (TNS {hold_tns:.2f})")
            if setup_ws < 0:
                failures.append(f"negative setup slack at {corner}: {setup_ws:.2f} ps")
            if hold_ws < 0:
                failures.append(f"negative hold slack at {corner}: {hold_ws:.2f} ps")

        # Routing
        routing = counts(need(sections, "routing", signoff), signoff, re.compile(r"unrouted \S+$"))
        for key in ("signal_nets", "unrouted_nets"):
            if key not in routing:
                raise ReportError(f"{signoff}: routing has no {key}")
        print(f"check-layout: {routing['signal_nets']:.0f} signal nets, "
              f"{routing['unrouted_nets']:.0f} without wires")
        if routing["signal_nets"] <= 0:
            failures.append("no signal nets were found")
        if routing["unrouted_nets"] != 0:
            failures.append(f"{routing['unrouted_nets']:.0f} nets are not routed")

        # Cells and area
        area = counts(need(sections, "area", signoff), signoff)
        for key in ("cells", "macros", "area_um2", "core_um2", "utilization_pct"):
            if key not in area:
                raise ReportError(f"{signoff}: area has no {key}")
        print(f"check-layout: {area['cells']:.0f} cells and {area['macros']:.0f} macros, "
              f"{area['area_um2']:.1f} um2, {area['utilization_pct']:.1f} % of the core")

        # Router DRC
        drc = count_drc(reports / "5_route_drc.rpt")
        print(f"check-layout: {drc} router DRC violations")
        if drc != 0:
            failures.append(f"{drc} router DRC violations")
    except ReportError as error:
        print(f"check-layout: FAILED: {error}")
        return 1

    for failure in failures:
        print(f"check-layout: FAILED: {failure}")
    if failures:
        return 1
    print("check-layout: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())

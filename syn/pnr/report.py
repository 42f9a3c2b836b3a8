#!/usr/bin/env python3
"""Sign-off figures of routed layouts, read from the flow's reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SECTIONS = {
    "cells": ("cells", "macros", "physical_cells", "cell_area_um2", "macro_area_um2",
              "core_area_um2", "die_area_um2", "utilization_percent"),
    "timing": ("setup_worst_slack_ps", "setup_total_negative_slack_ps",
               "hold_worst_slack_ps", "hold_total_negative_slack_ps"),
    "routing": ("unrouted_nets", "design_is_routed"),
}
NUMBER = r"-?\d+(?:\.\d+)?"
DRC_REPORT_LIMIT = 20000
PLAIN_LINE = re.compile(rf"^(\w+) ({NUMBER})$")
CORNER_LINE = re.compile(rf"^(\w+) (\w+) ({NUMBER})$")
DRC_START = re.compile(r"^\s*violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|congestion|comment)\b.*$")
DRC_LOG_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class ReportError(Exception):
    pass


def read_signoff(path):
    """Figures by section; timing figures are keyed by (name, corner)."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    section = None
    for line in path.read_text().splitlines():
        if line.startswith("section "):
            section = line.split(" ", 1)[1]
            if section not in SECTIONS:
                raise ReportError(f"{path}: unknown section: {line}")
            figures[section] = {}
            continue
        if section is None:
            raise ReportError(f"{path}: line before any section: {line}")
        if section == "timing":
            match = CORNER_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line}")
            figures[section][(match.group(1), match.group(2))] = float(match.group(3))
        else:
            match = PLAIN_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line}")
            figures[section][match.group(1)] = float(match.group(2))

    for section, names in SECTIONS.items():
        if section not in figures:
            raise ReportError(f"{path}: no section {section}")
        for name in names:
            keys = [(name, corner) for corner in CORNERS] if section == "timing" else [name]
            for key in keys:
                if key not in figures[section]:
                    raise ReportError(f"{path}: section {section} has no {' '.join(key) if section == 'timing' else key}")
    return figures


def count_drc(path):
    """Violations left by the detailed router; an empty report means none."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if DRC_START.match(line):
            count += 1
        elif count == 0 or not DRC_DETAIL.match(line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def last_drc_count(path):
    """Violations after the router's last iteration, as its log gives them."""
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    counts = [int(match.group(1)) for match in map(DRC_LOG_COUNT.search, path.read_text().splitlines())
              if match]
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return counts[-1]


def report(name, flow_dir):
    folder = flow_dir / "reports" / "asap7" / name / "base"
    figures = read_signoff(folder / "6_signoff.rpt")
    drc = count_drc(folder / "5_route_drc.rpt")
    drc_logged = last_drc_count(flow_dir / "logs" / "asap7" / name / "base" / "5_2_route.log")
    # The report holds at most a sample of a long list, so the log's count
    # stands, and the two must agree below that size
    if drc != drc_logged and drc < DRC_REPORT_LIMIT:
        raise ReportError(f"{name}: the DRC report lists {drc} violations, the router log {drc_logged}")
    drc = drc_logged
    cells = figures["cells"]
    timing = figures["timing"]
    routing = figures["routing"]

    area = cells["cell_area_um2"] + cells["macro_area_um2"]
    print(f"LAYOUT {name} cells={int(cells['cells'])} macros={int(cells['macros'])} "
          f"area={area:.1f} um2 (cells {cells['cell_area_um2']:.1f}, macros {cells['macro_area_um2']:.1f}) "
          f"core={cells['core_area_um2']:.1f} um2 utilization={cells['utilization_percent']:.1f}%")
    for corner in CORNERS:
        print(f"LAYOUT {name} {corner} setup worst={timing[('setup_worst_slack_ps', corner)]:.1f} ps "
              f"tns={timing[('setup_total_negative_slack_ps', corner)]:.1f} ps, "
              f"hold worst={timing[('hold_worst_slack_ps', corner)]:.1f} ps "
              f"tns={timing[('hold_total_negative_slack_ps', corner)]:.1f} ps")
    print(f"LAYOUT {name} drc={drc} unrouted_nets={int(routing['unrouted_nets'])}")

    checks = [("every net routed", routing["unrouted_nets"] == 0 and routing["design_is_routed"] == 1),
              ("no router DRC violation", drc == 0)]
    for corner in CORNERS:
        checks.append((f"setup slack at {corner}", timing[("setup_worst_slack_ps", corner)] >= 0))
        checks.append((f"hold slack at {corner}", timing[("hold_worst_slack_ps", corner)] >= 0))
    failed = 0
    for label, passed in checks:
        print(f"{'PASS' if passed else 'FAIL'} {name}: {label}")
        failed += not passed
    return failed


def main():
    if len(sys.argv) < 2 or len(sys.argv[1:]) % 2:
        print("usage: report.py TOP FLOW_DIR [TOP FLOW_DIR ..]", file=sys.stderr)
        return 2
    failed = 0
    arguments = sys.argv[1:]
    for index in range(0, len(arguments), 2):
        failed += report(arguments[index], Path(arguments[index + 1]))
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"layout report: {error}", file=sys.stderr)
        sys.exit(2)

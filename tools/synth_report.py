#!/usr/bin/env python3
"""Summary of one synthesis run: cell counts and setup slack by unit."""

import re
import sys
from pathlib import Path

ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?), from (\S+)$")
CELL_ROW = re.compile(r"^\s+(\d+)\s+(\d+(?:\.\d+)?)\s+(\S+)$")
COUNT_ROW = re.compile(r"^\s+(\d+)\s+-\s+(ports|port bits|submodules|\s+\S+)$")
CELLS_ROW = re.compile(r"^\s+(\d+)\s+(\d+(?:\.\d+)?)\s+cells$")
SECTION = re.compile(r"^=== (.+) ===$")
AREA_ROW = re.compile(r"^\s*(Chip area for (top )?module|of which used for sequential)")
ESTIMATE_NOTE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area [\d.]+; (.*)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"empty report {path}")
    return lines


def read_summary(path):
    values = {}
    for line in read_lines(path):
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}: unparsed line: {line}")
        values[words[0]] = words[1]
    for key in ("top", "cells", "macros", "flops", "worst_slack"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    try:
        return {
            "top": values["top"],
            "cells": int(values["cells"]),
            "macros": int(values["macros"]),
            "flops": int(values["flops"]),
            "worst_slack": float(values["worst_slack"]),
        }
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from error


def read_cell_usage(path):
    """Cell totals by module, and the design total (last section)."""
    modules = {}
    section = None
    for line in read_lines(path):
        if line.startswith("#") or not line.strip():
            continue
        match = SECTION.match(line)
        if match:
            section = match.group(1)
            continue
        if section is None:
            raise ReportError(f"{path}: unparsed line: {line}")
        match = CELLS_ROW.match(line)
        if match:
            modules[section] = int(match.group(1))
            continue
        if CELL_ROW.match(line) or COUNT_ROW.match(line) or AREA_ROW.match(line):
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if not modules:
        raise ReportError(f"{path}: no cell totals")
    return modules, modules.get("design hierarchy", modules[section])


def read_endpoints(path):
    endpoints = []
    for line in read_lines(path):
        if line.startswith("#") or not line.strip():
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    return endpoints


def first_path(path):
    lines = [line for line in read_lines(path) if not line.startswith("#")]
    if not lines or not lines[0].startswith("Endpoint "):
        raise ReportError(f"{path}: does not begin with a path")
    block = []
    for line in lines:
        if block and line.startswith("Endpoint "):
            break
        block.append(line)
    if not any(re.search(r"slack \((met|violated)\)", line) for line in block):
        raise ReportError(f"{path}: first path has no slack line")
    return block


def estimate_note(path):
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    notes = [ESTIMATE_NOTE.search(line) for line in path.read_text().splitlines()]
    notes = [note for note in notes if note]
    if not notes:
        raise ReportError(f"{path}: no layout estimate note")
    return notes[-1].group(3)


def unit_of(name, top):
    """First-level instance of a register or pin, the top for its own logic."""
    if "/" not in name:
        return "(ports)"
    first = re.split(r"[./]", name, maxsplit=1)[0]
    return first if first.startswith("u_") else top


def main():
    if len(sys.argv) != 3:
        print("usage: synth_report.py OUT_DIR LOG", file=sys.stderr)
        return 2
    out_dir = Path(sys.argv[1])
    log = Path(sys.argv[2])

    summary = read_summary(out_dir / "summary.txt")
    modules, total_cells = read_cell_usage(out_dir / "cells.txt")
    endpoints = read_endpoints(out_dir / "endpoints.txt")
    worst_path = first_path(out_dir / "paths.txt")
    estimate = estimate_note(log)
    top = summary["top"]

    if total_cells != summary["cells"]:
        raise ReportError(
            f"cell report gives {total_cells} cells, the netlist {summary['cells']}")
    if not endpoints:
        raise ReportError("no timed endpoints")
    worst = min(endpoints, key=lambda endpoint: endpoint[1])
    if abs(worst[1] - summary["worst_slack"]) > 0.01:
        raise ReportError(
            f"worst endpoint slack {worst[1]} does not match the worst slack {summary['worst_slack']}")

    standard_cells = summary["cells"] - summary["macros"]
    print(f"SYNTH cells={standard_cells} (excluding macros) "
          f"flops={summary['flops']} macros={summary['macros']}")
    print(f"SYNTH top={top} worst_slack={summary['worst_slack']:.1f} ps")
    print(f"Layout estimate: {estimate}")

    if len(modules) > 1:
        print()
        print("Cells by kept module (macros included)")
        for name, count in modules.items():
            if name != "design hierarchy":
                print(f"  {name:<28} {count:>7}")

    units = {}
    for name, slack, start in endpoints:
        unit = unit_of(name, top)
        count, worst_here = units.get(unit, (0, None))
        if worst_here is None or slack < worst_here[1]:
            worst_here = (name, slack, start)
        units[unit] = (count + 1, worst_here)

    print()
    print("Worst setup slack by unit (ideal clock, wires by fan-out, no buffering)")
    print(f"  {'unit':<18} {'ends':>6} {'slack ps':>9}  endpoint <- startpoint")
    for unit, (count, (name, slack, start)) in sorted(units.items(), key=lambda item: item[1][1][1]):
        print(f"  {unit:<18} {count:>6} {slack:>9.1f}  {name} <- {start}")

    failing = [endpoint for endpoint in endpoints if endpoint[1] < 0]
    if summary["worst_slack"] < 0 and not failing:
        raise ReportError("negative worst slack but no failing endpoint in the report")
    print()
    print(f"Endpoints that miss the clock: {len(failing)}")
    for name, slack, start in sorted(failing, key=lambda endpoint: endpoint[1]):
        print(f"  {slack:>9.1f}  {unit_of(name, top):<18} {name} <- {start}")

    print()
    print("Worst path")
    for line in worst_path:
        print(f"  {line}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        sys.exit(1)

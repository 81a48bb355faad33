#!/usr/bin/env python3
"""Synthesis summary per unit."""

import re
import sys
from pathlib import Path

PATHS_SHOWN = 3

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
RESULT = re.compile(r"^(cells|registers|worst slack|total negative slack) (-?[0-9.]+)$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
ESTIMATE = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[0-9.]+)$")
UNIT_ROW = re.compile(r"^(\S+)\s+([0-9]+)\s+([0-9]+)\s+([0-9]+)$")
PAIR_COUNT = re.compile(r"^pairs ([0-9]+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return [line for line in text.splitlines() if line.strip() and not line.startswith("#")]


def short_name(pin):
    # Drop the register suffix and pin that synthesis adds to a name
    name = re.sub(r"\$_\w+_", "", pin)
    return re.sub(r"/[A-Z]\w*$", "", name)


def read_results(path):
    results = {}
    for line in read(path):
        match = RESULT.match(line)
        if match:
            results[match.group(1)] = float(match.group(2))
    for key in ("cells", "registers", "worst slack"):
        if key not in results:
            raise ReportError(f"{path}: no line for {key}")
    return results


def read_units(path):
    lines = read(path)
    if lines[0].split() != ["unit", "cells", "registers", "macros"]:
        raise ReportError(f"{path}: unexpected heading: {lines[0]}")
    units = {}
    for line in lines[1:]:
        match = UNIT_ROW.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse: {line}")
        units[match.group(1)] = [int(match.group(n)) for n in (2, 3, 4)]
    return units


def read_paths(path):
    """Return (slack, start, end) of each path, the worst first."""
    paths = []
    lines = read(path)
    for number, line in enumerate(lines):
        if not line.startswith("Endpoint"):
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse: {line}")
        start = STARTPOINT.match(lines[number + 1]) if number + 1 < len(lines) else None
        if not start:
            raise ReportError(f"{path}: no start point after: {line}")
        paths.append((float(match.group(2)), start.group(1), match.group(1)))
    if not paths:
        raise ReportError(f"{path}: no paths")
    return paths


def read_failing(path):
    """Count the endpoints with negative slack under each top-level name."""
    failing = {}
    for line in read(path):
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse: {line}")
        if float(match.group(2)) < 0:
            owner = match.group(1).split("/")[0]
            failing[owner] = failing.get(owner, 0) + 1
    return failing


def read_port_paths(path):
    """Return (slack, start, end) of every path from an input port to an output port."""
    paths = []
    count = None
    for line in read(path):
        line = line.strip()
        if line == "no path is found":
            continue
        if count is not None:
            raise ReportError(f"{path}: line after the closing count: {line}")
        closing = PAIR_COUNT.match(line)
        if closing:
            count = int(closing.group(1))
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse: {line}")
        paths.append((float(match.group(2)), match.group(3), match.group(1)))
    if count is None:
        raise ReportError(f"{path}: no closing count, so the list may be cut short")
    if count != len(paths):
        raise ReportError(f"{path}: {len(paths)} pairs listed, {count} counted")
    return sorted(paths)


def read_estimate(path):
    """Return (slack, start, end) of the paths after the layout estimate, the worst first."""
    paths = []
    for line in read(path):
        if line.startswith("Path from"):
            match = ESTIMATE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse: {line}")
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        raise ReportError(f"{path}: no paths")
    return sorted(paths)


def main():
    if len(sys.argv) < 3:
        print("usage: report.py REPORT_DIR UNIT..", file=sys.stderr)
        return 2
    report_dir = Path(sys.argv[1])
    unit_names = sys.argv[2:]

    try:
        results = read_results(report_dir / "results.rpt")
        units = read_units(report_dir / "units.rpt")
        design_paths = read_paths(report_dir / "timing.rpt")
        failing = read_failing(report_dir / "endpoints.rpt")
        estimate = read_estimate(report_dir / "estimate.rpt")
        port_paths = read_port_paths(report_dir / "port_paths.rpt")
        unit_paths = {}
        for unit in unit_names:
            if unit not in units:
                raise ReportError(f"units.rpt has no row for {unit}")
            unit_paths[unit] = read_paths(report_dir / f"timing_{unit}.rpt")
    except ReportError as error:
        print(f"report: FAILED: {error}", file=sys.stderr)
        return 1

    # Print the figures per unit
    print(f"{'unit':<10} {'slack ps':>10} {'failing':>8} {'cells':>9} {'registers':>10} {'macros':>7}")
    for unit in unit_names:
        cells, registers, macros = units[unit]
        slack = unit_paths[unit][0][0]
        print(f"{unit:<10} {slack:>10.1f} {failing.get(unit, 0):>8} {cells:>9} {registers:>10} {macros:>7}")
    other_cells = int(results["cells"]) - sum(units[unit][0] for unit in unit_names)
    other_registers = int(results["registers"]) - sum(units[unit][1] for unit in unit_names)
    print(f"{'other':<10} {'':>10} {'':>8} {other_cells:>9} {other_registers:>10}")
    print(f"{'total':<10} {results['worst slack']:>10.1f} {sum(failing.values()):>8} "
          f"{int(results['cells']):>9} {int(results['registers']):>10}")

    # Print the worst paths of each unit
    for unit in unit_names + ["total"]:
        paths = design_paths if unit == "total" else unit_paths[unit]
        print(f"\nworst paths of {unit}")
        for slack, start, end in paths[:PATHS_SHOWN]:
            print(f"  {slack:>9.1f}  {short_name(start)} -> {short_name(end)}")

    # Print the worst paths once wires and buffers of the layout are estimated
    print("\nworst paths after the layout estimate")
    for slack, start, end in estimate[:PATHS_SHOWN]:
        print(f"  {slack:>9.1f}  {short_name(start)} -> {short_name(end)}")

    # Print every path from an input port to an output port
    print(f"\npaths from an input port to an output port: {len(port_paths)}")
    for slack, start, end in port_paths:
        print(f"  {slack:>9.1f}  {start} -> {end}")

    # Fail on any negative setup slack, in a unit or elsewhere
    missing = sum(1 for unit in unit_names if unit_paths[unit][0][0] < 0)
    print(f"\nreport: {missing} of {len(unit_names)} units miss the clock")
    if missing or results["worst slack"] < 0:
        print(f"report: FAILED: worst setup slack {results['worst slack']:.1f} ps", file=sys.stderr)
        return 1
    print(f"report: the clock is met, worst setup slack {results['worst slack']:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Layout checks and results

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")
END_LINE = re.compile(r"^\S.*?\s+-?\d+(?:\.\d+)?\s+-?\d+(?:\.\d+)?\s+(-?\d+(?:\.\d+)?)\s+\((MET|VIOLATED)\)$")
EXTERNAL_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+-?\d+(?:\.\d+)?\s+[v^]?\s*(input|output) external delay")


class CheckError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def read_pairs(path):
    pairs = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) != 2:
            raise CheckError(f"unparsed line in {path}: {line!r}")
        pairs[words[0]] = float(words[1])
    return pairs


def worst_slack(path):
    slacks = [float(match.group(1)) for match in map(SLACK_LINE.match, read_text(path).splitlines()) if match]
    if not slacks:
        raise CheckError(f"no path in {path}")
    return min(slacks)


def total_negative_slack(path):
    total = 0.0
    for line in read_text(path).splitlines():
        match = END_LINE.match(line.strip())
        if match:
            total += min(0.0, float(match.group(1)))
        elif "VIOLATED" in line:
            raise CheckError(f"unparsed line in {path}: {line!r}")
    return total


def external_delays(path, kind):
    delays = set()
    for line in read_text(path).splitlines():
        match = EXTERNAL_LINE.match(line)
        if match and match.group(2) == kind:
            delays.add(float(match.group(1)))
    if not delays:
        raise CheckError(f"no {kind} external delay in {path}")
    return delays


def count_drc(path):
    # The router writes one "violation type" entry per violation
    text = read_text(path)
    return sum(1 for line in text.splitlines() if line.startswith("violation type"))


def check_unit(layout_dir, unit):
    unit_dir = layout_dir / unit
    result = {"unit": unit, "failures": []}

    # Read the flow's exit status and run time
    status = read_pairs(unit_dir / "flow.status")
    result["seconds"] = status["seconds"]
    if status["status"] != 0:
        result["failures"].append(f"flow ended with status {int(status['status'])}")

    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    checks = reports / "checks"

    # Read the size of the layout
    design = read_pairs(checks / "design.rpt")
    result["cells"] = int(design["cells"])
    result["macros"] = int(design["macros"])
    result["area"] = design["core_area"]
    result["utilisation"] = (design["cell_area"] + design["macro_area"]) / design["core_area"]

    # Check the wiring
    routing = read_pairs(checks / "routing.rpt")
    result["unrouted"] = int(routing["unrouted"])
    if routing["nets"] == 0:
        result["failures"].append("no signal nets")
    if result["unrouted"]:
        result["failures"].append(f"{result['unrouted']} unrouted nets")
    result["drc"] = count_drc(reports / "5_route_drc.rpt")
    if result["drc"]:
        result["failures"].append(f"{result['drc']} router DRC violations")

    # Check setup and hold at both corners
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            slack = worst_slack(checks / f"worst_{delay}_{corner}.rpt")
            result[f"{name}_{corner}"] = slack
            result[f"{name}_tns_{corner}"] = total_negative_slack(checks / f"failing_{delay}_{corner}.rpt")
            if slack < 0:
                result["failures"].append(f"{name} slack {slack:.1f} ps at {corner}")

    # Check that the ports are timed with separate minimum and maximum delays
    for corner in CORNERS:
        for kind, prefix in (("input", "inputs"), ("output", "outputs")):
            late = external_delays(checks / f"{prefix}_max_{corner}.rpt", kind)
            early = external_delays(checks / f"{prefix}_min_{corner}.rpt", kind)
            if late == early:
                result["failures"].append(f"{kind} ports have one delay for min and max at {corner}")
    return result


def format_row(result):
    if "utilisation" not in result:
        return f"{result['unit']:<8} " + " ".join(["-"] * 13)
    return (
        f"{result['unit']:<8} {result['cells']:>8} {result['macros']:>6} {result['area']:>10.0f} "
        f"{100 * result['utilisation']:>5.1f} "
        f"{result.get('setup_WC', float('nan')):>8.1f} {result.get('setup_BC', float('nan')):>8.1f} "
        f"{result.get('hold_WC', float('nan')):>8.1f} {result.get('hold_BC', float('nan')):>8.1f} "
        f"{result.get('setup_tns_WC', float('nan')):>10.1f} {result.get('hold_tns_BC', float('nan')):>9.1f} "
        f"{result.get('drc', -1):>5} {result.get('unrouted', -1):>8} {result.get('seconds', 0):>6.0f}"
    )


def main():
    parser = argparse.ArgumentParser(description="Check the layouts of the units")
    parser.add_argument("layout_dir", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(
        f"{'unit':<8} {'cells':>8} {'macros':>6} {'area um2':>10} {'util%':>5} "
        f"{'setupWC':>8} {'setupBC':>8} {'holdWC':>8} {'holdBC':>8} "
        f"{'TNS WC':>10} {'hTNS BC':>9} {'DRC':>5} {'unrouted':>8} {'sec':>6}"
    )
    failed = []
    for unit in args.units:
        try:
            result = check_unit(args.layout_dir, unit)
        except (CheckError, KeyError, ValueError, ZeroDivisionError) as error:
            result = {"unit": unit, "failures": [f"check could not run: {error}"]}
        print(format_row(result))
        if result["failures"]:
            failed.append(result)

    for result in failed:
        print(f"FAIL {result['unit']}: " + "; ".join(result["failures"]))
    if failed:
        print(f"layout: {len(failed)} of {len(args.units)} units fail")
        return 1
    print(f"layout: all {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())

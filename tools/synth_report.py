#!/usr/bin/env python3
# ============================================================================
# synth_report.py : slack and flop count per unit from gatesyn
# ============================================================================
"""Summarise the synthesis log and netlist: worst setup slack overall and per
top-level instance, and the flop count per instance. Times are in ps."""

import argparse
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")
INSTANCE = re.compile(r"^\s*(\w+)\s+\\?(\S+)\s*\(")
FLOP_CELL = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")


def section(log, name):
    match = re.search(rf"^=== {name}\n(.*?)(?=^=== )", log, re.S | re.M)
    return match.group(1) if match else None


def unit_of(name):
    # Flattened names keep the instance path, joined by dots
    head = name.split("/")[0]
    return head.split(".")[0] if "." in head else "(top ports)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    log = Path(args.log).read_text(errors="replace")
    endpoints = section(log, "ENDPOINTS")
    worst = section(log, "WORST_SLACK")
    if endpoints is None or worst is None or not Path(args.netlist).is_file():
        sys.exit("synth_report: log or netlist incomplete, synthesis did not finish")

    unit_slack = {}
    for line in endpoints.splitlines():
        match = ENDPOINT.match(line)
        if match:
            unit = unit_of(match.group(1))
            slack = float(match.group(2))
            unit_slack[unit] = min(slack, unit_slack.get(unit, slack))

    unit_flops = {}
    macros = {}
    for line in Path(args.netlist).read_text(errors="replace").splitlines():
        match = INSTANCE.match(line)
        if not match:
            continue
        cell, name = match.groups()
        if FLOP_CELL.match(cell):
            unit = unit_of(name)
            unit_flops[unit] = unit_flops.get(unit, 0) + 1
        elif cell.startswith("fakeram"):
            unit = unit_of(name)
            macros[unit] = macros.get(unit, []) + [cell]

    worst_slack = float(worst.strip().split()[0])
    # The tool reports a huge slack when no path is timed
    worst_text = f"{worst_slack:.1f}" if abs(worst_slack) < 1e9 else "-"
    units = sorted(set(unit_slack) | set(unit_flops))
    lines = [
        f"worst setup slack: {worst_text} ps at the slow corner",
        "",
        f"{'unit':<16} {'worst slack (ps)':>16} {'flops':>8}  macros",
        f"{'-' * 16} {'-' * 16} {'-' * 8}  ------",
    ]
    for unit in units:
        slack = unit_slack.get(unit)
        slack_text = f"{slack:.1f}" if slack is not None else "-"
        lines.append(f"{unit:<16} {slack_text:>16} {unit_flops.get(unit, 0):>8}  "
                     + " ".join(macros.get(unit, [])))
    lines.append(f"{'total':<16} {worst_text:>16} {sum(unit_flops.values()):>8}")
    text = "\n".join(lines) + "\n"
    Path(args.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())

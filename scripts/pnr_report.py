#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routed layout figures and sign-off checks
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["die_area_um2", "core_area_um2", "cell_area_um2", "utilization_pct",
           "cells", "flops", "macros", "unrouted_nets", "hold_buffers"]
HOLD_CLASS = re.compile(r"hold_buffers_(\w+)_to_(\w+)$")
for corner in CORNERS:
    FIGURES += [f"setup_wns_{corner}", f"setup_tns_{corner}",
                f"hold_wns_{corner}", f"hold_tns_{corner}"]


def fail(message):
    sys.exit(f"pnr_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def corner_figures(path):
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            fail(f"{path}:{number}: cannot parse '{line}'")
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            fail(f"{path}:{number}: '{words[1]}' is not a number")
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        fail(f"{path}: no figure for {', '.join(missing)}")
    return figures


# Total power of each corner from the flow's final report
def corner_power(path):
    text = read(path)
    start = text.rfind("report_power\n")
    if start < 0:
        fail(f"{path}: no report_power section")
    text = text[start:]
    power = {}
    for corner in CORNERS:
        match = re.search(rf"^Corner: {corner}\n(?:.*\n)*?^Total\s+\S+\s+\S+\s+\S+\s+(\S+)",
                          text, re.M)
        if not match:
            fail(f"{path}: no power table for corner {corner}")
        power[corner] = float(match.group(1))
    return power


# Violations left by the router: its last count, and the entries of its report
def drc_count(route_log, drc_report):
    counts = re.findall(r"Number of violations = (\d+)", read(route_log))
    if not counts:
        fail(f"{route_log}: no violation count")
    entries = len(re.findall(r"violation type", read(drc_report), re.I))
    return max(int(counts[-1]), entries)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    figures = corner_figures(args.reports / "6_corners.rpt")
    power = corner_power(args.reports / "6_finish.rpt")
    drc = drc_count(args.logs / "5_2_route.log", args.reports / "5_route_drc.rpt")

    rows = [
        ("die area", f"{figures['die_area_um2']:.0f}", "um2"),
        ("core area", f"{figures['core_area_um2']:.0f}", "um2"),
        ("utilization", f"{figures['utilization_pct']:.1f}", "%"),
        ("cells", f"{figures['cells']:.0f}", ""),
        ("flops", f"{figures['flops']:.0f}", ""),
        ("macros", f"{figures['macros']:.0f}", ""),
        ("setup WNS at WC", f"{figures['setup_wns_WC']:.1f}", "ps"),
        ("setup TNS at WC", f"{figures['setup_tns_WC']:.1f}", "ps"),
        ("hold WNS at BC", f"{figures['hold_wns_BC']:.1f}", "ps"),
        ("hold TNS at BC", f"{figures['hold_tns_BC']:.1f}", "ps"),
        ("setup WNS at BC", f"{figures['setup_wns_BC']:.1f}", "ps"),
        ("hold WNS at WC", f"{figures['hold_wns_WC']:.1f}", "ps"),
        ("hold buffers", f"{figures['hold_buffers']:.0f}", ""),
    ]
    for name in sorted(figures):
        match = HOLD_CLASS.match(name)
        if match:
            start, end = match.groups()
            rows.append((f"  {start} to {end}", f"{figures[name]:.0f}", ""))
    rows += [
        ("unrouted nets", f"{figures['unrouted_nets']:.0f}", ""),
        ("router DRC violations", f"{drc}", ""),
        ("power at WC", f"{power['WC'] * 1e3:.2f}", "mW"),
        ("power at BC", f"{power['BC'] * 1e3:.2f}", "mW"),
    ]

    # Sign-off checks
    failures = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_wns_{corner}"] < 0:
                failures.append(f"negative {kind} slack at {corner}")
    if figures["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if drc > 0:
        failures.append("router DRC violations")

    lines = [f"{name:<24} {value:>10} {unit}".rstrip() for name, value, unit in rows]
    lines.append("")
    lines.append("result: " + ("FAIL (" + "; ".join(failures) + ")" if failures else "PASS"))
    text = "\n".join(lines) + "\n"
    args.out.write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

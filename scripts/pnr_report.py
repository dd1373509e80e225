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
KINDS = "port|flop|macro|logic"
HOLD_CLASS = re.compile(rf"hold_buffers_({KINDS})_to_({KINDS})$")
HOLD_BUS = re.compile(r"hold_buffers_bus_(\w+)$")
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


# Exit status of the routed equivalence check, where only 0 is a proof
def equivalence(path):
    if not path.is_file():
        return "not run", False
    text = path.read_text().strip()
    if not text.isdigit():
        fail(f"{path}: '{text}' is not an exit status")
    if int(text) == 0:
        return "proved", True
    return f"not proved (exit {text})", False


# Gate-level rows: the row count of the list, then one line per finished row
def gate_level(path):
    if not path.is_file():
        return [], "not run", False
    lines = read(path).splitlines()
    words = lines[0].split() if lines else []
    if len(words) != 2 or words[0] != "rows" or not words[1].isdigit():
        fail(f"{path}: no row count")
    expected = int(words[1])
    rows = []
    for number, line in enumerate(lines[1:], 2):
        words = line.split()
        if len(words) != 4 or words[2] not in ("PASS", "FAIL") or not words[3].isdigit():
            fail(f"{path}:{number}: cannot parse '{line}'")
        rows.append(words)
    passed = sum(1 for row in rows if row[2] == "PASS")
    verdict = f"{passed} of {expected} pass"
    return rows, verdict, expected > 0 and passed == expected


def steps(path):
    if not path.is_file():
        return []
    result = []
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) != 3 or not words[1].isdigit() or not words[2].isdigit():
            fail(f"{path}:{number}: cannot parse '{line}'")
        result.append(words)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--equivalence", required=True, type=Path)
    parser.add_argument("--gate-level", required=True, type=Path)
    parser.add_argument("--steps", type=Path)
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
    ]
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            for total in ("wns", "tns"):
                rows.append((f"{kind} {total.upper()} at {corner}",
                             f"{figures[f'{kind}_{total}_{corner}']:.1f}", "ps"))
    rows.append(("hold buffers", f"{figures['hold_buffers']:.0f}", ""))
    for name in sorted(figures):
        match = HOLD_CLASS.match(name)
        if match:
            start, end = match.groups()
            rows.append((f"  {start} to {end}", f"{figures[name]:.0f}", ""))
    for name in sorted(figures):
        match = HOLD_BUS.match(name)
        if match:
            rows.append((f"  from port {match.group(1)}", f"{figures[name]:.0f}", ""))

    proof, proved = equivalence(args.equivalence)
    gate_rows, gate_verdict, gate_passed = gate_level(args.gate_level)
    rows += [
        ("unrouted nets", f"{figures['unrouted_nets']:.0f}", ""),
        ("router DRC violations", f"{drc}", ""),
        ("power at WC", f"{power['WC'] * 1e3:.2f}", "mW"),
        ("power at BC", f"{power['BC'] * 1e3:.2f}", "mW"),
        ("routed equivalence", proof, ""),
        ("gate-level rows", gate_verdict, ""),
    ]
    for test, seed, verdict, seconds in gate_rows:
        rows.append((f"  {test} {seed}", verdict, f"{seconds} s"))
    if args.steps:
        for step, status, seconds in steps(args.steps):
            state = "" if status == "0" else f" (exit {status})"
            rows.append((f"step {step}", seconds, f"s{state}"))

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
    if not proved:
        failures.append(f"routed equivalence {proof}")
    if not gate_passed:
        failures.append(f"gate-level rows {gate_verdict}")

    lines = [f"{name:<32} {value:>14} {unit}".rstrip() for name, value, unit in rows]
    lines.append("")
    lines.append("result: " + ("FAIL (" + "; ".join(failures) + ")" if failures else "PASS"))
    text = "\n".join(lines) + "\n"
    args.out.write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

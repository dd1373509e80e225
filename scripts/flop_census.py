#!/usr/bin/env python3
# ============================================================================
# flop_census.py : checker flop totals against synthesized flops
# ============================================================================
"""Compare the flop total of each enable checker with the flops that synthesis
kept in its unit. A difference passes only when the rows of the census table
for that unit add up to it exactly."""

import argparse
import re
import sys
from pathlib import Path

CENSUS_LINE = re.compile(r"^CENSUS (\w+) (\d+)$")
UNIT_ROW = re.compile(r"^(\(top ports\)|\S+)\s+(-?[0-9.]+|-)\s+(\d+)(\s+\S.*)?$")
SUMMARY_FIXED = (
    re.compile(r"^worst setup slack: "),
    re.compile(r"^unit\s+worst slack \(ps\)\s+flops\s+macros$"),
    re.compile(r"^[- ]+$"),
    re.compile(r"^$"),
)
TABLE_COLUMNS = ["unit", "register", "difference", "cause"]


def fail(errors, text):
    errors.append(text)


def read_census(path, errors):
    totals = {}
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        line = line.strip()
        if not line.startswith("CENSUS"):
            continue
        match = CENSUS_LINE.match(line)
        if not match:
            fail(errors, f"{path}:{number}: unparsed census line: {line}")
        elif match.group(1) in totals:
            fail(errors, f"{path}:{number}: {match.group(1)} counted twice")
        else:
            totals[match.group(1)] = int(match.group(2))
    if not totals:
        fail(errors, f"{path}: no census line")
    return totals


def read_summary(path, errors):
    flops = {}
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        line = line.rstrip()
        if any(pattern.match(line) for pattern in SUMMARY_FIXED):
            continue
        match = UNIT_ROW.match(line)
        if not match:
            fail(errors, f"{path}:{number}: unparsed summary line: {line}")
        elif match.group(1) != "total":
            flops[match.group(1)] = int(match.group(3))
    return flops


def read_table(path, errors):
    rows = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        count = re.fullmatch(r"(-?\d+)(?:\.\.(-?\d+))?", fields[2].strip()) if len(fields) > 2 else None
        if len(fields) != len(TABLE_COLUMNS) or not count:
            fail(errors, f"{path}:{number}: unparsed table row: {line}")
            continue
        if not fields[3].strip():
            fail(errors, f"{path}:{number}: row without a cause")
            continue
        low = int(count.group(1))
        high = int(count.group(2)) if count.group(2) is not None else low
        if high < low:
            fail(errors, f"{path}:{number}: empty range {fields[2].strip()}")
            continue
        rows.append((number, fields[0].strip(), fields[1].strip(), low, high))
    return rows


def span(bounds):
    low, high = bounds
    return str(low) if low == high else f"{low}..{high}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--census", required=True, help="simulation log with CENSUS lines")
    parser.add_argument("--summary", required=True, help="synthesis summary report")
    parser.add_argument("--table", required=True, help="explained differences")
    parser.add_argument("--units", nargs="+", required=True, help="units that must have a checker")
    parser.add_argument("--out", help="copy of the comparison")
    args = parser.parse_args()

    errors = []
    for path in (args.census, args.summary, args.table):
        if not Path(path).is_file():
            sys.exit(f"flop_census: {path} is missing")

    totals = read_census(args.census, errors)
    flops = read_summary(args.summary, errors)
    rows = read_table(args.table, errors)
    for unit in args.units:
        if unit not in totals:
            fail(errors, f"{unit}: no census line in {args.census}")

    # A row may give a range where synthesis merges a varying number of twins
    listed = {}
    for number, unit, _register, low, high in rows:
        if unit not in totals:
            fail(errors, f"{args.table}:{number}: {unit} has no checker total")
        sum_low, sum_high = listed.get(unit, (0, 0))
        listed[unit] = (sum_low + low, sum_high + high)

    # Comparison per unit
    lines = [
        f"{'unit':<10} {'checker':>8} {'synth':>8} {'diff':>6} {'listed':>6}  result",
        f"{'-' * 10} {'-' * 8} {'-' * 8} {'-' * 6} {'-' * 6}  ------",
    ]
    for unit, total in sorted(totals.items()):
        if unit not in flops:
            fail(errors, f"{unit}: no flop count in {args.summary}")
            lines.append(f"{unit:<10} {total:>8} {'-':>8} {'-':>6} {span(listed.get(unit, (0, 0))):>6}  missing")
            continue
        difference = total - flops[unit]
        low, high = listed.get(unit, (0, 0))
        explained = low <= difference <= high
        result = "ok" if explained else "UNEXPLAINED"
        if not explained:
            fail(errors, f"{unit}: checker {total}, synthesis {flops[unit]}, "
                         f"difference {difference} but {span((low, high))} listed")
        lines.append(f"{unit:<10} {total:>8} {flops[unit]:>8} {difference:>6} {span((low, high)):>6}  {result}")

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.out:
        Path(args.out).write_text(text + "".join(f"error: {e}\n" for e in errors))
    for error in errors:
        print(f"flop_census: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

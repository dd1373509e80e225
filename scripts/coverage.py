#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage over the regression list
# ============================================================================
"""Build each testbench once with coverage, run every regression row and
report line, branch and expression coverage per RTL file.

A testbench `tb` builds from dv/tb.f and `tb_X` from dv/unit/X/tb_X.f. Only
rtl/ files count, and rtl/sva/ is left out. A row that fails, times out or
writes no coverage file fails the run after the report is printed.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.M)
FAIL_TEXT = re.compile(r"TEST FAILED|^%(Error|Fatal)|Assertion failed", re.M)


# ----------------------------------------------------------------------------
# Regression list
# ----------------------------------------------------------------------------
def parse_list(path):
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3 or not words[2].isdigit():
            sys.exit(f"{path}:{number}: expected '<tb_top> <test> <seed> [flags]'")
        rows.append({"top": words[0], "test": words[1], "seed": words[2],
                     "xfail": "xfail" in words[3:]})
    return rows


def filelist_for(top):
    if top == "tb":
        return "dv/tb.f"
    unit = top[3:]
    return f"dv/unit/{unit}/tb_{unit}.f"


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
def build(top, args, out):
    obj = out / top / "obj"
    command = shlex.split(args.verilator) + shlex.split(args.build_flags) + [
        "-Mdir", str(obj), "-f", filelist_for(top), "--top-module", top]
    log = out / top / "build.log"
    obj.mkdir(parents=True, exist_ok=True)
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    binary = obj / f"V{top}"
    return top, status == 0 and binary.is_file()


def run_row(row, out, timeout):
    run_dir = out / row["top"] / "runs" / f"{row['test']}.{row['seed']}"
    run_dir.mkdir(parents=True, exist_ok=True)
    data = run_dir / "coverage.dat"
    if data.exists():
        data.unlink()
    binary = (out / row["top"] / "obj" / f"V{row['top']}").resolve()
    command = [str(binary), f"+TEST={row['test']}", f"+verilator+seed+{row['seed']}",
               f"+verilator+coverage+file+{data}"]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=Path.cwd(), capture_output=True, text=True,
                                timeout=timeout)
        text = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        text += "\ncoverage run: timeout\n"
        status = -1
    (run_dir / "log").write_text(text)
    passed = status == 0 and PASS_LINE.search(text) and not FAIL_TEXT.search(text)
    if row["xfail"]:
        passed = not passed
    row["seconds"] = time.time() - start
    row["passed"] = bool(passed)
    row["data"] = data if data.is_file() else None
    return row


# ----------------------------------------------------------------------------
# Coverage points
# ----------------------------------------------------------------------------
def read_points(path):
    """Return {(file, line, column, type, comment): count} summed over instances."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(raw)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        key = (fields.get("f", ""), int(fields.get("l", "0") or 0), fields.get("n", ""),
               fields.get("t", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def classify(kind):
    return kind if kind in ("line", "branch", "expr") else None


def summarize(points, root):
    table = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    holes = defaultdict(list)
    for (name, line, column, point_type, comment), count in points.items():
        path = Path(name)
        try:
            relative = path.resolve().relative_to(root.resolve()) if path.is_absolute() else path
        except ValueError:
            continue
        text = relative.as_posix()
        if not text.startswith("rtl/") or text.startswith("rtl/sva/"):
            continue
        if text.startswith("rtl/macro_models/"):
            continue
        kind = classify(point_type)
        if kind is None:
            continue
        cell = table[text][kind]
        cell[1] += 1
        if count > 0:
            cell[0] += 1
        else:
            holes[text].append((line, kind, comment))
    return table, holes


def percent(cell):
    hit, total = cell
    return "-" if total == 0 else f"{100.0 * hit / total:5.1f}% ({hit}/{total})"


def report(table, holes, out):
    kinds = ("line", "branch", "expr")
    header = f"{'file':32s}" + "".join(f"{kind:>22s}" for kind in kinds)
    lines = [header, "-" * len(header)]
    totals = {kind: [0, 0] for kind in kinds}
    for name in sorted(table):
        lines.append(f"{name:32s}" + "".join(f"{percent(table[name][k]):>22s}" for k in kinds))
        for kind in kinds:
            totals[kind][0] += table[name][kind][0]
            totals[kind][1] += table[name][kind][1]
    lines.append("-" * len(header))
    lines.append(f"{'total':32s}" + "".join(f"{percent(totals[k]):>22s}" for k in kinds))
    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)

    detail = []
    for name in sorted(holes):
        for line, kind, comment in sorted(set(holes[name])):
            detail.append(f"{name}:{line}: {kind} {comment}")
    (out / "holes.txt").write_text("\n".join(detail) + "\n")
    return text


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    parser.add_argument("--build-flags", required=True)
    parser.add_argument("--no-build", action="store_true")
    args = parser.parse_args()

    start = time.time()
    root = Path.cwd()
    out = Path(args.build)
    out.mkdir(parents=True, exist_ok=True)
    rows = [row for listing in args.list for row in parse_list(listing)]
    tops = sorted({row["top"] for row in rows})

    # Build each testbench
    built = {top: True for top in tops}
    if not args.no_build:
        with concurrent.futures.ThreadPoolExecutor(len(tops)) as pool:
            for top, status in pool.map(lambda t: build(t, args, out), tops):
                built[top] = status
                print(f"build {top}: {'ok' if status else 'FAILED'}", flush=True)

    # Run rows
    runnable = [row for row in rows if built[row["top"]]]
    passed = 0
    failed = [f"{row['top']} {row['test']} {row['seed']} (build)"
              for row in rows if not built[row["top"]]]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row in pool.map(lambda r: run_row(r, out, args.timeout), runnable):
            state = "pass" if row["passed"] else "FAIL"
            print(f"{state} {row['top']} {row['test']} {row['seed']} "
                  f"{row['seconds']:.0f} s", flush=True)
            if row["passed"] and row["data"] is not None:
                passed += 1
            else:
                failed.append(f"{row['top']} {row['test']} {row['seed']}")

    # Merge and report
    files = [str(row["data"]) for row in runnable if row.get("data")]
    merged = out / "merged.dat"
    if not files:
        sys.exit("coverage: no coverage files were written")
    subprocess.run(shlex.split(args.coverage_tool) + ["--write", str(merged)] + files,
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(shlex.split(args.coverage_tool) + ["--annotate", str(out / "annotated"),
                   str(merged)], check=True, stdout=subprocess.DEVNULL)
    table, holes = summarize(read_points(merged), root)
    print(report(table, holes, out), end="")
    print(f"coverage: {passed} rows passed, {len(failed)} failed, "
          f"{time.time() - start:.0f} s")
    if failed:
        for name in failed:
            print(f"coverage: failed row {name}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# mutant_run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Run the mutants of the selected units and print whether each was killed.

Each mutant is applied to a copy of rtl/ in <build>/<id>/ and its named test
runs there through `make regress`. Killed means the test failed. A build
error, a lost line or a wall-clock timeout is no kill and is shown as such.
The run fails on any mutant that is not killed and not waived; at most two
waivers are allowed, each with its reason.
"""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutant_draw import read_table, write_table  # noqa: E402

MAX_WAIVERS = 2


def read_waivers(path):
    waivers = {}
    if path and Path(path).is_file():
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            if line.startswith("#") or not line.strip():
                continue
            words = line.split("\t", 1)
            if len(words) != 2 or not words[1].strip():
                sys.exit(f"{path}:{number}: a waiver needs '<id><TAB><reason>'")
            waivers[words[0].strip()] = words[1].strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutant_run: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def run_test(root, test, build, timeout):
    """Run one '<tb_top> <test> <seed>' line in root; return (result, reason)."""
    build.mkdir(parents=True, exist_ok=True)
    listing = build / "regress.list"
    listing.write_text(test + "\n")
    command = ["make", "--no-print-directory", "regress", f"ROOT={root}",
               f"REGRESS_LIST={listing}", f"BUILD={build}", "JOBS=1",
               f"TEST_TIMEOUT={timeout}"]
    result = subprocess.run(command, capture_output=True, text=True)
    (build / "make.log").write_text(result.stdout + result.stderr)
    table = build / "test" / "results.tsv"
    if not table.is_file():
        return "NO-RESULT", "regression did not run"
    fields = table.read_text().splitlines()[1].split("\t")
    return fields[3], fields[4] if len(fields) > 4 else ""


def prepare(row, work):
    """Copy rtl/ beside a link to dv/ and apply the row; return the root or None."""
    root = work / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    shutil.copytree("rtl", root / "rtl")
    for shared in ("dv", "syn"):
        if Path(shared).exists():
            (root / shared).symlink_to(Path(shared).resolve())
    target = root / row["file"]
    if not target.is_file():
        return None
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        # The line may have moved; take it only where it is unique
        places = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if len(places) != 1:
            return None
        number = places[0]
        row["line"] = number
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))
    return root


def judge(row, work, timeout):
    root = prepare(row, work)
    if root is None:
        return "LINE-GONE", "the mutated line is not in the source"
    result, reason = run_test(root.resolve(), row["test"], (root / "build").resolve(), timeout)
    if result == "PASS":
        return "SURVIVED", ""
    if result == "FAIL" and reason == "build-error":
        return "BUILD-ERROR", reason
    if result == "FAIL" and reason == "timeout":
        return "TIMEOUT", reason
    if result == "FAIL":
        return "KILLED", reason
    return "NO-RESULT", reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers")
    parser.add_argument("--units", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall seconds per test")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows that do not build or whose line is gone")
    args = parser.parse_args()

    units = args.units.split()
    rows = read_table(args.table)
    selected = [r for r in rows if r["unit"] in units]
    if not selected:
        sys.exit(f"mutant_run: no mutant of units {units} in {args.table}")
    waivers = read_waivers(args.waivers)
    work = Path(args.build).resolve()

    # The named tests must pass on the unchanged sources first
    for test in sorted({r["test"] for r in selected}):
        result, reason = run_test(Path(".").resolve(), test,
                                  work / "reference" / test.replace(" ", "."), args.timeout)
        if result != "PASS":
            sys.exit(f"mutant_run: '{test}' does not pass on the unchanged sources "
                     f"({result} {reason}), so no mutant can be judged")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda r: judge(r, work, args.timeout), selected))

    width = max(len(f"{r['file']}:{r['line']}") for r in selected)
    print(f"{'id':<5} {'unit':<10} {'where':<{width}} {'kind':<8} {'test':<22} result")
    bad = 0
    pruned = []
    for row, (result, reason) in zip(selected, outcomes):
        note = ""
        if result == "KILLED":
            pass
        elif args.prune and result in ("BUILD-ERROR", "LINE-GONE"):
            pruned.append(row["id"])
            note = "  (row removed)"
        elif result == "SURVIVED" and row["id"] in waivers:
            note = f"  (waived: {waivers[row['id']]})"
        else:
            bad += 1
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<5} {row['unit']:<10} {where:<{width}} {row['kind']:<8} "
              f"{row['test']:<22} {result}{note}")

    if pruned:
        write_table(args.table, [r for r in rows if r["id"] not in pruned])
    killed = sum(1 for result, _ in outcomes if result == "KILLED")
    print(f"mutants: {killed} killed of {len(selected)}, {bad} not killed and not waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

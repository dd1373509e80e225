#!/usr/bin/env python3
# ============================================================================
# regress.py : Poppy regression runner and result table
# ============================================================================
"""Run every row of the regression lists on the simulator and judge the logs.

Rows, file lists and verdicts are those of scripts/verdict.py. Each testbench
is built once (poppy sim --lint-only) and its tests then run together through
poppy batch, which compiles once for all rows.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "scripts"))
from verdict import filelist_for, judge_log, listed_result, metrics, read_lists  # noqa: E402


def run_group(top, entries, root, out, jobs, timeout):
    """Build one testbench and run its rows; fill in status and log per entry."""
    work = out / ".batch" / top
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for entry in entries:
        entry["dir"] = out / f"{top}.{entry['test']}.{entry['seed']}"
        shutil.rmtree(entry["dir"], ignore_errors=True)
        entry["dir"].mkdir(parents=True)

    flist = filelist_for(top)
    if flist is None or not (root / flist).is_file():
        for entry in entries:
            entry["status"] = "NO-FILELIST"
            (entry["dir"] / "log").write_text(f"missing file list for {top}: {flist}\n")
        return

    # Build check, so that a compile error is told apart from a failing test
    build = subprocess.run(
        ["poppy", "sim", "--lint-only", "-f", flist, "--top", top],
        cwd=root, capture_output=True, text=True)
    (work / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        for entry in entries:
            entry["status"] = "BUILD-ERROR"
            (entry["dir"] / "log").write_text(build.stdout + build.stderr)
        return

    lanes = work / "lanes"
    lanes.write_text("".join(
        f"--seed {e['seed']} +TEST={e['test']}"
        + (f" --two-state=random:{e['seed']} --two-state-module lyr_pmc" if e["randstate"] else "")
        + "\n" for e in entries))
    batch_out = work / "out"
    cmd = ["poppy", "batch", "--plain", "--lanes", str(lanes.resolve()),
           "--out", str(batch_out.resolve()), "-j", str(jobs),
           "--timeout", str(timeout), "-f", flist, "--top", top]
    batch = subprocess.run(cmd, cwd=root, capture_output=True, text=True)
    (work / "batch.log").write_text(" ".join(cmd) + "\n" + batch.stdout + batch.stderr)

    records = {}
    records_file = batch_out / "records.txt"
    if records_file.is_file():
        for line in records_file.read_text().splitlines():
            words = line.split()
            if words and words[0].isdigit():
                records[int(words[0])] = " ".join(words[1:])

    for row, entry in enumerate(entries):
        record = records.get(row, "")
        row_dir = batch_out / "rows" / str(row)
        text = ""
        for name in ("stdout", "stderr"):
            part = row_dir / name
            if part.is_file():
                text += part.read_text(errors="replace")
        if record:
            (entry["dir"] / "log").write_text(text + f"\n# simulator record: {record}\n")
        if "timeout" in record:
            entry["status"] = "TIMEOUT"
        elif re.search(r"EXIT status=0\b", record):
            entry["status"] = "EXIT0"
        elif record:
            entry["status"] = "EXIT-FAIL"
        else:
            entry["status"] = "NO-RECORD"


def judge(entry):
    log = entry["dir"] / "log"
    if not log.is_file():
        return "FAIL", "no log", []
    text = log.read_text(errors="replace")
    found = metrics(text)
    status = entry["status"]
    if status in ("BUILD-ERROR", "NO-FILELIST", "TIMEOUT", "NO-RECORD"):
        return "FAIL", status.lower(), found
    verdict, reason = judge_log(text, status == "EXIT0")
    return verdict, reason, found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="append", required=True,
                        help="regression list; give several to run them together")
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="wall seconds per test")
    parser.add_argument("--results", help="also write a tab-separated result table here")
    args = parser.parse_args()

    if shutil.which("poppy") is None:
        sys.exit("regress: the simulator (poppy) is not on PATH")
    root = Path(args.root).resolve()
    out = Path(args.out).resolve()
    entries = read_lists(args.list, "regress")

    groups = {}
    for entry in entries:
        groups.setdefault(entry["top"], []).append(entry)
    for top, group in groups.items():
        run_group(top, group, root, out, args.jobs, args.timeout)

    # Result table
    rows = []
    failed = 0
    passed = 0
    for entry in entries:
        verdict, reason, metrics = judge(entry)
        result = listed_result(entry, verdict)
        if result == "FAIL":
            failed += 1
        elif result in ("PASS", "XPASS"):
            passed += 1
        entry["result"] = result
        entry["reason"] = reason
        rows.append((f"{entry['top']}.{entry['test']}", entry["seed"],
                     result + (f" ({reason})" if reason and result != "PASS" else ""),
                     "; ".join(m[len("METRIC "):] for m in metrics)))

    widths = [max(len(r[i]) for r in rows + [("test", "seed", "result", "")]) for i in range(3)]
    header = ("test", "seed", "result", "metrics")
    print()
    print("  ".join(h.ljust(w) for h, w in zip(header, widths)) + "  metrics")
    print("  ".join("-" * w for w in widths) + "  -------")
    for row in rows:
        print("  ".join(c.ljust(w) for c, w in zip(row, widths)) + "  " + row[3])
    known = sum(1 for e in entries if e["result"] == "KNOWN-FAIL")
    print()
    if known:
        print(f"known failures: {known}")
    print(f"regress: {passed} passed, {failed} failed")

    if args.results:
        with open(args.results, "w") as fh:
            fh.write("tb_top\ttest\tseed\tresult\treason\n")
            for e in entries:
                fh.write(f"{e['top']}\t{e['test']}\t{e['seed']}\t{e['result']}\t{e['reason']}\n")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

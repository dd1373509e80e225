#!/usr/bin/env python3
# ============================================================================
# regress.py : Poppy regression runner and result table
# ============================================================================
"""Run every row of the regression lists on the simulator and judge the logs.

Rows, file lists and verdicts are those of scripts/verdict.py. Each testbench
is checked once (poppy sim --lint-only), then every row runs as a batch of one
lane, so that each row holds one job slot (scripts/jobslots.py) and its wall
time is kept in row_seconds.tsv, which also orders the next run.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "scripts"))
import jobslots  # noqa: E402
from verdict import (design_module, filelist_for, judge_log, listed_result, metrics,  # noqa: E402
                     read_lists)


def build_check(top, root, work):
    """Compile one testbench without running it; returns an error text or None."""
    flist = filelist_for(top)
    if flist is None or not (root / flist).is_file():
        return f"missing file list for {top}: {flist}\n"
    work.mkdir(parents=True, exist_ok=True)
    build = subprocess.run(
        ["poppy", "sim", "--lint-only", "-f", flist, "--top", top],
        cwd=root, capture_output=True, text=True)
    (work / "build.log").write_text(build.stdout + build.stderr)
    return None if build.returncode == 0 else build.stdout + build.stderr


def run_row(entry, root, work, timeout):
    """Run one row as a batch of one lane, in a job slot; fills in status and seconds."""
    top = entry["top"]
    flist = filelist_for(top)
    lane = work / f"{entry['test']}.{entry['seed']}"
    shutil.rmtree(lane, ignore_errors=True)
    lane.mkdir(parents=True)
    lanes = lane / "lanes"
    lanes.write_text(f"--seed {entry['seed']} +TEST={entry['test']}"
                     + (f" --two-state=random:{entry['seed']}"
                        f" --two-state-module {design_module(top)}"
                        if entry["randstate"] else "") + "\n")
    batch_out = lane / "out"
    cmd = ["poppy", "batch", "--plain", "--lanes", str(lanes.resolve()),
           "--out", str(batch_out.resolve()), "-j", "1",
           "--timeout", str(timeout), "-f", flist, "--top", top]
    with jobslots.slots():
        start = time.monotonic()
        batch = subprocess.run(cmd, cwd=root, capture_output=True, text=True)
        entry["seconds"] = time.monotonic() - start
    (lane / "batch.log").write_text(" ".join(cmd) + "\n" + batch.stdout + batch.stderr)

    record = ""
    records_file = batch_out / "records.txt"
    if records_file.is_file():
        for line in records_file.read_text().splitlines():
            words = line.split()
            if words and words[0] == "0":
                record = " ".join(words[1:])
    text = ""
    for name in ("stdout", "stderr"):
        part = batch_out / "rows" / "0" / name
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
    return entry


def previous_seconds(path):
    """Row times of an earlier run, to start the longest rows first."""
    seconds = {}
    if path.is_file():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            try:
                seconds[tuple(fields[:3])] = float(fields[3])
            except (IndexError, ValueError):
                pass
    return seconds


def run_all(entries, root, out, jobs, timeout):
    """Check each testbench builds, then run every row, longest known first."""
    failed_builds = {}
    for top in sorted({entry["top"] for entry in entries}):
        error = build_check(top, root, out / ".batch" / top)
        if error:
            failed_builds[top] = error
    for entry in entries:
        entry["dir"] = out / f"{entry['top']}.{entry['test']}.{entry['seed']}"
        shutil.rmtree(entry["dir"], ignore_errors=True)
        entry["dir"].mkdir(parents=True)
        if entry["top"] in failed_builds:
            error = failed_builds[entry["top"]]
            entry["status"] = "NO-FILELIST" if error.startswith("missing file list") \
                else "BUILD-ERROR"
            (entry["dir"] / "log").write_text(error)

    seconds = previous_seconds(out / "row_seconds.tsv")
    pending = sorted((e for e in entries if "status" not in e),
                     key=lambda e: -seconds.get((e["top"], e["test"], e["seed"]), 0.0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        list(pool.map(lambda e: run_row(e, root, out / ".batch" / e["top"], timeout), pending))
    with (out / "row_seconds.tsv").open("w") as handle:
        handle.write("tb_top\ttest\tseed\tseconds\n")
        for entry in sorted(entries, key=lambda e: -e.get("seconds", 0.0)):
            if "seconds" in entry:
                handle.write(f"{entry['top']}\t{entry['test']}\t{entry['seed']}\t"
                             f"{entry['seconds']:.1f}\n")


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

    run_all(entries, root, out, args.jobs, args.timeout)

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
        seconds = f"{entry['seconds']:.0f} s" if "seconds" in entry else "-"
        rows.append((f"{entry['top']}.{entry['test']}", entry["seed"],
                     result + (f" ({reason})" if reason and result != "PASS" else ""),
                     seconds, "; ".join(m[len("METRIC "):] for m in metrics)))

    header = ("test", "seed", "result", "time")
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(4)]
    print()
    print("  ".join(h.ljust(w) for h, w in zip(header, widths)) + "  metrics")
    print("  ".join("-" * w for w in widths) + "  -------")
    for row in rows:
        print("  ".join(c.ljust(w) for c, w in zip(row[:4], widths)) + "  " + row[4])
    known = sum(1 for e in entries if e["result"] == "KNOWN-FAIL")
    print()
    if known:
        print(f"known failures: {known}")
    print(f"regress: {passed} passed, {failed} failed")

    if args.results:
        with open(args.results, "w") as fh:
            fh.write("tb_top\ttest\tseed\tresult\treason\tseconds\n")
            for e in entries:
                fh.write(f"{e['top']}\t{e['test']}\t{e['seed']}\t{e['result']}\t{e['reason']}\t"
                         f"{e.get('seconds', 0.0):.1f}\n")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

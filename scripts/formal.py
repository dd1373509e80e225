#!/usr/bin/env python3
# ============================================================================
# formal.py : run the SymbiYosys proofs and print their table
# ============================================================================
"""Run every row of the proof list as one SymbiYosys task.

List rows hold `<property> <unit> <sby file> <task> [xfail]`, and `#` starts a
comment. Engine, mode and depth are read from the sby file, so that the file
stays the one place that states them.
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

sys.path.insert(0, str(Path(__file__).resolve().parent))
import jobslots  # noqa: E402


# ----------------------------------------------------------------------------
# Table and sby files
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    with open(path) as fh:
        for number, line in enumerate(fh, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) not in (4, 5) or (len(words) == 5 and words[4] != "xfail"):
                sys.exit(f"{path}:{number}: expected '<property> <unit> <sby file> <task> [xfail]'")
            rows.append({
                "property": words[0],
                "unit": words[1],
                "sby": words[2],
                "task": words[3],
                "xfail": len(words) == 5,
            })
    return rows


def sby_settings(path, task):
    """Mode, depth and engine of one task, from the [options] and [engines] sections."""
    settings = {"mode": None, "depth": None, "engine": None}
    section = None
    names = {task}
    with open(path) as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            header = re.fullmatch(r"\[(\w+)\]", line)
            if header:
                section = header.group(1)
                continue
            # A task line may add tags that option and engine lines select by
            if section == "tasks":
                words = line.split()
                if words[0] == task:
                    names.update(words[1:])
                continue
            tasks = None
            match = re.match(r"([\w ]+):\s*(.*)", line)
            if match and section in ("options", "engines"):
                tasks = match.group(1).split()
                line = match.group(2)
            if tasks is not None and not names.intersection(tasks):
                continue
            if section == "options":
                key, _, value = line.partition(" ")
                if key in ("mode", "depth"):
                    settings[key] = value.strip()
            elif section == "engines" and settings["engine"] is None:
                settings["engine"] = line
    return settings


# ----------------------------------------------------------------------------
# One task
# ----------------------------------------------------------------------------
def run_task(row, formal_dir, build, timeout):
    # An explicit work folder keeps each task's status database to itself, so
    # tasks of one sby file can run side by side.
    name = os.path.splitext(os.path.basename(row["sby"]))[0]
    workdir = os.path.join(build, f"{name}_{row['task']}")
    log = f"{workdir}.log"
    status = "ERROR"
    # A proof by induction runs its base case and step side by side, so it
    # takes a second slot where one is free.
    wanted = 2 if row["mode"] == "prove" and row["engine"].startswith("smtbmc") else 1
    with jobslots.slots(wanted):
        start = time.monotonic()
        try:
            with open(log, "w") as fh:
                subprocess.run(["sby", "-f", "-d", workdir, row["sby"], row["task"]],
                               cwd=formal_dir, stdout=fh, stderr=subprocess.STDOUT,
                               timeout=timeout, check=False)
            status_file = os.path.join(workdir, "status")
            if os.path.exists(status_file):
                with open(status_file) as fh:
                    words = fh.read().split()
                    status = words[0] if words else "ERROR"
        except subprocess.TimeoutExpired:
            status = "TIMEOUT"
        row["seconds"] = time.monotonic() - start
    row["status"] = status
    row["log"] = log
    return row


def verdict(row):
    if row["xfail"]:
        return {"FAIL": "KNOWN-FAIL", "PASS": "XPASS"}.get(row["status"], "FAIL")
    return "PASS" if row["status"] == "PASS" else "FAIL"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=420)
    args = parser.parse_args()

    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            sys.exit(f"error: {tool} not found on PATH")

    formal_dir = os.path.dirname(os.path.abspath(args.table))
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    rows = read_table(args.table)
    for row in rows:
        path = os.path.join(formal_dir, row["sby"])
        if not os.path.exists(path):
            sys.exit(f"error: {path} missing")
        row.update(sby_settings(path, row["task"]))
        if row["mode"] not in ("prove", "bmc", "cover") or row["engine"] is None:
            sys.exit(f"error: {row['sby']} task {row['task']}: no mode or engine")
        if row["mode"] in ("bmc", "cover") and row["depth"] is None:
            sys.exit(f"error: {row['sby']} task {row['task']}: bounded run without a depth")

    # Longest proofs of the last run first
    times = os.path.join(build, "seconds.tsv")
    seconds = {}
    if os.path.exists(times):
        with open(times) as fh:
            for line in fh:
                words = line.split("\t")
                if len(words) == 2:
                    seconds[words[0]] = float(words[1])
    order = sorted(rows, key=lambda row: -seconds.get(row["property"], 0.0))

    begin = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda row: run_task(row, formal_dir, build, args.timeout), order))
    elapsed = time.monotonic() - begin
    with open(times, "w") as fh:
        for row in sorted(rows, key=lambda row: -row["seconds"]):
            fh.write(f"{row['property']}\t{row['seconds']:.1f}\n")

    # Result table
    lines = []
    for row in rows:
        if row["mode"] == "bmc":
            kind = f"bounded, depth {row['depth']}"
        elif row["mode"] == "cover":
            kind = f"reached within depth {row['depth']}"
        elif row["engine"].startswith("smtbmc") and row["depth"]:
            kind = f"unbounded, induction depth {row['depth']}"
        else:
            kind = "unbounded"
        result = verdict(row)
        if result != "PASS" and row["status"] != "FAIL":
            result += f" ({row['status'].lower()})"
        row["result"] = result
        lines.append((row["property"], row["unit"], row["engine"], kind, result,
                      f"{row['seconds']:.0f} s"))

    header = ("property", "unit", "engine", "proof", "result", "time")
    widths = [max(len(line[i]) for line in lines + [header]) for i in range(len(header))]
    print()
    print("  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip())
    print("  ".join("-" * w for w in widths))
    for line in lines:
        print("  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip())

    failed = [row for row in rows if row["result"].startswith("FAIL")]
    known = sum(1 for row in rows if row["result"] == "KNOWN-FAIL")
    passed = len(rows) - len(failed) - known
    print()
    for row in failed:
        print(f"log of {row['property']}: {row['log']}")
    if known:
        print(f"known failures: {known}")
    print(f"formal: {passed} passed, {len(failed)} failed, {elapsed:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

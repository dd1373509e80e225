#!/usr/bin/env python3
# ============================================================================
# vregress.py : regression rows on the Verilator build
# ============================================================================
"""Build each testbench once in Verilator and run regression rows on it.

Rows marked +RANDSTATE start every variable without an initial value from a
random value drawn from the row's seed. The build therefore always takes
--x-initial unique, and other rows run with zeros.
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import jobslots  # noqa: E402
from verdict import (filelist_for, judge_log, listed_result, metrics, read_lists,  # noqa: E402
                     row_name)


# ----------------------------------------------------------------------------
# Part log
# ----------------------------------------------------------------------------
def log_part(name, event, extra=""):
    """Write a line of the same form as scripts/part.sh."""
    load = Path("/proc/loadavg").read_text().split()[0]
    line = (f"part: {name} {event} {time.strftime('%H:%M:%S', time.gmtime())} load {load} "
            f"cores {len(os.sched_getaffinity(0))}{extra}")
    print(line, flush=True)
    if os.environ.get("PART_LOG"):
        with open(os.environ["PART_LOG"], "a") as handle:
            handle.write(line + "\n")


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".f", ".c", ".h", ".cpp", ".vlt")
EVERY_CYCLE = re.compile(r"^void \w+___(?:ico|act|nba)_(?:sequent|comb)__", re.M)


def fingerprint(command, cxx_opt):
    """Digest of a build's command and of every source it may read."""
    digest = hashlib.sha256("\0".join(command + [cxx_opt]).encode())
    for folder in ("rtl", "dv"):
        for path in sorted(Path(folder).rglob("*")):
            if path.suffix in SOURCE_SUFFIXES and path.is_file():
                digest.update(path.as_posix().encode() + b"\0" + path.read_bytes())
    for path in command:
        if path.endswith(".vlt") and Path(path).is_file():
            digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def build_command(top, out, verilator, flags, extra):
    obj = out / top / "obj"
    return shlex.split(verilator) + shlex.split(flags) + ["--x-initial", "unique"] + \
        [str(item) for item in extra] + ["-Mdir", str(obj), "-f", filelist_for(top) or "",
                                         "--top-module", top]


def reusable_build(top, out, verilator, flags, cxx_opt, extra=(), global_opt=None):
    """True when the last build of top was made from the same command and sources."""
    stamp = out / top / "build.stamp"
    binary = out / top / "obj" / f"V{top}"
    if not (stamp.is_file() and binary.is_file()):
        return False
    command = build_command(top, out, verilator, flags, extra)
    return stamp.read_text().strip() == fingerprint(command, f"{cxx_opt} {global_opt or cxx_opt}")


def build(top, out, verilator, flags, cxx_opt, jobs, extra=(), global_opt=None):
    """Verilate and compile one testbench; returns (top, built)."""
    global_opt = global_opt or cxx_opt
    obj = out / top / "obj"
    (out / top / "build.stamp").unlink(missing_ok=True)
    shutil.rmtree(out / top / "runs", ignore_errors=True)
    if obj.exists():
        shutil.rmtree(obj)
    obj.mkdir(parents=True)
    log = out / top / "build.log"
    prefix = f"V{top}"
    filelist = filelist_for(top)
    if filelist is None or not Path(filelist).is_file():
        log.write_text(f"no file list for {top}: {filelist}\n")
        return top, False
    command = build_command(top, out, verilator, flags, extra)
    stamp = fingerprint(command, f"{cxx_opt} {global_opt}")
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        with jobslots.slots(first=True):
            if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode:
                return top, False

        # The testbench module's test process is one coroutine of several
        # megabytes, which takes four to nine minutes to compile at -O1. The
        # files that hold only that process are compiled without optimisation,
        # against the unoptimised precompiled header. The testbench's clocked
        # and combinational blocks run every cycle, so their files stay at -O1.
        unoptimised = sorted(path.with_suffix(".o").name
                             for path in obj.glob(f"{prefix}_{top}__[0-9]*.cpp")
                             if not path.stem.endswith("__Slow") and
                             not EVERY_CYCLE.search(path.read_text(errors="replace")))
        # Each compile waits for a job slot, ahead of the other runners, because
        # this build and its rows are the longest path of a check.
        slot = f"{sys.executable} {Path(__file__).resolve().parent / 'jobslots.py'} --first"
        rules = [f"include {prefix}.mk", f"OPT_FAST   = {cxx_opt}", "OPT_SLOW   =",
                 f"OPT_GLOBAL = {global_opt}", f"OBJCACHE   = {slot}"]
        if unoptimised:
            names = " ".join(unoptimised)
            rules += [f"{names}: OPT_FAST = $(OPT_SLOW)",
                      f"{names}: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                      f"{names}: {prefix}__pch.h.slow.gch"]
        (obj / "rows.mk").write_text("\n".join(rules) + "\n")
        command = ["make", "-C", str(obj), "-f", "rows.mk", "-j", str(jobs), prefix]
        handle.write(" ".join(command) + "\n")
        handle.flush()
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    built = status == 0 and (obj / prefix).is_file()
    if built:
        (out / top / "build.stamp").write_text(stamp + "\n")
    return top, built


def timed_build(top, *arguments):
    name = f"verilator-build-{top}"
    log_part(name, "started")
    start = time.time()
    result = build(top, *arguments)
    log_part(name, "ended", f" after {time.time() - start:.0f} s exit {0 if result[1] else 1}")
    return result


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def row_folder(row, out):
    return out / row["top"] / "runs" / f"{row['test']}.{row['seed']}"


def reuse_row(row, out, outputs):
    """Take the verdict of an earlier run of the row, if it and its outputs exist."""
    run_dir = row_folder(row, out)
    verdict = run_dir / "verdict.json"
    if not verdict.is_file() or not all((run_dir / name).is_file() for name in outputs):
        return False
    try:
        kept = json.loads(verdict.read_text())
        row.update({key: kept[key] for key in ("result", "reason", "metrics", "seconds")})
    except (ValueError, KeyError):
        return False
    row["run_dir"] = run_dir
    row["reused"] = True
    return True


def run_row(row, out, timeout, plusargs=(), deadline=None):
    """Run one row; fills in result, seconds and run_dir.

    A row whose turn comes after the deadline is left out and gets no run_dir.
    """
    if deadline is not None and time.time() > deadline:
        return row
    run_dir = row_folder(row, out)
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    binary = (out / row["top"] / "obj" / f"V{row['top']}").resolve()
    command = [str(binary), f"+TEST={row['test']}", f"+verilator+seed+{row['seed']}",
               f"+verilator+rand+reset+{2 if row['randstate'] else 0}"]
    command += [argument.format(run_dir=run_dir) for argument in plusargs]
    with jobslots.slots():
        start = time.time()
        try:
            result = subprocess.run(command, capture_output=True, text=True, errors="replace",
                                    timeout=timeout)
            text = result.stdout + result.stderr
            status = result.returncode
        except subprocess.TimeoutExpired as expired:
            text = expired.stdout or ""
            text = text.decode(errors="replace") if isinstance(text, bytes) else text
            text += "\nvregress: timeout\n"
            status = None
        row["seconds"] = time.time() - start
    (run_dir / "log").write_text(" ".join(command) + "\n" + text + f"\n# exit status {status}\n")
    if status is None:
        verdict, row["reason"] = "TIMEOUT", "timeout"
    else:
        verdict, row["reason"] = judge_log(text, status == 0)
    row["result"] = listed_result(row, verdict)
    row["metrics"] = metrics(text)
    row["run_dir"] = run_dir
    (run_dir / "verdict.json").write_text(json.dumps(
        {key: row[key] for key in ("result", "reason", "metrics", "seconds")}) + "\n")
    return row


def previous_seconds(path):
    seconds = {}
    if path.is_file():
        for raw in path.read_text().splitlines()[1:]:
            fields = raw.split("\t")
            if len(fields) >= 3:
                try:
                    seconds[fields[0]] = float(fields[2])
                except ValueError:
                    pass
    return seconds


def build_and_run(rows, out, args, extra=(), plusargs=(), outputs=()):
    """Build every testbench the rows name, then run the rows, longest first.

    Returns {top: built}. A row starts as soon as its testbench is built. With
    args.resume a build made from the same command and sources is kept, and so
    is every row of it that left its verdict and outputs.
    """
    tops = sorted({row["top"] for row in rows})
    seconds = previous_seconds(out / "rows.tsv")
    rows.sort(key=lambda row: -seconds.get(row_name(row), 0.0))
    deadline = time.time() + args.budget if args.budget else None
    built = {}
    lock = threading.Lock()
    start = time.time()

    def kept(top):
        future = concurrent.futures.Future()
        future.set_result((top, (out / top / "obj" / f"V{top}").is_file()))
        return future

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as runner, \
            concurrent.futures.ThreadPoolExecutor(len(tops)) as builder:
        builds = []
        for top in tops:
            if args.no_build or (args.resume and reusable_build(top, out, args.verilator,
                                                                args.build_flags, args.cxx_opt,
                                                                extra, args.cxx_opt_global)):
                builds.append(kept(top))
            else:
                builds.append(builder.submit(timed_build, top, out, args.verilator,
                                             args.build_flags, args.cxx_opt, args.jobs, extra,
                                             args.cxx_opt_global))
        started = []
        for future in concurrent.futures.as_completed(builds):
            top, status = future.result()
            built[top] = status
            print(f"build {top}: {'ok' if status else 'FAILED'} {time.time() - start:.0f} s",
                  flush=True)
            for row in rows:
                if row["top"] != top or not status:
                    continue
                if args.resume and reuse_row(row, out, outputs):
                    continue
                started.append(runner.submit(run_row, row, out, args.timeout, plusargs,
                                             deadline))
        for future in concurrent.futures.as_completed(started):
            row = future.result()
            if "result" not in row:
                continue
            with lock:
                print(f"{row['result']:10s} {row_name(row)} {row['seconds']:.0f} s", flush=True)
    with (out / "rows.tsv").open("w") as handle:
        handle.write("row\tresult\tseconds\n")
        for row in rows:
            if "result" in row:
                handle.write(f"{row_name(row)}\t{row['result']}\t{row['seconds']:.1f}\n")
    return built


def add_arguments(parser):
    parser.add_argument("--list", action="append", required=True,
                        help="regression list; give several to run them together")
    parser.add_argument("--build", required=True, help="build and run folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall seconds per row")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--build-flags", required=True)
    parser.add_argument("--cxx-opt", default="-O1")
    parser.add_argument("--cxx-opt-global", help="for the Verilator runtime (default --cxx-opt)")
    parser.add_argument("--no-build", action="store_true", help="reuse the last build")
    parser.add_argument("--resume", action="store_true",
                        help="keep an unchanged build and the rows already run on it")
    parser.add_argument("--budget", type=int, default=0,
                        help="start no row after this many seconds (0: no limit)")


def read_rows(lists):
    return read_lists(lists, "vregress")


# ----------------------------------------------------------------------------
# Result table
# ----------------------------------------------------------------------------
def report(rows, built, out, results=None):
    """Print the result table and write it to results; return (passed, failed)."""
    failed = 0
    passed = 0
    known = 0
    lines = []
    for row in rows:
        if not built.get(row["top"]):
            row["result"] = "FAIL"
            row["reason"] = "no build"
            note = f" (no build, see {out / row['top'] / 'build.log'})"
        elif "result" not in row:
            row["result"] = "NOT-RUN"
            row["reason"] = "left for a later run"
            note = ""
        else:
            note = ""
        failed += row["result"] in ("FAIL", "TIMEOUT", "NOT-RUN")
        passed += row["result"] in ("PASS", "XPASS")
        known += row["result"] == "KNOWN-FAIL"
        found = "; ".join(m[len("METRIC "):] for m in row.get("metrics", []))
        lines.append((f"{row['top']}.{row['test']}", row["seed"], row["result"] + note, found))
    widths = [max(len(line[i]) for line in lines + [("test", "seed", "result", "")])
              for i in range(3)]
    print()
    print("  ".join(h.ljust(w) for h, w in zip(("test", "seed", "result"), widths)) + "  metrics")
    print("  ".join("-" * w for w in widths) + "  -------")
    for line in lines:
        print("  ".join(c.ljust(w) for c, w in zip(line, widths)) + "  " + line[3])
    print()
    if known:
        print(f"known failures: {known}")

    if results:
        with open(results, "w") as handle:
            handle.write("tb_top\ttest\tseed\tresult\treason\n")
            for row in rows:
                handle.write(f"{row['top']}\t{row['test']}\t{row['seed']}\t{row['result']}\t"
                             f"{row.get('reason', '')}\n")
    return passed, failed


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    add_arguments(parser)
    parser.add_argument("--results", help="also write a tab-separated result table here")
    args = parser.parse_args()

    start = time.time()
    for tool in (shlex.split(args.verilator)[0], "make"):
        if shutil.which(tool) is None:
            sys.exit(f"vregress: {tool} is not on PATH")
    out = Path(args.build)
    out.mkdir(parents=True, exist_ok=True)
    rows = read_rows(args.list)
    order = [row_name(row) for row in rows]
    built = build_and_run(rows, out, args)
    rows.sort(key=lambda row: order.index(row_name(row)))

    passed, failed = report(rows, built, out, args.results)
    print(f"vregress: {passed} passed, {failed} failed, {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

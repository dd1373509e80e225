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
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from verdict import (filelist_for, judge_log, listed_result, metrics, read_lists,  # noqa: E402
                     row_name)


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build(top, out, verilator, flags, cxx_opt, jobs, extra=()):
    """Verilate and compile one testbench; returns (top, built)."""
    obj = out / top / "obj"
    if obj.exists():
        shutil.rmtree(obj)
    obj.mkdir(parents=True)
    log = out / top / "build.log"
    prefix = f"V{top}"
    filelist = filelist_for(top)
    if filelist is None or not Path(filelist).is_file():
        log.write_text(f"no file list for {top}: {filelist}\n")
        return top, False
    command = shlex.split(verilator) + shlex.split(flags) + ["--x-initial", "unique"] + \
        [str(item) for item in extra] + ["-Mdir", str(obj), "-f", filelist, "--top-module", top]
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode:
            return top, False

        # The testbench module's own files hold its test process as one coroutine
        # of several megabytes, which takes four to nine minutes to compile at
        # -O1. They are compiled without optimisation, against the unoptimised
        # precompiled header.
        unoptimised = sorted(path.with_suffix(".o").name
                             for path in obj.glob(f"{prefix}_{top}__[0-9]*.cpp")
                             if not path.stem.endswith("__Slow"))
        rules = [f"include {prefix}.mk", f"OPT_FAST   = {cxx_opt}", "OPT_SLOW   =",
                 f"OPT_GLOBAL = {cxx_opt}"]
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
    return top, status == 0 and (obj / prefix).is_file()


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def run_row(row, out, timeout, plusargs=()):
    """Run one row; fills in result, seconds and run_dir."""
    run_dir = out / row["top"] / "runs" / f"{row['test']}.{row['seed']}"
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    binary = (out / row["top"] / "obj" / f"V{row['top']}").resolve()
    command = [str(binary), f"+TEST={row['test']}", f"+verilator+seed+{row['seed']}",
               f"+verilator+rand+reset+{2 if row['randstate'] else 0}"]
    command += [argument.format(run_dir=run_dir) for argument in plusargs]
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
    (run_dir / "log").write_text(" ".join(command) + "\n" + text + f"\n# exit status {status}\n")
    if status is None:
        verdict, row["reason"] = "TIMEOUT", "timeout"
    else:
        verdict, row["reason"] = judge_log(text, status == 0)
    row["result"] = listed_result(row, verdict)
    row["metrics"] = metrics(text)
    row["seconds"] = time.time() - start
    row["run_dir"] = run_dir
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


def build_and_run(rows, out, args, extra=(), plusargs=()):
    """Build every testbench the rows name, then run the rows, longest first.

    Returns {top: built}. A row starts as soon as its testbench is built.
    """
    tops = sorted({row["top"] for row in rows})
    seconds = previous_seconds(out / "rows.tsv")
    rows.sort(key=lambda row: -seconds.get(row_name(row), 0.0))
    built = {}
    lock = threading.Lock()
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as runner, \
            concurrent.futures.ThreadPoolExecutor(len(tops)) as builder:
        if args.no_build:
            builds = [concurrent.futures.Future() for _ in tops]
            for top, future in zip(tops, builds):
                future.set_result((top, (out / top / "obj" / f"V{top}").is_file()))
        else:
            builds = [builder.submit(build, top, out, args.verilator, args.build_flags,
                                     args.cxx_opt, args.jobs, extra) for top in tops]
        started = []
        for future in concurrent.futures.as_completed(builds):
            top, status = future.result()
            built[top] = status
            print(f"build {top}: {'ok' if status else 'FAILED'} {time.time() - start:.0f} s",
                  flush=True)
            for row in rows:
                if row["top"] == top and status:
                    started.append(runner.submit(run_row, row, out, args.timeout, plusargs))
        for future in concurrent.futures.as_completed(started):
            row = future.result()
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
    parser.add_argument("--no-build", action="store_true", help="reuse the last build")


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
        else:
            note = ""
        failed += row["result"] in ("FAIL", "TIMEOUT")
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

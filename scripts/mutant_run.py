#!/usr/bin/env python3
# ============================================================================
# mutant_run.py : apply each mutant to a copy and judge it
# ============================================================================
"""Run the mutants of the selected units and print whether each was killed.

Each mutant is applied to a copy of rtl/ in <build>/<id>/ and its named test
runs there through `make regress`. Killed means the test failed. A build
error, a lost line or a wall-clock timeout is no kill and is shown as such.
Every named test runs first on the unchanged sources, and a mutant whose test
fails there is not judged and fails the run.

A mutant listed in the equivalence table is not simulated. An eqy proof, or
an sby miter where eqy's partitions cannot hold the argument, compares the
unchanged sources (gold) with the copy (gate) instead, and only a complete
pass counts. A failed or undecided proof, a timeout or a missing
tool fails the run.

The run fails on any mutant that is not killed, not proved equivalent and not
waived; at most two waivers are allowed, each with its reason.
"""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import jobslots  # noqa: E402
from mutant_draw import read_table, write_table  # noqa: E402

MAX_WAIVERS = 2
EQY = os.environ.get("EQY", "eqy")
SBY = os.environ.get("SBY", "sby")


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


def read_equivalent(path, known):
    """Return {id: (reason, config)} from '<id> <reason> <config>' rows."""
    equivalent = {}
    if not path or not Path(path).is_file():
        return equivalent
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        words = [w.strip() for w in line.split("\t")]
        if len(words) != 3 or not all(words):
            sys.exit(f"{path}:{number}: a row needs '<id><TAB><reason><TAB><config>'")
        name, reason, config = words
        if name not in known:
            sys.exit(f"{path}:{number}: {name} is not in the mutant table")
        if not Path(config).is_file():
            sys.exit(f"{path}:{number}: {config} does not exist")
        equivalent[name] = (reason, Path(config).resolve())
    return equivalent


def run_proof(root, config, jobs, timeout):
    """Prove the copy in root equal to the sources; return (result, reason).

    An eqy config is run by eqy. An sby config holds its own miter and is run
    by SymbiYosys, which must end in a pass.
    """
    tool = SBY if config.suffix == ".sby" else EQY
    if shutil.which(tool) is None:
        return "NO-TOOL", f"{tool} not found"

    # The configs read gold/ and gate/ relative to the working folder
    place = root / "eqy"
    shutil.rmtree(place, ignore_errors=True)
    place.mkdir()
    (place / "gold").symlink_to(Path(".").resolve())
    (place / "gate").symlink_to(root.resolve())
    if tool == SBY:
        return run_sby_proof(place, config, timeout)

    # eqy runs its partitions through make, so a timeout ends the whole group
    command = [EQY, "-f", "-j", str(jobs), "-d", "proof", str(config)]
    with subprocess.Popen(command, cwd=place, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            log, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "TIMEOUT", f"no answer in {timeout} s"
    (place / "eqy.log").write_text(log)
    if process.returncode == 0 and "Successfully proved designs equivalent" in log:
        return "PROVED", ""
    if "DONE (FAIL" in log:
        return "NOT-PROVED", f"failed or undecided partitions, see {place / 'eqy.log'}"
    return "NO-RESULT", f"eqy exit {process.returncode}, see {place / 'eqy.log'}"


def run_sby_proof(place, config, timeout):
    """Run an sby miter from a copy beside gold/ and gate/."""
    local = place / config.name
    shutil.copy(config, local)
    command = [SBY, "-f", "-d", "proof", local.name]
    with subprocess.Popen(command, cwd=place, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            log, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "TIMEOUT", f"no answer in {timeout} s"
    (place / "sby.log").write_text(log)
    status = place / "proof" / "status"
    words = status.read_text().split() if status.is_file() else []
    if process.returncode == 0 and words[:1] == ["PASS"]:
        return "PROVED", ""
    if words[:1] in (["FAIL"], ["UNKNOWN"]):
        return "NOT-PROVED", f"proof {words[0].lower()}, see {place / 'sby.log'}"
    return "NO-RESULT", f"sby exit {process.returncode}, see {place / 'sby.log'}"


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
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv",
                        help="mutants proved equivalent instead of simulated")
    parser.add_argument("--units", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall seconds per test")
    parser.add_argument("--proof-timeout", type=int, default=1800, help="wall seconds per proof")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows that do not build or whose line is gone")
    args = parser.parse_args()

    units = args.units.split()
    rows = read_table(args.table)
    selected = [r for r in rows if r["unit"] in units]
    if not selected:
        sys.exit(f"mutant_run: no mutant of units {units} in {args.table}")
    waivers = read_waivers(args.waivers)
    equivalent = read_equivalent(args.equivalent, {r["id"] for r in rows})
    work = Path(args.build).resolve()
    proved = [r for r in selected if r["id"] in equivalent]
    tested = [r for r in selected if r["id"] not in equivalent]

    # The named tests must pass on the unchanged sources first
    references = sorted({r["test"] for r in tested})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda t: run_test(Path(".").resolve(), t, work / "reference" / t.replace(" ", "."),
                               args.timeout), references))
    # A row whose test fails there cannot be judged, and counts against the run
    broken = {t for t, r in zip(references, results) if r[0] != "PASS"}
    for test, (result, reason) in zip(references, results):
        if test in broken:
            print(f"mutant_run: '{test}' does not pass on the unchanged sources ({result} {reason})")

    # Proofs and simulations share one pool, proofs first because the longest
    # of them sets the run time. Each proof gets two of the jobs.
    outcomes = {}
    for row in tested:
        if row["test"] in broken:
            outcomes[row["id"]] = ("NO-RESULT", "the test fails on the unchanged sources")
    runnable = [r for r in tested if r["test"] not in broken]

    def prove(row):
        root = prepare(row, work)
        if root is None:
            return ("LINE-GONE", "the mutated line is not in the source")
        with jobslots.slots(2) as held:
            start = time.monotonic()
            outcome = run_proof(root, equivalent[row["id"]][1], held or 2,
                                args.proof_timeout)
            row["seconds"] = time.monotonic() - start
        return outcome

    def test(row):
        start = time.monotonic()
        outcome = judge(row, work, args.timeout)
        row["seconds"] = time.monotonic() - start
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {r["id"]: pool.submit(prove, r) for r in proved}
        futures.update({r["id"]: pool.submit(test, r) for r in runnable})
        outcomes.update({key: future.result() for key, future in futures.items()})
    outcomes = [outcomes[r["id"]] for r in selected]

    width = max(len(f"{r['file']}:{r['line']}") for r in selected)
    print(f"{'id':<5} {'unit':<10} {'where':<{width}} {'kind':<8} {'test':<22} {'time':>6}  result")
    bad = 0
    pruned = []
    for row, (result, reason) in zip(selected, outcomes):
        note = ""
        if result == "KILLED":
            pass
        elif result == "PROVED":
            note = f"  (equivalent: {equivalent[row['id']][0]})"
        elif args.prune and result in ("BUILD-ERROR", "LINE-GONE"):
            pruned.append(row["id"])
            note = "  (row removed)"
        elif result == "SURVIVED" and row["id"] in waivers:
            note = f"  (waived: {waivers[row['id']]})"
        else:
            bad += 1
            note = f"  ({reason})" if reason else ""
        where = f"{row['file']}:{row['line']}"
        seconds = f"{row['seconds']:.0f} s" if "seconds" in row else "-"
        print(f"{row['id']:<5} {row['unit']:<10} {where:<{width}} {row['kind']:<8} "
              f"{row['test']:<22} {seconds:>6}  {result}{note}")

    if pruned:
        write_table(args.table, [r for r in rows if r["id"] not in pruned])
    killed = sum(1 for result, _ in outcomes if result == "KILLED")
    equal = sum(1 for result, _ in outcomes if result == "PROVED")
    print(f"mutants: {killed} killed and {equal} proved equivalent of {len(selected)}, "
          f"{bad} neither and not waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# coverage.py : RTL line, branch and cover-point coverage
# ============================================================================
"""Line, branch and cover-point coverage of the RTL over the regression lists."""

import argparse
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import vregress  # noqa: E402
from verdict import row_name  # noqa: E402

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_STATEMENT = re.compile(r"(?:\b(?P<label>\w+)\s*:\s*)?(?P<keyword>\bcover\s+property\b)")

KINDS = ("line", "branch", "expr")
GATED = ("line", "branch")

# Only the RTL is instrumented. The checkers keep their cover properties,
# which the tool records even where line coverage is off.
UNCOVERED_SOURCES = ("dv/*", "rtl/sva/*", "rtl/macro_models/*")
COVER_FOLDERS = ("rtl/sva", "dv/tb")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def parse_waivers(path):
    """Rows of file, line, point, source text or label, reason."""
    waivers = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        where = f"{path}:{number}"
        if len(fields) != 5 or not all(field.strip() for field in fields):
            sys.exit(f"{where}: expected five tab-separated fields")
        name, line, point, text, reason = (field.strip() for field in fields)
        kind, _, comment = point.partition(":")
        if kind == "file":
            if line != "-":
                sys.exit(f"{where}: a file row takes '-' for its line")
        elif kind in KINDS and line.isdigit():
            line = int(line)
        else:
            # Every cover point of the test plan must be hit, so none is excluded
            sys.exit(f"{where}: point must be line, branch or expr (with an optional "
                     f":comment) at a line number, or file at '-'")
        waivers.append({"where": where, "file": name, "line": line, "kind": kind,
                        "comment": comment, "text": text, "reason": reason,
                        "points": 0, "hit": 0, "moved": None})
    return waivers


def rtl_modules(filelist):
    """RTL files of the file list that define a module."""
    names = []
    for raw in Path(filelist).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line.endswith(".sv") and re.search(r"^\s*module\b", Path(line).read_text(), re.M):
            names.append(line)
    return names


def cover_statements(root):
    """{(file, label): line} for every cover property of the checkers and testbench."""
    found = {}
    for path in sorted(path for folder in COVER_FOLDERS for path in (root / folder).rglob("*.sv")):
        text = path.read_text()
        for match in COVER_STATEMENT.finditer(text):
            line = text.count("\n", 0, match.start("keyword")) + 1
            found[(path.relative_to(root).as_posix(), match.group("label") or "cover")] = line
    return found


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def write_config(out):
    config = out / "coverage.vlt"
    config.write_text("`verilator_config\n" + "".join(
        f'coverage_off -file "{pattern}"\n' for pattern in UNCOVERED_SOURCES))
    return config


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
def read_points(path):
    """{(file, line, column, type, comment): count}, summed over instances."""
    points = defaultdict(int)
    unparsed = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = POINT_LINE.match(raw)
        fields = {}
        if match:
            for item in match.group(1).split("\x01"):
                key, separator, value = item.partition("\x02")
                if separator:
                    fields[key] = value
        if not match or not fields.get("f") or not fields.get("l", "").isdigit() or \
                not fields.get("t"):
            unparsed.append(f"{path}:{number}: {raw[:120]!r}")
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
               fields.get("o", ""))
        points[key] += int(match.group(2))
    return points, unparsed


def relative_name(name, root):
    path = Path(name)
    if not path.is_absolute():
        return path.as_posix()
    try:
        return path.resolve().relative_to(root).as_posix()
    except ValueError:
        return None


def counted(name):
    return name is not None and name.startswith("rtl/") and not name.startswith(
        ("rtl/sva/", "rtl/macro_models/"))


def place_waivers(waivers, root, problems):
    """Check each row's source text at its line; follow a line that moved."""
    for waiver in waivers:
        if waiver["kind"] == "file":
            continue
        path = root / waiver["file"]
        if not path.is_file():
            problems.append(f"{waiver['where']}: {waiver['file']} is gone")
            waiver["line"] = None
            continue
        lines = path.read_text().splitlines()
        line = waiver["line"]
        if line <= len(lines) and waiver["text"] in lines[line - 1]:
            continue
        found = [number for number, text in enumerate(lines, 1) if waiver["text"] in text]
        if len(found) == 1:
            waiver["moved"] = found[0]
            waiver["line"] = found[0]
        else:
            problems.append(f"{waiver['where']}: '{waiver['text']}' is not at "
                            f"{waiver['file']}:{line}")
            waiver["line"] = None


def waiver_for(waivers, name, line, kind, comment):
    for waiver in waivers:
        if waiver["file"] == name and waiver["line"] == line and waiver["kind"] == kind and \
                waiver["comment"] in ("", comment):
            return waiver
    return None


def summarize(points, root, waivers):
    table = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    holes = defaultdict(list)
    covers = {}
    for (name, line, column, kind, comment), count in points.items():
        name = relative_name(name, root)
        if kind == "user" and name and name.startswith(tuple(f"{f}/" for f in COVER_FOLDERS)):
            cover = covers.setdefault((name, comment), {"line": line, "count": 0})
            cover["count"] += count
            continue
        if not counted(name) or kind not in KINDS:
            continue
        waiver = waiver_for(waivers, name, line, kind, comment)
        if waiver:
            waiver["points"] += 1
            waiver["hit"] += count > 0
            continue
        cell = table[name][kind]
        cell[1] += 1
        if count > 0:
            cell[0] += 1
        else:
            holes[name].append((line, kind, comment))
    return table, holes, covers


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(cell):
    hit, total = cell
    return "-" if total == 0 else f"{100.0 * hit / total:5.1f} % ({hit}/{total})"


def ratio(cell):
    return 100.0 * cell[0] / cell[1] if cell[1] else 0.0


def file_table(table):
    header = f"{'file':34s}" + "".join(f"{kind:>22s}" for kind in KINDS)
    lines = ["RTL coverage", "", header, "-" * len(header)]
    totals = {kind: [0, 0] for kind in KINDS}
    for name in sorted(table):
        lines.append(f"{name:34s}" + "".join(f"{percent(table[name][k]):>22s}" for k in KINDS))
        for kind in KINDS:
            totals[kind][0] += table[name][kind][0]
            totals[kind][1] += table[name][kind][1]
    lines.append("-" * len(header))
    lines.append(f"{'total':34s}" + "".join(f"{percent(totals[k]):>22s}" for k in KINDS))
    return lines, totals


def cover_table(covers):
    lines = ["Cover points", "", f"{'file':28s} {'line':>5s}  {'cover point':28s} "
             f"{'hits':>10s}  state", "-" * 86]
    unhit = []
    for (name, label), cover in sorted(covers.items()):
        if cover["count"] > 0:
            state = "hit"
        else:
            state = "UNHIT"
            unhit.append(f"{name}:{cover['line']}: {label} never hit")
        lines.append(f"{name:28s} {cover['line']:5d}  {label:28s} {cover['count']:10d}  {state}")
    return lines, unhit


def waiver_table(waivers):
    lines = ["Exclusions", ""]
    for waiver in waivers:
        where = f"{waiver['file']}:{waiver['line']}" if waiver["kind"] in KINDS else \
            f"{waiver['file']} {waiver['text']}"
        point = waiver["kind"] + (f":{waiver['comment']}" if waiver["comment"] else "")
        note = f" (listed at line {waiver['where'].rsplit(':', 1)[1]} of the file, moved)" \
            if waiver["moved"] else ""
        hit = f", {waiver['hit']} hit" if waiver["hit"] else ""
        lines.append(f"{where:44s} {point:16s} {waiver['points']} points{hit}{note}")
    return lines


def covers_by_row(rows, root):
    """Cover points each row hits, to choose the rows that reach them."""
    lines = []
    for row in rows:
        if not row["data"]:
            continue
        points, _ = read_points(row["data"])
        labels = sorted({comment for (name, _, _, kind, comment), count in points.items()
                         if kind == "user" and count > 0 and
                         (relative_name(name, root) or "").startswith(
                             tuple(f"{f}/" for f in COVER_FOLDERS))})
        lines.append(f"{row_name(row)}\t{' '.join(labels)}")
    return lines


def row_table(rows):
    lines = ["Rows not passing in this build", ""]
    for row in rows:
        if row["result"] not in ("PASS", "KNOWN-FAIL"):
            lines.append(f"{row_name(row):50s} {row['result']}")
    known = sum(row["result"] == "KNOWN-FAIL" for row in rows)
    lines.append(f"({known} rows marked xfail failed as listed; their coverage is counted)")
    return lines


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    vregress.add_arguments(parser)
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    parser.add_argument("--rtl-list", default="rtl/lyr_pmc.f")
    parser.add_argument("--waivers", default="dv/coverage_waivers.tsv")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--results", help="also write a tab-separated result table here")
    args = parser.parse_args()

    start = time.time()
    root = Path.cwd().resolve()
    out = Path(args.build)
    out.mkdir(parents=True, exist_ok=True)
    for tool in (shlex.split(args.verilator)[0], shlex.split(args.coverage_tool)[0], "make"):
        if shutil.which(tool) is None:
            sys.exit(f"coverage: {tool} is not on PATH")
    rows = vregress.read_rows(args.list)
    order = [row_name(row) for row in rows]
    waivers = parse_waivers(args.waivers)
    problems = []

    # Build each testbench and start its rows as soon as it is built
    config = write_config(out)
    built = vregress.build_and_run(rows, out, args, extra=[config],
                                   plusargs=["+verilator+coverage+file+{run_dir}/coverage.dat"],
                                   outputs=["coverage.dat"])
    rows.sort(key=lambda row: order.index(row_name(row)))
    for top, status in sorted(built.items()):
        if not status:
            problems.append(f"testbench {top} did not build, see {out / top / 'build.log'}")
    ran = [row for row in rows if "run_dir" in row]
    reused = sum(1 for row in ran if row.get("reused"))
    passed, failed = vregress.report(rows, built, out, args.results)
    print(f"rows: {passed} passed, {failed} failed, {reused} taken from an earlier run")
    for row in ran:
        row["data"] = row["run_dir"] / "coverage.dat"
        if not row["data"].is_file():
            row["data"] = None
            problems.append(f"row {row_name(row)} wrote no coverage ({row['result']})")
        if row["result"] in ("FAIL", "TIMEOUT"):
            problems.append(f"row {row_name(row)} {row['result']}, see "
                            f"{row['run_dir'] / 'log'}")
    run_seconds = time.time() - start

    # Merge
    files = [str(row["data"]) for row in ran if row["data"]]
    if not files:
        sys.exit("coverage: no coverage files were written")
    merged = out / "merged.dat"
    tool = shlex.split(args.coverage_tool)
    subprocess.run(tool + ["--write", str(merged)] + files, check=True,
                   stdout=subprocess.DEVNULL)
    shutil.rmtree(out / "annotated", ignore_errors=True)
    subprocess.run(tool + ["--annotate", str(out / "annotated"), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    # Figures
    points, unparsed = read_points(merged)
    problems += unparsed
    place_waivers(waivers, root, problems)
    table, holes, covers = summarize(points, root, waivers)
    text, totals = file_table(table)
    without_points = {w["file"]: w for w in waivers if w["kind"] == "file"}
    for name in rtl_modules(args.rtl_list):
        if name in without_points:
            if name in table:
                problems.append(f"{without_points[name]['where']}: {name} has coverage points")
        elif name not in table:
            problems.append(f"{name} has no coverage points")
    for name, waiver in without_points.items():
        if not Path(name).is_file():
            problems.append(f"{waiver['where']}: {name} is gone")
    for kind in GATED:
        if totals[kind][1] == 0:
            problems.append(f"no {kind} points in the database")
        elif ratio(totals[kind]) < args.minimum:
            problems.append(f"{kind} coverage {ratio(totals[kind]):.1f} % is below "
                            f"{args.minimum:.0f} %")

    # Cover points
    lines, unhit = cover_table(covers)
    problems += unhit
    for (name, label), line in sorted(cover_statements(root).items()):
        if (name, label) not in covers:
            problems.append(f"{name}:{line}: cover point {label} is not in the database")
    for waiver in waivers:
        if waiver["kind"] in KINDS and waiver["line"] and not waiver["points"]:
            problems.append(f"{waiver['where']}: no {waiver['kind']} point at "
                            f"{waiver['file']}:{waiver['line']}")

    # A figure over fewer rows than listed is partial and cannot pass
    counted_rows = sum(1 for row in ran if row["data"])
    scope = f"{counted_rows} of {len(rows)} rows"
    if counted_rows < len(rows):
        scope = f"{scope} (PARTIAL)"
        problems.append(f"partial figure over {counted_rows} of {len(rows)} rows; "
                        f"run again on the same build to add the rest")
    text[0] = f"{text[0]} over {scope}"
    report = text + [""] + lines + [""] + waiver_table(waivers) + [""] + row_table(ran)
    report.append("")
    report.append(f"{scope} counted, {reused} of them from an earlier run; "
                  f"{len(ran) - reused} rows run in {run_seconds:.0f} s, report at "
                  f"{time.time() - start:.0f} s")
    (out / "summary.txt").write_text("\n".join(report) + "\n")
    detail = [f"{name}:{line}: {kind} {comment}"
              for name in sorted(holes) for line, kind, comment in sorted(set(holes[name]))]
    (out / "holes.txt").write_text("\n".join(detail) + "\n")
    (out / "covers_by_row.tsv").write_text("\n".join(covers_by_row(ran, root)) + "\n")
    print("\n".join(report))

    if problems:
        for problem in problems:
            print(f"coverage: {problem}", file=sys.stderr)
        sys.exit(1)
    print("coverage: every check met")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# mutant_draw.py : draw deliberate operator mutants into the table
# ============================================================================
"""Add mutants for the named units to the mutant table.

A line is picked with `shuf -n 1 --random-source=FILE`, where FILE holds bytes
derived from the seed, so the same seed and sources give the same draw. Each
draw takes the kind, control lines (if, case, state) or datapath lines, that
has fewer rows in the whole table, so the table stays half control. Rows are
only added; mutant_run.py --prune removes rows that no longer build or whose
line is gone.
"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

HEADER = [
    "# Deliberate test bugs. Each row is applied to a copy of rtl/ under",
    "# build/mutants/<id>/ and never to the sources. The named test must fail",
    "# on the copy. Columns are tab-separated.",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("lt", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("ge", r">=", ">"),
    ("gt", r"(?<![->])\s>\s(?![>=])", " >= "),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("add", r"(?<![+\w'])\s\+\s(?![+:])", " - "),
    ("sub", r"(?<![-\w'])\s-\s(?![-:>])", " + "),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("not", r"~(?=[\w(])", ""),
    ("bitor", r"(?<![|])\|(?![|=\-])", "&"),
    ("bitand", r"(?<![&])&(?![&=])", "|"),
    ("const", r"'\((\d+)\)", None),
]

CONTROL = re.compile(r"\b(if|case|unique|priority|state|next_state)\b|_state\b|\bstate_")
SKIP = re.compile(r"^\s*(module|import|input|output|inout|parameter|localparam|`|assert|a_\w+\s*:)")

DEFAULT_TEST = {"ram_1rw": "tb_ram random 1", "timebase": "tb glitch_rejection 1"}


def unit_files(unit, filelist):
    listed = []
    for raw in Path(filelist).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line:
            listed.append(line)
    pattern = re.compile(rf"(^|/)lyr_{re.escape(unit)}(_\w+)?\.sv$")
    return [f for f in listed if pattern.search(f) and "_if.sv" not in f and "_pkg.sv" not in f]


KEYWORDS = {"if", "else", "begin", "end", "case", "unique", "priority"}


def constant_only(code):
    """True for lines that only test parameters, such as generate conditions.

    Their other branches stop elaboration, so a mutant there can only turn a
    legal size into an illegal one or the reverse, which no passing test can
    show.
    """
    code = re.sub(r"\bbegin\s*:\s*\w+", "", code)
    names = [n for n in re.findall(r"\b[A-Za-z_]\w*\b", code)
             if n not in KEYWORDS and not re.fullmatch(r"\d*'?[bdh]\d*", n)]
    return bool(names) and all(re.fullmatch(r"[A-Z][A-Z0-9_]*", n) for n in names)


def candidates(files):
    result = []
    for path in files:
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code) or constant_only(code):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "datapath"
                result.append((path, number, text, kind))
    return result


def seed_file(directory, tag):
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / f"seed.{hashlib.sha256(tag.encode()).hexdigest()[:16]}"
    block = hashlib.sha256(tag.encode()).digest()
    data = bytearray()
    while len(data) < (1 << 16):
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


def shuf_pick(items, source):
    result = subprocess.run(["shuf", "-n", "1", f"--random-source={source}"],
                            input="".join(f"{i}\n" for i in range(len(items))),
                            capture_output=True, text=True, check=True)
    return items[int(result.stdout.strip())]


def mutate(text, source):
    """Pick one operator occurrence on the line and return the changed line."""
    code_end = text.find("//")
    code = text if code_end < 0 else text[:code_end]
    sites = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            sites.append((name, match, replacement))
    if not sites:
        return None
    name, match, replacement = shuf_pick(sites, source)
    if name == "const":
        replacement = f"'({int(match.group(1)) + 1})"
    return text[:match.start()] + replacement + text[match.end():]


def read_table(path):
    rows = []
    if Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[c]) for c in COLUMNS) for row in rows]
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", required=True, help="unit names, as in rtl/lyr_<unit>.sv")
    parser.add_argument("--count", type=int, default=4, help="rows wanted per unit")
    parser.add_argument("--add", type=int,
                        help="rows to add per unit, whatever the unit holds (overrides --count)")
    parser.add_argument("--files", help="draw only from these sources of the unit")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--filelist", default="rtl/lyr_pmc.f")
    parser.add_argument("--test", help="'<tb_top> <test> <seed>' that should catch the mutants")
    parser.add_argument("--work", default="build/mutants/draw")
    args = parser.parse_args()

    rows = read_table(args.table)
    next_id = 1 + max((int(r["id"].lstrip("M")) for r in rows), default=0)
    added = 0
    for unit in args.units.split():
        files = unit_files(unit, args.filelist)
        if not files:
            sys.exit(f"mutant_draw: no source of unit {unit} in {args.filelist}")
        if args.files:
            wanted = args.files.split()
            stray = [f for f in wanted if f not in files]
            if stray:
                sys.exit(f"mutant_draw: {' '.join(stray)} is no source of unit {unit}")
            files = wanted
        pool = candidates(files)
        if not pool:
            sys.exit(f"mutant_draw: no line of unit {unit} has an operator to change")
        test = args.test or DEFAULT_TEST.get(unit, "tb smoke 1")
        have = [r for r in rows if r["unit"] == unit]
        wanted_rows = len(have) + args.add if args.add is not None else args.count
        draw = 0
        while len(have) < wanted_rows and draw < 50 * wanted_rows:
            # A failed draw retries the same kind
            control = sum(1 for r in rows if r["kind"] == "control")
            kind = "control" if 2 * control <= len(rows) else "datapath"
            draw += 1
            choice = [c for c in pool if c[3] == kind] or pool
            source = seed_file(Path(args.work), f"{args.seed}:{unit}:{len(have)}:{draw}")
            path, number, text, line_kind = shuf_pick(choice, source)
            new = mutate(text, source)
            if new is None or new == text:
                continue
            if any(r["file"] == path and r["old"] == text and r["new"] == new for r in rows):
                continue
            row = {"id": f"M{next_id:03d}", "unit": unit, "file": path, "line": number,
                   "old": text, "new": new, "kind": line_kind, "test": test}
            next_id += 1
            rows.append(row)
            have.append(row)
            added += 1
            print(f"{row['id']} {path}:{number} [{line_kind}] {text.strip()}  ->  {new.strip()}")
    write_table(args.table, rows)
    print(f"mutant_draw: {added} rows added, {len(rows)} in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

# ============================================================================
# verdict.py : regression lists, file lists and test verdicts
# ============================================================================
"""Regression rows and the verdict of a test log, shared by both simulators."""

import re
import sys
from pathlib import Path

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.M)
FAIL_TEXT = re.compile(
    r"TEST FAILED|^\s*(ERROR|FATAL|%Error|%Fatal)\b|\$error|assertion failed|Assertion failed",
    re.M)
METRIC = re.compile(r"^METRIC .*$", re.M)

FLAGS = ("xfail", "+RANDSTATE")
ROW_FORM = "<tb_top> <test> <seed> [xfail] [+RANDSTATE]"

# Design module of each testbench whose flops a +RANDSTATE row starts at random
DESIGN_MODULES = {"tb": "lyr_pmc", "tb_dvfs": "lyr_dvfs", "tb_climb": "lyr_climb"}


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------
def parse_list(path):
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        flags = words[3:]
        if len(words) < 3 or any(flag not in FLAGS for flag in flags):
            sys.exit(f"{path}:{number}: expected '{ROW_FORM}'")
        if not words[2].isdigit():
            sys.exit(f"{path}:{number}: seed '{words[2]}' is not a number")
        if "+RANDSTATE" in flags and words[0] not in DESIGN_MODULES:
            sys.exit(f"{path}:{number}: no design module is known for +RANDSTATE on {words[0]}")
        rows.append({"top": words[0], "test": words[1], "seed": words[2],
                     "xfail": "xfail" in flags, "randstate": "+RANDSTATE" in flags})
    return rows


def read_lists(paths, caller):
    rows = []
    for listing in paths:
        if not Path(listing).is_file():
            sys.exit(f"{caller}: no regression list {listing}")
        rows += parse_list(listing)
    if not rows:
        sys.exit(f"{caller}: {' '.join(paths)} hold no row")
    return rows


def row_name(row):
    return f"{row['top']} {row['test']} {row['seed']}"


def filelist_for(top):
    """File list of a testbench, or None for a name that follows no rule."""
    if top == "tb":
        return "dv/tb.f"
    if top.startswith("tb_") and len(top) > 3:
        unit = top[3:]
        return f"dv/unit/{unit}/tb_{unit}.f"
    return None


def design_module(top):
    """Module under test of a testbench, the one +RANDSTATE starts at random."""
    return DESIGN_MODULES.get(top)


# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------
def judge_log(text, exited_clean):
    """Return (PASS or FAIL, reason) for the log of a run that ended by itself."""
    if not exited_clean:
        return "FAIL", "exit status"
    if FAIL_TEXT.search(text):
        return "FAIL", "error in log"
    if not PASS_LINE.search(text):
        return "FAIL", "no TEST PASSED"
    return "PASS", ""


def listed_result(row, verdict):
    """Result of a row after its xfail mark; a row marked xfail may pass."""
    if row["xfail"]:
        return "XPASS" if verdict == "PASS" else "KNOWN-FAIL"
    return verdict


def metrics(text):
    return METRIC.findall(text)

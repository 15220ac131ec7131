#!/usr/bin/env python3
"""Check the list of top-level cases that CI runs in the simulator from X."""

import argparse
import json
import re
import sys
from pathlib import Path

# Name patterns of the cases that must run from X
REQUIRED = re.compile(r"^(rst_|err_|cm_reset_|cm_err_|cm_abort_|cfg_|bl_err_|bl_abort_|bl_reset_"
                      r"|bl_config|st_err_)|config|abort|watchdog|reset")

ESTIMATORS = ("CA", "GO", "SO", "WCA", "CC", "OS", "CMLD", "OS2D", "CMLD2D")
CLUTTER_MODES = ("OFF", "INIT", "LEARN", "DETECT", "ALONE")
INTERFERENCE_MODES = ("ABSOLUTE", "CROSS")
IMODE_CODES = {0: "OFF", 1: "ABSOLUTE", 2: "CROSS"}


def read_list(path: Path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t")[:2] != ["case", "reason"]:
        raise ValueError(f"{path}: the first line must be 'case<TAB>reason'")
    rows = {}
    problems = []
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 2 or not parts[0].strip() or not parts[1].strip():
            problems.append(f"line {number}: want a case name and a reason")
            continue
        name = parts[0].strip()
        if name in rows:
            problems.append(f"line {number}: {name} is listed twice")
        rows[name] = parts[1].strip()
    return rows, problems


def job_modes(case_file: Path):
    """Estimators, clutter modes and interference modes named by the jobs of
    a case file."""
    spec = json.loads(case_file.read_text())
    estimators, modes, imodes = set(), set(), set()
    for job in spec.get("jobs", []):
        est = job.get("est", "CA")
        if isinstance(est, str):
            estimators.add(est.upper())
        mode = job.get("cmode", "Off")
        if isinstance(mode, str):
            modes.add(mode.upper())
        imode = job.get("imode", "Off")
        imodes.add(imode.upper() if isinstance(imode, str) else IMODE_CODES.get(imode, ""))
    return estimators, modes, imodes


def main() -> int:
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="Every listed case must exist and carry a reason. Every reset, abort, watchdog, "
               "error and requests-meet case must be listed, and the listed cases together "
               "must run every estimator, every clutter mode and both interference modes.")
    parser.add_argument("--list", required=True, type=Path, help="case<TAB>reason table")
    parser.add_argument("--cases", required=True, type=Path, help="folder of case files")
    parser.add_argument("--names", action="store_true",
                        help="print the listed names one a line, for make")
    args = parser.parse_args()

    try:
        rows, problems = read_list(args.list)
    except ValueError as error:
        print(error)
        return 1

    existing = {path.stem: path for path in sorted(args.cases.glob("*.json"))}
    for name in rows:
        if name not in existing:
            problems.append(f"{name} is listed but has no case file")
    for name in existing:
        if REQUIRED.search(name) and name not in rows:
            problems.append(f"{name} is a reset, abort, watchdog, error or requests-meet case "
                            "and must be listed")

    estimators, modes, imodes = set(), set(), set()
    for name in rows:
        if name in existing:
            found_est, found_modes, found_imodes = job_modes(existing[name])
            estimators |= found_est
            modes |= found_modes
            imodes |= found_imodes
    for est in ESTIMATORS:
        if est not in estimators:
            problems.append(f"no listed case runs estimator {est}")
    for mode in CLUTTER_MODES:
        if mode not in modes:
            problems.append(f"no listed case runs clutter mode {mode.title()}")
    for mode in INTERFERENCE_MODES:
        if mode not in imodes:
            problems.append(f"no listed case runs interference mode {mode.title()}")

    if problems:
        for problem in problems:
            print(f"{args.list}: {problem}", file=sys.stderr)
        return 1
    if args.names:
        print("\n".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())

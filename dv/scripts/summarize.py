#!/usr/bin/env python3
"""Summarize test results: one line per test and a closing count."""

import argparse
import re
import sys
from pathlib import Path

COUNT_LINE = re.compile(r"^(\d+) passed, (\d+) failed\s*$")
KNOWN_ISSUES = Path(__file__).resolve().parents[1] / "tests" / "known_issues.tsv"


def read_known_issues(path: Path):
    """Test name to reason; a malformed file is an error, a missing one is not."""
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t")[:2] != ["test", "reason"]:
        raise ValueError(f"{path}: the first line must be 'test<TAB>reason'")
    issues = {}
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 2 or not parts[0].strip() or not parts[1].strip():
            raise ValueError(f"{path} line {number}: want a test name and a reason")
        issues[parts[0].strip()] = parts[1].strip()
    return issues


def log_tail(path: Path, count: int):
    if not path.exists():
        return []
    return path.read_text(errors="replace").splitlines()[-count:]


def inner_failures(path: Path):
    """The failed line of a nested summary in a log, so that the last lines
    of an outer summary name the failing cases too."""
    if not path.exists():
        return ""
    lines = [line for line in path.read_text(errors="replace").splitlines() if line.startswith("failed: ")]
    return f" ({lines[-1][len('failed: '):]})" if lines else ""


def target_result(results: Path, name: str):
    status_file = results / f"{name}.status"
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    return status == "pass", status, results / f"{name}.log"


def run_result(out: Path, name: str):
    folder = out / name
    log_file = folder / "sim.log"
    result_file = folder / "result"
    if not result_file.exists():
        return False, "no result", folder / "gen.log"
    result = result_file.read_text().strip()
    counts = []
    if log_file.exists():
        counts = [COUNT_LINE.match(line) for line in log_file.read_text(errors="replace").splitlines()]
        counts = [match for match in counts if match]
    if result != "pass":
        detail = result
        if counts:
            detail += f" ({counts[-1].group(0).strip()})"
        return False, detail, log_file if log_file.exists() else folder / "gen.log"
    if not counts:
        return False, "simulation ended without its count line", log_file
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if failed or not passed:
        return False, f"fail ({passed} passed, {failed} failed)", log_file
    rates = []
    for line in log_file.read_text(errors="replace").splitlines():
        if line.startswith("RATE "):
            rates.append(" ".join(line.split()[1:3]))
    detail = f"pass ({passed} checks)"
    if rates:
        detail += ", rate " + ", ".join(rates)
    return True, detail, log_file


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--targets", type=Path, metavar="RESULTS",
                      help="folder of NAME.status files written by make")
    mode.add_argument("--runs", type=Path, metavar="OUT",
                      help="folder of simulation folders OUT/NAME, each with result and sim.log")
    parser.add_argument("--known-issues", type=Path, default=KNOWN_ISSUES,
                        help="tests whose failure is reported but not counted")
    parser.add_argument("names", nargs="*", help="tests to report")
    args = parser.parse_args()

    try:
        issues = read_known_issues(args.known_issues)
    except ValueError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1

    passed = failed = known = 0
    failures = []
    for name in args.names:
        if args.targets:
            ok, detail, log_file = target_result(args.targets, name)
        else:
            ok, detail, log_file = run_result(args.runs, name)
        # A known issue that passes is counted as a pass and flagged, so that
        # its row can be removed
        reason = issues.get(name)
        if ok:
            passed += 1
            if reason:
                print(f"{name}: {detail}, passes, remove from the known issues")
            else:
                print(f"{name}: {detail}")
        elif reason:
            known += 1
            print(f"{name}: {detail}, known issue: {reason}")
        else:
            failed += 1
            print(f"---- {name} (last lines of {log_file.name})")
            for line in log_tail(log_file, 15):
                print(f"    {line}")
            print(f"{name}: {detail}")
            failures.append(name + inner_failures(log_file))
    if not args.names:
        print("no tests were listed")
        failed += 1
    if failures:
        print("failed: " + ", ".join(failures))
    tail = f", {known} known issues" if known else ""
    print(f"{passed} passed, {failed} failed{tail}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

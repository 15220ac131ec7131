#!/usr/bin/env python3
"""Show that every hold assertion fails once its enable is removed."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import apply, build_error, generate_cases, make_copy, shared_cases, tracked_files  # noqa: E402


# A case named vlt:NAME runs under Verilator from its random start state
# rather than in the simulator from X
VERILATOR = "vlt:"


def case_name(test: str) -> str:
    return test[len(VERILATOR):] if test.startswith(VERILATOR) else test


def run_test(root: Path, test: str, limit: int):
    """Run a top-level case, or a unit testbench named test-UNIT, in root.

    Returns (passed, log text), or None on a time-out.
    """
    if test.startswith("test-"):
        target = test
    elif test.startswith(VERILATOR):
        name = test[len(VERILATOR):]
        target = f"build/top-verilator/runs/{name}/result"
        run_dir = root / "build/top-verilator/runs" / name
    else:
        target = f"top-{test}"
        run_dir = root / "build/top" / test
    try:
        run = subprocess.run(["make", "--no-print-directory", target, *shared_cases()],
                             cwd=root, capture_output=True, text=True, errors="replace",
                             timeout=limit)
    except subprocess.TimeoutExpired:
        return None
    if test.startswith("test-"):
        return run.returncode == 0, run.stdout + run.stderr
    result = run_dir / "result"
    log = run_dir / "sim.log"
    passed = result.exists() and result.read_text().strip() == "pass"
    return passed, log.read_text(errors="replace") if log.exists() else ""


def run_row(row, files, work: Path, limit: int):
    root = work / row["id"]
    make_copy(root, files)
    if not apply(root, row):
        return row["id"], "line-gone"
    if build_error(root):
        return row["id"], "build-error"
    outcome = run_test(root, row["test"], limit)
    shutil.rmtree(root / "build" / "sim-cache", ignore_errors=True)
    if outcome is None:
        return row["id"], "timeout"
    passed, log = outcome
    if passed:
        return row["id"], "not-caught"
    if row["message"] not in log:
        return row["id"], "other-failure"
    return row["id"], "caught"


def main() -> int:
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="Each row takes the job or step enable out of the line that holds a datapath "
               "and runs a case whose job does not use that path, or the unit's testbench. "
               "The row passes when the test passes on this tree and fails on the copy "
               "with the row's assertion message.")
    parser.add_argument("--table", default="dv/mutants/holds.tsv", help="hold-fault table")
    parser.add_argument("--ids", default="", help="only these rows, comma separated")
    parser.add_argument("--work", default="build/holds", help="folder of the copies")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per run")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")]
    if args.ids:
        wanted = set(filter(None, re.split(r"[,\s]+", args.ids)))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no hold rows selected")
        return 1

    names = sorted({row["test"] for row in rows})
    if not generate_cases(sorted({case_name(name) for name in names if not name.startswith("test-")}),
                          args.jobs):
        print("0 passed, 1 failed")
        return 1

    # Every case must pass on the tree itself, or a failure on a copy says nothing
    here = Path(".").resolve()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean = dict(zip(names, pool.map(lambda name: run_test(here, name, args.limit), names)))
    broken = [name for name, outcome in clean.items() if outcome is None or not outcome[0]]
    for name in broken:
        print(f"{name} does not pass on this tree")
    if broken:
        print("0 passed, 1 failed")
        return 1

    files = tracked_files()
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = sorted(pool.map(lambda row: run_row(row, files, work, args.limit), rows))

    by_id = {row["id"]: row for row in rows}
    failed = 0
    for ident, status in results:
        row = by_id[ident]
        print(f"{ident}\t{row['unit']}\t{row['test']}\t{status}")
        if status != "caught":
            failed += 1
    print(f"{len(rows) - failed} of {len(rows)} hold assertions caught their removed enable")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

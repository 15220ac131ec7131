#!/usr/bin/env python3
"""Apply each planted fault to a copy of the tree and run its catching test.

Every row of the table is a deliberate test bug. A row is killed when its
test fails on the mutated copy; a copy that does not build, or a run that
hits the wall-clock limit, counts as neither kill nor survival and fails
this script, as does a survivor that is not waived in the table.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def tracked_files():
    out = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True)
    return [Path(line) for line in out.stdout.splitlines()]


def make_copy(root: Path, files):
    if root.exists():
        shutil.rmtree(root)
    for path in files:
        target = root / path
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(path, target)


def apply(root: Path, row) -> bool:
    path = root / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved since the draw; it still counts if its text
        # appears exactly once in the file
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_row(row, files, work: Path, limit: int):
    root = work / row["id"]
    make_copy(root, files)
    if not apply(root, row):
        return row["id"], "line-gone", ""
    build = subprocess.run(
        ["make", "--no-print-directory", "lint-verilator"], cwd=root, capture_output=True, text=True
    )
    if build.returncode != 0 and "%Error" in build.stdout + build.stderr and "Exiting due to" in (
        build.stdout + build.stderr
    ):
        errors = [l for l in (build.stdout + build.stderr).splitlines() if l.startswith("%Error") and "Exiting" not in l]
        if errors:
            return row["id"], "build-error", errors[0]
    try:
        test = subprocess.run(
            ["make", "--no-print-directory", row["test"]],
            cwd=root,
            capture_output=True,
            text=True,
            timeout=limit,
        )
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    log = (test.stdout + test.stderr).splitlines()
    if any("No rule to make target" in line for line in log):
        return row["id"], "build-error", "test target missing"
    status = "killed" if test.returncode != 0 else "survived"
    return row["id"], status, log[-1] if log else ""


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="only rows of these units, comma separated")
    parser.add_argument("--ids", default="", help="only these rows, comma separated")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per run")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.units:
        keep = set(filter(None, re.split(r"[,\s]+", args.units)))
        rows = [row for row in rows if row["unit"] in keep]
    if args.ids:
        wanted = set(filter(None, re.split(r"[,\s]+", args.ids)))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutant rows selected")
        return 1

    files = tracked_files()
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, files, work, args.limit), rows))

    by_id = {row["id"]: row for row in rows}
    killed = failed = 0
    for ident, status, note in results:
        row = by_id[ident]
        waived = row.get("waiver", "").strip()
        proof = row.get("proof", "").strip()
        print(f"{ident}\t{row['unit']}\t{row['test']}\t{status}\t{note[:100]}")
        if status == "killed":
            killed += 1
        elif status == "survived" and proof:
            print(f"    proved equivalent: {proof}")
        elif status == "survived" and waived:
            print(f"    waived: {waived}")
        else:
            failed += 1
    print(f"{killed} killed of {len(rows)} planted faults")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

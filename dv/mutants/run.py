#!/usr/bin/env python3
"""Apply each planted fault to a copy of the tree and run its catching test."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ORDER = Path("dv/mutants/order.tsv")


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


def run_row(row, files, work: Path, limit: int, first):
    root = work / row["id"]
    make_copy(root, files)
    if not apply(root, row):
        return row["id"], "line-gone", ""
    error = build_error(root)
    if error:
        return row["id"], "build-error", error
    # The output goes straight to the row's log, because a planted fault can
    # make a testbench report an error every cycle, far more than fits in memory
    log_path = work / f"{row['id']}.log"
    try:
        with open(log_path, "w") as log_file:
            test = subprocess.run(
                ["make", "--no-print-directory", row["test"],
                 f"MUTANT_FIRST={first.get(row['id'], '')}", *shared_cases()],
                cwd=root,
                stdout=log_file,
                stderr=subprocess.STDOUT,
                timeout=limit,
            )
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    finally:
        shutil.rmtree(root / "build" / "sim-cache", ignore_errors=True)
    head, tail = trim_log(log_path)
    if "No rule to make target" in head or "No rule to make target" in tail:
        return row["id"], "build-error", "test target missing"
    status = "killed" if test.returncode != 0 else "survived"
    lines = [line for line in tail.splitlines() if line.strip()]
    return row["id"], status, lines[-1] if lines else ""


def trim_log(path: Path, keep_head: int = 1 << 21, keep_tail: int = 1 << 16):
    """Cut a long log down to its first and last bytes; return both parts."""
    size = path.stat().st_size
    with open(path, "rb") as handle:
        head = handle.read(keep_head)
        handle.seek(max(size - keep_tail, 0))
        tail = handle.read()
    if size > keep_head + keep_tail:
        cut = f"\n... {size - keep_head - keep_tail} bytes left out ...\n".encode()
        path.write_bytes(head + cut + tail)
    return head.decode(errors="replace"), tail.decode(errors="replace")


# A planted fault changes only RTL, so the cases are generated once in this
# tree and every copy runs them from here
CASES = Path("build/top-cases").resolve()


def shared_cases():
    """Make arguments that point a copy at the cases generated here."""
    return [f"TOP_CASES={CASES}", "TOP_CASES_READY=1"]


ANGLE = "angle/"


def case_run(name: str):
    """Make target and result file of one case; angle cases carry ANGLE."""
    if name.startswith(ANGLE):
        plain = name[len(ANGLE):]
        return f"angle-top-{plain}", Path("build/angle-top") / plain / "result"
    return f"top-{name}", Path("build/top") / name / "result"


def generate_cases(names, jobs: int) -> bool:
    """Generate the named top-level cases in this tree; False on a failure.

    Angle cases are generated in each copy, since they take about a second.
    """
    names = [name for name in names if not name.startswith(ANGLE)]
    if not names:
        return True
    stamps = [f"build/top-cases/{name}/generated" for name in sorted(names)]
    made = subprocess.run(["make", "--no-print-directory", f"-j{jobs}", *stamps])
    if made.returncode != 0:
        return False
    failed = [stamp for stamp in stamps if Path(stamp).read_text().strip() != "pass"]
    for stamp in failed:
        print(f"case generation failed: {stamp}")
    return not failed


TOPS = (("rtl/anm_cfar.f", "anm_cfar"), ("rtl/anm_angle.f", "anm_angle"))


def build_error(root: Path) -> str:
    """First error of a full-design elaboration of each top of the mutated copy, or ''."""
    models = (root / "dv/models/models.f").read_text().split()
    for file_list, top in TOPS:
        build = subprocess.run(
            ["slang", "-q", "-f", file_list, *models, "--top", top],
            cwd=root, capture_output=True, text=True)
        if build.returncode != 0:
            errors = [line for line in (build.stdout + build.stderr).splitlines() if "error" in line]
            return errors[0] if errors else f"elaboration of {top} failed"
    return ""


def measure_row(row, files, work: Path, cases):
    """Run every case of the row's test on the mutated copy; return the killers by run time."""
    root = work / row["id"]
    make_copy(root, files)
    if not apply(root, row) or build_error(root):
        return row["id"], None
    killers = []
    if row["test"] in cases:
        for name in cases[row["test"]]:
            target, result = case_run(name)
            start = time.monotonic()
            subprocess.run(["make", "--no-print-directory", target, *shared_cases()],
                           cwd=root, capture_output=True, text=True)
            took = time.monotonic() - start
            result = root / result
            if not result.exists() or result.read_text().strip() != "pass":
                killers.append((took, name.removeprefix(ANGLE)))
    shutil.rmtree(root / "build" / "sim-cache", ignore_errors=True)
    return row["id"], [name for _, name in sorted(killers)]


def row_cases():
    """Top-level cases of each mtest target, as mutants.mk lists them."""
    out = subprocess.run(["make", "-s", "--no-print-directory", "mutant-cases"],
                         capture_output=True, text=True, check=True)
    cases = {}
    for line in out.stdout.splitlines():
        target, _, names = line.partition(":")
        cases[target.strip()] = names.split()
    return cases


def read_order():
    """Cases that killed each row when every case ran; the row runs them first."""
    first = {}
    if ORDER.exists():
        for line in ORDER.read_text().splitlines():
            if line.startswith(("#", "id\t")) or not line.strip():
                continue
            ident, _, names = line.partition("\t")
            first[ident] = names.strip()
    return first


def main() -> int:
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="A row passes when its test fails on the copy, or when it survives with a "
               "proof or a waiver in the table. A copy that does not build or a run past "
               "the limit fails the row.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv", help="planted-fault table")
    parser.add_argument("--units", default="", help="only rows of these units, comma separated")
    parser.add_argument("--ids", default="", help="only these rows, comma separated")
    parser.add_argument("--work", default="build/mutants", help="folder of the copies and logs")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--measure", action="store_true",
                        help="run every case of each row and write the killers to order.tsv")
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

    cases = row_cases()
    needed = {name for row in rows for name in cases.get(row["test"], [])}
    if not generate_cases(needed, args.jobs):
        print("0 passed, 1 failed")
        return 1

    if args.measure:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            found = dict(pool.map(lambda row: measure_row(row, files, work, cases), rows))
        order = read_order()
        for ident, killers in found.items():
            if killers is not None:
                order[ident] = " ".join(killers)
        lines = ["# Written by make mutants-measure: the cases that fail on each row, quickest first",
                 "id\tcases"] + [f"{ident}\t{order[ident]}" for ident in sorted(order)]
        ORDER.write_text("\n".join(lines) + "\n")
        for ident in sorted(found):
            print(f"{ident}\t{found[ident]}")
        return 0

    # Rows whose test is a set of top-level cases go first, so the short unit
    # rows fill in at the end. Their cases run one at a time up to the first
    # failure, the row's known killers first.
    first = read_order()
    rows.sort(key=lambda row: not row["test"].startswith("mtest-"))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, files, work, args.limit, first), rows))
    results.sort()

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

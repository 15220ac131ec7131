#!/usr/bin/env python3
"""Prove a surviving planted fault equivalent to the original with eqy."""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from run import apply  # noqa: E402


def main() -> int:
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="dv/mutants/equiv/ID.eqy names the top module and the other files the unit "
               "needs. In it ROOT stands for the repository, GOLD for the row's file as it "
               "is and GATE for a copy with the fault. Only a pass of eqy counts.")
    parser.add_argument("--id", required=True, help="row of the table, Mnn")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv", help="planted-fault table")
    parser.add_argument("--work", default="build/mutant-equiv", help="folder of the copy and the eqy job")
    parser.add_argument("--jobs", type=int, default=1, help="partitions proved at once")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    row = rows[args.id]
    config = Path(f"dv/mutants/equiv/{args.id}.eqy")
    if not config.exists():
        print(f"no equivalence job {config}")
        return 1

    work = (Path(args.work) / args.id).resolve()
    if work.exists():
        shutil.rmtree(work)
    (work / "gate" / Path(row["file"]).parent).mkdir(parents=True)
    gold = Path(row["file"]).resolve()
    shutil.copy2(row["file"], work / "gate" / row["file"])
    if not apply(work / "gate", row):
        print(f"{args.id}: its line is gone")
        return 1
    gate = (work / "gate" / row["file"]).resolve()

    root = Path.cwd().resolve()
    text = config.read_text().replace("GOLD", str(gold)).replace("GATE", str(gate))
    text = text.replace("ROOT", str(root))
    job = work / "job" / f"{args.id}.eqy"
    job.parent.mkdir()
    job.write_text(text)
    result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", job.name], cwd=job.parent)
    print(f"{args.id}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

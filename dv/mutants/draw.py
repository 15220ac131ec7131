#!/usr/bin/env python3
"""Draw planted-fault lines for a set of units and append them to the table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list: (name, pattern, replacement). A drawn line gets the
# first operator that applies to it.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("add-to-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-to-add", r"(?<=\s)-(?=\s)", "+"),
    ("not-removed", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-or", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-and", r"(?<=\s)\|(?=\s)", "&"),
]

SKIP = re.compile(
    r"^\s*(//|`|input\b|output\b|inout\b|parameter\b|localparam\b|module\b|"
    r"endmodule\b|reg\b|wire\b|integer\b|genvar\b|/\*|\*)"
)

FIELDS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver", "proof"]


# Lines that only load a constant (reset and clear values), loop headers of
# generate blocks and replication counts give faults that no test can see or
# that do not build, so they are not drawn
CONSTANT_LOAD = re.compile(r"<=\s*[{(]*\s*(\w+\s*)?[{(]*\s*\d*'[bdh][0-9a-fA-F_]+[})\s]*;")
LOOP_HEADER = re.compile(r"^\s*for\s*\(")
REPLICATION = re.compile(r"\{\s*\([^{}]*[-+][^{}]*\)\s*\{")


def candidates(path: Path):
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text) or not text.strip():
            continue
        code = text.split("//", 1)[0]
        if CONSTANT_LOAD.search(code) or LOOP_HEADER.match(code) or REPLICATION.search(code):
            continue
        for name, pattern, _ in OPERATORS:
            if re.search(pattern, code):
                yield number, text
                break


def changed_lines(path: Path, revision: str):
    """Line numbers of path that are new or changed since revision."""
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"],
                           capture_output=True).returncode == 0
    if not known:
        return None
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)],
                          capture_output=True, check=True, text=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def mutate(text: str):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None, None


def shuf_lines(lines, count, seed):
    # shuf reads the random source from a file, so the stream goes through a
    # temporary file next to the table
    tmp = Path(".mutant-random")
    tmp.write_bytes(hashlib.sha256(seed.encode()).digest() * 65536)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={tmp}"],
            input="\n".join(lines).encode(),
            capture_output=True,
            check=True,
        )
    finally:
        tmp.unlink()
    return result.stdout.decode().splitlines()


def main() -> int:
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="Rows are only ever added, so earlier draws keep their identifiers.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv", help="planted-fault table")
    parser.add_argument("--units", default="dv/mutants/units.tsv",
                        help="units with their class, files and test")
    parser.add_argument("--draw", required=True, help="names of the units to draw from, comma separated")
    parser.add_argument("--control", type=int, required=True,
                        help="lines to draw from the control units")
    parser.add_argument("--datapath", type=int, required=True,
                        help="lines to draw from the datapath units")
    parser.add_argument("--seed", required=True,
                        help="seed of the byte stream that shuf draws with")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines that are new or changed since this git revision")
    args = parser.parse_args()

    units = {}
    with open(args.units) as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            units[row["unit"]] = row
    table = Path(args.table)
    rows = []
    if table.exists():
        with open(table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    # Rows that left the table keep their identifiers retired, so new rows
    # number on from the highest one
    last = max((int(row["id"][1:]) for row in rows), default=0)

    wanted = args.draw.split(",")
    for klass, count in (("control", args.control), ("datapath", args.datapath)):
        pool = []
        for name in wanted:
            unit = units[name]
            if unit["class"] != klass:
                continue
            for path in unit["files"].split():
                fresh = None
                if args.changed_since:
                    fresh = changed_lines(Path(path), args.changed_since)
                for number, _ in candidates(Path(path)):
                    if fresh is not None and number not in fresh:
                        continue
                    if (path, str(number)) not in taken:
                        pool.append(f"{name} {path} {number}")
        for entry in shuf_lines(pool, count, f"{args.seed}-{klass}"):
            name, path, number = entry.split()
            text = Path(path).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            last += 1
            rows.append({
                "id": f"M{last:02d}",
                "unit": name,
                "class": klass,
                "file": path,
                "line": number,
                "operator": operator,
                "old": text.strip(),
                "new": new.strip(),
                "test": units[name]["test"],
                "waiver": "",
                "proof": "",
            })

    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

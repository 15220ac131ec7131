#!/usr/bin/env python3
"""Line, branch and cover-point report from merged Verilator coverage data."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from summarize import read_known_issues

POINT_LINE = re.compile(r"^C '(.*)' (\d+)\s*$")
# Checkers whose cover points are the test plan's
COVER_FILES = ("rtl/checkers/anm_cover_chk.sv", "rtl/checkers/anm_cmap_chk.sv",
               "rtl/checkers/anm_os_chk.sv", "rtl/checkers/anm_blank_cover_chk.sv",
               "rtl/checkers/anm_dres_chk.sv")
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}


class Problem(Exception):
    pass


def parse_points(path: Path):
    """Points summed over instances, keyed by file, line, column, type and kind."""
    points = {}
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Problem(f"{path}: not a Verilator coverage file")
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip():
            continue
        match = POINT_LINE.match(text)
        if not match:
            raise Problem(f"{path} line {number} not understood")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t", "")
        name = fields.get("bin") or fields.get("o", "")
        if kind == "covergroup":
            name = fields.get("h", name)
        key = (fields.get("f", ""), int(fields.get("l", "0")), int(fields.get("n", "0")), kind, name)
        entry = points.setdefault(key, {"count": 0, "lines": set(), "fields": fields})
        entry["count"] += int(match.group(2))
        entry["lines"] |= span_lines(fields.get("S", ""))
    return points


def span_lines(text: str):
    found = set()
    for part in filter(None, text.split(",")):
        if "-" in part:
            low, high = part.split("-", 1)
            found.update(range(int(low), int(high) + 1))
        else:
            found.add(int(part))
    return found


def read_units(path: Path):
    units = []
    for number, text in enumerate(path.read_text().splitlines()[1:], start=2):
        if not text.strip():
            continue
        # A third column marks a unit reused from another block, whose paths
        # that this build never drives are covered by that block's own runs.
        # It is reported with its reason but not held to the target.
        fields = text.split("\t")
        if len(fields) not in (2, 3) or (len(fields) == 3 and not fields[2].strip()):
            raise Problem(f"{path}:{number}: expected unit, files and an optional reason")
        reused = fields[2].strip() if len(fields) == 3 else ""
        units.append((fields[0], fields[1].split(), reused))
    return units


def read_file_list(path: Path):
    files = []
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith(("+", "-", "//")):
            files.append(text)
    return files


def read_exclusions(path: Path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if parts[0] == "file":
            continue
        if len(parts) != 5 or not parts[4].strip():
            raise Problem(f"{path} line {number}: want file, line, points, text and reason")
        name, line, which, snippet, reason = parts
        if which != "line" and which not in {f"branch:{k}" for k in BRANCH_KINDS}:
            raise Problem(f"{path} line {number}: points must be line or branch:KIND, not {which}")
        rows.append({"file": name, "line": int(line), "points": which, "text": snippet,
                     "reason": reason, "where": f"{path.name}:{number}", "used": False})
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", nargs="+", required=True, type=Path,
                        help="run folders, each with result and coverage.dat")
    parser.add_argument("--known-issues", required=True, type=Path)
    parser.add_argument("--merged", required=True, type=Path)
    parser.add_argument("--units", required=True, type=Path)
    parser.add_argument("--file-list", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--cover-files", nargs="+", default=list(COVER_FILES),
                        help="files whose cover points are the test plan's")
    args = parser.parse_args()
    cover_files = tuple(args.cover_files)

    out = []
    problems = []

    # Runs that failed for a listed reason are left out; any other failure or
    # missing file stops the report
    try:
        issues = read_known_issues(args.known_issues)
    except (OSError, ValueError) as error:
        print(f"coverage report: {error}")
        return 1
    data_files = []
    left_out = []
    for run in args.runs:
        result_file = run / "result"
        result = result_file.read_text().strip() if result_file.exists() else "missing"
        if result == "pass" and (run / "coverage.dat").exists():
            data_files.append(str(run / "coverage.dat"))
        elif result != "pass" and (run.name in issues or f"test-{run.name}-verilator" in issues):
            reason = issues.get(run.name) or issues[f"test-{run.name}-verilator"]
            left_out.append(f"{run.name} (known issue: {reason})")
        else:
            problems.append(f"run {run}: result {result}, coverage data "
                            f"{'present' if (run / 'coverage.dat').exists() else 'missing'}")
    if not data_files:
        print("coverage report: no coverage data")
        return 1
    args.merged.parent.mkdir(parents=True, exist_ok=True)
    merge = subprocess.run(["verilator_coverage", "--write", str(args.merged)] + data_files,
                           capture_output=True, text=True)
    if merge.returncode != 0:
        print(f"coverage report: verilator_coverage failed\n{merge.stdout}{merge.stderr}")
        return 1
    out.append(f"Merged {len(data_files)} runs into {args.merged}")
    for name in left_out:
        out.append(f"  left out: {name}")
    out.append("")

    try:
        points = parse_points(args.merged)
        units = read_units(args.units)
        rtl_files = read_file_list(args.file_list)
        exclusions = read_exclusions(args.exclusions)
    except (OSError, ValueError, Problem) as error:
        print(f"coverage report: {error}")
        return 1

    # Every design file belongs to exactly one unit
    listed = [name for _, files, _ in units for name in files]
    for name in rtl_files:
        if listed.count(name) != 1:
            problems.append(f"{name} is in {listed.count(name)} units of {args.units}")
    for name in listed:
        if name not in rtl_files:
            problems.append(f"{name} of {args.units} is not in {args.file_list}")

    # Check every exclusion against the source before applying it
    for row in exclusions:
        try:
            source = Path(row["file"]).read_text().splitlines()
        except OSError:
            problems.append(f"{row['where']}: {row['file']} not found")
            continue
        if row["line"] > len(source) or row["text"] not in source[row["line"] - 1]:
            problems.append(f"{row['where']}: {row['file']}:{row['line']} no longer reads '{row['text']}'")

    per_file = {}
    for name in rtl_files:
        line_counts = defaultdict(list)
        branches = {}
        for (file, line, column, kind, what), entry in points.items():
            if file != name or kind not in ("line", "branch"):
                continue
            for number in entry["lines"]:
                line_counts[number].append(entry["count"])
            if kind == "branch":
                branches[(line, column, what)] = entry["count"]
        excluded_lines = set()
        excluded_branches = set()
        for row in exclusions:
            if row["file"] != name:
                continue
            if row["points"] == "line":
                if row["line"] in line_counts:
                    excluded_lines.add(row["line"])
                    row["used"] = True
            else:
                wanted = row["points"].split(":", 1)[1]
                for key in branches:
                    if key[0] == row["line"] and key[2] == wanted:
                        excluded_branches.add(key)
                        row["used"] = True
        lines_total = [n for n in line_counts if n not in excluded_lines]
        lines_missed = sorted(n for n in lines_total if min(line_counts[n]) == 0)
        branch_total = [k for k in branches if k not in excluded_branches]
        branch_missed = sorted(k for k in branch_total if branches[k] == 0)
        per_file[name] = {
            "lines": (len(lines_total) - len(lines_missed), len(lines_total)),
            "branches": (len(branch_total) - len(branch_missed), len(branch_total)),
            "lines_missed": lines_missed,
            "branches_missed": branch_missed,
            "excluded": (len(excluded_lines), len(excluded_branches)),
        }
    for row in exclusions:
        if not row["used"]:
            problems.append(f"{row['where']}: {row['file']}:{row['line']} {row['points']} matches no point")

    # Figures
    out.append(f"Line and branch coverage of the RTL, target {args.target:.0f}% of each")
    out.append("")
    out.append(f"{'unit':<10} {'lines':>15} {'branches':>15}  excluded lines/branches")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit, files, reused in units:
        hit_l = sum(per_file[f]["lines"][0] for f in files if f in per_file)
        all_l = sum(per_file[f]["lines"][1] for f in files if f in per_file)
        hit_b = sum(per_file[f]["branches"][0] for f in files if f in per_file)
        all_b = sum(per_file[f]["branches"][1] for f in files if f in per_file)
        ex_l = sum(per_file[f]["excluded"][0] for f in files if f in per_file)
        ex_b = sum(per_file[f]["excluded"][1] for f in files if f in per_file)
        if all_l == 0:
            problems.append(f"unit {unit}: no line points in the data")
        line_pct = percent(hit_l, all_l)
        branch_pct = percent(hit_b, all_b)
        if reused:
            out.append(f"{unit:<10} {hit_l:>5}/{all_l:<5} {line_pct:5.1f}% {hit_b:>5}/{all_b:<5} "
                       f"{branch_pct:5.1f}%  {ex_l}/{ex_b}  reused, not held to the target: {reused}")
            continue
        total_lines[0] += hit_l
        total_lines[1] += all_l
        total_branches[0] += hit_b
        total_branches[1] += all_b
        line_pct = percent(hit_l, all_l)
        branch_pct = percent(hit_b, all_b)
        mark = ""
        if line_pct < args.target or branch_pct < args.target:
            mark = "  UNDER TARGET"
            problems.append(f"unit {unit}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        out.append(f"{unit:<10} {hit_l:>5}/{all_l:<5} {line_pct:5.1f}% {hit_b:>5}/{all_b:<5} "
                   f"{branch_pct:5.1f}%  {ex_l}/{ex_b}{mark}")
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    mark = ""
    if line_pct < args.target or branch_pct < args.target:
        mark = "  UNDER TARGET"
        problems.append(f"total: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
    out.append(f"{'total':<10} {total_lines[0]:>5}/{total_lines[1]:<5} {line_pct:5.1f}% "
               f"{total_branches[0]:>5}/{total_branches[1]:<5} {branch_pct:5.1f}%{mark}")

    out.append("")
    out.append("Per file")
    for name in rtl_files:
        entry = per_file[name]
        if entry["lines"][1] == 0 and entry["branches"][1] == 0:
            out.append(f"  {name:<28} no points (wiring and continuous assignments only)")
            continue
        out.append(f"  {name:<28} lines {entry['lines'][0]:>4}/{entry['lines'][1]:<4} "
                   f"{percent(*entry['lines']):5.1f}%  branches {entry['branches'][0]:>4}/"
                   f"{entry['branches'][1]:<4} {percent(*entry['branches']):5.1f}%")

    # Cover points
    covers = sorted(
        (key, entry) for key, entry in points.items()
        if key[0] in cover_files and key[3] in ("user", "covergroup"))
    unhit = [key for key, entry in covers if entry["count"] == 0]
    out.append("")
    out.append(f"Cover points: {len(covers) - len(unhit)} of {len(covers)} hit")
    if not covers:
        problems.append(f"no cover points of {' or '.join(cover_files)} in the data")
    for key, entry in covers:
        note = ""
        if key[4] in issues:
            note = (f"  known issue: {issues[key[4]]}" if entry["count"] == 0
                    else "  hit, remove from the known issues")
        out.append(f"  {key[4]:<56} {entry['count']:>9}{note}")
    unhit = [key for key in unhit if key[4] not in issues]
    if unhit:
        problems.append(f"{len(unhit)} cover points never hit: " + ", ".join(key[4] for key in unhit))

    out.append("")
    out.append("Exclusions applied")
    for row in exclusions:
        out.append(f"  {row['file']}:{row['line']} {row['points']}: {row['reason']}")

    out.append("")
    out.append("Lines and branches not hit")
    for name in rtl_files:
        entry = per_file[name]
        if entry["lines_missed"]:
            out.append(f"  {name} lines " + ",".join(str(n) for n in entry["lines_missed"]))
        for line, column, what in entry["branches_missed"]:
            out.append(f"  {name}:{line}.{column} branch {what}")

    out.append("")
    if problems:
        out.append("Coverage FAILED:")
        out.extend(f"  {problem}" for problem in problems)
    else:
        out.append("Coverage passed")

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(out) + "\n")
    # The long lists stay in the report file
    cut = out.index("Lines and branches not hit")
    print("\n".join(out[:cut]))
    print(f"(lines and branches not hit: see {args.out})")
    print("\n".join(out[len(out) - len(problems) - 1:]) if problems else "Coverage passed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

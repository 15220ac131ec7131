#!/usr/bin/env python3
"""Print cells, area, corner slacks, router DRC, unrouted nets and the equivalence result of each laid-out unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)$")
NETS_LINE = re.compile(r"^nets ([0-9]+) unrouted ([0-9]+)$")
ROUTER_COUNT_LINE = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.$")
EQ_LINE = re.compile(r"^exit ([0-9]+)$")
SIZE_LINE = re.compile(r"^size (.+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path} is empty")
    return lines


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError) as error:
            raise ReportError(f"{path}: {key} is not a number") from error
    return values


def parse_lines(path, patterns):
    """Every line must match one of the patterns; returns the matches by pattern."""
    found = {name: [] for name in patterns}
    for number, line in enumerate(read_lines(path), 1):
        for name, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                found[name].append(match.groups())
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    return found


def parse_unit(folder):
    unit = folder.name
    base = f"asap7/{unit}/base"
    logs = folder / "flow" / "logs" / base
    reports = folder / "flow" / "reports" / base
    row = {"unit": unit}

    size = parse_lines(folder / "size.txt", {"size": SIZE_LINE})["size"]
    if len(size) != 1:
        raise ReportError(f"{folder / 'size.txt'}: expected one size line")
    row["size"] = size[0][0]

    finish = read_metrics(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__class:tap_cell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
        ],
    )
    row["cells"] = int(
        finish["finish__design__instance__count__stdcell"]
        - finish["finish__design__instance__count__class:tap_cell"]
    )
    row["macros"] = int(finish["finish__design__instance__count__macros"])
    row["area"] = finish["finish__design__instance__area"]

    # Full detailed route: the router's last count and its metric must agree
    route_log = logs / "5_2_route.log"
    counts = [
        int(match.group(1))
        for match in map(ROUTER_COUNT_LINE.match, read_lines(route_log))
        if match
    ]
    if not counts:
        raise ReportError(f"{route_log}: no violation count, so no detailed route")
    route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    row["drc"] = int(route["detailedroute__route__drc_errors"])
    if row["drc"] != counts[-1]:
        raise ReportError(f"{route_log}: last count {counts[-1]} differs from the metric {row['drc']}")

    timing = parse_lines(reports / "6_corner_slack.rpt", {"corner": CORNER_LINE, "nets": NETS_LINE})
    slacks = {name: (float(setup), float(hold)) for name, setup, hold in timing["corner"]}
    if sorted(slacks) != sorted(CORNERS) or len(timing["corner"]) != len(CORNERS):
        raise ReportError(f"{reports / '6_corner_slack.rpt'}: corners {sorted(slacks)}, expected {list(CORNERS)}")
    if len(timing["nets"]) != 1:
        raise ReportError(f"{reports / '6_corner_slack.rpt'}: expected one nets line")
    row["slack"] = slacks
    row["nets"], row["unrouted"] = (int(value) for value in timing["nets"][0])
    if row["nets"] == 0:
        raise ReportError(f"{reports / '6_corner_slack.rpt'}: no signal nets")

    result = parse_lines(folder / "eq" / "result", {"exit": EQ_LINE})["exit"]
    if len(result) != 1:
        raise ReportError(f"{folder / 'eq' / 'result'}: expected one exit line")
    row["equivalence"] = int(result[0][0])
    return row


def failures(row):
    reasons = []
    for corner in CORNERS:
        setup, hold = row["slack"][corner]
        if setup < 0:
            reasons.append(f"{corner} setup")
        if hold < 0:
            reasons.append(f"{corner} hold")
    if row["drc"]:
        reasons.append("DRC")
    if row["unrouted"]:
        reasons.append("unrouted")
    if row["equivalence"] != 0:
        reasons.append(f"equivalence exit {row['equivalence']}")
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="unit folders of the layout runs")
    args = parser.parse_args()

    failed = 0
    for folder in args.folders:
        try:
            row = parse_unit(folder)
        except ReportError as error:
            print(f"{folder.name} unparsed: {error}")
            failed += 1
            continue
        reasons = failures(row)
        wc_setup, wc_hold = row["slack"]["WC"]
        bc_setup, bc_hold = row["slack"]["BC"]
        print(
            f"{row['unit']} cells={row['cells']} macros={row['macros']} area={row['area']:.1f}"
            f" wc_setup={wc_setup:.1f} wc_hold={wc_hold:.1f} bc_setup={bc_setup:.1f} bc_hold={bc_hold:.1f}"
            f" drc={row['drc']} unrouted={row['unrouted']} eq={'proved' if row['equivalence'] == 0 else 'failed'}"
            f" size={row['size']}" + (f" FAIL({', '.join(reasons)})" if reasons else "")
        )
        if reasons:
            failed += 1
    if failed:
        print(f"{failed} of {len(args.folders)} units failed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

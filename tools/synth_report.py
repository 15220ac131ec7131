#!/usr/bin/env python3
"""Print area and worst setup slack of synthesis runs, one line per unit."""

import argparse
import re
import sys
from pathlib import Path

AREA_LINE = re.compile(r"^area (\S+)$")
CLOCK_LINE = re.compile(r"^clock (\S+) period (\S+)$")
WORST_LINE = re.compile(r"^worst slack (\S+)$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (\S+)$")
STARTPOINT_LINE = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
RESULT_LINE = re.compile(r"^Note: \[FLOW-040\] .* the clock of (\S+) ps is (met with|missed by) (\S+) ps")
ERROR_LINE = re.compile(r"^(ERROR|Error)")
OUT_OF_REACH_LINE = re.compile(r"^Note: \[FLOW-042\] ")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path} is empty")
    return lines


def parse_number(text, path):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"{path}: '{text}' is not a number") from error


def parse_area(folder):
    path = folder / "area.rpt"
    match = AREA_LINE.match(read_lines(path)[0])
    if not match:
        raise ReportError(f"{path}: first line is not the design area")
    parse_number(match.group(1), path)
    return match.group(1)


def parse_timing(folder, period):
    path = folder / "timing.rpt"
    lines = read_lines(path)

    # Clock lines, then the worst slack, then the worst path
    index = 0
    clocks = []
    while index < len(lines) and CLOCK_LINE.match(lines[index]):
        clocks.append(CLOCK_LINE.match(lines[index]).groups())
        index += 1
    if not clocks:
        raise ReportError(f"{path}: no clock is defined")
    for name, value in clocks:
        if parse_number(value, path) != period:
            raise ReportError(f"{path}: clock {name} has period {value}, expected {period:g}")

    if index >= len(lines) or not WORST_LINE.match(lines[index]):
        raise ReportError(f"{path}: line {index + 1} is not the worst slack")
    worst = WORST_LINE.match(lines[index]).group(1)
    index += 1

    if index + 1 >= len(lines):
        raise ReportError(f"{path}: the worst path is missing")
    endpoint = ENDPOINT_LINE.match(lines[index])
    startpoint = STARTPOINT_LINE.match(lines[index + 1])
    if not endpoint or not startpoint:
        raise ReportError(f"{path}: line {index + 1} does not open a timed path")
    if parse_number(endpoint.group(2), path) != parse_number(worst, path):
        raise ReportError(f"{path}: worst path slack {endpoint.group(2)} differs from worst slack {worst}")
    return worst, startpoint.group(1), endpoint.group(1)


def parse_log(folder, period):
    path = folder / "synth.log"
    lines = read_lines(path)
    results = [RESULT_LINE.match(line) for line in lines if RESULT_LINE.match(line)]
    if len(results) != 1:
        errors = [line for line in lines if ERROR_LINE.match(line)]
        cause = errors[0] if errors else "no single result line and no error in the log"
        raise ReportError(f"synthesis failed: {cause}")

    # The estimate of the layout, as a slack
    clock, verdict, margin = results[0].groups()
    if parse_number(clock, path) != period:
        raise ReportError(f"{path}: synthesis aimed at {clock} ps, expected {period:g}")
    parse_number(margin, path)
    estimate = margin if verdict == "met with" else "-" + margin
    return estimate, any(OUT_OF_REACH_LINE.match(line) for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="one output folder per unit")
    parser.add_argument("--period", type=float, default=3125.0, help="expected clock period in ps")
    parser.add_argument("--require-met", action="store_true",
                        help="fail on negative slack, a negative estimate or a clock out of reach")
    args = parser.parse_args()

    status = 0
    for folder in args.folders:
        unit = folder.name
        try:
            estimate, out_of_reach = parse_log(folder, args.period)
            area = parse_area(folder)
            slack, start, end = parse_timing(folder, args.period)
        except ReportError as error:
            print(f"{unit} unparsed: {error}")
            status = 1
            continue

        note = " (clock out of reach: other paths were not built for it)" if out_of_reach else ""
        print(f"{unit} area={area} slack={slack} estimate={estimate} from={start} to={end}{note}")
        if args.require_met:
            misses = []
            if float(slack) < 0:
                misses.append(f"slack {slack} ps")
            if float(estimate) < 0:
                misses.append(f"estimate {estimate} ps")
            if out_of_reach:
                misses.append("clock out of reach")
            if misses:
                print(f"{unit} fails the {args.period:g} ps clock: {', '.join(misses)}")
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

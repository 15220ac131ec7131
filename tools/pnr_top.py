#!/usr/bin/env python3
"""Parameters of unit instances, the glue netlist of a block, and the report of its assembled timing."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def verilog_number(text):
    """Plain or sized integer literal (8, 32'sh00000200, 4'd3) as an int, else None."""
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"[0-9]+", text)
    if match:
        return int(text)
    match = re.fullmatch(r"[0-9]*'s?([bodhBODH])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1).lower()]
        return int(match.group(2), base)
    return None


def bindings(block):
    return re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", block)


# Parameters of one instance

def instance_params(source, instance):
    """NAME=VALUE for each parameter that the instance sets, each value an integer
    literal or a parameter of the same file that is one."""
    text = read_text(source)
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.DOTALL)
    text = re.sub(r"//[^\n]*", " ", text)
    match = re.search(r"#\s*\(((?:[^()]|\([^()]*\))*)\)\s*" + re.escape(instance) + r"\s*\(", text)
    if not match:
        raise ReportError(f"{source}: no instance {instance} with parameters")
    constants = {
        name: verilog_number(value)
        for name, value in re.findall(r"\b(?:localparam|parameter)\s+(\w+)\s*=\s*([^;,]+?)\s*[;,]", text)
    }
    params = []
    for name, value in bindings(match.group(1)):
        number = verilog_number(value)
        if number is None:
            number = constants.get(value)
        if number is None:
            raise ReportError(f"{source}: {instance} sets {name} to '{value}', which is no integer here")
        params.append(f"{name}={number}")
    if not params:
        raise ReportError(f"{source}: {instance} sets no parameter")
    return params


# Glue netlist

SIZE_LINE = re.compile(r"^size (.+)$")
INSTANCE_LINE = re.compile(r"^(\s*)(\w+)\s+(?:#\((.*)\)\s+)?(\\?\S+)\s*\($")


def unit_size(folder):
    lines = read_text(folder / "size.txt").splitlines()
    if len(lines) != 1 or not SIZE_LINE.match(lines[0]):
        raise ReportError(f"{folder / 'size.txt'}: expected one size line")
    size = SIZE_LINE.match(lines[0]).group(1)
    if size == "full":
        return {}
    params = {}
    for word in size.split():
        name, _, value = word.partition("=")
        number = verilog_number(value)
        if not name or number is None:
            raise ReportError(f"{folder / 'size.txt'}: cannot read '{word}'")
        params[name] = number
    return params


def glue(args):
    """Checks each unit instance against the size its layout was run at, and
    writes the netlist without the parameters of the units, which the timer
    cannot read."""
    units = {}
    for entry in args.unit:
        module, _, folder = entry.partition("=")
        if not module or not folder:
            raise ReportError(f"--unit {entry}: expected MODULE=FOLDER")
        units[module] = Path(folder)
    seen = {}
    lines = read_text(args.netlist).splitlines()
    out = []
    for line in lines:
        match = INSTANCE_LINE.match(line)
        if match and match.group(2) in units:
            indent, module, params_text, instance = match.groups()
            given = {}
            for name, value in bindings(params_text or ""):
                number = verilog_number(value)
                if number is None:
                    raise ReportError(f"{args.netlist}: {instance} parameter {name} is '{value}'")
                given[name] = number
            laid_out = unit_size(units[module])
            for name, value in laid_out.items():
                if given.get(name) != value:
                    raise ReportError(
                        f"{instance} ({module}) was laid out with {name}={value}, "
                        f"but the block gives it {given.get(name, 'its default')}"
                    )
            if module in seen:
                raise ReportError(f"{module} is instantiated twice ({seen[module]}, {instance})")
            seen[module] = instance
            line = f"{indent}{module} {instance} ("
        out.append(line)
    missing = sorted(set(units) - set(seen))
    if missing:
        raise ReportError(f"{args.netlist}: no instance of {', '.join(missing)}")
    args.out.write_text("\n".join(out) + "\n")
    for module, instance in sorted(seen.items(), key=lambda item: item[1]):
        print(f"{instance} {module} size {' '.join(f'{k}={v}' for k, v in unit_size(units[module]).items()) or 'full'}")
    return 0


# Report of the assembled timing

RESULT_LINE = re.compile(r"^corner (\S+) exit ([0-9]+) wall ([0-9]+)$")
PATH_PATTERN = (r"slack (-?[0-9.]+) crossings ([0-9]+) units (\S+) from (\S+) to (\S+)$")
REPORT_LINES = {
    "block": re.compile(r"^block (\S+) corner (\S+) units ([0-9]+) glue_cells ([0-9]+)$"),
    "parasitics": re.compile(r"^parasitics unannotated ([0-9]+) partial ([0-9]+)$"),
    "clock": re.compile(r"^clock (\S+) sinks ([0-9.]+) ([0-9.]+) top ([0-9.]+)$"),
    "boundary": re.compile(r"^boundary pins ([0-9]+)$"),
    "path": re.compile(r"^(all|crossing) (max|min) " + PATH_PATTERN),
}


def parse_corner(folder, corner, units):
    path = folder / f"top_timing_{corner}.rpt"
    found = {name: [] for name in REPORT_LINES}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        for name, pattern in REPORT_LINES.items():
            match = pattern.match(line)
            if match:
                found[name].append(match.groups())
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
    for name in ("block", "parasitics", "boundary"):
        if len(found[name]) != 1:
            raise ReportError(f"{path}: expected one {name} line, found {len(found[name])}")
    block, read_corner, count, glue_cells = found["block"][0]
    if read_corner != corner or int(count) != units or len(found["clock"]) != units:
        raise ReportError(f"{path}: {count} units and {len(found['clock'])} clocks at {read_corner}, "
                          f"expected {units} at {corner}")
    paths = {}
    for kind, check, slack, crossings, path_units, start, end in found["path"]:
        paths[(kind, check)] = (float(slack), int(crossings), path_units, start, end)
    if len(paths) != 4 or len(found["path"]) != 4:
        raise ReportError(f"{path}: expected the worst setup and hold path of all paths and of crossing ones")
    return block, int(glue_cells), found["parasitics"][0], found["clock"], paths


def report(args):
    folder = args.folder
    results = {}
    for line in read_text(folder / "result").splitlines():
        match = RESULT_LINE.match(line)
        if not match:
            raise ReportError(f"{folder / 'result'}: unparsed line '{line}'")
        results[match.group(1)] = int(match.group(2))
    status = 0
    for corner in CORNERS:
        if corner not in results:
            raise ReportError(f"{folder}: no timing run at {corner}")
        if results[corner] != 0:
            raise ReportError(f"{folder}: the timing run at {corner} exited {results[corner]}")
        block, glue_cells, parasitics, clocks, paths = parse_corner(folder, corner, args.units)
        setup_all, _, _, _, _ = paths[("all", "max")]
        hold_all, _, _, _, _ = paths[("all", "min")]
        setup, crossings, units, start, end = paths[("crossing", "max")]
        hold, hold_crossings, hold_units, hold_start, hold_end = paths[("crossing", "min")]
        top_delays = [float(clock[3]) for clock in clocks]
        print(f"{block} {corner} setup={setup_all:.1f} hold={hold_all:.1f} "
              f"crossing_setup={setup:.1f} crossings={crossings} units={units} "
              f"crossing_hold={hold:.1f} units={hold_units} "
              f"unannotated={parasitics[0]} partial={parasitics[1]} glue_cells={glue_cells} "
              f"top_clock_max={max(top_delays):.1f}")
        print(f"  worst crossing setup path from {start} to {end}")
        print(f"  worst crossing hold path from {hold_start} to {hold_end}")
        misses = []
        if setup_all < 0 or hold_all < 0:
            misses.append("negative slack")
        if setup < args.wire:
            misses.append(f"a path through a unit boundary keeps less than the {args.wire:g} ps wire allowance")
        if hold < 0:
            misses.append("negative hold slack through a unit boundary")
        if misses:
            print(f"{block} {corner} fails: {'; '.join(misses)}")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    params = commands.add_parser("params", help="parameters that an instance sets, as NAME=VALUE")
    params.add_argument("source", type=Path)
    params.add_argument("instance")

    netlist = commands.add_parser("glue", help="check and write the glue netlist")
    netlist.add_argument("--netlist", type=Path, required=True)
    netlist.add_argument("--out", type=Path, required=True)
    netlist.add_argument("--unit", action="append", default=[], help="MODULE=FOLDER of a laid-out unit")

    timing = commands.add_parser("report", help="one line per corner of an assembled block")
    timing.add_argument("folder", type=Path)
    timing.add_argument("--units", type=int, required=True, help="units the block must have")
    timing.add_argument("--wire", type=float, required=True, help="setup slack in ps that a path through a unit boundary keeps for the top-level wires")

    args = parser.parse_args()
    try:
        if args.command == "params":
            print(" ".join(instance_params(args.source, args.instance)))
            return 0
        if args.command == "glue":
            return glue(args)
        if args.command == "report":
            return report(args)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 1


if __name__ == "__main__":
    sys.exit(main())

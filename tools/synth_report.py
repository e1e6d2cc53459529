#!/usr/bin/env python3
"""Summarizes the gatesyn reports of each build and fails on a missing report
or a line it cannot parse."""

import argparse
import re
import sys
from pathlib import Path

STAMP = re.compile(r"^# generated-by: gatesyn ")
RESULT_LINE = re.compile(r"^(cells|registers) (\d+)$|^(area|worst slack|total negative slack) (-?[\d.]+|none)$"
                         r"|^(cpu) ([\d.]+) s$|^(peak memory) (\d+) MB$")
RESULT_NOTE = "slacks are by ideal clocks and wires by fan-out alone"
CELL_LINE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
CELL_TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL_PORTS = re.compile(r"^\s+\d+\s+- port( bit)?s$")
CELL_CHIP = re.compile(r"^\s+Chip area for module '\\\S+': ([\d.]+)$"
                       r"|^\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$")
END_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
NO_PATH = "no path is found"
FLOW_040 = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of (\d+) ps is (met with|missed by) (\d+) ps")
MACRO_PREFIXES = ("fakeram", "fakeregfile")

# First levels of the hierarchy in cal_top and the unit each one is
UNITS = [
    (re.compile(r"^gen_port\[\d+\]\.u_rx\."), "rx"),
    (re.compile(r"^gen_port\[\d+\]\.u_route\."), "route"),
    (re.compile(r"^gen_port\[\d+\]\.u_cdiv_chan\."), "cdiv"),
    (re.compile(r"^gen_port\[\d+\]\.u_tx\."), "tx"),
    (re.compile(r"^u_order\.gen_ingress\[\d+\]\.u_ingress\.u_fence\."), "order fence"),
    (re.compile(r"^u_order\.gen_ingress\[\d+\]\.u_ingress\.u_push\."), "order issue"),
    (re.compile(r"^u_order\.gen_ingress\[\d+\]\.u_ingress\.u_release\."), "order issue"),
    (re.compile(r"^u_order\.gen_ingress\[\d+\]\."), "order ingress"),
    (re.compile(r"^u_order\.u_egress\."), "order egress"),
    (re.compile(r"^u_order\."), "order"),
    (re.compile(r"^u_p2pcam\."), "p2pcam"),
    (re.compile(r"^u_dwr\."), "dwr"),
    (re.compile(r"^u_drd\."), "drd"),
    (re.compile(r"^u_outb\."), "outb"),
    (re.compile(r"^u_err\."), "err"),
    (re.compile(r"^u_time\."), "time"),
    (re.compile(r"^u_cdiv_ns\."), "cdiv"),
    (re.compile(r"^u_regs\."), "regs"),
    (re.compile(r"^u_rst_sync\."), "reset"),
]


class ParseError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ParseError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines:
        raise ParseError(f"empty report {path}")
    return [line for line in lines if not STAMP.match(line)]


def unit_of(name):
    if "." not in name.split("/")[0]:
        return "port"
    for pattern, unit in UNITS:
        if pattern.match(name):
            return unit
    raise ParseError(f"no unit for {name}")


def register_of(pin):
    """Register or port name without bit index, pin or cell tag."""
    name = pin.split("/")[0] if "." in pin.split("/")[0] else pin
    name = re.sub(r"\$_\w+$", "", name)
    name = re.sub(r"\.gen_row\[\d+\]\.gen_column\[\d+\]", "", name)
    name = re.sub(r"\[\d+\]$", "", name)
    return name


def parse_results(path):
    figures = {}
    for line in read_lines(path):
        if line.startswith(RESULT_NOTE):
            continue
        match = RESULT_LINE.match(line)
        if not match:
            raise ParseError(f"{path}: unparsed line: {line}")
        groups = [group for group in match.groups() if group is not None]
        figures[groups[0]] = groups[1]
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in figures:
            raise ParseError(f"{path}: no {key}")
    return figures


def parse_cells(path):
    macros = {}
    total = None
    for line in read_lines(path):
        if not line.strip() or line.startswith("=== ") or CELL_PORTS.match(line):
            continue
        if CELL_CHIP.match(line):
            continue
        match = CELL_TOTAL.match(line)
        if match:
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = CELL_LINE.match(line)
        if not match:
            raise ParseError(f"{path}: unparsed line: {line}")
        if match.group(3).startswith(MACRO_PREFIXES):
            macros[match.group(3)] = (int(match.group(1)), float(match.group(2)))
    if total is None:
        raise ParseError(f"{path}: no total")
    return total, macros


def parse_ends(path, allow_empty=False):
    ends = []
    lines = read_lines(path) if not allow_empty or path.stat().st_size else []
    for line in lines:
        if not line.strip() or (allow_empty and line == NO_PATH):
            continue
        match = END_LINE.match(line)
        if not match:
            raise ParseError(f"{path}: unparsed line: {line}")
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


def parse_log(path):
    if not path.is_file():
        raise ParseError(f"missing log {path}")
    lines = path.read_text().splitlines()
    # A constraint that did not apply, or an error, makes the timing unusable
    for line in lines:
        if line.startswith("ERROR:") or "[SDC-" in line:
            raise ParseError(f"{path}: {line}")
    for line in lines:
        match = FLOW_040.search(line)
        if match:
            slack = int(match.group(6))
            return slack if match.group(5) == "met with" else -slack
    raise ParseError(f"{path}: no estimate of the layout")


def summarize(build, folder, log, count):
    results = parse_results(folder / "results.txt")
    (cells, area), macros = parse_cells(folder / "cells.txt")
    if cells != int(results["cells"]):
        raise ParseError(f"{build}: cell counts differ between reports")
    estimate = parse_log(log)
    failing = parse_ends(folder / "failing_ends.txt", allow_empty=True)
    if float(results["worst slack"]) < 0 and not failing:
        raise ParseError(f"{build}: negative slack but no failing endpoints listed")
    ends = parse_ends(folder / "paths_end.txt")

    out = [f"Build {build}"]
    out.append(f"  cells {cells}, registers {results['registers']}, area {area:.1f} um^2")
    macro_count = sum(number for number, _ in macros.values())
    macro_area = sum(area for _, area in macros.values())
    out.append(f"  RAM macros {macro_count}, area {macro_area:.1f} um^2")
    for name in sorted(macros):
        out.append(f"    {macros[name][0]:4d} x {name}")
    out.append(f"  worst setup slack, netlist timed with ideal clock: {results['worst slack']} ps")
    out.append(f"  worst setup slack, estimate of the layout: {estimate} ps")
    out.append(f"  failing endpoints: {len(failing)}")

    by_unit = {}
    for end, slack, start in failing:
        key = (unit_of(start), unit_of(end))
        worst, number = by_unit.get(key, (0.0, 0))
        by_unit[key] = (min(worst, slack), number + 1)
    if by_unit:
        out.append("  failing endpoints by unit (start -> end: worst slack, endpoints)")
        for key, (worst, number) in sorted(by_unit.items(), key=lambda item: item[1][0]):
            out.append(f"    {key[0]} -> {key[1]}: {worst:.1f} ps, {number}")

    # Bits of one bus and columns of one RAM count as one path
    distinct = {}
    for end, slack, start in ends:
        key = (register_of(start), register_of(end))
        if key not in distinct or slack < distinct[key][0]:
            distinct[key] = (slack, start, end)
    worst_paths = sorted(distinct.values())[:count]
    out.append(f"  {len(worst_paths)} worst paths, one per pair of buses")
    for slack, start, end in worst_paths:
        out.append(f"    {slack:8.1f}  [{unit_of(start)} -> {unit_of(end)}] "
                   f"{register_of(start)} -> {register_of(end)}")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default="build/synth", type=Path)
    parser.add_argument("--paths", default=20, type=int)
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()
    status = 0
    for build in args.builds:
        try:
            lines = summarize(build, args.dir / build, args.dir / f"{build}.log", args.paths)
        except ParseError as error:
            print(f"ERROR: {error}")
            status = 1
            continue
        print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Reads the figures of each unit's layout and fails on a missing report, an
unparsed line or a layout that is not clean."""

import argparse
import re
import sys
from pathlib import Path

FIGURE = re.compile(r"^pnr (cells|signal_nets|unrouted_nets) (\d+)$|^pnr (core_area) ([\d.]+)$")
CORNER = re.compile(r"^pnr corner (\S+)$")
DELAY = re.compile(r"^pnr delay (max|min)$")
GROUP = re.compile(r"^(\S+)\s+(-?[\d.]+)$")
GROUP_HEADER = re.compile(r"^Group\s+Slack$|^-+$")
DRC_ENTRY = re.compile(r"^violation type: ")
DRC_COUNT = re.compile(r"Number of violations = (\d+)\.")
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def parse_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    corner = None
    key = None
    inside = False
    ended = False
    for line in path.read_text().splitlines():
        line = line.strip()
        if not inside:
            inside = line.startswith("pnr ")
            if not inside:
                continue
        if line == "pnr end":
            ended = True
            break
        match = FIGURE.match(line)
        if match:
            groups = [group for group in match.groups() if group is not None]
            figures[groups[0]] = float(groups[1])
            continue
        match = CORNER.match(line)
        if match:
            corner = match.group(1)
            key = None
            continue
        match = DELAY.match(line)
        if match and corner:
            key = f"slack {match.group(1)} {corner}"
            figures[key] = None
            continue
        if not line or GROUP_HEADER.match(line):
            continue
        match = GROUP.match(line)
        if match and key:
            slack = float(match.group(2))
            figures[key] = slack if figures[key] is None else min(figures[key], slack)
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if not ended:
        raise ReportError(f"{path}: report ends early")
    needed = ["cells", "signal_nets", "unrouted_nets", "core_area"]
    needed += [f"slack {delay} {corner}" for delay in ("max", "min") for corner in CORNERS]
    for key in needed:
        if figures.get(key) is None:
            raise ReportError(f"{path}: no {key}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if DRC_ENTRY.match(line))


def last_drc_count(path):
    """Violations after the router's last iteration, as its log gives them."""
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    counts = DRC_COUNT.findall(path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def check_log(path):
    if not path.is_file():
        raise ReportError(f"missing log {path}")
    for line in path.read_text().splitlines():
        if line.startswith("[ERROR") or line.startswith("Error:"):
            raise ReportError(f"{path}: {line}")


def summarize(folder, unit):
    check_log(folder / "flow.log")
    figures = parse_figures(folder / "figures.log")
    drc = count_drc(folder / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt")
    logged = last_drc_count(folder / "logs" / "asap7" / unit / "base" / "5_2_route.log")
    if logged != drc:
        raise ReportError(f"{unit}: the router logs {logged} violations, its report lists {drc}")
    problems = []
    if figures["unrouted_nets"]:
        problems.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    for corner in CORNERS:
        for delay, name in (("max", "setup"), ("min", "hold")):
            if figures[f"slack {delay} {corner}"] < 0:
                problems.append(f"{name} missed at {corner}")
    slacks = ", ".join(f"{corner} setup {figures[f'slack max {corner}']:.1f} hold "
                       f"{figures[f'slack min {corner}']:.1f}" for corner in CORNERS)
    line = (f"{unit}: {int(figures['cells'])} cells, core {figures['core_area']:.1f} um^2, "
            f"{int(figures['signal_nets'])} nets, {int(figures['unrouted_nets'])} unrouted, "
            f"{drc} DRC, slack (ps) {slacks}")
    return line, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default="build/pnr", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    status = 0
    for unit in args.units:
        try:
            line, problems = summarize(args.dir / unit, unit)
        except ReportError as error:
            print(f"ERROR: {unit}: {error}")
            status = 1
            continue
        print(line)
        if problems:
            print(f"FAIL: {unit}: " + ", ".join(problems))
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

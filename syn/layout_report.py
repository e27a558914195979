#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CHECKS_FILE = "6_layout_checks.rpt"
ROUTER_DRC_FILE = "5_route_drc.rpt"

FIGURE_LINE = re.compile(r"(?P<name>[a-z ]+?) (?P<value>-?\d+(\.\d+)?)")
DRC_REPORT_LINE = re.compile(r"drc report (?P<path>\S+)")
VIOLATION_LINE = re.compile(r"violation type: .+")
VIOLATION_DETAIL = re.compile(r"\s+(srcs|comment|bbox|layer|type|net|inst|pin|obs)\b.*")
PATH_START = re.compile(r"Startpoint: (?P<name>\S+).*")
PATH_END = re.compile(r"Endpoint: (?P<name>\S+).*")
PATH_SLACK = re.compile(r"\s*(?P<slack>-?\d+(\.\d+)?)\s+slack \((MET|VIOLATED)\)")

SECTION_FIGURES = {
    "cells": ("standard cells", "macros", "fill and tap cells", "area"),
    "routing": ("signal nets", "unrouted nets", "wiring faults"),
    "floorplan": ("core width", "core height", "utilization"),
}
TIMING_FIGURES = ("setup slack", "hold slack")
UNTIMED_LINE = re.compile(r"(?P<side>setup|hold) slack untimed")


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), start=1):
        if line.startswith("== "):
            current = line[3:].strip()
            sections[current] = []
        elif line.strip():
            if current is None:
                raise ReportError(f"{path}:{number}: a line before the first section")
            sections[current].append((number, line.strip()))
    return sections


def figures(path, sections, name, expected):
    if name not in sections:
        raise ReportError(f"{path} has no section '{name}'")
    values = {}
    for number, text in sections[name]:
        if DRC_REPORT_LINE.fullmatch(text):
            values["drc report"] = DRC_REPORT_LINE.fullmatch(text)["path"]
            continue
        match = FIGURE_LINE.fullmatch(text)
        if not match or match["name"] not in expected:
            raise ReportError(f"{path}:{number}: cannot read '{text}'")
        values[match["name"]] = float(match["value"])
    missing = [figure for figure in expected if figure not in values]
    if missing:
        raise ReportError(f"{path}: section '{name}' lacks {', '.join(missing)}")
    return values


def reset_figures(path, sections, corner):
    name = f"reset {corner}"
    for number, text in sections.get(name, []):
        match = UNTIMED_LINE.fullmatch(text)
        if match:
            raise ReportError(f"{path}:{number}: no {match['side']} path from rst_n is timed at {corner}")
    return figures(path, sections, name, TIMING_FIGURES)


def count_violations(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), start=1):
        if not line.strip():
            continue
        if VIOLATION_LINE.fullmatch(line.strip()):
            count += 1
        elif not VIOLATION_DETAIL.fullmatch(line):
            raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")
    return count


def worst_path(path):
    """Start, end and slack of the path with the least slack in a timing report."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    worst = None
    start = end = None
    for line in path.read_text(encoding="utf-8").splitlines():
        if PATH_START.fullmatch(line):
            start, end = PATH_START.fullmatch(line)["name"], None
        elif PATH_END.fullmatch(line):
            end = PATH_END.fullmatch(line)["name"]
        elif PATH_SLACK.fullmatch(line):
            if start is None or end is None:
                raise ReportError(f"{path}: a slack without its start and end")
            slack = float(PATH_SLACK.fullmatch(line)["slack"])
            if worst is None or slack < worst[2]:
                worst = (start, end, slack)
            start = end = None
    if worst is None:
        raise ReportError(f"{path} holds no complete path")
    return worst


def main():
    parser = argparse.ArgumentParser(description="Figures of the finished layout, failing on any check not met.")
    parser.add_argument("--reports", required=True, type=Path, help="reports folder of the flow")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--unit", default="ps")
    args = parser.parse_args()

    problems = []
    try:
        checks_path = args.reports / CHECKS_FILE
        sections = read_sections(checks_path)
        cells = figures(checks_path, sections, "cells", SECTION_FIGURES["cells"])
        routing = figures(checks_path, sections, "routing", SECTION_FIGURES["routing"])
        floorplan = figures(checks_path, sections, "floorplan", SECTION_FIGURES["floorplan"])
        if "drc report" not in routing:
            raise ReportError(f"{checks_path}: section 'routing' names no DRC report")
        final_drc = count_violations(Path(routing["drc report"]))
        router_drc = count_violations(args.reports / ROUTER_DRC_FILE)
        timing = {}
        reset = {}
        paths = {}
        for corner in args.corners:
            timing[corner] = figures(checks_path, sections, f"timing {corner}", TIMING_FIGURES)
            reset[corner] = reset_figures(checks_path, sections, corner)
            for side in ("setup", "hold"):
                paths[corner, side] = worst_path(args.reports / f"6_{side}_{corner}.rpt")
                reset_path = args.reports / f"6_reset_{side}_{corner}.rpt"
                paths[corner, f"reset {side}"] = worst_path(reset_path)
                if paths[corner, f"reset {side}"][0] != "rst_n":
                    raise ReportError(f"{reset_path}: the worst path does not start at rst_n")
    except (OSError, ReportError) as error:
        print(f"layout_report: {error}")
        return 1

    print(f"standard cells: {int(cells['standard cells'])}")
    print(f"macros: {int(cells['macros'])}")
    print(f"cell area, macros included: {cells['area']:.1f} um2")
    print(
        f"core: {floorplan['core width']:.1f} um x {floorplan['core height']:.1f} um, "
        f"{floorplan['utilization']:.1f}% utilization"
    )
    print(f"signal nets: {int(routing['signal nets'])}, unrouted: {int(routing['unrouted nets'])}")
    print(f"wiring faults: {int(routing['wiring faults'])}")
    print(f"DRC violations: {router_drc} after routing, {final_drc} on the final layout")
    for corner in args.corners:
        for side in ("setup", "hold"):
            slack = timing[corner][f"{side} slack"]
            start, end, _ = paths[corner, side]
            print(f"{corner} worst {side} slack: {slack:.1f} {args.unit} ({start} to {end})")
            if slack < 0:
                problems.append(f"{side} slack at {corner} is negative")
    for corner in args.corners:
        for side in ("setup", "hold"):
            slack = reset[corner][f"{side} slack"]
            start, end, _ = paths[corner, f"reset {side}"]
            print(f"{corner} reset {side} slack: {slack:.1f} {args.unit} ({start} to {end})")
            if slack < 0:
                problems.append(f"reset {side} slack at {corner} is negative")

    if routing["unrouted nets"] or routing["wiring faults"]:
        problems.append("nets are left unrouted or open")
    if router_drc or final_drc:
        problems.append("the layout has DRC violations")
    for problem in problems:
        print(f"layout_report: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

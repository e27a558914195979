#!/usr/bin/env python3
import argparse
import math
import re
import sys
from collections import Counter
from pathlib import Path

CHECKS_FILE = "6_layout_checks.rpt"
ROUTER_DRC_FILE = "5_route_drc.rpt"
GAPS_FILE = "6_check_setup.rpt"
FINAL_SDC_FILE = "6_layout_checks.sdc"
READ_SDC_FILE = "1_synth.sdc"
# The flow writes the parasitics only when it extracts them, and times the layout by estimates otherwise.
PARASITICS_FILE = "6_final.spef"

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

# The clock tree propagates clk, which drops its ideal latency, and the reset is timed again from
# the clock tree on. Every other constraint must be in force at the end as it was read.
RESET_EXCEPTION = "set_false_path -from [get_ports {rst_n}]"
PROPAGATED_CLOCK = re.compile(r"set_propagated_clock (?P<clock>\[get_clocks \{\S+\}\])")
IDEAL_LATENCY = re.compile(r"set_clock_latency \d+(\.\d+)? (?P<clock>\[get_clocks \{\S+\}\])")
PORT_CLOCK = re.compile(r"create_clock -name (?P<name>\S+) .*\[get_ports \{\S+\}\]")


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


def sdc_statements(path):
    """Statements of an SDC file written by write_sdc, with continued lines joined."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    statements = Counter()
    pending = ""
    for line in path.read_text(encoding="utf-8").splitlines():
        text = line.strip()
        if not pending and (not text or text.startswith("#")):
            continue
        if text.endswith("\\"):
            pending += text[:-1].strip() + " "
            continue
        statements[pending + text] += 1
        pending = ""
    if pending or not statements:
        raise ReportError(f"{path} is empty or ends inside a statement")
    return statements


def constraint_changes(read, final):
    """Statements added to and dropped from the constraints read at the start of the flow."""
    propagated = Counter({text: count for text, count in final.items() if PROPAGATED_CLOCK.fullmatch(text)})
    clocks = {PROPAGATED_CLOCK.fullmatch(text)["clock"] for text in propagated}
    expected = Counter()
    for text, count in read.items():
        latency = IDEAL_LATENCY.fullmatch(text)
        if text != RESET_EXCEPTION and not (latency and latency["clock"] in clocks):
            expected[text] = count
    final = final - propagated
    return sorted(final - expected), sorted(expected - final)


def ideal_clocks(final):
    """Clocks on a port that the final timing does not take through their tree."""
    names = [PORT_CLOCK.fullmatch(text)["name"] for text in final if PORT_CLOCK.fullmatch(text)]
    return [name for name in names if f"set_propagated_clock [get_clocks {{{name}}}]" not in final]


def negative(slack):
    """A slack printed as -0.0 was negative before it was rounded."""
    return slack < 0 or math.copysign(1.0, slack) < 0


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
    parser.add_argument("--results", required=True, type=Path, help="results folder of the flow")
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
        gaps_path = args.reports / GAPS_FILE
        if not gaps_path.is_file():
            raise ReportError(f"{gaps_path} is missing")
        gaps = [line.rstrip() for line in gaps_path.read_text(encoding="utf-8").splitlines() if line.strip()]
        if not (args.results / PARASITICS_FILE).is_file():
            raise ReportError(f"{args.results / PARASITICS_FILE} is missing, so the layout was not timed after extraction")
        final_sdc = sdc_statements(args.reports / FINAL_SDC_FILE)
        added, dropped = constraint_changes(sdc_statements(args.results / READ_SDC_FILE), final_sdc)
        ideal = ideal_clocks(final_sdc)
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
    print(f"constraint gaps: {len(gaps)} lines in {GAPS_FILE}")
    for line in gaps[:20]:
        print(f"  {line}")
    print(f"constraints changed since {READ_SDC_FILE}: {len(added)} added, {len(dropped)} dropped")
    for text in added[:10]:
        print(f"  added: {text}")
    for text in dropped[:10]:
        print(f"  dropped: {text}")
    for corner in args.corners:
        for side in ("setup", "hold"):
            slack = timing[corner][f"{side} slack"]
            start, end, _ = paths[corner, side]
            print(f"{corner} worst {side} slack: {slack:.1f} {args.unit} ({start} to {end})")
            if negative(slack):
                problems.append(f"{side} slack at {corner} is negative")
    for corner in args.corners:
        for side in ("setup", "hold"):
            slack = reset[corner][f"{side} slack"]
            start, end, _ = paths[corner, f"reset {side}"]
            print(f"{corner} reset {side} slack: {slack:.1f} {args.unit} ({start} to {end})")
            if negative(slack):
                problems.append(f"reset {side} slack at {corner} is negative")

    if routing["unrouted nets"] or routing["wiring faults"]:
        problems.append("nets are left unrouted or open")
    if router_drc or final_drc:
        problems.append("the layout has DRC violations")
    if gaps:
        problems.append(f"check_setup found gaps in the constraints ({GAPS_FILE})")
    if ideal:
        problems.append(f"the clocks {', '.join(ideal)} are timed as ideal, not through their tree")
    if added or dropped:
        problems.append(f"the constraints in force differ from those the flow read ({READ_SDC_FILE})")
    for problem in problems:
        print(f"layout_report: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import math
import re
import sys

SLACK_SECTION = "worst setup slack"
CELL_SECTION = "cell usage"

SLACK_LINE = re.compile(r"worst slack (?P<slack>-?\d+(\.\d+)?)")
MODULE_LINE = re.compile(r"=== \S+ ===")
PORT_LINE = re.compile(r"\d+\s+- port( bits|s)")
TOTAL_LINE = re.compile(r"(?P<count>\d+)\s+\d+(\.\d+)?\s+cells")
CELL_LINE = re.compile(r"(?P<count>\d+)\s+\d+(\.\d+)?\s+(?P<cell>[A-Za-z_]\w*)")
AREA_LINE = re.compile(r"Chip area for module '\S+': \d+(\.\d+)?")
SEQUENTIAL_LINE = re.compile(
    r"of which used for sequential elements: \d+(\.\d+)? \(\d+(\.\d+)?%\)"
)


class ReportError(Exception):
    pass


def read_sections(path):
    sections = {}
    current = None
    with open(path, encoding="utf-8") as report:
        for number, line in enumerate(report, start=1):
            line = line.rstrip("\n")
            if line.startswith("== "):
                current = line[3:].strip()
                sections[current] = []
            elif current is not None:
                sections[current].append((number, line.strip()))
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"the report has no section '{name}'")
    lines = [(number, text) for number, text in sections[name] if text]
    if not lines:
        raise ReportError(f"the section '{name}' is empty")
    return lines


def worst_slack(sections):
    lines = section(sections, SLACK_SECTION)
    slacks = []
    for number, text in lines:
        match = SLACK_LINE.fullmatch(text)
        if not match:
            raise ReportError(f"line {number}: cannot read '{text}'")
        slacks.append(float(match["slack"]))
    if len(slacks) != 1:
        raise ReportError(f"the section '{SLACK_SECTION}' gives {len(slacks)} slacks")
    return slacks[0]


def cell_usage(sections):
    total = None
    cells = {}
    for number, text in section(sections, CELL_SECTION):
        if MODULE_LINE.fullmatch(text) or PORT_LINE.fullmatch(text):
            continue
        if AREA_LINE.fullmatch(text) or SEQUENTIAL_LINE.fullmatch(text):
            continue
        match = TOTAL_LINE.fullmatch(text)
        if match:
            if total is not None:
                raise ReportError(f"line {number}: a second cell total")
            total = int(match["count"])
            continue
        match = CELL_LINE.fullmatch(text)
        if not match:
            raise ReportError(f"line {number}: cannot read '{text}'")
        cells[match["cell"]] = cells.get(match["cell"], 0) + int(match["count"])
    if total is None:
        raise ReportError(f"the section '{CELL_SECTION}' has no cell total")
    if total != sum(cells.values()):
        raise ReportError(
            f"the cell total {total} differs from the sum of the cells {sum(cells.values())}"
        )
    return total, cells


def main():
    parser = argparse.ArgumentParser(
        description="Fail on negative setup slack in the synthesis report."
    )
    parser.add_argument("report")
    parser.add_argument("--macro", action="append", default=[], help="macro cell name")
    parser.add_argument("--unit", default="ps", help="time unit of the report")
    args = parser.parse_args()

    try:
        sections = read_sections(args.report)
        slack = worst_slack(sections)
        total, cells = cell_usage(sections)
    except (OSError, ReportError) as error:
        print(f"check_timing: {error}")
        return 1

    print(f"worst setup slack: {slack:.1f} {args.unit}")
    print(f"cells: {total}")
    for macro in args.macro:
        print(f"{macro}: {cells.get(macro, 0)} instances")

    # A slack printed as -0.0 was negative before it was rounded.
    if slack < 0 or math.copysign(1.0, slack) < 0:
        print("check_timing: setup slack is negative")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

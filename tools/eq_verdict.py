#!/usr/bin/env python3
import json
import sys

path = sys.argv[1]
try:
    with open(path, encoding="utf-8") as file:
        report = json.load(file)
    comparison = report["comparison"]
    compared = comparison["compare_points_compared"]
    comparable = comparison["compare_points_comparable"]
    problems = []
    if (report["verdict"], report["exit_code"], report["end"]) != ("EQUIVALENT", 0, "pass"):
        problems.append(f"the verdict is {report['verdict']}, exit {report['exit_code']}, end {report['end']}")
    if comparison["differences_found"]:
        problems.append(f"{comparison['differences_found']} differences were found")
    if compared == 0 or compared != comparable:
        problems.append(f"{compared} of {comparable} compare points were compared")
except (OSError, ValueError, KeyError, TypeError) as error:
    print(f"equivalence: no verdict can be read from {path}: {error!r}")
    sys.exit(1)

for problem in problems:
    print(f"equivalence: {problem} ({path})")
sys.exit(1 if problems else 0)

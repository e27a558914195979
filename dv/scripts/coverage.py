#!/usr/bin/env python3
"""Merge the Verilator coverage of every suite run and judge line, branch and cover-point coverage."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

KEY_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"
BRANCH_CASE = "case"  # case items are line points in Verilator, but each one is also a branch
SKIPPED_FOLDERS = ("rtl/chk/", "rtl/ram/models/", "rtl/mcc/chk/")
PASSING_OUTCOMES = ("pass",)


class CoverageError(Exception):
    pass


# SUITE RUNS
def check_runs(runs, suites):
    data_files = []
    cover_files = []
    problems = []
    started = []
    for suite in suites:
        run_dir = runs / suite / "verilator"
        outcome_file = run_dir / "outcome.txt"
        if not outcome_file.exists():
            problems.append(f"{suite}: no outcome, the suite did not finish")
            continue
        outcome = outcome_file.read_text().split("\n", 1)[0].strip()
        if outcome not in PASSING_OUTCOMES:
            problems.append(f"{suite}: {outcome}, see {run_dir}")
        sources = run_dir / "sources.f"
        if sources.exists():
            started.append(sources.stat().st_mtime)
        data = run_dir / "coverage.dat"
        if not data.exists() or data.stat().st_size == 0:
            problems.append(f"{suite}: no coverage data in {data}")
        else:
            data_files.append(data)
        cover = run_dir / "cover_points.yml"
        if cover.exists():
            cover_files.append((suite, cover))
    return data_files, cover_files, min(started, default=None), problems


def merge(data_files, out_dir):
    merged = out_dir / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(out_dir / "coverage.info")]
    command += [str(path) for path in data_files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise CoverageError(f"verilator_coverage failed ({result.returncode}): {result.stderr.strip()}")
    annotate = subprocess.run(
        ["verilator_coverage", "--annotate", str(out_dir / "annotated"), "--annotate-min", "1", str(merged)],
        capture_output=True,
        text=True,
    )
    if annotate.returncode != 0:
        raise CoverageError(f"verilator_coverage --annotate failed: {annotate.stderr.strip()}")
    return merged


# COVERAGE POINTS
def parse_key(text):
    fields = {}
    for part in text.split(KEY_SEPARATOR):
        if not part:
            continue
        name, _, value = part.partition(VALUE_SEPARATOR)
        fields[name] = value
    return fields


def span_lines(span, line):
    lines = set()
    for chunk in (span or "").split(","):
        if not chunk:
            continue
        first, _, last = chunk.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(merged, root, scope, outside):
    """Return {(file, line, column, type, kind): [count, lines]} with instances summed, files of the scope only."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = pattern.match(raw)
        if not match:
            raise CoverageError(f"{merged}:{number}: unparsed line {raw[:80]!r}")
        fields = parse_key(match.group(1))
        try:
            path = Path(fields["f"]).resolve()
            line = int(fields["l"])
            kind_type = fields["t"]
        except (KeyError, ValueError):
            raise CoverageError(f"{merged}:{number}: point without file, line or type")
        try:
            relative = path.relative_to(root).as_posix()
        except ValueError:
            continue
        if not relative.startswith(scope) or relative.startswith(SKIPPED_FOLDERS + tuple(outside)):
            continue
        if kind_type not in ("line", "branch"):
            continue
        key = (relative, line, fields.get("n", ""), kind_type, fields.get("o", ""))
        entry = points.setdefault(key, [0, span_lines(fields.get("S"), line)])
        entry[0] += int(match.group(2))
    return points


# EXCLUSIONS
def read_exclusions(path, root):
    """Each line: file:line | line, branch or both | text of the line | reason."""
    exclusions = []
    problems = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        stripped = raw.strip()
        if not stripped or stripped.startswith("#"):
            continue
        fields = [field.strip() for field in stripped.split(" | ")]
        if len(fields) != 4 or not all(fields):
            problems.append(f"{path}:{number}: expected 'file:line | metrics | text | reason'")
            continue
        where, metrics, text, reason = fields
        file_name, _, line_text = where.rpartition(":")
        metric_set = {metric.strip() for metric in metrics.split(",")}
        if not line_text.isdigit() or not metric_set <= {"line", "branch"}:
            problems.append(f"{path}:{number}: bad location or metric in {raw!r}")
            continue
        source = root / file_name
        line = int(line_text)
        lines = source.read_text().splitlines() if source.exists() else []
        if line > len(lines) or lines[line - 1].strip() != text:
            problems.append(f"{path}:{number}: {where} no longer reads {text!r}, so the exclusion is stale")
            continue
        exclusions.append({"file": file_name, "line": line, "metrics": metric_set, "reason": reason,
                           "where": f"{path}:{number}", "used": False})
    return exclusions, problems


# LINE AND BRANCH FIGURES
def unit_of(file_name, scope):
    """The folder of the file under the scope, or the scope's own name for a file directly in it."""
    folder, _, _ = file_name[len(scope):].rpartition("/")
    return folder.split("/")[0] if folder else scope.rstrip("/").split("/")[-1]


def measure(points, exclusions, scope):
    excluded_lines = {(item["file"], item["line"]): item for item in exclusions if "line" in item["metrics"]}
    excluded_branches = {(item["file"], item["line"]): item for item in exclusions if "branch" in item["metrics"]}
    problems = []

    # LINES
    line_hits = defaultdict(int)
    for (file_name, _, _, kind_type, _), (count, lines) in points.items():
        if kind_type != "line":
            continue
        for line in lines:
            line_hits[(file_name, line)] = max(line_hits[(file_name, line)], count)

    # BRANCHES
    branch_hits = {}
    for (file_name, line, column, kind_type, kind), (count, _) in points.items():
        if kind_type == "branch" or kind == BRANCH_CASE:
            branch_hits[(file_name, line, column, kind)] = count

    units = defaultdict(lambda: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0})
    missed_lines = []
    missed_branches = []
    for (file_name, line), count in sorted(line_hits.items()):
        item = excluded_lines.get((file_name, line))
        if item:
            item["used"] = True
            if count:
                problems.append(f"{item['where']}: excluded line {file_name}:{line} was run {count} times")
            continue
        unit = units[unit_of(file_name, scope)]
        unit["lines"] += 1
        unit["lines_hit"] += bool(count)
        if not count:
            missed_lines.append((file_name, line))
    for (file_name, line, column, kind), count in sorted(branch_hits.items()):
        item = excluded_branches.get((file_name, line))
        if item:
            item["used"] = True
            if count:
                problems.append(f"{item['where']}: excluded branch {file_name}:{line} ({kind}) was taken {count} times")
            continue
        unit = units[unit_of(file_name, scope)]
        unit["branches"] += 1
        unit["branches_hit"] += bool(count)
        if not count:
            missed_branches.append((file_name, line, kind))
    for item in exclusions:
        if not item["used"]:
            problems.append(f"{item['where']}: {item['file']}:{item['line']} has no coverage point to exclude")
    return units, missed_lines, missed_branches, problems


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# COVER POINTS
def required_cover_points(plan, prefix):
    """Names with the prefix in the first column of the list-table under the heading Cover points."""
    text = plan.read_text().splitlines()
    names = []
    inside = False
    for index, line in enumerate(text):
        if index + 1 < len(text) and set(text[index + 1].strip()) == {"-"} and line.strip():
            inside = line.strip() == "Cover points"
            continue
        if inside:
            match = re.match(r"^\s*\* - (" + re.escape(prefix) + r"\.[\w.]+)\s*$", line)
            if match:
                names.append(match.group(1))
    return names


def merge_cover_points(cover_files):
    merged = {}
    for suite, path in cover_files:
        try:
            data = yaml.safe_load(path.read_text()) or {}
        except yaml.YAMLError as error:
            raise CoverageError(f"{suite}: unparsable {path}: {error}")
        for name, attributes in data.items():
            bins = attributes.get("bins:_hits")
            if bins is None:
                continue
            entry = merged.setdefault(name, {"at_least": attributes.get("at_least", 1), "bins": defaultdict(int)})
            for bin_name, hits in bins.items():
                entry["bins"][str(bin_name)] += int(hits)
    return merged


# REPORT
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder of the suite run folders")
    parser.add_argument("--out", required=True, help="folder for the merged data and the reports")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="verification notes holding the cover-point table")
    parser.add_argument("--cover-prefix", default="top", help="first part of the names of the plan's cover points")
    parser.add_argument("--scope", default="rtl/", help="folder whose files are measured, each subfolder a unit")
    parser.add_argument("--outside", nargs="*", default=[], help="folders of the scope left out")
    parser.add_argument("--minimum", type=float, default=90.0, help="lowest total line and branch coverage, percent")
    parser.add_argument("--suites", nargs="+", required=True)
    args = parser.parse_args()

    root = Path.cwd().resolve()
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    failures = []

    data_files, cover_files, started, problems = check_runs(Path(args.runs), args.suites)
    failures += problems
    if not data_files:
        failures.append("no coverage data from any suite")
        return report_failures(failures)

    try:
        merged = merge(data_files, out_dir)
        points = read_points(merged, root, args.scope, args.outside)
    except CoverageError as error:
        failures.append(str(error))
        return report_failures(failures)
    if not points:
        failures.append(f"{merged} holds no line or branch point under {args.scope}")
        return report_failures(failures)

    # A source edited during the runs leaves points on lines that no longer match.
    for file_name in sorted({key[0] for key in points}):
        if started is not None and (root / file_name).stat().st_mtime > started:
            failures.append(f"{file_name} changed after the suites started, so its lines are not trusted")

    exclusions, problems = read_exclusions(Path(args.exclusions), root)
    failures += problems
    units, missed_lines, missed_branches, problems = measure(points, exclusions, args.scope)
    failures += problems

    # PER UNIT
    print(f"{'unit':12} {'lines':>16} {'branches':>16}")
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
    for name in sorted(units):
        unit = units[name]
        for field in total:
            total[field] += unit[field]
        print(f"{name:12} {unit['lines_hit']:>5}/{unit['lines']:<5} {percent(unit['lines_hit'], unit['lines']):5.1f}%"
              f" {unit['branches_hit']:>5}/{unit['branches']:<5} {percent(unit['branches_hit'], unit['branches']):5.1f}%")
    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    print(f"{'total':12} {total['lines_hit']:>5}/{total['lines']:<5} {line_total:5.1f}%"
          f" {total['branches_hit']:>5}/{total['branches']:<5} {branch_total:5.1f}%")
    print(f"{len(exclusions)} exclusions applied from {args.exclusions}")
    if line_total < args.minimum:
        failures.append(f"line coverage {line_total:.1f}% is below {args.minimum:.0f}%")
    if branch_total < args.minimum:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.minimum:.0f}%")

    # UNCOVERED CODE
    sources = {}

    def source_line(file_name, line):
        if file_name not in sources:
            sources[file_name] = (root / file_name).read_text().splitlines()
        lines = sources[file_name]
        return lines[line - 1].strip() if line <= len(lines) else ""

    missed = out_dir / "uncovered.txt"
    with missed.open("w") as handle:
        for file_name, line in missed_lines:
            handle.write(f"line    {file_name}:{line}  {source_line(file_name, line)}\n")
        for file_name, line, kind in missed_branches:
            handle.write(f"branch  {file_name}:{line} {kind}  {source_line(file_name, line)}\n")
    print(f"{len(missed_lines)} lines and {len(missed_branches)} branches not covered, listed in {missed}")

    # TEST PLAN COVER POINTS
    required = required_cover_points(Path(args.plan), args.cover_prefix)
    if not required:
        failures.append(f"no cover point found in the Cover points table of {args.plan}")
    if not cover_files:
        failures.append("no suite wrote cover_points.yml")
    try:
        recorded = merge_cover_points(cover_files)
    except CoverageError as error:
        failures.append(str(error))
        recorded = {}
    print(f"cover points from {', '.join(suite for suite, _ in cover_files) or 'no suite'}:")
    for name in required:
        entry = recorded.get(name)
        if entry is None:
            print(f"  {name:28} not recorded")
            failures.append(f"cover point {name} was not recorded by any suite")
            continue
        bins = entry["bins"]
        empty = [bin_name for bin_name, hits in bins.items() if hits < entry["at_least"]]
        print(f"  {name:28} {len(bins) - len(empty)}/{len(bins)} bins hit")
        for bin_name in empty:
            print(f"  {'':28} missed {bin_name}")
            failures.append(f"cover point {name} missed bin {bin_name}")
    return report_failures(failures)


def report_failures(failures):
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print("coverage: " + ("fail" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

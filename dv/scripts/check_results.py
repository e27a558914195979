#!/usr/bin/env python3
"""Judge one suite run from its results file and exit codes, or sum up several runs."""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

TIMEOUT_STATUS = 124  # exit code of coreutils timeout
ERROR_COUNT = re.compile(r"(\d+) errors?")  # first line of a failure that lists its errors
EXCUSE = "excuse:"


def read_status(path):
    if not path.exists():
        return None
    text = path.read_text().strip()
    try:
        return int(text)
    except ValueError:
        raise SystemExit(f"unparsable status file {path}: {text!r}")


class Entry:
    def __init__(self, reason):
        self.reason = reason
        self.excuses = []  # compiled patterns, each matched against a whole error line


def read_known(path):
    """Entries by suite::test. An entry's line gives its reason, and the indented excuse: lines under it
    give the errors it excuses."""
    known = {}
    if path is None or not path.exists():
        return known
    entry = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if raw[0].isspace():
            if entry is None or not line.startswith(EXCUSE):
                raise SystemExit(f"{path}:{number}: expected '{EXCUSE} REGEX' under an entry, got {raw!r}")
            pattern = line[len(EXCUSE):].strip()
            try:
                entry.excuses.append(re.compile(pattern))
            except re.error as error:
                raise SystemExit(f"{path}:{number}: bad pattern {pattern!r}: {error}")
            continue
        parts = line.split(None, 1)
        if "::" not in parts[0] or len(parts) < 2:
            raise SystemExit(f"{path}:{number}: expected 'suite::test  reason', got {raw!r}")
        if parts[0] in known:
            raise SystemExit(f"{path}:{number}: second entry for {parts[0]}")
        entry = known[parts[0]] = Entry(parts[1].strip())
    return known


def read_tests(results):
    """Return [(name, failure message or None)]. A failure without a message gets '', and a skipped
    test fails, because it checked nothing."""
    root = ET.parse(results).getroot()
    tests = []
    for case in root.iter("testcase"):
        name = case.get("name", "?")
        message = None
        if case.find("skipped") is not None:
            message = "the test was skipped"
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                message = node.get("message") or ""
        tests.append((name, message))
    return tests


def first_line(message):
    lines = message.splitlines()
    if len(lines) > 1 and ERROR_COUNT.fullmatch(lines[0]):
        return f"{lines[0]}, first: {lines[1]}"
    return lines[0] if lines else "failed without a message"


def unexcused(entry, message):
    """Why the entry does not excuse the failure, or None when it excuses every error of it."""
    if not entry.excuses:
        return f"its known-issue entry excuses no error: {first_line(message)}"
    lines = message.splitlines()
    count = ERROR_COUNT.fullmatch(lines[0]) if lines else None
    if not count:
        return f"the failure does not list its errors: {first_line(message)}"
    errors = lines[1:]
    if not errors or int(count.group(1)) != len(errors):
        return f"the failure lists {len(errors)} of its {count.group(1)} errors: {first_line(message)}"
    others = [error for error in errors if not any(excuse.fullmatch(error) for excuse in entry.excuses)]
    if others:
        return f"{len(others)} of {len(errors)} errors not excused, first: {others[0]}"
    return None


def judge(args):
    run_dir = Path(args.dir)
    suite = args.suite
    known = read_known(Path(args.known) if args.known else None)
    build_status = read_status(run_dir / "build.status")
    sim_status = read_status(run_dir / "sim.status")
    results = run_dir / "results.xml"

    passed = []
    failed = []  # (name, reason)
    outcome = None
    notes = []

    # BUILD AND RUN STATUS
    if build_status is None:
        outcome = "build-error"
        notes.append("the build did not run")
    elif build_status != 0:
        outcome = "build-error"
        notes.append(f"the build exited {build_status}, see {run_dir / 'build.log'}")
    elif sim_status is None:
        outcome = "error"
        notes.append("the simulation did not run")
    elif sim_status == TIMEOUT_STATUS:
        outcome = "timeout"
        notes.append(f"wall-clock time-out after {args.timeout} s, see {run_dir / 'sim.log'}")

    # RESULTS FILE
    if outcome is None:
        try:
            tests = read_tests(results)
        except FileNotFoundError:
            outcome = "error"
            notes.append(f"no results file {results}")
        except ET.ParseError as error:
            outcome = "error"
            notes.append(f"unparsable results file {results}: {error}")
        else:
            if not tests:
                outcome = "error"
                notes.append("zero tests ran")
            for name, message in tests:
                (passed.append(name) if message is None else failed.append((name, message)))
            # A failed assertion or $error leaves the tests passing but the exit code set.
            if args.sim_status_counts and sim_status != 0:
                failed.append(("simulator-exit", f"simulator exited {sim_status}, see {run_dir / 'sim.log'}"))

    # KNOWN ISSUES
    known_failed = []
    new_failed = []
    for name, message in failed:
        entry = known.get(f"{suite}::{name}")
        reason = unexcused(entry, message) if entry else first_line(message)
        (new_failed.append((name, reason)) if reason else known_failed.append(name))
    known_passed = [name for name in passed if f"{suite}::{name}" in known]
    if outcome is None:
        outcome = "fail" if new_failed else "pass"

    for note in notes:
        print(f"{suite}: ERROR {note}")
    for name, reason in new_failed:
        print(f"{suite}: FAIL {suite}::{name}  {reason}")
    for name in known_failed:
        print(f"{suite}: KNOWN ISSUE {suite}::{name}  {known[suite + '::' + name].reason}")
    for name in known_passed:
        print(f"{suite}: KNOWN ISSUE PASSED {suite}::{name}, remove its entry from {args.known}")
    line = f"{len(passed)} passed, {len(failed)} failed"
    (run_dir / "outcome.txt").write_text(
        f"{outcome}\n{len(passed)}\n{len(failed)}\n"
        + "".join(f"known {suite}::{n}\n" for n in known_failed)
        + "".join(f"passed {suite}::{n}\n" for n in known_passed)
    )
    print(f"{suite}: {outcome}")
    print(line)
    return 0 if outcome == "pass" else 1


def seconds_of(run_dir):
    """Build and simulation time of a run, as the suite target records them."""
    path = run_dir / "seconds.txt"
    try:
        build, simulation = (int(value) for value in path.read_text().split())
    except (FileNotFoundError, ValueError):
        return ", no time recorded"
    return f", build {build} s, simulation {simulation} s"


def summary(args):
    total_passed = total_failed = 0
    bad = []
    known = []
    known_passed = []
    for name in args.suites:
        path = Path(args.dir) / name / args.subdir / "outcome.txt"
        if not path.exists():
            bad.append((name, "no outcome, the suite stopped before its results were read"))
            continue
        lines = path.read_text().splitlines()
        try:
            outcome, passed, failed = lines[0], int(lines[1]), int(lines[2])
        except (IndexError, ValueError):
            bad.append((name, f"unparsable {path}"))
            continue
        total_passed += passed
        total_failed += failed
        known += [entry.split(None, 1)[1] for entry in lines[3:] if entry.startswith("known ")]
        known_passed += [entry.split(None, 1)[1] for entry in lines[3:] if entry.startswith("passed ")]
        print(f"{name:24} {outcome:12} {passed} passed, {failed} failed{seconds_of(path.parent)}")
        if outcome != "pass":
            bad.append((name, outcome))
    for entry in known:
        print(f"known issue: {entry}")
    for entry in known_passed:
        print(f"known issue passed, remove its entry: {entry}")
    for name, reason in bad:
        print(f"suite {name} failed: {reason}")
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if bad or not args.suites else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="run folder, or with --summary the folder of run folders")
    parser.add_argument("--suite", help="suite name")
    parser.add_argument("--known", help="known-issues file")
    parser.add_argument("--timeout", default="?", help="wall-clock limit, for the message")
    parser.add_argument(
        "--sim-status-counts",
        action="store_true",
        help="a nonzero simulator exit is a failure even when every test passed",
    )
    parser.add_argument("--subdir", default="", help="with --summary, the run folder inside each suite folder")
    parser.add_argument("--summary", nargs="*", dest="suites", help="sum up these suites")
    args = parser.parse_args()
    if args.suites is not None:
        return summary(args)
    if not args.suite:
        parser.error("--suite is required")
    return judge(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Helpers for the mutant scripts: candidate lines, shares, faults and patches."""

import re
import sys
from pathlib import Path

OPERATORS = Path(__file__).resolve().parents[1] / "mutants" / "operators.txt"

# Lines that hold no logic of their own
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|import\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|"
    r"localparam\b|parameter\b|typedef\b|function\b|endfunction\b|task\b|endtask\b|end\b|endcase\b|"
    r"begin\b|else\s*(begin)?\s*$|default\s*:\s*(begin)?\s*$|always_ff\b|always_comb\b|always\b|generate\b|"
    r"endgenerate\b|genvar\b|for\b|\.|\)|\(|\}|[\w:]+\s*#?\(|assert\b|assume\b|cover\b|property\b|"
    r"endproperty\b|sequence\b|endsequence\b|bind\b|unique\b|priority\b)"
)
INSTANCE = re.compile(r"^\s*\w+(\s*#\s*\(.*)?\s+\w+\s*\($")
CONTROL_WORD = re.compile(r"\b(if|case|assign)\b|<=|=")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|enable|_en\b|\ben_|busy|stall|full|empty|pending|grant|req\b|ack\b|"
    r"start|done|hold|flush|kill|retry|credit|count)",
    re.IGNORECASE,
)


def operators():
    rows = OPERATORS.read_text().splitlines()[1:]
    return [(name, re.compile(pattern), replacement) for name, pattern, replacement in (r.split("\t") for r in rows if r)]


def substitute(text, pattern, replacement):
    def expand(match):
        out = re.sub(r"\{(\d+)\+1\}", lambda m: str(int(match.group(int(m.group(1)))) + 1), replacement)
        return match.expand(out)

    return pattern.sub(expand, text, count=1)


def is_logic(text):
    body = text.split("//")[0].rstrip()
    return bool(body.strip()) and not SKIP.match(body) and not INSTANCE.match(body)


def line_class(text):
    return "control" if CONTROL_WORD.search(text) and CONTROL_NAME.search(text) else "data"


def unit_of(path):
    parts = Path(path).parts
    if len(parts) > 3 and parts[:2] == ("rtl", "mcc"):
        return f"mcc/{parts[2]}"
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else Path(path).parent.name


# A tie to the value that the line already assigns changes nothing.
ZERO_VALUE = re.compile(r"^(?:'0|\d*'[bdh]0+|0)$")
ONE_VALUE = re.compile(r"^(?:'1|1'b1)$")


def assigned_value(body):
    match = re.search(r"<?=\s*([^;]+);\s*$", body)
    return match.group(1).strip() if match else None


def faults(text):
    body = text.split("//")[0].rstrip()
    value = assigned_value(body)
    found = []
    for name, pattern, replacement in operators():
        if name == "tie_zero" and value is not None and ZERO_VALUE.match(value):
            continue
        if name == "tie_one" and value is not None and ONE_VALUE.match(value):
            continue
        new = substitute(body, pattern, replacement)
        if new != body:
            found.append((name, new))
    return found


def command_candidates(files):
    """file, line, unit, class (and with --text the line's text) for every logic line with a fault."""
    with_text = bool(files) and files[0] == "--text"
    for name in files[1:] if with_text else files:
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            if is_logic(text) and faults(text):
                extra = f"\t{text.split('//')[0].strip()}" if with_text else ""
                print(f"{name}\t{number}\t{unit_of(name)}\t{line_class(text)}{extra}")


def command_plan(count, files):
    """unit, class, number of draws: shares by logic lines, half control, largest remainder."""
    logic = {}
    for name in files:
        lines = Path(name).read_text().splitlines()
        logic[unit_of(name)] = logic.get(unit_of(name), 0) + sum(is_logic(t) for t in lines)
    total = sum(logic.values())
    if total == 0:
        raise SystemExit("no logic lines in the named files")
    exact = {unit: count * lines / total for unit, lines in logic.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda u: exact[u] - share[u], reverse=True)[: count - sum(share.values())]:
        share[unit] += 1
    control_left = count // 2
    for unit in sorted(share):
        control = min(share[unit] // 2 + (share[unit] % 2 if control_left > share[unit] // 2 else 0), control_left)
        control_left -= control
        print(f"{unit}\tcontrol\t{control}")
        print(f"{unit}\tdata\t{share[unit] - control}")


def command_faults(name, number):
    text = Path(name).read_text().splitlines()[int(number) - 1]
    for operator, new in faults(text):
        print(f"{operator}\t{text.split('//')[0].strip()}\t{new.strip()}")


def command_patch(name, number, old, new):
    path = Path(name)
    lines = path.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != old:
        # Edits above a drawn line move it. A line whose text is unique in its file is followed there.
        matches = [n for n, text in enumerate(lines) if text.split("//")[0].strip() == old]
        if len(matches) != 1:
            raise SystemExit(f"not applied: {name}:{number} does not hold {old!r}")
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))


def main():
    command, args = sys.argv[1], sys.argv[2:]
    if command == "candidates":
        command_candidates(args)
    elif command == "plan":
        command_plan(int(args[0]), args[1:])
    elif command == "faults":
        command_faults(*args)
    elif command == "patch":
        command_patch(*args)
    else:
        raise SystemExit(f"unknown command {command}")


if __name__ == "__main__":
    main()

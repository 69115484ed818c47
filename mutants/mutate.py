#!/usr/bin/env python3
"""Fixed fault operators for the deliberate test bugs of mutants/table.tsv."""
import re
import sys

# name, pattern, replacement; applied to the first match on the line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|=])", "&"),
    ("plus_to_minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>=])", "+"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>-])>(?![>=])", ">="),
    ("not_dropped", r"!(?!=)", ""),
    ("invert_dropped", r"~(?!\^)", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("xor_to_or", r"\^", "|"),
]


def candidates(text):
    """Operators that change this line of code."""
    code = text.split("//")[0]
    names = []
    for name, pattern, _ in OPERATORS:
        if re.search(pattern, code):
            names.append(name)
    return names


def apply(text, name):
    # NAME@N changes the Nth match instead of the first, for a fault that a rewritten line moved
    # behind another match of the same operator
    base, _, nth = name.partition("@")
    pattern, replacement = {n: (p, r) for n, p, r in OPERATORS}[base]
    code, sep, comment = text.partition("//")
    matches = list(re.finditer(pattern, code))
    place = int(nth) if nth else 1
    if place < 1 or len(matches) < place:
        raise SystemExit(f"operator {name} does not apply")
    match = matches[place - 1]
    new_code = code[:match.start()] + match.expand(replacement) + code[match.end():]
    return new_code + sep + comment


def stale_rows(table):
    """Rows whose line no longer holds their text, or whose operator gives other text."""
    problems = []
    rows = open(table).read().split("\n")[1:]
    for row in rows:
        if not row.strip():
            continue
        fields = row.split("\t")
        if len(fields) != 7:
            problems.append(f"row {fields[0]}: {len(fields)} fields instead of 7")
            continue
        number, path, line, name, old, new, _ = fields
        try:
            lines = open(path).read().split("\n")
        except OSError:
            problems.append(f"row {number}: no file {path}")
            continue
        if not line.isdigit() or not 1 <= int(line) <= len(lines):
            problems.append(f"row {number}: {path} has no line {line}")
            continue
        text = lines[int(line) - 1]
        if text.strip() != old.strip():
            problems.append(f"row {number}: {path}:{line} no longer holds the row's text")
            continue
        try:
            changed = apply(text, name)
        except (KeyError, SystemExit):
            problems.append(f"row {number}: operator {name} does not apply to {path}:{line}")
            continue
        if changed.strip() != new.strip():
            problems.append(f"row {number}: operator {name} on {path}:{line} does not give the row's new text")
    return problems


if __name__ == "__main__":
    command = sys.argv[1]
    if command == "candidates":
        print(" ".join(candidates(sys.argv[2])))
    elif command == "apply":
        path, line, name, old = sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
        lines = open(path).read().split("\n")
        if line > len(lines) or lines[line - 1].strip() != old.strip():
            raise SystemExit(f"{path}:{line} no longer holds the row's text")
        lines[line - 1] = apply(lines[line - 1], name)
        open(path, "w").write("\n".join(lines))
    elif command == "check":
        problems = stale_rows(sys.argv[2])
        for problem in problems:
            print(problem)
        if problems:
            raise SystemExit(f"{sys.argv[2]}: {len(problems)} rows do not match the RTL")
    else:
        raise SystemExit("usage: mutate.py candidates TEXT | apply FILE LINE OPERATOR OLD | check TABLE")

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


if __name__ == "__main__":
    command = sys.argv[1]
    if command == "candidates":
        print(" ".join(candidates(sys.argv[2])))
    elif command == "apply":
        path, line, name, old = sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
        lines = open(path).read().split("\n")
        # the drawn line may have moved; it is gone only if its text is no longer unique in the file
        if line > len(lines) or lines[line - 1].strip() != old.strip():
            places = [i + 1 for i, text in enumerate(lines) if text.strip() == old.strip()]
            if len(places) != 1:
                raise SystemExit(f"{path}:{line} the drawn line is gone")
            line = places[0]
        lines[line - 1] = apply(lines[line - 1], name)
        open(path, "w").write("\n".join(lines))
    else:
        raise SystemExit("usage: mutate.py candidates TEXT | apply FILE LINE OPERATOR OLD")

#!/usr/bin/env python3
# ============================================================================
# mutants_ops.py : fixed mutation operators, candidates and row text
# ============================================================================

import re
import sys

# Operators in priority order. The first one that matches a line is applied
# once, at its first match.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1\b", "1'b0"),
    (r"1'b0\b", "1'b1"),
    (r"(?<![<>=!])>=(?!=)", ">"),
    (r" > ", " >= "),
    (r" \+ 1\b", " + 2"),
    (r" - 1\b", " - 2"),
    (r" \+ ", " - "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|cnt|room|credit|gnt|grant|req|full|empty|"
    r"ptr|head|tail|epoch|pending|occup|age|up\b|drop|busy|open"
)

# Tests that catch faults in each unit, by file name prefix.
UNIT_TEST = [
    ("rtl/mr_ibuf", "unit-ibuf"),
    ("rtl/mr_tile", "unit-tile"),
    ("rtl/mr_age_arb", "unit-tile"),
    ("rtl/mr_col", "unit-col"),
    ("rtl/mr_tx", "unit-col"),
    ("rtl/mr_rx", "unit-rx"),
    ("rtl/mr_route", "unit-rx"),
    ("rtl/mr_adapt", "unit-rx"),
    ("rtl/mr_vcsel", "unit-rx"),
    ("rtl/mr_csr", "unit-csr"),
    ("rtl/mr_cong", "top2-cong-field"),
    ("rtl/mr_top", "top2-random"),
]


def code_part(line):
    return line.split("//", 1)[0]


def skip(line):
    text = code_part(line).strip()
    return (
        not text
        or text.startswith(("import", "localparam", "parameter", "module", "`"))
        or "assert" in text
        or "$display" in text
    )


def mutate(line):
    code = code_part(line)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return new + line[len(code):]
    return None


def candidates(files, pattern=None):
    for name in files:
        with open(name) as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if skip(line) or mutate(line) is None:
                    continue
                if pattern and not re.search(pattern, code_part(line)):
                    continue
                kind = "control" if CONTROL.search(code_part(line)) else "data"
                print(f"{name}\t{number}\t{kind}")


def row(ident, name, number, kind):
    with open(name) as handle:
        line = handle.read().split("\n")[int(number) - 1]
    test = next((t for prefix, t in UNIT_TEST if name.startswith(prefix)), "top2-random")
    print(f"{ident}\t{name}\t{number}\t{kind}\t{line.strip()}\t{mutate(line).strip()}\t{test}")


if __name__ == "__main__":
    if sys.argv[1] == "candidates" and sys.argv[2] == "--match":
        candidates(sys.argv[4:], sys.argv[3])
    elif sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif sys.argv[1] == "row":
        row(*sys.argv[2:6])

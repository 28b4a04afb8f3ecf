#!/usr/bin/env python3
# =============================================================================
# mutate.py : candidate lines, fault operators and mutant application
# =============================================================================
"""Helpers for the mutant table.

candidates  list RTL lines where an operator applies, tagged control or data
apply       write a copy of a file with one table row applied
"""
import re
import sys

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL = re.compile(r"\b(if|case|else|state|valid|ready|taken|push|pop|lock|enable|fence|select|grant)\b")


def strip_comment(line):
    return line.split("//", 1)[0]


def candidate(line):
    code = strip_comment(line).rstrip()
    if not code.strip() or code.strip().startswith(("import", "module", "endmodule", "parameter", "localparam", "`")):
        return None
    if re.search(r"\b(input|output|logic|typedef|assert|cover|assume|property)\b", code) and "=" not in code:
        return None
    for old, new in OPERATORS:
        if old in code:
            if old == "!" and ("!=" in code):
                continue
            return old, new
    return None


def candidates(paths):
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                found = candidate(line)
                if found is None:
                    continue
                kind = "control" if CONTROL.search(strip_comment(line)) else "data"
                print(f"{kind}\t{path}\t{number}")


def mutated_line(line):
    old, new = candidate(line)
    code, sep, comment = line.partition("//")
    return code.replace(old, new, 1) + sep + comment


def apply(path, number, old_text, out_path):
    with open(path) as handle:
        lines = handle.readlines()
    if number > len(lines) or lines[number - 1].rstrip("\n") != old_text:
        # A line that moved is still the table's line; one that changed is gone
        matches = [i + 1 for i, line in enumerate(lines) if line.rstrip("\n") == old_text]
        if len(matches) != 1:
            sys.exit(f"mutate: {path}:{number} no longer holds the table's text")
        number = matches[0]
    new = mutated_line(lines[number - 1])
    lines[number - 1] = new
    with open(out_path, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    if sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif sys.argv[1] == "show":
        path, number = sys.argv[2], int(sys.argv[3])
        with open(path) as handle:
            line = handle.readlines()[number - 1]
        print(line.rstrip("\n"))
        print(mutated_line(line).rstrip("\n"))
    elif sys.argv[1] == "apply":
        apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5])
    else:
        sys.exit("usage: mutate.py candidates|show|apply ...")

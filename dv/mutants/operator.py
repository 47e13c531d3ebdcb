#!/usr/bin/env python3
# =============================================================================
# operator.py : mutation operators and candidate lines
# =============================================================================
import re
import sys

# Fixed operator list, tried in order. The first that changes the code part
# of a line is the line's fault.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    (r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    (r" \+ ", " - "),
    (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|grant|req|credit|count|ptr|state|busy|pending|done|empty|full"
    r"|_go|go_|\ben\b|_en\b|push|pop|drain|epoch|active|hit|wait|ack|cancel|last")
SKIP = re.compile(r"assert|property|function|localparam|parameter|input |output |typedef|\$")


def mutate(line):
    code, sep, comment = line.partition("//")
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count and new != code:
            return new + sep + comment
    return None


def candidates(paths):
    for path in paths:
        skip = False
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.rstrip("\n")
                if "ifndef SYNTHESIS" in text:
                    skip = True
                if skip:
                    if text.startswith("`endif"):
                        skip = False
                    continue
                stripped = text.strip()
                if not stripped or stripped.startswith("//") or SKIP.search(text):
                    continue
                new = mutate(text)
                if new is None:
                    continue
                kind = "control" if CONTROL.search(text.partition("//")[0]) else "data"
                print(f"{path}\t{number}\t{kind}\t{text}\t{new}")


if __name__ == "__main__":
    if sys.argv[1] == "--candidates":
        candidates(sys.argv[2:])
    else:
        print(mutate(sys.argv[1]))

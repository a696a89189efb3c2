#!/usr/bin/env python3
"""Lists mutable RTL lines, picks the fault for a line, and applies a fault to a copy."""

import re
import sys

# Fixed operator list, tried in this order from a start set by the line number
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-inv", r"~(?=[\w(])", ""),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-band", r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|full|empty|ptr|enable|_en\b|busy|last|first|grant|pend|take|"
    r"free|held|credit|pool|slot|head|tail|level|err|irq|flag|done|stall|turn|ctx|rst_n"
)

SKIP = re.compile(
    r"^\s*(//|import|localparam|parameter|typedef|module|endmodule|input|output|assert|cover|`|for\s*\()"
)


def strip_comment(text):
    return text.split("//", 1)[0]


def applicable(text):
    code = strip_comment(text)
    return [op for op in OPERATORS if re.search(op[1], code)]


def lines(path, unit):
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if SKIP.match(text) or not applicable(text):
                continue
            kind = "control" if CONTROL_WORDS.search(strip_comment(text)) else "data"
            print(f"{path}\t{number}\t{unit}\t{kind}")


def fault(path, number):
    with open(path) as handle:
        text = handle.read().splitlines()[number - 1]
    ops = applicable(text)
    name, pattern, replacement = ops[number % len(ops)]
    code = strip_comment(text)
    mutated = re.sub(pattern, replacement, code, count=1) + text[len(code):]
    print(f"{name}\t{text.strip()}\t{mutated.strip()}\tTBD")


def apply(path, number, old, new):
    """Applies the fault where the drawn line now stands, the nearest copy of its text."""
    with open(path) as handle:
        content = handle.read().split("\n")
    places = [index for index, text in enumerate(content) if text.strip() == old]
    if not places:
        print(f"the drawn line of {path} is gone", file=sys.stderr)
        return 3
    index = min(places, key=lambda place: abs(place - (number - 1)))
    text = content[index]
    content[index] = text[: len(text) - len(text.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(content))
    return 0


if __name__ == "__main__":
    command = sys.argv[1]
    if command == "lines":
        lines(sys.argv[2], sys.argv[3])
    elif command == "fault":
        fault(sys.argv[2], int(sys.argv[3]))
    elif command == "apply":
        sys.exit(apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]))

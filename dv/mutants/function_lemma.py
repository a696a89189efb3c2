#!/usr/bin/env python3
"""Writes a module that compares a function of the RTL with its mutant for every input.

Usage: function_lemma.py RTL_FILE MUTANT_FILE LINE OUT_FILE
Exits 1 when the line is not inside a function, so the caller falls back to
the proof over the whole unit.
"""
import re
import sys


def function_at(lines, line):
    start = next((n for n in range(line - 1, -1, -1) if re.match(r"\s*function\b", lines[n])), None)
    if start is None:
        return None
    end = next((n for n in range(start, len(lines)) if re.match(r"\s*endfunction\b", lines[n])), None)
    if end is None or end < line - 1:
        return None
    return start, end


def main():
    rtl_file, mutant_file, line, out_file = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
    gold = open(rtl_file).read().splitlines()
    gate = open(mutant_file).read().splitlines()
    span = function_at(gold, line)
    if span is None or len(gate) != len(gold):
        sys.exit(1)
    start, end = span
    gold_text = "\n".join(gold[start:end + 1])
    gate_text = "\n".join(gate[start:end + 1])

    # Header: function automatic TYPE NAME(ARGS);
    header = re.match(r"\s*function\s+automatic\s+(.*?)\s*(\w+)\s*\((.*?)\)\s*;", gold_text, re.S)
    if header is None:
        sys.exit(1)
    name, args = header.group(2), header.group(3)
    arg_names = [re.findall(r"(\w+)\s*$", arg.strip())[0] for arg in args.split(",")]
    imports = [text.strip() for text in gold if re.match(r"\s*import\s+\w+::\*;", text)]

    call = ", ".join(arg_names)
    out = ["module function_lemma"]
    out += ["  " + text for text in imports]
    out += ["(", "    " + args.strip() + ",", "    output logic equal", ");"]
    out += [re.sub(r"\b%s\b" % name, name + "_gold", gold_text, count=1)]
    out += [re.sub(r"\b%s\b" % name, name + "_gate", gate_text, count=1)]
    out += [f"  assign equal = {name}_gold({call}) == {name}_gate({call});", "endmodule", ""]
    open(out_file, "w").write("\n".join(out))


if __name__ == "__main__":
    main()

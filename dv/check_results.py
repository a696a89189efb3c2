#!/usr/bin/env python3
"""Fails unless every named results file exists and holds only passing tests.

Tests named in the known-failures list may fail without failing the run; they
are reported as known, and a listed test that passes is reported too. A test
that passed while an error was logged counts as failed.
"""

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ET


def read_known(path):
    known = set()
    if path:
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    known.add(line)
    return known


def errors_by_test(text):
    """Error records of a simulation log, counted by the test that was running."""
    counts = {}
    test = None
    for line in text.splitlines():
        started = re.search(r"\brunning \S+?\.(\w+) \(\d+/\d+\)", line)
        if started:
            test = started.group(1)
        elif re.match(r"^\s*[\d.]+[a-z]*s\s+ERROR\s", line):
            counts[test] = counts.get(test, 0) + 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default=None)
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()
    known = read_known(args.known)

    passed = failed = known_failed = 0
    for path in args.results:
        try:
            root = ET.parse(path).getroot()
        except (OSError, ET.ParseError) as err:
            print(f"{path}: no readable results ({err})")
            failed += 1
            continue
        log = os.path.join(os.path.dirname(path), "sim.log")
        logged = {}
        if os.path.exists(log):
            with open(log, errors="replace") as handle:
                text = handle.read()
            exits = re.findall(r"^simulator exit (\d+)$", text, re.M)
            logged = errors_by_test(text)
            if exits != ["0"]:
                print(f"{path}: simulator exit {exits or 'missing'}, a failed assertion or a crash")
                failed += 1
        cases = list(root.iter("testcase"))
        if not cases:
            print(f"{path}: no test ran")
            failed += 1
        for case in cases:
            name = case.get("name")
            bad = case.find("failure") is not None or case.find("error") is not None
            if case.find("skipped") is not None:
                bad = True
            if not bad and logged.get(name):
                bad = True
                print(f"{name} passed with {logged[name]} errors logged ({path})")
            if bad and name in known:
                known_failed += 1
                print(f"KNOWN FAILURE {name}")
            elif bad:
                failed += 1
                print(f"FAIL {name} ({path})")
            else:
                passed += 1
                if name in known:
                    print(f"PASSES BUT LISTED AS KNOWN FAILURE {name}")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

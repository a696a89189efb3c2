"""Table of the layout criteria for every unit and corner, from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Unreadable(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Unreadable(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise Unreadable(f"no {key} in {path}")
    return metrics[key]


def corner_slacks(path):
    if not path.is_file():
        raise Unreadable(f"missing {path}")
    unrouted = None
    async_pins = None
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"unrouted nets (\d+)", line)
        if match:
            unrouted = int(match.group(1))
            continue
        match = re.fullmatch(r"async pins (\d+)", line)
        if match:
            async_pins = int(match.group(1))
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold|recovery|removal)", line)
        if match:
            current = (match.group(1), match.group(2))
            sections[current] = []
            continue
        match = re.fullmatch(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", line)
        if match:
            if current is None:
                raise Unreadable(f"slack outside a corner section in {path}")
            sections[current].append((float(match.group(1)), match.group(2) == "VIOLATED"))
            continue
        if "ERROR" in line or "No paths found" in line:
            raise Unreadable(f"{path}: {line.strip()}")
    if unrouted is None or async_pins is None:
        raise Unreadable(f"no unrouted net or async pin count in {path}")

    # Recovery counts with setup and removal with hold. A unit with
    # asynchronous pins must show both checks at every corner.
    checks = {"setup": ["setup"], "hold": ["hold"]}
    if async_pins > 0:
        checks = {"setup": ["setup", "recovery"], "hold": ["hold", "removal"]}
    slacks = {}
    for corner in CORNERS:
        for check, kinds in checks.items():
            values = []
            for kind in kinds:
                if not sections.get((corner, kind)):
                    raise Unreadable(f"no {kind} slack for corner {corner} in {path}")
                values += sections[corner, kind]
            # The lowest slack, and of equal ones a VIOLATED one
            worst = min(values, key=lambda value: (value[0], not value[1]))
            slacks[corner, check] = worst
    return unrouted, slacks


def run_times(path):
    if not path.is_file():
        raise Unreadable(f"missing {path}")
    marks = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(synthesis start|layout start|equivalence start|end) (\d+)", line)
        if not match:
            raise Unreadable(f"unparsed line in {path}: {line}")
        marks[match.group(1)] = int(match.group(2))
    if not {"synthesis start", "layout start", "equivalence start"} <= marks.keys():
        raise Unreadable(f"incomplete run times in {path}")
    return (marks["layout start"] - marks["synthesis start"],
            marks["equivalence start"] - marks["layout start"])


def equivalence(path):
    if not path.is_file():
        raise Unreadable(f"missing {path}")
    match = re.match(r"equivalence exit (\d+) seconds (\d+)", path.read_text())
    if not match:
        raise Unreadable(f"unparsed {path}")
    return int(match.group(1)), int(match.group(2))


def unit_row(build, unit):
    base = build / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = read_json(final_path)
    route = read_json(route_path)
    unrouted, slacks = corner_slacks(reports / "6_corners.rpt")
    row = {
        "unit": unit,
        "cells": int(metric(final, "finish__design__instance__count__stdcell", final_path))
        - int(metric(final, "finish__design__instance__count__class:tap_cell", final_path))
        + int(metric(final, "finish__design__instance__count__macros", final_path)),
        "macros": int(metric(final, "finish__design__instance__count__macros", final_path)),
        "area": float(metric(final, "finish__design__instance__area", final_path)),
        "utilization": float(metric(final, "finish__design__instance__utilization", final_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "unrouted": unrouted,
    }
    row["equivalence exit"], proof_seconds = equivalence(build / unit / "eq" / "result.txt")
    row["seconds"] = run_times(build / unit / "times.txt") + (proof_seconds,)
    for (corner, check), (slack, violated) in slacks.items():
        row[f"{corner} {check}"] = slack
        row[f"{corner} {check} violated"] = violated
    return row


def misses(row):
    found = []
    if row["equivalence exit"] != 0:
        found.append(f"equivalence exit {row['equivalence exit']}")
    if row["drc"] != 0:
        found.append(f"{row['drc']} DRC violations")
    if row["unrouted"] != 0:
        found.append(f"{row['unrouted']} unrouted nets")
    for corner in CORNERS:
        for check in CHECKS:
            # A slack that rounds to -0.0 still reads VIOLATED
            if row[f"{corner} {check}"] < 0 or row[f"{corner} {check} violated"]:
                found.append(f"{check} slack {row[f'{corner} {check}']} ps at {corner}")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2", "utilization"]
    header += [f"{corner} {check} ps" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "equivalent", "synthesis / layout / proof s", "result"]
    lines = ["| " + " | ".join(header) + " |", "|" + " --- |" * len(header)]
    failed = False
    for unit in args.units:
        try:
            row = unit_row(args.build, unit)
        except (Unreadable, ValueError) as error:
            print(f"{unit}: {error}", file=sys.stderr)
            lines.append(f"| {unit} |" + " |" * (len(header) - 2) + " unreadable |")
            failed = True
            continue
        found = misses(row)
        failed |= bool(found)
        cells = [unit, f"{row['cells']:,}", str(row["macros"]), f"{row['area']:,.0f}",
                 f"{100 * row['utilization']:.1f}%"]
        cells += [f"{row[f'{corner} {check}']:+.1f}" for corner in CORNERS for check in CHECKS]
        cells += [str(row["drc"]), str(row["unrouted"]),
                  "yes" if row["equivalence exit"] == 0 else f"no (exit {row['equivalence exit']})",
                  " / ".join(str(second) for second in row["seconds"]),
                  "; ".join(found) if found else "met"]
        lines.append("| " + " | ".join(cells) + " |")
        for miss in found:
            print(f"{unit}: {miss}", file=sys.stderr)

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

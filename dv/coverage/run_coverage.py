#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from dataclasses import dataclass, field

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
TOP_FILES = "dv/sim.f"
TOP_EXTRA = ["dv/coverage/hsd_assert_gate.sv"]
THRESHOLD = 90.0

# Line points whose comment names a decision arm count as branches too
ARM_COMMENTS = {"if", "else", "elsif", "case"}

# Longest runs first, so that the last to start is short. Modules not named
# here follow in name order.
LONGEST_FIRST = ["test_soak", "test_targets", "test_review", "test_control", "test_counters",
                 "test_flow", "test_engine", "test_qr"]


@dataclass
class Build:
    name: str
    filelist: str
    toplevel: str
    test_dir: str
    modules: list
    extra: list = field(default_factory=list)
    seconds: float = 0.0
    ok: bool = False


@dataclass
class Run:
    build: Build
    module: str
    folder: str = ""
    seconds: float = 0.0
    status: str = ""


@dataclass
class Point:
    kind: str
    comment: str
    lines: list
    count: int = 0


@dataclass
class Exclusion:
    path: str
    text: str
    reason: str
    arm: str = ""
    last: str = ""
    matched: list = field(default_factory=list)


# DISCOVERY
def start_order(module):
    return (LONGEST_FIRST.index(module) if module in LONGEST_FIRST else len(LONGEST_FIRST), module)


def find_builds():
    builds = []
    top_modules = sorted(
        (name[:-3] for name in os.listdir(os.path.join(ROOT, "dv", "top"))
         if name.startswith("test_") and name.endswith(".py") and name != "test_measure.py"),
        key=start_order)
    if top_modules:
        builds.append(Build("top", TOP_FILES, "hsd_top", "dv/top", top_modules, TOP_EXTRA))

    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root), key=lambda unit: start_order(f"test_{unit}")):
        folder = os.path.join(unit_root, unit)
        if os.path.exists(os.path.join(folder, "files.f")) and \
                os.path.exists(os.path.join(folder, f"test_{unit}.py")):
            builds.append(Build(f"unit-{unit}", f"dv/unit/{unit}/files.f", f"hsd_{unit}",
                                f"dv/unit/{unit}", [f"test_{unit}"]))
    return builds


def cocotb_config(python, option):
    return subprocess.run([python, "-m", "cocotb_tools.config", option], check=True,
                          capture_output=True, text=True).stdout.strip()


# BUILD
def build_one(build, out, python, jobs, timeout):
    folder = os.path.join(out, build.name)
    objects = os.path.join(folder, "obj")
    os.makedirs(folder, exist_ok=True)
    lib_dir = cocotb_config(python, "--lib-dir")
    harness = os.path.join(cocotb_config(python, "--share"), "lib", "verilator", "verilator.cpp")

    # Lint warnings are the lint target's business, so they are logged here but not fatal.
    # Split functions and -O1 bring the top level's C++ compile from over 20 minutes to about 3.
    verilate = [
        "verilator", "--cc", "--exe", "-Wno-fatal", "-Mdir", objects, "--output-split-cfuncs", "2000",
        "--top-module", build.toplevel, "--prefix", "Vtop", "-o", "Vtop",
        "--vpi", "--public-flat-rw", "--timing", "--assert",
        "--coverage-line", "--coverage-user", "--timescale", "1ns/1ps",
        "-Irtl", "-f", build.filelist, *build.extra, harness,
        "-LDFLAGS", f"-Wl,-rpath,{lib_dir} -L{lib_dir} -lcocotbvpi_verilator",
    ]
    compile_model = ["make", "-s", "-C", objects, "-f", "Vtop.mk", f"-j{jobs}", "OPT_FAST=-O1"]

    start = time.monotonic()
    with open(os.path.join(folder, "build.log"), "w") as log:
        try:
            for command in (verilate, compile_model):
                log.write(" ".join(command) + "\n")
                log.flush()
                remaining = max(1.0, timeout - (time.monotonic() - start))
                status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=remaining)
                if status.returncode != 0:
                    log.write(f"exit {status.returncode}\n")
                    break
            else:
                build.ok = os.path.exists(os.path.join(objects, "Vtop"))
        except subprocess.TimeoutExpired:
            log.write(f"timed out after {timeout} s\n")
    build.seconds = time.monotonic() - start
    return build


# SIMULATION
def run_one(run, out, python, seed, timeout):
    build = run.build
    run.folder = os.path.join(out, build.name, run.module)
    os.makedirs(run.folder, exist_ok=True)
    for stale in ("results.xml", "coverage.dat"):
        if os.path.exists(os.path.join(run.folder, stale)):
            os.remove(os.path.join(run.folder, stale))

    env = dict(os.environ)
    env.update({
        "COCOTB_TEST_MODULES": run.module,
        "COCOTB_TOPLEVEL": build.toplevel,
        "COCOTB_RANDOM_SEED": str(seed),
        "COCOTB_RESULTS_FILE": os.path.join(run.folder, "results.xml"),
        "PYGPI_PYTHON_BIN": python,
        "GPI_USERS": cocotb_config(python, "--libpython") + ";"
                     + cocotb_config(python, "--pygpi-entry-point"),
        "PYTHONPATH": os.pathsep.join(
            [os.path.join(ROOT, build.test_dir), os.path.join(ROOT, "dv"),
             os.path.join(ROOT, "dv", "model")]
            + ([env["PYTHONPATH"]] if env.get("PYTHONPATH") else [])),
    })
    command = [
        os.path.join(out, build.name, "obj", "Vtop"),
        "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
        f"+verilator+coverage+file+{os.path.join(run.folder, 'coverage.dat')}",
    ]

    start = time.monotonic()
    with open(os.path.join(run.folder, "sim.log"), "w") as log:
        try:
            status = subprocess.run(command, cwd=run.folder, env=env, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            exit_code = status.returncode
            run.status = "ran" if exit_code == 0 else f"exit {exit_code}"
        except subprocess.TimeoutExpired:
            exit_code = 124
            run.status = f"timed out after {timeout} s"
            log.write(f"timed out after {timeout} s\n")
        # Same closing line as the make targets write, so the results check reads both alike
        log.write(f"simulator exit {exit_code}\n")
    run.seconds = time.monotonic() - start
    return run


def run_all(builds, out, python, seed, jobs, build_timeout, run_timeout):
    runs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(build_one, build, out, python, jobs, build_timeout)
                   for build in builds}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result, Build):
                    print(f"built {result.name} in {result.seconds:.0f} s"
                          + ("" if result.ok else " FAILED"), flush=True)
                    if result.ok:
                        pending |= {pool.submit(run_one, Run(result, module), out, python,
                                                seed, run_timeout)
                                    for module in result.modules}
                    else:
                        runs += [Run(result, module, status="not built") for module in result.modules]
                else:
                    print(f"ran {result.build.name}/{result.module} in {result.seconds:.0f} s"
                          f" ({result.status})", flush=True)
                    runs.append(result)
    return runs


# COVERAGE DATA
def parse_spans(text):
    lines = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines += range(int(first), int(last) + 1)
        elif part:
            lines.append(int(part))
    return lines


def read_points(path):
    """Sums every point over instances, keyed by file, line, column, type and comment."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            match = pattern.match(raw)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            if key not in points:
                line = int(fields["l"])
                spans = parse_spans(fields["S"]) if "S" in fields else []
                if fields["t"] == "line" and not spans:
                    spans = [line]
                points[key] = Point(fields["t"], fields.get("o", ""), spans)
            points[key].count += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions, problems = [], []
    if not os.path.exists(path):
        return exclusions, problems
    entry = {}
    current = None

    def close():
        if not entry:
            return
        missing = [name for name in ("file", "line", "reason") if not entry.get(name, "").strip()]
        if missing:
            problems.append(f"exclusion {entry} lacks {', '.join(missing)}")
        else:
            exclusions.append(Exclusion(entry["file"].strip(), entry["line"].strip(),
                                        " ".join(entry["reason"].split()), entry.get("arm", "").strip(),
                                        entry.get("to", "").strip()))
        entry.clear()

    with open(path) as handle:
        for raw in handle:
            if raw.startswith("#"):
                continue
            if not raw.strip():
                close()
                current = None
                continue
            if raw[0].isspace() and current:
                entry[current] += " " + raw.strip()
                continue
            name, _, value = raw.partition(":")
            current = name.strip()
            if current not in ("file", "line", "to", "arm", "reason") or not _:
                problems.append(f"exclusions: unparsed line {raw.rstrip()!r}")
                current = None
                continue
            entry[current] = value.strip()
    close()
    return exclusions, problems


def apply_exclusions(exclusions, sources):
    """Returns excluded (file, line) pairs for lines and (file, line, comment) for arms."""
    lines, arms, problems = set(), set(), []
    for item in exclusions:
        if item.path not in sources:
            problems.append(f"exclusion names {item.path}, which holds no coverage point")
            continue
        text = [line.strip() for line in sources[item.path]]
        starts = [number for number, line in enumerate(text, 1) if line == item.text]
        if not starts:
            problems.append(f"exclusion matches no line of {item.path}: {item.text!r}")
        for number in starts:
            if not item.last:
                item.matched.append(number)
                continue
            end = next((index for index in range(number, len(text) + 1)
                        if text[index - 1] == item.last), None)
            if end is None:
                problems.append(f"exclusion from {item.path}:{number} finds no line {item.last!r}")
            else:
                item.matched += range(number, end + 1)
        for number in item.matched:
            if item.arm:
                arms.add((item.path, number, item.arm))
            else:
                lines.add((item.path, number))
    return lines, arms, problems


def summarize(points, excluded_lines, excluded_arms):
    per_file = defaultdict(lambda: {"lines": {}, "arms": []})
    covers = []
    for (path, line, column, kind, comment), point in sorted(points.items()):
        if kind == "user":
            covers.append((path, line, comment, point.count))
            continue
        if not (path.startswith("rtl/") and path.endswith(".sv")):
            continue
        record = per_file[path]
        for number in point.lines:
            if (path, number) not in excluded_lines:
                record["lines"][number] = max(record["lines"].get(number, 0), point.count)
        is_arm = kind == "branch" or comment in ARM_COMMENTS
        if is_arm and (path, line) not in excluded_lines and (path, line, comment) not in excluded_arms:
            record["arms"].append((line, column, comment, point.count))
    return per_file, covers


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(per_file, covers, sources, exclusions, out):
    rows, missed = [], []
    line_hit = line_total = arm_hit = arm_total = 0
    for path in sorted(per_file):
        record = per_file[path]
        lines_hit = sum(1 for count in record["lines"].values() if count)
        arms_hit = sum(1 for arm in record["arms"] if arm[3])
        rows.append((path, lines_hit, len(record["lines"]), arms_hit, len(record["arms"])))
        line_hit += lines_hit
        line_total += len(record["lines"])
        arm_hit += arms_hit
        arm_total += len(record["arms"])
        text = sources.get(path, [])
        for number, count in sorted(record["lines"].items()):
            if not count:
                missed.append(f"{path}:{number}: line: {text[number - 1].strip() if number <= len(text) else ''}")
        for number, column, comment, count in record["arms"]:
            if not count:
                missed.append(f"{path}:{number}:{column}: {comment} arm: "
                              f"{text[number - 1].strip() if number <= len(text) else ''}")
    rows.append(("total", line_hit, line_total, arm_hit, arm_total))

    width = max(len(row[0]) for row in rows)
    table = [f"{'file':<{width}}  {'lines':>15}  {'branches':>15}"]
    for path, lines_hit, lines, arms_hit, arms in rows:
        table.append(f"{path:<{width}}  {lines_hit:>5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
                     f"  {arms_hit:>5}/{arms:<5} {percent(arms_hit, arms):5.1f}%")
    table.append("")
    table.append("cover points")
    for path, line, name, count in covers:
        table.append(f"  {count:>9}  {name} ({path}:{line})")
    if not covers:
        table.append("  none built")
    table.append("")
    table.append("exclusions")
    for item in exclusions:
        where = (f"{item.matched[0]}-{item.matched[-1]}" if item.last and item.matched
                 else ", ".join(str(number) for number in item.matched) or "nothing")
        table.append(f"  {item.path} line {where}{' ' + item.arm + ' arm' if item.arm else ''}: {item.reason}")
    if not exclusions:
        table.append("  none")

    with open(os.path.join(out, "coverage.txt"), "w") as handle:
        handle.write("\n".join(table) + "\n")
    with open(os.path.join(out, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + ("\n" if missed else ""))
    print("\n".join(table))
    return percent(line_hit, line_total), percent(arm_hit, arm_total), line_total, arm_total


def read_known(path):
    known = set()
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    known.add(line)
    return known


def main():
    parser = argparse.ArgumentParser(
        description="Runs the cocotb tests on Verilator with line coverage and checks the figures.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="builds and runs at once, by default one per core this process may use")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--exclusions", default=EXCLUSIONS)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=1800)
    parser.add_argument("--only", nargs="*", default=None,
                        help="build names to run (top, unit-NAME); the figures then cover those alone")
    parser.add_argument("--report-only", action="store_true",
                        help="rereads the last runs' data, for work on the exclusions")
    args = parser.parse_args()
    out = os.path.abspath(args.build)
    os.makedirs(out, exist_ok=True)
    failures = []

    # Build and run
    builds = find_builds()
    if args.only is not None:
        builds = [build for build in builds if build.name in args.only]
    if not builds:
        print("no test module found")
        return 1
    start = time.monotonic()
    if args.report_only:
        runs = [Run(build, module, os.path.join(out, build.name, module))
                for build in builds for module in build.modules]
        for build in builds:
            build.ok = os.path.exists(os.path.join(out, build.name, "obj", "Vtop"))
    else:
        runs = run_all(builds, out, args.python, args.seed, args.jobs, args.build_timeout,
                       args.run_timeout)
        print(f"builds and runs took {time.monotonic() - start:.0f} s")
    failures += [f"{build.name} did not build (see {os.path.join(out, build.name, 'build.log')})"
                 for build in builds if not build.ok]

    # Test results
    results = [os.path.join(run.folder, "results.xml") for run in runs if run.folder]
    if results:
        check = subprocess.run(
            [args.python, os.path.join(ROOT, "dv", "check_results.py"), "--known", args.known] + results,
            capture_output=True, text=True)
        print(check.stdout, end="")
        if check.returncode != 0:
            failures.append("test failures on Verilator")

    # Merge
    data = [os.path.join(run.folder, "coverage.dat") for run in runs if run.folder]
    absent = [path for path in data if not os.path.exists(path)]
    failures += [f"no coverage written: {path}" for path in absent]
    present = [path for path in data if os.path.exists(path)]
    if not present:
        failures.append("no coverage data at all")
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + present, check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"), merged],
                   check=True, cwd=ROOT, stdout=subprocess.DEVNULL)

    # Figures
    points = read_points(merged)
    sources = {}
    for path in {key[0] for key in points}:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            sources[path] = handle.read().split("\n")
    exclusions, problems = read_exclusions(args.exclusions)
    excluded_lines, excluded_arms, more = apply_exclusions(exclusions, sources)
    failures += problems + more
    per_file, covers = summarize(points, excluded_lines, excluded_arms)
    line_rate, arm_rate, line_total, arm_total = report(per_file, covers, sources, exclusions, out)

    # Verdict
    misses = []
    if not line_total or not arm_total:
        failures.append("no RTL line or branch point in the data")
    if line_rate < THRESHOLD:
        misses.append(f"line coverage {line_rate:.1f}% is below {THRESHOLD:.0f}%")
    if arm_rate < THRESHOLD:
        misses.append(f"branch coverage {arm_rate:.1f}% is below {THRESHOLD:.0f}%")
    misses += [f"cover point {name} ({path}:{line}) never hit"
               for path, line, name, count in covers if not count]
    if args.only is not None:
        failures.append("only part of the tests ran")
    if args.report_only:
        failures.append("the figures come from earlier runs")

    for miss in misses:
        print(f"MISS {miss}")
    for failure in failures:
        print(f"FAIL {failure}")
    if misses and "coverage" in read_known(args.known):
        print("coverage misses are listed as a known failure")
        misses = []
    print(f"missed lines and arms: {os.path.join(out, 'missed.txt')}")
    return 1 if failures or misses else 0


if __name__ == "__main__":
    sys.exit(main())

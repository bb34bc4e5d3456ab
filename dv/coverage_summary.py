#!/usr/bin/env python3
"""Merge the coverage of the passing tests of a coverage run, and judge it."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
PLAN = ROOT / "dv" / "coverage_tests.yaml"

# a ranked test is counted while it adds at least this many lines and branches
# a processor second, or hits a cover point that no test above it hit
MIN_GAIN_RATE = 0.1

# RTL left out of the figures, by path prefix; doc/verification.rst gives the same list
EXCLUDED = {
    "rtl/chk/": "checkers and cover points, bound in simulation only",
    "rtl/models/": "simulation models of the PDK's SRAM macros",
    "rtl/acq/rb_acq_twiddle_rom.sv": "constant table written by its generator",
}

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(?:\n\s*)?cover\s+property", re.MULTILINE)
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
FAILURE_NOISE = re.compile(r"simulator exited \d+: |\[\d+\] %(?:Error|Fatal): |Assertion failed in [\w.]+: ")

# the arms of an if and of a conditional operator are branch points, while the
# items of a case and the arms of an else-if are line points
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class Coverage:
    """Lines, branches and cover points of one or more coverage files, with their hit counts.

    A line or branch is one place in the source, whatever the instance or the
    build it was counted in, and it is hit when any of them hit it.
    """

    def __init__(self):
        self.lines = defaultdict(int)
        self.branches = defaultdict(int)
        self.covers = defaultdict(int)

    def read(self, path):
        with path.open(errors="replace") as data:
            for number, text in enumerate(data, 1):
                text = text.rstrip("\n")
                if text.startswith("#") or not text:
                    continue
                try:
                    self.add(text)
                except (ValueError, KeyError) as problem:
                    raise ValueError(f"{path}:{number}: unparsed coverage line ({problem})") from None
        return self

    def add(self, text):
        if not text.startswith("C '"):
            raise ValueError("not a point")
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
        count = int(count)
        kind = fields["t"]
        if kind == "user":
            # a module built with parameters carries them after a double underscore
            module = fields["page"].split("/", 1)[-1].split("__", 1)[0]
            self.covers[(module, fields["o"])] += count
            return
        if kind not in ("line", "branch"):
            raise ValueError(f"point type {kind}")
        source = counted(fields["f"])
        if source is None:
            return
        numbers = {int(fields["l"])} if kind == "line" else set()
        for span in filter(None, fields.get("S", "").split(",")):
            first, last = SPAN.match(span).groups()
            numbers.update(range(int(first), int(last or first) + 1))
        for number in numbers:
            key = (source, number)
            self.lines[key] = max(self.lines[key], count)
        if kind == "branch" or fields["o"] in ARMS:
            key = (source, int(fields["l"]), fields["n"], fields["o"])
            self.branches[key] = max(self.branches[key], count)

    def hit(self):
        return {("line",) + key for key, count in self.lines.items() if count} | {
            ("branch",) + key for key, count in self.branches.items() if count
        }


def counted(path):
    """The path relative to the repository when it is shipped RTL, else None."""
    try:
        relative = Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None
    if not relative.startswith("rtl/") or not relative.endswith(".sv"):
        return None
    if any(relative.startswith(prefix) for prefix in EXCLUDED):
        return None
    return relative


def required_cover_points():
    points = []
    for path in sorted((ROOT / "rtl" / "chk").glob("rb_cover_*.sv")):
        text = path.read_text()
        module = re.search(r"^module\s+(\w+)", text, re.MULTILINE)
        if not module:
            continue
        points += [(module.group(1), label) for label in COVER_LABEL.findall(text)]
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def rank(run_dir, passing, required):
    """The passing tests in greedy order, each with what it adds and what it costs.

    Tests that hit required cover points that no earlier test hit go first,
    the most new cover points per processor second first, then the test with
    the most new lines and branches per processor second. A test's cost
    includes the build of its model until an earlier test has paid for it.
    """
    builds = json.loads((run_dir / "builds.json").read_text())
    tests = {}
    for result in passing:
        coverage = Coverage().read(run_dir / "test" / result["name"] / "coverage.dat")
        covers = {key for key, count in coverage.covers.items() if count and key in required}
        tests[result["name"]] = (coverage.hit(), covers, result["cpu"], result["model"])
    covered, reached, paid = set(), set(), set()
    order = []
    while tests:

        def cost(name):
            model = tests[name][3]
            return tests[name][2] + (0.0 if model in paid else builds[model])

        def score(name):
            points, covers = tests[name][:2]
            spent = max(cost(name), 1.0)
            return len(covers - reached) / spent, len(points - covered) / spent

        name = max(tests, key=score)
        points, covers, _, model = tests[name]
        order.append((name, len(points - covered), len(covers - reached), cost(name), model))
        covered |= points
        reached |= covers
        paid.add(model)
        del tests[name]
    return order


def write_plan(counted, slow, failing):
    lines = [
        "# written by dv/coverage_summary.py --plan from a run of every test (dv/coverage_run.py --all)",
        "counted:",
    ]
    lines += [f"  - {name}" for name in counted]
    lines.append("left_out:")
    for name in sorted(slow):
        lines.append(f"  {name}: adds under {MIN_GAIN_RATE} lines and branches a processor second to the tests above it")
    for result in sorted(failing, key=lambda result: result["name"]):
        first = FAILURE_NOISE.sub("", result["reason"])
        if len(first) > 90:
            first = first[: first.rfind(" ", 0, 90)] + " ..."
        reason = f"fails in the coverage build ({first})"
        lines.append(f"  {result['name']}: {json.dumps(reason)}")
    PLAN.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", nargs="?", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--target", default="make coverage", help="name of the run in the figures")
    parser.add_argument("--rank", action="store_true", help="print the passing tests in greedy order")
    parser.add_argument("--plan", action="store_true", help=f"write the ranked list to {PLAN.relative_to(ROOT)}")
    arguments = parser.parse_args()
    run_dir = Path(arguments.run_dir)
    problems = []

    results = [json.loads(path.read_text()) for path in sorted(run_dir.glob("test/*/result.json"))]
    passing = [r for r in results if r["status"] == "PASS"]
    failing = [r for r in results if r["status"] != "PASS"]
    if not (arguments.rank or arguments.plan):
        ran = {result["name"] for result in results}
        counted = (yaml.safe_load(PLAN.read_text()) or {}).get("counted") or []
        problems += [f"counted test {name} has no result in this run" for name in counted if name not in ran]
    data = []
    for result in passing:
        path = run_dir / "test" / result["name"] / "coverage.dat"
        if path.is_file() and path.stat().st_size:
            data.append(str(path))
        else:
            problems.append(f"passing test {result['name']} left no coverage data")
    for result in failing:
        kind = "expected failure" if result.get("xfail") else "failed"
        print(f"coverage: {result['name']} {kind}, its coverage is not counted ({result['reason']})")
    if not data:
        print("coverage: no coverage data from a passing test")
        return 1

    merged = run_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True, stdout=subprocess.DEVNULL)
    try:
        coverage = Coverage().read(merged)
    except ValueError as problem:
        print(f"coverage: {problem}")
        return 1
    if not coverage.lines:
        print(f"coverage: no RTL lines in {merged}")
        return 1

    # per unit, and the missed lines for reading
    units = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(lambda: (set(), set()))
    for (source, number), count in coverage.lines.items():
        unit = units[source.split("/")[1]]
        unit[0] += bool(count)
        unit[1] += 1
        if not count:
            missed[source][0].add(number)
    for (source, number, _, _), count in coverage.branches.items():
        unit = units[source.split("/")[1]]
        unit[2] += bool(count)
        unit[3] += 1
        if not count:
            missed[source][1].add(number)
    with (run_dir / "missed.txt").open("w") as listing:
        for source in sorted(missed):
            lines, branches = missed[source]
            listing.write(f"{source}: lines {sorted(lines)} branches on lines {sorted(branches)}\n")
    print(f"{'unit':8} {'lines':>18} {'branches':>18}")
    for name, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
        print(
            f"{name:8} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
            f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%"
        )

    line_hit = sum(unit[0] for unit in units.values())
    line_total = sum(unit[1] for unit in units.values())
    branch_hit = sum(unit[2] for unit in units.values())
    branch_total = sum(unit[3] for unit in units.values())
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)

    required = required_cover_points()
    if not required:
        problems.append("no cover points found in rtl/chk/rb_cover_*.sv")
    print(f"cover points ({arguments.target}, {len(data)} passing tests):")
    for module, label in required:
        count = coverage.covers.get((module, label), 0)
        print(f"  {module + '.' + label:48} {count:>9}")
        if not count:
            problems.append(f"cover point {module}.{label} not hit")

    if arguments.rank or arguments.plan:
        total = line_total + branch_total
        spent = gained = 0
        counted, slow = [], []
        print(f"{'test':40} {'new':>6} {'covers':>6} {'cost s':>8} {'sum s':>8} {'reached':>8}")
        for name, new, covers, cost, _ in rank(run_dir, passing, set(required)):
            if slow or not covers and new < MIN_GAIN_RATE * cost:
                slow.append(name)
                continue
            counted.append(name)
            spent += cost
            gained += new
            print(f"{name:40} {new:6} {covers:6} {cost:8.0f} {spent:8.0f} {percent(gained, total):7.1f}%")
        print(f"below {MIN_GAIN_RATE} new lines and branches a processor second: {' '.join(slow)}")
        if arguments.plan:
            write_plan(counted, slow, failing)

    for name in EXCLUDED:
        print(f"excluded: {name} ({EXCLUDED[name]})")
    print(f"RTL lines ({arguments.target}): {line_hit}/{line_total} ({line_figure:.1f}%), target {LINE_TARGET:.0f}%")
    print(
        f"RTL branches ({arguments.target}): {branch_hit}/{branch_total} ({branch_figure:.1f}%),"
        f" target {BRANCH_TARGET:.0f}%"
    )
    if line_figure < LINE_TARGET:
        problems.append(f"RTL lines below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        problems.append(f"RTL branches below {BRANCH_TARGET:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

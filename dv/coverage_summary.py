#!/usr/bin/env python3
"""Merge the coverage of the passing tests of a coverage run, and judge it."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# RTL left out of the figures, by path prefix; doc/verification.rst gives the same list
EXCLUDED = {
    "rtl/chk/": "checkers and cover points, bound in simulation only",
    "rtl/models/": "simulation models of the PDK's SRAM macros",
    "rtl/acq/rb_acq_twiddle_rom.sv": "constant table written by its generator",
}

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(?:\n\s*)?cover\s+property", re.MULTILINE)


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


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = counted(text[3:])
        elif source is None:
            continue
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            lines[source][number] = max(lines[source].get(number, 0), int(count))
        elif text.startswith("BRDA:"):
            number, block, branch, count = text[5:].split(",")
            key = (number, block, branch)
            taken = 0 if count == "-" else int(count)
            branches[source][key] = max(branches[source].get(key, 0), taken)
    return lines, branches


def read_cover_points(path):
    """Hit counts of the user cover points in a merged coverage file, by module and label."""
    hits = defaultdict(int)
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        module = fields.get("page", "").split("/", 1)[-1]
        hits[(module, fields.get("o", ""))] += int(count)
    return hits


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", nargs="?", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--target", default="make coverage", help="name of the run in the figures")
    arguments = parser.parse_args()
    run_dir = Path(arguments.run_dir)
    problems = []

    results = [json.loads(path.read_text()) for path in sorted(run_dir.glob("test/*/result.json"))]
    passing = [r for r in results if r["status"] == "PASS"]
    failing = [r for r in results if r["status"] != "PASS"]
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
    info = run_dir / "coverage.info"
    subprocess.run(
        ["verilator_coverage", "--write", str(merged), "--write-info", str(info)] + data,
        check=True,
        stdout=subprocess.DEVNULL,
    )

    lines, branches = read_info(info)
    if not lines:
        print(f"coverage: no RTL lines in {info}")
        return 1

    # per unit, and the missed lines for reading
    units = defaultdict(lambda: [0, 0, 0, 0])
    with (run_dir / "missed.txt").open("w") as missed:
        for source in sorted(set(lines) | set(branches)):
            unit = units[source.split("/")[1]]
            unit[0] += sum(1 for count in lines[source].values() if count)
            unit[1] += len(lines[source])
            unit[2] += sum(1 for count in branches[source].values() if count)
            unit[3] += len(branches[source])
            lost = sorted(int(number) for number, count in lines[source].items() if not count)
            lost_branches = sorted({int(key[0]) for key, count in branches[source].items() if not count})
            if lost or lost_branches:
                missed.write(f"{source}: lines {lost} branches on lines {lost_branches}\n")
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
    print(f"cover points ({arguments.target}, {len(data)} passing tests):")
    hits = read_cover_points(merged)
    for module, label in required_cover_points():
        count = hits.get((module, label), 0)
        print(f"  {module + '.' + label:48} {count:>9}")
        if not count:
            problems.append(f"cover point {module}.{label} not hit")
    print(f"RTL lines ({arguments.target}): {line_hit}/{line_total} ({line_figure:.1f}%), target {LINE_TARGET:.0f}%")
    print(
        f"RTL branches ({arguments.target}): {branch_hit}/{branch_total} ({branch_figure:.1f}%),"
        f" target {BRANCH_TARGET:.0f}%"
    )
    if line_figure < LINE_TARGET:
        problems.append(f"RTL lines below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        problems.append(f"RTL branches below {BRANCH_TARGET:.0f}%")
    for name in EXCLUDED:
        print(f"excluded: {name} ({EXCLUDED[name]})")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Read the reports of layout runs, or of the assembled block, and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNER_LINE = re.compile(
    r"^(\w+) (setup|hold) worst (-?[\d.]+) tns (-?[\d.]+) failing (\d+)$"
)
CROSSING_LINE = re.compile(
    r"^(\w+) crossing (\w+) (\w+) (setup|hold) "
    r"(?:none|worst (-?[\d.]+) paths (\d+) failing (\d+))$"
)
CLOCKS = ("core_clk", "fe_clk")


class Miss(Exception):
    pass


def design_dirs(work):
    """Report and log folders of the single design laid out under work."""
    reports = sorted((work / "reports" / PLATFORM).glob(f"*/{VARIANT}"))
    if len(reports) != 1:
        raise Miss(f"{work}: expected one design's reports, found {len(reports)}")
    name = reports[0].parent.name
    return name, reports[0], work / "logs" / PLATFORM / name / VARIANT, work / "results" / PLATFORM / name / VARIANT


def read_metrics(path):
    if not path.is_file():
        raise Miss(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise Miss(f"{path} has no {key}")
    return metrics[key]


def read_corners(path, two_clocks):
    """Corner lines, and for a unit with both clocks the lines of the paths between them."""
    if not path.is_file():
        raise Miss(f"missing report {path}")
    corners = {}
    crossings = {}
    for line in path.read_text().splitlines():
        found = CORNER_LINE.match(line.strip())
        if found:
            corner, check, worst, tns, failing = found.groups()
            corners[(corner, check)] = (float(worst), float(tns), int(failing))
            continue
        found = CROSSING_LINE.match(line.strip())
        if not found:
            raise Miss(f"{path}: line not understood: {line!r}")
        corner, source, destination, check, worst, paths, failing = found.groups()
        if worst is None:
            raise Miss(f"{path}: no {check} path from {source} to {destination} at {corner}")
        crossings[(corner, source, destination, check)] = (float(worst), int(paths), int(failing))
    for key in (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")):
        if key not in corners:
            raise Miss(f"{path} has no {key[0]} {key[1]} line")
    expected = set()
    if two_clocks:
        for corner in ("WC", "BC"):
            for source, destination in (CLOCKS, CLOCKS[::-1]):
                for check in ("setup", "hold"):
                    expected.add((corner, source, destination, check))
    if set(crossings) != expected:
        missing = sorted(expected - set(crossings))
        extra = sorted(set(crossings) - expected)
        raise Miss(f"{path}: crossing lines missing {missing} or not expected {extra}")
    return corners, crossings


def net_counts(path):
    """Signal nets of two or more pins in the final DEF, and those of them with no wiring."""
    if not path.is_file():
        raise Miss(f"missing layout {path}")
    text = path.read_text()
    section = re.search(r"^NETS \d+ ;$(.*?)^END NETS$", text, re.MULTILINE | re.DOTALL)
    if not section:
        raise Miss(f"{path} has no NETS section")
    connecting = 0
    unrouted = 0
    for net in section.group(1).split(";"):
        if not net.strip():
            continue
        pins = net.count("(") - net.count("( *")
        if pins < 2:
            continue
        connecting += 1
        if not re.search(r"\+ (ROUTED|FIXED|COVER)\b", net):
            unrouted += 1
    return connecting, unrouted


def slack_misses(corners, crossings):
    misses = []
    for (corner, kind), (worst, tns, failing) in sorted(corners.items()):
        if failing or worst < 0:
            misses.append(f"{kind} slack {worst:.1f} ps at {corner} ({failing} ends, TNS {tns:.1f} ps)")
    for (corner, source, destination, kind), (worst, paths, failing) in sorted(crossings.items()):
        if failing or worst < 0:
            misses.append(f"{kind} slack {worst:.1f} ps from {source} to {destination} at {corner}")
    return misses


def check_block(report, inputs):
    """Corner and crossing lines of the assembled block, after every input was there."""
    missing = [str(path) for path in inputs if not path.is_file()]
    if missing:
        raise Miss(f"missing input {', '.join(missing)}")
    for path in (report, report.parent / "block_paths.rpt"):
        if not path.is_file() or path.stat().st_size == 0:
            raise Miss(f"missing report {path}")
    corners, crossings = read_corners(report, True)
    for (corner, kind), (worst, tns, failing) in sorted(corners.items()):
        print(f"block: {corner} {kind} worst {worst:.1f} ps, TNS {tns:.1f} ps, {failing} failing ends")
    for (corner, source, destination, kind), (worst, paths, failing) in sorted(crossings.items()):
        print(f"block: {corner} {kind} from {source} to {destination} worst {worst:.1f} ps, "
              f"{paths} paths, {failing} failing")
    return slack_misses(corners, crossings)


def check(work):
    name, reports, logs, results = design_dirs(work)
    misses = []

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    drc_report = reports / "5_route_drc.rpt"
    if drc_report.is_file():
        listed = drc_report.read_text().count("violation type:")
        drc = max(drc, listed)

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    cells = int(metric(finish, "finish__design__instance__count__stdcell", finish_path))
    macros = int(metric(finish, "finish__design__instance__count__macros", finish_path))
    area = float(metric(finish, "finish__design__instance__area", finish_path))
    utilization = float(metric(finish, "finish__design__instance__utilization", finish_path))

    nets, unrouted = net_counts(results / "6_final.def")

    netlist = results / "6_final.v"
    two_clocks = netlist.is_file() and re.search(r"\binput\s+fe_clk\b", netlist.read_text()) is not None
    corners, crossings = read_corners(reports / "6_corners.rpt", two_clocks)
    for output in ("6_final.v", "6_final.def", "6_final.gds"):
        if not (results / output).is_file():
            misses.append(f"no {output}")

    if unrouted:
        misses.append(f"{unrouted} nets not routed")
    if drc:
        misses.append(f"{drc} router DRC violations")
    misses += slack_misses(corners, crossings)

    figures = {
        "unit": name,
        "cells": cells,
        "macros": macros,
        "area": area,
        "utilization": utilization,
        "wns": min(0.0, corners[("WC", "setup")][0]),
        "setup": corners[("WC", "setup")][0],
        "tns": corners[("WC", "setup")][1],
        "hold": corners[("BC", "hold")][0],
        "drc": drc,
        "nets": nets,
        "wired": nets - unrouted,
        "crossing": min((worst for (corner, _, _, kind), (worst, _, _) in crossings.items()
                         if corner == "WC" and kind == "setup"), default=None),
        "routed": unrouted == 0 and not any(m.startswith("no 6_final") for m in misses),
    }
    return figures, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="*", type=Path, help="WORK_HOME of a layout run")
    parser.add_argument("--block", type=Path, metavar="REPORT", help="corner report of the assembled block")
    parser.add_argument("--inputs", nargs="+", type=Path, default=[], help="files that the block timing read")
    arguments = parser.parse_args()
    if not arguments.work and not arguments.block:
        parser.error("give a layout run or --block")

    failed = False
    if arguments.block:
        try:
            misses = check_block(arguments.block, arguments.inputs)
        except (Miss, OSError, ValueError) as problem:
            misses = [str(problem)]
        for miss in misses:
            print(f"block: miss: {miss}")
        failed = bool(misses)
    for work in arguments.work:
        try:
            figures, misses = check(work)
        except (Miss, OSError, ValueError) as problem:
            print(f"layout: {work}: {problem}")
            failed = True
            continue
        print(
            "layout: {unit}: cells {cells}, macros {macros}, area {area:.0f} um2, "
            "utilization {utilization:.0%}, WC setup worst {setup:.1f} ps TNS {tns:.1f} ps, "
            "BC hold worst {hold:.1f} ps, DRC {drc}, nets routed {wired} of {nets}, {state}".format(
                state="routed" if figures["routed"] else "not routed", **figures
            )
        )
        if figures["crossing"] is not None:
            print(f"layout: {figures['unit']}: crossings WC setup worst {figures['crossing']:.1f} ps")
        for miss in misses:
            print(f"layout: {figures['unit']}: miss: {miss}")
        failed = failed or bool(misses)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line and branch coverage of the RTL alone from a merged lcov info file."""

import sys
from collections import defaultdict


def main(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in open(path):
        text = text.strip()
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:") and source:
            number, count = text[3:].split(",")[:2]
            lines[source][number] = max(lines[source].get(number, 0), int(count))
        elif text.startswith("BRDA:") and source:
            number, block, branch, count = text[5:].split(",")
            key = (number, block, branch)
            taken = 0 if count == "-" else int(count)
            branches[source][key] = max(branches[source].get(key, 0), taken)

    def counted(name):
        return "/rtl/" in name and "/rtl/chk/" not in name and "/rtl/models/" not in name

    hit = sum(1 for name in lines if counted(name) for count in lines[name].values() if count)
    total = sum(len(lines[name]) for name in lines if counted(name))
    taken = sum(1 for name in branches if counted(name) for count in branches[name].values() if count)
    all_branches = sum(len(branches[name]) for name in branches if counted(name))
    if not total:
        print("coverage: no RTL lines in", path)
        return 1
    print(f"RTL lines {hit}/{total} ({100.0 * hit / total:.1f}%)")
    if all_branches:
        print(f"RTL branches {taken}/{all_branches} ({100.0 * taken / all_branches:.1f}%)")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

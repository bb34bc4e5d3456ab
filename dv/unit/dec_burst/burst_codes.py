#!/usr/bin/env python3
"""Code memory entries of the (200, 100), (88, 44) and (96, 48) GF(64) codes for tb_dec_burst."""

import argparse
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import gf64  # noqa: E402

CODES = ((200, 100), (88, 44), (96, 48))
ENTRIES = 8192


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    os.makedirs(arguments.out, exist_ok=True)
    lines = []
    bases = []
    entry = 1
    for index, (n, m) in enumerate(CODES):
        code = gf64.make_code(n, m, arguments.seed + index)
        values = [int(value) for value in gf64.code_entries(code)]
        bases.append(entry)
        lines += [f"{entry + offset:x} {value:05x}" for offset, value in enumerate(values)]
        entry += len(values) + 3
    if entry > ENTRIES:
        raise SystemExit("burst_codes: the codes do not fit in the code memory")
    with open(os.path.join(arguments.out, "codes.txt"), "w") as listing:
        listing.write(" ".join(str(base) for base in bases) + "\n")
    with open(os.path.join(arguments.out, "entries.txt"), "w") as listing:
        listing.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"{len(lines)} entries, bases {bases}")


if __name__ == "__main__":
    main()

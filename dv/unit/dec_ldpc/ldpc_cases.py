#!/usr/bin/env python3
"""Codes and codewords for tb_dec_ldpc, with the model's decoded bits, syndrome flag and iterations."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import dec  # noqa: E402

ENTRIES = 8192
ENTRY_BITS = 18
BUFFER_SYMBOLS = 2048
SCRATCH = 64
SOFT_MAX = 7

STANDARD = ((1200, 600), (548, 274))


def random_rows(n, m, rng, even=False):
    """Rows of an arbitrary matrix: any degree from 1 to 32 (or an even degree, so that the
    all-ones word is a codeword), no column twice in a row."""
    rows = []
    for _ in range(m):
        degree = int(rng.integers(1, min(n, dec.LDPC_DEGREE_MAX) + 1))
        if even:
            degree = max(2, degree & ~1)
        rows.append([int(column) for column in rng.choice(n, size=degree, replace=False)])
    return rows


def soft_values(bits, rng, sigma, zeros):
    """Soft values of a codeword on a noisy channel, in the job buffer's -7 to 7 range."""
    sent = np.where(np.array(bits) == 1, -2.5, 2.5)
    soft = np.clip(np.round(sent + rng.normal(0.0, sigma, len(bits))), -SOFT_MAX, SOFT_MAX)
    soft = soft.astype(int)
    if not zeros:
        soft[soft == 0] = 1
    return [int(value) for value in soft]


class Code:
    def __init__(self, n, m, rows, encodable, limit):
        self.n = n
        self.m = m
        self.rows = rows
        self.encodable = encodable
        self.even = False
        self.limit = limit
        self.base = 0

    @property
    def entries(self):
        return sum(len(row) for row in self.rows)


def make_code(n, m, rng, shuffle, limit):
    try:
        rows = dec.ldpc_make_code(n, m, rng)
        encodable = True
    except RuntimeError:
        rows = random_rows(n, m, rng)
        encodable = False
    if shuffle:
        rows = [[int(column) for column in rng.permutation(row)] for row in rows]
    return Code(n, m, rows, encodable, limit)


def make_codes(arguments, rng):
    codes = []
    if arguments.sizes in ("standard", "mixed"):
        for n, m in STANDARD:
            codes.append(make_code(n, m, rng, shuffle=len(codes) % 2 == 1, limit=arguments.limit))
    for _ in range(arguments.dense):
        n = int(rng.integers(4, 25))
        m = int(rng.integers((n + 1) // 2, n))
        even = len(codes) % 2 == 0
        code = Code(n, m, random_rows(n, m, rng, even), False, int(rng.integers(1, 32)))
        code.even = even
        codes.append(code)
    if arguments.sizes in ("small", "mixed"):
        for index in range(arguments.small):
            n = int(rng.integers(4, 160))
            limit = int(rng.integers(1, 32))
            if index % 2 == 0:
                m = int(rng.integers(1, n))
                codes.append(make_code(n, m, rng, shuffle=True, limit=limit))
            else:
                m = int(rng.integers(1, min(n, 40)))
                codes.append(Code(n, m, random_rows(n, m, rng), False, limit))
    return codes


def place(codes, rng, at_end):
    """Bases of the codes, apart from each other, with gaps and a scratch range left for the
    host writes that the testbench makes during a decode. With `at_end` the scratch range comes
    first and the last code ends on the last entry."""
    used = sum(code.entries for code in codes)
    spare = ENTRIES - SCRATCH - used
    if spare < 0:
        raise SystemExit(f"ldpc_cases: {used} entries do not fit in the code memory")
    gaps = np.sort(rng.integers(0, spare + 1, size=len(codes)))
    order = rng.permutation(len(codes))
    position = 0
    previous_gap = 0
    for gap, index in zip(gaps, order):
        position += int(gap) - previous_gap
        previous_gap = int(gap)
        codes[index].base = position
        position += codes[index].entries
    if at_end:
        shift = ENTRIES - position
        for code in codes:
            code.base += shift
        return 0
    return position


def memory_image(codes, rng):
    memory = [int(value) for value in rng.integers(0, 1 << ENTRY_BITS, size=ENTRIES)]
    for code in codes:
        entry = code.base
        for row in code.rows:
            for index, column in enumerate(row):
                last = 1 if index == len(row) - 1 else 0
                coefficient = int(rng.integers(0, 64))
                memory[entry] = column | (last << 11) | (coefficient << 12)
                entry += 1
    return memory


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", choices=("standard", "small", "mixed", "none"), default="mixed")
    parser.add_argument("--count", type=int, default=8, help="codewords")
    parser.add_argument("--small", type=int, default=6, help="small codes")
    parser.add_argument("--dense", type=int, default=0,
                        help="codes of at most 24 columns and half as many rows or more, "
                        "whose posteriors reach the saturation limits")
    parser.add_argument("--limit", type=int, default=20, help="iteration limit of the standard codes")
    parser.add_argument("--sigma", type=float, nargs=2, default=(0.8, 3.2),
                        help="range of the noise deviation, in soft-value steps")
    parser.add_argument("--at-end", action="store_true",
                        help="end the last code on the last entry of the code memory")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    rng = np.random.default_rng(arguments.seed)
    codes = make_codes(arguments, rng)
    end = place(codes, rng, arguments.at_end)
    scratch = 0 if arguments.at_end else int(rng.integers(end, ENTRIES - SCRATCH + 1))
    memory = memory_image(codes, rng)

    os.makedirs(arguments.out, exist_ok=True)
    cases = []
    soft_lines = []
    bit_lines = []
    hard_lines = []
    failures = 0
    for index in range(arguments.count):
        code_index = index % len(codes) if index < len(codes) else int(rng.integers(len(codes)))
        code = codes[code_index]
        k = code.n - code.m
        sigma = float(rng.uniform(*arguments.sigma))
        if code.encodable:
            info = [int(bit) for bit in rng.integers(0, 2, size=k)]
            bits = dec.ldpc_encode(info, code.rows, code.n, code.m)
        elif index % 4 == 3:
            bits = [1 if code.even else 0] * code.n
        else:
            bits = [int(bit) for bit in rng.integers(0, 2, size=code.n)]
        q = soft_values(bits, rng, sigma, zeros=index % 3 == 2)
        hard, zero, iterations = dec.ldpc_decode(q, code.rows, code.n, code.m, code.limit)
        every, every_zero, every_iterations = dec.ldpc_decode_batch(
            np.array([q]), code.rows, code.n, code.m, code.limit)
        if ([int(bit) for bit in every[0][:k]] != list(hard) or bool(every_zero[0]) != zero or
                int(every_iterations[0]) != iterations):
            raise SystemExit(f"ldpc_cases: codeword {index}: the model's two decoders disagree")
        hard_lines += [f"{bit}" for bit in every[0]]
        failures += 0 if zero else 1
        base = int(rng.integers(0, BUFFER_SYMBOLS - code.n + 1))
        cases.append((code_index, base, int(zero), iterations))
        soft_lines += [f"{value & 0xF:x}" for value in q]
        bit_lines += [f"{bit}" for bit in hard]
        print(f"codeword {index}: ({code.n}, {k}) at entry {code.base}, sigma {sigma:.2f}, "
              f"{iterations} iterations, syndrome zero {int(zero)}")

    with open(os.path.join(arguments.out, "settings.txt"), "w") as settings:
        settings.write(f"{len(codes)} {len(cases)} {scratch} {SCRATCH}\n")
    with open(os.path.join(arguments.out, "codes.txt"), "w") as listing:
        for code in codes:
            listing.write(f"{code.n} {code.m} {code.base} {code.limit}\n")
    with open(os.path.join(arguments.out, "cases.txt"), "w") as listing:
        for case in cases:
            listing.write(" ".join(str(value) for value in case) + "\n")
    with open(os.path.join(arguments.out, "memory.hex"), "w") as image:
        image.write("".join(f"{value:05x}\n" for value in memory))
    with open(os.path.join(arguments.out, "soft.hex"), "w") as image:
        image.write("\n".join(soft_lines) + "\n")
    with open(os.path.join(arguments.out, "bits.hex"), "w") as image:
        image.write("\n".join(bit_lines) + "\n")
    with open(os.path.join(arguments.out, "hard.hex"), "w") as image:
        image.write("\n".join(hard_lines) + "\n")
    print(f"{len(codes)} codes, {len(cases)} codewords, {failures} ending at the limit")


if __name__ == "__main__":
    main()

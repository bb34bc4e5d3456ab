#!/usr/bin/env python3
"""GF(64) codes and codewords for tb_dec_gf, with the model's decoded bits, syndrome flag and
iterations."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import gf64  # noqa: E402

ENTRIES = 8192
ENTRY_BITS = 18
BUFFER_SYMBOLS = 2048
SCRATCH = 64
SOFT_MAX = 7
AMPLITUDE = 2.5
LIST_MAX = 512
COLUMNS_MAX = 200
ROWS_MAX = 100
INFO_MAX = 128
DEGREE_MAX = 8
LIMIT_MAX = 31

STANDARD = ((200, 100), (88, 44), (96, 48))

# columns, rows, row weight and iteration limit at the specification's limits
EXTREMES = ((200, 72, 7, 31), (100, 64, 8, 1), (2, 1, 2, 31), (200, 100, 5, 31), (9, 1, 8, 2))


# field arithmetic of the check, built from the polynomial apart from the model's
def field_tables():
    power = [1]
    for _ in range(62):
        value = power[-1] << 1
        if value & 64:
            value ^= 0b1000011
        power.append(value)
    log = [0] * 64
    for exponent, value in enumerate(power):
        log[value] = exponent
    product = np.zeros((64, 64), dtype=np.int64)
    for a in range(1, 64):
        for b in range(1, 64):
            product[a, b] = power[(log[a] + log[b]) % 63]
    return product


PRODUCT = field_tables()
XOR = np.arange(64)[:, None] ^ np.arange(64)[None, :]
VALUE_BITS = (np.arange(64)[:, None] >> (5 - np.arange(6))[None, :]) & 1
UNREACHED = 1 << 10


def combine(a, b):
    """Min-max convolution: result(c) is the smallest over x of max(a(x), b(x ^ c))."""
    return np.maximum(a[:, None], b[XOR]).min(axis=0)


def syndrome_zero(rows, symbols):
    for row in rows:
        total = 0
        for column, coefficient in row:
            total ^= int(PRODUCT[coefficient, symbols[column]])
        if total:
            return False
    return True


def check_decode(rows, n, soft, limit):
    """The specification's decoding rule, written apart from the model to check its results."""
    q = np.array(soft, dtype=np.int64).reshape(n, 6)
    hard = (q < 0).astype(np.int64)
    cost = (np.abs(q)[:, None, :] * (VALUE_BITS[None, :, :] != hard[:, None, :])).sum(axis=2)
    posterior = cost.copy()
    entries = sum(len(row) for row in rows)
    message = np.zeros((entries, 64), dtype=np.int64)
    identity = np.full(64, UNREACHED, dtype=np.int64)
    identity[0] = 0
    decisions = np.argmax(posterior == 0, axis=1)
    for iteration in range(1, limit + 1):
        entry = 0
        for row in rows:
            indices = range(entry, entry + len(row))
            q_vectors = []
            u_vectors = []
            for (column, coefficient), index in zip(row, indices):
                t = posterior[column] - message[index]
                q_vector = np.minimum(t - t.min(), 63)
                u_vector = np.empty(64, dtype=np.int64)
                u_vector[PRODUCT[coefficient]] = q_vector
                q_vectors.append(q_vector)
                u_vectors.append(u_vector)
            before = [identity]
            for u_vector in u_vectors[:-1]:
                before.append(combine(before[-1], u_vector))
            after = identity
            for position in range(len(row) - 1, -1, -1):
                column, coefficient = row[position]
                v_vector = combine(before[position], after)
                after = combine(after, u_vectors[position])
                index = entry + position
                message[index] = v_vector[PRODUCT[coefficient]]
                total = q_vectors[position] + message[index]
                posterior[column] = np.minimum(total - total.min(), 63)
            entry += len(row)
        decisions = np.argmax(posterior == 0, axis=1)
        if syndrome_zero(rows, decisions):
            return [int(value) for value in decisions], True, iteration
    return [int(value) for value in decisions], False, limit


class Case:
    def __init__(self, code, limit):
        self.code = code
        self.limit = limit
        self.base = 0

    @property
    def entries(self):
        return sum(len(row) for row in self.code.rows)


def random_size(rng, small):
    if small:
        n = int(rng.integers(3, 25))
    else:
        n = int(rng.integers(3, COLUMNS_MAX + 1))
    low = max(1, n - INFO_MAX)
    m = int(rng.integers(low, min(n - 1, ROWS_MAX) + 1))
    return n, m


def random_code(rng, small):
    """A code of any row weights from 2 to 8 that fits the list limit."""
    while True:
        n, m = random_size(rng, small)
        degree_max = min(DEGREE_MAX, n, LIST_MAX // m)
        if degree_max < 2:
            continue
        degree_min = int(rng.integers(2, degree_max + 1)) if rng.integers(3) == 0 else 2
        code = gf64.make_random_code(n, m, int(rng.integers(1 << 30)), degree_min=degree_min,
                                     degree_max=degree_max)
        if sum(len(row) for row in code.rows) <= LIST_MAX:
            return code


def make_cases(arguments, rng):
    codes = []
    if arguments.sizes in ("standard", "mixed"):
        for n, m in STANDARD:
            code = gf64.make_code(n, m, int(rng.integers(1 << 30)))
            codes.append(Case(code, arguments.limit))
    if arguments.extremes:
        for n, m, degree, limit in EXTREMES:
            code = gf64.make_random_code(n, m, int(rng.integers(1 << 30)), degree_min=degree,
                                         degree_max=degree)
            codes.append(Case(code, limit))
    for index in range(arguments.random):
        code = random_code(rng, small=index < arguments.small)
        codes.append(Case(code, int(rng.integers(1, LIMIT_MAX + 1))))
    if arguments.at_end:
        # the code placed last ends on the last entry, so an odd count gives it an odd base
        odd = [index for index, case in enumerate(codes) if case.entries % 2 == 1]
        if not odd:
            raise SystemExit("gf_cases: no code with an odd entry count for the memory end")
        codes.append(codes.pop(odd[-1]))
    return codes


def place(codes, rng, at_end):
    """Bases of the codes with gaps, leaving a scratch range for the host writes made during a
    decode. With `at_end` the last code ends on the last entry and every base is odd."""
    used = sum(case.entries + 1 for case in codes)
    spare = ENTRIES - SCRATCH - used
    if spare < 0:
        raise SystemExit(f"gf_cases: {used} entries do not fit in the code memory")
    if at_end:
        position = ENTRIES
        for case in reversed(codes):
            position -= case.entries
            if position % 2 == 0:
                position -= 1
            case.base = position
            position -= int(rng.integers(0, 4))
        if position < SCRATCH:
            raise SystemExit("gf_cases: the codes leave no scratch range")
        return scratch_entries(codes, 0)
    gaps = np.sort(rng.integers(0, spare + 1, size=len(codes)))
    order = rng.permutation(len(codes))
    position = 0
    previous_gap = 0
    for gap, index in zip(gaps, order):
        position += int(gap) - previous_gap
        previous_gap = int(gap)
        codes[index].base = position
        position += codes[index].entries + 1
    return scratch_entries(codes, int(rng.integers(position, ENTRIES - SCRATCH + 1)))


def scratch_entries(codes, start):
    """A free range, and every free entry that shares a memory word with an entry of a code."""
    used = set()
    for case in codes:
        used.update(range(case.base, case.base + case.entries))
    free = set(range(start, start + SCRATCH))
    for case in codes:
        for entry in (case.base - 1, case.base + case.entries):
            if 0 <= entry < ENTRIES and entry // 2 in (case.base // 2,
                                                      (case.base + case.entries - 1) // 2):
                free.add(entry)
    return sorted(free - used)


def memory_image(codes, rng):
    memory = [int(value) for value in rng.integers(0, 1 << ENTRY_BITS, size=ENTRIES)]
    for case in codes:
        expected = []
        for row in case.code.rows:
            for position, (column, coefficient) in enumerate(row):
                last = 1 if position == len(row) - 1 else 0
                expected.append(column | last << 11 | coefficient << 12)
        entries = [int(value) for value in gf64.code_entries(case.code)]
        if entries != expected:
            raise SystemExit("gf_cases: the model's code memory entries differ from the rows")
        memory[case.base:case.base + len(entries)] = entries
    return memory


def soft_values(bits, rng, sigma, zeros):
    """Soft values on a noisy channel, in the job buffer's -7 to 7 range."""
    sent = np.where(np.array(bits) == 1, -AMPLITUDE, AMPLITUDE)
    soft = np.clip(np.round(sent + rng.normal(0.0, sigma, len(bits))), -SOFT_MAX, SOFT_MAX)
    soft = soft.astype(int)
    if not zeros:
        soft[soft == 0] = 1
    return [int(value) for value in soft]


def codeword(case, index, rng):
    """A codeword of random information, the all-zero word, or random symbols (no codeword)."""
    code = case.code
    if index % 4 == 3:
        return [0] * code.n
    if index % 4 == 2:
        return [int(value) for value in rng.integers(0, 64, size=code.n)]
    info = [int(value) for value in rng.integers(0, 64, size=code.k)]
    symbols = [int(value) for value in gf64.encode(code, info)]
    if not syndrome_zero(code.rows, symbols) or symbols[:code.k] != info:
        raise SystemExit(f"gf_cases: codeword {index} is not a systematic codeword")
    return symbols


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", choices=("standard", "mixed", "none"), default="mixed")
    parser.add_argument("--random", type=int, default=6, help="random codes")
    parser.add_argument("--small", type=int, default=0,
                        help="random codes of at most 24 columns, counted in --random")
    parser.add_argument("--extremes", action="store_true",
                        help="codes at the limits of size, row weight, list length and iterations")
    parser.add_argument("--count", type=int, default=8, help="codewords")
    parser.add_argument("--limit", type=int, default=20, help="iteration limit of the standard codes")
    parser.add_argument("--sigma", type=float, nargs=2, default=(0.8, 3.0),
                        help="range of the noise deviation, in soft-value steps")
    parser.add_argument("--at-end", action="store_true",
                        help="end the last code on the last entry of the code memory, odd bases")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    rng = np.random.default_rng(arguments.seed)
    codes = make_cases(arguments, rng)
    if not codes:
        raise SystemExit("gf_cases: no codes")
    scratch = place(codes, rng, arguments.at_end)
    memory = memory_image(codes, rng)

    os.makedirs(arguments.out, exist_ok=True)
    cases = []
    soft_lines = []
    bit_lines = []
    failures = 0
    for index in range(arguments.count):
        code_index = index % len(codes) if index < len(codes) else int(rng.integers(len(codes)))
        case = codes[code_index]
        code = case.code
        sigma = float(rng.uniform(*arguments.sigma))
        symbols = codeword(case, index, rng)
        q = soft_values(gf64.symbols_to_bits(symbols), rng, sigma, zeros=index % 3 == 2)
        decisions, zero, iterations = gf64.decode_fixed(code, q, case.limit)
        check = check_decode(code.rows, code.n, q, case.limit)
        if ([int(value) for value in decisions] != check[0] or bool(zero) != check[1] or
                int(iterations) != check[2]):
            raise SystemExit(f"gf_cases: codeword {index}: the model and the check disagree")
        bits = [int(value) for value in gf64.info_bits(code, decisions)]
        if len(bits) != 6 * code.k:
            raise SystemExit(f"gf_cases: codeword {index}: {len(bits)} information bits")
        failures += 0 if zero else 1
        base = int(rng.integers(0, BUFFER_SYMBOLS - 6 * code.n + 1))
        cases.append((code_index, base, int(bool(zero)), int(iterations)))
        soft_lines += [f"{value & 0xF:x}" for value in q]
        bit_lines += [f"{value}" for value in bits]
        print(f"codeword {index}: ({code.n}, {code.k}) with {case.entries} entries at entry "
              f"{case.base}, sigma {sigma:.2f}, {iterations} iterations, "
              f"syndrome zero {int(bool(zero))}")

    with open(os.path.join(arguments.out, "settings.txt"), "w") as settings:
        settings.write(f"{len(codes)} {len(cases)} {len(scratch)}\n")
    with open(os.path.join(arguments.out, "scratch.txt"), "w") as listing:
        listing.write("".join(f"{entry}\n" for entry in scratch))
    with open(os.path.join(arguments.out, "codes.txt"), "w") as listing:
        for case in codes:
            listing.write(f"{case.code.n} {case.code.m} {case.base} {case.limit} {case.entries}\n")
    with open(os.path.join(arguments.out, "cases.txt"), "w") as listing:
        for entry in cases:
            listing.write(" ".join(str(value) for value in entry) + "\n")
    with open(os.path.join(arguments.out, "memory.hex"), "w") as image:
        image.write("".join(f"{value:05x}\n" for value in memory))
    with open(os.path.join(arguments.out, "soft.hex"), "w") as image:
        image.write("\n".join(soft_lines) + "\n")
    with open(os.path.join(arguments.out, "bits.hex"), "w") as image:
        image.write("\n".join(bit_lines) + "\n")
    print(f"{len(codes)} codes, {len(cases)} codewords, {failures} ending at the limit")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Check-node rows for tb_dec_gf_check: the U vectors of each row and the V vectors of the min-max
rule of the GF(64) LDPC decoder (interface specification, decoder section, "GF(64) LDPC", step 3)."""

import argparse
import os

import numpy as np

SIZE = 64
VALUE_MAX = 63
DEGREE_MAX = 8
BRUTE_DEGREE_MAX = 4

ELEMENTS = np.arange(SIZE)
# XOR_TABLE[a, y] = a xor y
XOR_TABLE = ELEMENTS[:, None] ^ ELEMENTS[None, :]


def min_max(first, second):
    """W(y) = min over a of max(first(a), second(a xor y))."""
    return np.min(np.maximum(first[:, None], second[XOR_TABLE]), axis=0)


def check_row(vectors):
    """V(e) for every entry, the others combined in list order. A row of one entry has no other
    entry, and its output may take any value (None)."""
    if len(vectors) == 1:
        return [None]
    outputs = []
    for entry in range(len(vectors)):
        others = [vector for index, vector in enumerate(vectors) if index != entry]
        combined = others[0]
        for vector in others[1:]:
            combined = min_max(combined, vector)
        outputs.append(combined)
    return outputs


def check_row_brute(vectors):
    """The same rule by every choice of y(i) for the other entries, for short rows only."""
    outputs = []
    for entry in range(len(vectors)):
        others = [vector for index, vector in enumerate(vectors) if index != entry]
        grids = np.meshgrid(*([ELEMENTS] * len(others)), indexing="ij")
        largest = np.zeros(grids[0].shape, dtype=np.int64)
        total = np.zeros(grids[0].shape, dtype=np.int64)
        for grid, vector in zip(grids, others):
            largest = np.maximum(largest, vector[grid])
            total ^= grid
        result = np.full(SIZE, VALUE_MAX + 1, dtype=np.int64)
        np.minimum.at(result, total.ravel(), largest.ravel())
        outputs.append(result)
    return outputs


def engine_vector(rng):
    """A U vector as the row pass gives it: smallest value 0, often a few small values and many
    at the 63 limit."""
    pick = rng.random()
    if pick < 0.05:
        return np.zeros(SIZE, dtype=np.int64)
    if pick < 0.45:
        vector = np.full(SIZE, VALUE_MAX, dtype=np.int64)
        count = int(rng.integers(1, 12))
        places = rng.choice(SIZE, size=count, replace=False)
        vector[places] = rng.integers(0, 40, size=count)
        vector[places[0]] = 0
        return vector
    spread = int(rng.integers(4, VALUE_MAX + 1))
    vector = rng.integers(0, spread + 1, size=SIZE)
    return (vector - vector.min()).astype(np.int64)


def any_vector(rng):
    """Any 0 to 63 values, constant vectors and the 63 limit included."""
    pick = rng.random()
    if pick < 0.05:
        return np.full(SIZE, VALUE_MAX, dtype=np.int64)
    if pick < 0.1:
        return np.full(SIZE, int(rng.integers(0, SIZE)), dtype=np.int64)
    if pick < 0.3:
        low = int(rng.integers(1, VALUE_MAX))
        return rng.integers(low, SIZE, size=SIZE)
    return rng.integers(0, SIZE, size=SIZE)


def make_rows(rng, count, kind):
    # every degree early, then random degrees
    degrees = list(range(1, DEGREE_MAX + 1)) * 2
    degrees += [int(value) for value in rng.integers(1, DEGREE_MAX + 1, size=count)]
    degrees = degrees[:max(count, 2 * DEGREE_MAX)]
    rows = []
    for degree in degrees:
        if kind == "engine" or (kind == "mixed" and rng.random() < 0.5):
            vectors = [engine_vector(rng) for _ in range(degree)]
        else:
            vectors = [any_vector(rng) for _ in range(degree)]
        rows.append(vectors)
    return rows


def write_rows(path, rows):
    checked = 0
    with open(path, "w") as out:
        out.write(f"{len(rows)}\n")
        for vectors in rows:
            outputs = check_row(vectors)
            if 2 <= len(vectors) <= BRUTE_DEGREE_MAX:
                for fast, slow in zip(outputs, check_row_brute(vectors)):
                    if not np.array_equal(fast, slow):
                        raise SystemExit("gf_check_cases: the two forms of the min-max rule differ")
                checked += 1
            out.write(f"row {len(vectors)}\n")
            for vector in vectors:
                out.write(" ".join(str(int(value)) for value in vector) + "\n")
            for output in outputs:
                if output is None:
                    out.write(" ".join(["-1"] * SIZE) + "\n")
                else:
                    out.write(" ".join(str(int(value)) for value in output) + "\n")
    return checked


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--kind", choices=("engine", "any", "mixed"), required=True,
                        help="engine: every U with smallest value 0; any: 0 to 63 values")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)

    os.makedirs(arguments.out, exist_ok=True)
    rows = make_rows(rng, arguments.count, arguments.kind)
    checked = write_rows(os.path.join(arguments.out, "rows.txt"), rows)
    histogram = {degree: sum(len(row) == degree for row in rows) for degree in range(1, 9)}
    print(f"{len(rows)} rows, by entries {histogram}, {checked} also enumerated in full")


if __name__ == "__main__":
    main()

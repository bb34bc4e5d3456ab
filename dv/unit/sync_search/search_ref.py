#!/usr/bin/env python3
"""Secondary-code search cases for tb_sync_search, with the expected outcome of each window."""

import argparse
import os

import numpy as np

SEC_BITS = 2048
WORD_BITS = 256
WORDS = SEC_BITS // WORD_BITS
WIN_UNIT = 16
WIN_MAX = 256


def chips(memory, base, length, indices):
    """c(i): bit base + (i mod K) of the channel's secondary memory."""
    return memory[(base + np.mod(indices, length)) % SEC_BITS]


def score_all(memory, base, length, first, window, signs, magnitude):
    """Scores of hypotheses 0 to K - 1 as the specification defines them."""
    i = np.arange(window)
    h = np.arange(length)[:, np.newaxis]
    received = signs[:window] ^ chips(memory, base, length, first + i)
    predicted = chips(memory, base, length, first + i + h)
    if magnitude:
        agree = (received[1:] ^ received[:-1]) == (predicted[:, 1:] ^ predicted[:, :-1])
    else:
        agree = received == predicted
    return np.count_nonzero(agree, axis=1)


def search(memory, base, length, first, window, signs, magnitude, tolerance):
    """(lock, h*, best, second) of one window."""
    scores = score_all(memory, base, length, first, window, signs, magnitude)
    best = int(scores.max())
    hypothesis = int(np.argmax(scores))
    others = np.delete(scores, hypothesis)
    second = int(others.max()) if len(others) else 0
    threshold = window - ((window * tolerance) >> 8)
    lock = best >= threshold and second < threshold
    return lock, hypothesis, best, second


def make_window(rng, memory, base, length, first, window, magnitude, error_rate, data_run):
    """Prompt signs of a channel whose true secondary index leads the lane's by a random hypothesis."""
    i = np.arange(WIN_MAX)
    truth = int(rng.integers(length))
    wiped = chips(memory, base, length, first + i)
    actual = chips(memory, base, length, first + i + truth)
    errors = (rng.random(WIN_MAX) < error_rate).astype(np.uint8)
    signs = wiped ^ actual ^ errors
    if magnitude:
        start = int(rng.integers(data_run))
        bits = rng.integers(0, 2, size=WIN_MAX // data_run + 2, dtype=np.uint8)
        signs ^= bits[(i + start) // data_run]
    if rng.random() < 0.05:
        signs = rng.integers(0, 2, size=WIN_MAX, dtype=np.uint8)
    signs[window:] = rng.integers(0, 2, size=WIN_MAX - window, dtype=np.uint8)
    return signs


def random_length(rng):
    pick = rng.random()
    if pick < 0.08:
        return 2
    if pick < 0.14:
        return SEC_BITS
    if pick < 0.5:
        return int(rng.integers(2, 64))
    return int(rng.integers(64, SEC_BITS + 1))


def word_hex(bits):
    value = 0
    for index in reversed(range(len(bits))):
        value = (value << 1) | int(bits[index])
    return f"{value:0{len(bits) // 4}x}"


def channel_memory(rng, ties):
    """Random bits, or a repeated byte so that shifts of the code tie."""
    if ties:
        return np.tile(rng.integers(0, 2, size=8, dtype=np.uint8), SEC_BITS // 8)
    return rng.integers(0, 2, size=SEC_BITS, dtype=np.uint8)


def make_case(rng, memories, ch, kind, tolerances, strong=False, length=None, window=None):
    magnitude = kind == "magnitude" or (kind == "mixed" and rng.random() < 0.5)
    if length is None:
        length = random_length(rng)
    base = int(rng.integers(0, SEC_BITS - length + 1))
    if rng.random() < 0.1:
        base = SEC_BITS - length
    first = int(rng.integers(length))
    if rng.random() < 0.1:
        first = length - 1
    if window is None:
        window = WIN_UNIT * int(rng.integers(1, WIN_MAX // WIN_UNIT + 1))
    error_rate = 0.0 if strong else float(rng.choice([0.0, 0.02, 0.06, 0.12, 0.25, 0.5]))
    data_run = int(rng.choice([20, 40])) if strong else int(rng.choice([4, 10, 20, 100]))
    signs = make_window(rng, memories[ch], base, length, first, window, magnitude, error_rate, data_run)
    tolerance = tolerances[1] if magnitude else tolerances[0]
    lock, hypothesis, best, second = search(
        memories[ch], base, length, first, window, signs, magnitude, tolerance
    )
    return {
        "ch": ch,
        "gen": int(rng.integers(4)),
        "first": first,
        "base": base,
        "len": length,
        "magnitude": int(magnitude),
        "window": window,
        "signs": signs,
        "lock": int(lock),
        "hypothesis": hypothesis,
        "best": best,
        "second": second,
    }


def make_strong(rng, memories, ch, kind, tolerances, length=None, window=None):
    """A case that locks, for the tests where a lost or stray result must show."""
    for _ in range(100):
        case = make_case(rng, memories, ch, kind, tolerances, strong=True, length=length, window=window)
        if case["lock"]:
            return case
    raise RuntimeError("no locking case found")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=["signed", "magnitude", "mixed", "directed", "drain"], required=True)
    parser.add_argument("--channels", type=int, default=80)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tol-signed", type=int, default=64)
    parser.add_argument("--tol-magnitude", type=int, default=80)
    parser.add_argument("--out", default="cases")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    tolerances = (args.tol_signed, args.tol_magnitude)
    os.makedirs(args.out, exist_ok=True)

    # directed tests pick their own channels, so every channel holds the same code there
    if args.mode == "directed":
        shared = channel_memory(rng, False)
        memories = [shared] * args.channels
    elif args.mode == "drain":
        memories = [channel_memory(rng, False) for ch in range(args.channels)]
    else:
        memories = [channel_memory(rng, ch == 1) for ch in range(args.channels)]

    cases = []
    if args.mode == "drain":
        for ch in range(args.channels):
            cases.append(make_strong(rng, memories, ch, "mixed", tolerances, length=SEC_BITS, window=WIN_MAX))
    elif args.mode == "directed":
        # even cases are long, so that the engine is busy while the test arranges the next step
        for index in range(args.count):
            if index % 2 == 0:
                cases.append(make_strong(rng, memories, 0, "mixed", tolerances, length=int(rng.integers(1500, 2049))))
            else:
                cases.append(make_strong(rng, memories, 0, "mixed", tolerances, length=int(rng.integers(2, 400))))
    else:
        for _ in range(args.count):
            ch = 1 if rng.random() < 0.1 else int(rng.integers(args.channels))
            cases.append(make_case(rng, memories, ch, args.mode, tolerances))

    with open(os.path.join(args.out, "settings.txt"), "w") as out:
        out.write(f"{args.channels} {args.tol_signed} {args.tol_magnitude} {len(cases)}\n")
    with open(os.path.join(args.out, "memory.hex"), "w") as out:
        for memory in memories:
            for word in range(WORDS):
                out.write(word_hex(memory[word * WORD_BITS : (word + 1) * WORD_BITS]) + "\n")
    with open(os.path.join(args.out, "searches.txt"), "w") as out:
        for case in cases:
            fields = ["ch", "gen", "first", "base", "len", "magnitude", "window", "lock", "hypothesis", "best", "second"]
            out.write(" ".join(str(case[field]) for field in fields) + "\n")
    with open(os.path.join(args.out, "windows.hex"), "w") as out:
        for case in cases:
            out.write(word_hex(case["signs"]) + "\n")

    locks = sum(case["lock"] for case in cases)
    print(f"search_ref: {len(cases)} cases, {locks} locking, mode {args.mode}")


if __name__ == "__main__":
    main()

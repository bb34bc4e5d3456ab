#!/usr/bin/env python3
"""Monte Carlo figures of the windowed secondary-code search on prompt signs drawn at the dump
level."""

import argparse
import dataclasses
import math
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT))

from dv.model import sync as model_sync  # noqa: E402

TOL_SIGNED = model_sync.TOL_SIGNED_RESET
TOL_MAGNITUDE = model_sync.TOL_MAGNITUDE_RESET
WIN_MAX = 256
WIN_UNIT = 16

# codes are redrawn until no other cyclic shift agrees on more than this share
CODE_AGREEMENT = 0.6

LOCK_SHARE = 0.99
CONFIDENCE = 0.95

# noise windows of each group that the model's search also scores
MODEL_NOISE_WINDOWS = 1000

# the window is the shortest whose noise false-lock bound stays below this, per window
FALSE_LOCK_DESIGN = 1e-7


@dataclasses.dataclass
class Group:
    name: str
    length: int
    signed: bool
    cn0_dbhz: float
    epoch_s: float
    data: str = "none"
    trials: int = 1000
    noise_windows: int = 100000
    window: int = 0


GROUPS = (
    Group("pilot K=25", 25, True, 30.0, 1e-3),
    Group("pilot K=20", 20, True, 30.0, 1e-3),
    Group("pilot K=100", 100, True, 30.0, 1e-3),
    Group("pilot K=1800", 1800, True, 35.0, 10e-3),
    Group("data K=10", 10, False, 30.0, 1e-3, data="period"),
    Group("data K=20", 20, False, 30.0, 1e-3, data="period"),
    Group("Costas pilot K=100", 100, False, 30.0, 1e-3, data="window"),
)


def sign_error(cn0_dbhz, epoch_s):
    """Sign error of a coherent prompt, Q(sqrt(2 C/N0 T))."""
    return 0.5 * math.erfc(math.sqrt(10.0 ** (cn0_dbhz / 10.0) * epoch_s))


def threshold(window, tolerance):
    return window - ((window * tolerance) >> 8)


def noise_bound(length, signed, window, tolerance):
    """Union bound of a noise window's lock: K times the chance that one hypothesis reaches T."""
    count = window if signed else window - 1
    level = threshold(window, tolerance)
    tail = sum(math.comb(count, k) for k in range(level, count + 1)) / 2.0 ** count
    return length * tail


def user_window(length, signed, tolerance):
    for window in range(WIN_UNIT, WIN_MAX + 1, WIN_UNIT):
        if noise_bound(length, signed, window, tolerance) <= FALSE_LOCK_DESIGN:
            return window
    return WIN_MAX


def shift_agreement(bits):
    """Largest number of positions in which the sequence agrees with another of its cyclic
    shifts."""
    length = bits.size
    signs = 1.0 - 2.0 * bits
    spectrum = np.fft.rfft(signs)
    correlation = np.rint(np.fft.irfft(np.abs(spectrum) ** 2, length)).astype(np.int64)
    return int((length + correlation[1:].max()) // 2)


def draw_code(generator, length):
    bound = math.floor(CODE_AGREEMENT * length)
    while True:
        code = generator.integers(0, 2, length, dtype=np.uint8)
        changes = code ^ np.roll(code, 1)
        if shift_agreement(code) <= bound and shift_agreement(changes) <= bound:
            return code


def correlate(sequence, start, reference):
    """score[n, h] = sum over m of sequence[n, m] * reference[n, (start[n] + m + h) mod K] for
    +1/-1 sequences, by folding the sequence onto one period and a circular correlation."""
    count, span = sequence.shape
    length = reference.shape[1]
    periods = -(-span // length)
    folded = np.zeros((count, periods * length))
    folded[:, :span] = sequence
    folded = folded.reshape(count, periods, length).sum(axis=1)
    circular = np.fft.irfft(np.conj(np.fft.rfft(folded, axis=1)) * np.fft.rfft(reference, axis=1),
                            length, axis=1)
    circular = np.rint(circular).astype(np.int64)
    lag = (start[:, None] + np.arange(length)[None, :]) % length
    return np.take_along_axis(circular, lag, axis=1)


def vector_search(windows, codes, first, signed, tolerance):
    """The engine's scores of each window (n, W) of sign bits against its code (n, K), the
    window's first set at index `first`. Returns locked, h*, best and second score."""
    count, window = windows.shape
    length = codes.shape[1]
    wiped = codes[np.arange(count)[:, None], (first[:, None] + np.arange(window)[None, :]) % length]
    received = windows ^ wiped
    if signed:
        agree = (window + correlate(1 - 2 * received.astype(np.int64), first,
                                    1.0 - 2.0 * codes)) // 2
    else:
        changes = received[:, 1:] ^ received[:, :-1]
        chip_changes = codes ^ np.roll(codes, 1, axis=1)
        agree = (window - 1 + correlate(1 - 2 * changes.astype(np.int64), first + 1,
                                        1.0 - 2.0 * chip_changes)) // 2
    best_hypothesis = np.argmax(agree, axis=1)
    best = agree[np.arange(count), best_hypothesis]
    others = agree.copy()
    others[np.arange(count), best_hypothesis] = -1
    second = others.max(axis=1)
    level = threshold(window, tolerance)
    return (best >= level) & (second < level), best_hypothesis, best, second


def model_search(windows, codes, first, signed, tolerance):
    """The model's search of each window, one at a time."""
    outcome = [model_sync.search(codes[row], windows[row], int(first[row]), signed, tolerance)
               for row in range(windows.shape[0])]
    return tuple(np.array([entry[part] for entry in outcome]) for part in range(4))


def checked_search(windows, codes, first, signed, tolerance):
    """The model's outcome of each window, with the vector scores required to agree."""
    model = model_search(windows, codes, first, signed, tolerance)
    vector = vector_search(windows, codes, first, signed, tolerance)
    if any(not np.array_equal(np.asarray(left, dtype=np.int64), np.asarray(right, dtype=np.int64))
           for left, right in zip(model, vector)):
        raise SystemExit("sync_search: the vector scores differ from the model's search")
    return model


def prompt_signs(generator, group, codes, start, error):
    """Sign bits of the received prompt (1 negative) for epochs start + i, the true secondary
    index of epoch n being n mod K."""
    count = codes.shape[0]
    length = group.length
    epochs = start[:, None] + np.arange(2 * group.window)[None, :]
    rows = np.arange(count)[:, None]
    received = codes[rows, epochs % length]
    if group.data == "period":
        periods = epochs // length
        bits = generator.integers(0, 2, (count, periods.max() + 1), dtype=np.uint8)
        received = received ^ bits[rows, periods - periods.min(axis=1, keepdims=True)]
    received = received ^ (generator.random(received.shape) < error)
    return received.astype(np.uint8)


def lock_trials(generator, group, tolerance):
    """Trials of two consecutive windows from a random lane index against a random true
    phase. Returns the trials locked right within two windows, those locked right in the
    first, and those locked wrong."""
    count = group.trials
    length = group.length
    window = group.window
    codes = np.stack([draw_code(generator, length) for _ in range(count)])
    first = generator.integers(0, length, count)
    truth = generator.integers(0, length, count)
    start = first + truth + length * generator.integers(0, 64, count)
    received = prompt_signs(generator, group, codes, start, sign_error(group.cn0_dbhz,
                                                                       group.epoch_s))
    right = np.zeros(count, dtype=bool)
    wrong = np.zeros(count, dtype=bool)
    first_window = 0
    open_trials = np.ones(count, dtype=bool)
    rows = np.arange(count)[:, None]
    for pass_index in range(2):
        span = slice(pass_index * window, (pass_index + 1) * window)
        lane = (first + pass_index * window) % length
        signs = received[:, span]
        if group.data == "window":
            signs = signs ^ generator.integers(0, 2, (count, 1), dtype=np.uint8)
        bits = signs ^ codes[rows, (lane[:, None] + np.arange(window)[None, :]) % length]
        locked, hypothesis, _, _ = checked_search(bits, codes, lane, group.signed, tolerance)
        locked = locked.astype(bool) & open_trials
        right |= locked & (hypothesis == truth)
        wrong |= locked & (hypothesis != truth)
        open_trials &= ~locked
        if pass_index == 0:
            first_window = int(right.sum())
    return int(right.sum()), first_window, int(wrong.sum())


def noise_windows(generator, group, tolerance, batch=4000):
    """Windows of random signs; returns the windows that lock. The first batch is also run
    through the model's search, one window at a time."""
    locks = 0
    done = 0
    codes = np.stack([draw_code(generator, group.length) for _ in range(256)])
    while done < group.noise_windows:
        count = min(batch, group.noise_windows - done)
        pick = generator.integers(0, codes.shape[0], count)
        first = generator.integers(0, group.length, count)
        bits = generator.integers(0, 2, (count, group.window), dtype=np.uint8)
        if done == 0:
            checked = slice(0, min(count, MODEL_NOISE_WINDOWS))
            checked_search(bits[checked], codes[pick][checked], first[checked], group.signed,
                           tolerance)
        locked, _, _, _ = vector_search(bits, codes[pick], first, group.signed, tolerance)
        locks += int(locked.sum())
        done += count
    return locks


def upper_bound(events, trials):
    """One-sided upper confidence bound of a probability with no event in `trials`."""
    if events:
        return float("nan")
    return 1.0 - (1.0 - CONFIDENCE) ** (1.0 / trials)


def run_group(group, tolerance, seed):
    generator = np.random.default_rng(seed)
    right, first_window, wrong = lock_trials(generator, group, tolerance)
    false_locks = noise_windows(generator, group, tolerance)
    return right, first_window, wrong, false_locks


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--only", help="groups whose name contains this text")
    parser.add_argument("--tolerance", type=int, help="tolerance of every group instead of the "
                        "reset value of its kind")
    args = parser.parse_args(argv)

    start = time.time()
    failed = False
    for index, group in enumerate(GROUPS):
        if args.only and args.only not in group.name:
            continue
        reset = TOL_SIGNED if group.signed else TOL_MAGNITUDE
        tolerance = reset if args.tolerance is None else args.tolerance
        window = group.window or user_window(group.length, group.signed, tolerance)
        group = dataclasses.replace(group, window=window)
        right, first_window, wrong, false_locks = run_group(group, tolerance,
                                                            args.seed + 101 * index)
        passed = right >= LOCK_SHARE * group.trials and false_locks == 0
        failed |= not passed
        setting = "%s, %s, %.0f dB-Hz, %d ms, W=%d, tol=%d%s, T=%d" % (
            group.name, "signed" if group.signed else "magnitude", group.cn0_dbhz,
            round(group.epoch_s * 1e3), window, tolerance,
            " (reset)" if tolerance == reset else "", threshold(window, tolerance))
        print("sync_search: %s: locked right within two windows %d of %d (%d in the first, "
              "%d wrong, sign error %.2e) %s"
              % (setting, right, group.trials, first_window, wrong,
                 sign_error(group.cn0_dbhz, group.epoch_s),
                 "pass" if right >= LOCK_SHARE * group.trials else "FAIL"))
        print("sync_search: %s: false locks on noise %d of %d windows (below %.1e a window at "
              "95%% confidence, union bound %.0e) %s"
              % (setting, false_locks, group.noise_windows,
                 upper_bound(false_locks, group.noise_windows),
                 noise_bound(group.length, group.signed, window, tolerance),
                 "pass" if false_locks == 0 else "FAIL"))
    print("sync_search: %.0f s" % (time.time() - start))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

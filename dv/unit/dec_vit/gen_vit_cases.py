#!/usr/bin/env python3
"""Viterbi engine jobs for tb_dec_vit: block codewords and continuous windows, with the bits, cost
and saved metrics that the decoder model gives for each."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import dec as model  # noqa: E402

BUF_SYMBOLS = 2048
K_MAX = 506
W_MAX = 448
GALILEO_SIZES = (114, 238)


def random_code(rng):
    """Polynomials and inversions: the standard pair a quarter of the time, else random."""
    if rng.random() < 0.25:
        g0, g1 = model.G0_171, model.G1_133
    else:
        g0, g1 = (int(value) for value in rng.integers(1, 128, size=2))
    inv0, inv1 = (int(value) for value in rng.integers(0, 2, size=2))
    return g0, g1, inv0, inv1


def channel(rng, symbols, noise):
    """Soft values of code symbols: amplitude 3 and Gaussian noise, or pure noise when noise is
    None. A soft value is never 0."""
    symbols = np.asarray(symbols)
    if noise is None:
        soft = rng.integers(-7, 8, size=len(symbols))
    else:
        soft = np.rint(3.0 * (1 - 2 * symbols) + noise * rng.standard_normal(len(symbols)))
        soft = np.clip(soft, -7, 7).astype(np.int64)
    zero = soft == 0
    soft[zero] = rng.choice([-1, 1], size=int(zero.sum()))
    return [int(value) for value in soft]


def random_noise(rng):
    pick = rng.random()
    if pick < 0.1:
        return None
    if pick < 0.3:
        return 0.0
    return float(rng.uniform(0.5, 4.0))


def block_job(rng, k, code=None, q=None):
    # the Galileo sizes also run with the standard pair and the second output inverted
    if code is not None:
        g0, g1, inv0, inv1 = code
    elif k in GALILEO_SIZES and rng.random() < 0.5:
        g0, g1, inv0, inv1 = model.G0_171, model.G1_133, 0, 1
    else:
        g0, g1, inv0, inv1 = random_code(rng)
    if q is None:
        bits = [int(value) for value in rng.integers(0, 2, size=k)]
        q = channel(rng, model.conv_encode(bits, g0, g1, inv0, inv1), random_noise(rng))
    decoded, cost = model.viterbi_block(q, k, g0, g1, inv0, inv1)
    return {
        "continuous": 0,
        "zero": 0,
        "code": (g0, g1, inv0, inv1),
        "steps": k + model.VIT_TAIL,
        "bits": k,
        "base": int(rng.integers(BUF_SYMBOLS)),
        "cost": cost,
        "q": q,
        "metrics_in": [0] * model.VIT_STATES,
        "metrics_out": [0] * model.VIT_STATES,
        "decoded": decoded,
    }


def window_jobs(rng, width, windows):
    """Windows of one long stream, each from the saved metrics of the one before, with a restart
    from zero metrics now and then as after a slip."""
    g0, g1, inv0, inv1 = random_code(rng)
    depth = model.VIT_DEPTH
    phase = int(rng.integers(2))
    length = width * windows + depth + 1
    bits = [int(value) for value in rng.integers(0, 2, size=length)]
    stream = channel(rng, model.conv_encode(bits, g0, g1, inv0, inv1, tail=False),
                     random_noise(rng))
    jobs = []
    saved = None
    for index in range(windows):
        first = 2 * width * index + phase
        q = stream[first:first + 2 * (width + depth)]
        zero = saved is None or rng.random() < 0.1
        start = None if zero else saved
        decoded, cost, saved = model.viterbi_window(q, width, depth, g0, g1, inv0, inv1, start)
        jobs.append({
            "continuous": 1,
            "zero": int(zero),
            "code": (g0, g1, inv0, inv1),
            "steps": width + depth,
            "bits": width,
            "base": int(rng.integers(BUF_SYMBOLS)),
            "cost": cost,
            "q": q,
            "metrics_in": [0] * model.VIT_STATES if zero else list(start),
            "metrics_out": saved,
            "decoded": decoded,
        })
    return jobs


def block_sizes(rng, count):
    sizes = [int(value) for value in rng.integers(1, K_MAX + 1, size=count)]
    fixed = [1, 2, K_MAX] + list(GALILEO_SIZES) * 3
    return (fixed + sizes)[:max(count, len(fixed))]


def write_jobs(path, jobs):
    with open(path, "w") as out:
        out.write(f"{len(jobs)}\n")
        for job in jobs:
            g0, g1, inv0, inv1 = job["code"]
            out.write(f"job {job['continuous']} {job['zero']} {g0} {g1} {inv0} {inv1} "
                      f"{job['steps']} {job['bits']} {job['base']} {job['cost']}\n")
            for key in ("q", "metrics_in", "metrics_out", "decoded"):
                out.write(" ".join(str(value) for value in job[key]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=("block", "window", "mixed"), required=True)
    parser.add_argument("--count", type=int, default=100,
                        help="block codewords, or windows in all streams")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)

    jobs = []
    blocks = arguments.count if arguments.mode == "block" else arguments.count // 2
    if arguments.mode != "window":
        jobs += [block_job(rng, k) for k in block_sizes(rng, blocks)]

    # the largest metrics: outputs that never change and every symbol against them, so that
    # every branch costs 14 and every decision is a tie
    if arguments.mode == "block":
        steps = K_MAX + model.VIT_TAIL
        jobs.append(block_job(rng, K_MAX, (0, 0, 0, 0), [-7] * (2 * steps)))
        jobs.append(block_job(rng, K_MAX, (0, 0, 1, 1), [7] * (2 * steps)))

    streams = []
    remaining = arguments.count - len(jobs) if arguments.mode != "block" else 0
    while remaining > 0:
        width = int(rng.choice([1, W_MAX, int(rng.integers(1, W_MAX + 1))], p=[0.05, 0.1, 0.85]))
        windows = min(remaining, int(rng.integers(2, 9)))
        streams.append(window_jobs(rng, width, windows))
        remaining -= windows

    # streams interleave with the blocks, each stream's windows in order
    order = [("block", index) for index in range(len(jobs))]
    order += [("stream", index) for index, stream in enumerate(streams) for _ in stream]
    rng.shuffle(order)
    cursor = [0] * len(streams)
    merged = []
    for kind, index in order:
        if kind == "block":
            merged.append(jobs[index])
        else:
            merged.append(streams[index][cursor[index]])
            cursor[index] += 1

    os.makedirs(arguments.out, exist_ok=True)
    write_jobs(os.path.join(arguments.out, "jobs.txt"), merged)
    print(f"{len(merged)} jobs, {len(streams)} streams")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Decoding figures of the fixed-point decoders against double-precision decoders of the same
algorithms, on BPSK in white Gaussian noise."""

import argparse
import itertools
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT))

from dv.model import dec  # noqa: E402
from dv.model import gf64  # noqa: E402

AMPLITUDE = 1 << 16
VALUE_MAX = (1 << 23) - 1
WARMUP = 64
GAP_LIMIT_DB = 0.5
CONV_BITS = 500
LDPC_ITERATIONS = 20
LDPC_FACTOR = 0.75

GF_ITERATIONS = 20
GF_CODES = {"gf200": (200, 100), "gf88": (88, 44), "gf96": (96, 48)}

# interpolation needs this many errors at both points around the target
BRACKET_ERRORS = 10
DECODERS = ("fixed", "double")


def link_and_llr(symbols, es_n0_db, rng):
    """24-bit link values with a warm-up lead for the running mean, and the exact LLRs."""
    rows = symbols.shape[0]
    sigma = AMPLITUDE / math.sqrt(2 * 10 ** (es_n0_db / 10))
    lead = rng.integers(0, 2, (rows, WARMUP))
    sent = 1.0 - 2.0 * np.concatenate([lead, symbols], axis=1)
    received = AMPLITUDE * sent + rng.normal(0, sigma, sent.shape)
    values = np.clip(np.round(received), -VALUE_MAX, VALUE_MAX).astype(np.int64)
    soft = dec.scale_batch(values)[:, WARMUP:]
    llr = 2 * received[:, WARMUP:] * AMPLITUDE / sigma ** 2
    return soft, llr


class Conv:
    name = "convolutional K = 7, k = 500, BER"
    target = 1e-4
    start_db = 2.5
    batch = 1000
    # bit errors come in bursts of several bits, so a point counts more of them
    min_errors = 500
    cap_errors = 1000

    def __init__(self, rng):
        self.rate = CONV_BITS / (2 * (CONV_BITS + dec.VIT_TAIL))
        self.code = (dec.G0_171, dec.G1_133, 0, 1)
        self.outputs = np.array(dec.branch_outputs(*self.code))

    def trial(self, eb_n0_db, rng, decoders):
        bits = rng.integers(0, 2, (self.batch, CONV_BITS))
        tailed = np.concatenate([bits, np.zeros((self.batch, dec.VIT_TAIL), dtype=bits.dtype)],
                                axis=1)
        symbols = self.encode(tailed)
        es_n0_db = eb_n0_db + 10 * math.log10(self.rate)
        inputs = dict(zip(DECODERS, link_and_llr(symbols, es_n0_db, rng)))
        errors = {}
        for name in decoders:
            decoded, _ = dec.viterbi_batch(inputs[name], CONV_BITS, *self.code)
            errors[name] = int((decoded != bits).sum())
        return errors, self.batch * CONV_BITS

    def encode(self, bits):
        state = np.zeros(bits.shape[0], dtype=np.int64)
        symbols = np.empty((bits.shape[0], 2 * bits.shape[1]), dtype=np.int8)
        for step in range(bits.shape[1]):
            register = 64 * bits[:, step] + state
            symbols[:, 2 * step:2 * step + 2] = self.outputs[register]
            state = register >> 1
        return symbols


class Ldpc:
    target = 1e-2
    start_db = 1.0
    batch = 2000
    min_errors = 100
    cap_errors = 200

    def __init__(self, n, m, rng):
        self.n, self.m = n, m
        self.name = f"LDPC ({n}, {n - m}), {LDPC_ITERATIONS} iterations, FER"
        self.rows = dec.ldpc_make_code(n, m, rng)
        self.order = dec.ldpc_encode_order(self.rows, n, m)
        self.rate = (n - m) / n

    def trial(self, eb_n0_db, rng, decoders):
        k = self.n - self.m
        info = rng.integers(0, 2, (self.batch, k)).astype(np.int8)
        codewords = dec.ldpc_encode_batch(info, self.rows, self.n, self.m, self.order)
        es_n0_db = eb_n0_db + 10 * math.log10(self.rate)
        inputs = dict(zip(DECODERS, link_and_llr(codewords, es_n0_db, rng)))
        errors = {}
        for name in decoders:
            decoded, _, _ = dec.ldpc_decode_batch(inputs[name], self.rows, self.n, self.m,
                                                  LDPC_ITERATIONS, fixed=name == "fixed",
                                                  factor=LDPC_FACTOR)
            errors[name] = int((decoded[:, :k] != info).any(axis=1).sum())
        return errors, self.batch


class Gf64:
    """GF(64) codes, decoded in batches by a pool of worker processes. A batch's noise comes
    from its own generator, so the figures do not depend on the order in which the workers
    return."""

    target = 1e-2
    batch = 250
    min_errors = 100
    cap_frames = 6000
    long_cap_frames = 40000
    start_db = {"gf200": 1.5, "gf88": 1.75, "gf96": 1.75}

    def __init__(self, key, seed):
        self.key = key
        self.n, self.m = GF_CODES[key]
        self.code_seed = [seed, 100 + list(GF_CODES).index(key)]
        self.name = f"GF(64) LDPC ({self.n}, {self.n - self.m}), {GF_ITERATIONS} iterations, FER"


CODE_CACHE = {}


def gf64_trial(n, m, code_seed, batch_seed, eb_n0_db, frames, decoders):
    """Frame errors of each decoder on one batch of random codewords."""
    key = (n, m, tuple(code_seed))
    if key not in CODE_CACHE:
        CODE_CACHE[key] = gf64.make_code(n, m, code_seed)
    code = CODE_CACHE[key]
    rng = np.random.default_rng(batch_seed)
    info = rng.integers(0, gf64.GF_SIZE, (frames, code.k))
    bits = gf64.symbols_to_bits_batch(gf64.encode_batch(code, info))
    es_n0_db = eb_n0_db + 10 * math.log10(code.k / code.n)
    inputs = dict(zip(DECODERS, link_and_llr(bits, es_n0_db, rng)))
    errors = {}
    for name in decoders:
        decode = gf64.decode_fixed_batch if name == "fixed" else gf64.decode_double_batch
        decisions, _, _ = decode(code, inputs[name], GF_ITERATIONS)
        errors[name] = int((decisions[:, :code.k] != info).any(axis=1).sum())
    return errors


class Sweep:
    """Points of one GF(64) case from its start, each decoder up to its first point below the
    target. A point takes its batches in order up to the first at which every decoder still
    measured has its errors or the frame cap is reached, and later batches are dropped. A
    decoder below the target with too few errors to interpolate extends the point to a
    longer cap."""

    def __init__(self, case, seed, step_db, stop_db):
        self.case, self.seed, self.step_db, self.stop_db = case, seed, step_db, stop_db
        self.points = {name: [] for name in DECODERS}
        self.running = list(DECODERS)
        self.index = 0
        self.eb_n0_db = case.start_db[case.key]
        self.last_rate = None
        self.start_point()

    def start_point(self):
        self.results = {}
        self.submitted = 0
        self.started = time.monotonic()

    @property
    def done(self):
        return not self.running or self.eb_n0_db > self.stop_db

    def wanted(self):
        """Batches worth having in flight for the current point."""
        errors, frames = self.counted(stop=False)
        if self.complete(errors, frames):
            return 0
        extended = frames >= self.case.cap_frames
        if extended:
            goal, limit = BRACKET_ERRORS, self.case.long_cap_frames
            fewest = min(errors[name] for name in self.short(errors, frames))
        else:
            goal, limit = self.case.min_errors, self.case.cap_frames
            fewest = min(errors.values())
        rate = max(fewest, 1) / frames if frames else self.last_rate
        if not rate:
            return 1
        needed = min(limit - frames, (goal - fewest) / rate)
        return max(1, math.ceil(needed / self.case.batch))

    def short(self, errors, frames):
        """Decoders below the target with too few errors to interpolate."""
        return [name for name in self.running
                if errors[name] < BRACKET_ERRORS and errors[name] / frames < self.case.target]

    def complete(self, errors, frames):
        if min(errors.values()) >= self.case.min_errors:
            return True
        if frames < self.case.cap_frames:
            return False
        return frames >= self.case.long_cap_frames or not self.short(errors, frames)

    def counted(self, stop=True):
        """Errors of each running decoder and the frames over the batches returned in order,
        up to the first batch that completes the point when `stop`."""
        errors = dict.fromkeys(self.running, 0)
        frames = 0
        for index in range(self.submitted):
            if index not in self.results:
                break
            for name in self.running:
                errors[name] += self.results[index][name]
            frames += self.case.batch
            if stop and self.complete(errors, frames):
                break
        return errors, frames

    def next_task(self):
        seed = [self.seed, 100 + list(GF_CODES).index(self.case.key), self.index,
                self.submitted]
        task = (self.case.n, self.case.m, self.case.code_seed, seed, self.eb_n0_db,
                self.case.batch, tuple(self.running))
        self.submitted += 1
        return self.submitted - 1, task

    def finished_point(self):
        """Errors of each running decoder and the frames when the point is complete."""
        errors, frames = self.counted()
        return (errors, frames) if frames and self.complete(errors, frames) else None

    def advance(self, errors, frames):
        line = []
        for name in self.running:
            self.points[name].append((self.eb_n0_db, errors[name], frames))
            line.append(f"{name} {errors[name]:5d} errors, rate {errors[name] / frames:9.2e}")
        print(f"  {self.case.key:6s} {self.eb_n0_db:5.2f} dB  {frames:6d} frames  "
              + "  ".join(line) + f"  ({time.monotonic() - self.started:.0f} s)", flush=True)
        self.last_rate = min(errors.values()) / frames
        self.running = [name for name in self.running if errors[name] / frames >= self.case.target]
        self.index += 1
        self.eb_n0_db = round(self.eb_n0_db + self.step_db, 3)
        self.start_point()

    def crossings(self):
        return [crossing(self.points[name], self.case.target) for name in DECODERS]


def run_gf64(keys, seed, step_db, stop_db, workers):
    """Every GF(64) case at once, batches spread over the workers."""
    sweeps = [Sweep(Gf64(key, seed), seed, step_db, stop_db) for key in keys]
    for sweep in sweeps:
        print(f"{sweep.case.name} target {sweep.case.target:g}, {sweep.case.batch} frames a "
              f"batch, a point stops at {sweep.case.min_errors} errors or "
              f"{sweep.case.cap_frames} frames, below the target at {BRACKET_ERRORS} errors or "
              f"{sweep.case.long_cap_frames} frames", flush=True)
    pending = {}
    keys = itertools.count()
    with multiprocessing.Pool(workers) as pool:
        while True:
            # keep every worker busy with the sweeps that have the least in flight
            def in_flight(sweep):
                return sum(1 for owner, (point, _), _ in pending.values()
                           if owner is sweep and point == sweep.index)

            while len(pending) < workers + 1:
                ready = [sweep for sweep in sweeps
                         if not sweep.done and in_flight(sweep) < sweep.wanted()]
                if not ready:
                    break
                sweep = min(ready, key=in_flight)
                index, task = sweep.next_task()
                pending[next(keys)] = (sweep, (sweep.index, index),
                                       pool.apply_async(gf64_trial, task))
            if not pending:
                break

            # collect what has returned
            time.sleep(0.05)
            for key, (sweep, (point, index), result) in list(pending.items()):
                if not result.ready():
                    continue
                del pending[key]
                if point != sweep.index:
                    continue
                sweep.results[index] = result.get()
                finished = sweep.finished_point()
                if finished:
                    sweep.advance(*finished)
    return [(sweep.case.name, sweep.case.target) + tuple(sweep.crossings()) for sweep in sweeps]


def measure_point(case, eb_n0_db, rng, cap, decoders):
    errors = dict.fromkeys(decoders, 0)
    units = 0
    while units < cap and min(errors.values()) < case.min_errors:
        found, count = case.trial(eb_n0_db, rng, decoders)
        for name in decoders:
            errors[name] += found[name]
        units += count
    return errors, units


def crossing(points, target):
    """Eb/N0 where the rate falls through the target, from the bracketing points."""
    for (low_db, low_errors, low_units), (high_db, high_errors, high_units) in zip(points,
                                                                                    points[1:]):
        low_rate = low_errors / low_units
        high_rate = high_errors / high_units
        if low_rate >= target > high_rate:
            if min(low_errors, high_errors) < BRACKET_ERRORS:
                return None
            slope = (math.log10(high_rate) - math.log10(low_rate)) / (high_db - low_db)
            return low_db + (math.log10(target) - math.log10(low_rate)) / slope
    return None


def run_case(case, rng, step_db, stop_db):
    """Each decoder is measured up to its first point below the target."""
    cap = int(math.ceil(case.cap_errors / case.target))
    print(f"{case.name} target {case.target:g}, a point stops at {case.min_errors} errors "
          f"or {cap} units", flush=True)
    points = {name: [] for name in DECODERS}
    running = list(DECODERS)
    eb_n0_db = case.start_db
    while running and eb_n0_db <= stop_db:
        started = time.monotonic()
        errors, units = measure_point(case, eb_n0_db, rng, cap, running)
        line = []
        for name in running:
            points[name].append((eb_n0_db, errors[name], units))
            line.append(f"{name} {errors[name]:6d} errors, rate {errors[name] / units:9.2e}")
        print(f"  {eb_n0_db:5.2f} dB  {units:9d} units  " + "  ".join(line)
              + f"  ({time.monotonic() - started:.0f} s)", flush=True)
        running = [name for name in running if errors[name] / units >= case.target]
        eb_n0_db = round(eb_n0_db + step_db, 3)
    return [crossing(points[name], case.target) for name in DECODERS]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--step", type=float, default=0.25, help="Eb/N0 step in dB")
    parser.add_argument("--stop", type=float, default=8.0, help="highest Eb/N0 tried in dB")
    parser.add_argument("--only", choices=("conv", "ldpc1200", "ldpc548") + tuple(GF_CODES),
                        action="append")
    parser.add_argument("--workers", type=int, default=3,
                        help="worker processes of the GF(64) cases")
    arguments = parser.parse_args()

    cases = {"conv": lambda rng: Conv(rng), "ldpc1200": lambda rng: Ldpc(1200, 600, rng),
             "ldpc548": lambda rng: Ldpc(548, 274, rng)}
    chosen = arguments.only or list(cases) + list(GF_CODES)
    print(f"seed {arguments.seed}, step {arguments.step} dB, scaling warm-up {WARMUP} symbols, "
          f"interpolation needs {BRACKET_ERRORS} errors at both points around the target",
          flush=True)

    results = []
    for name in [name for name in chosen if name in cases]:
        # each case has its own generator, so a case gives the same figures run alone
        rng = np.random.default_rng([arguments.seed, list(cases).index(name)])
        case = cases[name](rng)
        fixed, double = run_case(case, rng, arguments.step, arguments.stop)
        results.append((case.name, case.target, fixed, double))
    gf_keys = [name for name in GF_CODES if name in chosen]
    if gf_keys:
        results += run_gf64(gf_keys, arguments.seed, arguments.step, arguments.stop,
                            arguments.workers)

    print()
    print(f"{'case':<54} {'target':>7} {'fixed dB':>9} {'double dB':>10} {'gap dB':>7}")
    failed = False
    for name, target, fixed, double in results:
        if fixed is None or double is None:
            failed = True
            print(f"{name:<54} {target:7g} {'-':>9} {'-':>10} {'-':>7}  FAIL, not measured")
            continue
        gap = fixed - double
        verdict = "PASS" if gap <= GAP_LIMIT_DB else f"FAIL, above {GAP_LIMIT_DB} dB"
        failed |= gap > GAP_LIMIT_DB
        print(f"{name:<54} {target:7g} {fixed:9.2f} {double:10.2f} {gap:7.2f}  {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Bit-exact cases for the acquisition engine's unit testbench, from the reference model.

Transform cases write fft_in.hex, fft_out.hex, fft_ctl.hex and fft_tol.hex (all zero, so the
outputs compare exactly). Search cases write regs.txt, ring_words.hex, code_bits.hex,
snapshot.hex, powers.hex, record.hex and record_mask.hex.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import acq, signals  # noqa: E402
from dv.model.stimulus import HexWriter, ring_words  # noqa: E402

FULL = (1 << acq.FFT_STAGES) - 1


def word(real, imag):
    return "%08x" % (((int(imag) & 0xFFFF) << 16) | (int(real) & 0xFFFF))


def transform_cases(rng):
    """(real, imag, mask, inverse) of every transform, in order."""
    cases = []
    zero = np.zeros(acq.FFT_POINTS, dtype=np.int64)
    signs = 1 - 2 * rng.integers(0, 2, acq.FFT_POINTS)
    half = (np.arange(acq.FFT_POINTS) < acq.WINDOW).astype(np.int64)

    # +-1 real input unscaled, and a replica frame at its level with every stage scaled
    cases.append((signs * half, zero, 0, False))
    cases.append((acq.REPLICA_LEVEL * signs * half, zero, FULL, False))

    # full-scale random with every stage scaled, forward and inverse
    for inverse in (False, True):
        cases.append((rng.integers(-32768, 32768, acq.FFT_POINTS),
                      rng.integers(-32768, 32768, acq.FFT_POINTS), FULL, inverse))

    # signal-frame levels with part of the stages scaled, and an inverse of a product sum
    cases.append((rng.integers(-930, 931, acq.FFT_POINTS), rng.integers(-930, 931, acq.FFT_POINTS),
                  0x1F, False))
    cases.append((rng.integers(-3000, 3001, acq.FFT_POINTS),
                  rng.integers(-3000, 3001, acq.FFT_POINTS), 0x1FF0, True))

    # a tone between bins, and impulses at the first, a late and the last position
    n = np.arange(acq.FFT_POINTS)
    tone = 900.0 * np.exp(2j * np.pi * 37.3 * n / acq.FFT_POINTS)
    cases.append((np.round(tone.real).astype(np.int64), np.round(tone.imag).astype(np.int64),
                  0x0FFF, False))
    for position, inverse in ((0, False), (5001, True), (8191, False)):
        real = zero.copy()
        imag = zero.copy()
        real[position], imag[position] = 3000, -2000
        cases.append((real, imag, 0, inverse))

    # saturation: a constant that overflows in the first stages, and random input unscaled
    cases.append((np.full(acq.FFT_POINTS, 32767), np.full(acq.FFT_POINTS, -32768), 0, False))
    cases.append((rng.integers(-20000, 20001, acq.FFT_POINTS),
                  rng.integers(-20000, 20001, acq.FFT_POINTS), 0x0003, True))
    return cases


def write_transforms(directory, banner, seed):
    rng = np.random.default_rng(seed)
    writer = HexWriter(directory, banner)
    inputs, outputs, controls = [], [], []
    cases = transform_cases(rng)
    for real, imag, mask, inverse in cases:
        out_r, out_i = acq.fft(real, imag, mask, inverse)
        inputs += [word(r, i) for r, i in zip(real, imag)]
        outputs += [word(r, i) for r, i in zip(out_r, out_i)]
        controls.append("%04x" % ((int(inverse) << 13) | mask))
    writer.write("fft_in.hex", inputs)
    writer.write("fft_out.hex", outputs)
    writer.write("fft_ctl.hex", ["%04x" % len(cases)] + controls)
    writer.write("fft_tol.hex", ["0000"] * len(cases))
    return len(cases)


def search_cases():
    """name: (scenario at a start sample, signal index, settings changed from the scenario,
    first ring word)."""
    return {
        # L1 at 4.092 Msps: one window and one segment, three bins, IF mixed out
        "l1_small": (acq.scenario_l1, 0, dict(decimation=10), 0x80),
        # C/A length near one period, two windows, two blocks summed non-coherently
        "ca_period_end": (acq.scenario_ca_edges, 2, dict(blocks=2, bins=1), 0x300),
        # R1: secondary epoch half a period in, two periods folded, two hypotheses
        "secondary": (acq.scenario_secondary, 0, dict(bins=1), 0x40),
        # a 10,230-chip E5 code at 4/3 samples a chip across the first window edge, four
        # windows
        "e5_window": (lambda start: acq.scenario_e5(start=start, decimation=6), 0, dict(bins=1),
                      0x1000),
        # BOC(1,1) replica
        "boc": (acq.scenario_l1, 0, dict(decimation=10, bins=1, sym=2), 0x20),
        # saturating products, sums and cell powers
        "saturate": (acq.scenario_l1, 0, dict(decimation=10, bins=1, blocks=3, psh=0, mask_d=0,
                                              mask_i=0), 0x60),
    }


def random_case(seed):
    """Random settings, ring samples and code: every register field over a range that keeps
    the search to a few tens of transform pairs, a snapshot at times shorter than the search
    reads, and M above L so that the code rate fits its register."""
    rng = np.random.default_rng(1000 + seed)
    code_len = int(rng.integers(511, 2400))
    cfg = acq.AcqCfg(stream=int(rng.integers(0, 4)), decim=int(rng.integers(1, 17)),
                     shift=int(rng.integers(0, 16)), freq=int(rng.integers(0, 1 << 32)),
                     slot=int(rng.integers(0, 64)), sym=int(rng.choice([1, 1, 2, 3, 4, 12])),
                     ch=int(rng.integers(0, 128)), code_len=code_len,
                     period=int(rng.integers(code_len + 1, 3 * code_len + 1)),
                     folds=int(rng.integers(1, 4)), blocks=int(rng.integers(1, 3)),
                     hyps=int(rng.integers(1, 4)), pattern=int(rng.integers(0, 1 << 63)) << 1
                     | int(rng.integers(0, 2)), bin_first=int(rng.integers(0, 1 << 32)),
                     bin_step=int(rng.integers(0, 1 << 32)), bins=int(rng.integers(1, 3)),
                     mask_d=int(rng.integers(0, 1 << 13)), mask_c=int(rng.integers(0, 1 << 13)),
                     mask_i=int(rng.integers(0, 1 << 13)), psh=int(rng.integers(0, 16)))
    cfg.code_rate = (code_len << 32) // cfg.period
    # shrink the grid until it is at most 24 window-block passes of at most 4 segments
    while cfg.segments() > 4:
        cfg.folds = max(1, cfg.folds - 1)
        if cfg.segments() > 4:
            cfg.period = max(code_len + 1, cfg.period * 3 // 4)
            cfg.code_rate = (code_len << 32) // cfg.period
    while cfg.hyps * cfg.bins * cfg.blocks * cfg.windows() > 24:
        cfg.hyps = max(1, cfg.hyps - 1)
    needed = -(-cfg.needed_samples() // 32)
    cfg.words = int(min(2048, max(1, rng.integers(needed // 2, needed + 8))))
    bits = rng.integers(0, 2, code_len).astype(np.int8)
    ring = 32 * cfg.words * cfg.decim
    codes_i = rng.integers(-8, 8, ring)
    codes_q = rng.integers(-8, 8, ring)
    first_word = int(rng.integers(1, 4096))
    return cfg, bits, codes_i, codes_q, first_word


def limit_case(name):
    """Settings at the limits of the registers, on random samples and code."""
    rng = np.random.default_rng(2000 + len(name))
    if name == "many_hyps":
        # H + K = 65, so z(h + k) reaches bit 63 of the pattern
        cfg = acq.AcqCfg(decim=3, shift=7, code_len=511, period=512, folds=8, hyps=57,
                         pattern=int(rng.integers(0, 1 << 62)) | 1 << 63 | 1 << 62, bins=1,
                         bin_first=0x01000000, mask_d=0x3F, mask_c=0x1FFF, mask_i=0x1FF0, psh=6)
        cfg.words = -(-cfg.needed_samples() // 32)
    else:
        # the longest code, and every word of the sample memory
        cfg = acq.AcqCfg(stream=1, decim=1, shift=4, freq=0x0ABCDEF1, code_len=16383,
                         period=24575, folds=1, hyps=1, bins=1, bin_first=0xFFF00000,
                         mask_d=0x1F, mask_c=0x1FFF, mask_i=0x1FFF, psh=5, words=2048)
    cfg.code_rate = (cfg.code_len << 32) // cfg.period
    bits = rng.integers(0, 2, cfg.code_len).astype(np.int8)
    ring = 32 * cfg.words * cfg.decim
    return cfg, bits, rng.integers(-8, 8, ring), rng.integers(-8, 8, ring), 0x200


LIMIT_CASES = ("many_hyps", "long_code")


def write_search(directory, banner, name, seed=1):
    if name == "random" or name in LIMIT_CASES:
        make = random_case if name == "random" else limit_case
        cfg, bits, codes_i, codes_q, first_word = make(seed if name == "random" else name)
        return write_files(directory, banner, cfg, bits, codes_i, codes_q, 32 * first_word)
    make, index, changes, first_word = search_cases()[name]
    s0 = 32 * first_word
    scenario = make(s0)
    sym = changes.pop("sym", 1)
    for key, value in changes.items():
        setattr(scenario, key, value)
    truth = scenario.truths[index]
    cfg = scenario.cfg(truth, ch=5, slot=3)
    cfg.sym = sym
    ring = 32 * cfg.words * cfg.decim
    codes_i, codes_q = signals.generate(scenario.stream, scenario.signals, s0, ring)
    return write_files(directory, banner, cfg, truth.code_bits, codes_i, codes_q, s0)


def write_files(directory, banner, cfg, code_bits, codes_i, codes_q, s0):
    first_word = s0 // 32
    (snap_i, snap_q), result, (value, mask) = acq.run(cfg, codes_i, codes_q, code_bits, s0)
    writer = HexWriter(directory, banner)
    lines = ["wr %x %x" % (address, data) for address, data in cfg.registers()]
    lines += ["written %x" % s0, "go"]
    writer.write("regs.txt", lines)
    words = ring_words(codes_i, codes_q)
    writer.write("ring_words.hex", ["@%x" % first_word] + ["%064x" % w for w in words])
    writer.write("code_bits.hex", ["%x" % bit for bit in code_bits])
    writer.write("snapshot.hex", ["%02x" % (((q & 15) << 4) | (i & 15))
                                  for i, q in zip(snap_i.tolist(), snap_q.tolist())])
    writer.write("powers.hex", ["%08x" % power for power in result.powers.tolist()])
    writer.write("record.hex", ["%032x" % ((value >> (128 * k)) & ((1 << 128) - 1))
                                for k in range(acq.ACQ_BEATS)])
    writer.write("record_mask.hex", ["%032x" % ((mask >> (128 * k)) & ((1 << 128) - 1))
                                     for k in range(acq.ACQ_BEATS)])
    return cfg, result


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="fft, random or a search case: "
                        + ", ".join(list(search_cases()) + list(LIMIT_CASES)))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1, help="seed of the fft and random cases")
    args = parser.parse_args(argv)
    banner = "generated by dv/unit/acq/gen_acq_cases.py %s" % args.name
    if args.name == "fft":
        banner += " --seed %d" % args.seed
        count = write_transforms(args.out, banner, args.seed)
        print("fft: %d transforms" % count)
        return 0
    if args.name == "random":
        banner += " --seed %d" % args.seed
    elif args.name not in search_cases() and args.name not in LIMIT_CASES:
        parser.error("no case %s" % args.name)
    cfg, result = write_search(args.out, banner, args.name, args.seed)
    print("%s: M %d, %d windows, %d segments, %d cells, peaks %s"
          % (args.name, cfg.period, cfg.windows(), cfg.segments(), len(result.powers),
             result.peaks))
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Random register accesses for tb_dec_regs, with the answers and commit outcomes of the
decoder model.

Each line of accesses.txt is one step: "W word data err commit", "R word data err -1" or
"Q channel value 0 -1" (a change of the channel's chan_four_quad bit). commit is -1 for an
access that is not a stream word write, 0 for a commit and the refusal code otherwise.
"""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import dec_stream as model  # noqa: E402

CODE_SLOTS = 8


def pick(rng, choices):
    return choices[rng.randrange(len(choices))]


def random_code(rng):
    code_type = pick(rng, [0, 1, 1, 2, 2, 2, 3])
    columns = pick(rng, [0, 1, 100, 200, 201, 506, 507, 600, 1000, 1200, 1201, 2047,
                         rng.randrange(2048)])
    rows = pick(rng, [0, 1, 72, 100, 101, 232, 300, 500, 599, 600, 601, 1023, rng.randrange(1024)])
    return [
        code_type | rng.randrange(128) << 2 | rng.randrange(128) << 9 | rng.randrange(4) << 16,
        columns | rows << 16,
        rng.randrange(8192) | pick(rng, [0, 1, 10, 31]) << 16,
    ]


def random_section(rng, frame_len):
    kind = pick(rng, [0, 0, 1, 1, 1, 2, 3])
    length = pick(rng, [0, 1, 8, 64, 768, 769, frame_len, rng.randrange(4096)])
    rows = pick(rng, [0, 1, 8, 32, 64, 65, 100, rng.randrange(4096)])
    columns = pick(rng, [0, 1, 8, 31, 32, 33, 1200, rng.randrange(4096)])
    ctrl = (kind | rng.randrange(2) << 2 | rng.randrange(2) << 3 | rng.randrange(2) << 4
            | rng.randrange(8) << 5 | rng.randrange(8) << 8 | length << 12)
    split = rng.getrandbits(64)
    return [ctrl, rows | columns << 16, split & 0xFFFFFFFF, split >> 32]


def good_code(rng):
    choice = rng.randrange(3)
    if choice == 0:
        return [1 | 0x79 << 2 | 0x5B << 9, rng.randrange(1, 507), 0]
    if choice == 1:
        n = rng.randrange(2, 201)
        m = rng.randrange(max(1, n - 128), min(n, 101))
        return [3, n | m << 16, rng.randrange(8192) | rng.randrange(1, 32) << 16]
    n = rng.randrange(2, 1201)
    m = rng.randrange(max(1, n - 768), min(n, 601))
    return [2, n | m << 16, rng.randrange(8192) | rng.randrange(1, 32) << 16]


def good_format(rng):
    """A format that passes every check when its code slots are usable, with one field
    sometimes moved to a limit."""
    align = pick(rng, [0, 1, 2])
    continuous = 1 if align != 1 and rng.randrange(4) == 0 else 0
    if continuous:
        frame_len = 2 * rng.randrange(1, 449)
        sections = [[2 | rng.randrange(8) << 5, 0, 0, 0]]
    else:
        rows, columns = pick(rng, [(8, 32), (64, 32), (16, 8), (1, 1)])
        length = rng.randrange(1, 769)
        frame_len = min(2048, length + rows * columns + rng.randrange(64))
        sections = [[length << 12, 0, 0, 0],
                    [1 | rng.randrange(8) << 5 | rng.randrange(2) << 3 | rng.randrange(8) << 8,
                     rows | columns << 16, rng.getrandbits(32), rng.getrandbits(32)]]
    pattern_len = rng.randrange(1, min(24, frame_len) + 1)
    words = [align | continuous << 2 | frame_len << 4 | pattern_len << 16 | len(sections) << 24,
             rng.getrandbits(24), rng.getrandbits(32), 0]
    for index in range(3):
        words += sections[index] if index < len(sections) else [0, 0, 0, 0]
    if rng.randrange(3) == 0:
        word = rng.randrange(len(words))
        words[word] ^= 1 << rng.randrange(32)
    return words


def random_format(rng):
    frame_len = pick(rng, [0, 1, 24, 64, 128, 130, 263, 264, 896, 898, 2048, 2049,
                                rng.randrange(4096)])
    align = pick(rng, [0, 1, 1, 2, 3])
    continuous = pick(rng, [0, 0, 1])
    pattern_len = pick(rng, [0, 1, 8, 24, 25, rng.randrange(32)])
    sections = pick(rng, [0, 1, 1, 2, 3])
    words = [
        align | continuous << 2 | frame_len << 4 | pattern_len << 16 | sections << 24
        | rng.randrange(16) << 28,
        rng.getrandbits(32),
        rng.getrandbits(32),
        rng.getrandbits(32),
    ]
    for _ in range(3):
        words += random_section(rng, frame_len)
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--l1", type=int, default=48)
    parser.add_argument("--e5", type=int, default=32)
    parser.add_argument("--mem-words", type=int, default=2048)
    parser.add_argument("--jobs", type=int, default=128)
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    rng = random.Random(arguments.seed)
    decoder = model.DecoderModel(arguments.l1, arguments.e5, arguments.mem_words,
                                 arguments.jobs)
    streams = decoder.streams_count
    steps = []

    def write(word, data):
        refusals = decoder.irq_cfg_error
        error = decoder.error
        ok = decoder.reg_write(word, data)
        commit = -1
        if model.STREAM_BASE <= word < model.STREAM_BASE + 4 * streams and word % 4 < 2:
            commit = 0
            if decoder.irq_cfg_error != refusals:
                commit = decoder.error & 0xF
                assert decoder.error != error or commit != 0
        steps.append(f"W {word:x} {data & 0xFFFFFFFF:x} {int(not ok)} {commit}")

    def read(word):
        value, ok = decoder.reg_read(word)
        steps.append(f"R {word:x} {value & 0xFFFFFFFF:x} {int(not ok)} -1")

    for _ in range(arguments.count):
        action = rng.randrange(100)
        if action < 10:
            index = rng.randrange(8)
            words = good_format(rng) if rng.randrange(3) else random_format(rng)
            for offset, data in enumerate(words):
                write(model.FORMAT_BASE + 16 * index + offset, data)
        elif action < 18:
            index = rng.randrange(8)
            words = good_code(rng) if rng.randrange(3) else random_code(rng)
            for offset, data in enumerate(words):
                write(model.CODE_BASE + 4 * index + offset, data)
        elif action < 22:
            ch = rng.randrange(decoder.channels)
            value = rng.randrange(2)
            decoder.set_four_quad(ch, value)
            steps.append(f"Q {ch:x} {value:x} 0 -1")
        elif action < 60:
            stream = rng.randrange(streams)
            base = pick(rng, [0, 1, 0, arguments.mem_words - 40, rng.randrange(2048)])
            size = pick(rng, [0, 4, 35, 36, 40, 40, rng.randrange(4096)])
            write(model.STREAM_BASE + 4 * stream + 1, base | size << 16 | rng.randrange(16) << 28)
            write(model.STREAM_BASE + 4 * stream, rng.getrandbits(32))
            read(model.DEC_ERROR)
            read(model.STREAM_BASE + 4 * stream)
            read(model.STREAM_BASE + 4 * stream + 1)
        elif action < 70:
            stream = rng.randrange(streams)
            write(model.STREAM_BASE + 4 * stream, rng.getrandbits(32) | 1)
            read(model.DEC_ERROR)
        elif action < 80:
            word = pick(rng, [rng.randrange(0x400), model.CODE_BASE + 4 * rng.randrange(8) + 3,
                              model.STREAM_BASE + 4 * rng.randrange(streams + 2) + 3,
                              0x8000 + rng.randrange(0x8000), rng.randrange(0x10000)])
            if model.STREAM_BASE <= word < model.STREAM_BASE + 4 * streams and word % 4 == 2:
                word += 1
            # the model has no answer for the words after the eight code slots, which the
            # directed test covers
            if model.CODE_BASE + 4 * CODE_SLOTS <= word < model.STREAM_BASE:
                word = model.CODE_BASE + 4 * CODE_SLOTS - 1
            if rng.randrange(2):
                write(word, rng.getrandbits(32))
            else:
                read(word)
        else:
            read(rng.randrange(model.FORMAT_BASE, model.CODE_BASE + 4 * CODE_SLOTS))

    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "accesses.txt").write_text("\n".join(steps) + "\n")
    print(f"regs_ref: {len(steps)} steps, {decoder.irq_cfg_error} refusals")


if __name__ == "__main__":
    main()

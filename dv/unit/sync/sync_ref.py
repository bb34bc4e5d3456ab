#!/usr/bin/env python3
"""Stimulus and expected updates and symbol records for tb_sync, one folder per case."""

import argparse
import os
import random

BINS = 32


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


class Channel:
    def __init__(self):
        self.seen = False
        self.clear(0)

    def clear(self, gen):
        self.gen = gen
        self.seq = 0
        self.count = 0
        self.sum_p = 0
        self.sum_dp = 0
        self.locked = False
        self.prev_valid = False
        self.prev_sign = 0
        self.pos = 0
        self.total = 0
        self.hist = [0] * BINS


def header(ch, gen, seq, flags):
    return pack([(flags, 8), (0, 18), (seq, 16), (2, 4), (gen, 2), (0, 1), (ch, 7), (0, 4), (3, 4)])


class Sync:
    """The synchronization unit as the specification gives it."""

    def __init__(self, bit_epochs, bit_win, symbols_on):
        self.epochs = min(bit_epochs, 32)
        self.win = bit_win or 1
        self.symbols_on = symbols_on
        self.channels = {}
        self.events = 0
        self.ties = 0

    def init(self, ch, gen):
        state = self.channels.setdefault(ch, Channel())
        state.seen = True
        state.clear(gen)
        return None

    def dump(self, ch, gen, index, sym_p, sym_dp):
        state = self.channels.setdefault(ch, Channel())
        if not state.seen or state.gen != gen or self.epochs < 2:
            return None
        if not state.locked:
            pos = 0 if state.pos >= self.epochs else state.pos
            sign = int(sym_p < 0)
            change = state.prev_valid and sign != state.prev_sign
            if change:
                state.hist[pos] = min(31, state.hist[pos] + 1)
                state.total = min(255, state.total + 1)
            if state.hist[pos] >= self.win and 2 * state.hist[pos] == state.total:
                self.ties += 1
            if state.hist[pos] >= self.win and 2 * state.hist[pos] > state.total:
                state.locked = True
                beats = [pack([(0, 22), (index, 42), (header(ch, gen, state.seq, 3), 64)]),
                         pack([(state.total, 8), (0, 19), (state.hist[pos], 5), (0, 19),
                               (pos, 5)])]
                state.seq = (state.seq + 1) & 0xFFFF
                state.sum_p, state.sum_dp, state.count = sym_p, sym_dp, 1
                self.events += 1
                return beats
            state.pos = 0 if pos == self.epochs - 1 else pos + 1
            state.prev_sign = sign
            state.prev_valid = True
            return None
        state.sum_p += sym_p
        state.sum_dp += sym_dp
        state.count += 1
        if state.count < self.epochs:
            return None
        beats = None
        if self.symbols_on:
            beats = [pack([(0, 22), (index, 42), (header(ch, gen, state.seq, 2), 64)]),
                     pack([(self.epochs, 8), (state.sum_dp, 24), (state.sum_p, 24)])]
            state.seq = (state.seq + 1) & 0xFFFF
        state.sum_p = state.sum_dp = state.count = 0
        return beats


class Signal:
    """Prompt values of a channel: data bits of N dumps with a random edge, and noise."""

    def __init__(self, rng, epochs, noise):
        self.rng = rng
        self.epochs = max(epochs, 1)
        self.position = rng.randrange(self.epochs)
        self.amplitude = rng.uniform(2000, 9000)
        self.noise = self.amplitude * noise
        self.bit = 1
        self.data_bit = 1

    def values(self):
        rng = self.rng
        if self.position == 0:
            self.bit = rng.choice([1, -1])
            self.data_bit = rng.choice([1, -1])
        self.position = (self.position + 1) % self.epochs

        def level(bit):
            return max(-32768, min(32767, int(round(bit * self.amplitude +
                                                    rng.gauss(0, self.noise)))))
        return level(self.bit), level(self.data_bit)


def build(name, seed):
    rng = random.Random(seed)
    settings = dict(lock=(20, 4, 1), noisy=(20, 12, 1), short=(2, 3, 1), disabled=(0, 8, 1),
                    quiet=(10, 4, 0), restart=(20, 3, 1), marginal=(8, 2, 1))[name]
    sync = Sync(*settings)
    channels = rng.sample(range(128), 6)
    gens = {ch: rng.randint(0, 3) for ch in channels}
    noise = dict(noisy=0.9, marginal=0.55).get(name, 0.25)
    signals = {ch: Signal(rng, settings[0], noise) for ch in channels}
    chunks = {ch: rng.getrandbits(28) for ch in channels}
    requests = []
    records = []

    def init(ch):
        requests.append((0, ch, gens[ch], 0, 0, 0, rng.getrandbits(100)))
        sync.init(ch, gens[ch])

    def dump(ch, gen=None):
        gen = gens[ch] if gen is None else gen
        sym_p, sym_dp = signals[ch].values()
        chunks[ch] += rng.randint(1, 3)
        offset = rng.getrandbits(10)
        requests.append((1, ch, gen, sym_p, sym_dp, chunks[ch] * 1024 + offset,
                         rng.getrandbits(100)))
        beats = sync.dump(ch, gen, chunks[ch] * 1024 + offset, sym_p, sym_dp)
        if beats:
            records.append(beats[0] | beats[1] << 128)

    # a set of a channel with no start yet changes nothing
    dump(channels[0])
    for ch in channels:
        init(ch)
    rounds = dict(short=120, restart=700).get(name, 400)
    # symbol records are turned on half way, after every channel of the case locked
    toggle_at = None
    for index in range(rounds):
        if name == "quiet" and index == rounds // 2:
            toggle_at = len(requests)
            sync.symbols_on = 1
        for ch in rng.sample(channels, len(channels)):
            if name == "restart" and index in (150, 151) and ch in channels[:3]:
                stale = gens[ch]
                gens[ch] = (gens[ch] + 1) & 3
                init(ch)
                # a set formed before the start arrives afterwards, as from the combiner
                dump(ch, stale)
                continue
            dump(ch)
    if name in ("lock", "restart", "short", "quiet") and sync.events < len(channels) - 1:
        raise SystemExit("case %s: only %d channels locked" % (name, sync.events))
    if name == "restart" and sync.events < len(channels) + 1:
        raise SystemExit("case restart: no restarted channel locked again")
    if name == "marginal" and not sync.ties:
        raise SystemExit("case marginal: no bin met the win count with exactly half the changes")
    return settings, requests, records, toggle_at


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    settings, requests, records, toggle_at = build(args.case, args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "settings.txt"), "w") as out:
        out.write("%d %d %d %d %d %d\n" % (settings + (len(requests), len(records),
                                                       -1 if toggle_at is None else toggle_at)))
    with open(os.path.join(args.out, "requests.hex"), "w") as out:
        for kind, ch, gen, sym_p, sym_dp, index, noise in requests:
            out.write("%x %x %x %x %x %x %x\n" % (kind, ch, gen, sym_p & 0xFFFF,
                                                  sym_dp & 0xFFFF, index, noise))
    with open(os.path.join(args.out, "records.hex"), "w") as out:
        for record in records:
            out.write("%064x\n" % record)
    print("requests %d records %d" % (len(requests), len(records)))


if __name__ == "__main__":
    main()

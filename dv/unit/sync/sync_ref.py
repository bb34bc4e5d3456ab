#!/usr/bin/env python3
"""Stimulus and expected updates and symbol records for tb_sync, one folder per case."""

import argparse
import os
import random

BINS = 32


def pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def header(ch, gen, seq, flags):
    return pack([(flags, 8), (0, 18), (seq, 16), (2, 4), (gen, 2), (0, 1), (ch, 7), (0, 4), (3, 4)])


class Channel:
    def __init__(self):
        self.seen = False
        self.clear(0)

    def clear(self, gen):
        self.gen = gen
        self.seq = 0
        self.moving = False
        self.delta = 0
        self.sum_p = 0
        self.sum_dp = 0
        self.locked = False
        self.prev_valid = False
        self.prev_sign = 0
        self.pos = 0
        self.total = 0
        self.hist = [0] * BINS
        self.sec_locked = False
        self.sec_hyp = 0
        self.sec_score = 0
        self.sec_count = 0
        self.seg_agree = 0
        self.seg_count = 0


class Sync:
    """The synchronization unit as the specification gives it."""

    def __init__(self, bit_epochs, bit_win, symbols_on, sec_on=0):
        self.sec_on = sec_on
        self.secondary = {}
        self.sec_events = 0
        self.epochs = min(bit_epochs, 32)
        self.win = bit_win or 1
        self.symbols_on = symbols_on
        self.channels = {}
        self.events = 0
        self.ties = 0
        self.moves = 0

    def init(self, ch, gen):
        state = self.channels.setdefault(ch, Channel())
        state.seen = True
        state.clear(gen)

    def chip(self, ch, bit):
        return self.secondary.get(ch, [0] * 2048)[bit]

    def dump(self, ch, gen, index, sym_p, sym_dp, int_len, sync_applied, sec=(0, 0, 0),
             magnitude=False, sym_p0=None):
        """Returns the record beats (or None), the epoch delta of a move (or None) and the
        secondary-index delta of a secondary lock (or None)."""
        state = self.channels.setdefault(ch, Channel())
        if not state.seen or state.gen != gen:
            return None, None, None
        base, sec_len, sec_idx = sec
        pending = state.moving
        # a set with sync_applied ends the pending move first
        state.moving = pending and not sync_applied
        if self.sec_on and not state.sec_locked and not state.moving and int_len == 1 and \
                sec_len >= 2 and sec_idx < sec_len:
            def fold(agree, count):
                return max(agree, count - agree) if magnitude else agree

            lane_chip = self.chip(ch, base + sec_idx)
            hyp_index = sec_idx + state.sec_hyp
            if hyp_index >= sec_len:
                hyp_index -= sec_len
            lobe0 = sym_p if sym_p0 is None else sym_p0
            agree = int((int(lobe0 < 0) ^ lane_chip) == self.chip(ch, base + hyp_index))
            if hyp_index == 0 and state.seg_count:
                state.sec_score += fold(state.seg_agree, state.seg_count)
                state.seg_agree = state.seg_count = 0
            state.seg_agree += agree
            state.seg_count += 1
            state.sec_count += 1
            if state.sec_count < sec_len:
                return None, None, None
            score = state.sec_score + fold(state.seg_agree, state.seg_count)
            state.sec_score = state.sec_count = state.seg_agree = state.seg_count = 0
            tolerance = sec_len >> (4 if magnitude else 3)
            if score >= sec_len - tolerance:
                state.sec_locked = True
                state.moving = True
                state.delta = 0
                flags = 5 | int(state.locked) << 1
                beats = [pack([(0, 22), (index, 42), (header(ch, gen, state.seq, flags), 64)]),
                         pack([(sec_len, 12), (0, 4), (score, 12), (0, 5),
                               (state.sec_hyp, 11)])]
                state.seq = (state.seq + 1) & 0xFFFF
                self.sec_events += 1
                return beats, None, state.sec_hyp
            state.sec_hyp = 0 if state.sec_hyp + 1 >= sec_len else state.sec_hyp + 1
            return None, None, None
        beats, move = self.bit_step(state, ch, gen, index, sym_p, sym_dp, int_len,
                                    pending and sync_applied)
        return beats, move, None

    def bit_step(self, state, ch, gen, index, sym_p, sym_dp, int_len, landed):
        if self.epochs < 2:
            return None, None
        length = int_len or 1
        if not state.locked:
            if length != 1:
                state.prev_valid = False
                return None, None
            pos = 0 if state.pos >= self.epochs else state.pos
            sign = int(sym_p < 0)
            if state.prev_valid and sign != state.prev_sign:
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
                state.sum_p, state.sum_dp, state.pos = sym_p, sym_dp, 1
                self.events += 1
                return beats, None
            state.pos = 0 if pos == self.epochs - 1 else pos + 1
            state.prev_sign = sign
            state.prev_valid = True
            return None, None
        advance = state.pos + length
        if landed:
            advance -= state.delta
        boundary = advance % self.epochs
        grid = min(length, self.epochs)
        misalign = boundary % grid
        moving = state.moving
        state.pos = boundary
        state.sum_p += sym_p
        state.sum_dp += sym_dp
        if boundary == 0:
            beats = None
            if self.symbols_on:
                beats = [pack([(0, 22), (index, 42), (header(ch, gen, state.seq, 2), 64)]),
                         pack([(self.epochs, 8), (state.sum_dp, 24), (state.sum_p, 24)])]
                state.seq = (state.seq + 1) & 0xFFFF
            state.sum_p = state.sum_dp = 0
            return beats, None
        if length != 1 and not moving and misalign != 0:
            state.moving = True
            state.delta = misalign
            state.sum_p = state.sum_dp = 0
            self.moves += 1
            return None, misalign
        return None, None


class Lane:
    """One channel's integration grid and signal: data bits of N epochs, edges at offset."""

    def __init__(self, rng, epochs, noise):
        self.rng = rng
        self.epochs = max(epochs, 1)
        self.offset = rng.randrange(self.epochs)
        self.amplitude = rng.uniform(500, 1500)
        self.noise = self.amplitude * noise
        self.epoch = 0
        self.bits = {}
        self.length = 1
        self.counter = 0
        self.pending = None
        self.applied = 0
        self.sec_len = 0
        self.sec_pending = None
        self.sec_idx = 0
        self.magnitude = 0
        self.polarity = 1
        self.data_code = False
        self.lobe1_code = None
        self.moved = False

    def secondary(self, rng, length, base, magnitude=0, polarity=1, data_code=False):
        """A code with a secondary code whose lane index lags the signal's by a random error:
        a pilot, of either sign when tracked with a Costas PLL, or a data code whose bits
        span one secondary period each."""
        self.sec_len = length
        self.sec_base = base
        self.magnitude = magnitude
        self.polarity = polarity
        self.data_code = data_code
        # a code whose every wrong hypothesis scores below the lock threshold
        while True:
            self.sec_code = [rng.getrandbits(1) for _ in range(length)]
            if all(self.wrong_score(shift, start) < length - (length >> (3 + magnitude))
                   for shift in range(1, length) for start in range(length)):
                break
        self.sec_phase = rng.randrange(length)
        self.sec_error = rng.randrange(length)
        self.sec_shift = 0
        if data_code:
            self.epochs = length
            self.offset = -self.sec_phase % length

    def split(self, rng):
        """A second lobe whose pilot carries another code of the same length, started off its
        phase and set from code 0 at the move, as a following code with offset 0 is."""
        self.lobe1_code = [rng.getrandbits(1) for _ in range(self.sec_len)]
        self.lobe1_error = rng.randrange(self.sec_len)

    def lobe1(self, epoch):
        true_index, lane_index = self.sec_indices(epoch)
        if not self.moved:
            lane_index = (true_index - self.lobe1_error) % self.sec_len
        return self.polarity * (1 - 2 * self.lobe1_code[true_index]) * \
            (1 - 2 * self.lobe1_code[lane_index])

    def wrong_score(self, shift, start):
        """The search's score for a hypothesis off by `shift`, window from true chip `start`."""
        code, length = self.sec_code, self.sec_len
        segments = [[]]
        for step in range(length):
            true_index = (start + step) % length
            if (true_index + shift) % length == 0 and segments[-1]:
                segments.append([])
            segments[-1].append(code[true_index] == code[(true_index + shift) % length])
        if not self.magnitude:
            return sum(sum(segment) for segment in segments)
        return sum(max(sum(segment), len(segment) - sum(segment)) for segment in segments)

    def sec_indices(self, epoch):
        true_index = (epoch + self.sec_phase) % self.sec_len
        return true_index, (true_index - self.sec_error + self.sec_shift) % self.sec_len

    def bit(self, epoch, data):
        if self.sec_len and data == 0:
            true_index, lane_index = self.sec_indices(epoch)
            sign = self.polarity
            if self.data_code:
                key = ((epoch + self.sec_phase) // self.sec_len, 0)
                if key not in self.bits:
                    self.bits[key] = self.rng.choice([1, -1])
                sign *= self.bits[key]
            return sign * (1 - 2 * self.sec_code[true_index]) * (1 - 2 * self.sec_code[lane_index])
        key = ((epoch - self.offset) // self.epochs, data)
        if key not in self.bits:
            self.bits[key] = self.rng.choice([1, -1])
        return self.bits[key]

    def next_dump(self):
        """Integrates to the next boundary; the boundary's epoch and the two prompt values."""
        rng = self.rng
        self.applied = 0
        if self.pending is not None:
            # the move lands at the chunk start right after the boundary
            self.counter = (self.counter + self.pending) % self.length
            self.pending = None
            self.applied = 1
        if self.sec_pending is not None:
            self.sec_shift += self.sec_pending
            self.sec_pending = None
            self.moved = True
            self.applied = 1
        if self.sec_len:
            self.sec_idx = self.sec_indices(self.epoch)[1]
        pilot = data = other = 0.0
        while True:
            pilot += self.bit(self.epoch, 0) * self.amplitude + rng.gauss(0, self.noise)
            if self.lobe1_code is not None:
                other += self.lobe1(self.epoch) * self.amplitude + rng.gauss(0, self.noise)
            data += self.bit(self.epoch, 1) * self.amplitude + rng.gauss(0, self.noise)
            self.epoch += 1
            self.counter += 1
            if self.counter >= self.length:
                self.counter = 0
                break
        combined = pilot if self.lobe1_code is None else (pilot + other) / 2
        return (max(-32768, min(32767, int(round(combined)))),
                max(-32768, min(32767, int(round(data)))),
                max(-32768, min(32767, int(round(pilot)))))


def build(name, seed):
    rng = random.Random(seed)
    settings = dict(lock=(20, 4, 1), noisy=(20, 12, 1), short=(2, 3, 1), disabled=(0, 8, 1),
                    quiet=(10, 4, 0), restart=(20, 3, 1), marginal=(8, 2, 1),
                    move=(20, 3, 1), move_short=(8, 3, 1), secondary=(0, 8, 1),
                    secondary_bits=(20, 3, 1), secondary_costas=(0, 8, 1),
                    secondary_data=(20, 3, 1), secondary_split=(0, 8, 1))[name]
    sec_on = int(name.startswith("secondary"))
    sync = Sync(*settings, sec_on=sec_on)
    epochs = settings[0]
    channels = rng.sample(range(128), 6)
    gens = {ch: rng.randint(0, 3) for ch in channels}
    noise = dict(noisy=0.9, marginal=0.55).get(name, 0.25)
    lanes = {ch: Lane(rng, epochs, noise) for ch in channels}
    lengths = dict(move=[4, 5, 10, 20, 20, 40], move_short=[2, 4, 8, 16, 2, 4],
                   secondary_data=[4, 5, 10, 20, 1, 1])
    chunks = {ch: rng.getrandbits(28) for ch in channels}
    if sec_on:
        # pilots with secondary codes of 4 to 25 chips anywhere in the channel's memory; one
        # channel without a code, one with int_len 2, which the search leaves alone. Costas
        # pilots of either sign and data codes are searched on magnitude.
        kinds = dict(secondary_costas=[(1, -1, False), (1, -1, False), (0, 1, False),
                                       (1, 1, False), (0, 1, False), (1, -1, False)],
                     secondary_data=[(1, 1, True), (1, 1, True), (1, 1, True), (1, 1, True),
                                     (0, 1, False), (1, -1, False)])
        for position, ch in enumerate(channels):
            length = [25, 20, 4, 16, 0, 8][position]
            if name == "secondary_data":
                length = [20, 20, 20, 20, 25, 10][position]
            if length:
                magnitude, polarity, data_code = kinds.get(name, [(0, 1, False)] * 6)[position]
                lanes[ch].secondary(rng, length, rng.randrange(2048 - length + 1), magnitude,
                                    polarity, data_code)
                memory = [rng.getrandbits(1) for _ in range(2048)]
                memory[lanes[ch].sec_base:lanes[ch].sec_base + length] = lanes[ch].sec_code
                sync.secondary[ch] = memory
        if name != "secondary_data":
            lanes[channels[3]].length = 2
        if name == "secondary_split":
            # split channels whose lobe 1 pilot carries a different code
            for ch in channels:
                if lanes[ch].sec_len:
                    lanes[ch].split(rng)
    requests = []
    records = []
    toggle_at = None

    def init(ch):
        requests.append((0, ch, gens[ch], 0, 0, 0, 0, 0, rng.getrandbits(100), 0, 0, 0, 0, 0,
                         0, 0, 0))
        sync.init(ch, gens[ch])
        lanes[ch].pending = None
        lanes[ch].sec_pending = None

    def dump(ch, gen=None):
        lane = lanes[ch]
        gen = gens[ch] if gen is None else gen
        sym_p, sym_dp, sym_p0 = lane.next_dump()
        chunks[ch] += rng.randint(1, 3)
        index = chunks[ch] * 1024 + rng.getrandbits(10)
        sec = (lane.sec_base, lane.sec_len, lane.sec_idx) if lane.sec_len else (0, 0, 0)
        beats, move, sec_move = sync.dump(ch, gen, index, sym_p, sym_dp, lane.length,
                                          lane.applied, sec, lane.magnitude, sym_p0)
        requests.append((1, ch, gen, sym_p, sym_dp, index, lane.length, lane.applied,
                         rng.getrandbits(100), 0 if move is None else move) + sec +
                        (0 if sec_move is None else 1, sec_move or 0, lane.magnitude, sym_p0))
        if beats:
            records.append(beats[0] | beats[1] << 128)
        if move is not None:
            lane.pending = move
        if sec_move is not None:
            lane.sec_pending = sec_move
            if gen == gens[ch] and (lane.sec_shift + sec_move - lane.sec_error) % lane.sec_len:
                raise SystemExit("channel %d: secondary lock at %d, the error is %d" % (
                    ch, sec_move, lane.sec_error))
        state = sync.channels[ch]
        if state.locked and lane.length > 1 and gen == gens[ch]:
            # the unit's bit position must be the lane's true one
            if state.pos != (lane.epoch - lane.offset) % epochs:
                raise SystemExit("channel %d: unit at bit position %d, lane at %d" % (
                    ch, state.pos, (lane.epoch - lane.offset) % epochs))
            if lane.applied:
                grid = min(lane.length, epochs)
                if (lane.epoch - lane.offset) % epochs % grid:
                    raise SystemExit("channel %d: boundaries not on the bit grid after a move" % ch)
                hits["aligned"] = hits.get("aligned", 0) + 1

    hits = {}
    # a set of a channel with no start yet changes nothing
    dump(channels[0])
    for ch in channels:
        init(ch)
    rounds = dict(short=120, restart=700, move=700, move_short=400, secondary_costas=700,
                  secondary_split=700,
                  secondary_data=1000).get(name, 400)
    for index in range(rounds):
        if name == "quiet" and index == rounds // 2:
            # symbol records are turned on half way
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
            if name in lengths and sync.channels[ch].locked and lanes[ch].length == 1:
                # software lengthens the locked channel's integrations; the epoch count is 0
                # after every one-epoch boundary, so the new grid starts at the last boundary
                lanes[ch].length = lengths[name][channels.index(ch)]
            dump(ch)
    if name in ("lock", "restart", "short", "quiet", "move") and \
            sync.events < len(channels) - 1:
        raise SystemExit("case %s: only %d channels locked" % (name, sync.events))
    if name == "restart" and sync.events < len(channels) + 1:
        raise SystemExit("case restart: no restarted channel locked again")
    if name == "marginal" and not sync.ties:
        raise SystemExit("case marginal: no bin met the win count with exactly half the changes")
    if sec_on and sync.sec_events < 4:
        raise SystemExit("case %s: only %d secondary locks" % (name, sync.sec_events))
    if name == "secondary_data" and sync.events < 4:
        raise SystemExit("case %s: only %d data channels bit-locked" % (name, sync.events))
    if name in lengths and hits.get("aligned", 0) < 4:
        raise SystemExit("case %s: only %d moves landed" % (name, hits.get("aligned", 0)))
    memory = {ch: bits for ch, bits in sync.secondary.items()}
    return settings + (sec_on,), requests, records, toggle_at, memory


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    settings, requests, records, toggle_at, memory = build(args.case, args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "settings.txt"), "w") as out:
        out.write("%d %d %d %d %d %d %d\n" % (settings + (len(requests), len(records),
                                                          -1 if toggle_at is None else toggle_at)))
    with open(os.path.join(args.out, "secondary.hex"), "w") as out:
        for ch in range(128):
            bits = memory.get(ch, [0] * 2048)
            for word in range(8):
                value = sum(bit << index for index, bit in enumerate(bits[256 * word:256 * word + 256]))
                out.write("%064x\n" % value)
    with open(os.path.join(args.out, "requests.hex"), "w") as out:
        for (kind, ch, gen, sym_p, sym_dp, index, length, applied, noise, move, base, sec_len,
             sec_idx, sec_lock, sec_move, magnitude, sym_p0) in requests:
            out.write("%x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                kind, ch, gen, sym_p & 0xFFFF, sym_dp & 0xFFFF, index, length, applied, noise,
                move, base, sec_len, sec_idx, sec_lock, sec_move, magnitude, sym_p0 & 0xFFFF))
    with open(os.path.join(args.out, "records.hex"), "w") as out:
        for record in records:
            out.write("%064x\n" % record)
    print("requests %d records %d" % (len(requests), len(records)))


if __name__ == "__main__":
    main()

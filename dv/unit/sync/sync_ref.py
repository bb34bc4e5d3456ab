#!/usr/bin/env python3
"""Stimulus and expected updates, symbol records and link items for tb_sync, one folder per case."""

import argparse
import os
import random

BINS = 32
MODE_OFF, MODE_HISTOGRAM, MODE_SECONDARY = 0, 1, 2
SUM_BITS = 24
SEC_BITS = 2048
CHANNELS = 80
MEMORY_CHANNELS = 128

# engine time charged per search when the testbench waits for results, in cycles
SEARCH_MARGIN = 200


def pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def wrap(value, bits=SUM_BITS):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def header(ch, gen, seq, flags):
    return pack([(flags, 8), (0, 18), (seq, 16), (2, 4), (gen, 2), (0, 1), (ch, 7), (0, 4), (3, 4)])


def link_item(flush, ch, gen, lobe=0, polarity=0, sec_idx=0, index=0, value=0):
    return pack([(flush, 1), (ch, 7), (gen, 2), (lobe, 1), (polarity, 1), (sec_idx, 11),
                 (index, 42), (value, 24)])


def length_of(code):
    return 32 if code == 0 else code


class Settings:
    """The synchronization fields of a channel's configuration."""

    FIELDS = ("mode", "len0", "lobes", "out", "sec_search", "len1", "bit_win", "sec_win")

    def __init__(self, **values):
        for name in self.FIELDS:
            setattr(self, name, values.get(name, 0))

    def copy(self, **changes):
        values = {name: getattr(self, name) for name in self.FIELDS}
        values.update(changes)
        return Settings(**values)

    def key(self):
        return tuple(getattr(self, name) for name in self.FIELDS)


class Set:
    """One discriminator set as the unit sees it."""

    def __init__(self, **values):
        self.__dict__.update(values)


class Channel:
    def __init__(self):
        self.seen = False
        self.result = None
        self.clear(0)

    def clear(self, gen):
        self.gen = gen
        self.configured = False
        self.settings = None
        self.seq = 0
        self.moving = False
        self.delta = 0
        self.restart()

    def restart(self):
        """Everything a settings change clears."""
        self.sec_locked = False
        self.window_n = 0
        self.window_x0 = 0
        self.window_xn = 0
        self.window_open = 0
        self.signs = []
        self.bit_locked = False
        self.prev_valid = False
        self.prev_sign = 0
        self.pos = 0
        self.total = 0
        self.hist = [0] * BINS
        self.sums = [[0, 0], [0, 0]]
        self.first = [0, 0]
        self.open = [False, False]
        self.prev_b = 0


def search(memory, request, tol_signed, tol_magnitude):
    """The engine's outcome for one window: (h*, best, second) when it locks, else None."""
    base, length, first, magnitude, window, signs = (
        request["base"], request["len"], request["first"], request["magnitude"],
        request["window"], request["signs"])

    def chip(index):
        return memory[base + index % length]

    received = [signs[i] ^ chip(first + i) for i in range(window)]
    scores = []
    for hyp in range(length):
        if magnitude:
            score = sum(int(received[i] ^ received[i - 1] ==
                            chip(first + i + hyp) ^ chip(first + i - 1 + hyp))
                        for i in range(1, window))
        else:
            score = sum(int(received[i] == chip(first + i + hyp)) for i in range(window))
        scores.append(score)
    best = max(scores)
    hyp = scores.index(best)
    second = max(scores[:hyp] + scores[hyp + 1:])
    tol = tol_magnitude if magnitude else tol_signed
    threshold = window - ((window * tol) >> 8)
    if best >= threshold and second < threshold:
        return hyp, best, second
    return None


class Sync:
    """The synchronization unit as its specification gives it, with the engine's outcomes."""

    def __init__(self, tol_signed=64, tol_magnitude=80):
        self.tol_signed = tol_signed
        self.tol_magnitude = tol_magnitude
        self.channels = {}
        self.memory = {}
        self.events = 0
        self.sec_events = 0
        self.ties = 0
        self.moves = 0
        self.windows = 0
        self.flushes = 0
        self.symbols = 0

    def channel(self, ch):
        return self.channels.setdefault(ch, Channel())

    def start(self, ch, gen):
        state = self.channel(ch)
        state.seen = True
        state.clear(gen)
        state.result = None
        self.flushes += 1
        return dict(records=[], items=[link_item(1, ch, gen)], move=None, sec_move=None,
                    request=None)

    def step(self, s):
        """One paired set; returns what the update carries and leaves."""
        outcome = dict(records=[], items=[], move=None, sec_move=None, request=None)
        state = self.channel(s.ch)
        if not state.seen or state.gen != s.gen:
            return outcome
        ch, gen = s.ch, s.gen
        settings = s.settings

        # settings
        if not state.configured:
            state.configured = True
            state.settings = settings.key()
        elif state.settings != settings.key():
            state.restart()
            state.result = None
            state.settings = settings.key()
            outcome["items"].append(link_item(1, ch, gen))
            self.flushes += 1

        length = s.int_len or 1
        sec_len = s.sec_len
        pending = state.moving
        ends = pending and s.sync_applied
        state.moving = pending and not s.sync_applied
        searching = settings.sec_search and not state.sec_locked and sec_len >= 2
        n0 = length_of(settings.len0)
        lengths = [n0, length_of(settings.len1)]
        event = None
        done = []

        if searching:
            result = state.result
            if not state.moving and result is not None and result[0] == gen:
                _, hyp, best, second = result
                state.result = None
                state.sec_locked = True
                state.moving = True
                state.delta = 0
                state.window_n = 0
                outcome["sec_move"] = hyp
                window = 256 if settings.sec_win == 0 else 16 * settings.sec_win
                event = ("sec", pack([(window, 9), (0, 4), (second, 12), (0, 4), (sec_len, 12),
                                      (0, 4), (best, 12), (0, 5), (hyp, 11)]))
                self.sec_events += 1
            elif not state.moving and length == 1 and s.sec_idx < sec_len:
                if state.window_n and s.sec_idx != state.window_xn:
                    state.window_n = 0
                if state.window_n == 0:
                    state.window_x0 = s.sec_idx
                    state.signs = []
                state.signs.append(int(s.sym_p0 < 0))
                state.window_n += 1
                state.window_xn = 0 if s.sec_idx + 1 == sec_len else s.sec_idx + 1
                window = 256 if settings.sec_win == 0 else 16 * settings.sec_win
                if state.window_n == window:
                    request = dict(base=s.sec_base, len=sec_len, first=state.window_x0,
                                   magnitude=int(not s.four_quad), window=window,
                                   signs=list(state.signs))
                    found = search(self.memory.get(ch, [0] * SEC_BITS), request,
                                   self.tol_signed, self.tol_magnitude)
                    if found is not None:
                        state.result = (gen,) + found
                    outcome["request"] = request
                    state.window_open ^= 1
                    state.window_n = 0
                    self.windows += 1
            else:
                state.window_n = 0
        elif settings.mode == MODE_HISTOGRAM and n0 >= 2:
            sign = int(s.sym_p < 0)
            if not state.bit_locked:
                if length != 1:
                    state.prev_valid = False
                else:
                    pos = state.pos
                    if state.prev_valid and sign != state.prev_sign:
                        state.hist[pos] = min(31, state.hist[pos] + 1)
                        state.total = min(255, state.total + 1)
                    if state.hist[pos] >= (settings.bit_win or 1) and \
                            2 * state.hist[pos] == state.total:
                        self.ties += 1
                    if state.hist[pos] >= (settings.bit_win or 1) and \
                            2 * state.hist[pos] > state.total:
                        state.bit_locked = True
                        state.pos = 1
                        state.sums[0] = [wrap(s.sym_p), wrap(s.sym_dp)]
                        state.first[0] = state.prev_b
                        event = ("bit", pack([(state.total, 8), (0, 19), (state.hist[pos], 5),
                                              (0, 19), (pos, 5)]))
                        self.events += 1
                    else:
                        state.pos = 0 if pos == n0 - 1 else pos + 1
                        state.prev_sign = sign
                        state.prev_valid = True
            else:
                advance = state.pos + (length - state.delta if ends else length)
                p = advance % n0
                state.pos = p
                state.sums[0] = [wrap(state.sums[0][0] + s.sym_p),
                                 wrap(state.sums[0][1] + s.sym_dp)]
                if p == 0:
                    done.append((0, state.first[0], state.sums[0]))
                    state.sums[0] = [0, 0]
                    state.first[0] = s.index
                elif length > 1 and not state.moving and p % length:
                    outcome["move"] = p % length
                    state.moving = True
                    state.delta = p % length
                    state.sums[0] = [0, 0]
                    state.first[0] = s.index
                    self.moves += 1
        elif settings.mode == MODE_SECONDARY and (state.sec_locked or not settings.sec_search):
            streams = 2 if s.split and settings.lobes else 1
            positions = [(s.data_idx[lobe] + 1) % lengths[lobe] for lobe in range(2)]
            if not state.moving:
                if positions[0] % length:
                    outcome["move"] = positions[0] % length
                    state.moving = True
                    state.delta = positions[0] % length
                    state.open = [False, False]
                    self.moves += 1
                else:
                    data = [s.sym_dp0, s.sym_dp1] if streams == 2 else [s.sym_dp, 0]
                    for lobe in range(streams):
                        if state.open[lobe] and not ends:
                            state.sums[lobe] = [wrap(state.sums[lobe][0] + (s.sym_p if lobe == 0
                                                                             else 0)),
                                                wrap(state.sums[lobe][1] + data[lobe])]
                        if positions[lobe] == 0:
                            if state.open[lobe]:
                                done.append((lobe, state.first[lobe], state.sums[lobe]))
                            state.open[lobe] = True
                            state.first[lobe] = s.index
                            state.sums[lobe] = [0, 0]

        # records and link items of the update
        if settings.mode == MODE_HISTOGRAM:
            locked = state.bit_locked
        elif settings.mode == MODE_SECONDARY:
            locked = state.sec_locked or not settings.sec_search
        else:
            locked = False
        if event is not None:
            kind, detail = event
            flags = 1 | int(locked) << 1 | int(kind == "sec") << 2
            outcome["records"].append(pack([(0, 22), (s.index, 42),
                                            (header(ch, gen, state.seq, flags), 64)]) |
                                      detail << 128)
            state.seq = (state.seq + 1) & 0xFFFF
        polarity = int(settings.mode == MODE_SECONDARY and s.four_quad)
        for lobe, first, (pilot, data) in done:
            if lobe:
                pilot = 0
            value = data if s.data_en else pilot
            outcome["items"].append(link_item(0, ch, gen, lobe, polarity, s.sec_idx, first,
                                              value))
            if settings.out:
                flags = int(locked) << 1 | lobe << 3
                outcome["records"].append(
                    pack([(0, 22), (s.index, 42), (header(ch, gen, state.seq, flags), 64)]) |
                    pack([(0, 16), (first, 42), (0, 2), (polarity, 1), (s.sec_idx, 11),
                          (lengths[lobe], 8), (data, 24), (pilot, 24)]) << 128)
                state.seq = (state.seq + 1) & 0xFFFF
            self.symbols += 1
        state.prev_b = s.index
        return outcome


class Lane:
    """One channel's integration grid and signal.

    Data bits of N epochs on both prompts for the histogram, or a pilot with a secondary
    code that the lane wipes with its own index, whose error the search must find. Data
    codes follow code 0 with an offset and carry symbols of their stream's length."""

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
        self.in_flight = 0
        self.applied = 0
        self.sec_len = 0
        self.sec_base = 0
        self.sec_pending = None
        self.sec_shift = 0
        self.sec_error = 0
        self.sec_phase = 0
        self.magnitude = 0
        self.polarity = 1
        self.data_code = False
        self.lobe1_code = None
        self.moved = False
        self.data_lengths = [0, 0]
        self.data_offsets = [0, 0]
        self.symbol_lengths = [0, 0]

    def secondary(self, rng, length, magnitude=0, polarity=1, data_code=False, window=None,
                  tol=64, error=None):
        """A code with a secondary code whose lane index lags the signal's by a random error."""
        self.sec_len = length
        self.magnitude = magnitude
        self.polarity = polarity
        self.data_code = data_code
        window = window or length
        # a code whose every wrong hypothesis scores below the lock threshold from any start
        threshold = window - ((window * tol) >> 8)
        for _ in range(2000):
            self.sec_code = [rng.getrandbits(1) for _ in range(length)]
            if all(self.wrong_score(shift, start, window) < threshold
                   for shift in range(1, length) for start in range(length)):
                break
        else:
            raise SystemExit("no secondary code of %d chips for a window of %d" % (length, window))
        self.sec_phase = rng.randrange(length)
        self.sec_error = rng.randrange(length) if error is None else error
        self.sec_shift = 0
        if data_code:
            self.epochs = length
            self.offset = -self.sec_phase % length

    def wrong_score(self, shift, start, window):
        code, length = self.sec_code, self.sec_len
        agree = [code[(start + i) % length] == code[(start + i + shift) % length]
                 for i in range(window)]
        if not self.magnitude:
            return sum(agree)
        return sum(int(agree[i] == agree[i - 1]) for i in range(1, window))

    def split(self, rng):
        """A second lobe whose pilot carries another code of the same length, started off its
        phase and set from code 0 at the move, as a following code with offset 0 is."""
        self.lobe1_code = [rng.getrandbits(1) for _ in range(self.sec_len)]
        self.lobe1_error = rng.randrange(self.sec_len)

    def data_streams(self, lengths, symbols, offsets):
        """Data codes of the given lengths following code 0, and symbol lengths per lobe."""
        self.data_lengths = lengths
        self.symbol_lengths = symbols
        self.data_offsets = offsets

    def sec_indices(self, epoch):
        true_index = (epoch + self.sec_phase) % self.sec_len
        return true_index, (true_index - self.sec_error + self.sec_shift) % self.sec_len

    def lobe1(self, epoch):
        true_index, lane_index = self.sec_indices(epoch)
        if not self.moved:
            lane_index = (true_index - self.lobe1_error) % self.sec_len
        return self.polarity * (1 - 2 * self.lobe1_code[true_index]) * \
            (1 - 2 * self.lobe1_code[lane_index])

    def symbol(self, lobe, epoch):
        """The data symbol of a stream: its number and its sign."""
        number = (epoch + self.sec_phase + self.data_offsets[lobe]) // self.symbol_lengths[lobe]
        key = ("symbol", lobe, number)
        if key not in self.bits:
            self.bits[key] = self.rng.choice([1, -1])
        return number, self.bits[key]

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
        """Integrates to the next boundary; the set's values and indices."""
        rng = self.rng
        self.applied = 0
        if self.in_flight:
            # dumps already under way when the update carrying the move reached the lane
            self.in_flight -= 1
        elif self.pending is not None:
            # the move lands at the chunk start right after the boundary
            self.counter = (self.counter + self.pending) % self.length
            self.pending = None
            self.applied = 1
        elif self.sec_pending is not None:
            self.sec_shift += self.sec_pending
            self.sec_pending = None
            self.moved = True
            self.applied = 1
        pilot = data = other = 0.0
        lobe_data = [0.0, 0.0]
        while True:
            epoch = self.epoch
            pilot += self.bit(epoch, 0) * self.amplitude + rng.gauss(0, self.noise)
            if self.lobe1_code is not None:
                other += self.lobe1(epoch) * self.amplitude + rng.gauss(0, self.noise)
            data += self.bit(epoch, 1) * self.amplitude + rng.gauss(0, self.noise)
            for lobe in range(2):
                if self.symbol_lengths[lobe]:
                    lobe_data[lobe] += self.symbol(lobe, epoch)[1] * self.amplitude + \
                        rng.gauss(0, self.noise)
            self.epoch += 1
            self.counter += 1
            if self.counter >= self.length:
                self.counter = 0
                break
        last = self.epoch - 1
        sec_idx = data_idx = (0, 0)
        if self.sec_len:
            sec_idx = self.sec_indices(last)[1]
            data_idx = tuple((sec_idx + self.data_offsets[lobe]) % self.data_lengths[lobe]
                             if self.data_lengths[lobe] else 0 for lobe in range(2))
        else:
            sec_idx = 0
        if self.symbol_lengths[0]:
            data = lobe_data[0] if not self.symbol_lengths[1] else (lobe_data[0] + lobe_data[1]) / 2

        def clip(value):
            return max(-32768, min(32767, int(round(value))))

        combined = pilot if self.lobe1_code is None else (pilot + other) / 2
        return dict(sym_p=clip(combined), sym_dp=clip(data), sym_p0=clip(pilot),
                    sym_dp0=clip(lobe_data[0]), sym_dp1=clip(lobe_data[1]), sec_idx=sec_idx,
                    data_idx=data_idx, last=last)


class Bench:
    """A case: channels, their lanes and settings, and the files the testbench reads."""

    def __init__(self, seed, channels, tol_signed=64, tol_magnitude=80):
        self.rng = random.Random(seed)
        self.channel_count = channels
        self.sync = Sync(tol_signed, tol_magnitude)
        self.lanes = {}
        self.settings = {}
        self.gens = {}
        self.chunks = {}
        self.split = {}
        self.data_en = {}
        self.four_quad = {}
        self.requests = []
        self.records = []
        self.items = []
        self.backlog = 0
        self.waiting = set()
        self.hits = {}

    def add(self, ch, lane, settings, split=0, data_en=1, four_quad=1):
        self.lanes[ch] = lane
        self.settings[ch] = settings
        self.gens[ch] = self.rng.randint(0, 3)
        self.chunks[ch] = self.rng.getrandbits(28)
        self.split[ch] = split
        self.data_en[ch] = data_en
        self.four_quad[ch] = four_quad
        if lane.sec_len:
            memory = [self.rng.getrandbits(1) for _ in range(SEC_BITS)]
            lane.sec_base = self.rng.randrange(SEC_BITS - lane.sec_len + 1)
            memory[lane.sec_base:lane.sec_base + lane.sec_len] = lane.sec_code
            self.sync.memory[ch] = memory

    def pick(self, count):
        """Channels of the case, drawn from the build's."""
        return self.rng.sample(range(self.channel_count), count)

    def noise(self):
        return self.rng.getrandbits(166)

    def settle(self):
        """Cycles to wait until every search asked for so far has surely ended."""
        wait = self.backlog + 20 if self.backlog else 0
        self.backlog = 0
        self.waiting.clear()
        return wait

    def start(self, ch, gen=None, settled=False):
        """A start initialization, after the engine's searches have ended when settled."""
        if gen is not None:
            self.gens[ch] = gen
        wait = self.settle() if settled else 0
        outcome = self.sync.start(ch, self.gens[ch])
        self.requests.append(dict(kind=0, ch=ch, gen=self.gens[ch], wait=wait, noise=self.noise(),
                                  move=0, sec_lock=0, sec_move=0, records=0))
        self.items += outcome["items"]
        self.lanes[ch].pending = None
        self.lanes[ch].sec_pending = None
        self.lanes[ch].in_flight = 0
        self.waiting.discard(ch)

    def dump(self, ch, gen=None):
        lane = self.lanes[ch]
        gen = self.gens[ch] if gen is None else gen
        values = lane.next_dump()
        self.chunks[ch] += self.rng.randint(1, 3)
        index = self.chunks[ch] * 1024 + self.rng.getrandbits(10)
        settings = self.settings[ch]
        s = Set(ch=ch, gen=gen, index=index, split=self.split[ch], sync_applied=lane.applied,
                settings=settings, data_en=self.data_en[ch], data_idx=values["data_idx"],
                int_len=lane.length, sec_base=lane.sec_base if lane.sec_len else 0,
                sec_len=lane.sec_len, sec_idx=values["sec_idx"], four_quad=self.four_quad[ch],
                sym_p=values["sym_p"], sym_dp=values["sym_dp"], sym_p0=values["sym_p0"],
                sym_dp0=values["sym_dp0"], sym_dp1=values["sym_dp1"])
        # the set after a complete window waits until the engine has surely answered
        wait = 0
        if ch in self.waiting and gen == self.gens[ch]:
            wait = self.settle()
        outcome = self.sync.step(s)
        if outcome["request"] is not None:
            request = outcome["request"]
            self.backlog += request["window"] + request["len"] + SEARCH_MARGIN
            self.waiting.add(ch)
        self.requests.append(dict(kind=1, wait=wait, set=s, noise=self.noise(),
                                  move=outcome["move"] or 0,
                                  sec_lock=int(outcome["sec_move"] is not None),
                                  sec_move=outcome["sec_move"] or 0,
                                  records=len(outcome["records"]), ch=ch, gen=gen))
        self.records += outcome["records"]
        self.items += outcome["items"]
        if gen != self.gens[ch]:
            return outcome
        if outcome["move"] is not None:
            lane.pending = outcome["move"]
            lane.in_flight = self.rng.choice([0, 0, 1, 2])
        if outcome["sec_move"] is not None:
            lane.sec_pending = outcome["sec_move"]
            lane.in_flight = self.rng.choice([0, 0, 1, 2])
            if (lane.sec_shift + outcome["sec_move"] - lane.sec_error) % lane.sec_len:
                raise SystemExit("channel %d: secondary lock at %d, the error is %d" % (
                    ch, outcome["sec_move"], lane.sec_error))
            self.hits["sec_lock"] = self.hits.get("sec_lock", 0) + 1
        self.check_symbols(ch, s, outcome, values)
        return outcome

    def check_symbols(self, ch, s, outcome, values):
        """Whole symbols of an aligned channel carry the sign of the signal's symbol."""
        lane = self.lanes[ch]
        state = self.sync.channels[ch]
        if s.settings.mode == MODE_HISTOGRAM and state.bit_locked and lane.length > 1 and \
                not lane.sec_len:
            if state.pos != (lane.epoch - lane.offset) % lane.epochs:
                raise SystemExit("channel %d: unit at bit position %d, lane at %d" % (
                    ch, state.pos, (lane.epoch - lane.offset) % lane.epochs))
            if lane.applied:
                if (lane.epoch - lane.offset) % lane.epochs % lane.length:
                    raise SystemExit("channel %d: boundaries off the bit grid after a move" % ch)
                self.hits["aligned"] = self.hits.get("aligned", 0) + 1
        if s.settings.mode != MODE_SECONDARY or not s.data_en:
            return
        for item in outcome["items"]:
            if item >> 88:
                continue
            lobe = item >> 78 & 1
            value = wrap(item & ((1 << SUM_BITS) - 1))
            number, sign = lane.symbol(lobe, values["last"])
            if (value > 0) != (sign > 0):
                raise SystemExit("channel %d stream %d: symbol %d of sign %d summed to %d" % (
                    ch, lobe, number, sign, value))
            if lane.applied or lane.length > 1:
                self.hits["whole_symbol"] = self.hits.get("whole_symbol", 0) + 1

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "settings.txt"), "w") as out:
            out.write("%d %d %d %d %d\n" % (self.sync.tol_signed, self.sync.tol_magnitude,
                                             len(self.requests), len(self.records),
                                             len(self.items)))
        with open(os.path.join(folder, "secondary.hex"), "w") as out:
            for ch in range(MEMORY_CHANNELS):
                bits = self.sync.memory.get(ch, [0] * SEC_BITS)
                for word in range(8):
                    value = sum(bit << index for index, bit in
                                enumerate(bits[256 * word:256 * word + 256]))
                    out.write("%064x\n" % value)
        with open(os.path.join(folder, "requests.hex"), "w") as out:
            for request in self.requests:
                s = request.get("set")
                if s is None:
                    fields = [0] * 24
                else:
                    st = s.settings
                    fields = [s.index, s.split, s.sync_applied, st.mode, st.len0, st.lobes,
                              st.out, st.sec_search, st.len1, st.bit_win, st.sec_win, s.data_en,
                              s.data_idx[0], s.data_idx[1], s.int_len, s.sec_base, s.sec_len,
                              s.sec_idx, s.four_quad, s.sym_p & 0xFFFF, s.sym_dp & 0xFFFF,
                              s.sym_p0 & 0xFFFF, s.sym_dp0 & 0xFFFF, s.sym_dp1 & 0xFFFF]
                line = [request["kind"], request["ch"], request["gen"], request["wait"]] + \
                    fields + [request["noise"], request["move"], request["sec_lock"],
                                   request["sec_move"], request["records"]]
                out.write(" ".join("%x" % value for value in line) + "\n")
        with open(os.path.join(folder, "records.hex"), "w") as out:
            for record in self.records:
                out.write("%064x\n" % record)
        with open(os.path.join(folder, "items.hex"), "w") as out:
            for item in self.items:
                out.write("%023x\n" % item)


def histogram_case(name, seed, count):
    """Bit synchronization by histogram, as the cases before per-channel settings had it."""
    bench = Bench(seed, count)
    rng = bench.rng
    epochs, win, out = dict(lock=(20, 4, 1), noisy=(20, 12, 1), short=(2, 3, 1),
                            disabled=(1, 8, 1), quiet=(10, 4, 0), restart=(20, 3, 1),
                            marginal=(8, 2, 1), move=(20, 3, 1), move_short=(8, 3, 1))[name]
    noise = dict(noisy=0.9, marginal=0.55).get(name, 0.25)
    channels = bench.pick(6)
    for position, ch in enumerate(channels):
        mode = MODE_HISTOGRAM
        if name == "disabled" and position % 2:
            mode = MODE_OFF
        settings = Settings(mode=mode, len0=epochs % 32, bit_win=win, out=out,
                            sec_win=rng.randrange(16), len1=rng.randrange(32))
        bench.add(ch, Lane(rng, epochs, noise), settings, split=rng.getrandbits(1),
                  data_en=rng.getrandbits(1), four_quad=rng.getrandbits(1))
    lengths = dict(move=[4, 5, 10, 20, 2, 4], move_short=[2, 4, 8, 2, 4, 8])

    # a set of a channel with no start yet changes nothing
    bench.dump(channels[0])
    for ch in channels:
        bench.start(ch)
    rounds = dict(short=120, restart=700, move=700, move_short=400).get(name, 400)
    for index in range(rounds):
        if name == "quiet" and index == rounds // 2:
            # symbol records are turned on half way, a settings change on every channel
            for ch in channels:
                bench.settings[ch] = bench.settings[ch].copy(out=1)
        for ch in rng.sample(channels, len(channels)):
            if name == "restart" and index in (150, 151) and ch in channels[:3]:
                stale = bench.gens[ch]
                bench.start(ch, (stale + 1) & 3)
                # a set formed before the start arrives afterwards, as from the combiner
                bench.dump(ch, stale)
                continue
            if name in lengths and bench.sync.channels[ch].bit_locked and \
                    bench.lanes[ch].length == 1:
                # software lengthens the locked channel's integrations; the epoch count is 0
                # after every one-epoch boundary, so the new grid starts at the last boundary
                bench.lanes[ch].length = lengths[name][channels.index(ch)]
            bench.dump(ch)
    sync = bench.sync
    if name in ("lock", "restart", "short", "quiet", "move") and sync.events < len(channels) - 1:
        raise SystemExit("case %s: only %d channels locked" % (name, sync.events))
    if name == "restart" and sync.events < len(channels) + 1:
        raise SystemExit("case restart: no restarted channel locked again")
    if name == "marginal" and not sync.ties:
        raise SystemExit("case marginal: no bin met the win count with exactly half the changes")
    if name in lengths and bench.hits.get("aligned", 0) < 4:
        raise SystemExit("case %s: only %d moves landed" % (name, bench.hits.get("aligned", 0)))
    if name == "disabled" and (sync.events or bench.records):
        raise SystemExit("case disabled: records were expected")
    if name == "quiet" and sync.flushes < 2 * len(channels):
        raise SystemExit("case quiet: the settings change sent no flush")
    return bench


def secondary_case(name, seed, count):
    """Searches of code 0's secondary phase, with and without bit synchronization after."""
    bench = Bench(seed, count)
    rng = bench.rng
    epochs, win = dict(secondary=(1, 8), secondary_bits=(20, 3), secondary_costas=(1, 8),
                       secondary_data=(20, 3), secondary_split=(1, 8))[name]
    channels = bench.pick(6)
    # Costas pilots of either sign and data codes are searched on magnitude
    kinds = dict(secondary_costas=[(1, -1, False), (1, -1, False), (0, 1, False),
                                   (1, 1, False), (0, 1, False), (1, -1, False)],
                 secondary_data=[(1, 1, True), (1, 1, True), (1, 1, True), (1, 1, True),
                                 (0, 1, False), (1, -1, False)])
    sizes = [20, 20, 20, 20, 25, 10] if name == "secondary_data" else [25, 20, 4, 16, 0, 8]
    for position, ch in enumerate(channels):
        lane = Lane(rng, epochs, 0.25)
        magnitude, polarity, data_code = kinds.get(name, [(0, 1, False)] * 6)[position]
        window = 16 * ((sizes[position] + 15) // 16)
        if sizes[position]:
            lane.secondary(rng, sizes[position], magnitude, polarity, data_code, window,
                           80 if magnitude else 64)
        mode = MODE_HISTOGRAM if epochs > 1 else MODE_OFF
        settings = Settings(mode=mode, len0=epochs % 32, bit_win=win, out=1, sec_search=1,
                            sec_win=window // 16)
        bench.add(ch, lane, settings, data_en=rng.getrandbits(1), four_quad=int(not magnitude))
    if name != "secondary_data":
        # integrations of two epochs, which the search leaves alone
        bench.lanes[channels[3]].length = 2
    if name == "secondary_split":
        for ch in channels:
            if bench.lanes[ch].sec_len:
                bench.lanes[ch].split(rng)
                bench.split[ch] = 1
    lengths = dict(secondary_data=[4, 5, 10, 20, 1, 1])
    bench.dump(channels[0])
    for ch in channels:
        bench.start(ch)
    rounds = dict(secondary_costas=700, secondary_split=700, secondary_data=1000).get(name, 400)
    for _ in range(rounds):
        for ch in rng.sample(channels, len(channels)):
            state = bench.sync.channels[ch]
            if name in lengths and state.bit_locked and bench.lanes[ch].length == 1:
                bench.lanes[ch].length = lengths[name][channels.index(ch)]
            bench.dump(ch)
    if bench.sync.sec_events < 4:
        raise SystemExit("case %s: only %d secondary locks" % (name, bench.sync.sec_events))
    if name == "secondary_data" and bench.sync.events < 4:
        raise SystemExit("case %s: only %d data channels bit-locked" % (name, bench.sync.events))
    return bench


def window_case(name, seed, count):
    """Windows shorter than the code, signed or on magnitude, with restarted windows."""
    magnitude = name == "window_magnitude"
    bench = Bench(seed, count, tol_signed=48, tol_magnitude=80)
    tol = 80 if magnitude else 48
    rng = bench.rng
    channels = bench.pick(6)
    # code lengths and windows: E5a-Q and L5 Q5 like codes, a long overlay and short ones
    plan = [(100, 4), (100, 2), (20, 1), (25, 3), (50, 0), (10, 1)]
    if magnitude:
        plan = [(100, 8), (20, 2), (20, 1), (25, 3), (50, 6), (10, 1)]
    for position, ch in enumerate(channels):
        size, sec_win = plan[position]
        lane = Lane(rng, 1, 0.3)
        polarity = -1 if magnitude and position % 2 else 1
        lane.secondary(rng, size, int(magnitude), polarity, False, 16 * (sec_win or 16), tol)
        settings = Settings(mode=MODE_OFF, out=1, sec_search=1, sec_win=sec_win)
        bench.add(ch, lane, settings, data_en=0, four_quad=int(not magnitude))
    # one channel's windows restart when its integrations change length, another's when a
    # set is missing
    toggler, skipper = channels[2], channels[5]
    for ch in channels:
        bench.start(ch)
    for index in range(600):
        for ch in rng.sample(channels, len(channels)):
            lane = bench.lanes[ch]
            searching = not bench.sync.channels[ch].sec_locked
            if ch == toggler:
                lane.length = 2 if searching and index % 23 in (7, 8) else 1
            if ch == skipper and searching and index % 29 == 11:
                lane.next_dump()
            bench.dump(ch)
    if bench.sync.sec_events < 5:
        raise SystemExit("case %s: only %d secondary locks" % (name, bench.sync.sec_events))
    return bench


def restart_search_case(seed, count):
    """Starts that meet a queued search and a search under way: no old result moves the
    new run, even of the same generation."""
    bench = Bench(seed, count)
    rng = bench.rng
    long_ch, short_ch, other, spare = bench.pick(4)
    for ch, size, sec_win in ((long_ch, 2000, 0), (short_ch, 20, 1), (other, 25, 2),
                              (spare, 20, 1)):
        lane = Lane(rng, 1, 0.2)
        if size > 100:
            long_code(rng, lane, size)
        else:
            lane.secondary(rng, size, 0, 1, False, 16 * sec_win, 64)
        bench.add(ch, lane, Settings(mode=MODE_OFF, out=1, sec_search=1, sec_win=sec_win))
    for ch in (long_ch, short_ch, other, spare):
        bench.start(ch)

    # a start that meets a result of its own generation drops it
    for _ in range(16):
        bench.dump(spare)
    if bench.sync.channels[spare].result is None:
        raise SystemExit("case restart_search: the spare window would not lock")
    bench.start(spare, settled=True)
    renew(rng, bench.lanes[spare])

    # the short channel's window completes right behind the long one's, and both restart
    # with their own generations while the engine works on the long one
    for _ in range(255):
        bench.dump(long_ch)
        bench.dump(other)
    for _ in range(15):
        bench.dump(short_ch)
    bench.dump(long_ch)
    bench.dump(short_ch)
    for ch in (long_ch, short_ch):
        if bench.sync.channels[ch].result is None:
            raise SystemExit("case restart_search: a restarted window would not lock")
        bench.start(ch)
        renew(rng, bench.lanes[ch])
    bench.hits["dropped"] = 2

    # the new runs lock at their own errors; then one more start with a new generation
    for index in range(700):
        if index == 350:
            bench.start(short_ch, (bench.gens[short_ch] + 1) & 3)
            renew(rng, bench.lanes[short_ch])
        for ch in rng.sample((long_ch, short_ch, other, spare), 4):
            bench.dump(ch)
    if bench.sync.sec_events < 5:
        raise SystemExit("case restart_search: only %d secondary locks" % bench.sync.sec_events)
    return bench


def long_code(rng, lane, size):
    """A long code taken as it comes: its search is what keeps the engine busy."""
    lane.sec_len = size
    lane.sec_code = [rng.getrandbits(1) for _ in range(size)]
    lane.sec_phase = rng.randrange(size)
    lane.sec_error = rng.randrange(size)


def renew(rng, lane):
    """A restarted lane: a new index error and no pending moves."""
    lane.sec_error = (rng.randrange(lane.sec_len) - lane.sec_shift) % lane.sec_len
    lane.pending = None
    lane.sec_pending = None
    lane.in_flight = 0
    lane.length = 1
    lane.counter = 0


def symbols_case(name, seed, count):
    """Symbol timing from the secondary phase, one stream or two, with grid moves."""
    bench = Bench(seed, count)
    rng = bench.rng
    two = name == "secondary_streams"
    channels = bench.pick(6)
    for position, ch in enumerate(channels):
        lane = Lane(rng, 1, 0.15)
        searched = position % 2 == 0
        if two:
            # E5 like: code 0 of 100 chips, lobe 0 data code of 20 with symbols of 10,
            # lobe 1 data code of 4 with symbols of 4 or 2
            size, data, symbols, length = 100, [20, 4], [10, 4 if position < 3 else 2], 2
        else:
            size, data, symbols, length = [(20, [10, 0], [10, 0], 5), (20, [20, 0], [10, 0], 2),
                                           (25, [25, 0], [5, 0], 5), (20, [10, 0], [10, 0], 2),
                                           (100, [20, 0], [10, 0], 5),
                                           (4, [4, 0], [1, 0], 1)][position]
        lane.secondary(rng, size, 0, 1, False, 32 if size > 30 else 16 * ((size + 15) // 16),
                       64, None if searched else 0)
        # stream 1's edges lie on stream 0's grid, and a channel started at its index
        # starts off the grid
        offsets = [rng.randrange(data[0]), 0]
        while not searched and length > 1 and (lane.sec_phase + offsets[0]) % length == 0:
            offsets[0] = rng.randrange(data[0])
        if two:
            offsets[1] = (offsets[0] + length * rng.randrange(data[1])) % data[1]
        lane.data_streams(data, symbols, offsets)
        settings = Settings(mode=MODE_SECONDARY, len0=symbols[0] % 32, len1=symbols[1] % 32,
                            lobes=int(two), out=int(position != 1), sec_search=int(searched),
                            sec_win=2 if size > 30 else (size + 15) // 16)
        bench.add(ch, lane, settings, split=int(two or position == 3), data_en=1,
                  four_quad=int(position != 5))
        lane.target_length = length
        if not searched:
            lane.length = length
    for ch in channels:
        bench.start(ch)
    for _ in range(500):
        for ch in rng.sample(channels, len(channels)):
            lane = bench.lanes[ch]
            if bench.sync.channels[ch].sec_locked and lane.length == 1:
                lane.length = lane.target_length
            bench.dump(ch)
    if bench.sync.moves < 3:
        raise SystemExit("case %s: only %d grid moves" % (name, bench.sync.moves))
    if bench.hits.get("whole_symbol", 0) < 50:
        raise SystemExit("case %s: only %d symbols" % (name, bench.hits.get("whole_symbol", 0)))
    return bench


def settings_case(seed, count):
    """Settings changes by commit: flush, cleared state, a kept pending move."""
    bench = Bench(seed, count)
    rng = bench.rng
    channels = bench.pick(6)
    for position, ch in enumerate(channels):
        lane = Lane(rng, 10, 0.25)
        if position >= 3:
            lane.secondary(rng, 20, 0, 1, False, 16, 64)
            lane.data_streams([20, 0], [10, 0], [0, 0])
        settings = Settings(mode=MODE_HISTOGRAM if position < 3 else MODE_SECONDARY, len0=10,
                            bit_win=3, out=1, sec_search=int(position >= 3), sec_win=1)
        bench.add(ch, lane, settings, data_en=rng.getrandbits(1))
    for ch in channels:
        bench.start(ch)
    changes = 0
    dropped = 0
    for index in range(700):
        for ch in rng.sample(channels, len(channels)):
            lane = bench.lanes[ch]
            state = bench.sync.channels[ch]
            settings = bench.settings[ch]
            if state.bit_locked and lane.length == 1 and index < 600:
                lane.length = 2
            if ch in bench.waiting and state.result is not None and changes % 3 == 0:
                # the set that would apply a lock changes the settings instead
                bench.settings[ch] = settings.copy(bit_win=5 - settings.bit_win)
                changes += 1
                dropped += 1
            elif index % 97 == 50 + channels.index(ch):
                # a change of one field, or a commit that leaves them all as they were
                field = rng.choice(["bit_win", "out", "len1", "sec_win", "none", "mode"])
                if field == "bit_win":
                    settings = settings.copy(bit_win=rng.choice([2, 3, 4]))
                elif field == "out":
                    settings = settings.copy(out=1 - settings.out)
                elif field == "len1":
                    settings = settings.copy(len1=rng.randrange(32))
                elif field == "sec_win":
                    settings = settings.copy(sec_win=rng.choice([1, 2]))
                elif field == "mode" and lane.sec_len:
                    settings = settings.copy(sec_search=1 - settings.sec_search)
                if settings.key() != bench.settings[ch].key():
                    changes += 1
                bench.settings[ch] = settings
                if not settings.sec_search and lane.sec_len and not state.sec_locked:
                    lane.sec_error = 0
                    lane.sec_shift = 0
                lane.length = 1
            bench.dump(ch)
    if changes < 8 or bench.sync.flushes < len(channels) + 8 or not dropped:
        raise SystemExit("case settings: only %d changes, %d results dropped" % (changes, dropped))
    return bench


def build(name, seed, count=CHANNELS):
    if name in ("lock", "noisy", "short", "disabled", "quiet", "restart", "marginal", "move",
                "move_short"):
        return histogram_case(name, seed, count)
    if name.startswith("secondary_") and name not in ("secondary_symbols", "secondary_streams") \
            or name == "secondary":
        return secondary_case(name, seed, count)
    if name in ("window_signed", "window_magnitude"):
        return window_case(name, seed, count)
    if name == "restart_search":
        return restart_search_case(seed, count)
    if name in ("secondary_symbols", "secondary_streams"):
        return symbols_case(name, seed, count)
    if name == "settings":
        return settings_case(seed, count)
    raise SystemExit("unknown case %s" % name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--channels", type=int, default=CHANNELS)
    args = parser.parse_args()
    bench = build(args.case, args.seed, args.channels)
    bench.write(args.out)
    print("requests %d records %d items %d" % (len(bench.requests), len(bench.records),
                                                len(bench.items)))


if __name__ == "__main__":
    main()

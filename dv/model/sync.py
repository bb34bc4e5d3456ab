"""Bit-exact synchronization unit: per-channel settings, symbol timing by histogram or from the
secondary phase, the windowed search of code 0, moves, symbol records and symbol link items."""

from dataclasses import dataclass, field

import numpy as np

MASK24 = (1 << 24) - 1
SAMPLE_MASK = (1 << 42) - 1
SEC_ADDRESS_MASK = 0x7FF
SEC_BITS = 2048
WINDOW_BITS = 256
PLL_FOUR_QUAD = 1
SYM_OFF, SYM_HISTOGRAM, SYM_SECONDARY = 0, 1, 2
TOL_SIGNED_RESET, TOL_MAGNITUDE_RESET = 64, 80

FLAG_EVENT, FLAG_LOCKED, FLAG_SECONDARY, FLAG_STREAM = 1, 2, 4, 8


SYM_FIELDS = ("mode", "len0", "lobes", "out", "sec_search", "len1", "quad")
SETTINGS_MASK = 0xFFFF


def sym_value(mode=0, len0=0, lobes=0, out=0, sec_search=0, len1=0, quad=0):
    """The 18-bit sym_cfg_t field of CFG3 bits 31:14."""
    return (mode & 3) | (len0 & 31) << 2 | (lobes & 1) << 7 | (out & 1) << 8 \
        | (sec_search & 1) << 9 | (len1 & 31) << 10 | (quad & 1) << 15


def sym_fields(value):
    if isinstance(value, dict):
        value = sym_value(**{name: value.get(name, 0) for name in SYM_FIELDS}) \
            | (value.get("pad", 0) & 3) << 16
    value = int(value)
    return {"mode": value & 3, "len0": value >> 2 & 31, "lobes": value >> 7 & 1,
            "out": value >> 8 & 1, "sec_search": value >> 9 & 1, "len1": value >> 10 & 31,
            "quad": value >> 15 & 1, "raw": value & 0x3FFFF}


def symbol_length(coded):
    return coded & 31 or 32


def sync_refusal(cfg):
    """True when a commit of lane configuration `cfg` is refused with CFG_ERR_SYNC."""
    sym = sym_fields(cfg.sym)
    if sym["mode"] == SYM_OFF:
        return False
    if sym["mode"] == 3:
        return True
    length = cfg.int_len
    if length == 0:
        return False
    if symbol_length(sym["len0"]) % length:
        return True
    two = cfg.split and sym["lobes"] and sym["mode"] == SYM_SECONDARY
    return bool(two and symbol_length(sym["len1"]) % length)


def header(ch, gen, seq, flags):
    return 3 | (ch << 8) | (gen << 16) | (2 << 18) | ((seq & 0xFFFF) << 22) | (flags << 56)


def record(ch, gen, seq, flags, sample, payload):
    return [header(ch, gen, seq, flags) | ((sample & SAMPLE_MASK) << 64), payload]


def flush_item(ch, gen):
    return {"flush": 1, "ch": ch, "gen": gen, "lobe": 0, "polarity": 0, "sec_idx": 0,
            "index": 0, "value": 0}


def window_scores(chips, signs, first, signed):
    """Score of every hypothesis of a window of sign bits that starts at index `first`."""
    length = len(chips)
    width = len(signs)
    steps = np.arange(width)
    received = signs ^ chips[(first + steps) % length]
    predicted = chips[(first + steps[None, :] + np.arange(length)[:, None]) % length]
    if signed:
        return (predicted == received[None, :]).sum(axis=1)
    changes = received[1:] ^ received[:-1]
    return ((predicted[:, 1:] ^ predicted[:, :-1]) == changes[None, :]).sum(axis=1)


def search(chips, signs, first, signed, tolerance):
    """Lock outcome of a window: (locked, h*, best, second)."""
    scores = window_scores(np.asarray(chips, dtype=np.int64), np.asarray(signs, dtype=np.int64),
                           first, signed)
    width = len(signs)
    best = int(scores.max())
    hypothesis = int(np.argmax(scores))
    others = np.delete(scores, hypothesis)
    second = int(others.max()) if len(others) else 0
    threshold = width - ((width * (tolerance & 0xFF)) >> 8)
    return best >= threshold and second < threshold, hypothesis, best, second


@dataclass
class Stream:
    open: bool = False
    first: int = 0
    pilot: int = 0
    data: int = 0


@dataclass
class Result:
    gen: int
    hypothesis: int
    best: int
    second: int
    width: int
    length: int
    ready: int


@dataclass
class ChannelSync:
    started: bool = False
    gen: int = 0
    settings: tuple = None
    seq: int = 0
    pending: bool = False
    delta: int = 0
    sets: int = 0
    previous: int = 0

    # histogram
    pos: int = 0
    prev_sign: int = 0
    prev_valid: bool = False
    bins: list = field(default_factory=lambda: [0] * 32)
    total: int = 0
    bit_locked: bool = False

    # secondary search
    sec_locked: bool = False
    buffers: list = field(default_factory=lambda: [[0] * WINDOW_BITS, [0] * WINDOW_BITS])
    buffer: int = 0
    count: int = 0
    first: int = 0
    expected: int = 0
    results: list = field(default_factory=list)

    streams: list = field(default_factory=lambda: [Stream(), Stream()])


class Sync:
    """Per-channel state of the synchronization unit and the search engine.

    ``start(ch, gen)`` is the update that answers a start initialization. ``observe(disc,
    update)`` takes a discriminator set with the update that answers it, changes the update's
    ``sync_toggle`` and deltas when it makes a move, and returns the records it writes, each
    as two 128-bit beats. Symbol link items, flush items included, collect in ``items`` in
    the order the unit sends them.

    The specification leaves the engine's queue order and latency free. ``result_delay`` is
    the number of the channel's sets after the window's last set at which its result exists
    (1: at the next set, the outcome of an engine that is not queued behind other channels'
    searches for longer than the channel's set spacing).
    """

    def __init__(self, channels=128, codes=None):
        self.state = [ChannelSync() for _ in range(channels)]
        self.codes = codes
        self.tol_signed = TOL_SIGNED_RESET
        self.tol_magnitude = TOL_MAGNITUDE_RESET
        self.result_delay = 1
        self.items = []
        self.searches = []

    def start(self, channel, gen):
        self.state[channel] = ChannelSync(started=True, gen=gen)
        self.items.append(flush_item(channel, gen))

    def restart_run(self, state, channel):
        """Settings change: a cleared channel that keeps its generation, seq and move."""
        kept = ChannelSync(started=True, gen=state.gen, seq=state.seq, pending=state.pending,
                           delta=state.delta, sets=state.sets, previous=state.previous)
        self.state[channel] = kept
        self.items.append(flush_item(channel, state.gen))
        return kept

    def observe(self, disc, update):
        channel = disc["ch"]
        state = self.state[channel]
        if not state.started or disc["gen"] != state.gen:
            return []
        sample = disc["chunk"] * 1024 + disc["offset"]
        settings = (sym_fields(disc.get("sym", 0))["raw"] & SETTINGS_MASK,
                    disc.get("bit_win", 0) & 15, disc.get("sec_win", 0) & 15)
        if state.settings is None:
            state.settings = settings
        elif settings != state.settings:
            state = self.restart_run(state, channel)
            state.settings = settings

        # a set with sync_applied ends the pending move before anything else
        ended = state.pending and bool(disc.get("sync_applied", 0) & 1)
        ended_delta = state.delta
        if ended:
            state.pending = False

        records = []
        sym = sym_fields(settings[0])
        if sym["sec_search"] and not state.sec_locked and disc.get("sec_len", 0) >= 2:
            records = self.search_set(state, disc, update, sample, sym)
        elif sym["mode"] == SYM_HISTOGRAM:
            records = self.histogram_set(state, disc, update, sample, sym, ended, ended_delta)
        elif sym["mode"] == SYM_SECONDARY and (state.sec_locked or not sym["sec_search"]):
            records = self.secondary_set(state, disc, update, sample, sym, ended)
        state.previous = sample
        state.sets += 1
        return records

    # secondary-code search

    def search_set(self, state, disc, update, sample, sym):
        result = next((item for item in state.results
                       if item.gen == state.gen and item.ready <= state.sets), None)
        if not state.pending and result is not None:
            state.results.remove(result)
            state.sec_locked = True
            state.count = 0
            self.move(state, update, 0, [result.hypothesis, 0, 0, 0])
            for stream in state.streams:
                stream.open = False
            flags = FLAG_EVENT | FLAG_SECONDARY
            if sym["mode"] == SYM_SECONDARY:
                flags |= FLAG_LOCKED
            payload = (result.hypothesis & 0x7FF) | (result.best & 0xFFF) << 16 \
                | (result.length & 0xFFF) << 32 | (result.second & 0xFFF) << 48 \
                | (result.width & 0x1FF) << 64
            return [self.write(state, disc, flags, sample, payload)]

        length = disc.get("sec_len", 0)
        index = disc.get("sec_idx", 0)
        if state.pending or (disc.get("int_len", 1) or 1) != 1 or index >= length:
            state.count = 0
            return []
        if state.count and index != state.expected:
            state.count = 0
        if state.count == 0:
            state.first = index
        sign = int(disc.get("sym_p0", disc["sym_p"]) < 0)
        state.buffers[state.buffer][state.count] = sign
        state.count += 1
        state.expected = index + 1 if index + 1 < length else index + 1 - length
        width = (disc.get("sec_win", 0) & 15) * 16 or 256
        if state.count >= width:
            self.request(state, disc, width)
            state.buffer ^= 1
            state.count = 0
        return []

    def request(self, state, disc, width):
        channel = disc["ch"]
        length = disc.get("sec_len", 0)
        base = disc.get("sec_base", 0)
        signed = disc.get("cfg", {}).get("pll_type", PLL_FOUR_QUAD) == PLL_FOUR_QUAD
        tolerance = self.tol_signed if signed else self.tol_magnitude
        memory = self.codes.secondary[channel]
        chips = [int(memory[(base + i) & SEC_ADDRESS_MASK]) for i in range(length)]
        signs = state.buffers[state.buffer][:width]
        locked, hypothesis, best, second = search(chips, signs, state.first, signed, tolerance)
        self.searches.append({"ch": channel, "gen": state.gen, "set": state.sets,
                              "first": state.first, "length": length, "width": width,
                              "signed": signed, "locked": locked, "hypothesis": hypothesis,
                              "best": best, "second": second})
        if locked:
            state.results.append(Result(gen=state.gen, hypothesis=hypothesis, best=best,
                                        second=second, width=width, length=length,
                                        ready=state.sets + self.result_delay))

    # histogram

    def histogram_set(self, state, disc, update, sample, sym, ended, ended_delta):
        bits = symbol_length(sym["len0"])
        if bits < 2:
            return []
        length = disc.get("int_len", 1) or 1
        sym_p = disc["sym_p"]
        sym_dp = disc["sym_dp"]
        stream = state.streams[0]

        if not state.bit_locked:
            if length != 1:
                state.prev_valid = False
                return []
            sign = int(sym_p < 0)
            pos = state.pos
            if state.prev_valid and state.prev_sign != sign:
                state.bins[pos] = min(31, state.bins[pos] + 1)
                state.total = min(255, state.total + 1)
            win = disc.get("bit_win", 0) & 15 or 1
            if state.bins[pos] >= win and 2 * state.bins[pos] > state.total:
                state.bit_locked = True
                state.pos = 1
                stream.open, stream.first = True, state.previous
                stream.pilot, stream.data = sym_p, sym_dp
                payload = (pos & 0x1F) | (state.bins[pos] & 0x1F) << 24 | (state.total & 0xFF) << 48
                return [self.write(state, disc, FLAG_EVENT | FLAG_LOCKED, sample, payload)]
            state.pos = pos + 1 if pos + 1 < bits else 0
            state.prev_sign, state.prev_valid = sign, True
            return []

        step = length - ended_delta if ended else length
        position = (state.pos + step) % bits
        state.pos = position
        stream.pilot += sym_p
        stream.data += sym_dp
        records = []
        if position == 0:
            records += self.complete(state, disc, 0, sample, bits, FLAG_LOCKED)
            self.reopen(stream, sample)
        elif length > 1 and not state.pending and position % length:
            self.move(state, update, position % length, [0, 0, 0, 0])
            self.reopen(stream, sample)
        return records

    @staticmethod
    def reopen(stream, sample):
        stream.open, stream.first, stream.pilot, stream.data = True, sample, 0, 0

    # symbol timing from the secondary phase

    def secondary_set(self, state, disc, update, sample, sym, ended):
        if state.pending:
            return []
        two = bool(disc.get("split", 0)) and bool(sym["lobes"])
        count = 2 if two else 1
        lengths = (symbol_length(sym["len0"]), symbol_length(sym["len1"]))
        data_idx = disc.get("data_idx") or [disc.get("sec_idx", 0)] * 2
        positions = [(data_idx[s] + 1) % lengths[s] for s in range(count)]
        length = disc.get("int_len", 1) or 1
        offset = positions[0] % length
        if offset:
            self.move(state, update, offset, [0, 0, 0, 0])
            for stream in state.streams:
                stream.open = False
            return []

        data = (disc["sym_dp"],) if not two else (disc.get("sym_dp0", 0), disc.get("sym_dp1", 0))
        records = []
        for s in range(count):
            stream = state.streams[s]
            if stream.open and not ended:
                stream.pilot += disc["sym_p"] if s == 0 else 0
                stream.data += data[s]
            if positions[s] == 0:
                if stream.open:
                    records += self.complete(state, disc, s, sample, lengths[s], FLAG_LOCKED)
                self.reopen(stream, sample)
        return records

    # moves, symbols and records

    def move(self, state, update, epoch_delta, sec_delta):
        state.pending, state.delta = True, epoch_delta
        if update is None:
            return
        ctl = update["ctl"]
        ctl["sync_toggle"] ^= 1
        ctl["epoch_delta"] = epoch_delta
        ctl["sec_delta"] = list(sec_delta)

    def complete(self, state, disc, lobe, sample, bits, flags):
        stream = state.streams[lobe]
        sym = sym_fields(state.settings[0])
        polarity = int(sym["mode"] == SYM_SECONDARY
                       and disc.get("cfg", {}).get("pll_type", PLL_FOUR_QUAD) == PLL_FOUR_QUAD)
        pilot = stream.pilot & MASK24 if lobe == 0 else 0
        data = stream.data & MASK24
        value = data if disc.get("data_en", 0) & 1 else pilot
        index = disc.get("sec_idx", 0)
        self.items.append({"flush": 0, "ch": disc["ch"], "gen": state.gen, "lobe": lobe,
                           "polarity": polarity, "sec_idx": index, "index": stream.first,
                           "value": value})
        if not sym["out"]:
            return []
        payload = pilot | data << 24 | (bits & 0xFF) << 48 | (index & 0x7FF) << 56 \
            | polarity << 67 | (stream.first & SAMPLE_MASK) << 70
        return [self.write(state, disc, flags | lobe * FLAG_STREAM, sample, payload)]

    @staticmethod
    def write(state, disc, flags, sample, payload):
        beats = record(disc["ch"], state.gen, state.seq, flags, sample, payload)
        state.seq = (state.seq + 1) & 0xFFFF
        return beats


def item_value(item):
    """A link item as the packed sym_item_t."""
    return (item["value"] & MASK24) | (item["index"] & SAMPLE_MASK) << 24 \
        | (item["sec_idx"] & 0x7FF) << 66 | (item["polarity"] & 1) << 77 \
        | (item["lobe"] & 1) << 78 | (item["gen"] & 3) << 79 | (item["ch"] & 0x7F) << 81 \
        | (item["flush"] & 1) << 88

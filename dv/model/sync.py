"""Bit-exact synchronization unit: bit edges, epoch moves, the secondary-code search of code 0,
soft symbols and symbol records."""

from dataclasses import dataclass, field

MASK24 = (1 << 24) - 1
SAMPLE_MASK = (1 << 42) - 1
SEC_ADDRESS_MASK = 0x7FF
PLL_FOUR_QUAD = 1


@dataclass
class SyncState:
    started: bool = False
    gen: int = 0
    pos: int = 0
    prev_sign: int = 0
    prev_valid: bool = False
    bins: list = field(default_factory=lambda: [0] * 32)
    total: int = 0
    locked: bool = False
    sum_p: int = 0
    sum_dp: int = 0
    pending: bool = False
    delta: int = 0
    seq: int = 0
    sec_locked: bool = False
    hypothesis: int = 0
    tried: int = 0
    score: int = 0
    agree: int = 0
    segment: int = 0


def record(ch, gen, seq, flags, sample, payload):
    header = 3 | (ch << 8) | (gen << 16) | (2 << 18) | ((seq & 0xFFFF) << 22) | (flags << 56)
    return [header | ((sample & SAMPLE_MASK) << 64), payload]


def segment_score(agree, count, signed):
    return agree if signed else max(agree, count - agree)


class Sync:
    """Per-channel state and the SYNC_BIT settings.

    ``observe(disc, update)`` takes a discriminator set with the update that answers it,
    changes the update's ``sync_toggle`` and deltas when it makes a move, and returns the
    symbol records it writes, each as two 128-bit beats.
    """

    def __init__(self, channels=128, codes=None):
        self.state = [SyncState() for _ in range(channels)]
        self.codes = codes
        self.bit_epochs = 0
        self.bit_win = 8
        self.symbols_on = 0
        self.sec_on = 0

    def start(self, channel, gen):
        self.state[channel] = SyncState(started=True, gen=gen)

    def observe(self, disc, update):
        state = self.state[disc["ch"]]
        if not state.started or disc["gen"] != state.gen:
            return []
        sample = disc["chunk"] * 1024 + disc["offset"]

        # a set with sync_applied ends the pending move before anything else
        applied = disc.get("sync_applied", 0) & 1
        ended = state.pending and applied
        if applied:
            state.pending = False

        length = disc.get("sec_len", 0)
        index = disc.get("sec_idx", 0)
        if self.sec_on & 1 and not state.sec_locked and not state.pending \
                and disc.get("int_len", 1) == 1 and length >= 2 and index < length:
            return self.search(state, disc, update, length, index, sample)
        return self.bit_sync(state, disc, update, ended, sample)

    def bit_sync(self, state, disc, update, ended, sample):
        epochs = min(32, self.bit_epochs & 0x3F)
        win = max(1, self.bit_win & 0x1F)
        sym_p = disc["sym_p"]
        sym_dp = disc["sym_dp"]
        records = []

        if not state.locked:
            if epochs < 2:
                return []
            if disc.get("int_len", 1) != 1:
                state.prev_valid = False
                return []
            sign = int(sym_p < 0)
            pos = state.pos if state.pos < epochs else 0
            if state.prev_valid and state.prev_sign != sign:
                state.bins[pos] = min(31, state.bins[pos] + 1)
                state.total = min(255, state.total + 1)
            if state.bins[pos] >= win and 2 * state.bins[pos] > state.total:
                state.locked = True
                payload = (pos & 0x1F) | (state.bins[pos] << 24) | (state.total << 48)
                records.append(record(disc["ch"], disc["gen"], state.seq, 0b11, sample, payload))
                state.seq += 1
                state.pos = 1
                state.sum_p, state.sum_dp = sym_p, sym_dp
            else:
                state.pos = pos + 1 if pos + 1 < epochs else 0
                state.prev_sign, state.prev_valid = sign, True
            return records

        if epochs < 2:
            return records
        length = disc.get("int_len", 1) or 1
        step = length - state.delta if ended else length
        position = (state.pos + step) % epochs
        state.pos = position
        state.sum_p += sym_p
        state.sum_dp += sym_dp
        if position == 0:
            if self.symbols_on & 1:
                payload = (state.sum_p & MASK24) | ((state.sum_dp & MASK24) << 24) \
                    | ((epochs & 0xFF) << 48)
                records.append(record(disc["ch"], disc["gen"], state.seq, 0b10, sample, payload))
                state.seq += 1
            state.sum_p = state.sum_dp = 0
        elif length > 1 and not state.pending and position % min(length, epochs):
            move = position % min(length, epochs)
            ctl = update["ctl"]
            ctl["sync_toggle"] ^= 1
            ctl["epoch_delta"] = move
            ctl["sec_delta"] = [0, 0, 0, 0]
            state.pending, state.delta = True, move
            state.sum_p = state.sum_dp = 0
        return records

    def search(self, state, disc, update, length, index, sample):
        memory = self.codes.secondary[disc["ch"]]
        base = disc.get("sec_base", 0)
        signed = disc.get("cfg", {}).get("pll_type", PLL_FOUR_QUAD) == PLL_FOUR_QUAD
        shifted = index + state.hypothesis
        if shifted >= length:
            shifted -= length
        chip_x = int(memory[(base + index) & SEC_ADDRESS_MASK])
        chip_y = int(memory[(base + shifted) & SEC_ADDRESS_MASK])
        sign = int(disc.get("sym_p0", disc["sym_p"]) < 0)

        # a segment holds the sets of one predicted code period
        if shifted == 0 and state.segment:
            state.score += segment_score(state.agree, state.segment, signed)
            state.agree = state.segment = 0
        state.agree += int(sign ^ chip_x == chip_y)
        state.segment += 1
        state.tried += 1
        if state.tried < length:
            return []

        score = state.score + segment_score(state.agree, state.segment, signed)
        tolerance = length >> 3 if signed else length >> 4
        if score >= length - tolerance:
            state.sec_locked = True
            ctl = update["ctl"]
            ctl["sync_toggle"] ^= 1
            ctl["epoch_delta"] = 0
            ctl["sec_delta"] = [state.hypothesis, 0, 0, 0]
            state.pending, state.delta = True, 0
            flags = 0b101 | (int(state.locked) << 1)
            payload = state.hypothesis | (score << 16) | (length << 32)
            beats = record(disc["ch"], disc["gen"], state.seq, flags, sample, payload)
            state.seq += 1
            return [beats]
        state.hypothesis = state.hypothesis + 1 if state.hypothesis + 1 < length else 0
        state.tried = state.score = state.agree = state.segment = 0
        return []

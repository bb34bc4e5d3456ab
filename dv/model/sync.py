"""Bit-exact synchronization unit: bit edges from prompt signs, epoch moves, soft symbols and
symbol records.

API: ``Sync(channels, codes)`` holds the SYNC_BIT settings (``bit_epochs``, ``bit_win``,
``symbols_on``, ``sec_on``), the per-channel state and the code store whose secondary memory
the secondary-code search reads. ``start(ch, gen)`` is the update that answers a
start initialization. ``observe(disc, update)`` takes a discriminator set with the update that
answers it, changes the update's ``sync_toggle`` with ``epoch_delta`` or ``sec_delta[0]`` when
it moves the epoch count or the secondary index, and returns the symbol records it writes, each as a list of two 128-bit beats.
"""

from dataclasses import dataclass, field

MASK24 = (1 << 24) - 1
SAMPLE_MASK = (1 << 42) - 1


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
    agree: int = 0
    tried: int = 0


def record(ch, gen, seq, flags, sample, payload):
    header = 3 | (ch << 8) | (gen << 16) | (2 << 18) | ((seq & 0xFFFF) << 22) | (flags << 56)
    return [header | ((sample & SAMPLE_MASK) << 64), payload]


class Sync:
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
        epochs = min(32, self.bit_epochs & 0x3F)
        win = max(1, self.bit_win & 0x1F)
        sample = disc["chunk"] * 1024 + disc["offset"]
        sym_p = disc["sym_p"]
        sym_dp = disc["sym_dp"]
        records = []

        length = disc.get("sec_len", 0)
        index = disc.get("sec_idx", 0)
        if self.sec_on & 1 and not state.sec_locked and disc.get("int_len", 1) == 1 \
                and length >= 2 and index < length:
            return self.search(state, disc, update, length, index, sample)

        if not state.locked:
            if epochs < 2:
                return []
            if disc.get("int_len", 1) != 1:
                state.prev_valid = False
                return []
            sign = int(sym_p < 0)
            pos = state.pos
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
        applied = disc.get("sync_applied", 0)
        step = length - state.delta if state.pending and applied else length
        if applied:
            state.pending = False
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
            update["ctl"]["sync_toggle"] ^= 1
            update["ctl"]["epoch_delta"] = move
            state.pending, state.delta = True, move
            state.sum_p = state.sum_dp = 0
        return records

    def search(self, state, disc, update, length, index, sample):
        """One set of the secondary-code search on the lobe 0 pilot code."""
        memory = self.codes.secondary[disc["ch"]]
        base = disc.get("sec_base", 0)
        shifted = index + state.hypothesis
        if shifted >= length:
            shifted -= length
        sign = int(disc["sym_p"] < 0)
        if sign ^ int(memory[base + index]) == int(memory[base + shifted]):
            state.agree += 1
        state.tried += 1
        if state.tried < length:
            return []
        if state.agree >= length - (length >> 3):
            state.sec_locked = True
            update["ctl"]["sync_toggle"] ^= 1
            update["ctl"]["sec_delta"][0] = state.hypothesis
            flags = 0b101 | (int(state.locked) << 1)
            payload = state.hypothesis | (state.agree << 16) | (length << 32)
            beats = record(disc["ch"], disc["gen"], state.seq, flags, sample, payload)
            state.seq += 1
            return [beats]
        state.hypothesis = state.hypothesis + 1 if state.hypothesis + 1 < length else 0
        state.agree = state.tried = 0
        return []

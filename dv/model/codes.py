"""Primary and secondary codes as the code generation section defines them."""

from dataclasses import dataclass

import numpy as np

STANDARD_LENGTHS = (1023, 4092, 10230)
CODE_RAM_BITS = 1 << 20
SEC_BITS = 2048
LFSR_W = 14


def random_code(length, seed):
    """Team-made random chip sequence as bits (0 or 1)."""
    generator = np.random.Generator(np.random.PCG64(0x5EB0C0DE + 7919 * seed + length))
    return generator.integers(0, 2, size=length, dtype=np.int8)


def bits_to_signs(bits):
    return (1 - 2 * np.asarray(bits, dtype=np.int64)).astype(np.int64)


def parity(value):
    value = int(value)
    return bin(value).count("1") & 1


def lfsr_step(state, taps, length):
    mask = (1 << length) - 1
    return ((state << 1) | parity(state & taps)) & mask


@dataclass
class CodeSlot:
    source: int = 0
    ram_base: int = 0
    length: int = 1023
    lfsr_len_a: int = 0
    lfsr_len_b: int = 0
    taps_a: int = 0
    taps_b: int = 0
    init_a: int = 0
    init_b: int = 0
    out_a: int = 0
    out_b: int = 0
    short_len_a: int = 0

    def key(self):
        return tuple(self.__dict__.values())


def lfsr_states(slot, count):
    """Register states A_i and B_i for chips 0..count-1 of an LFSR slot."""
    states_a = np.zeros(count, dtype=np.int64)
    states_b = np.zeros(count, dtype=np.int64)
    a = slot.init_a & ((1 << slot.lfsr_len_a) - 1) if slot.lfsr_len_a else 0
    b = slot.init_b & ((1 << slot.lfsr_len_b) - 1) if slot.lfsr_len_b else 0
    init_a = a
    for i in range(count):
        if slot.short_len_a and i % slot.short_len_a == 0:
            a = init_a
        states_a[i] = a
        states_b[i] = b
        a = lfsr_step(a, slot.taps_a, slot.lfsr_len_a)
        b = lfsr_step(b, slot.taps_b, slot.lfsr_len_b)
    return states_a, states_b


def lfsr_output(states_a, states_b, slot):
    bits = np.zeros(len(states_a), dtype=np.int8)
    for bit in range(LFSR_W):
        if (slot.out_a >> bit) & 1:
            bits ^= ((states_a >> bit) & 1).astype(np.int8)
        if (slot.out_b >> bit) & 1:
            bits ^= ((states_b >> bit) & 1).astype(np.int8)
    return bits


def lfsr_bits(slot, count=None):
    count = slot.length if count is None else count
    states_a, states_b = lfsr_states(slot, count)
    return lfsr_output(states_a, states_b, slot)


class CodeStore:
    """Code RAM, code slot descriptors and per-channel secondary memory."""

    def __init__(self, slots=64, channels=128):
        self.ram = np.zeros(CODE_RAM_BITS, dtype=np.int8)
        self.slots = [CodeSlot() for _ in range(slots)]
        self.secondary = np.zeros((channels, SEC_BITS), dtype=np.int8)
        self._cache = {}

    def load_ram(self, base, bits):
        bits = np.asarray(bits, dtype=np.int8)
        self.ram[base:base + len(bits)] = bits
        self._cache.clear()

    def set_slot(self, index, slot):
        self.slots[index] = slot
        self._cache.pop(index, None)

    def load_secondary(self, channel, base, bits):
        bits = np.asarray(bits, dtype=np.int8)
        self.secondary[channel, base:base + len(bits)] = bits

    def _generated(self, index):
        slot = self.slots[index]
        cached = self._cache.get(index)
        if cached is not None and cached[0] == slot.key():
            return cached[1]
        if slot.source == 0:
            bits = self.ram[slot.ram_base:slot.ram_base + slot.length].copy()
            states = None
        else:
            states_a, states_b = lfsr_states(slot, slot.length)
            states = (states_b << LFSR_W) | states_a
            bits = lfsr_output(states_a, states_b, slot)
        self._cache[index] = (slot.key(), (bits, states))
        return bits, states

    def code_bits(self, index):
        return self._generated(index)[0]

    def code_signs(self, index):
        return bits_to_signs(self.code_bits(index))

    def lfsr_state_at(self, index, chip):
        """Packed {b, a} register state that outputs chip `chip` of an LFSR slot."""
        return int(self._generated(index)[1][chip])

    def secondary_signs(self, channel, base, length):
        if length == 0:
            return np.ones(1, dtype=np.int64)
        return bits_to_signs(self.secondary[channel, base:base + length])

    def ram_window_words(self):
        """The code RAM as 32-bit window register values, word w at byte 4w."""
        packed = np.packbits(self.ram.reshape(-1, 8), axis=1, bitorder="little")
        return packed.reshape(-1, 4).view("<u4").reshape(-1)


def team_lfsr_slot(length, seed):
    """An LFSR pair of maximal-length registers with team-chosen taps and seeds."""
    tap_sets = ((10, 0x0204, 0x02C7), (13, 0x15FE, 0x196D), (14, 0x26D6, 0x30DD))
    stages, taps_a, taps_b = next(entry for entry in tap_sets if (1 << entry[0]) - 1 >= length)
    mask = (1 << stages) - 1
    generator = np.random.Generator(np.random.PCG64(0x1F5B + seed))
    init_a = int(generator.integers(1, mask + 1))
    init_b = int(generator.integers(1, mask + 1))
    return CodeSlot(source=1, length=length, lfsr_len_a=stages, lfsr_len_b=stages,
                    taps_a=taps_a, taps_b=taps_b, init_a=init_a, init_b=init_b,
                    out_a=1 << (stages - 1), out_b=1 << (stages - 1))

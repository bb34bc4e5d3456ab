"""Team-made frame layouts for the decoder tests, link items and noisy link values. The sync
patterns, codes and interleaver sizes follow the shapes of the public navigation signals, but
every pattern and parity-check matrix is drawn at random here."""

import math
from dataclasses import dataclass, field

import numpy as np

from dv.model import dec
from dv.model import gf64
from dv.model import dec_stream as model

VALUE_MAX = (1 << 23) - 1
AMPLITUDE = 1 << 16


@dataclass
class Layout:
    name: str
    fmt: dict
    codes: dict = field(default_factory=dict)
    matrices: dict = field(default_factory=dict)

    @property
    def frame_len(self):
        return self.fmt["frame_len"]

    def register_writes(self, format_index):
        """(word, value) pairs that load the format, its code slots and the code memory."""
        writes = []
        for offset, value in enumerate(model.format_words(**self.fmt)):
            writes.append((model.FORMAT_BASE + 16 * format_index + offset, value))
        for slot, code in self.codes.items():
            for offset, value in enumerate(model.code_words(**code)):
                writes.append((model.CODE_BASE + 4 * slot + offset, value))
            if slot in self.matrices:
                if code["code_type"] == model.CODE_GF64:
                    entries = gf64.code_entries(self.matrices[slot])
                else:
                    entries = model.code_memory_entries(self.matrices[slot])
                for offset, value in enumerate(entries):
                    writes.append((model.CODE_MEM_BASE + code["base"] + offset, value))
        return writes

    def load(self, decoder, format_index):
        for word, value in self.register_writes(format_index):
            if not decoder.reg_write(word, value):
                raise RuntimeError(f"register word {word:#x} answered an error")

    def encode(self, slot, bits):
        code = self.codes[slot]
        if code["code_type"] == model.CODE_CONV:
            return dec.conv_encode(bits, code["g0"], code["g1"], code["inv0"], code["inv1"])
        if code["code_type"] == model.CODE_GF64:
            symbols = gf64.encode(self.matrices[slot], gf64.bits_to_symbols(bits))
            return gf64.symbols_to_bits(symbols)
        return dec.ldpc_encode(bits, self.matrices[slot], code["columns"], code["rows"])

    def info_bits(self, slot):
        code = self.codes[slot]
        if code["code_type"] == model.CODE_CONV:
            return code["columns"]
        if code["code_type"] == model.CODE_GF64:
            return gf64.GF_BITS * (code["columns"] - code["rows"])
        return code["columns"] - code["rows"]

    def random_frame(self, rng):
        """Hard symbols of one frame and the data of each record part in order."""
        symbols = []
        parts = []
        for index, section in enumerate(self.fmt["sections"]):
            if section["kind"] == model.SECTION_UNCODED:
                if index == 0 and self.fmt.get("pattern_len"):
                    bits = [self.fmt["pattern"] >> j & 1 for j in range(section["length"])]
                else:
                    bits = [int(bit) for bit in rng.integers(0, 2, section["length"])]
                symbols += bits
                parts.append(bits)
                continue
            slots = [section["code0"]] + ([section["code1"]] if section.get("two") else [])
            infos = [[int(bit) for bit in rng.integers(0, 2, self.info_bits(slot))]
                     for slot in slots]
            codewords = [self.encode(slot, info) for slot, info in zip(slots, infos)]
            symbols += interleave(section, codewords)
            parts += infos
        padding = self.frame_len - len(symbols)
        return symbols + [int(bit) for bit in rng.integers(0, 2, padding)], parts


def interleave(section, codewords):
    """Section symbols in link order, placed so that the decoder's read order gives the
    codewords back."""
    rows, columns = section["rows"], section["columns"]
    by_columns = section.get("by_columns", 0)

    # read position p of the matrix
    def cell(p):
        if by_columns:
            return p // columns, p % columns
        return p % rows, p // rows

    queues = [list(codeword) for codeword in codewords]
    matrix = [[None] * columns for _ in range(rows)]
    for p in range(rows * columns):
        row, column = cell(p)
        if len(queues) == 1:
            which = 0
        elif section.get("mask_split"):
            which = section["split"] >> row & 1
        else:
            which = int(p >= (section["split"] & 0xFFF))
        matrix[row][column] = queues[which].pop(0)
    if any(queues):
        raise ValueError("the codewords do not fill the interleaver")

    if by_columns:
        return [matrix[a % rows][a // rows] for a in range(rows * columns)]
    return [matrix[a // columns][a % columns] for a in range(rows * columns)]


def random_pattern(length, rng):
    """A pattern with no normal or inverted match of itself at a shift below its length."""
    while True:
        bits = [int(bit) for bit in rng.integers(0, 2, length)]
        clean = True
        for shift in range(1, length):
            overlap = length - shift
            same = bits[shift:] == bits[:overlap]
            complement = [1 - bit for bit in bits[shift:]] == bits[:overlap]
            if (same or complement) and overlap > length // 3:
                clean = False
        if clean:
            return sum(bit << index for index, bit in enumerate(bits))


def conv_code(k, inv1=1):
    return {"code_type": model.CODE_CONV, "g0": dec.G0_171, "g1": dec.G1_133, "inv0": 0,
            "inv1": inv1, "columns": k}


def inav_like(rng, slot=0, miss_limit=3):
    """10-symbol pattern and a 30 x 8 interleaver of one k = 114 codeword (250 symbols)."""
    pattern = random_pattern(10, rng)
    return Layout("inav", {
        "align": model.ALIGN_PATTERN, "frame_len": 250, "pattern_len": 10, "pattern": pattern,
        "miss_limit": miss_limit,
        "sections": [{"kind": model.SECTION_UNCODED, "length": 10},
                     {"kind": model.SECTION_INTERLEAVER, "rows": 8, "columns": 30,
                      "code0": slot}]},
        codes={slot: conv_code(114)})


def fnav_like(rng, slot=1, miss_limit=3):
    """12-symbol pattern and a 61 x 8 interleaver of one k = 238 codeword (500 symbols)."""
    pattern = random_pattern(12, rng)
    return Layout("fnav", {
        "align": model.ALIGN_PATTERN, "frame_len": 500, "pattern_len": 12, "pattern": pattern,
        "miss_limit": miss_limit,
        "sections": [{"kind": model.SECTION_UNCODED, "length": 12},
                     {"kind": model.SECTION_INTERLEAVER, "rows": 8, "columns": 61,
                      "code0": slot}]},
        codes={slot: conv_code(238)})


def l1c_like(rng, slots=(2, 3), bases=(0, 4096), sec_start=0, iter_limit=20, matrices=None):
    """52 uncoded symbols and a 38 x 46 interleaver that holds a (1200, 600) and a (548, 274)
    codeword split by count, 1,800 symbols aligned on the secondary index."""
    if matrices is None:
        matrices = (dec.ldpc_make_code(1200, 600, rng), dec.ldpc_make_code(548, 274, rng))
    codes = {}
    for slot, base, (n, m) in zip(slots, bases, ((1200, 600), (548, 274))):
        codes[slot] = {"code_type": model.CODE_LDPC, "columns": n, "rows": m, "base": base,
                       "iter_limit": iter_limit}
    return Layout("l1c", {
        "align": model.ALIGN_SECONDARY, "frame_len": 1800, "sec_start": sec_start,
        "sections": [{"kind": model.SECTION_UNCODED, "length": 52},
                     {"kind": model.SECTION_INTERLEAVER, "rows": 38, "columns": 46, "two": 1,
                      "split": 1200, "code0": slots[0], "code1": slots[1]}]},
        codes=codes, matrices=dict(zip(slots, matrices)))


def gf64_like(rng, slots=(5, 6), bases=(0, 512), iter_limit=20, matrices=None):
    """16 uncoded symbols and a 48 x 23 interleaver written by columns that holds a GF(64)
    (88, 44) and a (96, 48) codeword split by count, 1,120 symbols counted from the first."""
    sizes = ((88, 44), (96, 48))
    if matrices is None:
        matrices = tuple(gf64.make_code(n, m, int(rng.integers(1 << 31))) for n, m in sizes)
    codes = {}
    for slot, base, (n, m) in zip(slots, bases, sizes):
        codes[slot] = {"code_type": model.CODE_GF64, "columns": n, "rows": m, "base": base,
                       "iter_limit": iter_limit}
    return Layout("gf64", {
        "align": model.ALIGN_NONE, "frame_len": 1120,
        "sections": [{"kind": model.SECTION_UNCODED, "length": 16},
                     {"kind": model.SECTION_INTERLEAVER, "rows": 48, "columns": 23,
                      "by_columns": 1, "two": 1, "split": 6 * 88, "code0": slots[0],
                      "code1": slots[1]}]},
        codes=codes, matrices=dict(zip(slots, matrices)))


def gf64_long(rng, slot=7, base=1024, iter_limit=20, matrix=None):
    """A 12-symbol pattern and a 40 x 30 interleaver of one GF(64) (200, 100) codeword."""
    pattern = random_pattern(12, rng)
    if matrix is None:
        matrix = gf64.make_code(200, 100, int(rng.integers(1 << 31)))
    return Layout("gf64_long", {
        "align": model.ALIGN_PATTERN, "frame_len": 1212, "pattern_len": 12, "pattern": pattern,
        "miss_limit": 3,
        "sections": [{"kind": model.SECTION_UNCODED, "length": 12},
                     {"kind": model.SECTION_INTERLEAVER, "rows": 40, "columns": 30,
                      "code0": slot}]},
        codes={slot: {"code_type": model.CODE_GF64, "columns": 200, "rows": 100, "base": base,
                      "iter_limit": iter_limit}},
        matrices={slot: matrix})


def cnav_like(width=300, slot=4, align=model.ALIGN_NONE, sec_start=0, slip_cost=40,
              slip_windows=2, inv1=1):
    """Continuous K = 7 stream decoded in windows of `width` bits."""
    return Layout("cnav", {
        "align": align, "continuous": 1, "frame_len": 2 * width, "sec_start": sec_start,
        "slip_cost": slip_cost, "slip_windows": slip_windows,
        "sections": [{"kind": model.SECTION_CONTINUOUS, "code0": slot}]},
        codes={slot: conv_code(0, inv1)})


def continuous_symbols(layout, bits):
    code = layout.codes[layout.fmt["sections"][0]["code0"]]
    return dec.conv_encode(bits, code["g0"], code["g1"], code["inv0"], code["inv1"], tail=False)


def link_values(symbols, es_n0_db, rng, amplitude=AMPLITUDE):
    """Signed link values of hard symbols (1 sent as a negative value); `es_n0_db` None is
    noise free."""
    signs = 1 - 2 * np.asarray(symbols, dtype=np.int64)
    values = signs * float(amplitude)
    if es_n0_db is not None:
        sigma = amplitude / math.sqrt(2 * 10 ** (es_n0_db / 10))
        values = values + rng.normal(0, sigma, values.shape)
    return [int(value) for value in np.clip(np.round(values), -VALUE_MAX, VALUE_MAX)]


def link_items(ch, values, lobe=0, gen=0, first_index=0, index_step=4092, sec_first=0,
               sec_period=2048, polarity=0):
    """Symbol items of one stream, one epoch a symbol; a list `polarity` gives each item's."""
    items = []
    for t, value in enumerate(values):
        known = polarity[t] if isinstance(polarity, (list, tuple)) else polarity
        items.append({"flush": 0, "ch": ch, "gen": gen, "lobe": lobe, "polarity": known,
                      "sec_idx": (sec_first + t) % sec_period,
                      "index": first_index + t * index_step, "value": value & model.dec.MASK24})
    return items


def enable_stream(decoder, stream, format_index, base, size):
    """Region first with the stream off, then the enable, as the host does."""
    word = model.STREAM_BASE + 4 * stream
    decoder.reg_write(word, 0)
    decoder.reg_write(word + 1, base | size << 16)
    decoder.reg_write(word, 1 | format_index << 1)
    value, _ = decoder.reg_read(word)
    return value == 1 | format_index << 1

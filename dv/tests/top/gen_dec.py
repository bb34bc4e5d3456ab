#!/usr/bin/env python3
"""Case folders for tb_top on the decoder: link items driven in place of synchronization, the
host script, and the decoded-frame records expected from the decoder model."""

import argparse
import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from dv.model import signals  # noqa: E402
from dv.model.lane import MASK32  # noqa: E402
from dv.model.stimulus import STREAM_L1  # noqa: E402
from gen_top import (PACKAGE, REG_CTRL, REG_ID, REG_IRQ_ENABLE, REG_IRQ_RAW,  # noqa: E402
                     REG_IRQ_STATUS, RING_BASE_HI, RING_BASE_LO, RING_CTRL, RING_SIZE,
                     RING_STATUS, Case, default_loop_cfg, open_loop_bpsk, reg_ring)

L1_CHANNELS, E5_CHANNELS = 4, 4
CHANNELS = L1_CHANNELS + E5_CHANNELS
# the testbench's top keeps the full build's symbol memory and queue
MEM_WORDS, JOBS = 2048, 128
STREAMS = CHANNELS + E5_CHANNELS
CORE_HZ = 409.2e6
RING_DEC = 4
IRQ_CFG_ERROR, IRQ_DEC_RING, IRQ_DEC_DROP = 1 << 8, 1 << 14, 1 << 15
DEC_RING_BASE = 0x12_3460_0000
RECORD_TIMEOUT = 1_000_000
# idle cycles ahead of a flush or commit, so that the stream's last job has finished its copy
FLUSH_GAP = 0x4000
# link index step of one symbol
INDEX_STEP = 4092

# decoder registers, by word
DEC_UNIT, CODE_WINDOW = 0x06000, 0x50000
DEC_INFO, DEC_ERROR, DEC_FRAMES, DEC_DROPS = 0x000, 0x001, 0x002, 0x003
DEC_FLUSHED, DEC_LOST, DEC_FAILS, DEC_SLIPS = 0x004, 0x005, 0x006, 0x007
DEC_ERR_REGION, DEC_ERR_FORMAT, DEC_ERR_POLARITY = 1, 2, 3

ALIGN_NONE, ALIGN_PATTERN, ALIGN_SECONDARY = 0, 1, 2
SECTION_UNCODED, SECTION_INTERLEAVER, SECTION_CONTINUOUS = 0, 1, 2
CODE_NONE, CODE_CONV, CODE_LDPC, CODE_GF64 = 0, 1, 2, 3
KIND_GF64 = 3
G0, G1 = 0x79, 0x5B
TAIL = 6


def dec_reg(word):
    return DEC_UNIT + 4 * word


def format_reg(f, i):
    return dec_reg(0x040 + 16 * f + i)


def code_reg(d, i):
    return dec_reg(0x0C0 + 4 * d + i)


def stream_cfg_reg(s):
    return dec_reg(0x100 + 4 * s)


def stream_region_reg(s):
    return dec_reg(0x101 + 4 * s)


def stream_status_reg(s):
    return dec_reg(0x102 + 4 * s)


def stream_of(ch, lobe):
    return ch if lobe == 0 else CHANNELS + ch - L1_CHANNELS


# formats and codes
@dataclass
class Section:
    kind: int = SECTION_UNCODED
    length: int = 0
    rows: int = 0
    columns: int = 0
    by_columns: int = 0
    two: int = 0
    mask_split: int = 0
    code0: int = 0
    code1: int = 0
    split: int = 0

    def words(self):
        return [self.kind | self.by_columns << 2 | self.two << 3 | self.mask_split << 4
                | self.code0 << 5 | self.code1 << 8 | self.length << 12,
                self.rows | self.columns << 16, self.split & MASK32, self.split >> 32]


@dataclass
class Format:
    align: int = ALIGN_NONE
    continuous: int = 0
    frame_len: int = 0
    pattern_len: int = 0
    pattern: int = 0
    miss_limit: int = 0
    sec_start: int = 0
    slip_cost: int = 0
    slip_windows: int = 0
    sections: list = field(default_factory=list)

    def words(self):
        words = [self.align | self.continuous << 2 | self.frame_len << 4 | self.pattern_len << 16
                 | len(self.sections) << 24 | self.miss_limit << 28,
                 self.pattern, self.sec_start | self.slip_cost << 16 | self.slip_windows << 28, 0]
        for section in self.sections:
            words += section.words()
        return words + [0] * (16 - len(words))


@dataclass
class Code:
    code_type: int = CODE_NONE
    g0: int = G0
    g1: int = G1
    inv0: int = 0
    inv1: int = 0
    columns: int = 0
    rows: int = 0
    base: int = 0
    iter_limit: int = 0
    checks: list = None
    gf: object = None

    def words(self):
        return [self.code_type | self.g0 << 2 | self.g1 << 9 | self.inv0 << 16 | self.inv1 << 17,
                self.columns | self.rows << 16, self.base | self.iter_limit << 16]


def conv_encode(bits, code):
    """Block encoding with six zero tail bits from state 0."""
    state, out = 0, []
    for bit in list(bits) + [0] * TAIL:
        r = int(bit) << 6 | state
        out.append(bin(r & code.g0).count("1") & 1 ^ code.inv0)
        out.append(bin(r & code.g1).count("1") & 1 ^ code.inv1)
        state = r >> 1
    return out


def conv_stream(bits, code):
    """Continuous encoding, the encoder starting in state 0."""
    state, out = 0, []
    for bit in bits:
        r = int(bit) << 6 | state
        out.append(bin(r & code.g0).count("1") & 1 ^ code.inv0)
        out.append(bin(r & code.g1).count("1") & 1 ^ code.inv1)
        state = r >> 1
    return out


def ldpc_code(n, m, seed, base, iter_limit=20, info_weight=3):
    """A random binary code with a dual-diagonal parity part, so encoding is a running sum. The
    information columns have `info_weight` ones each, spread so that no row passes 32 entries."""
    rng = np.random.default_rng(seed)
    k = n - m
    rows = [[] for _ in range(m)]
    for column in range(k):
        for row in rng.choice(m, size=info_weight, replace=False):
            rows[row].append(column)
    for row in range(m):
        rows[row].append(k + row)
        if row:
            rows[row].append(k + row - 1)
        assert len(rows[row]) <= 32
    return Code(CODE_LDPC, columns=n, rows=m, base=base, iter_limit=iter_limit, checks=rows)


def ldpc_encode(info, code):
    k = code.columns - code.rows
    word = list(info) + [0] * code.rows
    parity = 0
    for row, entries in enumerate(code.checks):
        total = parity
        for column in entries:
            if column < k:
                total ^= word[column]
        word[k + row] = total
        parity = total
    return word


def gf64_model():
    try:
        from dv.model import gf64
    except ImportError as problem:
        raise SystemExit("the GF(64) code model is not available (%s)" % problem)
    return gf64


def gf_code(n, m, seed, base, iter_limit=20):
    """A GF(64) code of row weight 4 and column weight 2 drawn by the model's construction."""
    code = gf64_model().make_code(n, m, seed)
    return Code(CODE_GF64, columns=n, rows=m, base=base, iter_limit=iter_limit, checks=code.rows,
                gf=code)


def codeword_shares(section):
    """Section symbol indices of each codeword in the decoder's read order."""
    rows, columns = section.rows, section.columns
    if section.by_columns:
        order = [column * rows + row for row in range(rows) for column in range(columns)]
    else:
        order = [row * columns + column for column in range(columns) for row in range(rows)]
    if not section.two:
        return [order]
    shares = [[], []]
    for position, symbol in enumerate(order):
        if section.mask_split:
            row = symbol % rows if section.by_columns else symbol // columns
            shares[section.split >> row & 1].append(symbol)
        else:
            shares[int(position >= (section.split & 0xFFF))].append(symbol)
    return shares


def interleave(section, codewords):
    """Section symbols in link order that give the codewords back in read order."""
    placed = [0] * (section.rows * section.columns)
    for share, word in zip(codeword_shares(section), codewords):
        if len(share) != len(word):
            raise ValueError("a codeword share differs from its code's length")
        for symbol, bit in zip(share, word):
            placed[symbol] = bit
    return placed


def part_positions(fmt):
    """Frame symbol positions of each record part, in the part's order."""
    parts, offset = [], 0
    for section in fmt.sections:
        if section.kind == SECTION_UNCODED:
            parts.append(list(range(offset, offset + section.length)))
            offset += section.length
            continue
        for share in codeword_shares(section):
            parts.append([offset + symbol for symbol in share])
        offset += section.rows * section.columns
    return parts


class DecCase:
    """One decoder scenario: the host script, the link items that the testbench forces onto the
    link, and the same writes and items in order for the model."""

    def __init__(self, name, seed):
        self.name = name
        self.top = Case(name, l1_channels=L1_CHANNELS, e5_channels=E5_CHANNELS)
        self.script = self.top.script
        self.rng = np.random.default_rng(seed)
        self.items = []
        self.events = []
        self.formats = {}
        self.codes = {}
        self.index = {}
        self.sec_idx = {}
        self.gen = [0] * CHANNELS
        self.sent_bits = {}
        self.gf_streams = {}
        self.held = False
        self.latency_records = False
        self.records_cache = None

    # host set-up
    def setup(self, four_quad=()):
        script = self.script
        script.add("link_take")
        script.rd(REG_ID, 0x52424753)
        script.wr(REG_CTRL, 1)
        script.wr(REG_IRQ_ENABLE, IRQ_CFG_ERROR | IRQ_DEC_RING | IRQ_DEC_DROP)
        script.add("show", "%x" % dec_reg(DEC_INFO))
        script.rd(dec_reg(DEC_INFO), STREAMS | MEM_WORDS << 8 | (JOBS & 0xFF) << 20)
        size_log2 = 16
        base = DEC_RING_BASE & ~((1 << size_log2) - 1)
        script.wr(reg_ring(RING_DEC, RING_BASE_LO), base & 0xFFFFF000)
        script.wr(reg_ring(RING_DEC, RING_BASE_HI), base >> 32)
        script.wr(reg_ring(RING_DEC, RING_SIZE), size_log2)
        script.wr(reg_ring(RING_DEC, RING_CTRL), 1)
        script.add("dec_ring", "%x" % (base & MASK32), "%x" % (base >> 32), "%x" % size_log2)
        if four_quad:
            self.four_quad(four_quad)

    def four_quad(self, channels):
        """Commit a four-quadrant loop on L1 channels, so their chan_four_quad bits are set. The
        channels are never started."""
        stream = signals.l1_stream(seed=77)
        configs = []
        for ch in channels:
            _, cfg, _ = open_loop_bpsk(self.top, ch, STREAM_L1, stream, 0, 31, 3, 1, 0.0)
            configs.append((ch, cfg))
        self.top.load_codes()
        for ch, cfg in configs:
            self.top.commit(ch, cfg, default_loop_cfg(pll_type=1))
            self.events.append(("four_quad", ch, 1))

    def write(self, address, value):
        self.script.wr(address, value)
        if DEC_UNIT <= address < DEC_UNIT + 0x1000:
            self.events.append(("wr", (address - DEC_UNIT) >> 2, value & MASK32))
        elif CODE_WINDOW <= address < CODE_WINDOW + 0x8000:
            self.events.append(("wr", 0x8000 + ((address - CODE_WINDOW) >> 2), value & MASK32))

    def set_code(self, slot, code):
        self.codes[slot] = code
        for i, word in enumerate(code.words()):
            self.write(code_reg(slot, i), word)
        if code.checks:
            entry = code.base
            for entries in code.checks:
                for position, column in enumerate(entries):
                    coefficient = 0
                    if code.code_type == CODE_GF64:
                        column, coefficient = column
                    self.write(CODE_WINDOW + 4 * entry,
                               column | int(position == len(entries) - 1) << 11
                               | coefficient << 12)
                    entry += 1

    def set_format(self, number, fmt):
        self.formats[number] = fmt
        for i, word in enumerate(fmt.words()):
            if i == 3 or word == 0 and i > 3 + 4 * len(fmt.sections):
                continue
            self.write(format_reg(number, i), word)

    def stream(self, s, fmt_number, base, size):
        self.write(stream_cfg_reg(s), 0)
        self.write(stream_region_reg(s), base | size << 16)
        self.write(stream_cfg_reg(s), 1 | fmt_number << 1)

    # link items
    def flush(self, ch, gap=8):
        self.gen[ch] = (self.gen[ch] + 1) & 3
        item = dict(flush=1, ch=ch, gen=self.gen[ch])
        self.items.append((gap, item))
        self.events.append(("item", item))

    def symbol(self, ch, lobe, value, polarity=1, gap=8, sec_len=0, sec_idx=None):
        key = (ch, lobe)
        self.index[key] = self.index.get(key, 1000 * (ch + 1)) + INDEX_STEP
        if sec_idx is None and sec_len:
            sec_idx = self.sec_idx.get(key, -1) + 1
            sec_idx %= sec_len
        self.sec_idx[key] = sec_idx or 0
        item = dict(flush=0, ch=ch, gen=self.gen[ch], lobe=lobe, polarity=polarity,
                    sec_idx=sec_idx or 0, index=self.index[key] & ((1 << 42) - 1),
                    value=int(value))
        self.items.append((gap, item))
        self.events.append(("item", item))

    def values(self, bits, esn0_db=20.0, amplitude=3000.0, invert=False):
        """Soft link values of hard bits (bit 0 positive) at a symbol SNR."""
        signs = 1.0 - 2.0 * np.asarray(bits, dtype=float)
        if invert:
            signs = -signs
        sigma = amplitude / np.sqrt(2.0 * 10 ** (esn0_db / 10.0))
        values = np.rint(amplitude * signs + sigma * self.rng.standard_normal(len(signs)))
        return np.clip(values, -(1 << 23), (1 << 23) - 1).astype(np.int64)

    def send(self):
        self.script.add("link", "%x" % len(self.items))

    # closing checks
    def records(self, timeout=RECORD_TIMEOUT, limit=0xFFFFFFFF):
        """Wait for the expected records numbered below `limit`, or for all of them."""
        self.script.add("dec_records", "%x" % timeout, "%x" % limit)

    def records_so_far(self, timeout=RECORD_TIMEOUT):
        """Wait for every record that the writes and items so far give."""
        count = len(replay(self, self.events).records)
        self.records(timeout=timeout, limit=count)
        return count

    def mark(self, number):
        self.script.add("dec_mark", "%x" % number)

    def written_after(self, record, mark):
        """Expected record `record` must reach memory after mark `mark` of the script."""
        self.script.add("dec_after", "%x" % record, "%x" % mark)

    def counters(self, **counts):
        names = dict(frames=DEC_FRAMES, drops=DEC_DROPS, flushed=DEC_FLUSHED, lost=DEC_LOST,
                     fails=DEC_FAILS, slips=DEC_SLIPS)
        for name, value in counts.items():
            self.script.rd(dec_reg(names[name]), value)

    def final(self):
        self.script.add("dec_final")
        self.script.rd(reg_ring(RING_DEC, RING_STATUS), 0, 0x7)

    def frame_latency(self, limit):
        """Print every record's write time and hold each to `limit` cycles after the link item
        of its frame's last symbol."""
        self.latency_records = True
        self.script.add("dec_frame_latency", "%x" % limit)

    # expected records and files
    def expected(self):
        if self.records_cache is None:
            self.records_cache = model_records(self)
        return self.records_cache

    def record_items(self, records):
        """Link item number of each record's last symbol, found by its channel, lobe and index."""
        numbers = {}
        for number, (_, item) in enumerate(self.items):
            if not item["flush"]:
                numbers[(item["ch"], item["lobe"], item["index"])] = number
        found = []
        for record in records:
            fields = record_fields(record)
            key = (fields["ch"], fields["flags"] & 1, fields["last_index"])
            if key not in numbers:
                raise SystemExit("%s: no link item for record %s" % (self.name, key))
            found.append(numbers[key])
        return found

    def write_files(self, directory, command):
        records = self.expected()
        os.makedirs(directory, exist_ok=True)
        banner = "generated by " + command
        self.top.write(directory, command)
        with open(os.path.join(directory, "dec_items.txt"), "w") as handle:
            handle.write("%d\n" % len(self.items))
        with open(os.path.join(directory, "dec_items.hex"), "w") as handle:
            handle.write("// %s\n" % banner)
            for gap, item in self.items:
                handle.write("%032x\n" % (gap << 96 | PACKAGE.pack("sym_item_t", item)))
        with open(os.path.join(directory, "dec_records.txt"), "w") as handle:
            handle.write("%d\n" % len(records))
        with open(os.path.join(directory, "dec_records.hex"), "w") as handle:
            handle.write("// %s\n" % banner)
            for record in records:
                handle.write("%0256x\n" % record)
        if self.latency_records:
            with open(os.path.join(directory, "dec_record_items.hex"), "w") as handle:
                handle.write("// %s\n" % banner)
                for number in self.record_items(records):
                    handle.write("%08x\n" % number)
        return records


def record_fields(record):
    return dict(ch=(record >> 8) & 0x7F, gen=(record >> 16) & 3, beats=(record >> 18) & 15,
                seq=(record >> 22) & 0xFFFF, flags=(record >> 56) & 0xFF,
                last_index=(record >> 64) & ((1 << 42) - 1), part=(record >> 106) & 15,
                kind=(record >> 110) & 3, frame=(record >> 112) & 0xFFFF,
                bits=(record >> 128) & 0x3FF, codeword=(record >> 140) & 1,
                format=(record >> 141) & 7, section=(record >> 144) & 3,
                syndrome_zero=(record >> 160) & 1, iterations=(record >> 161) & 31,
                cost=(record >> 176) & 0xFFFF)


def record_data(record):
    bits = record_fields(record)["bits"]
    return [(record >> (256 + i)) & 1 for i in range(bits)]


def replay(case, events):
    """The decoder model after the given writes and link items. A case that holds the queue
    decodes only where it says so."""
    try:
        from dv.model.dec_stream import DecoderModel
    except ImportError as problem:
        raise SystemExit("%s: the decoder model is not available (%s)" % (case.name, problem))
    model = DecoderModel(l1_channels=L1_CHANNELS, e5_channels=E5_CHANNELS, mem_words=MEM_WORDS,
                         jobs=JOBS, auto_decode=not case.held)
    for event in events:
        if event[0] == "wr":
            model.reg_write(event[1], event[2])
        elif event[0] == "four_quad":
            model.set_four_quad(event[1], event[2])
        elif event[0] == "decode":
            model.drain()
        else:
            model.link(event[1])
    model.drain()
    return model


def model_records(case):
    """Every record the model gives for the case, in order."""
    model = replay(case, case.events)
    case.model = model
    return [sum(beat << (128 * position) for position, beat in enumerate(beats))
            for beats in model.records]


# frame builders
def inav_format():
    """I/NAV-like page part: a 10-symbol pattern, then one codeword of 114 bits in an 8 by 30
    block interleaver."""
    return Format(align=ALIGN_PATTERN, frame_len=250, pattern_len=10,
                  pattern=pattern_value([0, 1, 0, 1, 1, 0, 0, 0, 0, 0]), miss_limit=3,
                  sections=[Section(SECTION_UNCODED, length=10),
                            Section(SECTION_INTERLEAVER, rows=8, columns=30, code0=0)])


def fnav_format():
    """F/NAV-like page: a 12-symbol pattern, then one codeword of 238 bits in an 8 by 61 block
    interleaver."""
    return Format(align=ALIGN_PATTERN, frame_len=500, pattern_len=12,
                  pattern=pattern_value([1, 0, 1, 1, 0, 1, 1, 1, 0, 0, 0, 0]), miss_limit=3,
                  sections=[Section(SECTION_UNCODED, length=12),
                            Section(SECTION_INTERLEAVER, rows=8, columns=61, code0=1)])


def pattern_value(bits):
    """Pattern bit j is the decision of the j-th symbol of the pattern in time order."""
    return sum(bit << j for j, bit in enumerate(bits))


def pattern_bits(fmt):
    return [(fmt.pattern >> j) & 1 for j in range(fmt.pattern_len)]


def block_frame(case, fmt, rng, info_bits=None):
    """Symbol decisions of one frame of a pattern or block format, and the data of each part."""
    symbols, parts = [], []
    for section in fmt.sections:
        if section.kind == SECTION_UNCODED:
            if not symbols and fmt.align == ALIGN_PATTERN:
                bits = pattern_bits(fmt)[:section.length]
                bits += list(rng.integers(0, 2, section.length - len(bits)))
            else:
                bits = list(rng.integers(0, 2, section.length))
            symbols += bits
            parts.append(bits)
            continue
        codewords = []
        for number in range(1 + section.two):
            code = case.codes[section.code1 if number else section.code0]
            if code.code_type == CODE_CONV:
                info = list(rng.integers(0, 2, code.columns)) if info_bits is None else info_bits
                codewords.append(conv_encode(info, code))
            elif code.code_type == CODE_GF64:
                gf64 = gf64_model()
                info = [int(value) for value in rng.integers(0, 64, code.gf.k)]
                codewords.append(gf64.symbols_to_bits(gf64.encode(code.gf, info)))
                info = gf64.symbols_to_bits(info)
            else:
                info = list(rng.integers(0, 2, code.columns - code.rows))
                codewords.append(ldpc_encode(info, code))
            parts.append(info)
        symbols += interleave(section, codewords)
    return symbols + list(rng.integers(0, 2, fmt.frame_len - len(symbols))), parts


# cases
def case_inav(seed=11):
    """I/NAV-like pages on E1 channels: channel 0 with polarity known, channel 1 with polarity
    unknown and every symbol inverted, each starting mid-page so the pattern search runs."""
    case = DecCase("dec_inav", seed)
    case.setup()
    conv = Code(CODE_CONV, columns=114, inv1=1)
    case.set_code(0, conv)
    fmt = inav_format()
    case.set_format(0, fmt)
    for ch in (0, 1):
        case.stream(ch, 0, 16 * ch, 8)
    streams = {}
    for ch in (0, 1):
        case.flush(ch)
        frames = [block_frame(case, fmt, case.rng) for _ in range(6)]
        symbols = [bit for frame, _ in frames for bit in frame][97:]
        streams[ch] = case.values(symbols, invert=ch == 1)
        case.sent_bits[ch] = frames
    for position in range(len(streams[0])):
        for ch in (0, 1):
            case.symbol(ch, 0, streams[ch][position], polarity=int(ch == 0), gap=24)
    case.send()
    case.records()
    case.counters(drops=0, lost=0)
    case.script.rd(stream_status_reg(1), 0x3, 0x3)
    case.final()
    return case


def case_e5(seed=12):
    """F/NAV-like on lobe 0 and I/NAV-like on lobe 1 of E5 channel 4, items of an update in the
    order flush, stream 0, stream 1."""
    case = DecCase("dec_e5", seed)
    case.setup()
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_code(1, Code(CODE_CONV, columns=238, inv1=1))
    case.set_format(0, inav_format())
    case.set_format(1, fnav_format())
    ch = 4
    case.stream(stream_of(ch, 0), 1, 0, 12)
    case.stream(stream_of(ch, 1), 0, 16, 8)
    fnav = [block_frame(case, case.formats[1], case.rng) for _ in range(4)]
    inav = [block_frame(case, case.formats[0], case.rng) for _ in range(8)]
    lobe0 = case.values([bit for frame, _ in fnav for bit in frame][31:])
    lobe1 = case.values([bit for frame, _ in inav for bit in frame][5:])
    count = min(len(lobe0), len(lobe1))
    case.flush(ch)
    for position in range(count):
        case.symbol(ch, 0, lobe0[position], gap=0 if position == 0 else 24)
        case.symbol(ch, 1, lobe1[position], gap=0)
    case.send()
    case.records()
    case.counters(drops=0)
    case.final()
    return case


def continuous_format(bits, align, sec_start=0, slip_cost=0, slip_windows=0):
    return Format(align=align, continuous=1, frame_len=2 * bits, sec_start=sec_start,
                  slip_cost=slip_cost, slip_windows=slip_windows,
                  sections=[Section(SECTION_CONTINUOUS, code0=2)])


def case_continuous(seed=13):
    """CNAV-like continuous streams with secondary alignment, on channel 0 started on the first
    symbol of a pair and on channel 1 on the second, and a data-only continuous stream on
    channel 2 started on the second symbol of a pair with no alignment, which must slip."""
    case = DecCase("dec_continuous", seed)
    case.setup(four_quad=(0, 1))
    case.set_code(2, Code(CODE_CONV, columns=100, inv1=1))
    sec_len, window = 20, 100
    case.set_format(0, continuous_format(window, ALIGN_SECONDARY, sec_start=7))
    case.set_format(1, continuous_format(window, ALIGN_SECONDARY, sec_start=12))
    case.set_format(2, continuous_format(window, ALIGN_NONE, slip_cost=24, slip_windows=2))
    case.stream(0, 0, 0, 12)
    case.stream(1, 1, 16, 12)
    case.stream(2, 2, 32, 12)
    code = case.codes[2]
    streams = {}
    for ch in (0, 1, 2):
        case.flush(ch)
        bits = list(case.rng.integers(0, 2, 8 * window))
        encoded = conv_stream(bits, code)
        # symbol 0 of the link is encoder symbol `offset`; the secondary index is chosen so the
        # aligned start falls on a pair's first symbol
        offset = {0: 6, 1: 3, 2: 1}[ch]
        streams[ch] = case.values(encoded[offset:], esn0_db=12.0)
        case.sent_bits[ch] = bits
    starts = {0: 7 - 8, 1: 12 - 9}
    for position in range(len(streams[0])):
        for ch in (0, 1, 2):
            if position >= len(streams[ch]):
                continue
            sec_idx = (position - starts[ch]) % sec_len if ch in starts else position % sec_len
            case.symbol(ch, 0, streams[ch][position], gap=16, sec_idx=sec_idx)
    case.send()
    case.records()
    case.script.add("rd_min", "%x" % dec_reg(DEC_SLIPS), "1")
    case.final()
    return case


def l1c_codes(case):
    case.set_code(3, ldpc_code(1200, 600, 301, base=0, iter_limit=25))
    case.set_code(4, ldpc_code(548, 274, 302, base=4096, iter_limit=25))


def l1c_format():
    """L1C-like frame of 1,800 symbols on code 0's secondary index: 52 uncoded decisions, then a
    38 by 46 interleaver holding two codewords split by count."""
    return Format(align=ALIGN_SECONDARY, frame_len=1800, sec_start=0,
                  sections=[Section(SECTION_UNCODED, length=52),
                            Section(SECTION_INTERLEAVER, rows=38, columns=46, two=1, code0=3,
                                    code1=4, split=1200)])


def l1c_frames(case, ch, frames, esn0_db, first_sec=1500, gap=8):
    fmt = case.formats[5]
    built = [block_frame(case, fmt, case.rng) for _ in range(frames + 1)]
    symbols = [bit for frame, _ in built for bit in frame][first_sec:]
    values = case.values(symbols, esn0_db=esn0_db)
    case.sent_bits[ch] = built
    return [(values[position], (first_sec + position) % 1800) for position in range(len(values))]


def case_l1c(seed=14, name="dec_l1c", esn0_db=8.0):
    """L1C-like frames aligned on code 0's secondary index (1,800 chips, one symbol an epoch):
    52 uncoded decisions and the (1200, 600) and (548, 274) codewords, split by count."""
    case = DecCase(name, seed)
    case.setup(four_quad=(0,))
    l1c_codes(case)
    case.set_format(5, l1c_format())
    case.stream(0, 5, 0, 40)
    case.flush(0)
    for value, sec_idx in l1c_frames(case, 0, 2, esn0_db):
        case.symbol(0, 0, value, gap=8, sec_idx=sec_idx)
    case.send()
    case.records()
    case.counters(drops=0)
    case.final()
    return case


def case_link_rate(seed=20):
    """Link items in consecutive cycles: an L1C-like frame on channel 0, then I/NAV-like pages
    on both lobes of E5 channel 4, each update's two items back to back. No region is run
    past, so every frame must decode."""
    case = DecCase("dec_link_rate", seed)
    case.setup(four_quad=(0,))
    l1c_codes(case)
    case.set_format(5, l1c_format())
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_format(0, inav_format())
    case.stream(0, 5, 0, 40)
    case.stream(stream_of(4, 0), 0, 48, 16)
    case.stream(stream_of(4, 1), 0, 64, 16)
    case.flush(0)
    for value, sec_idx in l1c_frames(case, 0, 1, 20.0)[:300 + 1800 + 20]:
        case.symbol(0, 0, value, gap=0, sec_idx=sec_idx)
    case.flush(4)
    lobes = []
    for _ in range(2):
        frames = [block_frame(case, case.formats[0], case.rng) for _ in range(3)]
        lobes.append(case.values([bit for frame, _ in frames for bit in frame][30:]))
    for position in range(len(lobes[0])):
        case.symbol(4, 0, lobes[0][position], gap=0)
        case.symbol(4, 1, lobes[1][position], gap=0)
    case.send()
    case.records()
    case.counters(drops=0)
    case.final()
    return case


def case_low_snr(seed=15):
    """I/NAV-like pages and L1C-like frames at low symbol SNR, where hard decisions err and the
    decoders correct them."""
    case = DecCase("dec_low_snr", seed)
    case.setup(four_quad=(2,))
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_format(0, inav_format())
    l1c_codes(case)
    case.set_format(5, l1c_format())
    case.stream(0, 0, 0, 8)
    case.stream(2, 5, 64, 40)
    case.flush(0)
    case.flush(2)
    frames = [block_frame(case, case.formats[0], case.rng) for _ in range(8)]
    case.sent_bits[0] = frames
    inav = case.values([bit for frame, _ in frames for bit in frame][40:], esn0_db=1.5)
    l1c = l1c_frames(case, 2, 2, esn0_db=2.5)
    for position in range(max(len(inav), len(l1c))):
        if position < len(inav):
            case.symbol(0, 0, inav[position], gap=12)
        if position < len(l1c):
            case.symbol(2, 0, l1c[position][0], gap=4, sec_idx=l1c[position][1])
    case.send()
    case.records()
    case.counters(drops=0)
    case.final()
    case.check_decoded = True
    return case


def case_restart(seed=16):
    """Four flush items in mid-frame on channel 0, which wrap its generation, then a format
    commit in mid-frame on channel 1. Each flush abandons the partial frame."""
    case = DecCase("dec_restart", seed)
    case.setup()
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_format(0, inav_format())
    case.set_format(1, inav_format())
    case.stream(0, 0, 0, 8)
    case.stream(1, 0, 16, 8)
    fmt = case.formats[0]
    for restart in range(4):
        case.flush(0, gap=FLUSH_GAP)
        frames = [block_frame(case, fmt, case.rng) for _ in range(3)]
        values = case.values([bit for frame, _ in frames for bit in frame][60 + 20 * restart:])
        for value in values[:250 + 120 + 37 * restart]:
            case.symbol(0, 0, value, gap=16)
    case.flush(0, gap=FLUSH_GAP)
    frames = [block_frame(case, fmt, case.rng) for _ in range(3)]
    for value in case.values([bit for frame, _ in frames for bit in frame]):
        case.symbol(0, 0, value, gap=16)
    case.send()
    case.flush(1)
    frames = [block_frame(case, fmt, case.rng) for _ in range(5)]
    values = case.values([bit for frame, _ in frames for bit in frame])
    for value in values[:250 + 140]:
        case.symbol(1, 0, value, gap=16)
    case.send()
    case.script.wait(FLUSH_GAP)
    case.write(stream_cfg_reg(1), 1 | 1 << 1)
    for value in values[250 + 140:]:
        case.symbol(1, 0, value, gap=16)
    case.send()
    case.records()
    case.final()
    return case


def case_overrun(seed=17):
    """A region overwritten before its frame is copied: stream 3's long LDPC job at its
    iteration limit holds the queue while stream 0 runs past its region at a symbol every four
    cycles."""
    case = DecCase("dec_overrun", seed)
    case.setup(four_quad=(3,))
    l1c_codes(case)
    case.codes[3].iter_limit = 31
    case.set_code(3, case.codes[3])
    case.set_format(5, l1c_format())
    plain = Format(align=ALIGN_NONE, frame_len=256,
                   sections=[Section(SECTION_UNCODED, length=256)])
    case.set_format(2, plain)
    case.stream(3, 5, 64, 40)
    case.stream(0, 2, 0, 8)
    case.flush(3)
    case.flush(0)
    noise = case.values(np.zeros(1800, dtype=int), esn0_db=-20.0)
    for position in range(1800):
        case.symbol(3, 0, noise[position], gap=3, sec_idx=position)
    bits = list(case.rng.integers(0, 2, 3 * 512 + 1))
    for position, value in enumerate(case.values(bits)):
        case.symbol(0, 0, value, gap=3)
    # frames 0 to 4 are overwritten at symbols 512, 768, 1024, 1280 and 1536 while the queue
    # is held, frame 5 is kept
    case.held = True
    case.send()
    case.script.poll(REG_IRQ_RAW, IRQ_DEC_DROP, IRQ_DEC_DROP, 0x100000)
    case.records()
    case.counters(drops=5, fails=2)
    case.final()
    return case


def case_refused(seed=18):
    """Refused commits, one of each code, with the words kept and DEC_ERROR latched, and GF(64)
    code slots at and one step past each of their limits."""
    case = DecCase("dec_refused", seed)
    case.setup(four_quad=(0,))
    script = case.script
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_code(1, Code(CODE_GF64, columns=20, rows=10, iter_limit=4))
    case.set_code(2, Code(CODE_CONV, columns=100, inv1=1))
    case.set_format(0, inav_format())
    case.set_format(2, continuous_format(100, ALIGN_SECONDARY))
    bad = Format(align=ALIGN_PATTERN, frame_len=250, pattern_len=0, sections=[
        Section(SECTION_UNCODED, length=10)])
    case.set_format(3, bad)
    case.set_format(4, Format(align=ALIGN_NONE, frame_len=400, sections=[
        Section(SECTION_INTERLEAVER, rows=6, columns=20, code0=6)]))
    case.set_format(6, Format(align=ALIGN_NONE, frame_len=400, sections=[
        Section(SECTION_UNCODED, length=16),
        Section(SECTION_INTERLEAVER, rows=12, columns=20, two=1, split=120, code0=1,
                code1=6)]))
    case.set_format(7, Format(align=3, frame_len=100, sections=[Section(length=10)]))

    def refused(s, address, value, code, keep_cfg, keep_region):
        case.write(address, value)
        script.rd(dec_reg(DEC_ERROR), code | s << 8, 0x7F0F)
        script.rd(REG_IRQ_RAW, IRQ_CFG_ERROR, IRQ_CFG_ERROR)
        script.wr(REG_IRQ_STATUS, IRQ_CFG_ERROR)
        script.rd(stream_cfg_reg(s), keep_cfg)
        script.rd(stream_region_reg(s), keep_region)

    case.write(stream_region_reg(5), 0 | 0 << 16)
    refused(5, stream_cfg_reg(5), 1, DEC_ERR_REGION, 0, 0)
    case.write(stream_region_reg(5), 2040 | 12 << 16)
    refused(5, stream_cfg_reg(5), 1, DEC_ERR_REGION, 0, 2040 | 12 << 16)
    case.write(stream_region_reg(5), 0 | 6 << 16)
    refused(5, stream_cfg_reg(5), 1, DEC_ERR_REGION, 0, 6 << 16)
    case.write(stream_region_reg(5), 0 | 12 << 16)
    case.write(stream_cfg_reg(5), 1)
    refused(5, stream_region_reg(5), 0 | 6 << 16, DEC_ERR_REGION, 1, 12 << 16)
    for number in (3, 7):
        refused(5, stream_cfg_reg(5), 1 | number << 1, DEC_ERR_FORMAT, 1, 12 << 16)
    case.set_code(7, Code(CODE_LDPC, columns=300, rows=300, iter_limit=4))
    invalid = [
        Format(frame_len=0, sections=[Section(length=10)]),
        Format(frame_len=100),
        Format(frame_len=100, sections=[Section(length=0)]),
        Format(frame_len=100, sections=[Section(length=101)]),
        Format(frame_len=500, sections=[Section(SECTION_CONTINUOUS, code0=0)]),
        Format(frame_len=500, sections=[Section(SECTION_INTERLEAVER, rows=50, columns=50)]),
        Format(frame_len=500, sections=[Section(SECTION_INTERLEAVER, rows=65, columns=4,
                                                two=1, mask_split=1, code0=0, code1=0)]),
        Format(frame_len=500, sections=[Section(SECTION_INTERLEAVER, rows=20, columns=15,
                                                code0=7)]),
        Format(frame_len=500, sections=[Section(SECTION_INTERLEAVER, rows=20, columns=15,
                                                code0=5)]),
        Format(align=ALIGN_PATTERN, continuous=1, frame_len=200, pattern_len=8,
               sections=[Section(SECTION_CONTINUOUS, code0=0)]),
        Format(continuous=1, frame_len=201, sections=[Section(SECTION_CONTINUOUS, code0=0)]),
        Format(align=ALIGN_PATTERN, frame_len=100, pattern_len=25,
               sections=[Section(length=100)]),
    ]
    for fmt in invalid:
        case.set_format(7, fmt)
        refused(5, stream_cfg_reg(5), 1 | 7 << 1, DEC_ERR_FORMAT, 1, 12 << 16)
    case.write(stream_region_reg(1), 32 | 8 << 16)
    refused(1, stream_cfg_reg(1), 1 | 2 << 1, DEC_ERR_POLARITY, 0, 32 | 8 << 16)
    case.write(stream_cfg_reg(0), 0)
    case.write(stream_region_reg(0), 64 | 8 << 16)
    case.write(stream_cfg_reg(0), 1 | 2 << 1)
    script.rd(stream_cfg_reg(0), 1 | 2 << 1)
    script.rd(dec_reg(DEC_ERROR), DEC_ERR_POLARITY | 1 << 8, 0x7F0F)

    # GF(64) slots past each limit, in either codeword of a section
    gf_invalid = [(201, 100, 20), (200, 71, 20), (200, 100, 0), (200, 101, 20), (60, 60, 20),
                  (20, 0, 4), (0, 0, 4)]
    for columns, rows, iter_limit in gf_invalid:
        case.set_code(6, Code(CODE_GF64, columns=columns, rows=rows, iter_limit=iter_limit))
        for number in (4, 6):
            refused(5, stream_cfg_reg(5), 1 | number << 1, DEC_ERR_FORMAT, 1, 12 << 16)
    for columns, rows, iter_limit in ((200, 72, 1), (200, 100, 31), (20, 10, 4)):
        case.set_code(6, Code(CODE_GF64, columns=columns, rows=rows, iter_limit=iter_limit))
        for number in (4, 6, 0):
            case.write(stream_cfg_reg(5), 1 | number << 1)
            script.rd(stream_cfg_reg(5), 1 | number << 1)
    script.rd(dec_reg(DEC_ERROR), DEC_ERR_FORMAT | 5 << 8, 0x7F0F)
    script.rd(REG_IRQ_RAW, 0, IRQ_CFG_ERROR)
    script.wr(0x06FFC, 0, 2)
    case.final()
    return case


def case_burst(seed=19):
    """The worst burst of the layout build: every stream of every channel ends a frame in one
    update, each an LDPC codeword of noise that runs to its iteration limit, and the latency
    from each frame's last symbol to its record is held to 200 ms."""
    case = DecCase("dec_burst", seed)
    case.setup()
    case.set_code(3, ldpc_code(1040, 520, 303, base=0, iter_limit=31))
    fmt = Format(align=ALIGN_NONE, frame_len=1092, sections=[
        Section(SECTION_UNCODED, length=52),
        Section(SECTION_INTERLEAVER, rows=26, columns=40, code0=3)])
    case.set_format(6, fmt)
    for s in range(STREAMS):
        case.stream(s, 6, 21 * s, 21)
    for ch in range(CHANNELS):
        case.flush(ch, gap=3)
    values = {s: case.values(np.zeros(fmt.frame_len, dtype=int), esn0_db=-20.0)
              for s in range(STREAMS)}
    for position in range(fmt.frame_len):
        for ch in range(CHANNELS):
            case.symbol(ch, 0, values[stream_of(ch, 0)][position], gap=3)
            if ch >= L1_CHANNELS:
                case.symbol(ch, 1, values[stream_of(ch, 1)][position], gap=3)
    first_last = len(case.items) - STREAMS
    case.send()
    case.records(timeout=6_000_000)
    case.script.add("dec_latency", "%x" % int(0.2 * CORE_HZ), "%x" % first_last)
    case.counters(drops=0, fails=STREAMS)
    case.final()
    return case


def mask_frame(case, fmt, rng):
    """A pattern, then two convolutional codewords in a block interleaver written by rows, the
    rows whose bit of the mask is set holding codeword 1."""
    section = fmt.sections[1]
    code = case.codes[section.code0]
    infos = [list(rng.integers(0, 2, code.columns)) for _ in range(2)]
    words = [conv_encode(info, code) for info in infos]
    taken = [0, 0]
    written = [0] * (section.rows * section.columns)
    for column in range(section.columns):
        for row in range(section.rows):
            word = section.split >> row & 1
            written[row * section.columns + column] = words[word][taken[word]]
            taken[word] += 1
    return pattern_bits(fmt) + written, [pattern_bits(fmt)] + infos


def case_events(seed=22):
    """A flush while a frame is in its copy, an alignment lost after missed patterns and found
    again, and two codewords split by a row mask."""
    case = DecCase("dec_events", seed)
    case.setup()
    case.set_code(0, Code(CODE_CONV, columns=114, inv1=1))
    case.set_code(1, Code(CODE_CONV, columns=54, inv1=1))
    fmt = inav_format()
    fmt.miss_limit = 2
    case.set_format(0, fmt)
    mask_fmt = Format(align=ALIGN_PATTERN, frame_len=250, pattern_len=10, pattern=fmt.pattern,
                      miss_limit=3,
                      sections=[Section(SECTION_UNCODED, length=10),
                                Section(SECTION_INTERLEAVER, rows=8, columns=30, two=1,
                                        mask_split=1, code0=1, code1=1, split=0xA5)])
    case.set_format(1, mask_fmt)
    case.stream(0, 0, 0, 16)
    case.stream(1, 0, 16, 16)
    case.stream(2, 1, 32, 16)
    # the model decodes only where the case says, so that the flush below meets a queued frame
    # as the decoder meets a frame in its copy
    case.held = True

    # a flush 60 cycles after the pattern that confirms the first page, during its copy
    case.flush(1)
    frames = [block_frame(case, fmt, case.rng) for _ in range(2)]
    symbols = [bit for frame, _ in frames for bit in frame][:fmt.frame_len + fmt.pattern_len]
    for value in case.values(symbols):
        case.symbol(1, 0, value)
    case.flush(1, gap=60)
    case.send()
    case.script.wait(FLUSH_GAP)

    # pages 2 and 3 miss their pattern, so the alignment is lost at page 3 and found again
    case.flush(0, gap=FLUSH_GAP)
    frames = [block_frame(case, fmt, case.rng) for _ in range(7)]
    symbols = []
    for number, (bits, _) in enumerate(frames):
        if number in (2, 3):
            bits = [bits[0] ^ 1] + bits[1:]
        symbols += bits
    for value in case.values(symbols):
        case.symbol(0, 0, value)
        case.events.append(("decode",))
    case.send()

    # two codewords split by a row mask
    case.flush(2, gap=FLUSH_GAP)
    frames = [mask_frame(case, mask_fmt, case.rng) for _ in range(3)]
    symbols = [bit for frame, _ in frames for bit in frame] + pattern_bits(mask_fmt)
    for value in case.values(symbols):
        case.symbol(2, 0, value)
        case.events.append(("decode",))
    case.send()
    case.records()
    case.counters(lost=1, flushed=1, drops=0)
    case.final()
    return case


def case_reflush(seed=45):
    """Two STREAM_REGION writes of the same value to lobe 1 of E5 channel 4, the second while
    the frame completed between them is decoding, then a frame of the run after it: once queued
    during that decode, once completed after its record. Lobe 0 ends a frame of two one-symbol
    parts every third update throughout."""
    case = DecCase("dec_reflush", seed)
    case.setup()
    limit = 20
    case.set_code(3, ldpc_code(128, 64, 304, base=0, iter_limit=limit))
    case.set_format(0, Format(align=ALIGN_NONE, frame_len=3, sections=[
        Section(SECTION_UNCODED, length=1), Section(SECTION_UNCODED, length=1)]))
    case.set_format(1, Format(align=ALIGN_NONE, frame_len=128, sections=[
        Section(SECTION_INTERLEAVER, rows=1, columns=128, code0=3)]))
    ch = 4
    lobe1 = stream_of(ch, 1)
    region = 16 | 5 << 16
    case.stream(stream_of(ch, 0), 0, 0, 8)
    case.stream(lobe1, 1, 16, 5)
    case.flush(ch)
    case.sent_bits[ch] = []

    def updates(values):
        for value in values:
            case.symbol(ch, 0, case.values(case.rng.integers(0, 2, 1))[0], gap=24)
            case.symbol(ch, 1, value, gap=0)

    def clean_frame():
        frame = block_frame(case, case.formats[1], case.rng)
        case.sent_bits[ch].append(frame)
        return case.values(frame[0])

    def flushes(mark):
        # first flush and the frame between
        case.write(stream_region_reg(lobe1), region)
        updates(case.values(np.zeros(128, dtype=int), esn0_db=-20.0))
        last_index = case.index[(ch, 1)]
        case.send()

        # The second flush waits 2,000 cycles, so it lands well after the copy of the
        # 128-symbol frame and long before the record of its codeword of noise, which runs to
        # its limit of 20 iterations. The host never holds a record back, so only the decode
        # can keep it in the decoder, and a flush within the front's latency of the end of a
        # copy may go either way.
        case.script.wait(2000)
        case.script.rd(stream_status_reg(lobe1), 1 << 16, 0xFFFF0000)
        case.write(stream_region_reg(lobe1), region)
        case.mark(mark)
        case.script.rd(stream_status_reg(lobe1), 0, 0xFFFF0000)
        return last_index

    # run 0
    updates(clean_frame())
    case.send()
    case.records_so_far()

    # run after flush B sent at once, its frame 0 queued behind the decode
    between = [flushes(0)]
    updates(np.concatenate([clean_frame(), case.values(case.rng.integers(0, 2, 40))]))
    case.send()
    case.records_so_far()

    # run after flush B sent once the record of the frame between has been written
    between.append(flushes(1))
    case.records_so_far()
    updates(clean_frame())
    case.send()

    records = case.expected()
    fields = [record_fields(record) for record in records]
    lobe1_frames = [entry["frame"] for entry in fields if entry["ch"] == ch and entry["flags"] & 1]
    gf_require(case, lobe1_frames == [0] * 5, "want five lobe 1 records, each of frame 0, not %s"
               % lobe1_frames)
    case.records()
    for mark, last_index in enumerate(between):
        found = [number for number, entry in enumerate(fields)
                 if entry["ch"] == ch and entry["flags"] & 1 and entry["last_index"] == last_index]
        gf_require(case, len(found) == 1, "no single record of the frame between the flushes")
        entry = fields[found[0]]
        gf_require(case, not entry["syndrome_zero"] and entry["iterations"] == limit,
                   "the frame between the flushes must run to its iteration limit")
        case.written_after(found[0], mark)
    case.counters(frames=case.model.counters["frames"], flushed=0, drops=0, fails=2)
    case.final()
    case.check_decoded = True
    return case


# GF(64) frames
B1C_ROWS = sum(1 << row for row in range(2, 35, 3))
B2A_PATTERN = [0xE24DE8 >> (23 - j) & 1 for j in range(24)]


def b1c_codes(case, iter_limit=20):
    case.set_code(2, gf_code(200, 100, 4011, base=6144, iter_limit=iter_limit))
    case.set_code(3, gf_code(88, 44, 4012, base=6656, iter_limit=iter_limit))


def b1c_format():
    """B1C-like frame of 1,800 symbols on code 0's secondary index: 72 uncoded symbols, then a
    36 by 48 interleaver written by columns with the (88, 44) codeword in every third row from
    row 2 and the (200, 100) codeword in the other 25."""
    return Format(align=ALIGN_SECONDARY, frame_len=1800, sec_start=0, sections=[
        Section(SECTION_UNCODED, length=72),
        Section(SECTION_INTERLEAVER, rows=36, columns=48, by_columns=1, two=1, mask_split=1,
                code0=2, code1=3, split=B1C_ROWS)])


def b2a_code(case, iter_limit=20):
    case.set_code(4, gf_code(96, 48, 4013, base=7168, iter_limit=iter_limit))


def b2a_format():
    """B2a-like frame of 600 symbols found by its 24-symbol pattern, then one (96, 48)
    codeword in a single-row interleaver."""
    return Format(align=ALIGN_PATTERN, frame_len=600, pattern_len=24,
                  pattern=pattern_value(B2A_PATTERN), miss_limit=3, sections=[
                      Section(SECTION_UNCODED, length=24),
                      Section(SECTION_INTERLEAVER, rows=1, columns=576, code0=4)])


@dataclass
class GfStream:
    fmt: Format
    built: list
    symbols: list
    values: list
    skip: int
    invert: bool
    first_index: int

    def frame_start(self, last_index):
        """Built frame and position in `symbols` of the frame whose last symbol carried the link
        index `last_index`."""
        start = (last_index - self.first_index) // INDEX_STEP - self.fmt.frame_len + 1
        built, offset = divmod(start + self.skip, self.fmt.frame_len)
        if offset:
            raise SystemExit("a frame starts %d symbols into a frame sent" % offset)
        return built, start


def gf_frames(case, ch, lobe, number, frames, esn0_db, skip, invert=False, spoiled=()):
    """Link values of a stream of format `number`: the last symbols of one frame from `skip`,
    then `frames` whole frames. The codeword parts named in `spoiled` as (frame, part) pairs
    are sent as random symbols, so they cannot decode. The values must be the next symbols of
    the stream on the link."""
    fmt = case.formats[number]
    built = [block_frame(case, fmt, case.rng) for _ in range(frames + 1)]
    positions = part_positions(fmt)
    for frame, part in spoiled:
        symbols, _ = built[frame]
        for position in positions[part]:
            symbols[position] = int(case.rng.integers(0, 2))
    symbols = [bit for frame, _ in built for bit in frame][skip:]
    values = case.values(symbols, esn0_db=esn0_db, invert=invert)
    first_index = case.index.get((ch, lobe), 1000 * (ch + 1)) + INDEX_STEP
    case.gf_streams[(ch, lobe)] = GfStream(fmt, built, symbols, values, skip, invert,
                                           first_index)
    case.sent_bits.setdefault(ch, []).extend(built)
    return values


def gf_tally(case, records):
    """Sort every GF(64) record of a tracked stream by outcome: decoded with no hard-decision
    error in its share, decoded with errors corrected, failed, or decoded to other bits than
    those sent."""
    tally = dict(clean=[], corrected=[], failed=[], wrong=[])
    for record in records:
        fields = record_fields(record)
        stream = case.gf_streams.get((fields["ch"], fields["flags"] & 1))
        if fields["kind"] != KIND_GF64 or stream is None:
            continue
        built, start = stream.frame_start(fields["last_index"])
        errors = 0
        for position in part_positions(stream.fmt)[fields["part"]]:
            hard = int(stream.values[start + position] < 0) ^ int(stream.invert)
            errors += hard != stream.symbols[start + position]
        key = (fields["ch"], fields["flags"] & 1, fields["frame"], fields["part"])
        entry = (key, errors, fields["iterations"])
        if not fields["syndrome_zero"]:
            tally["failed"].append(entry)
        elif record_data(record) != stream.built[built][1][fields["part"]]:
            tally["wrong"].append(entry)
        elif errors:
            tally["corrected"].append(entry)
        else:
            tally["clean"].append(entry)
    print("%s: GF(64) codewords %s" % (case.name, ", ".join(
        "%d %s" % (len(entries), name) for name, entries in tally.items())))
    return tally


def gf_require(case, condition, message):
    if not condition:
        raise SystemExit("%s: %s" % (case.name, message))


def gf_close(case, drops=0, timeout=RECORD_TIMEOUT):
    """Expected records now, so that DEC_FAILS is read against the model's count."""
    records = case.expected()
    case.records(timeout=timeout)
    case.counters(drops=drops, fails=case.model.counters["fails"])
    return records


def case_b1c(seed=40):
    """B1C-like frames on two L1 channels, aligned on code 0's secondary index and joined at
    different points of a frame, with polarity known and moderate noise."""
    case = DecCase("dec_b1c", seed)
    case.setup(four_quad=(0, 1))
    b1c_codes(case)
    case.set_format(1, b1c_format())
    case.stream(0, 1, 0, 128)
    case.stream(1, 1, 128, 128)
    skips = {0: 1500, 1: 620}
    streams = {}
    for ch, skip in skips.items():
        case.flush(ch)
        streams[ch] = gf_frames(case, ch, 0, 1, 3, 4.0, skip)
    for position in range(max(len(values) for values in streams.values())):
        for ch, values in streams.items():
            if position < len(values):
                case.symbol(ch, 0, values[position], gap=8,
                            sec_idx=(skips[ch] + position) % 1800)
    case.send()
    records = gf_close(case)
    tally = gf_tally(case, records)
    gf_require(case, len(tally["clean"]) + len(tally["corrected"]) == 12
               and len(tally["corrected"]) > 0, "want 12 codewords decoded, some with errors")
    case.final()
    return case


def case_b2a(seed=41):
    """B2a-like frames on lobe 0 of two E5 channels, each joined in mid-frame so that the
    pattern search runs: channel 4 with polarity known, channel 5 with polarity unknown and
    every symbol inverted."""
    case = DecCase("dec_b2a", seed)
    case.setup()
    b2a_code(case)
    case.set_format(0, b2a_format())
    case.stream(stream_of(4, 0), 0, 0, 64)
    case.stream(stream_of(5, 0), 0, 64, 64)
    streams = {}
    for ch, skip in ((4, 250), (5, 77)):
        case.flush(ch)
        streams[ch] = gf_frames(case, ch, 0, 0, 6, 4.0, skip, invert=ch == 5)
    for position in range(max(len(values) for values in streams.values())):
        for ch, values in streams.items():
            if position < len(values):
                case.symbol(ch, 0, values[position], polarity=int(ch == 4), gap=8)
    case.send()
    records = gf_close(case)
    tally = gf_tally(case, records)
    gf_require(case, len(tally["clean"]) + len(tally["corrected"]) == 12
               and len(tally["corrected"]) > 0, "want 12 codewords decoded, some with errors")
    case.counters(lost=0)
    case.script.rd(stream_status_reg(stream_of(5, 0)), 0x3, 0x3)
    case.final()
    return case


def case_gf_low_snr(seed=42):
    """B1C-like frames on an L1 channel and B2a-like frames on an E5 channel at low symbol SNR,
    where hard decisions err and the decoder corrects them."""
    case = DecCase("dec_gf_low_snr", seed)
    case.setup(four_quad=(2,))
    b1c_codes(case)
    b2a_code(case)
    case.set_format(1, b1c_format())
    case.set_format(0, b2a_format())
    case.stream(2, 1, 0, 128)
    case.stream(stream_of(6, 0), 0, 128, 128)
    case.flush(2)
    case.flush(6)
    b1c = gf_frames(case, 2, 0, 1, 3, 1.0, 1200)
    b2a = gf_frames(case, 6, 0, 0, 8, 1.0, 333)
    for position in range(max(len(b1c), len(b2a))):
        if position < len(b1c):
            case.symbol(2, 0, b1c[position], gap=8, sec_idx=(1200 + position) % 1800)
        if position < len(b2a):
            case.symbol(6, 0, b2a[position], gap=8)
    case.send()
    records = gf_close(case)
    tally = gf_tally(case, records)
    gf_require(case, not tally["wrong"], "a codeword decoded to other bits than those sent")
    gf_require(case, len(tally["corrected"]) >= 4,
               "want at least four codewords decoded with hard-decision errors")
    case.final()
    return case


def case_gf_fail(seed=43):
    """GF(64) codewords that end at a low iteration limit with a nonzero syndrome, beside
    codewords of the same frames or stream that decode: on an L1 channel the first codeword of
    one frame and the second of another, on an E5 channel two frames of five. A second E5
    channel at low SNR and a limit of 2 has codewords that decode in their last iteration,
    which are not counted as fails."""
    case = DecCase("dec_gf_fail", seed)
    case.setup(four_quad=(0,))
    b1c_codes(case, iter_limit=3)
    b2a_code(case, iter_limit=5)
    # slot 5 shares slot 4's list with a limit of 2
    case.set_code(5, Code(CODE_GF64, columns=96, rows=48, base=7168, iter_limit=2,
                          gf=case.codes[4].gf))
    case.set_format(1, b1c_format())
    case.set_format(0, b2a_format())
    fmt = b2a_format()
    fmt.align, fmt.pattern_len, fmt.pattern = ALIGN_NONE, 0, 0
    fmt.sections[1].code0 = 5
    case.set_format(2, fmt)
    case.stream(0, 1, 0, 128)
    case.stream(stream_of(4, 0), 0, 128, 64)
    case.stream(stream_of(5, 0), 2, 192, 64)
    for ch in (0, 4, 5):
        case.flush(ch)
    b1c = gf_frames(case, 0, 0, 1, 2, 8.0, 1000, spoiled=((1, 1), (2, 2)))
    b2a = gf_frames(case, 4, 0, 0, 5, 8.0, 100, spoiled=((2, 1), (4, 1)))
    low = gf_frames(case, 5, 0, 2, 6, 0.0, 0)
    for position in range(max(len(b1c), len(b2a), len(low))):
        if position < len(b1c):
            case.symbol(0, 0, b1c[position], gap=8, sec_idx=(1000 + position) % 1800)
        if position < len(b2a):
            case.symbol(4, 0, b2a[position], gap=8)
        if position < len(low):
            case.symbol(5, 0, low[position], gap=8)
    case.send()
    records = gf_close(case)
    tally = gf_tally(case, records)
    failed = sorted(key for key, _, _ in tally["failed"] if key[0] != 5)
    gf_require(case, failed == [(0, 0, 0, 1), (0, 0, 1, 2), (4, 0, 1, 1), (4, 0, 3, 1)],
               "want exactly the spoiled codewords to fail, not %s" % failed)
    limits = {0: 3, 4: 5, 5: 2}
    gf_require(case, all(iterations == limits[key[0]] for key, _, iterations in tally["failed"]),
               "a failed codeword stopped before its limit")
    last = [key for key, _, iterations in tally["corrected"] if key[0] == 5 and iterations == 2]
    gf_require(case, last and len(tally["failed"]) > 4,
               "want codewords at the limit of 2 that decode in their last iteration and some "
               "that fail")
    gf_require(case, case.model.counters["fails"] == len(tally["failed"]) and not tally["wrong"],
               "want a fail counted for each failed codeword and no codeword decoded wrong")
    case.final()
    return case


def case_gf_burst(seed=44):
    """The worst burst of the layout build on GF(64) codes: every L1 stream ends a B1C-like
    frame and every E5 stream a B2a-like frame in one update, every codeword noise that runs to
    the iteration limit of 20. Each record is held to 200 ms after its frame's last symbol, and
    the gaps between records give the engine's time per codeword."""
    case = DecCase("dec_gf_burst", seed)
    case.setup(four_quad=tuple(range(L1_CHANNELS)))
    b1c_codes(case)
    b2a_code(case)
    case.set_format(1, b1c_format())
    case.set_format(0, b2a_format())
    b1c = [stream_of(ch, 0) for ch in range(L1_CHANNELS)]
    b2a = [stream_of(ch, lobe) for ch in range(L1_CHANNELS, CHANNELS) for lobe in (0, 1)]
    for s in b1c:
        case.stream(s, 1, 32 * s, 32)
    for s in b2a:
        case.stream(s, 0, 32 * s, 32)
    for ch in range(CHANNELS):
        case.flush(ch, gap=3)

    # a B2a-like stream is aligned by a clean frame ahead of its burst frame, whose pattern
    # confirms the clean one
    fmt = case.formats[0]
    values = {}
    for s in b1c:
        values[s] = case.values(np.zeros(1800, dtype=int), esn0_db=-20.0)
    for s in b2a:
        frames = [block_frame(case, fmt, case.rng)[0] for _ in range(2)]
        values[s] = np.concatenate([case.values(frames[0] + frames[1][:24]),
                                    case.values(np.zeros(576, dtype=int), esn0_db=-20.0)])
    lead = 1800 - 1200
    for position in range(1800):
        # the first frames of the B2a-like streams are decoded before the burst
        gap = 400_000 if position == lead + 624 else 3
        for ch in range(CHANNELS):
            for lobe in (0, 1) if ch >= L1_CHANNELS else (0,):
                s = stream_of(ch, lobe)
                if s in b2a and position < lead:
                    continue
                offset = position - lead if s in b2a else position
                case.symbol(ch, lobe, values[s][offset], gap=gap, sec_idx=position)
                gap = 3
    case.send()
    records = gf_close(case, timeout=15_000_000)
    failed = sum(1 for record in records
                 if record_fields(record)["kind"] == KIND_GF64
                 and not record_fields(record)["syndrome_zero"])
    gf_require(case, failed == 2 * len(b1c) + len(b2a),
               "want every burst codeword at its limit, %d are" % failed)
    case.frame_latency(int(0.2 * CORE_HZ))
    case.final()
    return case


CASES = {"inav": case_inav, "e5": case_e5, "continuous": case_continuous, "l1c": case_l1c,
         "low_snr": case_low_snr, "restart": case_restart, "overrun": case_overrun,
         "refused": case_refused, "burst": case_burst, "link_rate": case_link_rate,
         "events": case_events, "b1c": case_b1c, "b2a": case_b2a,
         "gf_low_snr": case_gf_low_snr, "gf_fail": case_gf_fail, "gf_burst": case_gf_burst,
         "reflush": case_reflush}


def check_decoded(case, records):
    """Where the model's records say a part decoded, its bits must be the bits sent."""
    if not getattr(case, "check_decoded", False):
        return
    sent = {}
    for ch, frames in case.sent_bits.items():
        for _, parts in frames:
            for part in parts:
                sent.setdefault(ch, []).append(part)
    problems = 0
    for record in records:
        fields = record_fields(record)
        data = record_data(record)
        if fields["kind"] == 2 and not fields["syndrome_zero"]:
            continue
        if fields["kind"] == 0:
            continue
        if not any(data == list(part) for part in sent.get(fields["ch"], [])):
            problems += 1
    if problems:
        raise SystemExit("%s: %d decoded parts differ from the bits sent" % (case.name, problems))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=None)
    args = parser.parse_args(argv)
    out = args.out or str(ROOT / "dv" / "tests" / "cases" / "dec" / args.case)
    command = "dv/tests/top/gen_dec.py --case %s" % args.case
    case = CASES[args.case]()
    case.script.add("final", "%x" % 0x1000)
    records = case.write_files(out, command)
    check_decoded(case, records)
    print("%s: %d link items, %d expected decoder records" % (args.case, len(case.items),
                                                              len(records)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Transaction-level model of the symbol decoder: registers, stream fronts on the symbol link,
the job queue, section decoding and decoded-frame records."""

import os
import re
from collections import deque
from dataclasses import dataclass, field

from dv.model import dec
from dv.model import gf64
from dv.model.packing import Package

DEC_PKG_PATH = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "dec", "rb_dec_pkg.sv")

REC_TYPE_DEC = 5
INDEX_MASK = (1 << 42) - 1
COUNTER_MASK = (1 << 32) - 1
FRAME_MASK = 0xFFFF
CODE_ENTRIES = 8192
CODE_MEM_BASE = 0x8000
BEAT_BITS = 128
RECORD_BEATS = 8
WORD_SYMBOLS = 64
REGION_SLACK = 192
MISS_MAX = 15

ALIGN_NONE, ALIGN_PATTERN, ALIGN_SECONDARY = 0, 1, 2
SECTION_UNCODED, SECTION_INTERLEAVER, SECTION_CONTINUOUS = 0, 1, 2
CODE_NONE, CODE_CONV, CODE_LDPC, CODE_GF64 = 0, 1, 2, 3
KIND_UNCODED, KIND_CONV, KIND_LDPC, KIND_GF64 = 0, 1, 2, 3
DEC_OK, DEC_ERR_REGION, DEC_ERR_FORMAT, DEC_ERR_POLARITY = 0, 1, 2, 3

FLAG_LOBE, FLAG_LAST, FLAG_INVERTED, FLAG_POLARITY = 1, 2, 4, 8
FLAG_MISSED, FLAG_PHASE, FLAG_SLIP, FLAG_CONTINUOUS = 16, 32, 64, 128

# register words
DEC_INFO, DEC_ERROR = 0x000, 0x001
COUNTERS = ("frames", "drops", "flushed", "lost", "fails", "slips")
COUNTER_BASE = 0x002
FORMAT_BASE, CODE_BASE, STREAM_BASE = 0x040, 0x0C0, 0x100
UNIT_WORDS = 0x400

FORMAT_MASKS = [0xF31FFFF7, 0x00FFFFFF, 0xFFFF07FF, 0] \
    + [0x00FFF7FF, 0x0FFF0FFF, 0xFFFFFFFF, 0xFFFFFFFF] * 3
CODE_MASKS = [0x0003FFFF, 0x03FF07FF, 0x001F1FFF]
STREAM_CFG_MASK, STREAM_REGION_MASK, CODE_MEM_MASK = 0xF, 0x0FFF07FF, 0x3FFFF


def dec_package():
    """Struct layouts of both packages, for checks of the record and register fields."""
    package = Package()
    with open(DEC_PKG_PATH) as handle:
        text = handle.read()
    text = re.sub(r"//[^\n]*", "", text)
    for statement in package._statements(text):
        package._parse(statement)
    return package


# register fields

def format_words(align=ALIGN_NONE, continuous=0, frame_len=0, pattern_len=0, sections=(),
                 miss_limit=0, pattern=0, sec_start=0, slip_cost=0, slip_windows=0):
    """The 16 words of a format; each section is a dict of section_words' arguments."""
    words = [align & 3 | (continuous & 1) << 2 | (frame_len & 0xFFF) << 4
             | (pattern_len & 31) << 16 | (len(sections) & 3) << 24 | (miss_limit & 15) << 28,
             pattern & 0xFFFFFF,
             sec_start & 0x7FF | (slip_cost & 0xFFF) << 16 | (slip_windows & 15) << 28,
             0]
    for index in range(3):
        words += section_words(**sections[index]) if index < len(sections) else [0] * 4
    return words


def section_words(kind=SECTION_UNCODED, by_columns=0, two=0, mask_split=0, code0=0, code1=0,
                  length=0, rows=0, columns=0, split=0):
    return [kind & 3 | (by_columns & 1) << 2 | (two & 1) << 3 | (mask_split & 1) << 4
            | (code0 & 7) << 5 | (code1 & 7) << 8 | (length & 0xFFF) << 12,
            rows & 0xFFF | (columns & 0xFFF) << 16,
            split & COUNTER_MASK, split >> 32 & COUNTER_MASK]


def code_words(code_type=CODE_NONE, g0=0, g1=0, inv0=0, inv1=0, columns=0, rows=0, base=0,
               iter_limit=0):
    return [code_type & 3 | (g0 & 0x7F) << 2 | (g1 & 0x7F) << 9 | (inv0 & 1) << 16
            | (inv1 & 1) << 17,
            columns & 0x7FF | (rows & 0x3FF) << 16,
            base & 0x1FFF | (iter_limit & 31) << 16]


def code_memory_entries(rows):
    """Code memory words of a parity-check matrix given as row lists."""
    return [column | (index == len(row) - 1) << 11 for row in rows
            for index, column in enumerate(row)]


def format_fields(words):
    word0, word1, word2 = words[0], words[1], words[2]
    sections = []
    for index in range(3):
        ctrl, dims, low, high = words[4 + 4 * index:8 + 4 * index]
        sections.append({"kind": ctrl & 3, "by_columns": ctrl >> 2 & 1, "two": ctrl >> 3 & 1,
                         "mask_split": ctrl >> 4 & 1, "code0": ctrl >> 5 & 7,
                         "code1": ctrl >> 8 & 7, "length": ctrl >> 12 & 0xFFF,
                         "rows": dims & 0xFFF, "columns": dims >> 16 & 0xFFF,
                         "split": low | high << 32})
    return {"align": word0 & 3, "continuous": word0 >> 2 & 1, "frame_len": word0 >> 4 & 0xFFF,
            "pattern_len": word0 >> 16 & 31, "sections": word0 >> 24 & 3,
            "miss_limit": word0 >> 28 & 15, "pattern": word1 & 0xFFFFFF,
            "sec_start": word2 & 0x7FF, "slip_cost": word2 >> 16 & 0xFFF,
            "slip_windows": word2 >> 28 & 15, "section": sections}


def code_fields(words):
    word0, word1, word2 = words[0], words[1], words[2]
    return {"code_type": word0 & 3, "g0": word0 >> 2 & 0x7F, "g1": word0 >> 9 & 0x7F,
            "inv0": word0 >> 16 & 1, "inv1": word0 >> 17 & 1, "columns": word1 & 0x7FF,
            "rows": word1 >> 16 & 0x3FF, "base": word2 & 0x1FFF, "iter_limit": word2 >> 16 & 31}


def section_symbols(section):
    if section["kind"] == SECTION_UNCODED:
        return section["length"]
    return section["rows"] * section["columns"]


def code_valid(code):
    if code["code_type"] == CODE_CONV:
        return 0 < code["columns"] <= dec.VIT_BLOCK_BITS_MAX
    if code["code_type"] == CODE_LDPC:
        n, m = code["columns"], code["rows"]
        return (0 < n <= 1200 and 0 < m <= 600 and m < n and n - m <= 768
                and code["iter_limit"] > 0)
    if code["code_type"] == CODE_GF64:
        n, m = code["columns"], code["rows"]
        return (0 < n <= gf64.GF_COLUMNS_MAX and 0 < m <= gf64.GF_ROWS_MAX and m < n
                and n - m <= gf64.GF_INFO_MAX and code["iter_limit"] > 0)
    return False


def format_valid(fmt, codes):
    """`codes` holds the fields of the eight code slots."""
    if not 0 < fmt["frame_len"] <= 2048 or fmt["align"] == 3:
        return False
    if fmt["align"] == ALIGN_PATTERN and not 0 < fmt["pattern_len"] <= min(24, fmt["frame_len"]):
        return False
    sections = fmt["section"][:fmt["sections"]]

    if fmt["continuous"]:
        return (fmt["align"] != ALIGN_PATTERN and fmt["sections"] == 1
                and sections[0]["kind"] == SECTION_CONTINUOUS
                and codes[sections[0]["code0"]]["code_type"] == CODE_CONV
                and fmt["frame_len"] % 2 == 0
                and 2 * dec.VIT_WINDOW_MIN <= fmt["frame_len"] <= 2 * dec.VIT_WINDOW_MAX)

    if not sections:
        return False
    total = 0
    for section in sections:
        if section["kind"] == SECTION_UNCODED:
            if not 0 < section["length"] <= 768:
                return False
        elif section["kind"] == SECTION_INTERLEAVER:
            size = section["rows"] * section["columns"]
            if not 0 < size <= 2048:
                return False
            if section["mask_split"] and section["rows"] > 64:
                return False
            slots = [section["code0"]] + ([section["code1"]] if section["two"] else [])
            if not all(code_valid(codes[slot]) for slot in slots):
                return False
        else:
            return False
        total += section_symbols(section)
    return total <= fmt["frame_len"]


def interleaver_order(rows, columns, by_columns):
    """Section symbol indices in read order."""
    if by_columns:
        return [column * rows + row for row in range(rows) for column in range(columns)]
    return [row * columns + column for column in range(columns) for row in range(rows)]


def codeword_shares(section):
    """Section symbol indices of each codeword, in read order."""
    rows, columns = section["rows"], section["columns"]
    order = interleaver_order(rows, columns, section["by_columns"])
    if not section["two"]:
        return [order]
    if not section["mask_split"]:
        split = section["split"] & 0xFFF
        return [order[:split], order[split:]]
    shares = [[], []]
    for index in order:
        row = index % rows if section["by_columns"] else index // columns
        shares[section["split"] >> row & 1].append(index)
    return shares


# records

def record_beats(ch, gen, seq, flags, last_index, part, kind, frame, bits, codeword=0,
                 format_index=0, section=0, syndrome_zero=0, iterations=0, cost=0):
    length = RECORD_BEATS
    header = REC_TYPE_DEC | ch << 8 | gen << 16 | length << 18 | (seq & 0xFFFF) << 22 \
        | flags << 56
    beats = [header | (last_index & INDEX_MASK) << 64 | part << 106 | kind << 110
             | (frame & FRAME_MASK) << 112,
             len(bits) | codeword << 12 | format_index << 13 | section << 16
             | syndrome_zero << 32 | iterations << 33 | min(cost, 0xFFFF) << 48]
    for start in range(0, len(bits), BEAT_BITS):
        beats.append(sum(bit << index for index, bit in enumerate(bits[start:start + BEAT_BITS])))
    return beats + [0] * (length - len(beats))


def parse_record(beats):
    head, part = beats[0], beats[1]
    count = part & 0x3FF
    data = [beats[2 + index // BEAT_BITS] >> index % BEAT_BITS & 1 for index in range(count)]
    flags = head >> 56 & 0xFF
    return {"rec_type": head & 15, "ch": head >> 8 & 0x7F, "gen": head >> 16 & 3,
            "length": head >> 18 & 15, "seq": head >> 22 & 0xFFFF, "flags": flags,
            "lobe": flags & 1, "last": flags >> 1 & 1, "inverted": flags >> 2 & 1,
            "polarity": flags >> 3 & 1, "pattern_missed": flags >> 4 & 1,
            "phase": flags >> 5 & 1, "slip": flags >> 6 & 1, "continuous": flags >> 7 & 1,
            "last_index": head >> 64 & INDEX_MASK, "part": head >> 106 & 15,
            "kind": head >> 110 & 3, "frame": head >> 112 & FRAME_MASK, "bits": count,
            "codeword": part >> 12 & 1, "format": part >> 13 & 7, "section": part >> 16 & 3,
            "syndrome_zero": part >> 32 & 1, "iterations": part >> 33 & 31,
            "cost": part >> 48 & 0xFFFF, "data": data,
            "reserved": (head >> 4 & 15) | (head >> 15 & 1) | (head >> 38 & 0x3FFFF)
            | (part >> 10 & 3) | (part >> 18 & 0x3FFF) | (part >> 38 & 0x3FF)
            | (part >> 64) | (beats[-1] >> (count - 1) % BEAT_BITS + 1 if count else 0)}


# stream state

@dataclass
class Job:
    stream: int
    epoch: int
    frame: int
    format_index: int
    base: int
    size: int
    start: int
    last_t: int
    index: int
    gen: int
    polarity: int
    inverted: int = 0
    pattern_missed: int = 0
    window: bool = False
    dropped: bool = False


@dataclass
class Stream:
    cfg: int = 0
    region: int = 0
    epoch: int = 0
    count: int = 0
    mean: int = None
    history: int = 0
    state: str = "search"
    candidate: int = 0
    inverted: int = 0
    frame_start: int = None
    skip_check: bool = False
    misses: int = 0
    frame_missed: int = 0
    frame_number: int = 0
    next_window: int = 0
    undecoded: deque = field(default_factory=deque)
    link: dict = field(default_factory=dict)
    phase: int = 0
    saved: list = field(default_factory=lambda: [0] * dec.VIT_STATES)
    poor: int = 0
    slip_pending: int = 0

    @property
    def enable(self):
        return self.cfg & 1

    @property
    def format_index(self):
        return self.cfg >> 1 & 7

    @property
    def base(self):
        return self.region & 0x7FF

    @property
    def size(self):
        return self.region >> 16 & 0xFFF


class DecoderModel:
    """The model has no clock. Jobs are decoded in queue order and, with `auto_decode`, each
    one as soon as it is made, before the next link item.

    Without timing the model cannot order a copy against link items, so these outcomes depend
    on the decoder's latency: an overwrite of a queued or copying frame, a full queue, and a
    flush that meets a queued job. A test that runs with `auto_decode` must keep the decoder
    clear of them (a region and item spacing that cover the latency, no flush of a stream
    while its frame may still be queued, fewer than JOBS frames outstanding). A test of those
    cases turns `auto_decode` off and calls decode_next where the design is known to take the
    job. The continuous pair phase and saved metrics are read when a window is decoded."""

    def __init__(self, l1_channels=4, e5_channels=4, mem_words=256, jobs=16, auto_decode=True):
        self.l1_channels = l1_channels
        self.e5_channels = e5_channels
        self.channels = l1_channels + e5_channels
        self.streams_count = self.channels + e5_channels
        self.mem_words = mem_words
        self.jobs = jobs
        self.auto_decode = auto_decode
        self.reset()

    def reset(self):
        self.formats = [[0] * 16 for _ in range(8)]
        self.codes = [[0] * 3 for _ in range(8)]
        self.code_memory = [0] * CODE_ENTRIES
        self.streams = [Stream() for _ in range(self.streams_count)]
        self.memory = [0] * (self.mem_words * WORD_SYMBOLS)
        self.queue = deque()
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.error = 0
        self.four_quad = [0] * self.channels
        self.seq = [0] * self.channels
        self.records = []
        self.irq_drop = 0
        self.irq_cfg_error = 0

    # stream numbering

    def stream_of(self, ch, lobe):
        if ch >= self.channels:
            return None
        if not lobe:
            return ch
        if ch < self.l1_channels:
            return None
        return self.channels + ch - self.l1_channels

    def channel_of(self, stream):
        if stream < self.channels:
            return stream, 0
        return stream - self.channels + self.l1_channels, 1

    def format_of(self, index):
        return format_fields(self.formats[index])

    def code_slots(self):
        return [code_fields(words) for words in self.codes]

    # registers

    def reg_read(self, word):
        """(value, ok); ok False is an error answer."""
        if CODE_MEM_BASE <= word < CODE_MEM_BASE + CODE_ENTRIES:
            return self.code_memory[word - CODE_MEM_BASE], True
        if word == DEC_INFO:
            return self.streams_count | self.mem_words << 8 | (self.jobs & 0xFF) << 20, True
        if word == DEC_ERROR:
            return self.error, True
        if COUNTER_BASE <= word < COUNTER_BASE + len(COUNTERS):
            return self.counters[COUNTERS[word - COUNTER_BASE]], True
        if FORMAT_BASE <= word < CODE_BASE:
            offset = word - FORMAT_BASE
            return self.formats[offset // 16][offset % 16], True
        if CODE_BASE <= word < STREAM_BASE and (word - CODE_BASE) % 4 < 3:
            offset = word - CODE_BASE
            return self.codes[offset // 4][offset % 4], True
        if STREAM_BASE <= word < STREAM_BASE + 4 * self.streams_count:
            stream = self.streams[(word - STREAM_BASE) // 4]
            which = (word - STREAM_BASE) % 4
            if which == 0:
                return stream.cfg, True
            if which == 1:
                return stream.region, True
            if which == 2:
                return self.status(stream), True
        return 0, False

    def reg_write(self, word, value):
        """True for an OKAY answer."""
        value &= COUNTER_MASK
        if CODE_MEM_BASE <= word < CODE_MEM_BASE + CODE_ENTRIES:
            self.code_memory[word - CODE_MEM_BASE] = value & CODE_MEM_MASK
            return True
        if word <= COUNTER_BASE + len(COUNTERS) - 1:
            return True
        if FORMAT_BASE <= word < CODE_BASE:
            offset = word - FORMAT_BASE
            self.formats[offset // 16][offset % 16] = value & FORMAT_MASKS[offset % 16]
            return True
        if CODE_BASE <= word < STREAM_BASE and (word - CODE_BASE) % 4 < 3:
            offset = word - CODE_BASE
            self.codes[offset // 4][offset % 4] = value & CODE_MASKS[offset % 4]
            return True
        if STREAM_BASE <= word < STREAM_BASE + 4 * self.streams_count:
            index = (word - STREAM_BASE) // 4
            which = (word - STREAM_BASE) % 4
            if which == 0:
                self.commit(index, value & STREAM_CFG_MASK, self.streams[index].region)
            elif which == 1:
                self.commit(index, self.streams[index].cfg, value & STREAM_REGION_MASK)
            return which < 3
        return False

    def commit_check(self, index, cfg, region):
        if not cfg & 1:
            return DEC_OK
        fmt = self.format_of(cfg >> 1 & 7)
        base, size = region & 0x7FF, region >> 16 & 0xFFF
        if size == 0 or base + size > self.mem_words \
                or WORD_SYMBOLS * size < fmt["frame_len"] + REGION_SLACK:
            return DEC_ERR_REGION
        if not format_valid(fmt, self.code_slots()):
            return DEC_ERR_FORMAT
        ch, _ = self.channel_of(index)
        if fmt["align"] == ALIGN_SECONDARY and not self.four_quad[ch]:
            return DEC_ERR_POLARITY
        return DEC_OK

    def commit(self, index, cfg, region):
        code = self.commit_check(index, cfg, region)
        if code != DEC_OK:
            self.error = code | index << 8
            self.irq_cfg_error += 1
            return False
        stream = self.streams[index]
        stream.cfg, stream.region = cfg, region
        self.flush(index)
        return True

    def set_four_quad(self, ch, value):
        self.four_quad[ch] = value & 1

    def status(self, stream):
        fmt = self.format_of(stream.format_index)
        if fmt["align"] == ALIGN_PATTERN and not fmt["continuous"]:
            aligned = stream.state == "aligned"
        elif fmt["align"] == ALIGN_SECONDARY:
            aligned = stream.frame_start is not None
        else:
            aligned = bool(stream.enable)
        number = stream.next_window if fmt["continuous"] else stream.frame_number
        return (int(aligned) | stream.inverted << 1 | (stream.state == "confirm") << 2
                | stream.misses << 4 | (number & FRAME_MASK) << 16)

    def flush(self, index):
        stream = self.streams[index]
        stream.undecoded.clear()
        fresh = Stream(cfg=stream.cfg, region=stream.region, epoch=stream.epoch + 1)
        self.streams[index] = fresh

    # symbol link

    def link(self, item):
        if item.get("flush"):
            for lobe in (0, 1):
                index = self.stream_of(item["ch"], lobe)
                if index is not None:
                    self.flush(index)
            return
        index = self.stream_of(item["ch"], item.get("lobe", 0))
        if index is None or not self.streams[index].enable:
            return
        self.symbol(index, item)
        if self.auto_decode:
            self.drain()

    def symbol(self, index, item):
        stream = self.streams[index]
        fmt = self.format_of(stream.format_index)
        soft, stream.mean = dec.scale_step(item["value"], stream.mean)
        hard = int(soft < 0)
        t = stream.count
        size = WORD_SYMBOLS * stream.size
        address = t % size

        # overwrite check on the oldest undecoded frame
        if stream.undecoded and stream.undecoded[0].start == address:
            stream.undecoded.popleft().dropped = True
            self.drop()
        self.memory[WORD_SYMBOLS * stream.base + address] = soft

        stream.count += 1
        stream.link[t] = (item.get("index", 0) & INDEX_MASK, item.get("polarity", 0) & 1,
                          item.get("gen", 0) & 3)
        stream.link.pop(t - 2 * size, None)
        length = fmt["pattern_len"]
        if length:
            stream.history = (stream.history >> 1 | hard << (length - 1)) & ((1 << length) - 1)

        if fmt["continuous"]:
            self.window_front(index, stream, fmt, item, t)
        elif fmt["align"] == ALIGN_PATTERN:
            self.pattern_front(index, stream, fmt, item, t)
        else:
            if stream.frame_start is None:
                if fmt["align"] == ALIGN_NONE or item.get("sec_idx", 0) == fmt["sec_start"]:
                    stream.frame_start = t
            if stream.frame_start is not None \
                    and t == stream.frame_start + fmt["frame_len"] - 1:
                self.complete(index, stream, stream.frame_start, t)
                stream.frame_start += fmt["frame_len"]

    def matches(self, stream, fmt, inverted):
        mask = (1 << fmt["pattern_len"]) - 1
        pattern = fmt["pattern"] & mask
        return stream.history == (pattern ^ mask if inverted else pattern)

    def search(self, stream, fmt, item, t):
        stream.state, stream.inverted = "search", 0
        if t < fmt["pattern_len"] - 1:
            return
        if self.matches(stream, fmt, 0):
            stream.state, stream.inverted = "confirm", 0
        elif not item.get("polarity", 0) and self.matches(stream, fmt, 1):
            stream.state, stream.inverted = "confirm", 1
        stream.candidate = t - fmt["pattern_len"] + 1

    def pattern_front(self, index, stream, fmt, item, t):
        frame_len, length = fmt["frame_len"], fmt["pattern_len"]
        if stream.state == "search":
            self.search(stream, fmt, item, t)
            return

        if stream.state == "confirm":
            if t < stream.candidate + frame_len + length - 1:
                return
            if not self.matches(stream, fmt, stream.inverted):
                self.search(stream, fmt, item, t)
                return
            stream.misses = 0
            self.complete(index, stream, stream.candidate, stream.candidate + frame_len - 1,
                          stream.inverted)
            stream.state = "aligned"
            stream.frame_start = stream.candidate + frame_len
            stream.skip_check = True
            stream.frame_missed = 0

        start = stream.frame_start
        if t == start + length - 1:
            if stream.skip_check:
                stream.skip_check = False
            elif self.matches(stream, fmt, stream.inverted):
                stream.misses = 0
            else:
                stream.misses = min(stream.misses + 1, MISS_MAX)
                stream.frame_missed = 1
                if fmt["miss_limit"] and stream.misses >= fmt["miss_limit"]:
                    self.count("lost")
                    stream.misses = 0
                    stream.frame_missed = 0
                    stream.inverted = 0
                    self.search(stream, fmt, item, t)
                    return
        if t == start + frame_len - 1:
            self.complete(index, stream, start, t, stream.inverted, stream.frame_missed)
            stream.frame_start = start + frame_len
            stream.frame_missed = 0

    def window_front(self, index, stream, fmt, item, t):
        if stream.frame_start is None:
            if fmt["align"] == ALIGN_NONE or item.get("sec_idx", 0) == fmt["sec_start"]:
                stream.frame_start = t
            else:
                return
        span = fmt["frame_len"]
        start = stream.frame_start + span * stream.next_window
        if t == start + span + 2 * dec.VIT_DEPTH:
            self.complete(index, stream, start, start + span - 1, window=True)

    def complete(self, index, stream, start, last, inverted=0, missed=0, window=False):
        link_index, polarity, gen = stream.link[last]
        if window:
            number = stream.next_window
            stream.next_window = (stream.next_window + 1) & FRAME_MASK
        else:
            number = stream.frame_number
            stream.frame_number = (stream.frame_number + 1) & FRAME_MASK
        if len(self.queue) >= self.jobs:
            self.drop()
            return
        job = Job(stream=index, epoch=stream.epoch, frame=number,
                  format_index=stream.format_index, base=stream.base, size=stream.size,
                  start=start % (WORD_SYMBOLS * stream.size), last_t=last, index=link_index,
                  gen=gen, polarity=polarity, inverted=inverted, pattern_missed=missed,
                  window=window)
        self.queue.append(job)
        stream.undecoded.append(job)

    def drop(self):
        self.count("drops")
        self.irq_drop += 1

    def count(self, name):
        self.counters[name] = (self.counters[name] + 1) & COUNTER_MASK

    # jobs

    def drain(self):
        while self.queue:
            self.decode_next()

    def decode_next(self):
        """Take the job at the head of the queue; False when the queue is empty."""
        if not self.queue:
            return False
        job = self.queue.popleft()
        stream = self.streams[job.stream]
        if job.dropped:
            return True
        if job.epoch != stream.epoch:
            self.count("flushed")
            return True
        if stream.undecoded and stream.undecoded[0] is job:
            stream.undecoded.popleft()

        region = WORD_SYMBOLS * job.size
        first = WORD_SYMBOLS * job.base

        def read(offset):
            return self.memory[first + (job.start + offset) % region]

        if job.window:
            self.decode_window(job, stream, read)
        else:
            self.decode_frame(job, read)
        self.count("frames")
        return True

    def emit(self, job, flags, part, kind, bits, **fields):
        ch, lobe = self.channel_of(job.stream)
        flags |= lobe * FLAG_LOBE | job.polarity * FLAG_POLARITY
        self.records.append(record_beats(ch, job.gen, self.seq[ch], flags, job.index, part,
                                         kind, job.frame, bits,
                                         format_index=job.format_index, **fields))
        self.seq[ch] = (self.seq[ch] + 1) & 0xFFFF

    def decode_frame(self, job, read):
        fmt = self.format_of(job.format_index)
        codes = self.code_slots()
        sign = -1 if job.inverted else 1
        soft = [sign * read(offset) for offset in range(fmt["frame_len"])]
        flags = job.inverted * FLAG_INVERTED | job.pattern_missed * FLAG_MISSED

        parts = []
        position = 0
        for number, section in enumerate(fmt["section"][:fmt["sections"]]):
            size = section_symbols(section)
            symbols = soft[position:position + size]
            position += size
            if section["kind"] == SECTION_UNCODED:
                parts.append((KIND_UNCODED, [int(value < 0) for value in symbols],
                              {"section": number}))
                continue
            for codeword, share in enumerate(codeword_shares(section)):
                code = codes[section["code1"] if codeword else section["code0"]]
                values = [symbols[offset] for offset in share]
                kind, bits, fields = self.decode_codeword(code, values)
                fields.update(section=number, codeword=codeword)
                parts.append((kind, bits, fields))

        for part, (kind, bits, fields) in enumerate(parts):
            last = FLAG_LAST if part == len(parts) - 1 else 0
            self.emit(job, flags | last, part, kind, bits, **fields)

    def decode_codeword(self, code, values):
        if code["code_type"] == CODE_CONV:
            k = code["columns"]
            if len(values) != 2 * (k + dec.VIT_TAIL):
                raise ValueError("a codeword share differs from its code's length, "
                                 "which decodes unspecified values")
            bits, cost = dec.viterbi_block(values, k, code["g0"], code["g1"], code["inv0"],
                                           code["inv1"])
            return KIND_CONV, bits, {"cost": cost}
        if code["code_type"] == CODE_GF64:
            return self.decode_gf64(code, values)
        n, m = code["columns"], code["rows"]
        if len(values) != n:
            raise ValueError("a codeword share differs from its code's length, "
                             "which decodes unspecified values")
        bits, zero, iterations = dec.ldpc_decode(values, self.code_rows(code), n, m,
                                                 code["iter_limit"])
        if not zero:
            self.count("fails")
        return KIND_LDPC, bits, {"syndrome_zero": int(zero), "iterations": iterations}

    def decode_gf64(self, code, values):
        n, m = code["columns"], code["rows"]
        if len(values) != gf64.GF_BITS * n:
            raise ValueError("a codeword share differs from its code's length, "
                             "which decodes unspecified values")
        matrix = self.gf64_code(code)
        decisions, zero, iterations = gf64.decode_fixed(matrix, values, code["iter_limit"])
        if not zero:
            self.count("fails")
        return KIND_GF64, gf64.info_bits(matrix, decisions), {"syndrome_zero": int(zero),
                                                             "iterations": iterations}

    def gf64_code(self, code):
        """The code's list from the code memory; a list outside the specification's limits
        raises, because the decoder's result is unspecified then."""
        base = code["base"]
        entries = [self.code_memory[(base + offset) % CODE_ENTRIES]
                   for offset in range(gf64.GF_ENTRIES_MAX + 1)]
        matrix = gf64.code_from_entries(entries, code["columns"], code["rows"])
        matrix.check()
        return matrix

    def code_rows(self, code):
        rows = []
        entry = code["base"]
        while len(rows) < code["rows"]:
            row = []
            while True:
                word = self.code_memory[entry % CODE_ENTRIES]
                entry += 1
                row.append(word & 0x7FF)
                if word >> 11 & 1:
                    break
            rows.append(row)
        return rows

    def decode_window(self, job, stream, read):
        fmt = self.format_of(job.format_index)
        code = self.code_slots()[fmt["section"][0]["code0"]]
        width = fmt["frame_len"] // 2
        phase = stream.phase
        values = [read(phase + offset) for offset in range(2 * (width + dec.VIT_DEPTH))]
        bits, cost, saved = dec.viterbi_window(values, width, dec.VIT_DEPTH, code["g0"],
                                               code["g1"], code["inv0"], code["inv1"],
                                               stream.saved)
        stream.saved = saved
        flags = FLAG_CONTINUOUS | FLAG_LAST | phase * FLAG_PHASE | stream.slip_pending * FLAG_SLIP
        stream.slip_pending = 0

        if fmt["align"] == ALIGN_NONE and fmt["slip_windows"]:
            if cost > fmt["slip_cost"]:
                stream.poor += 1
                if stream.poor >= fmt["slip_windows"]:
                    stream.phase ^= 1
                    stream.poor = 0
                    stream.saved = [0] * dec.VIT_STATES
                    stream.slip_pending = 1
                    self.count("slips")
            else:
                stream.poor = 0

        self.emit(job, flags, 0, KIND_CONV, bits, cost=cost)

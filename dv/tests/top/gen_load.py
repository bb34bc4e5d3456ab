#!/usr/bin/env python3
"""Full-load case for tb_top: every channel of the full build split into two lobe streams."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

from dv.model import acq, signals, tlm  # noqa: E402
from dv.model.codes import CodeSlot, bits_to_signs, random_code, team_lfsr_slot  # noqa: E402
from dv.model.comb import record_word  # noqa: E402
from dv.model.lane import CHUNK, MASK32, LaneCfg, NcoState  # noqa: E402
from dv.model.stimulus import (STREAM_E5, STREAM_E5L, STREAM_E5U, STREAM_L1,  # noqa: E402
                               pass_stream)
from dv.model.sync import (SYM_HISTOGRAM, SYM_SECONDARY, TOL_MAGNITUDE_RESET,  # noqa: E402
                           TOL_SIGNED_RESET, search, sym_value)
from gen_acq import AcqCase, reg_acq  # noqa: E402
from gen_top import (PACKAGE, REG_E5_MODE, REG_FE_STATUS, REG_LATE, REG_OVERRUN,  # noqa: E402
                     REG_REFUSED, RING_BASE_HI, RING_BASE_LO, RING_CTRL, RING_SIZE, RING_STATUS,
                     default_loop_cfg, gain_field, reg_chan, reg_ring, start_state)
from gen_track import LOOP_STATUS, LoopSettings, RING_SYM, write_symbols  # noqa: E402

L1_CHANNELS = 48
E5_CHANNELS = 32
LANES = 8
L1_SLOTS = 32
E5_SLOTS = 32
CN0_DBHZ = 50.0

# ten milliseconds of tracking
L1_RUN_CHUNKS = 400
E5_RUN_CHUNKS = 800
SIDEBAND_RUN_CHUNKS = 400

# samples between the end of the start commands and each band's start chunk
START_LEAD_CHUNKS = 3

COMB_SYNC_SEARCH = 0x04004
SAMPLE_MASK = (1 << 42) - 1
SYMBOL_RING_LOG2 = 17

# records of integrations that end this many chunks before the end of the run must arrive
SURE_CHUNKS = 16

# boundary to applied update, 20 us of core cycles, and the least ring slack
LATENCY_LIMIT = 8184
SLACK_LIMIT_PERCENT = 25

# channels whose records are compared with the model bit for bit, in the open-loop runs and
# in the closed-loop run
CHECKED = (5, 55)
CHECKED_CLOSED = (29, 54)

# With the loops closed, every split channel settles at its first dump and then tracks in
# subcarrier mode with the PLL closed, and every channel forms symbols. Even L1 channels carry
# data bits on their code and find the bit edges by histogram. Odd L1 channels and the E5
# channels take symbol edges from a secondary code that starts at its right index. L1 channels
# 28 to 31 search their secondary phase on a short code, and some E5 channels start their
# two-epoch integrations off the symbol grid, so both kinds of move happen within the run.
SETTLE_THRESHOLD = 0xFFFF
SETTLE_DUMPS = 1
ALTBOC_HALF, BOC11_HALF = 21845, 32768
MODE_SUBCARRIER = 4
PLL_COSTAS, PLL_FOUR_QUAD = 0, 1

L1_SECONDARY_CHIPS = 25
E5_SECONDARY_BASE = (0, 128)

# secondary codes of the contention run, on every code
PILOT_SECONDARY_CHIPS = 25
DATA_SECONDARY_CHIPS = 20

# searching channels: secondary chips, symbol length, search and the lane's start index
# behind the signal's. A searching pilot is tracked by a Costas PLL and searched on magnitude,
# because the prompt wiped at the wrong index changes sign from epoch to epoch; the signed
# search runs on a channel whose four-quadrant PLL starts at the right index.
SEARCH_CODE_CHIPS = 511
SEARCH_CHIP_RATE = 2 * signals.F_CHIP_L1
SEARCH_WINDOW = 16
SEARCHING = {
    28: dict(chips=4, symbol=4, signed=False, behind=2),
    29: dict(chips=8, symbol=2, signed=False, behind=5),
    30: dict(chips=16, symbol=4, signed=False, behind=11),
    31: dict(chips=20, symbol=1, signed=True, behind=0),
}

# E5 channels whose two-epoch integrations start off the symbol grid
EPOCH_MOVE = (54, 62, 70, 78)


class LoadChannel:
    """One split channel, started exactly on its own signal."""

    def __init__(self, ch, stream, cfg, signal, start_chunk, chunks, lfsr_slots, loop_cfg=None):
        self.ch = ch
        self.stream = stream
        self.cfg = cfg
        self.signal = signal
        self.start_chunk = start_chunk
        self.chunks = chunks
        self.nco, self.state = start_state(signal, stream, start_chunk, cfg)
        self.lfsr = [0, 0, 0, 0]
        self.lfsr_slots = lfsr_slots
        self.loop_cfg = loop_cfg or default_loop_cfg()
        self.kind = "plain"
        self.events = 0

    def main(self):
        """Whether the channel belongs to its band's boundary bursts."""
        return self.cfg.int_len == 1 and self.ch not in SEARCHING


def closed_loop_cfg(cfg, rate, chip_rate, carrier, lobe_phase, half_period, period=1e-3,
                    pll_type=PLL_FOUR_QUAD):
    """Loop gains for a split channel: a 10 Hz PLL with FLL assist, a carrier-aided DLL and the
    SDLL."""
    unit = 2.0 ** 32 / rate
    omega = 10.0 / 0.7845
    slope = 2.0 / (1.0 - cfg.el_off / 1024) * 32768
    return default_loop_cfg(
        pll_type=pll_type, loop_closed=1, dump_ms_log2=max(0, round(math.log2(period / 1e-3))),
        cn0_threshold=30, lobe_phase=lobe_phase,
        pll_k1=gain_field(2.4 * omega * unit),
        pll_k2=gain_field(1.1 * omega ** 2 * period * unit),
        pll_k3=gain_field(omega ** 3 * period ** 2 * unit),
        fll_k1=gain_field(0.1 * unit / period), fll_k2=gain_field(0.005 * unit / period),
        dll_k1=gain_field(0.25 * 2 ** 32 / (period * rate * slope)),
        dll_k2=gain_field(0.05 * 2 ** 32 / (period * rate * slope)),
        sdll_k1=gain_field(0.3 * 2 ** 32 / (32768 * 4 * math.pi * cfg.lobe_ratio
                                            / 2048)),
        sc_half_period=half_period,
        code_rate_nominal=round(chip_rate / rate * 2 ** 32),
        carrier_to_code=round(chip_rate / carrier * 2 ** 32),
        pli_threshold=int(0.5 * 32768))


def search_code(chips, signed, seed):
    """A team-made secondary code whose window of SEARCH_WINDOW clean signs locks on the right
    hypothesis from every start index, with the reset tolerance and a margin of one sign
    error."""
    tolerance = TOL_SIGNED_RESET if signed else TOL_MAGNITUDE_RESET
    level = SEARCH_WINDOW - ((SEARCH_WINDOW * tolerance) >> 8)
    margin = 1 if signed else 2
    steps = np.arange(SEARCH_WINDOW)
    for attempt in range(1000):
        code = random_code(chips, seed + 97 * attempt).astype(np.int64)
        good = True
        for first in range(chips):
            for truth in range(chips):
                received = code[(first + truth + steps) % chips]
                signs = received ^ code[(first + steps) % chips]
                locked, hypothesis, best, second = search(code, signs, first, signed, tolerance)
                good &= bool(locked) and hypothesis == truth and best - margin >= level \
                    and second + margin < level
        if good:
            return code.astype(np.int8)
    raise SystemExit("full_load: no %d-chip code locks from every start" % chips)


def l1_channel(case, ch, stream, start_chunk, shift=0.0, closed=False, slots=L1_SLOTS,
               data=False, secondaries=False):
    """Sine-phased BOC(1,1) on a 1,023-chip RAM code, tracked as two BPSK lobes. With `data`
    the data prompt reads another slot's RAM code, and with `secondaries` every code the
    lane reads has a secondary code."""
    if closed and ch in SEARCHING:
        return l1_searching(case, ch, stream, start_chunk)
    slot = ch % slots
    bits = random_code(1023, 4000 + slot)
    if ch < slots:
        base = slot * 1024
        case.codes.load_ram(base, bits)
        case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=1023))
    # the boundaries of all channels fall in one chunk; channels sharing a code sit 16 chips
    # apart, so a lane that reads the other one's context correlates nothing
    code_phase = 1023 * 2 + 100.25 + shift + 0.5 * ch
    doppler = -3000.0 + 125.0 * ch
    secondary = None
    sec_len = [0, 0, 0, 0]
    sec_base = [0, 0, 0, 0]
    sec_follow = [0, 0, 0, 0]
    if closed and ch % 2:
        secondary = random_code(L1_SECONDARY_CHIPS, 7000 + ch)
        case.codes.load_secondary(ch, 0, secondary)
        sec_len = [L1_SECONDARY_CHIPS, 0, L1_SECONDARY_CHIPS, 0]
        sec_follow = [0, 0, 1, 0]
    if secondaries:
        # both lobes' pilots follow the signal's secondary code, the data codes one of their own
        secondary = random_code(PILOT_SECONDARY_CHIPS, 7000 + ch)
        case.codes.load_secondary(ch, 0, secondary)
        case.codes.load_secondary(ch, 64, random_code(DATA_SECONDARY_CHIPS, 7100 + ch))
        sec_len = [PILOT_SECONDARY_CHIPS, DATA_SECONDARY_CHIPS] * 2
        sec_base = [0, 64, 0, 64]
    signal = signals.boc_signal(bits, 2, secondary_bits=secondary, chip_rate=signals.F_CHIP_L1,
                                carrier=signals.F_L1, doppler=doppler, code_phase=code_phase,
                                cn0_dbhz=CN0_DBHZ)
    cfg = LaneCfg(split=1, int_len=1, code_len=1023, el_off=512, vel_off=1024, lobe_ratio=2048,
                  pilot_slot0=slot, pilot_slot1=slot, sec_base=sec_base, sec_len=sec_len,
                  sec_follow=sec_follow)
    if data:
        cfg.data_en = 1
        cfg.data_slot0 = cfg.data_slot1 = (slot + slots // 2) % slots
    if not closed:
        return LoadChannel(ch, stream, cfg, signal, start_chunk, L1_RUN_CHUNKS, ())

    # odd channels: symbols of one or five epochs from the secondary phase; even channels:
    # alternating data bits of two or four epochs, found by histogram with a Costas PLL
    pll_type = PLL_FOUR_QUAD
    if ch % 2:
        length = 1 if ch % 4 == 1 else 5
        cfg.sym = sym_value(mode=SYM_SECONDARY, len0=length, out=1)
        kind = "secondary"
    else:
        length = 2 if ch % 4 == 0 else 4
        cfg.sym = sym_value(mode=SYM_HISTOGRAM, len0=length, out=1)
        cfg.bit_win = 2 if length == 2 and ch % 8 == 0 else 1
        component = signal.lobes[0].components[0]
        component.data = bits_to_signs(np.arange(64) % 2)
        component.epochs_per_symbol = length
        pll_type = PLL_COSTAS
        kind = "histogram"
    loop_cfg = closed_loop_cfg(cfg, stream.rate, signals.F_CHIP_L1, signals.F_L1, 32768,
                               BOC11_HALF, pll_type=pll_type)
    channel = LoadChannel(ch, stream, cfg, signal, start_chunk, L1_RUN_CHUNKS, (), loop_cfg)
    channel.kind = kind
    channel.events = int(kind == "histogram")
    return channel


def l1_searching(case, ch, stream, start_chunk):
    """BOC(2,2) on a 511-chip code of its own slot, epochs of a quarter millisecond so that a
    search window fits the run, with the lane's secondary index behind the signal's. Code 2,
    lobe 1's copy of code 0, follows it."""
    plan = SEARCHING[ch]
    chips = plan["chips"]
    bits = random_code(SEARCH_CODE_CHIPS, 4100 + ch)
    base = ch * 1024
    case.codes.load_ram(base, bits)
    case.codes.set_slot(ch, CodeSlot(source=0, ram_base=base, length=SEARCH_CODE_CHIPS))
    secondary = search_code(chips, plan["signed"], 7300 + ch)
    case.codes.load_secondary(ch, 0, secondary)
    signal = signals.boc_signal(bits, 2, secondary_bits=secondary, chip_rate=SEARCH_CHIP_RATE,
                                carrier=signals.F_L1, doppler=-1200.0 + 300.0 * (ch - 28),
                                code_phase=SEARCH_CODE_CHIPS * 8 + 40.25 + 3.5 * ch,
                                cn0_dbhz=CN0_DBHZ)
    cfg = LaneCfg(split=1, int_len=1, code_len=SEARCH_CODE_CHIPS, el_off=512, vel_off=1024,
                  lobe_ratio=2048, pilot_slot0=ch, pilot_slot1=ch, sec_base=[0, 0, 0, 0],
                  sec_len=[chips, 0, chips, 0], sec_follow=[0, 0, 1, 0],
                  sym=sym_value(mode=SYM_SECONDARY, len0=plan["symbol"], out=1, sec_search=1),
                  sec_win=SEARCH_WINDOW // 16)
    period = SEARCH_CODE_CHIPS / SEARCH_CHIP_RATE
    loop_cfg = closed_loop_cfg(cfg, stream.rate, SEARCH_CHIP_RATE, signals.F_L1, 32768,
                               BOC11_HALF, period=period,
                               pll_type=PLL_FOUR_QUAD if plan["signed"] else PLL_COSTAS)
    channel = LoadChannel(ch, stream, cfg, signal, start_chunk, L1_RUN_CHUNKS, (), loop_cfg)
    for code in (0, 2):
        channel.nco["sec_idx"][code] = (channel.nco["sec_idx"][code] - plan["behind"]) % chips
    channel.state["sec_idx"] = list(channel.nco["sec_idx"])
    channel.kind = "search"
    channel.events = 1
    return channel


def e5_channel(case, ch, stream, start_chunk, shift=0.0, closed=False, run_chunks=E5_RUN_CHUNKS,
               doppler=None, data_slots=None, secondaries=False):
    """AltBOC(15,10) on 10,230-chip LFSR pilot codes, tracked as two BPSK lobes. In sideband
    mode `stream` is the lower path, whose samples give the start state. With `data_slots`
    the data prompts of the two lobes read those slots, and with `secondaries` every code
    the lane reads has a secondary code."""
    index = ch - L1_CHANNELS
    slot_a = L1_SLOTS + index
    slot_b = L1_SLOTS + (index + 1) % E5_SLOTS
    for slot in (slot_a, slot_b):
        if case.codes.slots[slot].source == 0:
            case.codes.set_slot(slot, team_lfsr_slot(10230, 5000 + slot))
    pilot_a = case.codes.code_bits(slot_a)
    pilot_b = case.codes.code_bits(slot_b)
    data_a = random_code(10230, 6000 + 2 * index)
    data_b = random_code(10230, 6001 + 2 * index)
    code_phase = 10230 * 2 + 300.5 + shift + 3.5 * index
    doppler = 2500.0 - 150.0 * index if doppler is None else doppler
    sec_len = [0, 0, 0, 0]
    sec_base = [0, 0, 0, 0]
    sec_follow = [0, 0, 0, 0]
    pilot_secondaries = None
    if closed:
        # each pilot has a secondary code of its own, lobe 1's following lobe 0's
        chips = 25 if index % 4 == 3 else 20 if index % 2 else 100
        pilot_sec = [random_code(chips, 7100 + 2 * index + lobe) for lobe in range(2)]
        for lobe in range(2):
            case.codes.load_secondary(ch, E5_SECONDARY_BASE[lobe], pilot_sec[lobe])
        pilot_secondaries = (None, pilot_sec[0], None, pilot_sec[1])
        sec_len = [chips, 0, chips, 0]
        sec_base = [E5_SECONDARY_BASE[0], 0, E5_SECONDARY_BASE[1], 0]
        sec_follow = [0, 0, 1, 0]
    if secondaries:
        sec_len = [PILOT_SECONDARY_CHIPS, DATA_SECONDARY_CHIPS] * 2
        sec_base = [0, 64, 128, 192]
        codes = [random_code(length, 7200 + 4 * index + j) for j, length in enumerate(sec_len)]
        for base, bits in zip(sec_base, codes):
            case.codes.load_secondary(ch, base, bits)
        pilot_secondaries = (None, codes[0], None, codes[2])
    signal = signals.altboc_signal([data_a, pilot_a, data_b, pilot_b],
                                   secondaries=pilot_secondaries, doppler=doppler,
                                   code_phase=code_phase, cn0_dbhz=CN0_DBHZ)
    cfg = LaneCfg(split=1, altboc=1, int_len=1, code_len=10230, el_off=128, vel_off=256,
                  lobe_ratio=3072, pilot_slot0=slot_a, pilot_slot1=slot_b,
                  sec_base=sec_base, sec_len=sec_len, sec_follow=sec_follow)
    if data_slots:
        cfg.data_en = 1
        cfg.data_slot0, cfg.data_slot1 = data_slots
    loop_cfg = None
    kind = "plain"
    if closed:
        # symbols of one stream, or of both lobes, from the secondary phase; the channels of
        # EPOCH_MOVE integrate two epochs from one off the symbol grid
        period = 1e-3
        length = 1 if chips == 25 else (1, 2, 4)[index % 3]
        lobes = int(index % 4 == 1 or ch in EPOCH_MOVE)
        other = 2 if length != 2 else 1
        if ch in EPOCH_MOVE:
            cfg.int_len, length, other, period = 2, 4, 2, 2e-3
        cfg.sym = sym_value(mode=SYM_SECONDARY, len0=length, lobes=lobes, out=1, len1=other)
        loop_cfg = closed_loop_cfg(cfg, stream.rate, signals.F_CHIP_E5, signals.F_E5, 0,
                                   ALTBOC_HALF, period=period)
        kind = "epoch" if ch in EPOCH_MOVE else "secondary"
    channel = LoadChannel(ch, stream, cfg, signal, start_chunk, run_chunks, (slot_a, slot_b),
                          loop_cfg)
    channel.kind = kind
    if ch in EPOCH_MOVE and closed:
        channel.nco["epoch"] ^= 1
        channel.state["epoch"] = channel.nco["epoch"]
    prompt = channel.nco["code_idx"]
    channel.lfsr[0] = case.codes.lfsr_state_at(slot_a, (prompt - 2) % 10230)
    channel.lfsr[2] = case.codes.lfsr_state_at(slot_b, (prompt - 2) % 10230)
    channel.state["lfsr"] = list(channel.lfsr)
    return channel


def epoch_samples(channel):
    return (channel.cfg.code_len << 32) / channel.state["code_rate"]


def boundary_chunk(channel):
    """Chunk that holds the channel's first integration boundary."""
    modulus = channel.cfg.code_len << 32
    phase = (channel.nco["code_idx"] << 32) | channel.nco["code_frac"]
    samples = -(-(modulus - phase) // channel.state["code_rate"])
    samples += (channel.cfg.int_len - 1 - channel.nco["epoch"]) * epoch_samples(channel)
    return channel.start_chunk + int(samples) // CHUNK


def aligned(build):
    """The band's channels with the code delay shifted, a chip at a time, until every first
    boundary of its 1 ms channels lies in one chunk, the worst burst of updates."""
    for shift in range(128):
        members = build(float(shift))
        if len({boundary_chunk(channel) for channel in members if channel.main()}) == 1:
            return members
    raise SystemExit("full_load: no delay puts every first boundary of a band in one chunk")


def boundary_chunks(channel, stream, chunks):
    """Chunks in which the signal's code passes an epoch, from the signal itself."""
    edges = [channel.signal.chip_phase((channel.start_chunk + k) * CHUNK / stream.rate)
             // channel.cfg.code_len for k in range(chunks + 1)]
    return [channel.start_chunk + k for k in range(chunks) if edges[k + 1] != edges[k]]


def bursts(members, stream, chunks):
    """Boundary bursts of a band's 1 ms channels, each with the count of chunks that their
    boundaries span."""
    lists = [boundary_chunks(channel, stream, chunks) for channel in members if channel.main()]
    return [len({chunk_list[k] for chunk_list in lists}) for k in range(len(lists[0]))]


def e5_burst_with_l1(case, e5, e5_start, l1_chunk, closed, **options):
    """E5 channels whose first boundaries share one E5 chunk inside the time of L1 chunk
    `l1_chunk`, so both bands' bursts come together. A chip of code delay moves an E5
    boundary by eight samples."""
    lead = 0.0
    for _ in range(8):
        members = aligned(lambda shift: [e5_channel(case, ch, e5, e5_start, shift + lead, closed,
                                                    **options)
                                         for ch in range(L1_CHANNELS, L1_CHANNELS + E5_CHANNELS)])
        offset = boundary_chunk(next(channel for channel in members if channel.main())) \
            - 2 * l1_chunk
        if offset in (0, 1):
            return members
        lead += 128.0 * offset
    raise SystemExit("full_load: no delay brings the E5 burst into the L1 burst")


def record_prompt(record):
    total = 0
    for beat in (3, 6):
        for part in range(2):
            value = (record >> (128 * beat + 32 * part)) & MASK32
            total += abs(value - (1 << 32) if value >> 31 else value)
    return total


def prompt_floor(records):
    """A quarter of the weakest prompt of the model's records, the least a channel of the
    same band must show when its lane correlates its own code."""
    return min(record_prompt(record) for record, _ in records) // 4


def integration_chips(channel):
    return channel.cfg.code_len * channel.cfg.int_len


def epoch_end_chunk(channel, epoch):
    """Chunk in which the signal's epoch `epoch` ends."""
    signal = channel.signal
    chip_rate = signal.chip_rate * (1.0 + signal.doppler / signal.carrier)
    time = ((epoch + 1) * channel.cfg.code_len - signal.code_phase) / chip_rate
    return int(time * channel.stream.rate) // CHUNK


def sure_dumps(channel, last_chunk):
    """Signal epochs that end the channel's integrations in chunks up to `last_chunk`, from the
    start's epoch count and the move of an off-grid start."""
    length = channel.cfg.code_len
    phase = channel.signal.chip_phase(channel.start_chunk * CHUNK / channel.stream.rate)
    first = math.floor(phase / length)
    epochs = [epoch for epoch in range(first, first + 1000)
              if epoch_end_chunk(channel, epoch) <= last_chunk]
    count = channel.cfg.int_len
    ends = [epoch for epoch in epochs if (channel.nco["epoch"] + epoch - first) % count
            == count - 1]
    if channel.kind == "epoch" and ends:
        ends = [ends[0]] + [epoch for epoch in epochs if epoch > ends[0]
                            and (epoch - ends[0]) % count == 1]
    return ends


def least_records(channel, last_chunk):
    """Symbol and event records that the channel must have written for its integrations that
    end by `last_chunk`, worked out from the signal."""
    ends = sure_dumps(channel, last_chunk)
    sym = channel.cfg.sym
    lengths = [(sym >> 2 & 31) or 32]
    if sym >> 7 & 1:
        lengths.append((sym >> 10 & 31) or 32)
    if channel.kind == "histogram":
        # alternating bits change sign at every bit edge, all in one histogram bin
        changes = [epoch for epoch in ends[1:] if epoch % lengths[0] == 0]
        if len(changes) < channel.cfg.bit_win:
            return 0, 0
        won = changes[channel.cfg.bit_win - 1]
        return sum(1 for epoch in ends if epoch > won and (epoch + 1) % lengths[0] == 0), 1
    if channel.kind == "search":
        # the window, the set that locks and the set that ends the move, and one set more
        # for the engine's queue
        aligned = ends[SEARCH_WINDOW + 3:]
        return sum(max(0, sum(1 for epoch in aligned if (epoch + 1) % length == 0) - 1)
                   for length in lengths), 1
    aligned = ends[2:] if channel.kind == "epoch" else ends
    return sum(max(0, sum(1 for epoch in aligned if (epoch + 1) % length == 0) - 1)
               for length in lengths), 0


def search_cfg(channel):
    """An L1 search for channel 0's own BOC(1,1) code, three Doppler bins around it."""
    decimation = 10
    rate = signals.FS_HALF / decimation
    period = 1023 * 4
    first = channel.signal.doppler - 500.0
    cfg = acq.AcqCfg(stream=STREAM_L1, decim=decimation, shift=8,
                     freq=signals.rate_word(4.092e6, signals.FS_HALF), slot=0, sym=2,
                     ch=channel.ch, code_len=1023, period=period,
                     code_rate=(1023 << 32) // period, bin_first=signals.rate_word(first, rate),
                     bin_step=signals.rate_word(500.0, rate), bins=3, mask_d=0x1F,
                     mask_c=0x1FFF, mask_i=0x1FFF, psh=5)
    cfg.words = -(-cfg.needed_samples() // 32)
    return cfg


def search_record(cfg):
    """The header and snapshot stream of a whole search; its start sample, sums and peaks
    depend on when the search starts and are left unchecked."""
    header = 4 | cfg.ch << 8 | 4 << 18 | acq.FLAG_DONE << 56
    mask = (1 << 64) - 1 | 3 << 106
    return header | cfg.stream << 106, mask


def track_closed(case, channel, band, settings, last_chunk):
    """Model records of a closed-loop channel, with the loop and synchronization settings that
    the script writes. Records of integrations that end after `last_chunk` may be cut off by
    the stop."""
    block = tlm.Block(case.codes, if_rates=dict(case.if_rates))
    block.keep_jobs = False
    settings.apply(block)
    nco = NcoState(**{name: list(value) if isinstance(value, list) else value
                      for name, value in channel.nco.items()})
    model = block.start(channel.ch, band, channel.cfg, channel.loop_cfg, channel.start_chunk,
                        nco, channel.state["carr_rate"], channel.state["code_rate"],
                        lfsr=channel.state.get("lfsr"), gen=case.gen[channel.ch])
    # every chunk of the stream, because the lanes run on until the channel stops
    stream_chunks = len(case.streams[STREAM_E5 if band else STREAM_L1][0]) // CHUNK
    for chunk in range(channel.start_chunk, stream_chunks):
        job = block.job_for(model)
        samples = [None, None]
        for lobe in job.passes():
            samples[lobe] = case.chunk_samples(pass_stream(job, lobe), chunk)
        block.step(model, samples)
    modes = {update["ctl"]["mode"] for update in model.updates[2:]}
    if modes != {MODE_SUBCARRIER}:
        raise SystemExit("full_load: channel %d runs in loop modes %s" % (channel.ch, modes))
    for dump, beats in zip(model.dumps, model.records):
        case.records.append((record_word(beats), int(dump["chunk"] > last_chunk)))
    weakest = min(record_prompt(record_word(beats))
                  for dump, beats in zip(model.dumps, model.records) if not dump["sync_applied"])

    symbols = events = 0
    for beats in model.symbols:
        sample = beats[0] >> 64 & SAMPLE_MASK
        case.symbols.append((beats[0] | beats[1] << 128, int(sample // CHUNK > last_chunk)))
        event = beats[0] >> 56 & 1
        events += event
        symbols += 1 - event
    moves = [update["ctl"] for before, update in zip(model.updates, model.updates[1:])
             if update["ctl"]["sync_toggle"] != before["ctl"]["sync_toggle"]]
    least = least_records(channel, last_chunk)
    wanted_moves = int(channel.kind in ("search", "epoch"))
    if symbols < least[0] or events != channel.events or len(moves) != wanted_moves:
        raise SystemExit("full_load: channel %d writes %d symbols and %d events with moves %s, "
                         "%d symbols and %d events wanted"
                         % (channel.ch, symbols, events, moves, least[0], channel.events))
    if channel.kind == "search" and moves[0]["sec_delta"][0] != SEARCHING[channel.ch]["behind"]:
        raise SystemExit("full_load: channel %d moves its secondary index by %d"
                         % (channel.ch, moves[0]["sec_delta"][0]))
    if channel.kind == "epoch" and moves[0]["epoch_delta"] != 1:
        raise SystemExit("full_load: channel %d moves its epoch count by %d"
                         % (channel.ch, moves[0]["epoch_delta"]))
    print("full_load: channel %d (%s) %d dumps, %d symbol and %d event records, moves %s"
          % (channel.ch, channel.kind, len(model.dumps), symbols, events,
             [(move["epoch_delta"], move["sec_delta"][0]) for move in moves]))
    return weakest


def loose_closed(case, channels, settings, ends):
    """Model records of the checked channels; for every other channel the least prompt of its
    dump records, scaled from the checked channel of its band by the length of its
    integrations and halved for a channel that moves, and the least symbol and event
    records that it must write."""
    script = case.script
    case.symbols = []
    weakest = {}
    for channel in channels:
        if channel.ch in CHECKED_CLOSED:
            band = int(channel.ch >= L1_CHANNELS)
            weakest[band] = (track_closed(case, channel, band, settings,
                                          ends[band] - SURE_CHUNKS), integration_chips(channel))
    for channel in channels:
        if channel.ch in CHECKED_CLOSED:
            continue
        band = int(channel.ch >= L1_CHANNELS)
        prompt, chips = weakest[band]
        floor = prompt * integration_chips(channel) // (4 * chips)
        if channel.kind in ("search", "epoch"):
            floor //= 2
        symbols, events = least_records(channel, ends[band] - SURE_CHUNKS)
        script.add("loose", "%x" % channel.ch, "%x" % floor)
        script.add("sym_least", "%x" % channel.ch, "%x" % symbols, "%x" % events)


def case_full_load(closed=False, sideband=False):
    name = "full_load_closed" if closed else "full_load_sideband" if sideband else "full_load"
    case = AcqCase(name, lanes=LANES, l1_channels=L1_CHANNELS, e5_channels=E5_CHANNELS)
    l1 = signals.l1_stream(seed=81)
    e5 = signals.e5_stream(seed=82)
    l1_start = 8
    e5_start = 2 * l1_start
    e5_run = E5_RUN_CHUNKS
    l1_members = aligned(lambda shift: [l1_channel(case, ch, l1, l1_start, shift, closed)
                                        for ch in range(L1_CHANNELS)])
    if closed:
        e5_members = e5_burst_with_l1(case, e5, e5_start, boundary_chunk(l1_members[0]), closed)
    elif sideband:
        # the two sideband paths at the L1 rate, each with its own half-size ring
        e5 = signals.e5l_stream(intermediate=2.0e6, seed=82)
        upper = signals.e5u_stream(intermediate=-3.0e6, seed=83)
        e5_start = l1_start
        e5_run = SIDEBAND_RUN_CHUNKS
        e5_members = aligned(lambda shift: [
            e5_channel(case, ch, e5, e5_start, shift, run_chunks=e5_run,
                       doppler=-100.0 - 150.0 * (ch - L1_CHANNELS))
            for ch in range(L1_CHANNELS, L1_CHANNELS + E5_CHANNELS)])
    else:
        e5_members = aligned(lambda shift: [e5_channel(case, ch, e5, e5_start, shift)
                                            for ch in range(L1_CHANNELS,
                                                            L1_CHANNELS + E5_CHANNELS)])
    channels = l1_members + e5_members
    for band, members, stream, chunks in (("L1", l1_members, l1, L1_RUN_CHUNKS),
                                          ("E5", e5_members, e5, e5_run)):
        spans = bursts(members, stream, chunks)
        print("full_load: %s boundary bursts from chunk %d, chunks spanned by each: %s"
              % (band, boundary_chunk(members[0]), spans))
    l1_end = l1_start + L1_RUN_CHUNKS
    e5_end = e5_start + e5_run
    case.add_stream(STREAM_L1, l1, [channel.signal for channel in l1_members], l1_end + 4)
    e5_signals = [channel.signal for channel in e5_members]
    if sideband:
        case.add_stream(STREAM_E5L, e5, e5_signals, e5_end + 4)
        case.add_stream(STREAM_E5U, upper, e5_signals, e5_end + 4)
    else:
        case.add_stream(STREAM_E5, e5, e5_signals, e5_end + 8)

    script = case.script
    script.wait(0x1000)
    # the ring holds the whole run, so software reads it only at the end
    case.setup(ring_size_log2=18 if closed else 17)
    if sideband:
        script.wr(REG_E5_MODE, 1)
        script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    case.load_codes()
    settings = LoopSettings(settle_threshold=SETTLE_THRESHOLD, settle_dumps=SETTLE_DUMPS)
    if closed:
        settings.write(script)
        script.rd(COMB_SYNC_SEARCH, TOL_SIGNED_RESET | TOL_MAGNITUDE_RESET << 8)
        # the symbol ring, also read only at the end
        base = 0x12_3600_0000
        script.wr(reg_ring(RING_SYM, RING_BASE_LO), base & 0xFFFFF000)
        script.wr(reg_ring(RING_SYM, RING_BASE_HI), base >> 32)
        script.wr(reg_ring(RING_SYM, RING_SIZE), SYMBOL_RING_LOG2)
        script.wr(reg_ring(RING_SYM, RING_CTRL), 1)
        script.add("symring", "%x" % (base & MASK32), "%x" % (base >> 32),
                   "%x" % SYMBOL_RING_LOG2)
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.note("both streams from sample 0, starts a few chunks ahead")
    script.add("samples", "l1", "1")
    script.add("samples", "sb" if sideband else "e5", "1")
    script.add("wait_samples", "l1", "%x" % ((l1_start - START_LEAD_CHUNKS) * CHUNK), "%x" % 0x40000)
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    cfg = search_cfg(l1_members[0])
    case.acq_ring()
    case.configure(cfg)
    script.note("an acquisition snapshot and search beside the tracking load")
    script.add("wait_samples", "l1", "%x" % ((l1_start + 40) * CHUNK), "%x" % 0x800000)
    script.wr(reg_acq(acq.REG_CTRL), acq.CTRL_START)
    case.acq_records.append(search_record(cfg))

    if closed:
        loose_closed(case, channels, settings, {0: l1_end, 1: e5_end})
    else:
        for channel in channels:
            if channel.ch in CHECKED:
                case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                           channel.state, channel.chunks - 2, 8,
                           e5_mode=int(sideband and channel.ch >= L1_CHANNELS))
        floors = {}
        for band, members in ((0, l1_members), (1, e5_members)):
            mine = [record for record in case.records
                    if ((record[0] >> 8) & 0x7F) in [channel.ch for channel in members]]
            floors[band] = prompt_floor(mine)
        for channel in channels:
            if channel.ch not in CHECKED:
                script.add("loose", "%x" % channel.ch,
                           "%x" % floors[int(channel.ch >= L1_CHANNELS)])

    script.note("ten milliseconds of full load")
    script.add("wait_samples", "l1", "%x" % (l1_end * CHUNK), "%x" % 0x800000)
    script.add("wait_samples", "e5l" if sideband else "e5", "%x" % (e5_end * CHUNK),
               "%x" % 0x100000)
    script.add("dumps", "%x" % (8 * (L1_CHANNELS + E5_CHANNELS)), "%x" % 0x100000)
    script.add("acq_records", "1", "%x" % 0x800000)
    script.add("load_check", "%x" % SLACK_LIMIT_PERCENT, "%x" % LATENCY_LIMIT)
    if closed:
        script.note("every loop closed and tracking in subcarrier mode")
        for channel in channels:
            script.rd(reg_chan(channel.ch, LOOP_STATUS), MODE_SUBCARRIER, 0x7)
    for channel in channels:
        case.stop(channel.ch)
    if closed:
        script.add("symbols_final")
    script.add("allow_drops", "0")
    script.add("acq_final")
    script.add("final", "%x" % 0x8000)
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, 0)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    return case


# Contention run: thirty L1 RAM codes, so that two slots hold 10,230-chip RAM data codes for
# the E5 lobes, and code RAM words that hold no code for the host to write meanwhile.
CONTENTION_L1_SLOTS = 30
E5_DATA_SLOTS = (30, 31)
E5_DATA_WORDS = (256, 320)
FREE_WORDS = (128, 128)
CONTENTION_DECIMATION = 12
CONTENTION_TAIL_CHUNKS = 3


def e5_search_cfg():
    """An E5 snapshot and search of the 1,023-chip RAM code in slot 0, one Doppler bin."""
    rate = signals.FS_FULL / CONTENTION_DECIMATION
    period = 4092
    cfg = acq.AcqCfg(stream=STREAM_E5, decim=CONTENTION_DECIMATION, shift=8, freq=0, slot=0,
                     sym=1, ch=0, code_len=1023, period=period,
                     code_rate=(1023 << 32) // period, bin_first=0,
                     bin_step=signals.rate_word(500.0, rate), bins=1, mask_d=0x1F,
                     mask_c=0x1FFF, mask_i=0x1FFF, psh=5)
    cfg.words = -(-cfg.needed_samples() // 32)
    return cfg


def case_contention(job_bound=False):
    """Every lane on two-pass jobs of both bands at once, the E5 band on the full band, L1
    lobes on two RAM codes and E5 lobes on an LFSR pilot and a RAM data code, a secondary
    code on every code, an E5 snapshot and search, and host writes into the code RAM
    throughout. Both bands' first boundary bursts fall in one chunk. The run ends a few
    chunks after the bursts. With `job_bound` every lane job, also one taken by an idle
    lane, must end within the worst-case job."""
    name = "full_load_job_bound" if job_bound else "full_load_contention"
    case = AcqCase(name, lanes=LANES, l1_channels=L1_CHANNELS, e5_channels=E5_CHANNELS)
    l1 = signals.l1_stream(seed=84)
    e5 = signals.e5_stream(seed=85)
    l1_start = 8
    e5_start = 2 * l1_start
    for slot, word in zip(E5_DATA_SLOTS, E5_DATA_WORDS):
        case.codes.load_ram(256 * word, random_code(10230, 6100 + slot))
        case.codes.set_slot(slot, CodeSlot(source=0, ram_base=256 * word, length=10230))
    l1_members = aligned(lambda shift: [l1_channel(case, ch, l1, l1_start, shift,
                                                   slots=CONTENTION_L1_SLOTS, data=True,
                                                   secondaries=True)
                                        for ch in range(L1_CHANNELS)])
    burst = boundary_chunk(l1_members[0])
    e5_members = e5_burst_with_l1(case, e5, e5_start, burst, False, data_slots=E5_DATA_SLOTS,
                                  secondaries=True)
    channels = l1_members + e5_members
    print("full_load: contention bursts in L1 chunk %d and E5 chunk %d"
          % (burst, boundary_chunk(e5_members[0])))

    cfg = e5_search_cfg()
    snapshot_chunks = -(-32 * cfg.words * cfg.decim // CHUNK)
    l1_end = burst + CONTENTION_TAIL_CHUNKS
    e5_end = 2 * l1_end
    l1_chunks = l1_end + 4
    e5_chunks = max(e5_end + 8, 2 * (l1_start + 1) + snapshot_chunks + 4)
    case.add_stream(STREAM_L1, l1, [channel.signal for channel in l1_members], l1_chunks)
    case.add_stream(STREAM_E5, e5, [channel.signal for channel in e5_members], e5_chunks)

    script = case.script
    script.wait(0x1000)
    case.setup(ring_size_log2=17)
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    case.acq_ring()
    case.configure(cfg)
    script.note("both streams from sample 0, starts a few chunks ahead")
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    script.add("wait_samples", "l1", "%x" % ((l1_start - START_LEAD_CHUNKS) * CHUNK),
               "%x" % 0x40000)
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    script.note("an E5 snapshot and search beside the load")
    script.wr(reg_acq(acq.REG_CTRL), acq.CTRL_START)
    case.acq_records.append(search_record(cfg))

    for channel in channels:
        if channel.ch not in CHECKED:
            continue
        stream_chunks = l1_chunks if channel.ch < L1_CHANNELS else e5_chunks
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                   channel.state, stream_chunks - channel.start_chunk, 1)
    floors = {}
    for band, members in ((0, l1_members), (1, e5_members)):
        mine = [record for record in case.records
                if ((record[0] >> 8) & 0x7F) in [channel.ch for channel in members]]
        floors[band] = prompt_floor(mine)
    for channel in channels:
        if channel.ch not in CHECKED:
            script.add("loose", "%x" % channel.ch, "%x" % floors[int(channel.ch >= L1_CHANNELS)])

    script.note("host writes into code RAM words of no code while the load runs")
    script.add("code_writes", "%x" % FREE_WORDS[0], "%x" % FREE_WORDS[1], "l1",
               "%x" % (l1_end * CHUNK), "%x" % 0x200000)
    script.add("wait_samples", "e5", "%x" % (e5_end * CHUNK), "%x" % 0x100000)
    script.add("dumps", "%x" % (L1_CHANNELS + E5_CHANNELS), "%x" % 0x100000)
    script.add("acq_records", "1", "%x" % 0x400000)
    script.add("load_check", "%x" % SLACK_LIMIT_PERCENT, "%x" % LATENCY_LIMIT)
    if job_bound:
        script.add("job_check", "%x" % PACKAGE.params["WORST_JOB_CYCLES"])
    for channel in channels:
        case.stop(channel.ch)
    script.add("acq_final")
    script.add("final", "%x" % 0x8000)
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, 0)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--loops", choices=("open", "closed"), default="open")
    parser.add_argument("--e5", choices=("full", "sideband"), default="full",
                        help="E5 mode of the open-loop run")
    parser.add_argument("--contention", action="store_true",
                        help="the short open-loop run with the most ring and code traffic")
    parser.add_argument("--job-bound", action="store_true",
                        help="with --contention, hold every lane job to the worst-case job")
    args = parser.parse_args(argv)
    if args.loops == "closed" and args.e5 == "sideband":
        parser.error("the closed-loop run is on the full band only")
    if args.contention and (args.loops == "closed" or args.e5 == "sideband"):
        parser.error("the contention run is open loop on the full band")
    if args.job_bound and not args.contention:
        parser.error("--job-bound goes with --contention")
    if args.contention:
        case = case_contention(args.job_bound)
        command = "dv/tests/top/gen_load.py --contention"
        if args.job_bound:
            command += " --job-bound"
    else:
        case = case_full_load(args.loops == "closed", args.e5 == "sideband")
        command = "dv/tests/top/gen_load.py --loops %s" % args.loops
    if args.e5 == "sideband":
        command += " --e5 sideband"
    case.write(args.out, command)
    if args.loops == "closed":
        write_symbols(case, args.out, "generated by " + command)
    checked = CHECKED_CLOSED if args.loops == "closed" else CHECKED
    print("full_load: %d model records for channels %s" % (len(case.records), list(checked)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Case folders for tb_top on symbol synchronization."""

import argparse
import copy
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from dv.model import signals  # noqa: E402
from dv.model.codes import CodeSlot, bits_to_signs, random_code  # noqa: E402
from dv.model.lane import CHUNK, MASK32, LaneCfg  # noqa: E402
from dv.model.stimulus import STREAM_E5, STREAM_L1, lane_cfg_value  # noqa: E402
from dv.model.sync import (SYM_HISTOGRAM, SYM_SECONDARY, sym_value,  # noqa: E402
                           sync_refusal)
from gen_top import (CHAN_COMMIT, CHAN_START, CHAN_STATUS, PACKAGE, REG_CMD_STATUS,  # noqa: E402
                     REG_IRQ_RAW, REG_IRQ_STATUS, REG_REFUSED, ST_ACTIVE, ST_COMMIT,
                     ST_OUTSTANDING, ST_ERROR, IRQ_CFG_ERROR, Case, closing_checks, reg_chan,
                     start_state, write_start_params)
from gen_track import (ALTBOC_RATIO, BOC11_HALF, BOC11_RATIO, COMB_SYNC_SEARCH,  # noqa: E402
                       SYNC_SEARCH_RESET, LoopSettings, distinct_code, dump_sample, follow,
                       symbol_ring, write_symbols)

CFG_ERR_TAP_OFF, CFG_ERR_INT_LEN, CFG_ERR_SYNC = 2, 4, 11
CORE_HZ = 409.2e6
# the engine's read of a window and of eight secondary words, and one lane job
SEARCH_READ, JOB_CYCLES = 64, 544
SYMBOL_BASE = 0x12_3490_0000
RECORD_TIMEOUT = 0x4000000
# the testbench's sample files hold at most 2^20 samples a stream
STREAM_LIMIT = 1 << 20


class Sky:
    """One satellite signal of a case and the channel that follows it open-loop from its true
    state, with code 0's secondary index `shift` chips behind the signal. `components` are
    the signal's (code bits, secondary bits, data bits, epochs per data bit and, optionally,
    quadrature) on one lobe or, for a split channel, on each of two lobes. With
    `pilot_quadrature` the channel's carrier starts a quarter cycle on, so that pilots carried
    in quadrature lie on the in-phase prompt."""

    def __init__(self, case, ch, stream_id, stream, cfg, loop_cfg, components, start_chunk,
                 chip_rate, carrier, doppler, epoch, shift=0, side=0, sym_per_chip=1,
                 subcarrier=0.0, cn0=52.0, pilot_quadrature=False):
        self.ch, self.band, self.e5_mode = ch, int(stream_id != STREAM_L1), 0
        self.stream_id, self.stream, self.rate = stream_id, stream, stream.rate
        self.start_chunk = start_chunk
        self.cfg, self.loop_cfg = cfg, loop_cfg
        self.period = cfg.code_len / chip_rate
        lobes = []
        for lobe_side, parts in components:
            lobe = []
            for code, secondary, data, epochs, *quadrature in parts:
                lobe.append(signals.Component(
                    code=bits_to_signs(code), amplitude=1.0, sym_per_chip=sym_per_chip,
                    quadrature=bool(quadrature and quadrature[0]),
                    secondary=None if secondary is None else bits_to_signs(secondary),
                    data=None if data is None else bits_to_signs(data),
                    epochs_per_symbol=epochs))
            lobes.append(signals.Lobe(lobe_side, lobe))
        # the code phase is chosen so that the start falls `epoch` epochs into the data grid
        code_len = cfg.code_len
        t = start_chunk * CHUNK / stream.rate
        self.signal = signals.Signal(lobes=lobes, chip_rate=chip_rate, carrier=carrier,
                                     subcarrier_ratio=subcarrier, doppler=doppler,
                                     code_phase=0.0, cn0_dbhz=cn0)
        first = self.signal.chip_phase(t)
        whole = int(np.floor(first / code_len))
        self.signal.code_phase = (epoch - whole) * code_len + 211.37
        self.nco, self.state = start_state(self.signal, stream, start_chunk, cfg)
        if side:
            # a single-lobe channel on one lobe of the band turns its carrier by the lobe's
            # offset, which moves with the code phase
            chip = self.signal.chip_phase(t)
            cycles = self.signal.carrier_cycles(t) + side * subcarrier * chip
            word = int(np.floor(cycles * 2 ** 32)) & ((1 << 64) - 1)
            self.nco["carr_phase"], self.nco["carr_cycles"] = word & MASK32, word >> 32
            rate = doppler + side * subcarrier * chip_rate * (1 + doppler / carrier)
            self.state["carr_rate"] = signals.rate_word(rate, stream.rate)
        if pilot_quadrature:
            word = ((self.nco["carr_cycles"] << 32) | self.nco["carr_phase"]) + (1 << 30)
            self.nco["carr_phase"], self.nco["carr_cycles"] = word & MASK32, word >> 32 & MASK32
        length = cfg.sec_len[0]
        if length:
            self.truth = self.nco["sec_idx"][0]
            self.nco["sec_idx"][0] = (self.truth - shift) % length
        # codes that follow code 0 start off their phase, and take code 0's at its first move
        if shift:
            for j in (1, 2, 3):
                if cfg.sec_follow[j] and cfg.sec_len[j]:
                    self.nco["sec_idx"][j] = (self.nco["sec_idx"][j] + 1 + j) % cfg.sec_len[j]

    def run(self, case, chunks, mandatory, commits=None, settings=None):
        block, channel = follow(case, self, settings or LoopSettings(), chunks, mandatory,
                                commits=commits)
        self.block, self.channel = block, channel
        return channel

    def check_length(self, case):
        samples = len(case.streams[self.stream_id][0])
        expect(samples <= STREAM_LIMIT, "%s: %d samples in a stream" % (case.name, samples))

    def epochs_per_chunk(self):
        return CHUNK / (self.period * self.rate)


class Slots:
    """Code RAM slots and secondary memory of a case, handed out in order."""

    def __init__(self, case):
        self.case = case
        self.next = 0
        self.bases = {}

    def code(self, bits):
        slot = self.next
        self.next += 1
        base = slot * 16384
        self.case.codes.load_ram(base, bits)
        self.case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=len(bits)))
        return slot

    def secondary(self, ch, bits):
        base = self.bases.get(ch, 0)
        self.case.codes.load_secondary(ch, base, bits)
        self.bases[ch] = base + len(bits)
        return base


def open_loop(pll_type, lobe_phase=0, sc_half_period=0):
    return dict(dll_type=0, dll_norm=1, pll_type=pll_type, loop_closed=0, dump_ms_log2=0,
                cn0_threshold=30, lobe_phase=lobe_phase, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0,
                fll_k2=0, dll_k1=0, dll_k2=0, sdll_k1=0, sc_half_period=sc_half_period,
                code_rate_nominal=0, carrier_to_code=0, pli_threshold=0x4000)


def edge_bits(count, seed, lead=4):
    """Data bits that change at each of the first `lead` edges, then at random."""
    bits = signals.random_bits(count, seed)
    bits[:lead] = np.arange(lead) & 1
    return bits


def coded(slots, ch, cfg, j, bits, follow=0):
    cfg.sec_base[j] = slots.secondary(ch, bits)
    cfg.sec_len[j] = len(bits)
    cfg.sec_follow[j] = follow


# signal families

def ca_like(case, slots, ch, stream, start_chunk, seed, epoch=7, bit_win=3):
    """Data-only BPSK with 20-epoch bits and no secondary code, found by histogram."""
    code = random_code(511, seed)
    data = edge_bits(256, seed)
    cfg = LaneCfg(int_len=1, code_len=511, el_off=256, vel_off=512, pilot_slot0=slots.code(code),
                  sym=sym_value(mode=SYM_HISTOGRAM, len0=20, out=1), bit_win=bit_win)
    return Sky(case, ch, STREAM_L1, stream, cfg, open_loop(0), [(0, [(code, None, data, 20)])],
               start_chunk, 10.23e6, signals.F_L1, -1300.0, epoch)


def e1_like(case, slots, ch, stream, start_chunk, seed, shift=9, overlay_len=25, sym=None):
    """Split BOC(1,1) at five times its rates: a pilot with a 25-chip secondary code on code 0
    and lobe 1's pilot, searched signed, and a data code with one symbol an epoch."""
    pilot, data_code = random_code(511, seed), random_code(511, seed + 1)
    overlay = distinct_code(overlay_len, seed + 2, width=32)
    data = signals.random_bits(1024, seed + 3)
    pilot_slot, data_slot = slots.code(pilot), slots.code(data_code)
    cfg = LaneCfg(split=1, data_en=1, int_len=1, code_len=511, el_off=128, vel_off=512,
                  lobe_ratio=BOC11_RATIO, pilot_slot0=pilot_slot, pilot_slot1=pilot_slot,
                  data_slot0=data_slot, data_slot1=data_slot, sec_win=2,
                  sym=sym if sym is not None else sym_value(mode=SYM_SECONDARY, len0=1, out=1,
                                                            sec_search=1))
    base = slots.secondary(ch, overlay)
    cfg.sec_base = [base, 0, base, 0]
    cfg.sec_len = [overlay_len, 0, overlay_len, 0]
    cfg.sec_follow = [0, 0, 1, 0]
    # E1-B and E1-C share the carrier phase, so both lie on the in-phase prompt
    return Sky(case, ch, STREAM_L1, stream, cfg,
               open_loop(1, lobe_phase=32768, sc_half_period=BOC11_HALF),
               [(0, [(pilot, overlay, None, 1), (data_code, None, data, 1)])], start_chunk,
               5 * signals.F_CHIP_L1, signals.F_L1, 900.0, 3, shift=shift, sym_per_chip=2,
               subcarrier=1.0)


def l1c_like(case, slots, ch, stream, start_chunk, seed, shift=1234):
    """A pilot with an 1,800-chip overlay found within one window of 256 dumps, and a data code
    with one symbol an epoch."""
    pilot, data_code = random_code(511, seed), random_code(511, seed + 1)
    overlay = random_code(1800, seed + 2)
    data = signals.random_bits(4096, seed + 3)
    cfg = LaneCfg(data_en=1, int_len=1, code_len=511, el_off=256, vel_off=512,
                  pilot_slot0=slots.code(pilot), data_slot0=slots.code(data_code),
                  sym=sym_value(mode=SYM_SECONDARY, len0=1, out=1, sec_search=1), sec_win=0)
    coded(slots, ch, cfg, 0, overlay)
    return Sky(case, ch, STREAM_L1, stream, cfg, open_loop(1),
               [(0, [(pilot, overlay, None, 1), (data_code, None, data, 1)])], start_chunk,
               10.23e6, signals.F_L1, 2100.0, 5, shift=shift)


def b1i_like(case, slots, ch, stream, start_chunk, seed, shift=7):
    """Data-only BPSK whose 20-chip NH code is found on magnitude by a Costas channel, then its
    20-epoch bits by histogram."""
    code = random_code(511, seed)
    nh = distinct_code(20, seed + 1, magnitude=True, width=32, symbol=20)
    data = edge_bits(256, seed + 2)
    cfg = LaneCfg(int_len=1, code_len=511, el_off=256, vel_off=512, pilot_slot0=slots.code(code),
                  sym=sym_value(mode=SYM_HISTOGRAM, len0=20, out=1, sec_search=1), bit_win=2,
                  sec_win=2)
    coded(slots, ch, cfg, 0, nh)
    return Sky(case, ch, STREAM_L1, stream, cfg, open_loop(0), [(0, [(code, nh, data, 20)])],
               start_chunk, 10.23e6, signals.F_L1, -2400.0, 11, shift=shift)


def altboc_like(case, slots, ch, stream, start_chunk, seed, shift=37):
    """Full-band AltBOC with a message per lobe: E5a-I symbols of 20 epochs on its 20-chip code
    and E5b-I symbols of 4 epochs on its 4-chip code, timed from the E5a-Q pilot's 100-chip
    code, which is searched signed on lobe 0 while the other three codes follow it."""
    codes = [random_code(1022, seed + k) for k in range(4)]
    pilot_a = random_code(100, seed + 10)
    data_a = random_code(20, seed + 11)
    pilot_b = random_code(100, seed + 12)
    data_b = random_code(4, seed + 13)
    bits_a, bits_b = signals.random_bits(256, seed + 14), signals.random_bits(1024, seed + 15)
    cfg = LaneCfg(split=1, altboc=1, data_en=1, int_len=1, code_len=1022, el_off=128,
                  vel_off=341, lobe_ratio=ALTBOC_RATIO, pilot_slot0=slots.code(codes[0]),
                  data_slot0=slots.code(codes[1]), pilot_slot1=slots.code(codes[2]),
                  data_slot1=slots.code(codes[3]),
                  sym=sym_value(mode=SYM_SECONDARY, len0=20, lobes=1, len1=4, out=1,
                                sec_search=1, quad=1), sec_win=4)
    for j, bits in enumerate((pilot_a, data_a, pilot_b, data_b)):
        coded(slots, ch, cfg, j, bits, follow=int(j > 0))
    # each lobe carries its pilot in quadrature to its data
    lobes = [(-1, [(codes[0], pilot_a, None, 1, True), (codes[1], data_a, bits_a, 20, False)]),
             (1, [(codes[2], pilot_b, None, 1, True), (codes[3], data_b, bits_b, 4, False)])]
    return Sky(case, ch, STREAM_E5, stream, cfg, open_loop(1), lobes, start_chunk,
               signals.F_CHIP_E5, signals.F_E5, 1500.0, 13, shift=shift,
               subcarrier=signals.ALTBOC_RATIO, pilot_quadrature=True)


def l5_like(case, slots, ch, stream, start_chunk, seed, epoch, shift):
    """A single-lobe channel on the lower lobe of the full band: the Q5 pilot's 20-chip NH code
    searched signed on code 0, and I5's 10-chip NH code following it, with 10-epoch symbols."""
    pilot, data_code = random_code(1022, seed), random_code(1022, seed + 1)
    nh20 = distinct_code(20, seed + 2, width=32)
    nh10 = random_code(10, seed + 3)
    data = signals.random_bits(512, seed + 4)
    cfg = LaneCfg(data_en=1, int_len=1, code_len=1022, el_off=256, vel_off=512,
                  pilot_slot0=slots.code(pilot), data_slot0=slots.code(data_code),
                  sym=sym_value(mode=SYM_SECONDARY, len0=10, out=1, sec_search=1, quad=1),
                  sec_win=2)
    coded(slots, ch, cfg, 0, nh20)
    coded(slots, ch, cfg, 1, nh10, follow=1)
    return Sky(case, ch, STREAM_E5, stream, cfg, open_loop(1),
               [(-1, [(pilot, nh20, None, 1, True), (data_code, nh10, data, 10, False)])],
               start_chunk, signals.F_CHIP_E5, signals.F_E5, -800.0 - 300.0 * (ch % 4), epoch,
               shift=shift, side=-1, subcarrier=signals.ALTBOC_RATIO, pilot_quadrature=True)


# checks on the model's run

def search_latency(name, skies, channels):
    """The model applies a window's result at the channel's next set. Check that an engine that
    takes its requests in any order, reads for SEARCH_READ cycles and then takes W + K + 16,
    has finished every search before that set, with every other lane job in between."""
    entries = []
    for sky in skies:
        chunk_cycles = CHUNK / sky.rate * CORE_HZ
        discs = sky.channel.discs
        for entry in sky.block.sync.searches:
            index = entry["set"]
            if index + 1 >= len(discs):
                continue
            when = (discs[index]["chunk"] + 1) * chunk_cycles
            spacing = (discs[index + 1]["chunk"] - discs[index]["chunk"]) * chunk_cycles \
                - channels * JOB_CYCLES
            entries.append((when, spacing, entry["width"] + entry["length"] + 16 + SEARCH_READ,
                            sky.ch))
    for when, spacing, _, ch in entries:
        load = sum(cycles for other, _, cycles, _ in entries if abs(other - when) < spacing)
        if load >= spacing:
            raise SystemExit("%s: channel %d's search may take %d cycles, its next set can come "
                             "%d cycles after its window" % (name, ch, load, spacing))
    return len(entries)


def moves_of(channel):
    return [index for index in range(1, len(channel.updates))
            if channel.updates[index]["ctl"]["sync_toggle"]
            != channel.updates[index - 1]["ctl"]["sync_toggle"]]


def locks_of(channel):
    return [beats for beats in channel.symbols if beats[0] >> 56 & 0b101 == 0b101]


def symbol_records(channel, stream=None, events=False):
    out = []
    for beats in channel.symbols:
        flags = beats[0] >> 56 & 0xFF
        if bool(flags & 1) != events:
            continue
        if stream is not None and (flags >> 3 & 1) != stream:
            continue
        out.append(beats)
    return out


def soft_values(records):
    values = []
    for beats in records:
        data = beats[1] >> 24 & 0xFFFFFF
        values.append(data - (1 << 24) if data >> 23 else data)
    return values


def event_dump(channel, beats):
    sample = beats[0] >> 64 & ((1 << 42) - 1)
    return next(index for index, dump in enumerate(channel.dumps) if dump_sample(dump) == sample)


def expect(condition, message):
    if not condition:
        raise SystemExit(message)


def require(case, sky, mandatory):
    """Mark the channel's symbol records up to its last required dump as required."""
    last = dump_sample(sky.channel.dumps[mandatory - 1])
    for beats in sky.channel.symbols:
        sample = beats[0] >> 64 & ((1 << 42) - 1)
        case.symbols.append((beats[0] | beats[1] << 128, 0 if sample <= last else 1))


def begin_run(case, skies, stream_name):
    script = case.script
    script.wait(0x1000)
    script.add("samples", stream_name, "1")
    # rings large enough to hold every record written while the script waits on other events
    case.setup(ring_size_log2=17)
    case.load_codes()
    LoopSettings().write(script)
    symbol_ring(script, SYMBOL_BASE, 14)
    script.rd(COMB_SYNC_SEARCH, SYNC_SEARCH_RESET)
    for sky in skies:
        case.commit(sky.ch, sky.cfg, sky.loop_cfg)
    script.add("wait_samples", stream_name, "%x" % CHUNK, "%x" % 0x10000)
    for sky in skies:
        case.start(sky.ch, sky.start_chunk, sky.nco, sky.state["carr_rate"],
                   sky.state["code_rate"])


def end_run(case, skies, refused=0):
    for sky in skies:
        sky.check_length(case)
    script = case.script
    required = sum(1 for _, flags in case.symbols if not flags & 1)
    script.add("records", "%x" % RECORD_TIMEOUT, "%x" % len(case.records))
    script.add("symbols", "%x" % RECORD_TIMEOUT, "%x" % required)
    for sky in skies:
        case.stop(sky.ch)
    for sky in skies:
        script.poll(reg_chan(sky.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                    0x8000)
    script.add("symbols_final")
    closing_checks(case, refused)


def chunks_for(sky, dumps):
    return int((dumps + 4) / sky.epochs_per_chunk() * max(1, sky.cfg.int_len)) + 4


# cases

def case_mixed_l1():
    """Four L1 channels with synchronization settings of their own in one run: a C/A-like
    data-only channel whose bit edges come from the histogram, an E1-like split channel whose
    pilot overlay is searched signed and whose data gives one symbol an epoch on the symbol
    link alone, with its records off, an L1C-like
    pilot whose 1,800-chip overlay is found within one window of 256 dumps, and a B1I-like
    data-only channel whose NH code is found on magnitude before its bits by histogram."""
    case = Case("sync_mixed_sky_l1")
    slots = Slots(case)
    stream = signals.l1_stream(seed=1201)
    skies = [ca_like(case, slots, 0, stream, 3, 1210),
             e1_like(case, slots, 1, stream, 4, 1220,
                     sym=sym_value(mode=SYM_SECONDARY, len0=1, out=0, sec_search=1)),
             l1c_like(case, slots, 2, stream, 5, 1230),
             b1i_like(case, slots, 3, stream, 6, 1240)]
    wanted = {0: 125, 1: 44, 2: 262, 3: 125}
    last = max(sky.start_chunk + chunks_for(sky, wanted[sky.ch]) for sky in skies)
    case.add_stream(STREAM_L1, stream, [sky.signal for sky in skies], last + 6)
    begin_run(case, skies, "l1")
    case.symbols = []
    for sky in skies:
        sky.run(case, last - sky.start_chunk, wanted[sky.ch])
        require(case, sky, wanted[sky.ch])
    searches = search_latency(case.name, skies, len(skies))

    ca, e1, l1c, b1i = (sky.channel for sky in skies)
    bit_events = [beats for beats in ca.symbols if beats[0] >> 56 & 0b101 == 0b001]
    expect(len(bit_events) == 1 and not moves_of(ca) and len(symbol_records(ca)) >= 2,
           "%s: C/A-like %d bit events, %d symbols" % (case.name, len(bit_events),
                                                       len(symbol_records(ca))))
    for sky, name in ((skies[1], "E1-like"), (skies[2], "L1C-like"), (skies[3], "B1I-like")):
        channel = sky.channel
        locks, moves = locks_of(channel), moves_of(channel)
        shift = channel.updates[moves[0]]["ctl"]["sec_delta"][0] if moves else None
        expect(len(locks) == 1 and moves and shift == (sky.truth - sky.nco["sec_idx"][0])
               % sky.cfg.sec_len[0],
               "%s: %s %d locks, moves %s, shift %s" % (case.name, name, len(locks), moves, shift))
    width = 256
    expect(moves_of(l1c)[0] == width + 1,
           "%s: the L1C-like lock comes at update %d" % (case.name, moves_of(l1c)[0]))
    e1_items = [item for item, _ in e1.items if not item["flush"]]
    expect(not symbol_records(e1) and len(e1_items) >= 6 and len(symbol_records(l1c)) >= 3,
           "%s: E1-like %d symbol records and %d link symbols, L1C-like %d symbols"
           % (case.name, len(symbol_records(e1)), len(e1_items), len(symbol_records(l1c))))
    b1i_bits = [beats for beats in b1i.symbols if beats[0] >> 56 & 0b101 == 0b001]
    expect(len(b1i_bits) == 1 and len(symbol_records(b1i)) >= 2,
           "%s: B1I-like %d bit events, %d symbols" % (case.name, len(b1i_bits),
                                                       len(symbol_records(b1i))))
    print("%s: %d searches; C/A-like bit edge at dump %d; E1-like, L1C-like and B1I-like locks "
          "at updates %s; symbols %s" % (case.name, searches, event_dump(ca, bit_events[0]),
                                         [moves_of(sky.channel)[0] for sky in skies[1:]],
                                         [len([item for item, _ in sky.channel.items
                                               if not item["flush"]]) for sky in skies]))
    end_run(case, skies)
    return case


def last_dump_before(channel, chunk):
    """The channel's last dump whose boundary lies in a chunk up to `chunk`."""
    return max((dump for dump in channel.dumps if dump["chunk"] <= chunk
                and (dump["chunk"] < chunk or dump["offset"] < CHUNK)), key=dump_sample)


def commit_script(case, sky, cfg, held, error=0):
    """Write a configuration and commit it while a lane holds chunk `held` of the channel, so
    that it applies from chunk held + 1."""
    script = case.script
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(cfg), "loop": sky.loop_cfg})
    for k in range(16):
        script.wr(reg_chan(sky.ch, 4 * k), (value >> (32 * k)) & MASK32)
    script.add("busy", "%x" % sky.ch, "%x" % held, "%x" % 0x800000)
    script.wr(reg_chan(sky.ch, CHAN_COMMIT), 0)
    if error:
        script.poll(reg_chan(sky.ch, CHAN_STATUS), ST_ACTIVE | error << 12,
                    ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x8000)
    else:
        script.poll(reg_chan(sky.ch, CHAN_STATUS), ST_ACTIVE,
                    ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x8000)


def case_mixed_e5():
    """The full E5 band with an AltBOC channel whose lobes carry messages of their own, 20-epoch
    symbols on lobe 0 and 4-epoch symbols on lobe 1 timed from the E5a pilot's code, and three
    L5-like channels on the band's lower lobe started at different offsets on their 10-epoch
    symbol grid. Each L5-like channel finds its Q5 NH code and forms symbols from the I5 code
    that follows it; software then lengthens its integrations to ten epochs, at a chunk chosen
    so that each channel's first long boundary lies off the grid by a different number of
    epochs, and the synchronization unit moves the epoch count onto the grid."""
    case = Case("sync_mixed_sky_e5")
    slots = Slots(case)
    stream = signals.e5_stream(intermediate=1.5e6, seed=1301)
    altboc = altboc_like(case, slots, 4, stream, 3, 1310)
    l5 = [l5_like(case, slots, 5 + k, stream, 4 + k, 1320 + 10 * k, epoch=epoch, shift=shift)
          for k, (epoch, shift) in enumerate(((2, 5), (5, 13), (8, 1)))]
    skies = [altboc, *l5]
    wanted = {4: 110}
    long_wanted = 4
    horizon = altboc.start_chunk + chunks_for(altboc, wanted[4])
    case.add_stream(STREAM_E5, stream, [sky.signal for sky in skies], horizon + 6)

    # a trial run without the commits gives the data index at every boundary, from which each
    # channel's commit chunk is chosen, so that the first long boundaries lie off the grid by
    # three different numbers of epochs
    generations = dict(case.gen)
    held = {}
    used = set()
    earliest = 0
    for sky in l5:
        case.gen[sky.ch] = 1
        kept = len(case.records)
        trial = sky.run(case, horizon - sky.start_chunk, 0)
        del case.records[kept:]
        case.links.pop()
        locked = trial.dumps[moves_of(trial)[0]]["chunk"]
        chunk = max(locked + int(16 / sky.epochs_per_chunk()), earliest)
        while True:
            offset = (last_dump_before(trial, chunk)["sec_idx"][1] + 1) % 10
            if offset and offset not in used:
                break
            chunk += 1
        used.add(offset)
        held[sky.ch] = chunk
        earliest = chunk + 8
    case.gen = generations
    last = max(horizon, max(held.values()) + int((long_wanted + 2) * 10 / l5[0].epochs_per_chunk()))
    if last > horizon:
        case.add_stream(STREAM_E5, stream, [sky.signal for sky in skies], last + 6)

    begin_run(case, skies, "e5")
    case.symbols = []
    for sky in skies:
        commits = None
        mandatory = wanted.get(sky.ch)
        if sky in l5:
            longer = copy.deepcopy(sky.cfg)
            longer.int_len = 10
            commits = {held[sky.ch] + 1: longer}
            sky.longer = longer
        channel = sky.run(case, last - sky.start_chunk, 0, commits=commits)
        if mandatory is None:
            long_dumps = [index for index, dump in enumerate(channel.dumps)
                          if dump["chunk"] > held[sky.ch]]
            mandatory = long_dumps[long_wanted - 1] + 1
        for index in range(len(channel.records)):
            value, _ = case.records[len(case.records) - len(channel.records) + index]
            case.records[len(case.records) - len(channel.records) + index] = \
                (value, 0 if index < mandatory else 1)
        case.links[-1][1] = dump_sample(channel.dumps[mandatory - 1])
        require(case, sky, mandatory)
        sky.mandatory = mandatory
    searches = search_latency(case.name, skies, len(skies))

    channel = altboc.channel
    moves = moves_of(channel)
    lobe0, lobe1 = symbol_records(channel, 0), symbol_records(channel, 1)
    expect(len(locks_of(channel)) == 1 and len(moves) == 1
           and channel.updates[moves[0]]["ctl"]["sec_delta"][0] == 37
           and len(lobe0) >= 2 and len(lobe1) >= 10,
           "%s: AltBOC moves %s, %d lobe 0 and %d lobe 1 symbols"
           % (case.name, moves, len(lobe0), len(lobe1)))
    expect(all(beats[1] >> 48 & 0xFF == 20 for beats in lobe0)
           and all(beats[1] >> 48 & 0xFF == 4 for beats in lobe1),
           "%s: symbol lengths of the two streams" % case.name)
    # the data lie in quadrature to the pilot, so symbols summed from the wrong part of the
    # data prompt would be noise about zero
    for sky in skies:
        for stream in range(2):
            values = np.abs(soft_values(symbol_records(sky.channel, stream)))
            expect(not len(values) or values.min() > np.median(values) / 2,
                   "%s: channel %d stream %d soft values %s" % (case.name, sky.ch, stream,
                                                                  values.tolist()))
    offsets = []
    for sky in l5:
        channel = sky.channel
        moves = moves_of(channel)
        deltas = [channel.updates[index]["ctl"]["epoch_delta"] for index in moves]
        expect(len(moves) == 2 and deltas[1] != 0
               and channel.updates[moves[1]]["ctl"]["sec_delta"] == [0, 0, 0, 0],
               "%s: L5-like channel %d moves %s with epoch deltas %s"
               % (case.name, sky.ch, moves, deltas))
        long_symbols = [beats for beats in symbol_records(channel)
                        if beats[0] >> 64 & ((1 << 42) - 1) > (held[sky.ch] + 1) * CHUNK]
        expect(len(long_symbols) >= 4 and all(beats[1] >> 56 & 0x7FF in (9, 19)
                                              for beats in long_symbols),
               "%s: L5-like channel %d long symbols %d" % (case.name, sky.ch,
                                                           len(long_symbols)))
        offsets.append(deltas[1])
    expect(len(set(offsets)) == 3, "%s: epoch moves %s" % (case.name, offsets))
    print("%s: %d searches; AltBOC lock at update %d with %d and %d symbols; L5-like commits "
          "after chunks %s, epoch moves %s" % (case.name, searches, moves_of(altboc.channel)[0],
                                               len(lobe0), len(lobe1),
                                               [held[sky.ch] for sky in l5], offsets))

    for sky in sorted(l5, key=lambda sky: held[sky.ch]):
        case.script.note("ten-epoch integrations on channel %d" % sky.ch)
        commit_script(case, sky, sky.longer, held[sky.ch])
    end_run(case, skies)
    return case


def refused_commit(case, sky, cfg, error):
    expect(error != CFG_ERR_SYNC or sync_refusal(cfg),
           "%s: the model's refusal rule and the case disagree" % case.name)
    script = case.script
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(cfg), "loop": sky.loop_cfg})
    for k in range(16):
        script.wr(reg_chan(sky.ch, 4 * k), (value >> (32 * k)) & MASK32)
    script.wr(reg_chan(sky.ch, CHAN_COMMIT), 0)
    script.poll(reg_chan(sky.ch, CHAN_STATUS), ST_ACTIVE | error << 12,
                ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x8000)
    script.rd(REG_CMD_STATUS, error << 12 | sky.ch << 4, 0xF7F6)


def case_commit_refused():
    """Commits refused with CFG_ERR_SYNC while two channels run with symbols on: an integration
    length that does not divide N0 of a histogram channel, a symbol mode of 3, and one that
    divides N0 but not N1 of a split channel whose lobes carry separate messages. Where a
    lower error code also applies, that code is latched. Both channels run on with their old
    configuration until a commit with a length that divides every N is taken."""
    case = Case("sync_commit_refused")
    slots = Slots(case)
    stream = signals.l1_stream(seed=1401)
    histogram = ca_like(case, slots, 1, stream, 3, 1410, bit_win=2)
    two = e1_like(case, slots, 2, stream, 4, 1420, shift=0, overlay_len=12,
                  sym=sym_value(mode=SYM_SECONDARY, len0=4, lobes=1, len1=6, out=1))
    skies = [histogram, two]
    changes = {}
    for sky, length in ((histogram, 4), (two, 2)):
        changes[sky.ch] = copy.deepcopy(sky.cfg)
        changes[sky.ch].int_len = length
        expect(not sync_refusal(changes[sky.ch]), "%s: a valid commit is refused" % case.name)
    last = 420
    case.add_stream(STREAM_L1, stream, [sky.signal for sky in skies], last + 6)

    # trial runs place each accepted commit where its first long boundary is off the grid, so
    # that the synchronization unit moves the epoch count after it
    held = {}
    generations = dict(case.gen)
    for sky, chunk in ((histogram, 260), (two, 200)):
        case.gen[sky.ch] = 1
        while True:
            kept = len(case.records)
            trial = sky.run(case, last - sky.start_chunk, 0, commits={chunk + 1: changes[sky.ch]})
            del case.records[kept:]
            case.links.pop()
            if any(trial.dumps[index - 1]["chunk"] > chunk for index in moves_of(trial)):
                break
            chunk += 1
        held[sky.ch] = chunk
    case.gen = generations
    begin_run(case, skies, "l1")
    case.symbols = []
    for sky in skies:
        channel = sky.run(case, last - sky.start_chunk, 0,
                          commits={held[sky.ch] + 1: changes[sky.ch]})
        long_dumps = [index for index, dump in enumerate(channel.dumps)
                      if dump["chunk"] > held[sky.ch]]
        mandatory = long_dumps[min(len(long_dumps) - 1, 12)] + 1
        first = len(case.records) - len(channel.records)
        for index in range(len(channel.records)):
            case.records[first + index] = (case.records[first + index][0],
                                           0 if index < mandatory else 1)
        case.links[-1][1] = dump_sample(channel.dumps[mandatory - 1])
        require(case, sky, mandatory)
    bit_events = [beats for beats in histogram.channel.symbols if beats[0] >> 56 & 0b101 == 1]
    expect(bit_events and len(symbol_records(two.channel, 0)) >= 8
           and len(symbol_records(two.channel, 1)) >= 6,
           "%s: %d bit events, %d and %d symbols"
           % (case.name, len(bit_events), len(symbol_records(two.channel, 0)),
              len(symbol_records(two.channel, 1))))
    print("%s: bit edge at dump %d, commits after chunks %s, epoch moves at updates %s and %s, "
          "%d symbol records" % (case.name, event_dump(histogram.channel, bit_events[0]), held,
                                 moves_of(histogram.channel), moves_of(two.channel),
                                 len(case.symbols)))

    script = case.script
    script.add("records", "%x" % RECORD_TIMEOUT, "%x" % 24)
    refusals = []
    cfg = copy.deepcopy(histogram.cfg)
    cfg.int_len = 3
    refusals.append((histogram, cfg, CFG_ERR_SYNC))
    cfg = copy.deepcopy(histogram.cfg)
    cfg.sym = sym_value(mode=3, len0=20, out=1)
    refusals.append((histogram, cfg, CFG_ERR_SYNC))
    cfg = copy.deepcopy(histogram.cfg)
    cfg.int_len = 0
    refusals.append((histogram, cfg, CFG_ERR_INT_LEN))
    cfg = copy.deepcopy(histogram.cfg)
    cfg.sym, cfg.el_off, cfg.vel_off = sym_value(mode=3, len0=20, out=1), 600, 512
    refusals.append((histogram, cfg, CFG_ERR_TAP_OFF))
    cfg = copy.deepcopy(two.cfg)
    cfg.int_len = 4
    refusals.append((two, cfg, CFG_ERR_SYNC))
    for sky, cfg, error in refusals:
        case.script.note("commit refused with error %d" % error)
        refused_commit(case, sky, cfg, error)
    script.rd(REG_REFUSED, len(refusals))
    script.rd(REG_IRQ_RAW, IRQ_CFG_ERROR, IRQ_CFG_ERROR)
    script.wr(REG_IRQ_STATUS, IRQ_CFG_ERROR)
    for sky in sorted(skies, key=lambda sky: held[sky.ch]):
        case.script.note("a commit that every symbol length allows, on channel %d" % sky.ch)
        commit_script(case, sky, changes[sky.ch], held[sky.ch])
    end_run(case, skies, refused=len(refusals))
    return case


def searcher(case, slots, ch, stream, start_chunk, seed, shift, length=2048, width=64):
    """An L1 pilot whose 2,048-chip overlay is searched on a window of `width` dumps, the
    longest search the engine makes for a window of that width."""
    code = random_code(511, seed)
    overlay = random_code(length, seed + 1)
    cfg = LaneCfg(int_len=1, code_len=511, el_off=256, vel_off=512, pilot_slot0=slots.code(code),
                  sym=sym_value(sec_search=1), sec_win=width // 16 & 15)
    coded(slots, ch, cfg, 0, overlay)
    return Sky(case, ch, STREAM_L1, stream, cfg, open_loop(1), [(0, [(code, overlay, None, 1)])],
               start_chunk, 10.23e6, signals.F_L1, 400.0 - 700.0 * ch, 3, shift=shift)


def restarted(sky, start_chunk, shift):
    """The same channel started again at `start_chunk` on its signal, `shift` chips off."""
    again = copy.copy(sky)
    again.start_chunk = start_chunk
    again.nco, again.state = start_state(sky.signal, sky.stream, start_chunk, sky.cfg)
    length = sky.cfg.sec_len[0]
    if length:
        again.truth = again.nco["sec_idx"][0]
        again.nco["sec_idx"][0] = (again.truth - shift) % length
    again.state.update(again.nco)
    return again


def cut_after(case, sky, kept, index):
    """Keep the channel's records up to dump `index`, after which it is stopped."""
    channel = sky.channel
    del case.records[kept + index + 1:]
    case.records[kept:] = [(value, 0) for value, _ in case.records[kept:]]
    last = dump_sample(channel.dumps[index])
    case.links[-1][1] = last
    for beats in channel.symbols:
        if beats[0] >> 64 & ((1 << 42) - 1) <= last:
            case.symbols.append((beats[0] | beats[1] << 128, 0))
    expect(channel.dumps[index + 1]["chunk"] >= channel.dumps[index]["chunk"] + 2,
           "%s: channel %d's boundary after dump %d is less than two chunks away"
           % (case.name, sky.ch, index))
    return channel.dumps[index]["chunk"]


def start_script(case, sky):
    write_start_params(case, sky.ch, sky.start_chunk, sky.nco, sky.state["carr_rate"],
                       sky.state["code_rate"])


def case_restart_search():
    """A channel stopped and started twice while the engine searches the window that its last
    set completed, so that its generation comes back to the old run's value. The old run's
    result must not move the new run, which has no lock until its own window locks on a
    different shift. A second channel whose window completed in the same set keeps its own
    result, and the testbench checks that the restart reached the unit before the search of
    the restarted channel could have ended."""
    case = Case("sync_restart_search")
    slots = Slots(case)
    stream = signals.l1_stream(seed=1501)
    width, length = 64, 2048
    moved = searcher(case, slots, 1, stream, 3, 1510, shift=301, width=width)
    steady = searcher(case, slots, 2, stream, 3, 1520, shift=1777, width=width)
    first_run = int((width + 8) / moved.epochs_per_chunk())
    horizon = 3 + first_run + 8 + int((width + 24) / moved.epochs_per_chunk())
    case.add_stream(STREAM_L1, stream, [moved.signal, steady.signal], horizon + 6)

    begin_run(case, [moved, steady], "l1")
    case.symbols = []
    kept = len(case.records)
    moved.run(case, first_run, 0)
    expect(moves_of(moved.channel) == [width + 1],
           "%s: the first run's window does not lock" % case.name)
    stop_chunk = cut_after(case, moved, kept, width - 1)

    again = restarted(moved, stop_chunk + 3, shift=977)
    old_gen = case.gen[moved.ch]
    script = case.script
    start_script(case, again)
    script.note("two restarts while the window of set %d is searched" % (width - 1))
    script.add("await_set", "%x" % moved.ch, "%x" % width, "%x" % 0x2000000)
    for step in range(2):
        case.stop(moved.ch)
        script.wr(reg_chan(moved.ch, CHAN_START), 0)
        case.gen[moved.ch] = (case.gen[moved.ch] + 1) & 3
        script.poll(reg_chan(moved.ch, CHAN_STATUS), ST_ACTIVE | case.gen[moved.ch] << 5,
                    ST_ACTIVE | ST_OUTSTANDING | ST_ERROR | 0x60, 0x8000)
        if step == 0:
            between = copy.copy(again)
            between.run(case, 0, 0)
    expect(case.gen[moved.ch] == old_gen, "%s: the generation does not wrap" % case.name)
    script.add("restart_check", "%x" % (width + length))

    wanted = width + 8
    channel = again.run(case, horizon - again.start_chunk, wanted)
    require(case, again, wanted)
    moves = moves_of(channel)
    expect(moves == [width + 1] and channel.updates[moves[0]]["ctl"]["sec_delta"][0] == 977,
           "%s: the new run's moves %s" % (case.name, moves))
    channel = steady.run(case, horizon - steady.start_chunk, width + 8)
    require(case, steady, width + 8)
    expect(moves_of(channel) == [width + 1]
           and channel.updates[width + 1]["ctl"]["sec_delta"][0] == 1777,
           "%s: the steady channel's moves %s" % (case.name, moves_of(channel)))
    searches = search_latency(case.name, [moved, again, steady], 2)
    print("%s: restarted after set %d, chunk %d, new run at chunk %d locks at update %d; %d "
          "searches" % (case.name, width - 1, stop_chunk, again.start_chunk, moves[0], searches))
    end_run(case, [again, steady])
    return case


def case_restart_symbols():
    """Two channels stopped in the middle of a symbol while symbols flow and started again: a
    pilot and data channel whose 5-epoch symbols follow its secondary index from the first
    set, and a histogram channel of 4-epoch bits. The old run's open symbol is dropped, no
    symbol of the old run follows the restart, each new run's records count from seq 0 after
    its flush item, and the histogram channel finds its bit edge again."""
    case = Case("sync_restart_symbols")
    slots = Slots(case)
    stream = signals.l1_stream(seed=1601)
    pilot, data_code = random_code(1023, 1610), random_code(1023, 1611)
    overlay, data_overlay = random_code(10, 1612), random_code(10, 1613)
    cfg = LaneCfg(data_en=1, int_len=1, code_len=1023, el_off=256, vel_off=512,
                  pilot_slot0=slots.code(pilot), data_slot0=slots.code(data_code),
                  sym=sym_value(mode=SYM_SECONDARY, len0=5, out=1))
    coded(slots, 1, cfg, 0, overlay)
    coded(slots, 1, cfg, 1, data_overlay, follow=1)
    data = signals.random_bits(512, 1614)
    secondary = Sky(case, 1, STREAM_L1, stream, cfg, open_loop(1),
                    [(0, [(pilot, overlay, None, 1), (data_code, data_overlay, data, 5)])], 3,
                    10.23e6, signals.F_L1, -600.0, 2)
    histogram = ca_like(case, slots, 2, stream, 4, 1620, bit_win=2)
    histogram.cfg.sym = sym_value(mode=SYM_HISTOGRAM, len0=4, out=1)
    histogram.signal.lobes[0].components[0].epochs_per_symbol = 4
    skies = [secondary, histogram]
    stops = {1: 23, 2: 70}
    horizon = 420
    case.add_stream(STREAM_L1, stream, [sky.signal for sky in skies], horizon + 6)

    begin_run(case, skies, "l1")
    case.symbols = []
    script = case.script
    later = []
    for sky in skies:
        kept = len(case.records)
        channel = sky.run(case, horizon - sky.start_chunk, 0)
        # the stop falls inside a symbol, after the first
        ends = {beats[0] >> 64 & ((1 << 42) - 1) for beats in channel.symbols
                if not beats[0] >> 56 & 1}
        index = stops[sky.ch]
        while dump_sample(channel.dumps[index]) in ends \
                or not any(end < dump_sample(channel.dumps[index]) for end in ends):
            index += 1
        stop_chunk = cut_after(case, sky, kept, index)
        again = restarted(sky, stop_chunk + 4, shift=0)
        start_script(case, again)
        script.note("channel %d stopped after set %d and started again" % (sky.ch, index))
        script.add("await_set", "%x" % sky.ch, "%x" % (index + 1), "%x" % 0x2000000)
        case.stop(sky.ch)
        script.poll(reg_chan(sky.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                    0x8000)
        script.wr(reg_chan(sky.ch, CHAN_START), 0)
        case.gen[sky.ch] = (case.gen[sky.ch] + 1) & 3
        script.poll(reg_chan(sky.ch, CHAN_STATUS), ST_ACTIVE,
                    ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x8000)
        later.append(again)
    for again in later:
        wanted = 40 if again is not later[1] else 60
        channel = again.run(case, horizon - again.start_chunk, wanted)
        require(case, again, wanted)
        first = [beats for beats in channel.symbols][:1]
        expect(first and first[0][0] >> 22 & 0xFFFF == 0,
               "%s: the new run of channel %d writes no record" % (case.name, again.ch))
    expect(any(beats[0] >> 56 & 1 for beats in later[1].channel.symbols),
           "%s: the histogram channel does not lock again" % case.name)
    print("%s: restarts at chunks %s, %d symbol records" % (
        case.name, [again.start_chunk for again in later], len(case.symbols)))
    end_run(case, later)
    return case


CASES = {
    "mixed_sky_l1": case_mixed_l1,
    "mixed_sky_e5": case_mixed_e5,
    "commit_refused": case_commit_refused,
    "restart_search": case_restart_search,
    "restart_symbols": case_restart_symbols,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=None)
    args = parser.parse_args(argv)
    out = args.out or str(ROOT / "dv" / "tests" / "cases" / "top" / ("sync_" + args.case))
    case = CASES[args.case]()
    command = "dv/tests/top/gen_sync.py --case %s" % args.case
    case.write(out, command)
    write_symbols(case, out, "generated by " + command)
    mandatory = sum(1 for _, flags in case.records if not flags & 1)
    print("%s: %d expected dump records, %d mandatory, %d symbol records"
          % (args.case, len(case.records), mandatory, len(case.symbols)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Case folders for tb_top with split-lobe channels tracked from samples: the combination, the
subcarrier-delay loop with its sequencing and side-peak check, aiding and synchronization."""

import argparse
import copy
import itertools
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from dv.model import signals, tlm  # noqa: E402
from dv.model.codes import CodeSlot, bits_to_signs, random_code  # noqa: E402
from dv.model.comb import record_word  # noqa: E402
from dv.model.lane import CHUNK, MASK32, LaneCfg, NcoState  # noqa: E402
from dv.model.loop import (MODE_CODE_ONLY, MODE_COAST, MODE_FLL, MODE_PLL,  # noqa: E402
                           MODE_SUBCARRIER)
from dv.model.stimulus import (STREAM_E5, STREAM_E5L, STREAM_E5U, STREAM_L1,  # noqa: E402
                               pass_stream)
from dv.model.stimulus import lane_cfg_value  # noqa: E402
from dv.model.sync import SYM_HISTOGRAM, search, sym_value  # noqa: E402
from gen_top import (CHAN_COMMIT, CHAN_STATUS, PACKAGE, REG_E5_MODE, REG_FE_STATUS,  # noqa: E402
                     REG_IRQ_RAW, RING_BASE_HI, RING_BASE_LO, RING_CTRL, RING_SIZE, ST_ACTIVE,
                     ST_COMMIT, ST_ERROR, ST_OUTSTANDING, Case, closing_checks, gain_field,
                     reg_chan, reg_ring, start_state)

LOOP_BASE, COMB_SB_CAL, COMB_SYNC_SEARCH = 0x05000, 0x04000, 0x04004
SYNC_SEARCH_RESET = 64 | 80 << 8
RING_SYM = 2
LOOP_SETTLE, LOOP_FLOCK, LOOP_COAST, LOOP_SIDEPEAK, LOOP_AID_LIMIT, LOOP_EVENTS = \
    0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
AID_RATE, AID_CTL, LOOP_STATUS = 0xC0, 0xC4, 0xC8

ALTBOC_RATIO, BOC11_RATIO = 3072, 2048
ALTBOC_HALF, BOC11_HALF = 21845, 32768


class Split:
    """A split-lobe channel, its signal and streams, its configuration and a start that is
    off the signal by `code_error` chips and `carrier_error` hertz."""

    def __init__(self, case, ch, kind, slot, seed, start_chunk, code_error=0.15,
                 carrier_error=12.0, doppler=800.0, cn0=55.0, code_len=None, path_phase=0.2,
                 streams=None, secondaries=None, offsets=(0, 0, 0, 0), data_en=0):
        self.ch = ch
        self.kind = kind
        self.start_chunk = start_chunk
        self.band = 0 if kind == "boc" else 1
        self.e5_mode = 1 if kind == "sideband" else 0
        # the lane's lobe phase restarts with the code phase at every epoch, so a code must
        # hold a whole number of subcarrier cycles (1.5 cycles a chip for AltBOC)
        code_len = code_len or (1023 if kind == "boc" else 4092)
        bits = []
        for k in range(4 if kind != "boc" else 1):
            code = random_code(code_len, seed + k)
            base = (slot + k) * 16384
            case.codes.load_ram(base, code)
            case.codes.set_slot(slot + k, CodeSlot(source=0, ram_base=base, length=code_len))
            bits.append(code)

        if kind == "boc":
            self.streams = {STREAM_L1: signals.l1_stream(seed=seed)}
            # sine-phased BOC(1,1) structure at five times its rates, so that a dump takes
            # 0.2 ms and a test stays short; the lobes lie half a cycle apart as for BOC(1,1)
            chip_rate, carrier, ratio, half = 5 * signals.F_CHIP_L1, signals.F_L1, BOC11_RATIO, \
                BOC11_HALF
            self.signal = signals.boc_signal(bits[0], 2, doppler=doppler, chip_rate=chip_rate,
                                             code_phase=code_len * 2 + 211.4, cn0_dbhz=cn0)
            self.cfg = LaneCfg(split=1, int_len=1, code_len=code_len, el_off=128, vel_off=512,
                               lobe_ratio=ratio, pilot_slot0=slot, pilot_slot1=slot)
            lobe_phase = 32768
        else:
            # the signal lists each lobe's data code before its pilot, the lane the reverse
            ordered = None
            if secondaries:
                # a code that leads code 0 by k epochs shows chip k at code 0's chip 0
                shown = [np.roll(code, -offsets[j]) for j, code in enumerate(secondaries)]
                ordered = [shown[1], shown[0], shown[3], shown[2]]
            self.signal = signals.altboc_signal(bits, secondaries=ordered, doppler=doppler,
                                                code_phase=code_len * 2 + 517.3, cn0_dbhz=cn0)
            if kind == "altboc":
                self.streams = {STREAM_E5: signals.e5_stream(intermediate=1.5e6, seed=seed)}
            else:
                self.streams = {
                    STREAM_E5L: signals.e5l_stream(intermediate=2.0e6, seed=seed),
                    STREAM_E5U: signals.e5u_stream(intermediate=-3.0e6, seed=seed + 1,
                                                   path_phase=path_phase)}
            chip_rate, carrier, ratio, half = signals.F_CHIP_E5, signals.F_E5, ALTBOC_RATIO, \
                ALTBOC_HALF
            # code slots: a data, a pilot, b data, b pilot; the taps follow the pilots
            self.streams = streams or self.streams
            self.cfg = LaneCfg(split=1, altboc=1, int_len=1, code_len=code_len, el_off=128,
                               vel_off=341, lobe_ratio=ratio, pilot_slot0=slot + 1,
                               data_slot0=slot, pilot_slot1=slot + 3, data_slot1=slot + 2)
            lobe_phase = 0
        self.cfg.data_en = data_en
        # E5a-I and E5b-I lie in quadrature to their pilots
        self.cfg.sym = sym_value(quad=int(kind != "boc"))
        base = 0
        for j, code in enumerate(secondaries or ()):
            if code is not None and len(code):
                case.codes.load_secondary(ch, base, code)
                self.cfg.sec_base[j], self.cfg.sec_len[j] = base, len(code)
                self.cfg.sec_offset[j] = offsets[j]
                self.cfg.sec_follow[j] = int(j > 0)
                base += len(code)
        self.sb_cal = round(-path_phase * 65536) & 0xFFFF if kind == "sideband" else 0

        lead = next(iter(self.streams.values()))
        rate = lead.rate
        self.rate = rate
        period = code_len / chip_rate
        self.period = period
        unit = 2.0 ** 32 / rate
        omega = 0.08 / period / 0.7845
        spacing = self.cfg.el_off / 1024
        slope = 2.0 / (1.0 - spacing) * 32768
        chips_per_sample = chip_rate / rate
        self.loop_cfg = dict(
            dll_type=0, dll_norm=1, pll_type=1, loop_closed=1, dump_ms_log2=0,
            cn0_threshold=30, lobe_phase=lobe_phase,
            pll_k1=gain_field(2.4 * omega * unit),
            pll_k2=gain_field(1.1 * omega ** 2 * period * unit),
            pll_k3=gain_field(omega ** 3 * period ** 2 * unit),
            fll_k1=gain_field(0.1 * unit / period), fll_k2=gain_field(0.005 * unit / period),
            dll_k1=gain_field(0.25 * 2 ** 32 / (period * rate * slope)),
            dll_k2=gain_field(0.05 * 2 ** 32 / (period * rate * slope)),
            sdll_k1=gain_field(0.3 * 2 ** 32 / (32768 * 4 * np.pi * ratio / 2048)),
            sc_half_period=half,
            code_rate_nominal=round(chips_per_sample * 2 ** 32),
            carrier_to_code=round(chip_rate / carrier * 2 ** 32),
            pli_threshold=int(0.5 * 32768))

        truth_stream = self.streams.get(STREAM_E5L, lead)
        self.nco, self.state = start_state(self.signal, truth_stream, start_chunk, self.cfg)
        self.nco["sec_idx"] = [(index + offset) % length if length else 0 for index, offset, length
                               in zip(self.nco["sec_idx"], offsets, self.cfg.sec_len)]
        phase = ((self.nco["code_idx"] << 32) | self.nco["code_frac"]) \
            - int(round(code_error * 2 ** 32))
        phase %= code_len << 32
        self.nco["code_idx"], self.nco["code_frac"] = phase >> 32, phase & MASK32
        self.state["carr_rate"] = (self.state["carr_rate"]
                                   + signals.rate_word(carrier_error, rate)) & MASK32
        self.code_error = code_error

    def code_phase_error(self, channel):
        """Chips by which the signal leads the channel's code NCO and its fine delay, at the
        start of the channel's next chunk."""
        stream = self.streams.get(STREAM_E5L, next(iter(self.streams.values())))
        t = channel.chunk * CHUNK / stream.rate
        truth = self.signal.chip_phase(t) % self.cfg.code_len
        nco = channel.dyn.nco
        phase = nco.code_idx + nco.code_frac / 2 ** 32
        envelope = (truth - phase + self.cfg.code_len / 2) % self.cfg.code_len \
            - self.cfg.code_len / 2
        fine = envelope - tlm_signed(channel.ctl.sc_offset) / 2 ** 32
        return envelope, fine


def tlm_signed(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class LoopSettings:
    """Global loop registers and the combiner's calibration as the script writes them."""

    def __init__(self, settle_threshold=0x0800, settle_dumps=8, flock_threshold=0x0200,
                 flock_dumps=8, coast_timeout=1000, pll_grace=20, sp_limit=3, sp_threshold=0,
                 aid_limit=MASK32, sb_cal=0):
        self.words = {LOOP_SETTLE: settle_threshold | settle_dumps << 16,
                      LOOP_FLOCK: flock_threshold | flock_dumps << 16,
                      LOOP_COAST: coast_timeout | pll_grace << 16,
                      LOOP_SIDEPEAK: sp_limit | sp_threshold << 16,
                      LOOP_AID_LIMIT: aid_limit}
        self.fields = dict(settle_threshold=settle_threshold, settle_dumps=settle_dumps,
                           flock_threshold=flock_threshold, flock_dumps=flock_dumps,
                           coast_timeout=coast_timeout, pll_grace=pll_grace, sp_limit=sp_limit,
                           sp_threshold=sp_threshold, aid_limit=aid_limit)
        self.sb_cal = sb_cal

    def write(self, script):
        script.note("loop and combiner registers")
        for offset, value in self.words.items():
            script.wr(LOOP_BASE + offset, value)
            script.rd(LOOP_BASE + offset, value)
        script.wr(COMB_SB_CAL, self.sb_cal)
        script.rd(COMB_SB_CAL, self.sb_cal)

    def apply(self, block):
        for name, value in self.fields.items():
            setattr(block.loop.regs, name, value)
        block.combiner.sb_cal = self.sb_cal


def follow(case, split, settings, chunks, mandatory, hooks=None, commits=None, keep_jobs=False):
    """Run the model over `chunks` chunks of a started channel, from the case's streams, and
    add its records; `hooks` maps a dump index to a host action taken before that dump, and
    `commits` a chunk to the lane configuration that applies from it on."""
    block = tlm.Block(case.codes, e5_mode=split.e5_mode, if_rates=dict(case.if_rates))
    block.keep_jobs = keep_jobs
    settings.apply(block)
    nco = NcoState(**{name: list(split.nco[name]) if isinstance(split.nco[name], list)
                      else split.nco[name] for name in split.nco})
    channel = block.start(split.ch, split.band, split.cfg, split.loop_cfg, split.start_chunk,
                          nco, split.state["carr_rate"], split.state["code_rate"],
                          gen=case.gen[split.ch])
    for index, action in (hooks or {}).items():
        block.dump_hooks[(split.ch, index)] = action
    for chunk in range(split.start_chunk, split.start_chunk + chunks):
        if commits and chunk in commits:
            channel.cfg = commits[chunk]
        job = block.job_for(channel)
        samples = [None, None]
        for lobe in job.passes():
            samples[lobe] = case.chunk_samples(pass_stream(job, lobe), chunk)
        block.step(channel, samples)
    if len(channel.records) < mandatory:
        raise SystemExit("%s: channel %d gives %d dumps in %d chunks, %d wanted"
                         % (case.name, split.ch, len(channel.records), chunks, mandatory))
    for index, beats in enumerate(channel.records):
        case.records.append((record_word(beats), 0 if index < mandatory else 1))
    case.links.append([channel, dump_sample(channel.dumps[mandatory - 1]) if mandatory else -1])
    return block, channel


def dump_sample(dump):
    return dump["chunk"] * CHUNK + dump["offset"]


def modes_of(channel):
    return [update["ctl"]["mode"] for update in channel.updates]


def settled_at(channel):
    """Index of the first update that leaves code-only mode."""
    modes = modes_of(channel)
    for index in range(1, len(modes)):
        if modes[index] != MODE_CODE_ONLY:
            return index
    return None


def chunks_for_dumps(split, dumps):
    stream = next(iter(split.streams.values()))
    return int(dumps * split.period * stream.rate / CHUNK) + 3


def add_streams(case, split, chunks, others=()):
    for stream_id, stream in split.streams.items():
        case.add_stream(stream_id, stream, [split.signal] + [other.signal for other in others],
                        split.start_chunk + chunks + 4)


def begin(case, split, settings):
    script = case.script
    script.wait(0x1000)
    if split.e5_mode:
        case.setup()
        script.wr(REG_E5_MODE, 1)
        script.poll(REG_FE_STATUS, 3, 3, 0x4000)
        script.add("samples", "sb", "1")
    else:
        script.add("samples", "l1" if split.band == 0 else "e5", "1")
        case.setup()
    case.load_codes()
    settings.write(script)
    case.commit(split.ch, split.cfg, split.loop_cfg)
    stream = {STREAM_L1: "l1", STREAM_E5: "e5", STREAM_E5L: "e5l", STREAM_E5U: "e5u"}
    first = next(iter(split.streams))
    script.add("wait_samples", stream[first], "%x" % CHUNK, "%x" % 0x10000)


def finish(case, split, status=None):
    """Wait for the required records, check the loop status and stop the channel."""
    script = case.script
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    if status is not None:
        value, mask = status
        script.rd(reg_chan(split.ch, LOOP_STATUS), value, mask)
    case.stop(split.ch)
    script.poll(reg_chan(split.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    closing_checks(case)


def tracking_case(name, kind, dumps, settle_dumps=8, settle_threshold=0x800, recal=None,
                  again=0, monitored=False, **options):
    """A split-lobe channel started off the signal that settles in code-only mode, switches
    to subcarrier mode and tracks to the end of the run. With the lock monitor on, settling
    also waits for the code lock indicator, and the monitor must not act on the indicators
    while the channel is in its grace after the change of form."""
    case = Case(name)
    ch = 5 if kind != "boc" else 1
    split = Split(case, ch, kind, 0, 900 + len(name), 3, **options)
    settings = LoopSettings(settle_dumps=settle_dumps, settle_threshold=settle_threshold,
                            sb_cal=split.sb_cal)
    chunks = chunks_for_dumps(split, dumps + 3)
    later = chunks_for_dumps(split, again + 3) if again else 0
    add_streams(case, split, chunks + 2 + later)
    begin(case, split, settings)
    case.script.wr(reg_chan(split.ch, AID_CTL), 2 if monitored else 0)
    case.start(split.ch, split.start_chunk, split.nco, split.state["carr_rate"],
               split.state["code_rate"])

    def monitor(model):
        model.loop.aid[split.ch].monitor = int(monitored)

    hooks = {0: monitor}
    if recal:
        # a new calibration written between two dumps applies from the later one
        index, value = recal

        def calibrate(model):
            model.combiner.sb_cal = value

        hooks[index] = calibrate
        case.script.add("records", "%x" % 0x4000000, "%x" % index)
        case.script.wr(COMB_SB_CAL, value)
    block, channel = follow(case, split, settings, chunks, dumps, hooks)
    if any(update["irq_lock"] for update in channel.updates):
        raise SystemExit("%s: the monitor reports a lock loss" % name)

    switch = settled_at(channel)
    if switch is None or switch > dumps - 10:
        raise SystemExit("%s: the channel leaves code-only mode at update %s of %d required"
                         % (name, switch, dumps))
    modes = modes_of(channel)[switch:dumps + 1]
    if any(mode != MODE_SUBCARRIER for mode in modes):
        raise SystemExit("%s: modes after the switch %s" % (name, modes))
    envelope, fine = split.code_phase_error(channel)
    limit = 0.25 / (split.cfg.lobe_ratio / 2048)
    if abs(fine) > 0.05 or abs(envelope) > limit:
        raise SystemExit("%s: final code offset %.3f chip, fine delay offset %.4f chip"
                         % (name, envelope, fine))
    print("%s: subcarrier mode from update %d of %d, final code offset %.3f chip, fine delay "
          "offset %.4f chip" % (name, switch, len(channel.updates) - 1, envelope, fine))
    if again:
        # a stop and a start of the same channel, whose combiner, loop and synchronization
        # state must then be that of a fresh start
        script = case.script
        script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
        script.rd(reg_chan(split.ch, LOOP_STATUS), MODE_SUBCARRIER, 0x7)
        case.stop(split.ch)
        script.poll(reg_chan(split.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                    0x8000)
        split = Split(case, ch, kind, 0, 900 + len(name), 3 + chunks + 2, **options)
        case.start(split.ch, split.start_chunk, split.nco, split.state["carr_rate"],
                   split.state["code_rate"])
        block, channel = follow(case, split, settings, later, again, {0: monitor})
        switch = settled_at(channel)
        envelope, fine = split.code_phase_error(channel)
        if switch is None or switch > again - 3 or abs(fine) > 0.05:
            raise SystemExit("%s: after the restart the channel settles at update %s, fine "
                             "delay offset %.4f chip" % (name, switch, fine))
        print("%s: started again, subcarrier mode from update %d, fine delay offset %.4f chip"
              % (name, switch, fine))
    finish(case, split, status=(MODE_SUBCARRIER, 0x7))
    return case


def case_altboc():
    return tracking_case("track_altboc", "altboc", 18, settle_dumps=6, settle_threshold=0x1000,
                         code_error=0.04)


def case_sideband():
    # an approaching satellite's code rate exceeds one chip per four sideband samples, the
    # specification's limit, so this channel recedes
    return tracking_case("track_sideband", "sideband", 24, settle_threshold=0x2000, doppler=-2500.0,
                         code_error=-0.1, recal=(14, (round(-0.19 * 65536)) & 0xFFFF))


def case_boc():
    return tracking_case("track_boc", "boc", 30, settle_dumps=6, settle_threshold=0x1800,
                         again=24, monitored=True, code_error=0.05, carrier_error=10.0)


def case_side_peak():
    """Two AltBOC channels on the full band, one started on the side peak of the AltBOC
    correlation two thirds of a chip off and one half a chip off, where the coherent split
    prompt is zero. Both pull in on the lobe-power envelope in code-only mode, their C/N0 is
    formed per lobe and shows the signal, and both end on the main peak."""
    case = Case("track_side_peak")
    first = Split(case, 5, "altboc", 0, 931, 3, code_error=2.0 / 3.0)
    second = Split(case, 6, "altboc", 4, 947, 3, code_error=0.5, doppler=-1700.0,
                   streams=first.streams)
    splits = (first, second)
    dumps = 22
    settings = LoopSettings(settle_dumps=4, settle_threshold=0x3000, sp_limit=0)
    chunks = chunks_for_dumps(first, dumps + 3)
    add_streams(case, first, chunks, others=(second,))
    begin(case, first, settings)
    case.commit(second.ch, second.cfg, second.loop_cfg)
    for split in splits:
        case.start(split.ch, split.start_chunk, split.nco, split.state["carr_rate"],
                   split.state["code_rate"])
    for split in splits:
        block, channel = follow(case, split, settings, chunks, dumps)
        switch = settled_at(channel)
        envelope, fine = split.code_phase_error(channel)
        if switch is None or switch > dumps - 4 or abs(fine) > 0.05:
            raise SystemExit("%s: channel %d settles at update %s, fine delay offset %.3f chip"
                             % (case.name, split.ch, switch, fine))
        # the C/N0 of the lobe powers shows the signal from the first closed block (16 dumps at
        # the reset averaging) on, long before the code error is small enough for the coherent
        # prompt to show it
        readings = [disc["cn0"] >> 8 for disc in channel.discs[16:max(switch, 17)]]
        if min(readings) < split.loop_cfg["cn0_threshold"]:
            raise SystemExit("%s: channel %d code-only C/N0 readings %s"
                             % (case.name, split.ch, readings))
        print("%s: channel %d started %.3f chip off, subcarrier mode from update %d, final "
              "code offset %.3f chip, fine delay offset %.4f chip"
              % (case.name, split.ch, split.code_error, switch, envelope, fine))
    script = case.script
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    for split in splits:
        script.rd(reg_chan(split.ch, LOOP_STATUS), MODE_SUBCARRIER, 0x7)
        case.stop(split.ch)
        script.poll(reg_chan(split.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                    0x8000)
    closing_checks(case)
    return case


IRQ_LOCK, IRQ_COAST_TIMEOUT = 1 << 9, 1 << 12


class Single:
    """A single-lobe L1 BPSK channel with its loops closed, for the lock monitor and aiding."""

    def __init__(self, case, ch, slot, seed, start_chunk, doppler=-1100.0, cn0=55.0,
                 bit_epochs=0, secondary=None):
        self.ch, self.start_chunk, self.band, self.e5_mode = ch, start_chunk, 0, 0
        code_len, chip_rate = 511, 5.11e6
        bits = random_code(code_len, seed)
        case.codes.load_ram(slot * 16384, bits)
        case.codes.set_slot(slot, CodeSlot(source=0, ram_base=slot * 16384, length=code_len))
        self.cfg = LaneCfg(int_len=1, code_len=code_len, el_off=256, vel_off=512,
                           pilot_slot0=slot)
        if secondary is not None:
            case.codes.load_secondary(ch, 24, secondary)
            self.cfg.sec_base, self.cfg.sec_len = [24, 0, 0, 0], [len(secondary), 0, 0, 0]
        stream = signals.l1_stream(seed=seed)
        self.streams = {STREAM_L1: stream}
        self.rate = stream.rate
        self.period = code_len / chip_rate
        self.doppler = doppler
        self.signal = signals.bpsk_signal(bits, secondary_bits=secondary, chip_rate=chip_rate,
                                          carrier=signals.F_L1, doppler=doppler,
                                          code_phase=code_len * 2 + 61.5, cn0_dbhz=cn0)
        if bit_epochs:
            component = self.signal.lobes[0].components[0]
            component.data = bits_to_signs(signals.random_bits(4096, seed))
            component.epochs_per_symbol = bit_epochs
        unit = 2.0 ** 32 / self.rate
        omega = 0.06 / self.period / 0.7845
        self.loop_cfg = dict(
            dll_type=0, dll_norm=1, pll_type=1, loop_closed=1, dump_ms_log2=0,
            cn0_threshold=30, lobe_phase=0, pll_k1=gain_field(2.4 * omega * unit),
            pll_k2=gain_field(1.1 * omega ** 2 * self.period * unit),
            pll_k3=gain_field(omega ** 3 * self.period ** 2 * unit),
            fll_k1=gain_field(0.1 * unit / self.period),
            fll_k2=gain_field(0.005 * unit / self.period), dll_k1=gain_field(0.8),
            dll_k2=0, sdll_k1=0, sc_half_period=0,
            code_rate_nominal=round(chip_rate / self.rate * 2 ** 32),
            carrier_to_code=round(chip_rate / signals.F_L1 * 2 ** 32),
            pli_threshold=0x3333)
        self.nco, self.state = start_state(self.signal, stream, start_chunk, self.cfg)
        phase = ((self.nco["code_idx"] << 32) | self.nco["code_frac"]) + (1 << 32) // 10
        self.nco["code_idx"], self.nco["code_frac"] = phase >> 32, phase & MASK32
        self.state["carr_rate"] = signals.rate_word(doppler + 8.0, self.rate)

    def dump_sample(self, index):
        """First stream sample after dump `index`, roughly, for placing an outage."""
        return self.start_chunk * CHUNK + int(index * self.period * self.rate)


def case_outage(aided):
    """DR4 at the top level: a monitored L1 channel in the PLL loses its signal for 36 dumps.
    With valid aiding, switched on while the channel is locked, it coasts on the aiding rate and
    recovers through the FLL; without aiding it coasts on its last rate until the coast limit
    returns it to code-only mode with an interrupt, and it settles again."""
    name = "track_outage_aided" if aided else "track_outage"
    case = Case(name)
    channel_spec = Single(case, 2, 0, 961 if aided else 967, 3)
    dumps, lost, found, aid_on = 120, 40, 76, 34
    timeout = 1000 if aided else 16
    settings = LoopSettings(settle_dumps=4, settle_threshold=0x2000, flock_threshold=0x0800,
                            flock_dumps=4, coast_timeout=timeout)
    chunks = int((dumps + 3) * channel_spec.period * channel_spec.rate / CHUNK) + 3
    stream = channel_spec.streams[STREAM_L1]
    case.add_stream(STREAM_L1, stream, [channel_spec.signal],
                    channel_spec.start_chunk + chunks + 4)
    first, last = channel_spec.dump_sample(lost), channel_spec.dump_sample(found)
    noise_i, noise_q = signals.generate(stream, [], first, last - first)
    codes_i, codes_q = case.streams[STREAM_L1]
    codes_i[first:last], codes_q[first:last] = noise_i, noise_q

    aid_rate = signals.rate_word(channel_spec.doppler, channel_spec.rate)
    aid_signed = tlm_signed(aid_rate)
    begin(case, channel_spec, settings)
    script = case.script
    script.wr(reg_chan(channel_spec.ch, AID_CTL), 2)
    case.start(channel_spec.ch, channel_spec.start_chunk, channel_spec.nco,
               channel_spec.state["carr_rate"], channel_spec.state["code_rate"])
    hooks = {}

    def monitor(model):
        model.loop.aid[channel_spec.ch].monitor = 1

    def aiding(model):
        model.loop.aid[channel_spec.ch].rate = aid_rate
        model.loop.aid[channel_spec.ch].valid = 1

    hooks[0] = monitor
    if aided:
        hooks[aid_on] = aiding
    block, channel = follow(case, channel_spec, settings, chunks, dumps, hooks)

    modes = modes_of(channel)[1:dumps + 1]
    rates = [tlm_signed(update["ctl"]["carr_rate"]) for update in channel.updates[1:dumps + 1]]
    lock_events = sum(update["irq_lock"] for update in channel.updates[1:dumps + 1])
    # every coast holds the rate it entered with, the aiding rate plus the held residual
    for index in range(1, dumps):
        if modes[index] == modes[index - 1] == MODE_COAST and rates[index] != rates[index - 1]:
            raise SystemExit("%s: the rate moves in a coast at update %d" % (name, index + 1))
    timeouts = sum(update["irq_coast_timeout"] for update in channel.updates[1:dumps + 1])
    print("%s: modes %s" % (name, "".join(str(mode) for mode in modes)))
    if modes[aid_on - 1] != MODE_PLL or MODE_COAST not in modes[lost:found] \
            or modes[-1] != MODE_PLL or lock_events == 0:
        raise SystemExit("%s: the monitor does not lock, coast and lock again" % name)
    if aided:
        if MODE_FLL not in modes[found:] or timeouts:
            raise SystemExit("%s: no recovery through the FLL" % name)
        # aiding switched on while locked must not add the Doppler held in the integrator
        if abs(rates[aid_on] - aid_signed) > signals.rate_word(5.0, channel_spec.rate):
            raise SystemExit("%s: rate %d after aiding switched on, aiding %d"
                             % (name, rates[aid_on], aid_signed))
        script.add("dumps", "%x" % aid_on, "%x" % 0x800000)
        script.wr(reg_chan(channel_spec.ch, AID_RATE), aid_rate)
        script.wr(reg_chan(channel_spec.ch, AID_CTL), 3)
    elif timeouts == 0 or MODE_CODE_ONLY not in modes[lost:]:
        raise SystemExit("%s: %d coast timeouts" % (name, timeouts))
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    irqs = IRQ_LOCK | (IRQ_COAST_TIMEOUT if not aided else 0)
    script.rd(REG_IRQ_RAW, irqs, IRQ_LOCK | IRQ_COAST_TIMEOUT)
    script.rd(LOOP_BASE + LOOP_EVENTS, timeouts << 16, 0xFFFF0000)
    script.rd(reg_chan(channel_spec.ch, LOOP_STATUS), MODE_PLL | (8 if aided else 0), 0xF)
    case.stop(channel_spec.ch)
    script.poll(reg_chan(channel_spec.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    closing_checks(case)
    return case


def case_aid_collide():
    """Aiding writes whose register requests reach the loop in the cycle in which it takes the
    channel's discriminator set: the update answering that set uses the old value and the next
    update the new one, once for AID_RATE and once for AID_CTL."""
    case = Case("track_aid_collide")
    channel_spec = Single(case, 2, 0, 983, 3, doppler=1400.0)
    dumps, moved, switched = 40, 16, 28
    settings = LoopSettings(settle_dumps=4, settle_threshold=0x2000)
    chunks = int((dumps + 3) * channel_spec.period * channel_spec.rate / CHUNK) + 3
    case.add_stream(STREAM_L1, channel_spec.streams[STREAM_L1], [channel_spec.signal],
                    channel_spec.start_chunk + chunks + 4)
    rate = channel_spec.rate
    aid_first = signals.rate_word(channel_spec.doppler + 4.0, rate)
    aid_moved = signals.rate_word(channel_spec.doppler - 25.0, rate)
    begin(case, channel_spec, settings)
    script = case.script
    script.wr(reg_chan(channel_spec.ch, AID_RATE), aid_first)
    script.wr(reg_chan(channel_spec.ch, AID_CTL), 1)
    case.start(channel_spec.ch, channel_spec.start_chunk, channel_spec.nco,
               channel_spec.state["carr_rate"], channel_spec.state["code_rate"])

    def first(model):
        model.loop.aid[channel_spec.ch].rate, model.loop.aid[channel_spec.ch].valid = \
            aid_first, 1

    def move(model):
        model.loop.aid[channel_spec.ch].rate = aid_moved

    def switch_off(model):
        model.loop.aid[channel_spec.ch].valid = 0

    # the update of set k uses the old value, so the model applies each write from set k + 1
    hooks = {0: first, moved + 1: move, switched + 1: switch_off}
    block, channel = follow(case, channel_spec, settings, chunks, dumps, hooks)
    # a write taken before the set instead would change that set's own update by the change
    # of aiding, so the records tell the two orders apart
    kept = len(case.records)
    _, early = follow(case, channel_spec, settings, chunks, dumps,
                      {0: first, moved: move, switched + 1: switch_off})
    del case.records[kept:]
    case.links.pop()
    step = tlm_signed(early.updates[moved + 1]["ctl"]["carr_rate"]) \
        - tlm_signed(channel.updates[moved + 1]["ctl"]["carr_rate"])
    if step != tlm_signed(aid_moved) - tlm_signed(aid_first) \
            or early.records[moved + 1] == channel.records[moved + 1]:
        raise SystemExit("%s: the order of the write and the update is not visible" % case.name)
    spare = reg_chan(0, AID_RATE)
    script.add("aid_collide", "%x" % channel_spec.ch, "%x" % reg_chan(channel_spec.ch, AID_RATE),
               "%x" % aid_moved, "%x" % moved, "%x" % spare)
    script.add("aid_collide", "%x" % channel_spec.ch, "%x" % reg_chan(channel_spec.ch, AID_CTL),
               "0", "%x" % switched, "%x" % reg_chan(0, AID_CTL))
    script.rd(reg_chan(channel_spec.ch, AID_RATE), aid_moved)
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    script.rd(reg_chan(channel_spec.ch, LOOP_STATUS), MODE_PLL, 0xF)
    case.stop(channel_spec.ch)
    script.poll(reg_chan(channel_spec.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    closing_checks(case)
    return case


def case_sync():
    """Bit synchronization of a running L1 channel with four-epoch data bits: the histogram of
    prompt sign changes finds the bit edge, an event record reports it, and soft symbols summed
    over whole bits follow on the symbol ring. A commit then lengthens the integration to four
    epochs while a lane holds the channel, and the synchronization unit moves the lane's epoch
    count once so that every later integration is one whole bit."""
    case = Case("track_sync")
    bit_epochs, bit_win = 4, 3
    channel_spec = Single(case, 1, 0, 991, 3, doppler=600.0, bit_epochs=bit_epochs)
    channel_spec.loop_cfg["pll_type"] = 0
    settings = LoopSettings()
    period_chunks = channel_spec.period * channel_spec.rate / CHUNK
    chunks = int(40 * period_chunks) + 12 * int(bit_epochs * period_chunks + 1)
    case.add_stream(STREAM_L1, channel_spec.streams[STREAM_L1], [channel_spec.signal],
                    channel_spec.start_chunk + chunks + 4)

    channel_spec.cfg.sym = sym_value(mode=SYM_HISTOGRAM, len0=bit_epochs, out=1)
    channel_spec.cfg.bit_win = bit_win

    # a trial run finds the dump that wins, and the commit follows five dumps later
    kept, generations = len(case.records), dict(case.gen)
    case.gen[channel_spec.ch] = 1
    _, trial = follow(case, channel_spec, settings, int(40 * period_chunks), 0)
    del case.records[kept:]
    case.links.pop()
    case.gen = generations
    won = next(index for index, disc in enumerate(trial.discs)
               if any(record[0] >> 64 & ((1 << 42) - 1) == disc["chunk"] * CHUNK + disc["offset"]
                      for record in trial.symbols[:1]))
    held = trial.dumps[won + 5]["chunk"] + 1
    longer = copy.deepcopy(channel_spec.cfg)
    longer.int_len = bit_epochs

    begin(case, channel_spec, settings)
    script = case.script
    base = 0x12_3460_0000
    script.note("symbol ring")
    script.wr(reg_ring(RING_SYM, RING_BASE_LO), base & 0xFFFFF000)
    script.wr(reg_ring(RING_SYM, RING_BASE_HI), base >> 32)
    script.wr(reg_ring(RING_SYM, RING_SIZE), 12)
    script.wr(reg_ring(RING_SYM, RING_CTRL), 1)
    script.add("symring", "%x" % (base & MASK32), "%x" % (base >> 32), "c")
    script.rd(COMB_SYNC_SEARCH, SYNC_SEARCH_RESET)
    case.start(channel_spec.ch, channel_spec.start_chunk, channel_spec.nco,
               channel_spec.state["carr_rate"], channel_spec.state["code_rate"])
    block, channel = follow(case, channel_spec, settings, chunks, 0, commits={held + 1: longer})

    # every record up to the twelfth dump of four epochs is required
    long_dumps = [index for index, dump in enumerate(channel.dumps) if dump["chunk"] > held]
    mandatory = long_dumps[10] + 1
    for index, beats in enumerate(channel.records):
        case.records[kept + index] = (case.records[kept + index][0], 0 if index < mandatory else 1)
    last_sample = dump_sample(channel.dumps[mandatory - 1])
    case.links[-1][1] = last_sample
    records, flags = [], []
    for beats in channel.symbols:
        records.append(beats[0] | beats[1] << 128)
        sample = (beats[0] >> 64) & ((1 << 42) - 1)
        flags.append(0 if sample <= last_sample else 1)

    moves = [index for index in range(1, len(channel.updates))
             if channel.updates[index]["ctl"]["sync_toggle"]
             != channel.updates[index - 1]["ctl"]["sync_toggle"]]
    applied = [index for index, dump in enumerate(channel.dumps) if dump["sync_applied"]]
    events = [record for record in records if (record >> 56) & 1]
    prompts = sorted(abs(disc["sym_p"]) for disc in channel.discs[:won])
    typical = prompts[len(prompts) // 2]
    whole = []
    for record in records:
        sample = (record >> 64) & ((1 << 42) - 1)
        first_after_move = applied and sample == channel.dumps[applied[0]]["chunk"] * CHUNK \
            + channel.dumps[applied[0]]["offset"]
        if not (record >> 56) & 1 and not first_after_move and sample <= last_sample:
            value = record >> 128 & 0xFFFFFF
            whole.append(value - (1 << 24) if value >> 23 else value)
    if len(events) != 1 or len(moves) != 1 or len(applied) != 1 or applied[0] != moves[0] \
            or len(whole) < 8 or min(abs(value) for value in whole) < 0.7 * bit_epochs * typical:
        raise SystemExit("%s: %d events, moves at %s, applied at %s, soft symbols %s, typical "
                         "prompt %d" % (case.name, len(events), moves, applied, whole, typical))
    print("%s: bit edge found at dump %d, commit after chunk %d, epoch move at update %d by %d, "
          "%d whole-bit soft symbols" % (case.name, won, held, moves[0],
                                         channel.updates[moves[0]]["ctl"]["epoch_delta"],
                                         len(whole)))
    case.symbols = list(zip(records, flags))

    script.note("four-epoch integrations, committed while a lane holds the channel")
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(longer),
                                        "loop": channel_spec.loop_cfg})
    for k in range(16):
        script.wr(reg_chan(channel_spec.ch, 4 * k), (value >> (32 * k)) & MASK32)
    script.add("busy", "%x" % channel_spec.ch, "%x" % held, "%x" % 0x400000)
    script.wr(reg_chan(channel_spec.ch, CHAN_COMMIT), 0)
    script.poll(reg_chan(channel_spec.ch, CHAN_STATUS), ST_ACTIVE,
                ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x8000)
    script.add("symbols", "%x" % 0x800000, "%x" % len(records))
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    case.stop(channel_spec.ch)
    script.poll(reg_chan(channel_spec.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    script.add("symbols_final")
    closing_checks(case)
    return case


def case_secondary():
    """Secondary-code synchronization of an open-loop L1 pilot started with its secondary
    index three chips off: a window of sixteen prompt signs is scored against every shift of
    the code with a tolerance written to SYNC_SEARCH, and at the set after the window the
    lane's secondary index moves onto the code, after which every prompt has the same sign."""
    case = Case("track_secondary")
    length, shift, width, tolerance = 10, 3, 16, 48
    bits = distinct_code(length, 501, width=width, tolerance=tolerance)
    channel_spec = Single(case, 2, 0, 997, 3, doppler=-700.0, secondary=bits)
    channel_spec.cfg.sym = sym_value(sec_search=1)
    channel_spec.cfg.sec_win = width // 16
    channel_spec.loop_cfg["loop_closed"] = 0
    truth = channel_spec.nco["sec_idx"][0]
    channel_spec.nco["sec_idx"][0] = (truth - shift) % length
    # the code phase starts on the signal, so the prompts show the secondary chips alone
    phase = ((channel_spec.nco["code_idx"] << 32) | channel_spec.nco["code_frac"]) \
        - (1 << 32) // 10
    channel_spec.nco["code_idx"], channel_spec.nco["code_frac"] = phase >> 32, phase & MASK32
    channel_spec.state["carr_rate"] = signals.rate_word(channel_spec.doppler, channel_spec.rate)
    dumps = width + 16
    settings = LoopSettings()
    chunks = int((dumps + 3) * channel_spec.period * channel_spec.rate / CHUNK) + 3
    case.add_stream(STREAM_L1, channel_spec.streams[STREAM_L1], [channel_spec.signal],
                    channel_spec.start_chunk + chunks + 4)
    begin(case, channel_spec, settings)
    script = case.script
    base = 0x12_3470_0000
    script.note("symbol ring")
    script.wr(reg_ring(RING_SYM, RING_BASE_LO), base & 0xFFFFF000)
    script.wr(reg_ring(RING_SYM, RING_BASE_HI), base >> 32)
    script.wr(reg_ring(RING_SYM, RING_SIZE), 12)
    script.wr(reg_ring(RING_SYM, RING_CTRL), 1)
    script.add("symring", "%x" % (base & MASK32), "%x" % (base >> 32), "c")
    # bits other than the two tolerances read as zero
    script.wr(COMB_SYNC_SEARCH, 0xFFFF0000 | tolerance | 96 << 8)
    script.rd(COMB_SYNC_SEARCH, tolerance | 96 << 8)
    case.start(channel_spec.ch, channel_spec.start_chunk, channel_spec.nco,
               channel_spec.state["carr_rate"], channel_spec.state["code_rate"])

    def tolerances(model):
        model.sync.tol_signed, model.sync.tol_magnitude = tolerance, 96

    block, channel = follow(case, channel_spec, settings, chunks, dumps, {0: tolerances})
    moves = [index for index in range(1, len(channel.updates))
             if channel.updates[index]["ctl"]["sync_toggle"]
             != channel.updates[index - 1]["ctl"]["sync_toggle"]]
    signs = [disc["sym_p"] > 0 for disc in channel.discs[moves[0]:dumps]] if moves else []
    if len(moves) != 1 or channel.updates[moves[0]]["ctl"]["sec_delta"][0] != shift \
            or len(channel.symbols) != 1 or len(set(signs)) != 1:
        raise SystemExit("%s: moves %s, %d records, signs after %s"
                         % (case.name, moves, len(channel.symbols), signs))
    print("%s: secondary shift %d found at update %d, %d prompts of one sign after it"
          % (case.name, shift, moves[0], len(signs)))
    case.symbols = [(beats[0] | beats[1] << 128, 0) for beats in channel.symbols]
    script.add("symbols", "%x" % 0x800000, "1")
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    case.stop(channel_spec.ch)
    script.poll(reg_chan(channel_spec.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    script.add("symbols_final")
    closing_checks(case)
    return case


class Bpsk:
    """A single-lobe BPSK channel with a secondary code and optional data, tracked with a Costas
    PLL from its true state: an L1 pilot of 1,023 chips at five times the C/A rate, or an L5
    data channel of 4,092 chips at 10.23 MHz on the lower sideband path, so that a search of
    several code periods fits in the testbench's streams. The secondary index starts `shift`
    chips behind the signal and the carrier phase `flip` cycles ahead of it."""

    def __init__(self, case, ch, kind, seed, start_chunk, secondary, data=None,
                 epochs_per_symbol=1, doppler=-900.0, cn0=50.0, flip=0.0, shift=0,
                 code_len=4092):
        self.ch, self.kind, self.start_chunk = ch, kind, start_chunk
        self.band = 0 if kind == "l1" else 1
        self.e5_mode = self.band
        if kind == "l1":
            code_len, chip_rate, carrier = 1023, 5 * signals.F_CHIP_L1, signals.F_L1
            stream = signals.l1_stream(seed=seed)
            self.streams = {STREAM_L1: stream}
        else:
            # the lower path is tuned to the L5 carrier itself, so the channel's carrier rate
            # is its Doppler alone
            chip_rate = signals.F_CHIP_E5
            carrier = signals.F_E5 - signals.F_SUBCARRIER_E5
            stream = signals.Stream("E5L", signals.FS_HALF, 2.0e6, sides=(0,), seed=seed)
            self.streams = {STREAM_E5L: stream,
                            STREAM_E5U: signals.e5u_stream(intermediate=-3.0e6, seed=seed + 1)}
        bits = random_code(code_len, seed)
        case.codes.load_ram(0, bits)
        case.codes.set_slot(0, CodeSlot(source=0, ram_base=0, length=code_len))
        case.codes.load_secondary(ch, 24, secondary)
        self.cfg = LaneCfg(int_len=1, code_len=code_len, el_off=256, vel_off=512, pilot_slot0=0,
                           sec_base=[24, 0, 0, 0], sec_len=[len(secondary), 0, 0, 0])
        self.rate = stream.rate
        self.period = code_len / chip_rate
        component = signals.Component(
            code=bits_to_signs(bits), secondary=bits_to_signs(secondary),
            data=None if data is None else bits_to_signs(data),
            epochs_per_symbol=epochs_per_symbol)
        self.signal = signals.Signal(lobes=[signals.Lobe(0, [component])], chip_rate=chip_rate,
                                     carrier=carrier, doppler=doppler,
                                     code_phase=code_len * 2 + 61.5, cn0_dbhz=cn0)
        unit = 2.0 ** 32 / self.rate
        omega = 0.06 / self.period / 0.7845
        self.loop_cfg = dict(
            dll_type=0, dll_norm=1, pll_type=0, loop_closed=1, dump_ms_log2=0,
            cn0_threshold=30, lobe_phase=0, pll_k1=gain_field(2.4 * omega * unit),
            pll_k2=gain_field(1.1 * omega ** 2 * self.period * unit),
            pll_k3=gain_field(omega ** 3 * self.period ** 2 * unit),
            fll_k1=gain_field(0.1 * unit / self.period),
            fll_k2=gain_field(0.005 * unit / self.period), dll_k1=gain_field(0.8),
            dll_k2=0, sdll_k1=0, sc_half_period=0,
            code_rate_nominal=round(chip_rate / self.rate * 2 ** 32),
            carrier_to_code=round(chip_rate / carrier * 2 ** 32), pli_threshold=0x3333)
        self.nco, self.state = start_state(self.signal, stream, start_chunk, self.cfg)
        self.truth = self.nco["sec_idx"][0]
        self.nco["sec_idx"][0] = (self.truth - shift) % len(secondary)
        phase = ((self.nco["carr_cycles"] << 32) | self.nco["carr_phase"]) \
            + int(round(flip * 2 ** 32))
        self.nco["carr_cycles"], self.nco["carr_phase"] = (phase >> 32) & MASK32, phase & MASK32
        self.state["carr_rate"] = (self.state["carr_rate"]
                                   + signals.rate_word(3.0, self.rate)) & MASK32


def sync_moves(channel):
    return [index for index in range(1, len(channel.updates))
            if channel.updates[index]["ctl"]["sync_toggle"]
            != channel.updates[index - 1]["ctl"]["sync_toggle"]]


def true_indices(spec, channel):
    """Secondary indices of the signal at the start of the channel's next chunk."""
    stream = next(iter(spec.streams.values()))
    cfg = spec.cfg
    truth = signals.true_state(spec.signal, stream, channel.chunk * CHUNK, cfg.code_len,
                               cfg.int_len, tuple(cfg.sec_len))
    return [(index + offset) % length if length else 0 for index, offset, length
            in zip(truth["sec_idx"], cfg.sec_offset, cfg.sec_len)]


def symbol_ring(script, base, size_log2=12):
    script.note("symbol ring")
    script.wr(reg_ring(RING_SYM, RING_BASE_LO), base & 0xFFFFF000)
    script.wr(reg_ring(RING_SYM, RING_BASE_HI), base >> 32)
    script.wr(reg_ring(RING_SYM, RING_SIZE), size_log2)
    script.wr(reg_ring(RING_SYM, RING_CTRL), 1)
    script.add("symring", "%x" % (base & MASK32), "%x" % (base >> 32), "%x" % size_log2)


def run_secondary(case, spec, settings, dumps, width=16):
    """Start a channel with the secondary-code search of a window of `width` sets on, run the
    model over `dumps` dumps and more, and expect every symbol record up to the last required
    dump."""
    spec.cfg.sym |= sym_value(sec_search=1)
    spec.cfg.sec_win = width // 16 & 15
    chunks = int((dumps + 3) * spec.period * spec.rate / CHUNK) + 3
    add_streams(case, spec, chunks)
    begin(case, spec, settings)
    script = case.script
    symbol_ring(script, 0x12_3470_0000)
    script.rd(COMB_SYNC_SEARCH, SYNC_SEARCH_RESET)
    case.start(spec.ch, spec.start_chunk, spec.nco, spec.state["carr_rate"],
               spec.state["code_rate"])
    block, channel = follow(case, spec, settings, chunks, dumps)
    last_sample = dump_sample(channel.dumps[dumps - 1])
    case.symbols = []
    for beats in channel.symbols:
        sample = (beats[0] >> 64) & ((1 << 42) - 1)
        case.symbols.append((beats[0] | beats[1] << 128, 0 if sample <= last_sample else 1))
    return block, channel


def end_secondary(case, spec):
    script = case.script
    required = sum(1 for _, flags in case.symbols if not flags & 1)
    script.add("symbols", "%x" % 0x1000000, "%x" % required)
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    case.stop(spec.ch)
    script.poll(reg_chan(spec.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x8000)
    script.add("symbols_final")
    closing_checks(case)


def window_locks(bits, width, magnitude, symbol, tolerance):
    """Whether every window of `width` sets locks on the true shift, whatever its first index
    and the true shift and, on magnitude, whatever data bits of `symbol` epochs it holds."""
    length = len(bits)
    for shift in range(length):
        for first in range(length):
            periods = 1
            if magnitude and symbol:
                periods = (first + shift + width - 1) // symbol - (first + shift) // symbol + 1
            for data in itertools.product((0, 1), repeat=periods - 1):
                bit = [0, *data]
                signs = [bits[(first + i) % length] ^ bits[(first + i + shift) % length]
                         ^ bit[(first + shift + i) // symbol - (first + shift) // symbol
                               if symbol else 0] ^ int(magnitude)
                         for i in range(width)]
                locked, hypothesis, _, _ = search(bits, signs, first, not magnitude, tolerance)
                if not locked or hypothesis != shift:
                    return False
    return True


def distinct_code(length, seed, magnitude=False, width=16, symbol=0, tolerance=None):
    """A team-made secondary code on which every window locks on the true shift."""
    if tolerance is None:
        tolerance = SYNC_SEARCH_RESET >> 8 if magnitude else SYNC_SEARCH_RESET & 0xFF
    for attempt in range(400):
        bits = random_code(length, seed + attempt)
        if window_locks(bits, width, magnitude, symbol, tolerance):
            return bits
    raise SystemExit("no secondary code of %d chips from seed %d" % (length, seed))


def case_secondary_altboc(kind="altboc"):
    """An open-loop E5 AltBOC channel on the full band, or on the two sideband streams, whose
    four codes, each with a secondary code of its own, all start off their secondary phase.
    The search finds the E5a pilot's phase from a window of lobe 0's prompt signs, and the E5a
    data code and both E5b codes follow it by their offsets, so after the one move every prompt
    of both lobes keeps its sign and the lane's four indices are the signal's."""
    case = Case("track_secondary_" + kind)
    lengths, offsets, shifts = (8, 4, 8, 2), (0, 3, 4, 1), (2, 3, 5, 1)
    codes = [distinct_code(length, seed) for length, seed in zip(lengths, (610, 650, 700, 730))]
    split = Split(case, 5, kind, 0, 953, 3, code_error=0.0, carrier_error=0.0,
                  secondaries=codes, offsets=offsets, data_en=1, path_phase=0.0)
    split.loop_cfg["loop_closed"] = 0
    # a quarter cycle puts the pilots, which the signal carries in quadrature, on the
    # in-phase prompt
    phase = ((split.nco["carr_cycles"] << 32) | split.nco["carr_phase"]) + (1 << 30)
    split.nco["carr_cycles"], split.nco["carr_phase"] = (phase >> 32) & MASK32, phase & MASK32
    truth = list(split.nco["sec_idx"])
    split.nco["sec_idx"] = [(truth[j] - shifts[j]) % lengths[j] for j in range(4)]
    dumps = 16 + 12
    settings = LoopSettings()
    block, channel = run_secondary(case, split, settings, dumps)
    moves = sync_moves(channel)
    final = list(channel.dyn.nco.sec_idx)
    expected = true_indices(split, channel)
    after = channel.dumps[moves[0]:dumps] if moves else []
    pilots = [(dump["sums"][0][2][0] > 0, dump["sums"][1][2][0] > 0) for dump in after]
    data = [(dump["sums"][0][5][1] > 0, dump["sums"][1][5][1] > 0) for dump in after]
    events = [beats for beats in channel.symbols if beats[0] >> 56 & 1]
    if len(moves) != 1 or final != expected or len(set(pilots)) != 1 or len(set(data)) != 1 \
            or len(events) != 1:
        raise SystemExit("%s: moves %s, indices %s against %s, %d events, pilot signs %s, data "
                         "signs %s" % (case.name, moves, final, expected, len(events), pilots,
                                       data))
    print("%s: move at update %d by %s, indices %s, %d dumps of one sign after it"
          % (case.name, moves[0], channel.updates[moves[0]]["ctl"]["sec_delta"], final,
             len(after)))
    end_secondary(case, split)
    return case


def case_secondary_data():
    """A data-only L5 channel on the lower sideband path, tracked with a Costas PLL, whose
    ten-chip secondary code starts three chips off. The prompt's sign carries the data bit, one
    per secondary period, so the window is scored on the sign changes of the prompt against
    those of each shift of the code, and after the move the prompt changes sign only between
    bits."""
    case = Case("track_secondary_data")
    length, shift = 10, 3
    code = distinct_code(length, 820, magnitude=True, symbol=length)
    # the bits alternate, so a signed count would fail on every window that holds an edge
    spec = Bpsk(case, 5, "l5", 811, 3, code, data=np.arange(64) & 1, epochs_per_symbol=length,
                flip=0.1, shift=shift)
    dumps = 16 + 24
    return finish_costas(case, spec, dumps, LoopSettings(), inverted=False)


def case_secondary_costas():
    """An L1 pilot tracked with a Costas PLL that holds the carrier half a cycle off, so every
    wiped prompt is negative once the secondary code is aligned. The search on the correlation
    magnitude finds the shift whatever the sign, and the lane's index moves onto the code."""
    case = Case("track_secondary_costas")
    length, shift, width = 25, 2, 32
    code = distinct_code(length, 840, magnitude=True, width=width)
    spec = Bpsk(case, 1, "l1", 831, 3, code, flip=0.45, shift=shift)
    dumps = width + 14
    return finish_costas(case, spec, dumps, LoopSettings(), inverted=True, width=width)


def case_secondary_bits():
    """An L5 data-only channel searched on magnitude, then bit-synchronized on its ten-epoch
    bits, then lengthened to ten-epoch integrations by a commit while a lane holds it. The
    loop repeats the secondary move's deltas in every later update, so the epoch move's update
    must carry its own delta alone, or the lane would move the secondary index a second time."""
    case = Case("track_secondary_bits")
    length, shift, bit_win = 10, 3, 3
    code = distinct_code(length, 850, magnitude=True, symbol=length)
    spec = Bpsk(case, 6, "l5", 857, 3, code, data=signals.random_bits(256, 857),
                epochs_per_symbol=length, flip=0.1, shift=shift, code_len=1023)
    spec.cfg.sym = sym_value(mode=SYM_HISTOGRAM, len0=length, out=1, sec_search=1)
    spec.cfg.bit_win, spec.cfg.sec_win = bit_win, 1
    settings = LoopSettings()
    period_chunks = spec.period * spec.rate / CHUNK

    # a trial run finds the dump that wins the bit edge, and the commit follows five dumps later
    trial_dumps = 16 + 12 * length
    chunks = int((trial_dumps + 8 * length) * period_chunks) + 3
    add_streams(case, spec, chunks)
    kept, generations = len(case.records), dict(case.gen)
    case.gen[spec.ch] = 1
    _, trial = follow(case, spec, settings, int(trial_dumps * period_chunks), 0)
    del case.records[kept:]
    case.links.pop()
    case.gen = generations
    edges = [beats for beats in trial.symbols if beats[0] >> 56 & 0b101 == 0b001]
    if not edges:
        raise SystemExit("%s: no bit edge in %d dumps" % (case.name, trial_dumps))
    won = next(index for index, disc in enumerate(trial.discs)
               if disc["chunk"] * CHUNK + disc["offset"] == edges[0][0] >> 64 & ((1 << 42) - 1))
    held = trial.dumps[won + 5]["chunk"] + 1
    longer = copy.deepcopy(spec.cfg)
    longer.int_len = length

    begin(case, spec, settings)
    script = case.script
    symbol_ring(script, 0x12_3480_0000)
    script.rd(COMB_SYNC_SEARCH, SYNC_SEARCH_RESET)
    case.start(spec.ch, spec.start_chunk, spec.nco, spec.state["carr_rate"],
               spec.state["code_rate"])
    block, channel = follow(case, spec, settings, chunks, 0, commits={held + 1: longer})

    long_dumps = [index for index, dump in enumerate(channel.dumps) if dump["chunk"] > held]
    mandatory = long_dumps[5] + 1
    for index in range(len(channel.records)):
        record_value = case.records[kept + index][0]
        case.records[kept + index] = (record_value, 0 if index < mandatory else 1)
    last_sample = dump_sample(channel.dumps[mandatory - 1])
    case.links[-1][1] = last_sample
    case.symbols = []
    for beats in channel.symbols:
        sample = (beats[0] >> 64) & ((1 << 42) - 1)
        case.symbols.append((beats[0] | beats[1] << 128, 0 if sample <= last_sample else 1))

    moves = sync_moves(channel)
    deltas = [(channel.updates[index]["ctl"]["epoch_delta"],
               channel.updates[index]["ctl"]["sec_delta"]) for index in moves]
    repeated = len(moves) == 2 and channel.updates[moves[1] - 1]["ctl"]["sec_delta"][0] == shift
    final = channel.dyn.nco.sec_idx[0]
    expected = true_indices(spec, channel)[0]
    if len(moves) != 2 or deltas[0] != (0, [shift, 0, 0, 0]) or deltas[1][0] == 0 \
            or deltas[1][1] != [0, 0, 0, 0] or not repeated or final != expected:
        raise SystemExit("%s: moves %s with deltas %s, index %d against %d"
                         % (case.name, moves, deltas, final, expected))
    print("%s: secondary move at update %d, bit edge at dump %d, commit after chunk %d, epoch "
          "move at update %d by %d, index %d" % (case.name, moves[0], won, held, moves[1],
                                                 deltas[1][0], final))

    script.note("ten-epoch integrations, committed while a lane holds the channel")
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(longer), "loop": spec.loop_cfg})
    for k in range(16):
        script.wr(reg_chan(spec.ch, 4 * k), (value >> (32 * k)) & MASK32)
    script.add("busy", "%x" % spec.ch, "%x" % held, "%x" % 0x800000)
    script.wr(reg_chan(spec.ch, CHAN_COMMIT), 0)
    script.poll(reg_chan(spec.ch, CHAN_STATUS), ST_ACTIVE,
                ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x8000)
    end_secondary(case, spec)
    return case


def finish_costas(case, spec, dumps, settings, inverted, width=16):
    """Run a Costas-tracked channel through its search and check that it ends on the signal's
    secondary index, with the prompt's sign changing after the move only at bit edges, or never
    and negative for a carrier held half a cycle off."""
    block, channel = run_secondary(case, spec, settings, dumps, width)
    moves = sync_moves(channel)
    final = channel.dyn.nco.sec_idx[0]
    expected = true_indices(spec, channel)[0]
    after = channel.discs[moves[0]:dumps] if moves else []
    signs = [disc["sym_p"] > 0 for disc in after]
    changes = [index for index in range(1, len(signs)) if signs[index] != signs[index - 1]]
    edges = all(after[index]["sec_idx"] == 0 for index in changes)
    held = not changes and not any(signs) if inverted else edges
    events = [beats for beats in channel.symbols if beats[0] >> 56 & 1]
    if len(moves) != 1 or final != expected or len(events) != 1 or not held:
        raise SystemExit("%s: moves %s, index %s against %s, %d events, signs %s"
                         % (case.name, moves, final, expected, len(events), signs))
    print("%s: move at update %d by %d, index %d, sign changes at %s"
          % (case.name, moves[0], channel.updates[moves[0]]["ctl"]["sec_delta"][0], final,
             changes))
    end_secondary(case, spec)
    return case


def write_symbols(case, out, banner):
    symbols = getattr(case, "symbols", [])
    with open(os.path.join(out, "sym_records.txt"), "w") as handle:
        handle.write("%d\n" % len(symbols))
    with open(os.path.join(out, "sym_records.hex"), "w") as handle:
        handle.write("// %s\n" % banner)
        for record, _ in symbols:
            handle.write("%064x\n" % record)
    with open(os.path.join(out, "sym_record_flags.hex"), "w") as handle:
        handle.write("// %s\n" % banner)
        for _, flags in symbols:
            handle.write("%02x\n" % flags)


def case_side_step():
    """An AltBOC channel switched to subcarrier mode at its first dump while still a quarter of
    a chip off: the SDLL locks half a subcarrier period away, the side-peak check steps the
    offset back by half a period once the code has moved in, and the channel ends on the main
    peak."""
    case = Case("track_side_step")
    split = Split(case, 5, "altboc", 0, 951, 3, code_error=0.25)
    dumps = 22
    settings = LoopSettings(settle_dumps=1, settle_threshold=0x7FFF, sp_limit=0)
    chunks = chunks_for_dumps(split, dumps + 3)
    add_streams(case, split, chunks)
    begin(case, split, settings)
    script = case.script
    script.wr(LOOP_BASE + LOOP_EVENTS, 1)
    case.start(split.ch, split.start_chunk, split.nco, split.state["carr_rate"],
               split.state["code_rate"])
    block, channel = follow(case, split, settings, chunks, dumps)
    offsets = [tlm_signed(update["ctl"]["sc_offset"]) for update in channel.updates[1:]]
    quarter = ALTBOC_HALF << 15
    steps = [index for index in range(1, len(offsets))
             if abs(offsets[index] - offsets[index - 1]) > quarter]
    envelope, fine = split.code_phase_error(channel)
    if len(steps) != 1 or steps[0] >= dumps - 2 or abs(fine) > 0.05 \
            or modes_of(channel)[1] != MODE_SUBCARRIER:
        raise SystemExit("%s: steps at updates %s, fine delay offset %.3f chip"
                         % (case.name, steps, fine))
    print("%s: side-peak step at update %d, final code offset %.3f chip, fine delay offset "
          "%.4f chip" % (case.name, steps[0] + 1, envelope, fine))
    script.add("records", "%x" % 0x4000000, "%x" % len(case.records))
    script.rd(LOOP_BASE + LOOP_EVENTS, 1, 0xFFFF)
    script.rd(reg_chan(split.ch, LOOP_STATUS), MODE_SUBCARRIER | 1 << 8, 0xFF07)
    case.stop(split.ch)
    script.poll(reg_chan(split.ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                0x8000)
    closing_checks(case)
    return case


CASES = {
    "secondary": case_secondary,
    "secondary_altboc": case_secondary_altboc,
    "secondary_data": case_secondary_data,
    "secondary_costas": case_secondary_costas,
    "secondary_bits": case_secondary_bits,
    "secondary_sideband": lambda: case_secondary_altboc("sideband"),
    "side_step": case_side_step,
    "sync": case_sync,
    "aid_collide": case_aid_collide,
    "outage": lambda: case_outage(False),
    "outage_aided": lambda: case_outage(True),
    "side_peak": case_side_peak,
    "altboc": case_altboc,
    "sideband": case_sideband,
    "boc": case_boc,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=None)
    args = parser.parse_args(argv)
    out = args.out or str(ROOT / "dv" / "tests" / "cases" / "top" / ("track_" + args.case))
    case = CASES[args.case]()
    command = "dv/tests/top/gen_track.py --case %s" % args.case
    case.write(out, command)
    write_symbols(case, out, "generated by " + command)
    mandatory = sum(1 for _, flags in case.records if not flags & 1)
    print("%s: %d expected dump records, %d mandatory" % (args.case, len(case.records), mandatory))
    return 0


if __name__ == "__main__":
    sys.exit(main())

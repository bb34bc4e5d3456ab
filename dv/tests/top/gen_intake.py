#!/usr/bin/env python3
"""Intake conditioning cases for tb_top: interferers, pulses, DC and level steps at the ports,
the conditioned samples from the intake model, and dump records from the lane model."""

import argparse
import copy
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

from dv.model import acq, intake, signals  # noqa: E402
from dv.model.lane import CHUNK, MASK32  # noqa: E402
from dv.model.stimulus import STREAM_E5L, STREAM_E5U, STREAM_L1  # noqa: E402
from gen_acq import AcqCase, reg_acq  # noqa: E402
from gen_top import (CHAN_STATUS, IRQ_STREAM_RESTART, REG_CMD_STATUS,  # noqa: E402
                     REG_E5_MODE, REG_FE_STATUS, REG_IRQ_RAW, REG_IRQ_STATUS, ST_ACTIVE,
                     ST_BUSY, ST_ERROR, ST_OUTSTANDING, ST_START, ST_UPDATE, Case, Channel,
                     SplitChannel, await_records, chunks_for, closing_checks, reg_chan,
                     start_all, start_state, stop_all)

INTAKE_BASE = 0x01000
STATUS_HOLD = INTAKE_BASE + 0x300
REG_HIST, REG_AGC_STATUS, REG_BLANK_COUNT, REG_NOTCH_Z, REG_DC = 0x20, 0x30, 0x34, 0x38, 0x40
PATH_OF = {STREAM_L1: 0, STREAM_E5L: 1, STREAM_E5U: 2}

# settings reach the front end within 32 fe_clk cycles, 160 core cycles
SETTLE_CYCLES = 0x400


def path_reg(path, offset):
    return INTAKE_BASE + 0x100 * path + offset


class Interference:
    """What the RF path adds before the front end quantizes: tones, pulses, DC, a level step."""

    def __init__(self, tones=(), pulses=(), dc=0j, step_at=None, step_gain=1.0):
        self.tones = tones
        self.pulses = pulses
        self.dc = dc
        self.step_at = step_at
        self.step_gain = step_gain

    def apply(self, values, rate):
        n = np.arange(len(values))
        for frequency, amplitude in self.tones:
            values = values + amplitude * np.exp(2j * np.pi * frequency * n / rate)
        for start, length, amplitude in self.pulses:
            values[start:start + length] += amplitude
        values = values + self.dc
        if self.step_at is not None:
            values[self.step_at:] *= self.step_gain
        return values


class IntakeCase(Case):
    """A case whose port samples are conditioned before they reach the ring."""

    def __init__(self, name, **kwargs):
        super().__init__(name, **kwargs)
        self.conditioned = {}
        self.paths = {}
        self.settings = {}

    def add_conditioned_stream(self, stream_id, stream, signal_list, chunks, settings,
                               interference=None):
        count = chunks * CHUNK
        values = signals.clean(stream, signal_list, 0, count) + signals.noise(stream, 0, count)
        if interference is not None:
            values = interference.apply(values, stream.rate)
        codes_i, codes_q = signals.quantize(values, stream.sigma_levels)
        self.streams[stream_id] = (codes_i, codes_q)
        self.if_rates[stream_id] = signals.rate_word(stream.offset_frequency(), stream.rate, 48)
        # the registers are written with CTRL last, before the first sample
        path = intake.Path()
        path.settle(settings)
        self.conditioned[stream_id] = path.run(codes_i, codes_q, settings)
        self.paths[stream_id] = path
        self.settings[stream_id] = settings
        return codes_i, codes_q

    def chunk_samples(self, stream_id, chunk):
        codes_i, codes_q = self.conditioned[stream_id]
        part = slice(chunk * CHUNK, (chunk + 1) * CHUNK)
        if part.stop > len(codes_i):
            raise SystemExit("%s: chunk %d lies past the generated samples" % (self.name, chunk))
        return codes_i[part], codes_q[part]

    def program_paths(self):
        script = self.script
        script.note("conditioning registers, in force before the first sample")
        for stream_id, settings in self.settings.items():
            for offset, value in settings.registers():
                script.wr(path_reg(PATH_OF[stream_id], offset), value)
        script.wait(SETTLE_CYCLES)

    def check_status(self, stream_id):
        """The status copy of a path once its samples have stopped, held for one read set."""
        script = self.script
        path = self.paths[stream_id]
        number = PATH_OF[stream_id]
        script.wait(SETTLE_CYCLES)
        script.wr(STATUS_HOLD, 1)
        for index in range(4):
            value = path.readback[2 * index] | path.readback[2 * index + 1] << 16
            script.rd(path_reg(number, REG_HIST + 4 * index), value)
        script.rd(path_reg(number, REG_AGC_STATUS), path.gain | path.windows << 8, 0xFFFF)
        script.rd(path_reg(number, REG_BLANK_COUNT), path.blanked)
        for index, notch in enumerate(path.notches):
            z_re, z_im = notch.z
            script.rd(path_reg(number, REG_NOTCH_Z + 4 * index),
                      (z_re & 0xFFFF) | (z_im & 0xFFFF) << 16)
        dc_i, dc_q = path.dc_readback()
        script.rd(path_reg(number, REG_DC), (dc_i & 0xFFFF) | (dc_q & 0xFFFF) << 16)
        script.wr(STATUS_HOLD, 0)


def tone_suppression(case, stream_id, frequency, tail):
    """Tone power at the ports over that at the ring, in dB, over the last `tail` samples."""
    rate = signals.FS_HALF
    n = np.arange(tail)

    def power(codes):
        values = signals.levels(codes[0][-tail:]) + 1j * signals.levels(codes[1][-tail:])
        return abs(np.mean(values * np.exp(-2j * np.pi * frequency * n / rate))) ** 2

    return 10 * np.log10(power(case.streams[stream_id]) / power(case.conditioned[stream_id]))


def record_cn0(records):
    return [((record >> (128 + 64)) & 0xFFFF) / 256.0 for record, _ in records]


def tracked_channel(case, stream, dumps, seed=301):
    """An open-loop L1 BPSK channel of 100 us epochs at 45 dB-Hz."""
    channel = Channel(case, 1, STREAM_L1, stream, 0, seed, 3, dumps, 1200.0, code_len=1023,
                      chip_rate=10.23e6)
    channel.signal.cn0_dbhz = 45.0
    channel.loop_cfg["cn0_threshold"] = 30
    return channel


def run_channel(case, channel, settings, interference):
    chunks = channel.last_chunk() + 3
    channel.chunks = chunks - channel.start_chunk
    case.add_conditioned_stream(STREAM_L1, signals.l1_stream(seed=311), [channel.signal], chunks,
                                settings, interference)
    script = case.script
    script.wait(0x1000)
    case.setup()
    case.load_codes()
    case.program_paths()
    case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("samples", "l1", "1")
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
               channel.state["code_rate"], lfsr=channel.lfsr)
    case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
               channel.chunks, channel.dumps)
    script.add("records", "%x" % 0x400000, "%x" % len(case.records))
    script.add("wait_samples", "l1", "%x" % (chunks * CHUNK), "%x" % 0x400000)
    case.stop(channel.ch)
    script.poll(reg_chan(channel.ch, CHAN_STATUS), 0,
                ST_ACTIVE | ST_BUSY | ST_UPDATE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    case.check_status(STREAM_L1)
    closing_checks(case)


# the C/N0 figure averages 24 closed 16-dump estimate blocks in the model alone, because the
# simulated 40 dumps hold a single block, too noisy at this signal level for a 1 dB comparison
FIGURE_BLOCKS = 24
BLOCK_DUMPS = 16


def model_cn0(name, settings, interference=None):
    """Mean ratio of the C/N0 readings of closed blocks, in dB-Hz, from the model alone."""
    reference = IntakeCase(name)
    clone = tracked_channel(reference, signals.l1_stream(seed=311), FIGURE_BLOCKS * BLOCK_DUMPS + 1)
    reference.add_conditioned_stream(STREAM_L1, signals.l1_stream(seed=311), [clone.signal],
                                     clone.last_chunk() + 3, settings, interference)
    reference.gen[clone.ch] = 1
    reference.track(clone.ch, clone.cfg, clone.loop_cfg, clone.start_chunk, clone.state,
                    clone.chunks, clone.dumps)
    readings = np.array(record_cn0(reference.records))[BLOCK_DUMPS::BLOCK_DUMPS][:FIGURE_BLOCKS]
    if len(readings) < FIGURE_BLOCKS:
        raise SystemExit("%s: %d closed C/N0 blocks, %d wanted" % (name, len(readings), FIGURE_BLOCKS))
    return 10 * np.log10(np.mean(10 ** (readings / 10)))


def cw_case(name, tones, settings, limit_db):
    case = IntakeCase(name)
    channel = tracked_channel(case, signals.l1_stream(seed=311), 40)
    run_channel(case, channel, settings, Interference(tones=tones))
    tail = 40 * CHUNK
    figures = []
    for index, (frequency, _) in enumerate(tones):
        suppression = tone_suppression(case, STREAM_L1, frequency, tail)
        figures.append(suppression)
        print("%s: tone %d at %.3f MHz suppressed by %.1f dB, limit %.1f dB"
              % (name, index, frequency / 1e6, suppression, limit_db))
    held = model_cn0(name + "_figure", settings, Interference(tones=tones))
    clear = model_cn0("reference", intake.Settings())
    print("%s: C/N0 %.2f dB-Hz with the tones, %.2f dB-Hz without (model, mean ratio of %d blocks of "
          "%d dumps), limit 1.0 dB" % (name, held, clear, FIGURE_BLOCKS, BLOCK_DUMPS))
    if min(figures) < limit_db or abs(held - clear) > 1.0:
        raise SystemExit("%s: conditioning misses its figure" % name)
    return case


def case_cw():
    """One CW interferer in the band, taken by notch 0, with the channel's C/N0 held."""
    settings = intake.Settings(notch_en=(1, 0), notch_mu=(18, 18), notch_r=(5, 5))
    return cw_case("intake_cw", [(1.3e6, 2.0)], settings, 15.0)


def case_two_cw():
    """Two CW interferers, one for each notch filter."""
    settings = intake.Settings(notch_en=(1, 1), notch_mu=(18, 18), notch_r=(5, 5),
                               preset=((0x4000, 0x1000), (0x4000, -0x1000)))
    return cw_case("intake_two_cw", [(1.3e6, 1.5), (-2.1e6, 1.5)], settings, 12.0)


def case_pulses():
    """Pulses far above the noise are blanked with their hold, and counted."""
    case = IntakeCase("intake_pulses")
    channel = tracked_channel(case, signals.l1_stream(seed=311), 12)
    pulses = tuple((CHUNK * (6 + 5 * k) + 37 * k, 20 + k, 6.0 + 2j) for k in range(8))
    settings = intake.Settings(blank_en=1, blank_threshold=16 * 24, blank_hold=16)
    run_channel(case, channel, settings, Interference(pulses=pulses))
    print("intake_pulses: %d samples blanked" % case.paths[STREAM_L1].blanked)
    if case.paths[STREAM_L1].blanked < sum(pulse[1] for pulse in pulses):
        raise SystemExit("intake_pulses: fewer samples blanked than the pulses hold")
    return case


def case_dc():
    """A DC offset of about two levels removed before the ring."""
    case = IntakeCase("intake_dc")
    channel = tracked_channel(case, signals.l1_stream(seed=311), 12)
    settings = intake.Settings(dc_shift=10)
    run_channel(case, channel, settings, Interference(dc=0.4 - 0.3j))
    codes_i, codes_q = case.conditioned[STREAM_L1]
    residual = (np.mean(signals.levels(codes_i[-20000:])), np.mean(signals.levels(codes_q[-20000:])))
    raw_i, raw_q = case.streams[STREAM_L1]
    offset = (np.mean(signals.levels(raw_i[-20000:])), np.mean(signals.levels(raw_q[-20000:])))
    print("intake_dc: mean level %.2f%+.2fj at the ports, %.2f%+.2fj at the ring"
          % (offset[0], offset[1], residual[0], residual[1]))
    # the ports carry odd levels only, so a removed offset leaves up to one level of rounding
    if max(abs(residual[0]), abs(residual[1])) > 1.0:
        raise SystemExit("intake_dc: the offset is not removed to within one level")
    return case


def high_count(codes_i, codes_q, agc_bin, window):
    """Components at or above magnitude index `agc_bin` in the first window."""
    total = 0
    for codes in (codes_i[:window], codes_q[:window]):
        index = np.where(codes >= 0, codes, -1 - codes)
        total += int(np.sum(index >= agc_bin))
    return total


def case_agc():
    """A level step of +6 dB at the port drives the gain word down from the level at which the
    target was set. The testbench feeds no gain back to the RF path, so the loop is open and
    the gain word falls window by window, as the model's control law gives."""
    case = IntakeCase("intake_agc")
    channel = tracked_channel(case, signals.l1_stream(seed=311), 12)
    stream = signals.l1_stream(seed=311)
    window = 1 << (6 + 4)
    quiet_i, quiet_q = signals.generate(stream, [channel.signal], 0, 16 * window)
    target = high_count(quiet_i, quiet_q, 4, 16 * window) // 16
    settings = intake.Settings(agc_en=1, agc_window=4, agc_bin=4, agc_shift=4, agc_target=target)
    case.script.add("agc_free")
    run_channel(case, channel, settings, Interference(step_at=CHUNK * 30, step_gain=2.0))
    gains = case.paths[STREAM_L1].gains
    print("intake_agc: target %d, gain words after each window %s" % (target, gains))
    before = gains[:25]
    if max(before) - min(before) > 16 or gains[-1] >= min(before) - 64:
        raise SystemExit("intake_agc: the gain word does not hold before the step and fall after it")
    case.script.add("agc_port", "0", "%x" % gains[-1])
    return case


def case_sideband():
    """Sideband mode with unequal DC and levels on the E5L and E5U paths: each path removes
    its own offset and its AGC sets its own gain word, one lobe stream on each path."""
    case = IntakeCase("intake_sideband")
    e5l = signals.e5l_stream(seed=321)
    e5u = signals.e5u_stream(seed=322)
    split = SplitChannel(case, 4, e5l, 0, 331, 3, 10, 700.0, e5_mode=1)
    single = Channel(case, 5, STREAM_E5U, e5u, 8, 335, 3, 10, -1300.0, chip_rate=10.23e6,
                     sideband_sel=1)
    window = 1 << (6 + 4)
    paths = {STREAM_E5L: (e5l, Interference(dc=0.4 + 0.2j)),
             STREAM_E5U: (e5u, Interference(dc=-0.3j, step_at=0, step_gain=0.6))}
    chunks = max(split.last_chunk(), single.last_chunk()) + 3
    for channel in (split, single):
        channel.chunks = chunks - channel.start_chunk
    members = {STREAM_E5L: [split.signal], STREAM_E5U: [split.signal, single.signal]}

    # one target for both paths, the high count of the E5L path's level: the weaker E5U path
    # then drives its own gain word up while the E5L word holds
    count = 16 * window
    stream, interference = paths[STREAM_E5L]
    values = signals.clean(stream, members[STREAM_E5L], 0, count) + signals.noise(stream, 0, count)
    quiet_i, quiet_q = signals.quantize(interference.apply(values, stream.rate),
                                        stream.sigma_levels)
    target = high_count(quiet_i, quiet_q, 4, count) // 16
    for stream_id, (stream, interference) in paths.items():
        settings = intake.Settings(dc_shift=10, agc_en=1, agc_window=4, agc_bin=4, agc_shift=4,
                                   agc_target=target)
        case.add_conditioned_stream(stream_id, stream, members[stream_id], chunks, settings,
                                    interference)

    script = case.script
    script.add("agc_free")
    script.wait(0x1000)
    case.setup()
    case.load_codes()
    script.note("sideband mode, then the two paths' own settings")
    script.wr(REG_E5_MODE, 1)
    script.rd(REG_CMD_STATUS, 0, 0xF000)
    script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    case.program_paths()
    for channel in (split, single):
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("samples", "sb", "1")
    script.add("wait_samples", "e5u", "%x" % CHUNK, "%x" % 0x10000)
    for channel in (split, single):
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                   channel.state, channel.chunks, channel.dumps, e5_mode=1)
    script.add("records", "%x" % 0x400000, "%x" % len(case.records))
    script.add("wait_samples", "e5u", "%x" % (chunks * CHUNK), "%x" % 0x400000)
    for channel in (split, single):
        case.stop(channel.ch)
        script.poll(reg_chan(channel.ch, CHAN_STATUS), 0,
                    ST_ACTIVE | ST_BUSY | ST_UPDATE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    for stream_id in (STREAM_E5L, STREAM_E5U):
        case.check_status(stream_id)
        script.add("agc_port", "%x" % PATH_OF[stream_id], "%x" % case.paths[stream_id].gain)
    closing_checks(case)
    gains = [case.paths[stream_id].gain for stream_id in (STREAM_E5L, STREAM_E5U)]
    offsets = [case.paths[stream_id].dc_readback() for stream_id in (STREAM_E5L, STREAM_E5U)]
    print("intake_sideband: gain words %s, DC estimates %s (units 2^-11 level)" % (gains, offsets))
    if abs(gains[0] - gains[1]) < 64 or offsets[0] == offsets[1]:
        raise SystemExit("intake_sideband: the two paths do not keep their own state")
    return case


def case_fe_reset():
    """A front-end reset while two channels dump through the pulse blanker. The core sends
    the conditioning settings again after the reset, so the pulses of the new run are blanked
    with no host write, and the same channels run again on the new stream numbering."""
    case = IntakeCase("intake_fe_reset")
    l1 = signals.l1_stream(seed=341)
    first = [Channel(case, 0, STREAM_L1, l1, 0, 611, 4, 3, 1250.0, chip_rate=10.25e6),
             Channel(case, 2, STREAM_L1, l1, 1, 612, 4, 3, -1750.0, chip_rate=10.17e6)]
    restart_chunk = 6
    again = []
    for channel in first:
        follow = copy.copy(channel)
        follow.start_chunk = restart_chunk
        follow.nco, follow.state = start_state(channel.signal, l1, restart_chunk, channel.cfg)
        follow.state["lfsr"] = [0, 0, 0, 0]
        follow.dumps = 4
        follow.chunks = chunks_for(4, channel.cfg, follow.state["code_rate"], 4)
        again.append(follow)
    for channel in first:
        channel.chunks = 40
    chunks = max(channel.last_chunk() for channel in first + again) + 3

    # pulses in both runs, none near the realignment, so the blanker's hold is clear there
    pulses = tuple((CHUNK * chunk + 300, 12, 6.0 - 3j) for chunk in (5, 7, 16, 18))
    settings = intake.Settings(blank_en=1, blank_threshold=16 * 24, blank_hold=6)
    case.add_conditioned_stream(STREAM_L1, l1, [channel.signal for channel in first], chunks,
                                settings, Interference(pulses=pulses))

    script = case.script
    script.wait(0x1000)
    case.setup()
    case.load_codes()
    case.program_paths()
    script.add("samples", "l1", "1")
    for channel in first:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, first)
    await_records(case)

    script.note("front-end reset with samples, pulses and records flowing")
    script.add("reset_fe", "8")
    script.poll(REG_IRQ_RAW, IRQ_STREAM_RESTART, IRQ_STREAM_RESTART, 0x4000)
    for channel in first:
        case.gen[channel.ch] = (case.gen[channel.ch] + 1) & 3
        script.poll(reg_chan(channel.ch, CHAN_STATUS), case.gen[channel.ch] << 5,
                    ST_ACTIVE | ST_BUSY | ST_START | 0x60, 0x4000)
    script.poll(REG_FE_STATUS, 1, 1, 0x4000)
    script.wr(REG_IRQ_STATUS, IRQ_STREAM_RESTART)
    script.add("align", "%x" % (restart_chunk * CHUNK))

    script.note("the same channels on the new numbering, no conditioning write since the reset")
    for channel in again:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"])
    script.add("samples", "l1", "1")
    for channel in again:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                   channel.state, channel.chunks, channel.dumps)
    await_records(case)
    stop_all(case, again)
    script.add("rd_min", "%x" % path_reg(0, REG_BLANK_COUNT), "1")
    closing_checks(case)
    return case


class BlankCase(IntakeCase, AcqCase):
    """An intake case that also reads the ring through an acquisition snapshot."""


def case_blank_duty():
    """Pulses on the L1 port at a 50% duty cycle, every one blanked with its hold. A tracking
    channel keeps its C/N0 less about the 3 dB of the samples it loses, and the ring's samples,
    read back through an acquisition snapshot, keep a mean of zero on I and on Q because
    blanked samples leave as the two smallest levels in turn."""
    case = BlankCase("intake_blank_duty")
    dumps = 40
    channel = tracked_channel(case, signals.l1_stream(seed=311), dumps)
    chunks = channel.last_chunk() + 3
    channel.chunks = chunks - channel.start_chunk

    # a 120-sample pulse and 8 samples of hold in every 256 samples
    period, length, hold = 256, 120, 8
    pulses = tuple((start, length, 8.0 + 6j) for start in range(CHUNK, chunks * CHUNK, period))
    settings = intake.Settings(blank_en=1, blank_threshold=16 * 24, blank_hold=hold)
    case.add_conditioned_stream(STREAM_L1, signals.l1_stream(seed=311), [channel.signal], chunks,
                                settings, Interference(pulses=pulses))

    # the snapshot covers sixteen chunks from chunk 20
    first, words = 20 * CHUNK, 512
    cfg = acq.AcqCfg(stream=STREAM_L1, decim=1, shift=5, words=words, slot=0, sym=1,
                     ch=channel.ch, code_len=1023, period=1024, code_rate=(1023 << 32) // 1024,
                     bins=1, mask_d=0x1FFF, mask_c=0x1FFF, mask_i=0x1FFF, psh=0)
    ring_i, ring_q = case.conditioned[STREAM_L1]
    window_i = signals.levels(ring_i[first:first + 32 * words])
    window_q = signals.levels(ring_q[first:first + 32 * words])
    raw_i, raw_q = case.streams[STREAM_L1]
    blanked = np.zeros(len(raw_i), dtype=bool)
    trial = intake.Path()
    trial.settle(settings)
    for index, (code_i, code_q) in enumerate(zip(raw_i.tolist(), raw_q.tolist())):
        before = trial.blanked
        trial.sample(code_i, code_q, settings)
        blanked[index] = trial.blanked != before
    pulsed = np.zeros(len(raw_i), dtype=bool)
    for start, span, _ in pulses:
        pulsed[start:start + span] = True
    if (pulsed & ~blanked).any():
        raise SystemExit("intake_blank_duty: a pulse sample passes the blanker")
    inside = blanked[first:first + 32 * words]
    duty = inside.mean()

    # Blanked samples alternate between (+1, -1) and (-1, +1), so together they add at most one
    # level to either sum. Every pulse sample is blanked, so the others are zero-mean noise and
    # their sum stays within five standard deviations.
    clear = ~inside
    sigma = max(np.std(window_i[clear]), np.std(window_q[clear]))
    count = len(window_i)
    bound = (1 + 5 * sigma * np.sqrt(clear.sum())) / count
    means = (window_i.mean(), window_q.mean())
    old_rule = (np.where(inside, 1, window_i).mean(), np.where(inside, 1, window_q).mean())
    print("intake_blank_duty: %.1f%% of the snapshot blanked, ring mean I %.4f Q %.4f levels, "
          "bound %.4f (a blanked sample at level +1 would give %.3f %.3f)"
          % (100 * duty, means[0], means[1], bound, old_rule[0], old_rule[1]))
    if abs(duty - 0.5) > 0.02 or max(abs(means[0]), abs(means[1])) > bound:
        raise SystemExit("intake_blank_duty: the blanked ring is not zero-mean")

    script = case.script
    script.wait(0x1000)
    case.setup()
    case.load_codes()
    case.program_paths()
    case.acq_ring()
    case.configure(cfg)
    case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("samples", "l1", "1")
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
               channel.state["code_rate"], lfsr=channel.lfsr)
    case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
               channel.chunks, channel.dumps)

    script.note("snapshot of the blanked ring from a held stream count")
    case.hold(STREAM_L1, first)
    script.wr(reg_acq(acq.REG_CTRL), acq.CTRL_START)
    case.release(STREAM_L1)
    code_bits = case.codes.code_bits(0)
    _, result, _ = acq.run(cfg, ring_i[first:first + 32 * words], ring_q[first:first + 32 * words],
                           code_bits, first, case.acq_count)
    value, mask = acq.record(cfg, first, case.acq_count, result, acq.FLAG_DONE)
    case.acq_records.append((value & mask, mask))
    case.acq_count += 1
    case.await_acq()
    script.add("snap_sums", "%x" % (int(window_i.sum()) & MASK32),
               "%x" % (int(window_q.sum()) & MASK32), "%x" % words)

    script.add("records", "%x" % 0x400000, "%x" % len(case.records))
    script.add("wait_samples", "l1", "%x" % (chunks * CHUNK), "%x" % 0x400000)
    case.stop(channel.ch)
    script.poll(reg_chan(channel.ch, CHAN_STATUS), 0,
                ST_ACTIVE | ST_BUSY | ST_UPDATE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    case.check_status(STREAM_L1)
    script.add("acq_final")
    closing_checks(case)

    # the figure comes from the model over closed estimate blocks, as in the tone cases
    long_pulses = tuple((start, length, 8.0 + 6j) for start in range(CHUNK, 4096 * CHUNK, period))
    held = model_cn0("intake_blank_duty_figure", settings, Interference(pulses=long_pulses))
    reference = model_cn0("reference", intake.Settings())
    print("intake_blank_duty: C/N0 %.2f dB-Hz blanked, %.2f dB-Hz without pulses (model, mean ratio "
          "of %d blocks of %d dumps), loss %.2f dB, expected near 3 dB"
          % (held, reference, FIGURE_BLOCKS, BLOCK_DUMPS, reference - held))
    if not 2.0 <= reference - held <= 5.0:
        raise SystemExit("intake_blank_duty: the C/N0 loss is not that of half the samples")
    return case


CASES = {
    "blank_duty": case_blank_duty,
    "fe_reset": case_fe_reset,
    "sideband": case_sideband,
    "cw": case_cw,
    "two_cw": case_two_cw,
    "pulses": case_pulses,
    "dc": case_dc,
    "agc": case_agc,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    case = CASES[args.case]()
    case.write(args.out, "dv/tests/top/gen_intake.py --case %s" % args.case)
    print("%s: %d expected dump records" % (case.name, len(case.records)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

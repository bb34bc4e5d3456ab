#!/usr/bin/env python3
"""Intake conditioning cases for tb_top: interferers, pulses, DC and level steps at the ports,
the conditioned samples from the intake model, and dump records from the lane model."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

from dv.model import intake, signals  # noqa: E402
from dv.model.lane import CHUNK  # noqa: E402
from dv.model.stimulus import STREAM_E5L, STREAM_E5U, STREAM_L1  # noqa: E402
from gen_top import (CHAN_STATUS, ST_ACTIVE, ST_BUSY, ST_ERROR, ST_OUTSTANDING,  # noqa: E402
                     ST_UPDATE, Case, Channel, closing_checks, reg_chan)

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
        path = intake.Path()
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


def reference_cn0(channel, dumps):
    """C/N0 readings of the same channel with no interferer and the chain at rest."""
    reference = IntakeCase("reference")
    clone = tracked_channel(reference, signals.l1_stream(seed=311), dumps)
    reference.add_conditioned_stream(STREAM_L1, signals.l1_stream(seed=311), [clone.signal],
                                     clone.last_chunk() + 3, intake.Settings())
    reference.gen[clone.ch] = 1
    reference.track(clone.ch, clone.cfg, clone.loop_cfg, clone.start_chunk, clone.state,
                    clone.chunks, clone.dumps)
    return record_cn0(reference.records)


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
    held = np.mean(record_cn0(case.records)[-8:])
    clear = np.mean(reference_cn0(channel, 40)[-8:])
    print("%s: C/N0 %.2f dB-Hz with the tones, %.2f dB-Hz without, limit 1.0 dB"
          % (name, held, clear))
    if min(figures) < limit_db or abs(held - clear) > 1.0:
        raise SystemExit("%s: conditioning misses its figure" % name)
    return case


def case_cw():
    """One CW interferer in the band, taken by notch 0, with the channel's C/N0 held."""
    settings = intake.Settings(notch_en=(1, 0), notch_mu=(16, 16), notch_r=(3, 3))
    return cw_case("intake_cw", [(1.3e6, 2.0)], settings, 15.0)


def case_two_cw():
    """Two CW interferers, one for each notch filter."""
    settings = intake.Settings(notch_en=(1, 1), notch_mu=(16, 16), notch_r=(3, 3),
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


CASES = {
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

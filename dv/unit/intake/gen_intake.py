#!/usr/bin/env python3
"""Stimulus, expected codes and register checks for the intake unit tests."""

import argparse
import math
import sys
from pathlib import Path as FilePath

import numpy as np

HERE = FilePath(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[2]))
import intake_ref  # noqa: E402
from dv.model import intake as model  # noqa: E402

Settings = model.Settings
Z_ONE = model.Z_ONE

L1, E5A, E5B = 0, 1, 2


REGISTER_FIELDS = (
    (0x04, ("blank_threshold", "blank_hold")),
    (0x08, ("notch_mu", "notch_r")),
    (0x0C, ("agc_window", "agc_bin", "agc_shift", "agc_preset")),
    (0x10, ("agc_target",)),
    (0x00, ("dc_shift", "blank_en", "notch_en", "notch_freeze", "agc_en", "requant_shift")),
)


def registers(settings):
    """Setting registers of a path block by offset, the control register last."""
    return {offset: value for offset, value in settings.registers() if offset <= 0x10}


class Path:
    """One conditioning path in the reference model, checked sample by sample against an
    independent implementation of the same rules."""

    def __init__(self):
        self.model = model.Path()
        self.check = intake_ref.Path()

    def __getattr__(self, name):
        return getattr(self.model, name)

    def own(self, settings):
        return intake_ref.Settings(**{name: getattr(settings, name)
                                      for name in intake_ref.Settings.__dataclass_fields__})

    def sample(self, code_i, code_q, settings):
        expected = tuple(int(x) for x in self.model.sample(code_i, code_q, settings))
        checked = self.check.sample(code_i, code_q, self.own(settings))
        if expected != checked:
            sys.exit(f"model gives {expected}, independent check {checked}")
        return expected

    def settle(self, settings):
        """Settings that act every cycle, applied once the front end holds them."""
        if not settings.agc_en:
            self.model.gain = settings.agc_preset
        if settings.dc_shift == 0:
            self.model.dc = [0, 0]
        for k, notch in enumerate(self.model.notches):
            if not settings.notch_en[k]:
                notch.z = list(settings.preset[k])
                notch.s, notch.s2, notch.y1 = [0, 0], [0, 0], [0, 0]
        self.check.settle(self.own(settings))

    def load_preset(self, settings, k):
        self.model.load_preset(settings, k)
        self.check.load_preset(self.own(settings), k)

    def clear(self):
        """E5 mode change: state to reset, blank count, window count and gain kept."""
        kept = self.model.blanked, self.model.windows, self.model.gain, self.model.readback
        self.model = model.Path()
        self.model.blanked, self.model.windows, self.model.gain, self.model.readback = kept
        self.check.clear()

    def dc_readback(self):
        return [value & 0xFFFF for value in self.model.dc_readback()]
SETTLE = 48
BLOCK = 0x100
STATUS_HOLD = 0x300
STATUS_COUNT = 0x304


def quantize(values):
    codes = np.clip(np.floor(values / 2.0), -8, 7).astype(int)
    return [int(c) for c in codes]


def quantize_complex(values):
    return quantize(np.real(values)), quantize(np.imag(values))


class FrontEnd:
    """RF path ahead of the ADC: the gain word scales the signal in steps of `db_per_step`
    about 0x80, and the ADC adds its own DC offset after the gain."""

    def __init__(self, source, db_per_step=0.25, dc=0j):
        self.source = source
        self.db_per_step = db_per_step
        self.dc = dc

    def code(self, gain):
        value = self.source.values(1)[0] * 10 ** ((gain - 0x80) * self.db_per_step / 20)
        value += self.dc
        (ci,), (cq,) = quantize_complex(np.array([value]))
        return ci, cq


class Source:
    """Complex baseband test signal of one path: noise, CW tones, DC, pulses."""

    def __init__(self, seed, sigma=3.0, tones=(), dc=(0.0, 0.0), pulses=None, steps=None):
        self.rng = np.random.default_rng(seed)
        self.sigma = sigma
        self.tones = tones
        self.dc = dc
        self.pulses = pulses
        self.steps = steps or []
        self.index = 0

    def take(self, count):
        return list(zip(*quantize_complex(self.values(count))))

    def values(self, count):
        """Complex levels before quantization."""
        n = np.arange(self.index, self.index + count)
        sigma = np.full(count, self.sigma)
        for start, value in self.steps:
            sigma[n >= start] = value
        x = (self.rng.normal(size=count) + 1j * self.rng.normal(size=count)) * sigma
        for amplitude, frequency in self.tones:
            x = x + amplitude * np.exp(2j * np.pi * frequency * n)
        x = x + self.dc[0] + 1j * self.dc[1]
        if self.pulses:
            period, width, amplitude = self.pulses
            x = np.where(n % period < width, x + amplitude * (1 + 1j), x)
        self.index += count
        return x


class Scenario:
    def __init__(self):
        self.words = []
        self.script = []
        self.settings = [Settings(), Settings(), Settings()]
        self.paths = [Path(), Path(), Path()]
        self.sideband = False
        self.sb_phase = 0
        self.l1_phase = 0
        self.outputs = {L1: [], E5A: [], E5B: []}
        self.gain_history = {L1: [], E5A: [], E5B: []}

    def hold_e5b(self):
        """In full-band mode the E5U gain word is held at its reset value."""
        if not self.sideband:
            self.paths[E5B].model.gain = 0x80
            self.paths[E5B].check.gain = 0x80

    def note_gain(self, path):
        self.hold_e5b()
        history = self.gain_history[path]
        if self.paths[path].gain != (history[-1] if history else 0x80):
            history.append(self.paths[path].gain)

    # host side
    def write(self, offset, value, strobe=0xF, error=0):
        self.script.append(f"W {offset:x} {value & 0xFFFFFFFF:x} {strobe:x} {error}")

    def read(self, offset, value, mask=0xFFFFFFFF, error=0):
        self.script.append(f"R {offset:x} {value & 0xFFFFFFFF:x} {mask:x} {error}")

    def set(self, path, **fields):
        """Write the changed setting registers one at a time, the control register last,
        each followed by time for the front end to take it."""
        settings = self.settings[path]
        for offset, names in REGISTER_FIELDS:
            changed = {name: fields[name] for name in names if name in fields}
            if not changed:
                continue
            for name, value in changed.items():
                setattr(settings, name, value)
            self.write(BLOCK * path + offset, registers(settings)[offset])
            self.idle(SETTLE)
            self.paths[path].settle(settings)
            self.note_gain(path)

    def preset(self, path, k, re, im):
        settings = self.settings[path]
        presets = list(settings.preset)
        presets[k] = (re, im)
        settings.preset = tuple(presets)
        self.write(BLOCK * path + 0x14 + 4 * k, (re & 0xFFFF) | (im & 0xFFFF) << 16)
        self.idle(SETTLE)
        self.paths[path].settle(settings)
        self.paths[path].load_preset(settings, k)

    def sideband_mode(self):
        self.script.append("M 1")
        self.sideband = True
        for path in (E5A, E5B):
            self.paths[path].clear()
            self.paths[path].settle(self.settings[path])
            self.note_gain(path)

    def full_band_mode(self):
        self.script.append("M 0")
        self.sideband = False
        for path in (E5A, E5B):
            self.paths[path].clear()
            self.paths[path].settle(self.settings[path])
            self.note_gain(path)

    def idle(self, cycles):
        self.script.append(f"I {cycles}")

    # sample side
    def samples(self, cycles, l1=None, e5a=None, e5b=None, check=True, l1_every=2):
        schedule = []
        for _ in range(cycles):
            self.l1_phase ^= 1
            take_l1 = bool(l1) and (l1_every == 1 or self.l1_phase == 1)
            e5_path = None
            if self.sideband:
                self.sb_phase ^= 1
                path = E5B if self.sb_phase == 0 else E5A
                if (e5b if path == E5B else e5a):
                    e5_path = path
            elif e5a:
                e5_path = E5A
            schedule.append((take_l1, e5_path))
        codes = {}
        for path, source in ((L1, l1), (E5A, e5a), (E5B, e5b)):
            if source:
                wanted = sum(1 for take_l1, e5_path in schedule
                             if (path == L1 and take_l1) or (path != L1 and e5_path == path))
                codes[path] = iter(source.take(wanted))
        for take_l1, e5_path in schedule:
            word = 0
            if take_l1:
                ci, cq = next(codes[L1])
                oi, oq = self.paths[L1].sample(ci, cq, self.settings[L1])
                self.outputs[L1].append((oi, oq))
                self.note_gain(L1)
                word |= 1 << 32 | (ci & 15) | (cq & 15) << 4
                word |= ((oi & 15) | (oq & 15) << 4) << 16 | int(check) << 35
            if e5_path is not None:
                ci, cq = next(codes[e5_path])
                oi, oq = self.paths[e5_path].sample(ci, cq, self.settings[e5_path])
                self.outputs[e5_path].append((oi, oq))
                self.note_gain(e5_path)
                word |= 1 << 33 | int(e5_path == E5B) << 34 | ((ci & 15) | (cq & 15) << 4) << 8
                word |= ((oi & 15) | (oq & 15) << 4) << 24 | int(check) << 36
            self.words.append(word)
        self.script.append(f"S {cycles}")

    def closed_loop(self, cycles, e5a, e5b):
        """Sideband samples from two RF paths whose gain follows the path's own gain word,
        taking effect from the path's next sample."""
        assert self.sideband
        for _ in range(cycles):
            self.sb_phase ^= 1
            path, front_end = (E5B, e5b) if self.sb_phase == 0 else (E5A, e5a)
            ci, cq = front_end.code(self.paths[path].gain)
            oi, oq = self.paths[path].sample(ci, cq, self.settings[path])
            self.outputs[path].append((oi, oq))
            self.note_gain(path)
            word = 1 << 33 | int(path == E5B) << 34 | ((ci & 15) | (cq & 15) << 4) << 8
            word |= ((oi & 15) | (oq & 15) << 4) << 24 | 1 << 36
            self.words.append(word)
        self.script.append(f"S {cycles}")

    def uncheck_tail(self, cycles):
        for index in range(max(len(self.words) - cycles, 0), len(self.words)):
            self.words[index] &= ~(3 << 35)

    def unchecked(self, cycles, l1=None, e5a=None):
        """Port samples that no check follows."""
        for _ in range(cycles):
            word = 0
            self.l1_phase ^= 1
            if l1 and self.l1_phase:
                ci, cq = l1.take(1)[0]
                word |= 1 << 32 | (ci & 15) | (cq & 15) << 4
            if e5a:
                ci, cq = e5a.take(1)[0]
                word |= 1 << 33 | ((ci & 15) | (cq & 15) << 4) << 8
            self.words.append(word)

    def reset_paths(self):
        self.paths = [Path(), Path(), Path()]
        for path in range(3):
            self.note_gain(path)
            self.paths[path].settle(self.settings[path])
            self.note_gain(path)
            for k in range(2):
                self.paths[path].load_preset(self.settings[path], k)

    def fe_reset(self, cycles, l1=None, e5a=None, write=None):
        """Front-end reset for `cycles` while samples keep arriving, then reopen. A write
        (path, field values) is made while the front end is in reset."""
        self.uncheck_tail(256)
        self.unchecked(cycles, l1, e5a)
        if write:
            path, fields = write
            (offset, names), = [entry for entry in REGISTER_FIELDS
                                if set(fields) <= set(entry[1])]
            for name, value in fields.items():
                setattr(self.settings[path], name, value)
            value = registers(self.settings[path])[offset]
            self.script.append(f"P {cycles} {BLOCK * path + offset:x} {value:x}")
        else:
            self.script.append(f"F {cycles}")
        self.script.append("C")
        self.idle(SETTLE)
        self.reset_paths()

    def core_reset(self, cycles, sample_cycles, l1=None, e5a=None):
        """Core reset in mid-traffic: the registers return to reset, which the front end
        receives, and a register write follows in the first cycle after the reset."""
        self.uncheck_tail(256)
        self.unchecked(sample_cycles, l1, e5a)
        self.script.append(f"K {cycles} {sample_cycles}")
        self.settings = [Settings(), Settings(), Settings()]

    # status checks against the model
    def check_status(self, path):
        model = self.paths[path]
        base = BLOCK * path
        for j in range(4):
            self.read(base + 0x20 + 4 * j, model.readback[2 * j] | model.readback[2 * j + 1] << 16)
        self.read(base + 0x30, model.gain | model.windows << 8)
        self.read(base + 0x34, model.blanked)
        for k in range(2):
            z = model.notches[k].z
            self.read(base + 0x38 + 4 * k, (z[0] & 0xFFFF) | (z[1] & 0xFFFF) << 16)
        dc = model.dc_readback()
        self.read(base + 0x40, dc[0] | dc[1] << 16)

    def check_gains(self, path):
        changes = self.gain_history[path]
        self.script.append(f"G {path} {len(changes)} " + " ".join(f"{v:02x}" for v in changes))

    def finish(self, out):
        self.script.append("E")
        out.mkdir(parents=True, exist_ok=True)
        (out / "stimulus.hex").write_text("".join(f"{w:010x}\n" for w in self.words))
        (out / "script.txt").write_text("\n".join(self.script) + "\n")


def pad(scenario, **sources):
    """Idle samples so that every stream ends on a whole group."""
    scenario.samples(64, **sources)


def suppression(inputs, outputs, frequency):
    """Tone power through the chain, in dB."""
    def tone(codes):
        x = np.array([complex(2 * i + 1, 2 * q + 1) for i, q in codes])
        n = np.arange(len(x))
        return abs(np.mean(x * np.exp(-2j * np.pi * frequency * n))) ** 2
    return 10 * math.log10(tone(outputs) / tone(inputs))


def z_frequency(z):
    return math.atan2(z[1], z[0]) / (2 * math.pi)


# scenarios
def case_passthrough(s):
    l1 = Source(11, sigma=4.0)
    e5 = Source(12, sigma=5.0, dc=(1.0, -1.0))
    s.samples(4096, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(L1)
    s.check_status(E5A)
    s.read(BLOCK * E5B + 0x30, 0x80)


def case_cw(s):
    tone = (8.0, 0.0731)
    l1 = Source(21, sigma=3.0, tones=[tone])
    s.set(L1, notch_en=(1, 0), notch_mu=(12, 0), notch_r=(3, 0))
    s.samples(16384, l1=l1)
    s.idle(200)
    s.check_status(L1)
    z = s.paths[L1].notches[0].z
    print(f"cw: notch at {z_frequency(z):.5f} cycles/sample for a tone at {tone[1]}")
    inputs = Source(21, sigma=3.0, tones=[tone]).take(len(s.outputs[L1]))
    print(f"cw: tone change {suppression(inputs[4096:], s.outputs[L1][4096:], tone[1]):.1f} dB")


def case_two_cw(s):
    tones = [(7.0, 0.0613), (5.0, -0.1552)]
    e5 = Source(31, sigma=3.0, tones=tones)
    s.preset(E5A, 0, int(Z_ONE * math.cos(2 * math.pi * 0.05)),
             int(Z_ONE * math.sin(2 * math.pi * 0.05)))
    s.preset(E5A, 1, int(Z_ONE * math.cos(2 * math.pi * -0.14)),
             int(Z_ONE * math.sin(2 * math.pi * -0.14)))
    s.set(E5A, notch_en=(1, 1), notch_mu=(13, 13), notch_r=(3, 3))
    s.samples(16384, e5a=e5)
    s.idle(200)
    s.check_status(E5A)
    for k in range(2):
        print(f"two_cw: notch {k} at {z_frequency(s.paths[E5A].notches[k].z):.5f} cycles/sample")


def case_pulses(s):
    e5 = Source(41, sigma=3.0, pulses=(700, 12, 20.0))
    s.set(E5A, blank_en=1, blank_threshold=16 * 20, blank_hold=6)
    s.samples(6000, e5a=e5)
    s.idle(200)
    s.check_status(E5A)
    print(f"pulses: {s.paths[E5A].blanked} samples blanked")


def case_dc(s):
    e5 = Source(51, sigma=3.0, dc=(3.0, -2.0))
    l1 = Source(52, sigma=3.0, dc=(-4.0, 1.5))
    s.set(E5A, dc_shift=7)
    s.set(L1, dc_shift=6, requant_shift=1)
    s.samples(6000, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(E5A)
    s.check_status(L1)
    print("dc: estimates", s.paths[E5A].dc_readback(), s.paths[L1].dc_readback())


def case_agc_step(s):
    l1 = Source(61, sigma=2.0, steps=[(3000, 5.0)])
    s.set(L1, agc_en=1, agc_window=2, agc_bin=4, agc_shift=4, agc_target=40, agc_preset=0x60)
    for _ in range(24):
        s.samples(512, l1=l1)
    s.idle(200)
    s.check_status(L1)
    s.check_gains(L1)
    print("agc_step: gain words", s.gain_history[L1])


def case_sideband(s):
    """Two RF paths, E5L 12 dB stronger than E5U, with DC offsets of +2 and -2 at their ADCs;
    each gain word closes its own path's loop and settles on that path's level."""
    s.sideband_mode()
    lower = FrontEnd(Source(71, sigma=2.4), dc=2.0 + 2.0j)
    upper = FrontEnd(Source(72, sigma=0.6), dc=-2.0 - 2.0j)
    agc = dict(agc_window=1, agc_bin=3, agc_shift=2, agc_target=64)
    s.set(E5A, dc_shift=6, **agc)
    s.set(E5B, dc_shift=6, **agc)
    s.set(E5A, agc_en=1)
    s.set(E5B, agc_en=1)
    s.closed_loop(24576, lower, upper)
    s.idle(200)
    s.check_status(E5A)
    s.check_status(E5B)
    s.check_gains(E5A)
    s.check_gains(E5B)
    # the window noise moves each word by a few steps, so the settled word is the mean
    # over the last 20 changes
    gains = [float(np.mean(s.gain_history[p][-20:])) for p in (E5A, E5B)]
    dc = [[(v - (1 << 16) if v & 0x8000 else v) / 2048 for v in s.paths[p].dc_readback()]
          for p in (E5A, E5B)]
    apart = (gains[1] - gains[0]) * 0.25
    print(f"sideband: gain words settle at {gains[0]:.1f} and {gains[1]:.1f}, {apart:.2f} dB "
          f"apart for paths 12 dB apart; DC read back {dc}")
    if abs(apart - 12.0) > 1.5:
        sys.exit("sideband: the gain words did not settle on their own paths' levels")


def case_mode_change(s):
    """Conditioning state of the E5 paths starts afresh at each mode change, and the E5U gain
    word is held at 0x80 in full-band mode."""
    full = Source(121, sigma=3.0, tones=[(6.0, -0.08)], dc=(1.5, -1.0))
    lower = Source(122, sigma=3.0, dc=(-2.0, 0.0))
    upper = Source(123, sigma=2.0, tones=[(5.0, 0.12)])
    s.set(E5A, dc_shift=6, notch_en=(1, 0), notch_mu=(13, 0), notch_r=(3, 0), blank_en=1,
          blank_threshold=16 * 14, blank_hold=2)
    s.set(E5B, dc_shift=5, notch_en=(1, 0), notch_mu=(13, 0), notch_r=(3, 0), agc_preset=0x40)
    s.samples(3000, e5a=full)
    s.idle(100)
    s.sideband_mode()
    s.samples(4000, e5a=lower, e5b=upper)
    s.idle(100)
    s.check_status(E5B)
    s.full_band_mode()
    s.samples(3000, e5a=full)
    s.idle(200)
    s.check_status(E5A)
    s.check_gains(E5B)


def case_fe_reset(s):
    l1 = Source(81, sigma=3.0, tones=[(6.0, 0.09)], dc=(1.0, 0.0))
    e5 = Source(82, sigma=3.0, pulses=(500, 8, 20.0), dc=(0.0, 2.0))
    s.set(L1, dc_shift=6, notch_en=(1, 0), notch_mu=(12, 0), notch_r=(3, 0), agc_en=1,
          agc_window=1, agc_bin=3, agc_shift=3, agc_target=50)
    s.set(E5A, dc_shift=7, blank_en=1, blank_threshold=16 * 18, blank_hold=4)
    s.samples(3000, l1=l1, e5a=e5)
    s.fe_reset(40, l1=l1, e5a=e5)
    s.samples(3200, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(L1)
    s.check_status(E5A)


def case_regs(s):
    # reset values, then every setting register through its strobes
    for path in range(3):
        base = BLOCK * path
        for offset, value in registers(Settings()).items():
            s.read(base + offset, value)
        s.read(base + 0x14, Z_ONE)
        s.read(base + 0x18, Z_ONE)
    s.write(0x104, 0xFFFFFFFF, 0x5)
    s.read(0x104, 0x00FF00FF)
    s.write(0x104, 0x00000000, 0x1)
    s.read(0x104, 0x00FF0000)
    s.write(0x104, 0, 0xF)
    s.write(0x00C, 0xFFFFFFFF)
    s.read(0x00C, 0x00FF0F7F)
    s.write(0x00C, 0x00800000)
    # status registers refuse writes, unmapped offsets answer errors
    s.write(0x020, 1, error=1)
    s.write(0x304, 1, error=1)
    s.read(0x01C, 0, error=1)
    s.read(0x244, 0, error=1)
    s.read(0x308, 0, error=1)
    s.read(0x400, 0, error=1)
    s.read(0xFFC, 0, error=1)
    s.write(0x3FC, 1, error=1)
    # a setting reaches the front end, and the front end's state the status copy, within
    # the crossing bound
    for path, value in ((L1, 0x33), (E5A, 0x5A)):
        s.settings[path].agc_preset = value
        s.script.append(f"L {BLOCK * path + 0x0C:x} {registers(s.settings[path])[0x0C]:x} {path}")
        s.paths[path].settle(s.settings[path])
        s.note_gain(path)

    # status hold freezes the copy and its count
    s.write(STATUS_HOLD, 1)
    s.read(STATUS_HOLD, 1)
    s.script.append("R 304 0 0 0")
    l1 = Source(91, sigma=3.0)
    s.set(L1, blank_en=1, blank_threshold=0, blank_hold=0)
    s.samples(800, l1=l1)
    s.idle(100)
    s.read(0x034, 0)
    s.write(STATUS_HOLD, 0)
    s.idle(100)
    s.read(0x034, s.paths[L1].blanked)
    # a core reset returns the registers to reset, and the front end passes samples again
    s.set(L1, blank_en=0)
    s.set(E5A, dc_shift=5, notch_en=(1, 0), notch_mu=(10, 0))
    s.script.append("K 20 0")
    s.script.append("C")
    s.idle(SETTLE)
    s.read(0x100, 0)
    s.read(0x300, 0)
    s.settings = [Settings(), Settings(), Settings()]
    for path in range(3):
        s.paths[path].settle(s.settings[path])
    e5 = Source(92, sigma=4.0)
    s.samples(2000, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(E5A)


def case_resets(s):
    l1 = Source(101, sigma=3.0, tones=[(6.0, 0.07)], dc=(1.0, 0.0))
    e5 = Source(102, sigma=3.0, dc=(0.0, 2.0))
    s.set(L1, dc_shift=6, notch_en=(1, 0), notch_mu=(12, 0), notch_r=(3, 0))
    s.set(E5A, dc_shift=7, agc_en=1, agc_window=1, agc_bin=3, agc_shift=3, agc_target=50)
    s.samples(2000, l1=l1, e5a=e5)

    # core reset in mid-traffic, then a write in its first cycle; the first word may or may
    # not carry the write, so it sets a stage that keeps no state
    s.core_reset(40, 300, l1=l1, e5a=e5)
    s.write(0x000, 1 << 10)
    s.settings[L1].requant_shift = 1
    s.script.append("C")
    s.idle(SETTLE)
    for path in range(3):
        s.paths[path].settle(s.settings[path])
        s.note_gain(path)
    s.read(0x000, 1 << 10)
    s.read(0x100, 0)
    s.samples(2000, l1=l1, e5a=e5)

    # front-end reset in mid-traffic with a write while it is low; the front end takes the
    # write with the resent settings
    s.fe_reset(30, l1=l1, e5a=e5, write=(E5A, {"dc_shift": 4}))
    s.read(0x100, 4)
    s.samples(2400, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(L1)
    s.check_status(E5A)


def case_limits(s):
    l1 = Source(111, sigma=6.0, tones=[(14.0, 0.031)])
    e5 = Source(112, sigma=4.0)
    # a pole close to the unit circle saturates the filter state, and the requantizer clamps
    s.set(L1, notch_en=(1, 0), notch_mu=(10, 0), notch_r=(7, 0), requant_shift=3)
    # the gain words run into both ends
    s.set(L1, agc_en=1, agc_window=0, agc_bin=0, agc_shift=0, agc_target=0xFFFF)
    s.set(E5A, agc_en=1, agc_window=0, agc_bin=0, agc_shift=0, agc_target=0)
    s.samples(2000, l1=l1, e5a=e5)
    # freeze the zero, then load a preset into the running filter
    s.set(L1, notch_freeze=(1, 0))
    s.samples(1000, l1=l1, e5a=e5)
    s.set(L1, notch_freeze=(0, 0))
    s.preset(L1, 0, 0x3000, -0x1000)
    s.samples(1000, l1=l1, e5a=e5)
    s.idle(200)
    s.check_status(L1)
    s.check_status(E5A)
    s.check_gains(L1)
    s.check_gains(E5A)


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    scenario = Scenario()
    CASES[args.case](scenario)
    scenario.finish(FilePath(args.out))


if __name__ == "__main__":
    main()

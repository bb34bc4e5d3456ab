"""Bit-exact model of the intake conditioning chain, one path at a time.

Written from the specification's "Conditioning chain", "Adaptive notch filter" and "AGC"
parts of the intake section. A path holds its own state; `Path.run` conditions a run of
samples with the settings in force and returns the codes that reach the packer.
"""

from dataclasses import dataclass, field

import numpy as np

SAT_MIN = -32768
SAT_MAX = 32767
Z_ONE = 0x4000


def sat(value):
    return min(max(value, SAT_MIN), SAT_MAX)


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass
class Settings:
    """The registers of one path, with the field names of the specification."""

    dc_shift: int = 0
    blank_en: int = 0
    notch_en: tuple = (0, 0)
    notch_freeze: tuple = (0, 0)
    agc_en: int = 0
    requant_shift: int = 0
    blank_threshold: int = 0
    blank_hold: int = 0
    notch_mu: tuple = (0, 0)
    notch_r: tuple = (0, 0)
    agc_window: int = 0
    agc_bin: int = 0
    agc_shift: int = 0
    agc_preset: int = 0x80
    agc_target: int = 0
    preset: tuple = ((Z_ONE, 0), (Z_ONE, 0))

    def registers(self):
        """Register offsets and values of the path block, as the host writes them."""
        ctrl = (self.dc_shift & 15) | (self.blank_en & 1) << 4
        ctrl |= (self.notch_en[0] & 1) << 5 | (self.notch_freeze[0] & 1) << 6
        ctrl |= (self.notch_en[1] & 1) << 7 | (self.notch_freeze[1] & 1) << 8
        ctrl |= (self.agc_en & 1) << 9 | (self.requant_shift & 3) << 10
        blank = (self.blank_threshold & 0xFFF) | (self.blank_hold & 0xFF) << 16
        notch = (self.notch_mu[0] & 31) | (self.notch_r[0] & 7) << 5
        notch |= (self.notch_mu[1] & 31) << 8 | (self.notch_r[1] & 7) << 13
        agc = (self.agc_window & 15) | (self.agc_bin & 7) << 4 | (self.agc_shift & 15) << 8
        agc |= (self.agc_preset & 0xFF) << 16
        presets = [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in self.preset]
        return [(0x04, blank), (0x08, notch), (0x0C, agc), (0x10, self.agc_target & 0xFFFF),
                (0x14, presets[0]), (0x18, presets[1]), (0x00, ctrl)]


@dataclass
class Notch:
    z: list = field(default_factory=lambda: [Z_ONE, 0])
    s: list = field(default_factory=lambda: [0, 0])
    s2: list = field(default_factory=lambda: [0, 0])
    y1: list = field(default_factory=lambda: [0, 0])

    def step(self, u, enabled, frozen, mu, r_field, preset):
        if not enabled:
            self.z = list(preset)
            self.s = [0, 0]
            self.s2 = [0, 0]
            self.y1 = [0, 0]
            return u
        r = r_field + 1
        z_re, z_im = self.z
        s_re, s_im = self.s
        product = (z_re * s_re - z_im * s_im, z_re * s_im + z_im * s_re)
        p = [sat(rnd(part, 14)) for part in product]
        q = [sat(rnd(part, 14 + r)) for part in product]
        y = [sat(u[0] - q[0]), sat(u[1] - q[1])]
        y1_re, y1_im = self.y1
        s2_re, s2_im = self.s2
        gradient = (y1_re * s2_re + y1_im * s2_im, y1_im * s2_re - y1_re * s2_im)
        if not frozen:
            self.z = [sat(self.z[0] + rnd(gradient[0], mu)), sat(self.z[1] + rnd(gradient[1], mu))]
        self.s2 = list(self.s)
        self.s = [sat(u[0] + p[0] - q[0]), sat(u[1] + p[1] - q[1])]
        self.y1 = y
        return y


@dataclass
class Path:
    """State of one conditioning path from its reset."""

    dc: list = field(default_factory=lambda: [0, 0])
    hold: int = 0
    blanked: int = 0
    phase: int = 0
    notches: list = field(default_factory=lambda: [Notch(), Notch()])
    bins: list = field(default_factory=lambda: [0] * 8)
    high: int = 0
    count: int = 0
    windows: int = 0
    readback: list = field(default_factory=lambda: [0] * 8)
    gain: int = 0x80
    gains: list = field(default_factory=list)

    def settle(self, settings):
        """State after cycles with no sample while every stage was off and the registers other
        than CTRL already held `settings`, as when CTRL is written last: each notch holds its
        preset and the gain word the AGC preset."""
        for index, notch in enumerate(self.notches):
            notch.z = list(settings.preset[index])
        self.gain = settings.agc_preset

    def load_preset(self, settings, index):
        """A preset write reaching the front end: loads z once if the filter is enabled."""
        if settings.notch_en[index]:
            self.notches[index].z = list(settings.preset[index])

    def _agc(self, codes, settings):
        window = 1 << (6 + min(settings.agc_window, 8))
        for code in codes:
            index = code if code >= 0 else -1 - code
            self.bins[index] += 1
            self.high += int(index >= settings.agc_bin)
        self.count += 1
        if self.count >= window:
            self.readback = list(self.bins)
            self.windows = (self.windows + 1) & 0xFF
            if settings.agc_en:
                error = self.high - settings.agc_target
                self.gain = min(max(self.gain - rnd(error, settings.agc_shift), 0), 255)
                self.gains.append(self.gain)
            self.bins = [0] * 8
            self.high = 0
            self.count = 0

    def sample(self, code_i, code_q, settings):
        if not settings.agc_en:
            self.gain = settings.agc_preset
        self._agc((code_i, code_q), settings)

        # DC removal
        levels = (2 * code_i + 1, 2 * code_q + 1)
        work = []
        for part in range(2):
            if settings.dc_shift == 0:
                self.dc[part] = 0
                work.append(16 * levels[part])
            else:
                work.append(16 * levels[part] - rnd(self.dc[part], 22))
                self.dc[part] += (levels[part] * (1 << 26) - self.dc[part]) >> settings.dc_shift

        # pulse blanker
        marked = False
        if settings.blank_en:
            exceed = abs(work[0]) + abs(work[1]) > settings.blank_threshold
            if exceed or self.hold != 0:
                work = [0, 0]
                marked = True
                self.blanked = (self.blanked + 1) & 0xFFFFFFFF
            self.hold = settings.blank_hold if exceed else max(self.hold - 1, 0)
        else:
            self.hold = 0

        # notch filters
        for index, notch in enumerate(self.notches):
            work = notch.step(work, settings.notch_en[index], settings.notch_freeze[index],
                              settings.notch_mu[index], settings.notch_r[index],
                              settings.preset[index])

        # requantizer
        if marked:
            codes = (0, -1) if self.phase == 0 else (-1, 0)
            self.phase ^= 1
            return codes
        shift = 5 - settings.requant_shift
        return tuple(min(max(part >> shift, -8), 7) for part in work)

    def run(self, codes_i, codes_q, settings):
        out_i = np.empty(len(codes_i), dtype=np.int64)
        out_q = np.empty(len(codes_q), dtype=np.int64)
        for index, (code_i, code_q) in enumerate(zip(codes_i.tolist(), codes_q.tolist())):
            out_i[index], out_q[index] = self.sample(code_i, code_q, settings)
        return out_i, out_q

    def dc_readback(self):
        return [signed16(sat(rnd(value, 15))) for value in self.dc]

    def frequency(self, index, rate):
        """Interferer frequency that the host reads from notch `index`."""
        z_re, z_im = self.notches[index].z
        return rate * np.arctan2(z_im, z_re) / (2 * np.pi)

"""Independent bit-exact check of one intake conditioning path, from the interface
specification's conditioning chain, notch filter and AGC rules."""

from dataclasses import dataclass, field

Z_ONE = 0x4000


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, width=16):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


@dataclass
class Settings:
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
        """(offset, value) of each setting register of a path block."""
        ctrl = self.dc_shift | self.blank_en << 4 | self.notch_en[0] << 5
        ctrl |= self.notch_freeze[0] << 6 | self.notch_en[1] << 7 | self.notch_freeze[1] << 8
        ctrl |= self.agc_en << 9 | self.requant_shift << 10
        blank = self.blank_threshold | self.blank_hold << 16
        notch = self.notch_mu[0] | self.notch_r[0] << 5 | self.notch_mu[1] << 8
        notch |= self.notch_r[1] << 13
        agc = self.agc_window | self.agc_bin << 4 | self.agc_shift << 8 | self.agc_preset << 16
        return {0x00: ctrl, 0x04: blank, 0x08: notch, 0x0C: agc, 0x10: self.agc_target}


class Notch:
    def __init__(self):
        self.z = [Z_ONE, 0]
        self.s = [0, 0]
        self.s2 = [0, 0]
        self.y1 = [0, 0]

    def step(self, u, settings, k):
        if not settings.notch_en[k]:
            self.z = list(settings.preset[k])
            self.s, self.s2, self.y1 = [0, 0], [0, 0], [0, 0]
            return u
        zr, zi = self.z
        sr, si = self.s
        product = (zr * sr - zi * si, zr * si + zi * sr)
        shift = 14 + settings.notch_r[k] + 1
        p = [sat(rnd(x, 14)) for x in product]
        q = [sat(rnd(x, shift)) for x in product]
        y = [sat(u[0] - q[0]), sat(u[1] - q[1])]
        (yr, yi), (ar, ai) = self.y1, self.s2
        gradient = (yr * ar + yi * ai, yi * ar - yr * ai)
        if not settings.notch_freeze[k]:
            self.z = [sat(self.z[j] + rnd(gradient[j], settings.notch_mu[k])) for j in range(2)]
        self.s2 = self.s
        self.s = [sat(u[j] + p[j] - q[j]) for j in range(2)]
        self.y1 = y
        return y


@dataclass
class Path:
    mean: list = field(default_factory=lambda: [0, 0])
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

    def load_preset(self, settings, k):
        if settings.notch_en[k]:
            self.notches[k].z = list(settings.preset[k])

    def clear(self):
        """E5 mode change: state back to reset, counts and gain kept."""
        self.mean, self.hold, self.phase = [0, 0], 0, 0
        self.notches = [Notch(), Notch()]
        self.bins, self.high, self.count = [0] * 8, 0, 0

    def settle(self, settings):
        """Settings that act every cycle, applied once the path has seen them."""
        if not settings.agc_en:
            self.gain = settings.agc_preset
        if settings.dc_shift == 0:
            self.mean = [0, 0]
        for k in range(2):
            if not settings.notch_en[k]:
                self.notches[k].step([0, 0], settings, k)

    def agc(self, codes, settings):
        length = 1 << (6 + min(settings.agc_window, 8))
        for code in codes:
            index = code if code >= 0 else -1 - code
            self.bins[index] += 1
            self.high += index >= settings.agc_bin
        self.count += 1
        if self.count >= length:
            self.readback = list(self.bins)
            self.windows = (self.windows + 1) & 0xFF
            if settings.agc_en:
                step = rnd(self.high - settings.agc_target, settings.agc_shift)
                self.gain = min(max(self.gain - step, 0), 255)
            self.bins, self.high, self.count = [0] * 8, 0, 0

    def sample(self, code_i, code_q, settings):
        self.settle(settings)
        self.agc((code_i, code_q), settings)
        work = []
        for j, code in enumerate((code_i, code_q)):
            level = 2 * code + 1
            if settings.dc_shift == 0:
                work.append(16 * level)
            else:
                work.append(16 * level - rnd(self.mean[j], 22))
                self.mean[j] += ((level << 26) - self.mean[j]) >> settings.dc_shift
        marked = False
        if settings.blank_en:
            exceed = abs(work[0]) + abs(work[1]) > settings.blank_threshold
            if exceed or self.hold:
                work = [0, 0]
                marked = True
                self.blanked = (self.blanked + 1) & 0xFFFFFFFF
            self.hold = settings.blank_hold if exceed else max(self.hold - 1, 0)
        else:
            self.hold = 0
        for k in range(2):
            work = self.notches[k].step(work, settings, k)
        if marked:
            codes = (0, -1) if self.phase == 0 else (-1, 0)
            self.phase ^= 1
            return codes
        drop = 5 - settings.requant_shift
        return tuple(min(max(x >> drop, -8), 7) for x in work)

    def dc_readback(self):
        return [sat(rnd(m, 15)) & 0xFFFF for m in self.mean]

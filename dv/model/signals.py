"""Test signals: codes, modulations, Doppler, noise and the front end's 4-bit quantization."""

from dataclasses import dataclass

import numpy as np

from .codes import STANDARD_LENGTHS, CodeSlot, bits_to_signs, lfsr_bits, random_code, team_lfsr_slot

F_L1 = 1575.42e6
F_E5 = 1191.795e6
F_CHIP_L1 = 1.023e6
F_CHIP_E5 = 10.23e6
F_SUBCARRIER_E5 = 15.345e6
FS_FULL = 81.84e6
FS_HALF = 40.92e6
ALTBOC_RATIO = F_SUBCARRIER_E5 / F_CHIP_E5
BLOCK_SAMPLES = 1 << 15

__all__ = [
    "STANDARD_LENGTHS", "CodeSlot", "random_code", "lfsr_bits", "team_lfsr_slot",
    "Component", "Lobe", "Signal", "Stream", "bpsk_signal", "boc_signal", "altboc_signal",
    "l1_stream", "e5_stream", "e5l_stream", "e5u_stream", "generate", "quantize", "levels",
]


@dataclass
class Component:
    """One spreading code on one quadrature of a lobe."""

    code: np.ndarray
    secondary: np.ndarray = None
    data: np.ndarray = None
    epochs_per_symbol: int = 1
    quadrature: bool = False
    amplitude: float = 1.0
    sym_per_chip: int = 1
    cosine: bool = False

    def chips(self, chip_phase):
        length = len(self.code)
        whole = np.floor(chip_phase)
        index = whole.astype(np.int64)
        value = self.code[index % length].astype(np.float64)
        epoch = np.floor_divide(index, length)
        if self.secondary is not None:
            value *= self.secondary[epoch % len(self.secondary)]
        if self.data is not None:
            value *= self.data[np.floor_divide(epoch, self.epochs_per_symbol) % len(self.data)]
        if self.sym_per_chip > 1:
            symbol = (chip_phase - whole) * self.sym_per_chip + (0.5 if self.cosine else 0.0)
            value *= 1.0 - 2.0 * (np.floor(symbol).astype(np.int64) & 1)
        return value * (1j if self.quadrature else 1.0) * self.amplitude


@dataclass
class Lobe:
    """Components sharing one spectral position: side -1 lower, +1 upper, 0 centred."""

    side: int
    components: list
    phase: float = 0.0


@dataclass
class Signal:
    """A satellite signal with its delay and Doppler, amplitudes normalized to unit power."""

    lobes: list
    chip_rate: float
    carrier: float
    subcarrier_ratio: float = 0.0
    doppler: float = 0.0
    doppler_rate: float = 0.0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    cn0_dbhz: float = 45.0

    def power(self):
        return sum(abs(c.amplitude) ** 2 for lobe in self.lobes for c in lobe.components)

    def chip_phase(self, t):
        carrier_offset = self.doppler * t + 0.5 * self.doppler_rate * t * t
        return self.code_phase + self.chip_rate * t + self.chip_rate / self.carrier * carrier_offset

    def carrier_cycles(self, t):
        return self.carrier_phase + self.doppler * t + 0.5 * self.doppler_rate * t * t


@dataclass
class Stream:
    """One sampled signal in a ring: its rate, IF and the lobes its RF path passes."""

    name: str
    rate: float
    intermediate: float = 0.0
    centre_offset: float = 0.0
    sides: tuple = (-1, 0, 1)
    path_phase: float = 0.0
    sigma_levels: float = 5.0
    seed: int = 1
    noise: bool = True

    def offset_frequency(self):
        """Frequency that the stream adds to the signal, the lane's IF offset."""
        return self.intermediate - self.centre_offset


def bpsk_signal(code_bits, secondary_bits=None, data_bits=None, chip_rate=F_CHIP_L1, carrier=F_L1,
                **kwargs):
    component = Component(code=bits_to_signs(code_bits),
                          secondary=None if secondary_bits is None else bits_to_signs(secondary_bits),
                          data=None if data_bits is None else bits_to_signs(data_bits))
    return Signal(lobes=[Lobe(0, [component])], chip_rate=chip_rate, carrier=carrier, **kwargs)


def boc_signal(code_bits, sym_per_chip, cosine=False, secondary_bits=None, chip_rate=F_CHIP_L1,
               carrier=F_L1, **kwargs):
    component = Component(code=bits_to_signs(code_bits), sym_per_chip=sym_per_chip, cosine=cosine,
                          secondary=None if secondary_bits is None else bits_to_signs(secondary_bits))
    return Signal(lobes=[Lobe(0, [component])], chip_rate=chip_rate, carrier=carrier,
                  subcarrier_ratio=sym_per_chip / 2.0, **kwargs)


def altboc_signal(codes, secondaries=None, data=None, epochs_per_symbol=(20, 4), **kwargs):
    """AltBOC(15,10) by its two-lobe approximation, E5a below and E5b above the centre.

    `codes` holds the E5a data, E5a pilot, E5b data and E5b pilot primary code bits. Each
    lobe carries its data code in phase and its pilot code in quadrature, at equal power.
    """
    secondaries = secondaries or (None, None, None, None)
    data = data or (None, None)
    amplitude = 0.5
    lobes = []
    for lobe_index, side in enumerate((-1, 1)):
        data_code, pilot_code = codes[2 * lobe_index], codes[2 * lobe_index + 1]
        data_sec, pilot_sec = secondaries[2 * lobe_index], secondaries[2 * lobe_index + 1]
        symbols = data[lobe_index]
        lobes.append(Lobe(side, [
            Component(code=bits_to_signs(data_code), amplitude=amplitude,
                      secondary=None if data_sec is None else bits_to_signs(data_sec),
                      data=None if symbols is None else bits_to_signs(symbols),
                      epochs_per_symbol=epochs_per_symbol[lobe_index]),
            Component(code=bits_to_signs(pilot_code), amplitude=amplitude, quadrature=True,
                      secondary=None if pilot_sec is None else bits_to_signs(pilot_sec)),
        ]))
    return Signal(lobes=lobes, chip_rate=F_CHIP_E5, carrier=F_E5, subcarrier_ratio=ALTBOC_RATIO,
                  **kwargs)


def l1_stream(intermediate=4.092e6, **kwargs):
    return Stream("L1", FS_HALF, intermediate, **kwargs)


def e5_stream(intermediate=0.0, **kwargs):
    return Stream("E5", FS_FULL, intermediate, **kwargs)


def e5l_stream(intermediate=0.0, **kwargs):
    return Stream("E5L", FS_HALF, intermediate, centre_offset=-F_SUBCARRIER_E5, sides=(-1,),
                  **kwargs)


def e5u_stream(intermediate=0.0, **kwargs):
    return Stream("E5U", FS_HALF, intermediate, centre_offset=F_SUBCARRIER_E5, sides=(1,), **kwargs)


def clean(stream, signals, start, count):
    """Noise-free complex samples of `signals` in `stream`, noise sigma 1 per component."""
    n = np.arange(start, start + count, dtype=np.float64)
    t = n / stream.rate
    total = np.zeros(count, dtype=np.complex128)
    offset_cycles = np.mod(n * (stream.offset_frequency() / stream.rate), 1.0) + stream.path_phase
    for signal in signals:
        amplitude = np.sqrt(10.0 ** (signal.cn0_dbhz / 10.0) * 2.0 / stream.rate / signal.power())
        chip_phase = signal.chip_phase(t)
        carrier = signal.carrier_cycles(t) + offset_cycles
        for lobe in signal.lobes:
            if lobe.side not in stream.sides:
                continue
            baseband = np.zeros(count, dtype=np.complex128)
            for component in lobe.components:
                baseband += component.chips(chip_phase)
            cycles = carrier + lobe.phase + lobe.side * signal.subcarrier_ratio * chip_phase
            total += amplitude * baseband * np.exp(2j * np.pi * np.mod(cycles, 1.0))
    return total


def noise(stream, start, count):
    """Unit-variance complex noise, the same for a sample however the stream is cut."""
    out = np.empty(count, dtype=np.complex128)
    first_block = start // BLOCK_SAMPLES
    last_block = (start + count - 1) // BLOCK_SAMPLES
    position = 0
    for block in range(first_block, last_block + 1):
        generator = np.random.Generator(np.random.PCG64([stream.seed, block]))
        values = generator.standard_normal((2, BLOCK_SAMPLES))
        lo = max(start, block * BLOCK_SAMPLES) - block * BLOCK_SAMPLES
        hi = min(start + count, (block + 1) * BLOCK_SAMPLES) - block * BLOCK_SAMPLES
        out[position:position + hi - lo] = values[0, lo:hi] + 1j * values[1, lo:hi]
        position += hi - lo
    return out


def quantize(values, sigma_levels):
    """4-bit codes c of the front end for input of unit noise sigma, level 2c+1."""
    scaled = values * sigma_levels
    code_i = np.clip(np.floor(scaled.real / 2.0), -8, 7).astype(np.int64)
    code_q = np.clip(np.floor(scaled.imag / 2.0), -8, 7).astype(np.int64)
    return code_i, code_q


def levels(code):
    return 2 * np.asarray(code, dtype=np.int64) + 1


def generate(stream, signals, start, count):
    """Quantized sample codes (I, Q) of stream samples start..start+count-1."""
    values = clean(stream, signals, start, count)
    if stream.noise:
        values = values + noise(stream, start, count)
    return quantize(values, stream.sigma_levels)


def random_bits(count, seed):
    generator = np.random.Generator(np.random.PCG64(0xDA7A + seed))
    return generator.integers(0, 2, size=count, dtype=np.int8)


def rate_word(frequency, rate, bits=32):
    return int(round(frequency / rate * (1 << bits))) & ((1 << bits) - 1)


def true_state(signal, stream, sample, code_len, int_len=1, sec_lens=(0, 0, 0, 0)):
    """Lane NCO words that match a signal exactly at a stream sample."""
    t = sample / stream.rate
    chip_phase = signal.chip_phase(t)
    epochs = int(np.floor(chip_phase / code_len))
    within = chip_phase - epochs * code_len
    code_phase = int(np.floor(within * (1 << 32)))
    carrier = signal.carrier_cycles(t)
    carrier_word = int(np.floor(carrier * (1 << 32))) & ((1 << 64) - 1)
    doppler = signal.doppler + signal.doppler_rate * t
    code_rate = signal.chip_rate * (1.0 + doppler / signal.carrier)
    return {
        "carr_phase": carrier_word & 0xFFFFFFFF,
        "carr_cycles": carrier_word >> 32,
        "code_idx": code_phase >> 32,
        "code_frac": code_phase & 0xFFFFFFFF,
        "epoch": epochs % int_len,
        "sec_idx": [epochs % length if length else 0 for length in sec_lens],
        "carr_rate": rate_word(doppler, stream.rate),
        "code_rate": rate_word(code_rate, stream.rate),
        "if_rate": rate_word(stream.offset_frequency(), stream.rate, 48),
    }

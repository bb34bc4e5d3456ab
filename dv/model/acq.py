"""Acquisition engine: snapshot scenarios and a double-precision reference search."""

from dataclasses import dataclass, field

import numpy as np

from . import signals
from .codes import bits_to_signs, random_code

FFT_POINTS = 8192


@dataclass
class Scenario:
    """A snapshot stream with planted signals and the truth of each search."""

    name: str
    stream: signals.Stream
    signals: list
    samples: int
    decimation: int
    mix: float
    chip_rate: float
    code_len: int
    searches: list = field(default_factory=list)

    def rate(self):
        return self.stream.rate / self.decimation

    def period(self):
        """Code period in snapshot samples, a whole number for every scenario."""
        value = self.code_len * self.rate() / self.chip_rate
        if abs(value - round(value)) > 1e-9:
            raise ValueError("%s: %.3f samples a period" % (self.name, value))
        return int(round(value))

    def codes(self):
        return signals.generate(self.stream, self.signals, 0, self.samples)


@dataclass
class Truth:
    """One planted signal: its code, secondary code, lag and Doppler at the snapshot."""

    code_bits: np.ndarray
    lag: float
    doppler: float
    secondary_bits: np.ndarray = None
    epoch: int = 0


def _planted(code_len, seed, lag_chips, doppler, chip_rate, carrier, cn0, secondary=None,
             epoch=0):
    """A BPSK signal whose code phase at snapshot sample 0 puts its correlation peak at
    `lag_chips` chips of delay; `epoch` is the secondary chip in force there."""
    bits = random_code(code_len, seed)
    sec_bits = None if secondary is None else random_code(secondary, seed + 500)
    # the replica's chip 0 meets the signal `lag_chips` into the snapshot
    phase = (-lag_chips) % code_len + epoch * code_len
    if lag_chips % code_len:
        phase -= code_len
    signal = signals.bpsk_signal(bits, secondary_bits=sec_bits, chip_rate=chip_rate,
                                 carrier=carrier, doppler=doppler, code_phase=phase,
                                 cn0_dbhz=cn0)
    truth = Truth(bits, lag_chips, doppler, sec_bits, epoch)
    return signal, truth


def scenario_l1():
    """A 1,023-chip L1 BPSK code at a known code phase and Doppler."""
    stream = signals.l1_stream(seed=401, intermediate=4.092e6)
    signal, truth = _planted(1023, 41, 311.4, 2250.0, signals.F_CHIP_L1, signals.F_L1, 50.0)
    return Scenario("l1", stream, [signal], 8184 * 5 * 3, 5, 4.092e6, signals.F_CHIP_L1, 1023,
                    [truth])


def scenario_ca_edges():
    """Three C/A-length codes with true lags near zero, half and one period."""
    stream = signals.l1_stream(seed=402, intermediate=0.0)
    planted = [_planted(1023, 42 + k, lag, doppler, signals.F_CHIP_L1, signals.F_L1, 50.0)
               for k, (lag, doppler) in enumerate(((0.3, -1250.0), (511.6, 750.0),
                                                   (1022.8, 3000.0)))]
    return Scenario("ca_edges", stream, [p[0] for p in planted], 8184 * 5 * 3, 5, 0.0,
                    signals.F_CHIP_L1, 1023, [p[1] for p in planted])


def scenario_e5(sideband=False, lags=(4090.3, 8187.6)):
    """A 10,230-chip E5 code, on the full band at 81.84 Msps or on the lower sideband path
    at 40.92 Msps, with true lags near the edges of search windows."""
    if sideband:
        stream = signals.e5l_stream(seed=404, intermediate=0.0)
        decimation = 2
    else:
        stream = signals.e5_stream(seed=403, intermediate=0.0)
        decimation = 4
    planted = [_planted(10230, 44 + k, lag, 1500.0 - 1000.0 * k, signals.F_CHIP_E5,
                        signals.F_E5, 50.0) for k, lag in enumerate(lags)]
    if sideband:
        # the sideband path passes only the lower lobe
        for signal, _ in planted:
            signal.lobes[0].side = -1
            signal.subcarrier_ratio = signals.ALTBOC_RATIO
    mix = stream.intermediate
    return Scenario("e5_sideband" if sideband else "e5", stream, [p[0] for p in planted],
                    20460 * decimation * 2, decimation, mix, signals.F_CHIP_E5, 10230,
                    [p[1] for p in planted])


def scenario_secondary():
    """A pilot with a secondary code whose epoch starts half a period into the snapshot."""
    stream = signals.l1_stream(seed=405, intermediate=0.0)
    signal, truth = _planted(1023, 46, 511.5, 500.0, signals.F_CHIP_L1, signals.F_L1, 47.0,
                             secondary=25, epoch=7)
    return Scenario("secondary", stream, [signal], 8184 * 5 * 4, 5, 0.0, signals.F_CHIP_L1,
                    1023, [truth])


SCENARIOS = {
    "l1": scenario_l1,
    "ca_edges": scenario_ca_edges,
    "e5": scenario_e5,
    "e5_sideband": lambda: scenario_e5(sideband=True),
    "secondary": scenario_secondary,
}


# double-precision reference

def decimate(scenario, codes_i, codes_q):
    """Levels mixed down by the scenario's mix frequency and summed over each decimation."""
    level = signals.levels(codes_i) + 1j * signals.levels(codes_q)
    n = np.arange(len(level))
    mixed = level * np.exp(-2j * np.pi * scenario.mix / scenario.stream.rate * n)
    count = len(mixed) // scenario.decimation
    return mixed[:count * scenario.decimation].reshape(count, scenario.decimation).sum(axis=1)


def replica(code_bits, period, code_len):
    """Code signs at snapshot samples 0..period-1, chip floor(n * L / period)."""
    n = np.arange(period)
    return bits_to_signs(code_bits)[(n * code_len) // period].astype(np.float64)


def linear_correlation(samples, code, lags):
    """sum over n of samples[lag + n] * code[n] for every lag from 0 to `lags - 1`."""
    size = 1 << int(np.ceil(np.log2(lags + 2 * len(code))))
    spectrum = np.fft.fft(samples[:lags + len(code) - 1], size) * np.conj(np.fft.fft(code, size))
    return np.fft.ifft(spectrum)[:lags]


def reference_search(samples, code, rate, dopplers, folds, signs_list, noncoherent=1):
    """Power per hypothesis, Doppler and lag of a search over the whole period.

    Block b of `noncoherent` blocks folds `folds` periods from period b * folds with the
    hypothesis's signs, from real samples only (the folded sequence reaches the last lag
    plus one period)."""
    period = len(code)
    n = np.arange(len(samples))
    powers = np.zeros((len(signs_list), len(dopplers), period))
    for d, doppler in enumerate(dopplers):
        mixed = samples * np.exp(-2j * np.pi * doppler / rate * n)
        span = (folds * noncoherent - 1) * period + period
        full = linear_correlation(mixed, code, span)
        for h, signs in enumerate(signs_list):
            for block in range(noncoherent):
                total = np.zeros(period, dtype=np.complex128)
                for k in range(folds):
                    first = (block * folds + k) * period
                    total += signs[k] * full[first:first + period]
                powers[h, d] += np.abs(total) ** 2
    return powers

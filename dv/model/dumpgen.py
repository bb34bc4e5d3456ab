"""Dump-level generator: lane sums with the expectation and variance of the split correlator.

Each lobe sum is that of an ordinary BPSK correlator, so that the two lobes
joined through the subcarrier rotation have the mean and noise of the split
sums in the BOC-by-BPSK split correlator paper, section III (equations 16 to
18).
"""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np

from .lane import COS_TABLE, SIN_TABLE, N_TAPS, TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_DP

SUM_MAX = (1 << 31) - 1
SUM_MIN = -(1 << 31)
CHUNK_SAMPLES = 1024
PILOT_TAPS = (TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL)

CHIP_RATE_E5 = 10.23e6
CARRIER_E5 = 1191.795e6
RATE_E5 = 81.84e6
CHIP_RATE_L1 = 1.023e6
CARRIER_L1 = 1575.42e6
RATE_L1 = 40.92e6


def quantizer_statistics(sigma_levels=5.0):
    """Gain and output power of the front end's 4-bit quantizer for unit-variance Gaussian input.

    A code c = clip(floor(x * sigma_levels / 2), -8, 7) has level 2c + 1. The gain is
    E[x * level] (the part of the level that follows a weak signal) and the power E[level^2].
    """
    gain = 0.0
    power = 0.0
    for code in range(-8, 8):
        low = -math.inf if code == -8 else 2.0 * code / sigma_levels
        high = math.inf if code == 7 else 2.0 * (code + 1) / sigma_levels
        level = 2 * code + 1
        density_low = 0.0 if math.isinf(low) else math.exp(-low * low / 2) / math.sqrt(2 * math.pi)
        density_high = 0.0 if math.isinf(high) else math.exp(-high * high / 2) / math.sqrt(2 * math.pi)
        probability = 0.5 * (math.erf(high / math.sqrt(2)) - math.erf(low / math.sqrt(2)))
        gain += level * (density_low - density_high)
        power += level * level * probability
    return gain, power


def wipeoff_statistics():
    """Signal gain and noise power per sample of the lane's 64-phase wipeoff table."""
    phase = 2.0 * np.pi * (np.arange(64) + 0.5) / 64.0
    projection = np.mean(COS_TABLE * np.cos(phase) + SIN_TABLE * np.sin(phase))
    gain = projection * np.sinc(1.0 / 64.0)
    power = np.mean(COS_TABLE ** 2 + SIN_TABLE ** 2)
    return float(gain), float(power)


def acf_bpsk(tau):
    """Normalized ACF of a random-code BPSK ranging code, rectangular chips."""
    return np.clip(1.0 - np.abs(tau), 0.0, None)


def acf_boc_sine(tau, half_periods):
    """Normalized ACF of a random-code sine-phased BOC with `half_periods` subcarrier half cycles a chip."""
    tau = np.abs(np.asarray(tau, dtype=float))
    grid = 4096
    t = (np.arange(grid) + 0.5) / grid
    chip = np.where(np.floor(t * half_periods) % 2 == 0, 1.0, -1.0)
    shifts = np.round(tau * grid).astype(int)
    out = np.zeros_like(tau)
    for index, shift in np.ndenumerate(shifts):
        if shift < grid:
            out[index] = np.dot(chip[: grid - shift], chip[shift:]) / grid
    return out


@dataclass
class SignalSpec:
    """One tracked signal as the dump generator sees it.

    kind is "split" (two BPSK lobes at minus and plus the subcarrier, AltBOC in
    the two-lobe approximation), "bpsk" (one lobe) or "direct" (one lobe
    correlated with a sine-phased BOC replica). Powers are fractions of the
    whole signal per lobe component: pilot in quadrature, data in phase.
    lobe_phase is the phase of lobe 0's signal less lobe 1's (half a cycle for
    sine-phased BOC) and path_phase an extra phase of lobe 0 alone, that of a
    separate RF path, both in cycles.
    """

    kind: str = "split"
    sample_rate: float = RATE_E5
    chip_rate: float = CHIP_RATE_E5
    carrier: float = CARRIER_E5
    ratio: float = 1.5
    pilot_power: float = 0.25
    data_power: float = 0.25
    lobe_phase: float = 0.0
    path_phase: float = 0.0
    sigma_levels: float = 5.0


class DumpGenerator:
    """Draws the six tap sums of each lobe for many trials at once."""

    def __init__(self, spec, offsets, seed):
        self.spec = spec
        self.offsets = np.asarray(offsets, dtype=float)
        self.rng = np.random.Generator(np.random.PCG64(seed))
        quant_gain, quant_power = quantizer_statistics(spec.sigma_levels)
        table_gain, table_power = wipeoff_statistics()
        self.amplitude_gain = quant_gain * table_gain
        self.noise_power = quant_power * table_power
        pilot = self.offsets[list(PILOT_TAPS)]
        self.pilot_acf = self.acf(pilot[:, None] - pilot[None, :])
        self.pilot_mix = np.linalg.cholesky(self.pilot_acf + 1e-12 * np.eye(len(PILOT_TAPS)))
        self.lobes = 2 if spec.kind == "split" else 1

    def acf(self, tau):
        if self.spec.kind == "direct":
            return acf_boc_sine(tau, round(2 * self.spec.ratio))
        return acf_bpsk(tau)

    def samples(self, ms):
        return int(round(self.spec.sample_rate * ms * 1e-3))

    def component_amplitude(self, cn0_dbhz, power):
        """Mean sum per sample of one component, in units of the lane's sums."""
        noise_density = 2.0 / self.spec.sample_rate
        carrier_power = 10.0 ** (np.asarray(cn0_dbhz, dtype=float) / 10.0) * noise_density
        return np.sqrt(carrier_power * power) * self.amplitude_gain

    def means(self, code_error, phase, freq_error, cn0_dbhz, ms, data_bits=None):
        """Complex mean sums, shape (trials, lobes, taps).

        code_error is the true minus the replica prompt code phase in chips at
        mid-integration, phase the true minus replica carrier phase in cycles
        at mid-integration, freq_error in cycles per integration.
        """
        code_error = np.asarray(code_error, dtype=float)
        trials = code_error.shape[0]
        count = self.samples(ms)
        attenuation = np.sinc(np.asarray(freq_error, dtype=float))
        pilot_amp = self.component_amplitude(cn0_dbhz, self.spec.pilot_power) * count
        data_amp = self.component_amplitude(cn0_dbhz, self.spec.data_power) * count
        if data_bits is None:
            data_bits = np.ones(trials)
        out = np.zeros((trials, 2, N_TAPS), dtype=complex)
        for lobe in range(self.lobes):
            if self.spec.kind == "split":
                sign = -1.0 if lobe == 0 else 1.0
                lobe_turn = sign * (self.spec.ratio * code_error - 0.5 * self.spec.lobe_phase)
                if lobe == 0:
                    lobe_turn = lobe_turn + self.spec.path_phase
            else:
                lobe_turn = 0.0
            rotation = attenuation * np.exp(2j * np.pi * (phase + lobe_turn))
            for tap in PILOT_TAPS:
                shape = self.acf(code_error - self.offsets[tap])
                out[:, lobe, tap] = 1j * pilot_amp * shape * rotation
            shape = self.acf(code_error - self.offsets[TAP_DP])
            out[:, lobe, TAP_DP] = data_amp * data_bits * shape * rotation
        return out

    def noise(self, trials, ms):
        """Complex noise sums, shape (trials, lobes, taps), pilot taps correlated by the code ACF."""
        sigma = math.sqrt(self.samples(ms) * self.noise_power)
        out = np.zeros((trials, 2, N_TAPS), dtype=complex)
        for lobe in range(self.lobes):
            white = self.rng.standard_normal((2, trials, len(PILOT_TAPS)))
            mixed = white @ self.pilot_mix.T
            out[:, lobe, list(PILOT_TAPS)] = sigma * (mixed[0] + 1j * mixed[1])
            data = self.rng.standard_normal((2, trials))
            out[:, lobe, TAP_DP] = sigma * (data[0] + 1j * data[1])
        return out

    def sigma(self, ms):
        return math.sqrt(self.samples(ms) * self.noise_power)

    def sums(self, code_error, phase, freq_error, cn0_dbhz, ms, data_bits=None):
        """Integer sums (trials, lobes, taps, I/Q) as the lane delivers them, saturated to 32 bits."""
        total = self.means(code_error, phase, freq_error, cn0_dbhz, ms, data_bits)
        total = total + self.noise(total.shape[0], ms)
        values = np.stack((np.round(total.real), np.round(total.imag)), axis=-1)
        return np.clip(values, SUM_MIN, SUM_MAX).astype(np.int64)


def split_sums(lobes, ratio, subcarrier_offset, lobe_phase=0.0):
    """Split sums of the paper's equation 14 from complex lobe sums (..., 2 lobes, taps).

    Each lobe is turned by the subcarrier angle of `subcarrier_offset` chips (the
    subcarrier replica less the code replica, spacing included) so that the two
    lobes add coherently when the subcarrier error is zero.
    """
    turn = 2.0 * np.pi * (ratio * subcarrier_offset - 0.5 * lobe_phase)
    lower = lobes[..., 0, :] * np.exp(1j * turn)[..., None]
    upper = lobes[..., 1, :] * np.exp(-1j * turn)[..., None]
    return 0.5 * (lower + upper)


RATE_UNIT = float(1 << 32)


@dataclass
class Truth:
    """True signal of every trial: code and carrier error against the replica, Doppler."""

    code_error: np.ndarray
    phase_error: np.ndarray
    doppler: np.ndarray
    doppler_rate: np.ndarray


class Trials:
    """Closed-loop trials of one signal, advanced one integration at a time.

    The replica runs on the NCO words of the last update. An update answering
    the dump of a boundary takes effect at the first sample of the next chunk,
    so the replica keeps its old rates for the rest of the boundary's chunk.
    """

    def __init__(self, generator, truth, carr_rate, code_rate, ms, cn0_dbhz, seed, start_sample=None):
        self.generator = generator
        self.spec = generator.spec
        self.truth = truth
        self.count = len(truth.code_error)
        self.ms = ms
        self.samples = generator.samples(ms)
        self.cn0 = np.broadcast_to(np.asarray(cn0_dbhz, dtype=float), (self.count,)).copy()
        self.carr_rate = np.asarray(carr_rate, dtype=np.int64).copy()
        self.code_rate = np.asarray(code_rate, dtype=np.int64).copy()
        self.sc_offset = np.zeros(self.count, dtype=np.int64)
        rng = np.random.Generator(np.random.PCG64(seed))
        if start_sample is None:
            start_sample = rng.integers(0, 1 << 20, self.count) + (1 << 24)
        self.boundary = np.asarray(start_sample, dtype=np.int64)
        self.old_carr_rate = self.carr_rate.copy()
        self.old_code_rate = self.code_rate.copy()
        self.time = 0.0

    def apply(self, carr_rate, code_rate, sc_offset):
        """Take the NCO words of the update answering the last dump."""
        self.carr_rate = np.asarray(carr_rate, dtype=np.int64)
        self.code_rate = np.asarray(code_rate, dtype=np.int64)
        self.sc_offset = np.asarray(sc_offset, dtype=np.int64)

    def fine_error(self):
        """True code phase less the fine delay estimate (code phase plus sc_offset), chips."""
        return self.truth.code_error - self.sc_offset / RATE_UNIT

    def _true_rates(self, elapsed):
        doppler = self.truth.doppler + self.truth.doppler_rate * elapsed
        code = self.spec.chip_rate * (1.0 + doppler / self.spec.carrier) / self.spec.sample_rate
        carrier = doppler / self.spec.sample_rate
        return code, carrier

    def step(self, data_bits=None):
        """Sums of the next integration, shape (trials, lobes, taps, 2); the boundary moves past it."""
        count = self.samples
        held = CHUNK_SAMPLES - (self.boundary % CHUNK_SAMPLES)
        held = np.minimum(held, count)
        true_code, true_carrier = self._true_rates(self.time + 0.5 * self.ms * 1e-3)
        old_code = self.old_code_rate / RATE_UNIT
        new_code = self.code_rate / RATE_UNIT
        old_carrier = self.old_carr_rate / RATE_UNIT
        new_carrier = self.carr_rate / RATE_UNIT

        def advance(true_rate, old_rate, new_rate, length):
            early = np.minimum(held, length)
            return true_rate * length - (old_rate * early + new_rate * (length - early))

        half = count // 2
        code_mid = self.truth.code_error + advance(true_code, old_code, new_code, half)
        phase_mid = self.truth.phase_error + advance(true_carrier, old_carrier, new_carrier, half)
        freq_error = (true_carrier - new_carrier) * count
        sums = self.generator.sums(code_mid, phase_mid, freq_error, self.cn0, self.ms, data_bits)

        self.truth.code_error = self.truth.code_error + advance(true_code, old_code, new_code, count)
        self.truth.phase_error = self.truth.phase_error + advance(true_carrier, old_carrier, new_carrier, count)
        self.truth.phase_error -= np.round(self.truth.phase_error)
        self.boundary = self.boundary + count
        self.time += self.ms * 1e-3
        self.old_code_rate = self.code_rate.copy()
        self.old_carr_rate = self.carr_rate.copy()
        return sums


# s-curves of section III and IV of the split correlator paper

def nelp(early, late):
    return np.abs(early) ** 2 - np.abs(late) ** 2


def nelp_variance(mean_early, mean_late, sigma2, correlation):
    """Exact variance of |E|^2 - |L|^2 for complex Gaussian sums with per-component variance sigma2."""
    cross = np.real(mean_early * np.conj(mean_late))
    return (8.0 * sigma2 ** 2 * (1.0 - correlation ** 2)
            + 4.0 * sigma2 * (np.abs(mean_early) ** 2 + np.abs(mean_late) ** 2 - 2.0 * correlation * cross))


def scurve_table(cn0_dbhz=27.0, ms=1, spacing=0.1, realizations=1000, seed=1, step=0.05, span=0.5):
    """Monte Carlo and analytic s-curves of the split, direct and code-only NELP discriminators.

    Returns rows (error, name, simulated, analytic, standard error), all divided by
    the squared split prompt amplitude at zero error.
    """
    errors = np.round(np.arange(-span, span + step / 2, step), 6)
    rows = []
    ratio = 1.5
    offsets = np.zeros(N_TAPS)
    offsets[TAP_E], offsets[TAP_L] = spacing, -spacing
    offsets[TAP_VE], offsets[TAP_VL] = 2 * spacing, -2 * spacing

    split = DumpGenerator(SignalSpec(kind="split", pilot_power=0.5, data_power=0.0), offsets, seed)
    direct = DumpGenerator(SignalSpec(kind="direct", pilot_power=1.0, data_power=0.0), offsets, seed + 1)
    count = split.samples(ms)
    amplitude = split.component_amplitude(cn0_dbhz, 0.5) * count
    scale = amplitude ** 2

    sigma2_lobe = split.sigma(ms) ** 2
    sigma2_split = sigma2_lobe / 2.0
    direct_amplitude = direct.component_amplitude(cn0_dbhz, 1.0) * count
    sigma2_direct = direct.sigma(ms) ** 2
    omega = 2.0 * np.pi * ratio

    for error in errors:
        code_error = np.full(realizations, error)
        phase = split.rng.uniform(0.0, 1.0, realizations)
        lobes = split.sums(code_error, phase, 0.0, cn0_dbhz, ms)
        complex_lobes = lobes[..., 0] + 1j * lobes[..., 1]

        # split: subcarrier replica on the code replica, spacing on both
        early = split_sums(complex_lobes[..., TAP_E][..., None], ratio, np.full(realizations, spacing))[..., 0]
        late = split_sums(complex_lobes[..., TAP_L][..., None], ratio, np.full(realizations, -spacing))[..., 0]
        simulated = np.mean(nelp(early, late))
        mean_e = amplitude * acf_bpsk(error - spacing) * np.cos(omega * (error - spacing))
        mean_l = amplitude * acf_bpsk(error + spacing) * np.cos(omega * (error + spacing))
        analytic = mean_e ** 2 - mean_l ** 2
        correlation = acf_bpsk(2 * spacing) * np.cos(2 * omega * spacing)
        variance = nelp_variance(mean_e, mean_l, sigma2_split, correlation)
        rows.append((error, "split", simulated / scale, analytic / scale, math.sqrt(variance / realizations) / scale))

        # code only: lobes combined in power, subcarrier held
        power_early = np.sum(np.abs(complex_lobes[..., TAP_E]) ** 2, axis=1)
        power_late = np.sum(np.abs(complex_lobes[..., TAP_L]) ** 2, axis=1)
        simulated = np.mean(power_early - power_late)
        lobe_amp = amplitude
        analytic = 2 * lobe_amp ** 2 * (acf_bpsk(error - spacing) ** 2 - acf_bpsk(error + spacing) ** 2)
        lobe_mean_e = lobe_amp * acf_bpsk(error - spacing)
        lobe_mean_l = lobe_amp * acf_bpsk(error + spacing)
        variance = 2 * nelp_variance(lobe_mean_e, lobe_mean_l, sigma2_lobe, acf_bpsk(2 * spacing))
        rows.append((error, "code_only", simulated / scale, analytic / scale, math.sqrt(variance / realizations) / scale))

        # direct: one correlator with a sine-phased BOC(15,10) replica
        phase = direct.rng.uniform(0.0, 1.0, realizations)
        sums = direct.sums(code_error, phase, 0.0, cn0_dbhz, ms)
        single = sums[:, 0, :, 0] + 1j * sums[:, 0, :, 1]
        simulated = np.mean(nelp(single[:, TAP_E], single[:, TAP_L]))
        mean_e = direct_amplitude * acf_boc_sine(error - spacing, 3)
        mean_l = direct_amplitude * acf_boc_sine(error + spacing, 3)
        analytic = mean_e ** 2 - mean_l ** 2
        variance = nelp_variance(mean_e, mean_l, sigma2_direct, acf_boc_sine(2 * spacing, 3))
        rows.append((error, "direct", simulated / scale, analytic / scale, math.sqrt(variance / realizations) / scale))
    return rows


def scurve_variance_check(cn0_dbhz=27.0, ms=1, spacing=0.1, realizations=20000, seed=5):
    """Simulated and analytic variance of the split NELP output at zero error (equation 22)."""
    ratio = 1.5
    offsets = np.zeros(N_TAPS)
    offsets[TAP_E], offsets[TAP_L] = spacing, -spacing
    split = DumpGenerator(SignalSpec(kind="split", pilot_power=0.5, data_power=0.0), offsets, seed)
    phase = split.rng.uniform(0.0, 1.0, realizations)
    lobes = split.sums(np.zeros(realizations), phase, 0.0, cn0_dbhz, ms)
    complex_lobes = lobes[..., 0] + 1j * lobes[..., 1]
    early = split_sums(complex_lobes[..., TAP_E][..., None], ratio, np.full(realizations, spacing))[..., 0]
    late = split_sums(complex_lobes[..., TAP_L][..., None], ratio, np.full(realizations, -spacing))[..., 0]
    simulated = np.var(nelp(early, late))
    amplitude = split.component_amplitude(cn0_dbhz, 0.5) * split.samples(ms)
    omega = 2.0 * np.pi * ratio
    mean = amplitude * acf_bpsk(spacing) * np.cos(omega * spacing)
    correlation = acf_bpsk(2 * spacing) * np.cos(2 * omega * spacing)
    analytic = nelp_variance(mean, mean, split.sigma(ms) ** 2 / 2.0, correlation)
    return simulated, analytic


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cn0", type=float, default=27.0)
    parser.add_argument("--spacing", type=float, default=0.1, help="early and late offset, chips")
    parser.add_argument("--realizations", type=int, default=1000)
    parser.add_argument("--sigmas", type=float, default=4.0, help="tolerance in standard errors")
    arguments = parser.parse_args(argv)

    rows = scurve_table(arguments.cn0, 1, arguments.spacing, arguments.realizations)
    misses = 0
    print(f"s-curves at {arguments.cn0:.0f} dB-Hz, 1 ms, offset {arguments.spacing} chip, "
          f"{arguments.realizations} realizations, tolerance {arguments.sigmas:.0f} standard errors")
    print(f"{'error':>7} {'curve':>10} {'simulated':>10} {'analytic':>10} {'std err':>9}")
    for error, name, simulated, analytic, standard_error in rows:
        miss = abs(simulated - analytic) > arguments.sigmas * standard_error
        misses += miss
        print(f"{error:7.3f} {name:>10} {simulated:10.4f} {analytic:10.4f} {standard_error:9.4f}"
              + ("  MISS" if miss else ""))
    simulated, analytic = scurve_variance_check(arguments.cn0, 1, arguments.spacing)
    ratio = simulated / analytic
    print(f"split NELP variance at zero error: simulated/analytic {ratio:.3f}")
    if not 0.95 <= ratio <= 1.05:
        misses += 1
    print(f"{len(rows)} points, {misses} outside the tolerance")
    if misses:
        print("s-curve check missed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

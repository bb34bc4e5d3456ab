"""Acquisition engine: the bit-exact search, snapshot scenarios and a double-precision
reference search."""

from dataclasses import dataclass, field

import numpy as np

from . import signals
from .codes import bits_to_signs, random_code
from .lane import COS_TABLE, MASK32, SIN_TABLE

FFT_POINTS = 8192
FFT_STAGES = 13
WINDOW = 4096
SNAPSHOT_SAMPLES = 65536
MASK64 = (1 << 64) - 1
REPLICA_LEVEL = 16384
FLAG_DONE, FLAG_ABORTED, FLAG_LOST = 1, 2, 4
REC_ACQ = 4
ACQ_BEATS = 4

# register word addresses
REG_CTRL, REG_STATUS, REG_SNAP_CFG, REG_SNAP_FREQ, REG_CODE_CFG, REG_CODE_LEN = range(6)
REG_PERIOD, REG_CODE_RATE, REG_LFSR_INIT, REG_SHAPE, REG_HYP_LO, REG_HYP_HI = range(6, 12)
REG_BIN_FIRST, REG_BIN_STEP, REG_BIN_COUNT, REG_SCALE_FWD, REG_SCALE_INV = range(12, 17)
REG_CYCLES = 17
CTRL_START, CTRL_ABORT, CTRL_REUSE = 1, 2, 4
STATUS_BUSY, STATUS_SNAPSHOT, STATUS_SEARCH, STATUS_SNAP_VALID = 1, 2, 4, 8


@dataclass
class AcqCfg:
    stream: int = 0
    decim: int = 1
    shift: int = 0
    words: int = 1
    freq: int = 0
    slot: int = 0
    sym: int = 1
    ch: int = 0
    code_len: int = 1023
    period: int = 8184
    code_rate: int = 0
    lfsr_a: int = 0
    lfsr_b: int = 0
    folds: int = 1
    blocks: int = 1
    hyps: int = 1
    pattern: int = 0
    bin_first: int = 0
    bin_step: int = 0
    bins: int = 1
    mask_d: int = 0
    mask_c: int = 0
    mask_i: int = 0
    psh: int = 0

    def windows(self):
        return -(-self.period // WINDOW)

    def segments(self):
        return -(-(self.folds * self.period) // WINDOW)

    def needed_samples(self):
        """Snapshot samples that the search reads from real data."""
        return self.blocks * self.folds * self.period + self.windows() * WINDOW

    def registers(self):
        """Configuration register writes (word address, value), CTRL excluded."""
        return [
            (REG_SNAP_CFG, (self.stream & 3) | ((self.decim - 1) & 15) << 4
             | (self.shift & 15) << 8 | (self.words & 0xFFF) << 16),
            (REG_SNAP_FREQ, self.freq & MASK32),
            (REG_CODE_CFG, (self.slot & 63) | (self.sym & 15) << 8 | (self.ch & 127) << 16),
            (REG_CODE_LEN, self.code_len & 0x3FFF),
            (REG_PERIOD, self.period & 0xFFFF),
            (REG_CODE_RATE, self.code_rate & MASK32),
            (REG_LFSR_INIT, (self.lfsr_a & 0x3FFF) | (self.lfsr_b & 0x3FFF) << 16),
            (REG_SHAPE, (self.folds & 31) | (self.blocks & 31) << 8 | (self.hyps & 127) << 16),
            (REG_HYP_LO, self.pattern & MASK32),
            (REG_HYP_HI, (self.pattern >> 32) & MASK32),
            (REG_BIN_FIRST, self.bin_first & MASK32),
            (REG_BIN_STEP, self.bin_step & MASK32),
            (REG_BIN_COUNT, self.bins & 0xFF),
            (REG_SCALE_FWD, (self.mask_d & 0x1FFF) | (self.mask_c & 0x1FFF) << 16),
            (REG_SCALE_INV, (self.mask_i & 0x1FFF) | (self.psh & 31) << 16),
        ]


def start_refused(cfg, reuse=False, snap_valid=False, running=True, busy=False):
    """Whether a CTRL.START write is answered with an error and starts nothing."""
    if busy or cfg.folds == 0 or cfg.blocks == 0 or cfg.hyps == 0 or cfg.bins == 0:
        return True
    if cfg.hyps + cfg.folds > 65 or cfg.code_len < 511 or cfg.period < 512:
        return True
    if cfg.period <= cfg.code_len or cfg.sym == 0:
        return True
    return not snap_valid if reuse else not running


def sat(value, low, high):
    return np.clip(value, low, high)


def sat16(value):
    return np.clip(value, -32768, 32767)


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def bitrev13(value):
    value = np.asarray(value, dtype=np.int64)
    out = np.zeros_like(value)
    for bit in range(FFT_STAGES):
        out |= ((value >> bit) & 1) << (FFT_STAGES - 1 - bit)
    return out


BITREV = bitrev13(np.arange(FFT_POINTS))
QUARTER_WAVE = np.floor(32767.0 * np.cos(2.0 * np.pi * np.arange(2049) / FFT_POINTS)
                        + 0.5).astype(np.int64)
_e = np.arange(4096)
TWIDDLE_C = np.where(_e <= 2048, QUARTER_WAVE[np.minimum(_e, 2048)],
                     -QUARTER_WAVE[np.clip(4096 - _e, 0, 2048)])
TWIDDLE_S = np.where(_e <= 2048, QUARTER_WAVE[np.clip(2048 - _e, 0, 2048)],
                     QUARTER_WAVE[np.clip(_e - 2048, 0, 2048)])


# transform

def fft(real, imag, mask, inverse=False):
    """The engine's 8,192-point transform; returns (real, imag) in position order, position
    p holding bin bitrev13(p)."""
    xr = np.array(real, dtype=np.int64).reshape(1, FFT_POINTS)
    xi = np.array(imag, dtype=np.int64).reshape(1, FFT_POINTS)
    for stage in range(FFT_STAGES):
        span = WINDOW >> stage
        xr = xr.reshape(-1, 2, span)
        xi = xi.reshape(-1, 2, span)
        sum_r = xr[:, 0] + xr[:, 1]
        sum_i = xi[:, 0] + xi[:, 1]
        dif_r = xr[:, 0] - xr[:, 1]
        dif_i = xi[:, 0] - xi[:, 1]
        if (mask >> stage) & 1:
            sum_r, sum_i = (sum_r + 1) >> 1, (sum_i + 1) >> 1
            dif_r, dif_i = (dif_r + 1) >> 1, (dif_i + 1) >> 1
        zr, zi = sat16(dif_r), sat16(dif_i)
        e = np.arange(span) << stage
        c, s = TWIDDLE_C[e], TWIDDLE_S[e]
        if inverse:
            tr, ti = zr * c - zi * s, zi * c + zr * s
        else:
            tr, ti = zr * c + zi * s, zi * c - zr * s
        tr, ti = sat16(rnd(tr, 15)), sat16(rnd(ti, 15))
        plain = e == 0
        tr = np.where(plain, zr, tr)
        ti = np.where(plain, zi, ti)
        xr = np.stack([sat16(sum_r), tr], axis=1)
        xi = np.stack([sat16(sum_i), ti], axis=1)
    return xr.reshape(FFT_POINTS), xi.reshape(FFT_POINTS)


# snapshot

def wipe(levels_i, levels_q, phase):
    index = (np.asarray(phase, dtype=np.int64) & MASK32) >> 26
    c, s = COS_TABLE[index], SIN_TABLE[index]
    return levels_i * c + levels_q * s, levels_q * c - levels_i * s


def snapshot(cfg, codes_i, codes_q):
    """Snapshot sample codes from the ring sample codes of the snapshot, stream sample s0
    first; returns (codes_i, codes_q) of 32 * WORDS samples."""
    count = 32 * cfg.words
    ring = count * cfg.decim
    codes_i = np.asarray(codes_i[:ring], dtype=np.int64)
    codes_q = np.asarray(codes_q[:ring], dtype=np.int64)
    if len(codes_i) < ring:
        raise ValueError("snapshot needs %d ring samples, %d given" % (ring, len(codes_i)))
    n = np.arange(ring, dtype=np.int64)
    mixed_i, mixed_q = wipe(2 * codes_i + 1, 2 * codes_q + 1, n * (cfg.freq & MASK32))
    sum_i = mixed_i.reshape(count, cfg.decim).sum(axis=1)
    sum_q = mixed_q.reshape(count, cfg.decim).sum(axis=1)
    return (np.clip(sum_i >> cfg.shift, -8, 7), np.clip(sum_q >> cfg.shift, -8, 7))


# search

def replica_signs(cfg, code_bits, hyp):
    """c_h(n) for 0 <= n < K*M."""
    n = np.arange(cfg.folds * cfg.period, dtype=np.int64)
    period_index = n // cfg.period
    within = n % cfg.period
    phase = within * (cfg.code_rate & MASK32)
    chips = (phase >> 32) % cfg.code_len
    frac = phase & MASK32
    value = bits_to_signs(np.asarray(code_bits)[chips])
    if cfg.sym != 1:
        symbol = ((frac >> 24) * cfg.sym) >> 8
        value = value * (1 - 2 * (symbol & 1))
    bits = np.array([(cfg.pattern >> (hyp + k)) & 1 for k in range(cfg.folds)])[period_index]
    return value * (1 - 2 * bits)


def bin_samples(cfg, snap_i, snap_q, bin_index, length):
    """x_b(i) for 0 <= i < length, zero past the snapshot."""
    rate = (cfg.bin_first + bin_index * cfg.bin_step) & MASK32
    count = min(length, len(snap_i))
    i = np.arange(count, dtype=np.int64)
    xr = np.zeros(length, dtype=np.int64)
    xi = np.zeros(length, dtype=np.int64)
    xr[:count], xi[:count] = wipe(2 * np.asarray(snap_i[:count], dtype=np.int64) + 1,
                                  2 * np.asarray(snap_q[:count], dtype=np.int64) + 1,
                                  (i * rate) & MASK32)
    return xr, xi


@dataclass
class SearchResult:
    powers: np.ndarray
    taus: np.ndarray
    bins: np.ndarray
    hyps: np.ndarray
    peaks: list
    power_sum: int
    cells: int


def correlate_window(cfg, xr, xi, replica_spectra, window, block):
    """Inverse output of one window and block: (real, imag) in position order."""
    acc_r = np.zeros(FFT_POINTS, dtype=np.int64)
    acc_i = np.zeros(FFT_POINTS, dtype=np.int64)
    for segment, (cr, ci) in enumerate(replica_spectra):
        first = block * cfg.folds * cfg.period + WINDOW * window + WINDOW * segment
        dr, di = fft(xr[first:first + FFT_POINTS], xi[first:first + FFT_POINTS], cfg.mask_d)
        pr = dr * cr + di * ci
        pi = di * cr - dr * ci
        pr, pi = sat16(rnd(pr, cfg.psh)), sat16(rnd(pi, cfg.psh))
        if segment == 0:
            acc_r, acc_i = pr, pi
        else:
            acc_r, acc_i = sat16(acc_r + pr), sat16(acc_i + pi)
    return fft(acc_r[BITREV], acc_i[BITREV], cfg.mask_i, inverse=True)


def keep_peaks(powers):
    """Indices of the four peaks among cells offered in this order, strongest first, the
    earlier of equal cells first, cells of power 0 never."""
    peaks = []
    for index, power in enumerate(powers):
        if power == 0 or (len(peaks) == 4 and power <= powers[peaks[-1]]):
            continue
        place = next((k for k, kept in enumerate(peaks) if powers[kept] < power), len(peaks))
        peaks.insert(place, index)
        del peaks[4:]
    return peaks


def search(cfg, snap_i, snap_q, code_bits):
    """Every offered cell in offer order, the peaks, power sum and cell count."""
    period_samples = cfg.folds * cfg.period
    segments = cfg.segments()
    windows = cfg.windows()
    length = (cfg.blocks * period_samples + WINDOW * (windows + segments) + FFT_POINTS)
    positions = np.arange(0, FFT_POINTS, 2)
    lags = BITREV[positions]
    powers, taus, bins, hyps = [], [], [], []
    for hyp in range(cfg.hyps):
        signs = replica_signs(cfg, code_bits, hyp)
        spectra = []
        for segment in range(segments):
            frame = np.zeros(FFT_POINTS, dtype=np.int64)
            part = signs[WINDOW * segment:WINDOW * (segment + 1)]
            frame[:len(part)] = REPLICA_LEVEL * part
            spectra.append(fft(frame, np.zeros(FFT_POINTS, dtype=np.int64), cfg.mask_c))
        for bin_index in range(cfg.bins):
            xr, xi = bin_samples(cfg, snap_i, snap_q, bin_index, length)
            for window in range(windows):
                energy = np.zeros(len(positions), dtype=np.int64)
                for block in range(cfg.blocks):
                    ar, ai = correlate_window(cfg, xr, xi, spectra, window, block)
                    energy = np.minimum(energy + ar[positions] ** 2 + ai[positions] ** 2,
                                        MASK32)
                tau = WINDOW * window + lags
                keep = tau < cfg.period
                powers.append(energy[keep])
                taus.append(tau[keep])
                bins.append(np.full(int(keep.sum()), bin_index))
                hyps.append(np.full(int(keep.sum()), hyp))
    powers = np.concatenate(powers)
    taus = np.concatenate(taus)
    bins = np.concatenate(bins)
    hyps = np.concatenate(hyps)
    peaks = [(int(powers[k]), int(taus[k]), int(bins[k]), int(hyps[k]))
             for k in keep_peaks(powers)]
    return SearchResult(powers, taus, bins, hyps, peaks, int(powers.sum()) & MASK64,
                        cfg.hyps * cfg.bins * cfg.period)


# record

def peak_field(peak):
    if peak is None:
        return 0
    power, tau, bin_index, hyp = peak
    return (power & MASK32) | (tau & 0xFFFF) << 32 | (bin_index & 0xFF) << 48 \
        | (hyp & 63) << 56 | 1 << 63


def record(cfg, s0, seq, result=None, flags=FLAG_DONE):
    """The four beats as one 512-bit value, beat 0 in the low bits, and the mask of the bits
    the specification defines (CYCLES, and the search results of an ended search, are not)."""
    header = REC_ACQ | (cfg.ch & 127) << 8 | ACQ_BEATS << 18 | (seq & 0xFFFF) << 22 \
        | (flags & 0xFF) << 56
    value = header | (s0 & ((1 << 42) - 1)) << 64 | (cfg.stream & 3) << 106
    mask = (1 << 128) - 1
    if flags == FLAG_DONE:
        peaks = list(result.peaks) + [None] * (4 - len(result.peaks))
        value |= (result.power_sum & MASK64) << 128 | (result.cells & MASK32) << 192
        value |= peak_field(peaks[0]) << 256 | peak_field(peaks[1]) << 320
        value |= peak_field(peaks[2]) << 384 | peak_field(peaks[3]) << 448
        mask |= ((1 << 96) - 1) << 128 | ((1 << 256) - 1) << 256
    return value, mask


def run(cfg, codes_i, codes_q, code_bits, s0, seq=0):
    """A whole search from the ring samples at s0: snapshot, result and record."""
    snap_i, snap_q = snapshot(cfg, codes_i, codes_q)
    result = search(cfg, snap_i, snap_q, code_bits)
    return (snap_i, snap_q), result, record(cfg, s0, seq, result)


@dataclass
class Truth:
    """One planted signal: its code, secondary code, lag in chips and Doppler at the
    snapshot's first sample, and the secondary chip of the epoch that starts at the lag."""

    code_bits: np.ndarray
    lag: float
    doppler: float
    secondary_bits: np.ndarray = None
    epoch: int = 0


@dataclass
class Scenario:
    """A stream with planted signals, and the search settings that find them."""

    name: str
    stream: signals.Stream
    stream_id: int
    signals: list
    truths: list
    decimation: int
    chip_rate: float
    code_len: int
    shift: int = None
    folds: int = 1
    blocks: int = 1
    hyps: int = 1
    pattern: int = 0
    bin_step: float = 500.0
    bins: int = 3
    mask_d: int = 0x1F
    mask_c: int = 0x1FFF
    mask_i: int = 0x1FFF
    psh: int = 5

    def rate(self):
        return self.stream.rate / self.decimation

    def period(self):
        """Code period in snapshot samples, a whole number for every scenario."""
        value = self.code_len * self.rate() / self.chip_rate
        if abs(value - round(value)) > 1e-9:
            raise ValueError("%s: %.3f samples a period" % (self.name, value))
        return int(round(value))

    def cfg(self, truth, ch=0, slot=0, first_bin=None):
        """Search settings for one planted signal, its Doppler in the middle bin unless
        `first_bin` is given in Hz."""
        period = self.period()
        if first_bin is None:
            first_bin = truth.doppler - self.bin_step * (self.bins // 2)
        shift = self.shift
        if shift is None:
            # snapshot codes of about 2.5 sigma from mixed ring samples of about 155 sigma
            shift = int(round(np.log2(62.0 * np.sqrt(self.decimation))))
        cfg = AcqCfg(stream=self.stream_id, decim=self.decimation, shift=shift,
                     freq=signals.rate_word(self.stream.intermediate, self.stream.rate),
                     slot=slot, ch=ch, code_len=self.code_len, period=period,
                     code_rate=(self.code_len << 32) // period, folds=self.folds,
                     blocks=self.blocks, hyps=self.hyps, pattern=self.pattern,
                     bin_first=signals.rate_word(first_bin, self.rate()),
                     bin_step=signals.rate_word(self.bin_step, self.rate()), bins=self.bins,
                     mask_d=self.mask_d, mask_c=self.mask_c, mask_i=self.mask_i, psh=self.psh)
        cfg.words = -(-cfg.needed_samples() // 32)
        return cfg

    def ring_samples(self, truth):
        return 32 * self.cfg(truth).words * self.decimation

    def codes(self, start=0, count=None):
        count = count or max(self.ring_samples(truth) for truth in self.truths)
        return signals.generate(self.stream, self.signals, start, count)

    def expected_tau(self, truth):
        """Snapshot sample where the planted epoch starts, less the half-sample delay of
        summing over the decimation, modulo the period."""
        period = self.period()
        delay = (self.decimation - 1) / 2.0 / self.decimation
        return (truth.lag * period / self.code_len + delay) % period


def planted(code_len, seed, lag_chips, doppler, chip_rate, carrier, cn0, secondary=None,
            epoch=0, start=0.0, rate=1.0, bits=None):
    """A BPSK signal whose epoch `epoch` starts `lag_chips` chips after stream time
    `start / rate`, so that its correlation peaks at that lag in a snapshot from there. The
    code is a random one of the seed unless `bits` are given."""
    bits = random_code(code_len, seed) if bits is None else np.asarray(bits, dtype=np.int8)
    sec_bits = None if secondary is None else random_code(secondary, seed + 500)
    phase = epoch * code_len - lag_chips - start / rate * chip_rate * (1.0 + doppler / carrier)
    signal = signals.bpsk_signal(bits, secondary_bits=sec_bits, chip_rate=chip_rate,
                                 carrier=carrier, doppler=doppler, code_phase=phase,
                                 cn0_dbhz=cn0)
    return signal, Truth(bits, lag_chips, doppler, sec_bits, epoch)


def _scenario(name, stream, stream_id, items, decimation, chip_rate, code_len, **settings):
    return Scenario(name, stream, stream_id, [item[0] for item in items],
                    [item[1] for item in items], decimation, chip_rate, code_len, **settings)


def scenario_l1(start=0):
    """A 1,023-chip L1 BPSK code at a known code phase and Doppler, on a 4.092 MHz IF."""
    stream = signals.l1_stream(seed=401, intermediate=4.092e6)
    item = planted(1023, 41, 311.4, 2250.0, signals.F_CHIP_L1, signals.F_L1, 50.0, epoch=3,
                   start=start, rate=stream.rate)
    return _scenario("l1", stream, 0, [item], 5, signals.F_CHIP_L1, 1023)


def scenario_ca_edges(start=0):
    """Three C/A-length codes with true lags near zero, half and one period."""
    stream = signals.l1_stream(seed=402, intermediate=0.0)
    items = [planted(1023, 42 + k, lag, doppler, signals.F_CHIP_L1, signals.F_L1, 50.0,
                     epoch=2, start=start, rate=stream.rate)
             for k, (lag, doppler) in enumerate(((0.3, -1250.0), (511.6, 750.0),
                                                 (1022.8, 3000.0)))]
    return _scenario("ca_edges", stream, 0, items, 5, signals.F_CHIP_L1, 1023)


def scenario_e5(sideband=False, start=0, decimation=None, upper=False, codes=None):
    """Three 10,230-chip E5 codes with true lags at window edges (4,096 and 12,288 samples)
    and near one period, on the full band at 81.84 Msps or on a sideband path at 40.92 Msps
    (the lower one unless `upper`), both decimated to 20.46 Msps unless `decimation` is
    given. `codes` replaces the random codes."""
    codes = codes or (None, None, None)
    if sideband and upper:
        stream = signals.e5u_stream(seed=406, intermediate=0.0)
        stream_id = 3
    elif sideband:
        stream = signals.e5l_stream(seed=404, intermediate=0.0)
        stream_id = 2
    else:
        stream = signals.e5_stream(seed=403, intermediate=0.0)
        stream_id = 1
    decimation = decimation or (2 if sideband else 4)
    per_chip = stream.rate / decimation / signals.F_CHIP_E5
    items = [planted(10230, 44 + k, tau / per_chip, 1500.0 - 1000.0 * k, signals.F_CHIP_E5,
                     signals.F_E5, 50.0, epoch=1, start=start, rate=stream.rate,
                     bits=codes[k])
             for k, tau in enumerate((4095.6, 12287.8, 10230 * per_chip - 0.6))]
    if sideband:
        # the sideband path passes its own lobe, which sits at its centre
        for signal in items:
            signal[0].lobes[0].side = 1 if upper else -1
            signal[0].subcarrier_ratio = signals.ALTBOC_RATIO
    name = "e5" if not sideband else "e5_upper" if upper else "e5_sideband"
    return _scenario(name, stream, stream_id, items, decimation, signals.F_CHIP_E5, 10230,
                     bins=2)


def scenario_secondary(start=0):
    """A pilot with a secondary code whose epoch starts half a period into the snapshot,
    folded over two periods under both relative signs (Z bits 0, 1 and 1, so hypothesis 0
    is +- and hypothesis 1 is ++)."""
    stream = signals.l1_stream(seed=405, intermediate=0.0)
    item = planted(1023, 46, 511.5, 500.0, signals.F_CHIP_L1, signals.F_L1, 47.0, secondary=25,
                   epoch=7, start=start, rate=stream.rate)
    return _scenario("secondary", stream, 0, [item], 5, signals.F_CHIP_L1, 1023, folds=2,
                     hyps=2, pattern=0b110)


SCENARIOS = {
    "l1": scenario_l1,
    "ca_edges": scenario_ca_edges,
    "e5": scenario_e5,
    "e5_sideband": lambda start=0: scenario_e5(sideband=True, start=start),
    "e5_upper": lambda start=0: scenario_e5(sideband=True, upper=True, start=start),
    "secondary": scenario_secondary,
}


# double-precision reference

def decimate(scenario, codes_i, codes_q):
    """Levels mixed down by the stream's IF and summed over each decimation."""
    level = signals.levels(codes_i) + 1j * signals.levels(codes_q)
    n = np.arange(len(level))
    mixed = level * np.exp(-2j * np.pi * scenario.stream.intermediate / scenario.stream.rate * n)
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

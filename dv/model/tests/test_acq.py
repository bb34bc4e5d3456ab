import unittest

import numpy as np

from dv.model import acq
from dv.model.codes import bits_to_signs
from dv.model.lane import COS_TABLE, SIN_TABLE


def circular_distance(a, b, period):
    distance = abs(a - b) % period
    return min(distance, period - distance)


def natural(real, imag):
    """Transform output by bin, from position order."""
    out = np.zeros(acq.FFT_POINTS, dtype=np.complex128)
    out[acq.BITREV] = np.asarray(real) + 1j * np.asarray(imag)
    return out


class Transform(unittest.TestCase):
    def test_tables(self):
        e = np.arange(1, 4096)
        np.testing.assert_allclose(acq.TWIDDLE_C[e], 32767 * np.cos(2 * np.pi * e / 8192), atol=0.5)
        np.testing.assert_allclose(acq.TWIDDLE_S[e], 32767 * np.sin(2 * np.pi * e / 8192), atol=0.5)
        self.assertEqual((acq.TWIDDLE_C[2048], acq.TWIDDLE_S[2048]), (0, 32767))
        self.assertEqual(list(acq.bitrev13([0, 1, 2, 4095, 4096, 8191])),
                         [0, 4096, 2048, 8190, 1, 8191])

    def test_one_scaled_stage_by_hand(self):
        # stage 0 gives (3 - 2 + 1) >> 1 = 1 and (3 + 2 + 1) >> 1 = 3, which later stages copy
        # unrotated to every position of their half
        real = np.zeros(8192, dtype=np.int64)
        real[0], real[4096] = 3, -2
        out_r, out_i = acq.fft(real, np.zeros(8192, dtype=np.int64), 1)
        np.testing.assert_array_equal(out_r[:4096], 1)
        np.testing.assert_array_equal(out_r[4096:], 3)
        np.testing.assert_array_equal(out_i, 0)

    def test_saturation(self):
        out_r, out_i = acq.fft(np.full(8192, 32767), np.full(8192, -32768), 0)
        self.assertEqual((out_r[0], out_i[0]), (32767, -32768))
        np.testing.assert_array_equal(out_r[1:], 0)

    def test_impulses_match_numpy(self):
        for position in (0, 1, 4095, 4097, 5001, 8191):
            real = np.zeros(8192, dtype=np.int64)
            imag = np.zeros(8192, dtype=np.int64)
            real[position], imag[position] = 3000, -2000
            for inverse in (False, True):
                got = natural(*acq.fft(real, imag, 0, inverse))
                want = (np.fft.ifft(real + 1j * imag) * 8192 if inverse
                        else np.fft.fft(real + 1j * imag))
                self.assertLess(np.abs(got - want).max(), 5.0)

    def test_scaled_random_within_bound(self):
        # every stage scaled: within 12 LSB of numpy over full-scale input, 6 LSB at 2000
        rng = np.random.default_rng(11)
        for amplitude, bound in ((23000, 12.0), (2000, 6.0)):
            for inverse in (False, True):
                real = rng.integers(-amplitude, amplitude + 1, 8192)
                imag = rng.integers(-amplitude, amplitude + 1, 8192)
                got = natural(*acq.fft(real, imag, 0x1FFF, inverse))
                want = (np.fft.ifft(real + 1j * imag) if inverse
                        else np.fft.fft(real + 1j * imag) / 8192)
                self.assertLess(np.abs(got - want).max(), bound)

    def test_replica_spectrum(self):
        rng = np.random.default_rng(12)
        frame = np.zeros(8192, dtype=np.int64)
        frame[:4096] = acq.REPLICA_LEVEL * (1 - 2 * rng.integers(0, 2, 4096))
        got = natural(*acq.fft(frame, np.zeros(8192, dtype=np.int64), 0x1FFF))
        want = np.fft.fft(frame) / 8192
        self.assertLess(np.abs(got - want).max(), 6.0)
        self.assertLessEqual(np.abs(got).max(), 8192 * np.sqrt(2))


class Snapshot(unittest.TestCase):
    def test_mix_decimate_requantize_by_hand(self):
        cfg = acq.AcqCfg(decim=2, shift=5, words=1, freq=3 << 26)
        codes_i = np.array([3, -4] + [0] * 62)
        codes_q = np.array([-4, 7] + [0] * 62)
        snap_i, snap_q = acq.snapshot(cfg, codes_i, codes_q)
        # sample 0 at table index 0, sample 1 at index 3
        c0, s0, c1, s1 = COS_TABLE[0], SIN_TABLE[0], COS_TABLE[3], SIN_TABLE[3]
        sum_i = 7 * c0 + (-7) * s0 + (-7) * c1 + 15 * s1
        sum_q = (-7) * c0 - 7 * s0 + 15 * c1 - (-7) * s1
        self.assertEqual((snap_i[0], snap_q[0]),
                         (max(-8, min(7, sum_i >> 5)), max(-8, min(7, sum_q >> 5))))
        self.assertEqual((int(sum_i), int(sum_q)), (150, 274))
        self.assertEqual((snap_i[0], snap_q[0]), (4, 7))
        self.assertEqual(len(snap_i), 32)

    def test_bin_phase_counts_from_sample_zero(self):
        cfg = acq.AcqCfg(bin_first=1 << 26, bin_step=1 << 27)
        xr, xi = acq.bin_samples(cfg, np.zeros(4, dtype=np.int64), np.zeros(4, dtype=np.int64),
                                 1, 6)
        index = (np.arange(4) * 3) % 64
        np.testing.assert_array_equal(xr[:4], COS_TABLE[index] + SIN_TABLE[index])
        np.testing.assert_array_equal(xi[:4], COS_TABLE[index] - SIN_TABLE[index])
        np.testing.assert_array_equal(xr[4:], 0)


class StartChecks(unittest.TestCase):
    def test_refusals(self):
        good = acq.AcqCfg(code_len=1023, period=1024, folds=16, hyps=49, bins=1)
        self.assertFalse(acq.start_refused(good))
        changes = [dict(folds=0), dict(blocks=0), dict(hyps=0), dict(bins=0), dict(hyps=50),
                   dict(code_len=510, period=600), dict(period=511, code_len=511),
                   dict(period=1023), dict(period=1000), dict(sym=0)]
        for change in changes:
            cfg = acq.AcqCfg(**{**good.__dict__, **change})
            self.assertTrue(acq.start_refused(cfg), change)
        self.assertTrue(acq.start_refused(good, running=False))
        self.assertFalse(acq.start_refused(good, reuse=True, snap_valid=True, running=False))
        self.assertTrue(acq.start_refused(good, reuse=True, snap_valid=False))
        self.assertTrue(acq.start_refused(good, busy=True))


class Replica(unittest.TestCase):
    def test_chips_subcarrier_and_hypothesis(self):
        bits = np.array([0, 1, 1, 0, 1], dtype=np.int8)
        cfg = acq.AcqCfg(code_len=5, period=10, code_rate=(5 << 32) // 10, folds=2,
                         pattern=0b0110)
        chips = [1, 1, -1, -1, -1, -1, 1, 1, -1, -1]
        np.testing.assert_array_equal(acq.replica_signs(cfg, bits, 0),
                                      chips + [-c for c in chips])
        np.testing.assert_array_equal(acq.replica_signs(cfg, bits, 1),
                                      [-c for c in chips] * 2)
        cfg.sym = 2
        # two samples a chip at fractions 0 and one half: symbols 0 and 1, and z(2) is -1
        np.testing.assert_array_equal(acq.replica_signs(cfg, bits, 2)[:4], [-1, 1, 1, -1])


class Peaks(unittest.TestCase):
    def test_order_ties_and_zero(self):
        powers = np.array([0, 5, 7, 5, 9, 7, 0, 5, 1])
        self.assertEqual(acq.keep_peaks(powers), [4, 2, 5, 1])
        self.assertEqual(acq.keep_peaks(np.array([0, 0, 3])), [2])

    def test_record_fields(self):
        cfg = acq.AcqCfg(stream=2, ch=77, hyps=2, bins=3, period=4092)
        result = acq.SearchResult(None, None, None, None, [(1000, 4091, 2, 1), (999, 3, 0, 0)],
                                  (1 << 40) + 5, 2 * 3 * 4092)
        value, mask = acq.record(cfg, (1 << 41) + 96, 0x1234, result)
        beats = [(value >> (128 * k)) & ((1 << 128) - 1) for k in range(4)]
        self.assertEqual(beats[0] & 0xFFFFFFFFFFFFFFFF,
                         4 | 77 << 8 | 4 << 18 | 0x1234 << 22 | 1 << 56)
        self.assertEqual(beats[0] >> 64, (1 << 41) + 96 | 2 << 42)
        self.assertEqual(beats[1] & ((1 << 96) - 1), (1 << 40) + 5 | (2 * 3 * 4092) << 64)
        self.assertEqual(beats[2] & ((1 << 64) - 1),
                         1000 | 4091 << 32 | 2 << 48 | 1 << 56 | 1 << 63)
        self.assertEqual(beats[2] >> 64, 999 | 3 << 32 | 1 << 63)
        self.assertEqual(beats[3], 0)
        self.assertEqual(mask, ((1 << 512) - 1) ^ (((1 << 32) - 1) << 224))
        value, mask = acq.record(cfg, 64, 3, flags=acq.FLAG_ABORTED)
        self.assertEqual(mask, (1 << 128) - 1)
        self.assertEqual((value >> 56) & 0xFF, acq.FLAG_ABORTED)


class WindowedSearch(unittest.TestCase):
    def test_equals_direct_correlation(self):
        """Windows, segments, folding, blocks, hypotheses and bins give y_q(tau) as the search
        grid defines it, up to the transform's rounding, on a period that is not a window
        multiple."""
        rng = np.random.default_rng(21)
        bits = rng.integers(0, 2, 625).astype(np.int8)
        cfg = acq.AcqCfg(code_len=625, period=5000, code_rate=(625 << 32) // 5000, folds=2,
                         blocks=2, hyps=2, pattern=0b001, bins=2, bin_first=0,
                         bin_step=5 << 20, mask_d=0x1F, mask_c=0x1FFF, mask_i=0x1FF0, psh=7)
        count = cfg.needed_samples()
        snap_i = rng.integers(-8, 8, count)
        snap_q = rng.integers(-8, 8, count)
        # a weak copy of hypothesis 1 in both blocks at lag 1234
        signs = acq.replica_signs(cfg, bits, 1)
        for block in range(2):
            first = 1234 + 10000 * block
            snap_i[first:first + 10000] = np.clip(snap_i[first:first + 10000] + signs, -8, 7)
        result = acq.search(cfg, snap_i, snap_q, bits)
        self.assertEqual(len(result.powers), cfg.hyps * cfg.bins * cfg.period)
        direct = []
        for hyp in range(cfg.hyps):
            replica = acq.replica_signs(cfg, bits, hyp).astype(np.float64)
            for bin_index in range(cfg.bins):
                xr, xi = acq.bin_samples(cfg, snap_i, snap_q, bin_index, count + 20000)
                full = acq.linear_correlation(xr + 1j * xi, replica, 3 * cfg.period)
                energy = sum(np.abs(full[q * 10000:q * 10000 + cfg.period]) ** 2 for q in range(2))
                for window in range(cfg.windows()):
                    tau = 4096 * window + acq.BITREV[0:8192:2]
                    direct.append(energy[tau[tau < cfg.period]])
        direct = np.concatenate(direct)
        np.testing.assert_array_equal(np.sort(result.taus[:5000]), np.arange(5000))
        self.assertGreater(np.corrcoef(direct, result.powers)[0, 1], 0.999)
        scale = np.dot(direct, result.powers) / np.dot(direct, direct)
        error = np.abs(result.powers - scale * direct)
        self.assertLess(error.max(), 0.04 * result.powers.max())
        self.assertEqual(result.peaks[0][1:], (1234, 0, 1))
        self.assertEqual(result.power_sum, int(result.powers.sum()))


class PlantedSignals(unittest.TestCase):
    """The bit-exact search finds every planted signal of every scenario, in the middle bin,
    with at most 0.3 dB less peak over mean than the double-precision search of the same
    snapshot."""

    def check(self, name, **changes):
        scenario = acq.SCENARIOS[name]()
        for key, value in changes.items():
            setattr(scenario, key, value)
        codes_i, codes_q = scenario.codes()
        period = scenario.period()
        found = []
        for truth in scenario.truths:
            cfg = scenario.cfg(truth)
            (snap_i, snap_q), result, _ = acq.run(cfg, codes_i, codes_q, truth.code_bits, 0)
            power, tau, bin_index, hyp = result.peaks[0]
            self.assertEqual(bin_index, scenario.bins // 2, name)
            self.assertLessEqual(circular_distance(tau, scenario.expected_tau(truth), period),
                                 1.5, name)
            samples = (2 * snap_i + 1) + 1j * (2 * snap_q + 1)
            replica = acq.replica(truth.code_bits, period, scenario.code_len)
            dopplers = [truth.doppler + scenario.bin_step * (b - scenario.bins // 2)
                        for b in range(scenario.bins)]
            signs = [[1 - 2 * ((cfg.pattern >> (h + k)) & 1) for k in range(cfg.folds)]
                     for h in range(cfg.hyps)]
            reference = acq.reference_search(samples, replica, scenario.rate(), dopplers,
                                             cfg.folds, signs, cfg.blocks)
            exact = power / result.powers.mean()
            ideal = reference.max() / reference.mean()
            self.assertLess(10 * np.log10(ideal / exact), 0.3, name)
            self.assertGreater(exact, 20.0, name)
            found.append((truth, hyp, result))
        return found

    def test_l1(self):
        self.check("l1")

    def test_ca_lags_near_zero_half_and_one_period(self):
        self.assertEqual(len(self.check("ca_edges")), 3)

    def test_e5_window_edges(self):
        for name in ("e5", "e5_sideband", "e5_upper"):
            # the peaks of the first two signals in their bin lie on either side of a window
            # edge, and the third signal lies at the end of the period
            found = self.check(name)
            for _, _, result in found[:2]:
                windows = {peak[1] // 4096 for peak in result.peaks if peak[2] == 1}
                self.assertEqual(len(windows), 2, name)
            self.assertTrue({0, 20459} <= {peak[1] for peak in found[2][2].peaks}, name)

    def test_secondary_epoch_half_a_period_in(self):
        for truth, hyp, result in self.check("secondary"):
            signs = bits_to_signs(truth.secondary_bits)
            relative = int(signs[truth.epoch] * signs[truth.epoch + 1])
            self.assertEqual(hyp, 0 if relative < 0 else 1)
            # the other hypothesis cancels the two epochs at the true cell
            tau, bin_index = result.peaks[0][1], result.peaks[0][2]
            other = (result.hyps == 1 - hyp) & (result.bins == bin_index) & (result.taus == tau)
            self.assertLess(result.powers[other][0], 0.1 * result.peaks[0][0])

    def test_periodic_extension_would_lose_the_secondary_peak(self):
        """The scenario is the failing case of the review: a fold of the first two periods,
        extended periodically, leaves no peak at the true lag under either hypothesis."""
        scenario = acq.SCENARIOS["secondary"]()
        truth = scenario.truths[0]
        cfg = scenario.cfg(truth)
        codes_i, codes_q = scenario.codes()
        snap_i, snap_q = acq.snapshot(cfg, codes_i, codes_q)
        period = cfg.period
        xr, xi = acq.bin_samples(cfg, snap_i, snap_q, 1, 3 * period)
        x = xr + 1j * xi
        code = acq.replica(truth.code_bits, period, cfg.code_len)
        tau = int(round(scenario.expected_tau(truth)))
        real = []
        extended = []
        for signs in ([1, -1], [1, 1]):
            y = sum(sign * np.dot(x[k * period + tau:(k + 1) * period + tau], code)
                    for k, sign in enumerate(signs))
            real.append(abs(y))
            folded = signs[0] * x[:period] + signs[1] * x[period:2 * period]
            extended.append(abs(np.dot(np.roll(folded, -tau), code)))
        self.assertLess(max(extended), 0.3 * max(real))


class ReferenceSearch(unittest.TestCase):
    def test_linear_correlation(self):
        code = acq.replica(np.array([0, 1, 1, 0, 1]), 10, 5)
        np.testing.assert_array_equal(code, [1, 1, -1, -1, -1, -1, 1, 1, -1, -1])
        rng = np.random.default_rng(5)
        samples = rng.standard_normal(40) + 1j * rng.standard_normal(40)
        direct = [np.sum(samples[lag:lag + 10] * code) for lag in range(31)]
        np.testing.assert_allclose(acq.linear_correlation(samples, code, 31), direct, atol=1e-9)


if __name__ == "__main__":
    unittest.main()

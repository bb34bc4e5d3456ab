import unittest

import numpy as np

from dv.model import acq
from dv.model.codes import bits_to_signs


def expected_lag(scenario, truth):
    """Snapshot sample of the planted epoch start, with the half-sample delay of the boxcar
    sum used by the reference decimation."""
    period = scenario.period()
    lag = truth.lag * period / scenario.code_len + (scenario.decimation - 1) / 2.0 / scenario.decimation
    return lag % period


def circular_distance(a, b, period):
    distance = abs(a - b) % period
    return min(distance, period - distance)


class ReferenceSearch(unittest.TestCase):
    """The double-precision search finds every planted signal of every scenario."""

    def check(self, name, folds=1, hypotheses=None):
        scenario = acq.SCENARIOS[name]()
        codes_i, codes_q = scenario.codes()
        samples = acq.decimate(scenario, codes_i, codes_q)
        period = scenario.period()
        dopplers = np.arange(-4000.0, 4001.0, 250.0)
        for truth in scenario.searches:
            code = acq.replica(truth.code_bits, period, scenario.code_len)
            signs = hypotheses or [[1] * folds]
            noncoherent = len(samples) // period // folds - 1 if folds == 1 else 1
            powers = acq.reference_search(samples, code, scenario.rate(), dopplers, folds, signs,
                                          noncoherent)
            hyp, bin_, lag = np.unravel_index(np.argmax(powers), powers.shape)
            self.assertEqual(dopplers[bin_], truth.doppler, name)
            self.assertLessEqual(circular_distance(lag, expected_lag(scenario, truth), period),
                                 1.5, name)
            self.assertGreater(powers.max() / powers.mean(), 40.0, name)
            yield truth, hyp, powers[:, bin_]

    def test_l1(self):
        list(self.check("l1"))

    def test_ca_edges(self):
        self.assertEqual(len(list(self.check("ca_edges"))), 3)

    def test_e5_full_band_and_sideband(self):
        list(self.check("e5"))
        list(self.check("e5_sideband"))

    def test_secondary_hypothesis(self):
        hypotheses = [[1, 1], [1, -1]]
        for truth, hyp, powers in self.check("secondary", folds=2, hypotheses=hypotheses):
            signs = bits_to_signs(truth.secondary_bits)
            want = [1, int(signs[truth.epoch] * signs[truth.epoch + 1])]
            self.assertEqual(hypotheses[hyp], want)
            # in the true Doppler bin the wrong hypothesis cancels the two epochs
            self.assertLess(powers[1 - hyp].max(), 0.2 * powers[hyp].max())

    def test_replica_and_linear_correlation(self):
        code = acq.replica(np.array([0, 1, 1, 0, 1]), 10, 5)
        np.testing.assert_array_equal(code, [1, 1, -1, -1, -1, -1, 1, 1, -1, -1])
        rng = np.random.default_rng(5)
        samples = rng.standard_normal(40) + 1j * rng.standard_normal(40)
        direct = [np.sum(samples[lag:lag + 10] * code) for lag in range(31)]
        np.testing.assert_allclose(acq.linear_correlation(samples, code, 31), direct, atol=1e-9)


if __name__ == "__main__":
    unittest.main()

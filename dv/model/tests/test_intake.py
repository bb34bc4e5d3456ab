import unittest

import numpy as np

from dv.model import intake, signals


def cw_codes(count, frequency, rate, amplitude, seed, dc=(0.0, 0.0)):
    """Unit noise plus a continuous-wave tone, quantized as the front end does."""
    generator = np.random.Generator(np.random.PCG64(seed))
    n = np.arange(count)
    tone = amplitude * np.exp(2j * np.pi * frequency * n / rate)
    noise = generator.normal(size=count) + 1j * generator.normal(size=count)
    return signals.quantize(noise + tone + dc[0] + 1j * dc[1], 5.0)


def tone_power(codes_i, codes_q, frequency, rate):
    n = np.arange(len(codes_i))
    values = (2 * codes_i + 1) + 1j * (2 * codes_q + 1)
    return abs(np.mean(values * np.exp(-2j * np.pi * frequency * n / rate))) ** 2


class Chain(unittest.TestCase):
    def test_reset_state_passes_every_code(self):
        path = intake.Path()
        codes = np.arange(-8, 8)
        out_i, out_q = path.run(codes, codes[::-1].copy(), intake.Settings())
        np.testing.assert_array_equal(out_i, codes)
        np.testing.assert_array_equal(out_q, codes[::-1])

    def test_dc_estimate_settles_on_the_offset(self):
        codes_i = np.full(4096, 2)
        codes_q = np.full(4096, -3)
        path = intake.Path()
        out_i, out_q = path.run(codes_i, codes_q, intake.Settings(dc_shift=6))
        # levels 5 and -5 are removed down to half a level
        self.assertEqual(path.dc_readback(), [5 << 11, -5 << 11])
        self.assertTrue(np.all(np.abs(2 * out_i[-100:] + 1) <= 1))
        self.assertTrue(np.all(np.abs(2 * out_q[-100:] + 1) <= 1))

    def test_blanker_blanks_the_pulse_and_the_hold(self):
        codes = np.zeros(64, dtype=np.int64)
        codes[20:23] = 7
        path = intake.Path()
        settings = intake.Settings(blank_en=1, blank_threshold=16 * 20, blank_hold=5)
        out_i, out_q = path.run(codes, codes.copy(), settings)
        self.assertEqual(path.blanked, 8)
        # blanked samples alternate between levels +1 and -1, I and Q opposite
        np.testing.assert_array_equal(out_i[20:28], [0, -1] * 4)
        np.testing.assert_array_equal(out_q[20:28], [-1, 0] * 4)
        self.assertEqual(out_i[28], 0)
        self.assertEqual(out_q[28], 0)

    def test_notch_suppresses_a_tone_and_reads_its_frequency(self):
        rate = signals.FS_HALF
        frequency = 1.3e6
        codes_i, codes_q = cw_codes(60000, frequency, rate, 2.0, 7)
        path = intake.Path()
        settings = intake.Settings(notch_en=(1, 0), notch_mu=(16, 0), notch_r=(3, 0))
        out_i, out_q = path.run(codes_i, codes_q, settings)
        before = tone_power(codes_i[-20000:], codes_q[-20000:], frequency, rate)
        after = tone_power(out_i[-20000:], out_q[-20000:], frequency, rate)
        self.assertGreater(10 * np.log10(before / after), 15.0)
        self.assertLess(abs(path.frequency(0, rate) - frequency), 20e3)

    def test_agc_lowers_the_gain_of_a_strong_input(self):
        codes_i, codes_q = cw_codes(8192, 0.0, 1.0, 0.0, 3)
        codes_i = np.clip(codes_i * 3, -8, 7)
        path = intake.Path()
        settings = intake.Settings(agc_en=1, agc_window=0, agc_bin=4, agc_shift=2, agc_target=8)
        path.run(codes_i, codes_q, settings)
        self.assertEqual(path.windows, 8192 // 64)
        self.assertLess(path.gain, 0x80)
        self.assertEqual(sum(path.readback), 128)


if __name__ == "__main__":
    unittest.main()

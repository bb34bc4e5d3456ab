import unittest

import numpy as np

from dv.model import comb, loop, signals, tlm
from dv.model.codes import CodeSlot, CodeStore, random_code
from dv.model.lane import CHUNK, LaneCfg, NcoState
from dv.model.stimulus import STREAM_L1


def gain_field(value):
    """Gain field (shift, mantissa) closest to `value`."""
    for shift in range(32):
        mantissa = round(value * 2.0 ** (shift - 12))
        if 1024 <= mantissa < 2048:
            return (shift << 11) | mantissa
    raise ValueError(value)


class CombinerArithmetic(unittest.TestCase):
    def test_cordic_angle(self):
        for angle in np.linspace(-np.pi, np.pi, 37)[:-1]:
            p0 = int(round(12000 * np.cos(angle)))
            p1 = int(round(12000 * np.sin(angle)))
            theta = comb.cordic(p0, p1)
            expected = int(round(angle / (2 * np.pi) * 65536))
            self.assertLessEqual(abs(comb.wrap16(theta - expected)), 4)

    def test_divider_and_scaling(self):
        self.assertEqual(comb.div(1, 2), 16384)
        self.assertEqual(comb.div(-3, 4), -24576)
        self.assertEqual(comb.div(5, 5), 32767)
        self.assertEqual(comb.div(7, 0), 0)
        self.assertEqual(comb.block_shift([1 << 20, -5]), 6)
        self.assertEqual(comb.block_shift([-(1 << 14) - 1]), 0)
        self.assertEqual(comb.block_shift([0, 0]), 0)
        self.assertEqual(comb.lg(1), 0)
        self.assertEqual(comb.lg(3), 4096 + 2396)

    def test_gain(self):
        self.assertEqual(loop.gain((12 << 11) | 5, -3), -15)
        self.assertEqual(loop.gain((14 << 11) | 5, -3), -4)
        self.assertEqual(loop.gain((13 << 11) | 3, 1), 2)
        self.assertEqual(loop.gain((13 << 11) | 3, -1), -1)
        self.assertEqual(loop.gain((10 << 11) | 5, 3), 60)
        self.assertEqual(loop.gain(0, 1000), 0)


class ClosedLoop(unittest.TestCase):
    def test_l1_channel_pulls_in_and_locks(self):
        fs = signals.FS_HALF
        codes = CodeStore()
        bits = random_code(1023, 61)
        codes.load_ram(0, bits)
        codes.set_slot(0, CodeSlot(length=1023))
        signal = signals.bpsk_signal(bits, doppler=1500.0, code_phase=300.0, cn0_dbhz=48.0)
        stream = signals.l1_stream(seed=62)

        omega = 15.0 / 0.7845
        unit = 2.0 ** 32 / fs
        loop_cfg = tlm.default_loop_cfg(
            pll_k1=gain_field(2.4 * omega * unit), pll_k2=gain_field(1.1 * omega ** 2 * 1e-3 * unit),
            pll_k3=gain_field(omega ** 3 * 1e-6 * unit), dll_k1=gain_field(4 * 2.0 * unit / 65536),
            code_rate_nominal=round(signals.F_CHIP_L1 / fs * 2 ** 32),
            carrier_to_code=round(signals.F_CHIP_L1 / signals.F_L1 * 2 ** 32),
            pli_threshold=int(0.6 * 32768), cn0_threshold=35)
        cfg = LaneCfg(int_len=1, code_len=1023, el_off=512, vel_off=1024)

        first_chunk = 4
        truth = signals.true_state(signal, stream, first_chunk * CHUNK, 1023)
        start_phase = ((truth["code_idx"] << 32) | truth["code_frac"]) + (1 << 32) // 8
        nco = NcoState(carr_phase=truth["carr_phase"], code_idx=start_phase >> 32,
                       code_frac=start_phase & 0xFFFFFFFF)
        block = tlm.Block(codes, if_rates={STREAM_L1: truth["if_rate"], 1: 0, 2: 0, 3: 0})
        block.keep_jobs = False
        channel = block.start(1, 0, cfg, loop_cfg, first_chunk, nco,
                              signals.rate_word(1500.0 + 3.0, fs), truth["code_rate"])

        chunks = 41 * 250
        block_chunks = 256
        for first in range(0, chunks, block_chunks):
            codes_i, codes_q = signals.generate(stream, [signal], first * CHUNK, block_chunks * CHUNK)
            block.write(STREAM_L1, codes_i, codes_q)

        discs = channel.discs[-50:]
        self.assertTrue(all(disc["phase_lock"] and disc["code_lock"] for disc in discs))
        cn0 = np.mean([disc["cn0"] for disc in discs]) / 256
        self.assertAlmostEqual(cn0, 48.0, delta=2.0)
        truth = signals.true_state(signal, stream, channel.chunk * CHUNK, 1023)
        error = (((channel.dyn.nco.code_idx << 32) | channel.dyn.nco.code_frac)
                 - ((truth["code_idx"] << 32) | truth["code_frac"])) / 2.0 ** 32
        self.assertLess(abs(error), 0.05)
        self.assertEqual([record[0] >> 22 & 0xFFFF for record in channel.records],
                         list(range(len(channel.records))))


if __name__ == "__main__":
    unittest.main()

import math
import unittest

import numpy as np

from dv.model import comb, dumpgen
from dv.model.comb import Combiner
from dv.model.lane import TAP_P
from dv.model.loop import MODE_CODE_ONLY, MODE_SUBCARRIER


def loop_cfg(**changes):
    cfg = dict(dll_type=0, dll_norm=1, pll_type=1, loop_closed=1, dump_ms_log2=0,
               cn0_threshold=30, lobe_phase=0, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0,
               fll_k2=0, dll_k1=0, code_rate_nominal=0, carrier_to_code=0, pli_threshold=0,
               sdll_k1=0, sc_half_period=0, dll_k2=0)
    cfg.update(changes)
    return cfg


def dump(prompts, split=0, ch=2, gen=1, mode=MODE_SUBCARRIER, cfg=None):
    """A dump whose lobe prompts hold the (I, Q) pairs of `prompts`, other taps zero."""
    sums = [[[0, 0] for _ in range(6)] for _ in range(2)]
    for lobe, value in enumerate(prompts):
        sums[lobe][TAP_P] = [int(value[0]), int(value[1])]
    ctl = {"carr_rate": 0, "code_rate": 0, "sc_offset": 0, "mode": mode, "sync_toggle": 0,
           "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}
    return {"ch": ch, "gen": gen, "chunk": 1, "offset": 0, "split": split, "band": 1,
            "lobe_ratio": 3072 if split else 0, "saturated": [0, 0], "overrun": 0,
            "sync_applied": 0, "ctl": ctl, "cfg": cfg or loop_cfg(), "sums": sums}


def amplitude(power):
    """Prompt amplitude of a single-lobe dump whose power is `power` (below 256)."""
    return math.isqrt(power << 22) + 1


def float_estimate(powers, lobes, k=0):
    powers = np.asarray(powers, dtype=float)
    mean = powers.mean()
    variance = powers.var()
    signal = math.sqrt(mean * mean - lobes * variance)
    return 10 * math.log10(signal * (mean + signal) / variance / 2 ** k) + 30


class Tables(unittest.TestCase):
    def test_tables(self):
        self.assertEqual(list(comb.LG_TABLE), [round(4096 * math.log2(1 + i / 16)) for i in range(17)])
        self.assertEqual(list(comb.GL_TABLE),
                         [round(4096 * math.log2(1 + 2 ** (-j / 2))) for j in range(33)])

    def test_logarithms(self):
        rng = np.random.Generator(np.random.PCG64(4))
        for value in [1, 2, 3, 255, 4097, (1 << 54) - 1] + list(rng.integers(1, 1 << 62, 300)):
            self.assertLessEqual(abs(comb.lg(int(value)) - 4096 * math.log2(int(value))), 6, value)
        # the interpolation of the half-step table is worst near y = 1,000, at 25 (0.02 dB)
        for value in list(range(0, 70000, 97)) + [1031, 65535, 65536, 1 << 20]:
            self.assertLessEqual(abs(comb.gl(value) - 4096 * math.log2(1 + 2 ** (-value / 4096))), 26,
                                 value)

    def test_estimate_follows_the_formula(self):
        rng = np.random.Generator(np.random.PCG64(5))
        for n in (1, 4, 7, 10):
            for lobes in (1, 2):
                for level in (400, 3000, 90000):
                    noise = rng.exponential(949.0 * lobes, 1 << n) + level
                    powers = np.minimum(comb.POWER_MAX, noise.astype(np.int64))
                    acc_p = int(powers.sum())
                    acc_q = sum(int(value) * int(value) for value in powers)
                    estimate = comb.cn0_estimate(acc_p, acc_q, n, 2, lobes)
                    try:
                        want = float_estimate(powers, lobes, 2)
                    except ValueError:
                        self.assertEqual(estimate, 0)
                        continue
                    self.assertAlmostEqual(estimate / 256, want, delta=0.03, msg=(n, lobes, level))

    def test_estimate_limits(self):
        self.assertEqual(comb.cn0_estimate(0, 0, 4, 0, 1), 0)
        self.assertEqual(comb.cn0_estimate(16 * 500, 16 * 500 * 500, 4, 0, 1), 65535)
        # two equal and two zero powers: the squared mean equals the variance
        self.assertEqual(comb.cn0_estimate(2 * 800, 2 * 800 * 800, 2, 0, 1), 0)

    def test_dump_power(self):
        self.assertEqual(comb.dump_power([16384, 0, 0, 0], 0, 0), 64)
        self.assertEqual(comb.dump_power([16384, 0, 0, 0], 14, 0), comb.POWER_MAX)
        self.assertEqual(comb.dump_power([16384, 16384, 0, 0], 5, 2), 1 << 13)
        self.assertEqual(comb.dump_power([1, 1, 1, 1], 10, 0), 1)


class Blocks(unittest.TestCase):
    def setUp(self):
        self.fresh()

    def fresh(self, hysteresis=0):
        self.combiner = Combiner()
        self.combiner.cn0_avg = 2
        self.combiner.cn0_hyst = hysteresis

    def run_powers(self, powers, cfg=None, split=0):
        out = []
        for power in powers:
            value = (amplitude(power), 0)
            prompts = [value, value] if split else [value]
            disc, beats = self.combiner.process(dump(prompts, split=split, cfg=cfg))
            self.assertEqual(beats[1] >> 64 & 0xFFFF, disc["cn0"])
            self.assertEqual(beats[1] >> 81 & 1, disc["code_lock"])
            out.append((disc["cn0"], disc["code_lock"]))
        return out

    def test_block_timing(self):
        powers = [100, 120, 90, 110, 200, 180, 220, 205, 100]
        out = self.run_powers(powers)
        first = comb.cn0_estimate(420, sum(p * p for p in powers[:4]), 2, 0, 1)
        second = comb.cn0_estimate(805, sum(p * p for p in powers[4:8]), 2, 0, 1)
        self.assertEqual([value for value, _ in out], [0] * 4 + [first] * 4 + [second])
        self.assertEqual(self.combiner.state[2].blk, 1)
        self.assertEqual(self.combiner.state[2].acc_p, 100)

    def test_block_length_setting(self):
        self.assertEqual([comb.cn0_block_length(value) for value in (0, 1, 4, 10, 11, 15)],
                         [1, 1, 4, 10, 10, 10])
        self.combiner.cn0_avg = 0
        out = self.run_powers([100, 101, 100])
        self.assertEqual(out[2][0], comb.cn0_estimate(201, 100 * 100 + 101 * 101, 1, 0, 1))

    def test_setting_change_starts_a_block_and_keeps_the_estimate(self):
        out = self.run_powers([100, 101, 100, 101, 100])
        held = out[-1]
        self.combiner.cn0_avg = 3
        out = self.run_powers([50] * 8 + [60])
        self.assertEqual(out[:8], [held] * 8)
        self.assertEqual(self.combiner.state[2].blk_n, 3)
        self.assertEqual(out[8][0], 65535)

    def test_lock_hysteresis(self):
        strong = [100, 101, 100, 101]
        middle = [100, 10, 90, 30]
        weak = [100, 0, 100, 0]
        self.assertEqual(comb.cn0_estimate(sum(middle), sum(p * p for p in middle), 2, 0, 1) >> 8, 34)
        self.assertEqual(comb.cn0_estimate(sum(weak), sum(p * p for p in weak), 2, 0, 1), 0)
        cfg = loop_cfg(cn0_threshold=37)

        self.fresh(hysteresis=5)
        locks = [lock for _, lock in self.run_powers(middle + strong + middle + middle + weak + middle
                                                     + [100], cfg)]
        self.assertEqual(locks, [0] * 8 + [1] * 12 + [0] * 5)

        self.fresh(hysteresis=2)
        locks = [lock for _, lock in self.run_powers(strong + middle + [100], cfg)]
        self.assertEqual(locks, [0] * 4 + [1] * 4 + [0])

        self.fresh(hysteresis=200)
        locks = [lock for _, lock in self.run_powers(strong + weak + [100], cfg)]
        self.assertEqual(locks, [0] * 4 + [1] * 5)

    def test_restart_clears_estimate_and_lock(self):
        self.run_powers([100, 101, 100, 101, 100])
        self.assertEqual(self.combiner.state[2].lock, 1)
        disc, _ = self.combiner.process(dump([(amplitude(100), 0)], gen=2))
        self.assertEqual((disc["cn0"], disc["code_lock"]), (0, 0))
        self.assertEqual((self.combiner.state[2].blk, self.combiner.state[2].acc_p), (1, 100))

    def test_split_lobe_powers_and_form_change(self):
        powers = []
        for step in range(5):
            mode = MODE_CODE_ONLY if step < 2 else MODE_SUBCARRIER
            # lobes half a cycle apart cancel in the coherent prompt, not in the lobe powers
            lower = (amplitude(100 + 7 * step), 0)
            upper = (-amplitude(100 + 7 * step), 0)
            split = dump([lower, upper], split=1, mode=mode)
            ops = comb.operands(split)
            powers.append(comb.dump_power(*comb.scaled([*ops["Pa"], *ops["Pb"]]), 0))
            disc, _ = self.combiner.process(split)
        self.assertEqual(self.combiner.state[2].env, 0)
        self.assertEqual(disc["cn0"], comb.cn0_estimate(sum(powers[:4]),
                                                        sum(p * p for p in powers[:4]), 2, 0, 2))
        self.assertGreater(disc["cn0"], 0)


class Bias(unittest.TestCase):
    """The estimate over dump-generator sums, single-lobe and split-lobe, 128-dump blocks."""

    def readings(self, kind, cn0_dbhz, blocks, seed):
        offsets = np.zeros(6)
        if kind == "split":
            spec = dumpgen.SignalSpec(kind="split", pilot_power=0.5, data_power=0.0)
            lobes = 2
        else:
            spec = dumpgen.SignalSpec(kind="bpsk", pilot_power=1.0, data_power=0.0)
            lobes = 1
        generator = dumpgen.DumpGenerator(spec, offsets, seed)
        count = blocks * 128 + 1
        sums = generator.sums(np.zeros(count), np.full(count, 0.3), 0.0, cn0_dbhz, 1)
        combiner = Combiner()
        combiner.cn0_avg = 7
        readings = []
        for index in range(count):
            prompts = [sums[index, lobe, TAP_P] for lobe in range(lobes)]
            disc, _ = combiner.process(dump(prompts, split=int(lobes == 2), mode=MODE_CODE_ONLY))
            if index and index % 128 == 0:
                readings.append(disc["cn0"] / 256)
        loss = 10 * math.log10(generator.amplitude_gain ** 2 / generator.noise_power)
        return np.array(readings), cn0_dbhz + loss

    def test_unbiased_from_35_dbhz(self):
        for kind in ("bpsk", "split"):
            for cn0_dbhz in (35.0, 45.0):
                readings, truth = self.readings(kind, cn0_dbhz, 16, 7)
                self.assertLess(abs(readings.mean() - truth), 1.0, (kind, cn0_dbhz, readings))

    def test_noise_stays_below_gain_threshold(self):
        readings, _ = self.readings("split", -math.inf, 30, 8)
        self.assertLess(readings.max(), 37.0)
        self.assertGreater(np.count_nonzero(readings == 0), 5)


if __name__ == "__main__":
    unittest.main()

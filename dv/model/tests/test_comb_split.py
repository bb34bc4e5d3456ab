import cmath
import math
import unittest

from dv.model import comb
from dv.model.comb import Combiner
from dv.model.lane import TAP_DP, TAP_E, TAP_L, TAP_P, TAP_VE, TAP_VL
from dv.model.loop import MODE_CODE_ONLY, MODE_COAST, MODE_FLL, MODE_OPEN, MODE_SUBCARRIER
from dv.model.sync import sym_value

ALTBOC_RATIO = 3072


def loop_cfg(**changes):
    cfg = dict(dll_type=0, dll_norm=1, pll_type=1, loop_closed=1, dump_ms_log2=0,
               cn0_threshold=30, lobe_phase=0, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0,
               fll_k2=0, dll_k1=0, code_rate_nominal=0, carrier_to_code=0, pli_threshold=0,
               sdll_k1=0, sc_half_period=0, dll_k2=0)
    cfg.update(changes)
    return cfg


def pair(value):
    return [int(round(value.real)), int(round(value.imag))]


def split_dump(lobe0, lobe1, mode=MODE_SUBCARRIER, sc_offset=0, ratio=ALTBOC_RATIO, band=1,
               ch=5, gen=1, cfg=None):
    """A split dump whose taps hold the complex values of `lobe0[tap]` and `lobe1[tap]`."""
    sums = [[pair(lobe.get(tap, 0)) for tap in range(6)] for lobe in (lobe0, lobe1)]
    ctl = {"carr_rate": 0, "code_rate": 0, "sc_offset": sc_offset & 0xFFFFFFFF, "mode": mode,
           "sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}
    return {"ch": ch, "gen": gen, "chunk": 7, "offset": 3, "split": 1, "band": band,
            "lobe_ratio": ratio, "saturated": [0, 0], "overrun": 0, "sync_applied": 0,
            "ctl": ctl, "cfg": cfg or loop_cfg(), "sums": sums}


def lobes(amplitude, carrier, sub, lobe_phase=0.0, extra0=0.0):
    """Prompt and data prompt of both lobes for a subcarrier phase error `sub` (cycles)."""
    upper = amplitude * cmath.exp(2j * math.pi * (carrier + sub))
    lower = amplitude * cmath.exp(2j * math.pi * (carrier - sub + lobe_phase + extra0))
    return {TAP_P: lower, TAP_DP: 0.5 * lower}, {TAP_P: upper, TAP_DP: 0.5 * upper}


class Rotation(unittest.TestCase):
    def test_rotation_matches_complex_product(self):
        for angle in (0, 1000, 16383, 16384, 20000, 32767, -32768, -16384, -16385, -5000):
            for value in (complex(16000, 0), complex(-9000, 12000), complex(3, -16384)):
                got = complex(*comb.rotate((int(value.real), int(value.imag)), angle))
                want = value * cmath.exp(2j * math.pi * angle / 65536)
                self.assertLess(abs(got - want), 8, (angle, value, got, want))

    def test_rotation_shift(self):
        self.assertEqual(comb.rotation_shift([16383, -16384]), 0)
        self.assertEqual(comb.rotation_shift([16384]), 1)
        self.assertEqual(comb.rotation_shift([0, 0]), 0)

    def test_angles(self):
        cfg = loop_cfg(lobe_phase=32768 + 1)
        dump = split_dump({}, {}, sc_offset=1 << 32 >> 4, cfg=cfg)
        # b = 2^28 * 3072 >> 27 = 6144, h = 16384
        self.assertEqual(comb.lobe_angles(dump, 0x1234, 0), (6144 - 16384, 16384 - 6144))
        self.assertEqual(comb.lobe_angles(dump, 0x1234, 1),
                         (comb.wrap16(6144 - 16384 - 0x1234), 16384 - 6144))
        dump["band"] = 0
        self.assertEqual(comb.lobe_angles(dump, 0x1234, 1), (6144 - 16384, 16384 - 6144))
        dump["ctl"]["sc_offset"] = (-(1 << 28)) & 0xFFFFFFFF
        self.assertEqual(comb.lobe_angles(dump, 0, 0)[1], comb.wrap16(16384 + 6144))


class Combination(unittest.TestCase):
    def process(self, dump, sb_cal=0, e5_mode=0):
        combiner = Combiner()
        combiner.sb_cal = sb_cal
        combiner.e5_mode = e5_mode
        return combiner.process(dump)[0]

    def ops(self, dump, sb_cal=0, e5_mode=0):
        return {name: complex(*value) for name, value in
                comb.operands(dump, sb_cal, e5_mode).items()}

    def test_altboc_lobes_add_in_phase(self):
        lower, upper = lobes(1e6, 0.1, 0.0)
        ops = self.ops(split_dump(lower, upper))
        want = 1e6 * cmath.exp(2j * math.pi * 0.1)
        self.assertLess(abs(ops["X"] - want) / 1e6, 2e-3)
        self.assertLess(abs(ops["Xd"]) / 1e6, 2e-3)
        self.assertLess(abs(ops["S"] - 0.5 * want) / 1e6, 2e-3)

    def test_subcarrier_error(self):
        for sub in (0.03, -0.05, 0.1):
            lower, upper = lobes(1e6, -0.2, sub)
            dump = split_dump(lower, upper)
            ops = self.ops(dump)
            carrier = cmath.exp(-2j * math.pi * 0.2)
            self.assertLess(abs(ops["X"] - 1e6 * math.cos(2 * math.pi * sub) * carrier), 3e3)
            self.assertLess(abs(ops["Xd"] - 1j * 1e6 * math.sin(2 * math.pi * sub) * carrier),
                            3e3)
            disc = self.process(dump)
            self.assertAlmostEqual(disc["sc_disc"] / 32768, math.sin(4 * math.pi * sub),
                                   delta=3e-3)
            self.assertEqual(disc["split"], 1)
            self.assertEqual(disc["null_disc"], 0)

    def test_offset_removes_subcarrier_error(self):
        delta = 0.07
        sub = delta * ALTBOC_RATIO / 2048
        lower, upper = lobes(1e6, 0.3, sub)
        ops = self.ops(split_dump(lower, upper, sc_offset=round(delta * 2 ** 32)))
        self.assertLess(abs(ops["X"] - 1e6 * cmath.exp(0.6j * math.pi)), 3e3)
        self.assertLess(abs(ops["Xd"]), 3e3)

    def test_sine_phased_boc_needs_half_cycle(self):
        lower, upper = lobes(1e6, 0.0, 0.0, lobe_phase=0.5)
        right = self.ops(split_dump(lower, upper, ratio=2048, band=0,
                                    cfg=loop_cfg(lobe_phase=32768)))
        wrong = self.ops(split_dump(lower, upper, ratio=2048, band=0))
        self.assertLess(abs(right["X"] - 1e6j), 3e3)
        self.assertLess(abs(wrong["X"]), 3e3)
        self.assertGreater(abs(wrong["Xd"]), 0.99e6)

    def test_sideband_calibration(self):
        lower, upper = lobes(1e6, 0.0, 0.0, extra0=0.2)
        cal = round(0.2 * 65536)
        good = self.ops(split_dump(lower, upper), sb_cal=cal, e5_mode=1)
        full_band = self.ops(split_dump(lower, upper), sb_cal=cal, e5_mode=0)
        self.assertLess(abs(good["X"] - 1e6), 3e3)
        self.assertLess(abs(full_band["X"] - 5e5 * (1 + cmath.exp(0.4j * math.pi))), 3e3)

    def test_rotation_scale(self):
        lower, upper = lobes(3e9 / 16, 0.0, 0.0)
        lower[TAP_E] = complex(-(1 << 31), (1 << 31) - 1)
        ops = comb.operands(split_dump(lower, upper))
        # sh_r = 30 - 13 = 17, the rotated values are back at the sums' scale in 34 bits
        self.assertEqual(ops["Eb"][0] % (1 << 17), 0)
        self.assertNotEqual(ops["Eb"][0] % (1 << 18), 0)
        self.assertTrue(all(-(1 << 33) <= part < (1 << 33) for value in ops.values()
                            for part in value))

    def test_envelope_code_discriminator_adds_lobe_powers(self):
        lower = {TAP_E: complex(3000, 4000), TAP_L: complex(0, 3000), TAP_P: 1}
        upper = {TAP_E: complex(1000, 0), TAP_L: complex(2000, 0)}
        disc = self.process(split_dump(lower, upper, mode=MODE_CODE_ONLY))
        early, late = 25e6 + 1e6, 9e6 + 4e6
        self.assertAlmostEqual(disc["code_disc"] / 32768, (early - late) / (early + late),
                               delta=2e-3)

    def test_side_peak_discriminator(self):
        lower = {TAP_VE: complex(300, 400), TAP_VL: complex(100, 0)}
        upper = {TAP_VE: complex(0, 100), TAP_VL: complex(0, -200)}
        disc = self.process(split_dump(lower, upper))
        early, late = 250000 + 10000, 10000 + 40000
        self.assertEqual(disc["sp_disc"], (early - late) * 32768 // (early + late))

    def test_symbol_values(self):
        lower, upper = lobes(3e6, 0.0, 0.0)
        disc = self.process(split_dump(lower, upper, cfg=loop_cfg(dump_ms_log2=1)))
        self.assertAlmostEqual(disc["sym_p"], 3e6 / 1024, delta=4)
        self.assertAlmostEqual(disc["sym_dp"], 1.5e6 / 1024, delta=4)
        big = self.process(split_dump(*lobes(1e9, 0.5, 0.0)))
        self.assertEqual(big["sym_p"], -32768)

    def test_lobe_zero_symbol(self):
        # lobe 0 alone carries a secondary code sign the other lobe does not
        lower, upper = lobes(3e6, 0.0, 0.0)
        lower[TAP_P] = -lower[TAP_P]
        disc = self.process(split_dump(lower, upper, cfg=loop_cfg(dump_ms_log2=1)))
        self.assertAlmostEqual(disc["sym_p0"], -3e6 / 2048, delta=4)
        self.assertAlmostEqual(disc["sym_p"], 0, delta=4)
        single = Combiner().process(dict(split_dump(lower, upper), split=0))[0]
        self.assertEqual(single["sym_p0"], single["sym_p"])

    def test_lobe_data_symbols(self):
        # each lobe's data prompt carries a message of its own
        lower, upper = lobes(3e6, 0.0, 0.0)
        lower[TAP_DP] = -lower[TAP_DP]
        upper[TAP_DP] = 2 * upper[TAP_DP]
        disc = self.process(split_dump(lower, upper, cfg=loop_cfg(dump_ms_log2=1)))
        self.assertAlmostEqual(disc["sym_dp0"], -1.5e6 / 2048, delta=4)
        self.assertAlmostEqual(disc["sym_dp1"], 3e6 / 2048, delta=4)
        self.assertAlmostEqual(disc["sym_dp"], disc["sym_dp0"] + disc["sym_dp1"], delta=2)
        big = self.process(split_dump(*lobes(1e9, 0.5, 0.0)))
        self.assertEqual((big["sym_dp0"], big["sym_dp1"]), (-32768, -32768))
        single = Combiner().process(dict(split_dump(lower, upper), split=0))[0]
        self.assertEqual((single["sym_dp0"], single["sym_dp1"]), (single["sym_dp"], 0))

    def test_quadrature_data_values(self):
        # data a quarter cycle from the pilot, lobe 0's message inverted
        lower, upper = lobes(3e6, 0.0, 0.0)
        lower[TAP_DP] = -1j * lower[TAP_DP]
        upper[TAP_DP] = 1j * upper[TAP_DP]
        cfg = loop_cfg(dump_ms_log2=1)
        quad = self.process(dict(split_dump(lower, upper, cfg=cfg), sym=sym_value(quad=1)))
        self.assertAlmostEqual(quad["sym_dp0"], -1.5e6 / 2048, delta=4)
        self.assertAlmostEqual(quad["sym_dp1"], 1.5e6 / 2048, delta=4)
        self.assertAlmostEqual(quad["sym_dp"], 0, delta=4)
        self.assertAlmostEqual(quad["sym_p"], 3e6 / 1024, delta=4)
        self.assertAlmostEqual(quad["sym_p0"], 3e6 / 2048, delta=4)
        plain = self.process(split_dump(lower, upper, cfg=cfg))
        for name in ("sym_dp", "sym_dp0", "sym_dp1"):
            self.assertAlmostEqual(plain[name], 0, delta=4)
        self.assertEqual((plain["sym_p"], plain["sym_p0"]), (quad["sym_p"], quad["sym_p0"]))

        single = Combiner().process(dict(split_dump(lower, upper), split=0,
                                         sym=sym_value(quad=1) | 3 << 16))[0]
        self.assertEqual(single["sym_dp"], int(round(lower[TAP_DP].imag)) >> 9)
        self.assertEqual((single["sym_dp0"], single["sym_dp1"]), (single["sym_dp"], 0))
        self.assertEqual(single["sym_p"], int(round(lower[TAP_P].real)) >> 9)

    def test_passed_fields_and_data_indices(self):
        dump = dict(split_dump(*lobes(3e6, 0.0, 0.0)), sym=0x2A5A5, bit_win=9, sec_win=3,
                    data_en=1, sec_idx=[17, 5, 9, 2], data_sec=[1, 0])
        disc = self.process(dump)
        self.assertEqual((disc["sym"], disc["bit_win"], disc["sec_win"], disc["data_en"]),
                         (0x2A5A5, 9, 3, 1))
        # lobe 1's data code has no secondary code, so it takes code 0's index
        self.assertEqual(disc["data_idx"], [5, 17])
        disc = self.process(dict(dump, data_sec=[0, 1]))
        self.assertEqual(disc["data_idx"], [17, 2])


class Forms(unittest.TestCase):
    def test_envelope_detectors_and_restarts(self):
        combiner = Combiner()
        cfg = loop_cfg(pll_type=1)
        angle_a, angle_b = 0.01, -0.03
        records = []
        for step in range(4):
            mode = MODE_CODE_ONLY if step < 3 else MODE_SUBCARRIER
            lower = {TAP_P: 2e5 * cmath.exp(2j * math.pi * (0.1 + step * angle_b))}
            upper = {TAP_P: 2e5 * cmath.exp(2j * math.pi * (0.4 + step * angle_a))}
            disc, beats = combiner.process(split_dump(lower, upper, mode=mode, cfg=cfg))
            records.append((disc, beats))
        first, second, third, coherent = (disc for disc, _ in records)
        self.assertEqual([first["prev_valid"], second["prev_valid"], third["prev_valid"]],
                         [0, 1, 1])
        self.assertAlmostEqual(second["fll_disc"] / 65536, (angle_a + angle_b) / 2, delta=2e-4)
        self.assertEqual(coherent["prev_valid"], 0)
        self.assertEqual(coherent["fll_disc"], 0)
        # the coherent dump has no previous angle but carries the c/n0 block on, with the
        # same lobe power as the envelope dumps although its lobes lie 0.42 cycle apart
        power = comb.dump_power([int(2e5 // 16)] + [0] * 3, 4, 0)
        self.assertEqual(combiner.state[5].blk, 4)
        self.assertAlmostEqual(combiner.state[5].acc_p / 4, 2 * power, delta=2)
        self.assertEqual(combiner.state[5].count, 4)
        beat = records[1][1][1]
        self.assertEqual(beat >> 48 & 0xFFFF, second["sc_disc"] & 0xFFFF)
        self.assertEqual(beat >> 82 & 7, MODE_CODE_ONLY)
        self.assertEqual(beat >> 86 & 1, 0)

    def test_open_mode_is_envelope(self):
        combiner = Combiner()
        lower = {TAP_P: complex(1e5, 0)}
        upper = {TAP_P: complex(-1e5, 0)}
        disc, _ = combiner.process(split_dump(lower, upper, mode=MODE_OPEN))
        # opposite lobes cancel in the coherent prompt but not in the lobe powers
        self.assertEqual(combiner.state[5].env, 1)
        self.assertEqual(disc["cn0"], 0)
        self.assertAlmostEqual(combiner.state[5].acc_p, 2 * (10 ** 10 >> 22), delta=2)

    def test_frequency_lock_mode_is_envelope(self):
        combiner = Combiner()
        lower = {TAP_P: complex(1e5, 0)}
        upper = {TAP_P: complex(-1e5, 0)}
        combiner.process(split_dump(lower, upper, mode=MODE_FLL))
        self.assertEqual(combiner.state[5].env, 1)
        combiner.process(split_dump(lower, upper, mode=MODE_COAST))
        self.assertEqual(combiner.state[5].env, 0)

    def test_single_lobe_unchanged(self):
        combiner = Combiner()
        sums = [[[1000 * (tap + 1), -500 * tap] for tap in range(6)], [[0, 0]] * 6]
        dump = {"ch": 1, "gen": 0, "chunk": 2, "offset": 0, "split": 0, "band": 0,
                "lobe_ratio": 0, "saturated": [0, 0], "overrun": 0, "sync_applied": 0,
                "ctl": {"carr_rate": 0, "code_rate": 0, "sc_offset": 0, "mode": 3,
                        "sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0] * 4},
                "cfg": loop_cfg(), "sums": sums}
        disc, _ = combiner.process(dump)
        self.assertEqual(disc["sc_disc"], 0)
        early, late = 2000 ** 2 + 500 ** 2, 4000 ** 2 + 1500 ** 2
        self.assertEqual(disc["code_disc"], -((late - early) * 32768 // (early + late)))
        self.assertEqual(disc["sym_p"], 3000 >> 9)
        self.assertEqual(disc["sym_dp"], 6000 >> 9)


if __name__ == "__main__":
    unittest.main()

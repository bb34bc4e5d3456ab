import unittest

import numpy as np

from dv.model import signals
from dv.model.codes import CodeSlot, CodeStore, lfsr_bits, parity, random_code, team_lfsr_slot
from dv.model.packing import Package
from dv.model.stimulus import ring_words, unpack_ring_words


def correlate_prompt(stream, signal, count, side=0, component=0):
    """Noise-free prompt of one component over `count` samples, by the true phase."""
    n = np.arange(count, dtype=np.float64)
    t = n / stream.rate
    values = signals.clean(stream, [signal], 0, count)
    lobe = [lobe for lobe in signal.lobes if lobe.side == side][0]
    chip_phase = signal.chip_phase(t)
    item = lobe.components[component]
    replica = np.real(item.chips(chip_phase) / (item.amplitude * (1j if item.quadrature else 1)))
    cycles = (signal.carrier_cycles(t) + n * stream.offset_frequency() / stream.rate
              + stream.path_phase + side * signal.subcarrier_ratio * chip_phase)
    return np.sum(values * np.exp(-2j * np.pi * cycles) * replica) / count


class Codes(unittest.TestCase):
    def test_random_codes_are_fixed_and_balanced(self):
        for length in (1023, 4092, 10230):
            code = random_code(length, 3)
            np.testing.assert_array_equal(code, random_code(length, 3))
            self.assertLess(abs(int(code.sum()) * 2 - length), 4 * np.sqrt(length))
            self.assertFalse(np.array_equal(code, random_code(length, 4)))

    def test_team_lfsr_registers_are_maximal(self):
        for length in (1023, 4092, 10230):
            slot = team_lfsr_slot(length, 1)
            period = (1 << slot.lfsr_len_a) - 1
            bits = lfsr_bits(CodeSlot(**{**slot.__dict__, "length": 2 * period}))
            np.testing.assert_array_equal(bits[:period], bits[period:])
            self.assertGreaterEqual(period, length)

    def test_lfsr_definition(self):
        slot = CodeSlot(source=1, length=40, lfsr_len_a=5, lfsr_len_b=4, taps_a=0b10100,
                        taps_b=0b1001, init_a=0b00001, init_b=0b1010, out_a=0b10000,
                        out_b=0b1000, short_len_a=7)
        a, b = slot.init_a, slot.init_b
        expected = []
        for chip in range(40):
            if chip % 7 == 0:
                a = slot.init_a
            expected.append(parity(a & slot.out_a) ^ parity(b & slot.out_b))
            a = ((a << 1) | parity(a & slot.taps_a)) & 31
            b = ((b << 1) | parity(b & slot.taps_b)) & 15
        np.testing.assert_array_equal(lfsr_bits(slot), expected)

    def test_lfsr_state_outputs_its_chip(self):
        store = CodeStore()
        store.set_slot(3, team_lfsr_slot(4092, 2))
        slot = store.slots[3]
        bits = store.code_bits(3)
        for chip in (0, 1, 2, 1000, 4091):
            state = store.lfsr_state_at(3, chip)
            a, b = state & 0x3FFF, state >> 14
            self.assertEqual(parity(a & slot.out_a) ^ parity(b & slot.out_b), bits[chip])

    def test_code_ram_window(self):
        store = CodeStore()
        store.load_ram(37, [1, 0, 1, 1])
        words = store.ram_window_words()
        self.assertEqual(int(words[1]), (1 << 5) | (1 << 7) | (1 << 8))


class Samples(unittest.TestCase):
    def test_quantizer_levels(self):
        codes_i, codes_q = signals.quantize(np.array([0.01, -0.01, 100, -100, 0.39 + 0.41j]), 5.0)
        np.testing.assert_array_equal(codes_i, [0, -1, 7, -8, 0])
        np.testing.assert_array_equal(codes_q, [0, 0, 0, 0, 1])
        np.testing.assert_array_equal(signals.levels([-8, 7]), [-15, 15])

    def test_noise_is_independent_of_cut(self):
        stream = signals.l1_stream(seed=4)
        whole = signals.noise(stream, 30000, 10000)
        parts = np.concatenate([signals.noise(stream, 30000, 2769), signals.noise(stream, 32769, 7231)])
        np.testing.assert_array_equal(whole, parts)
        self.assertAlmostEqual(np.var(signals.noise(stream, 0, 200000)), 2.0, delta=0.03)

    def test_bpsk_amplitude_follows_cn0(self):
        stream = signals.l1_stream()
        signal = signals.bpsk_signal(random_code(1023, 1), doppler=800.0, code_phase=3.3,
                                     cn0_dbhz=45.0)
        prompt = correlate_prompt(stream, signal, 40920)
        expected = np.sqrt(10 ** 4.5 * 2 / stream.rate)
        self.assertAlmostEqual(abs(prompt), expected, delta=0.002 * expected)

    def test_altboc_lobes_carry_a_quarter_power_each_component(self):
        codes = [random_code(10230, 10 + index) for index in range(4)]
        signal = signals.altboc_signal(codes, doppler=-1500.0, code_phase=77.7, cn0_dbhz=45.0)
        full = signals.e5_stream(intermediate=1.0e6)
        amplitude = np.sqrt(10 ** 4.5 * 2 / full.rate)
        for side, component in ((-1, 0), (-1, 1), (1, 0), (1, 1)):
            prompt = correlate_prompt(full, signal, 81840, side, component)
            self.assertAlmostEqual(abs(prompt), amplitude / 2, delta=0.03 * amplitude)
        lower = signals.e5l_stream(intermediate=2.0e6, path_phase=0.3)
        amplitude = np.sqrt(10 ** 4.5 * 2 / lower.rate)
        prompt = correlate_prompt(lower, signal, 40920, -1, 1)
        self.assertAlmostEqual(abs(prompt), amplitude / 2, delta=0.03 * amplitude)

    def test_boc_quarter_chip_correlation(self):
        stream = signals.Stream("test", 16 * 1.023e6, noise=False)
        code = random_code(1023, 2)
        for cosine, side_value in ((False, 0.25), (True, -0.25)):
            signal = signals.boc_signal(code, 2, cosine=cosine, code_phase=0.0, cn0_dbhz=45.0)
            count = 16 * 1023
            n = np.arange(count)
            values = signals.clean(stream, [signal], 0, count)
            replica_signal = signals.boc_signal(code, 2, cosine=cosine, code_phase=0.25)
            replica = replica_signal.lobes[0].components[0].chips(replica_signal.chip_phase(n / stream.rate))
            peak = abs(np.sum(values * signals.boc_signal(code, 2, cosine=cosine).lobes[0]
                              .components[0].chips(signal.chip_phase(n / stream.rate))))
            side = np.sum(values * replica).real
            self.assertAlmostEqual(side / peak, side_value, delta=0.06)


class Packing(unittest.TestCase):
    def test_round_trip(self):
        package = Package()
        value = {"ch": 5, "gen": 2, "chunk": 123456, "boundary": 1, "overrun": 0,
                 "dyn": {"nco": {"carr_phase": 0xDEADBEEF, "code_idx": 16383, "sec_idx": [1, 2, 3, 2047],
                                 "saturated": [1, 0]},
                         "sums": [[{"i": -5, "q": 7}] * 6, [{"i": (1 << 31) - 1, "q": -(1 << 31)}] * 6],
                         "lfsr": [{"a": 1, "b": 0x3FFF}] * 4}}
        bits = package.pack("writeback_t", value)
        self.assertLess(bits, 1 << package.width("writeback_t"))
        back = package.unpack("writeback_t", bits)
        self.assertEqual(back["chunk"], 123456)
        self.assertEqual(back["dyn"]["nco"]["sec_idx"], [1, 2, 3, 2047])
        self.assertEqual(back["dyn"]["nco"]["saturated"], 1)
        self.assertEqual(back["dyn"]["sums"][1][3], {"q": -(1 << 31), "i": (1 << 31) - 1})
        self.assertEqual(back["dyn"]["sums"][0][0]["i"], -5)

    def test_ring_word_layout(self):
        codes_i = np.arange(-8, 24) % 16 - 8
        codes_q = -codes_i - 1
        word = ring_words(codes_i, codes_q)[0]
        self.assertEqual(word & 0xFF, ((int(codes_q[0]) & 15) << 4) | (int(codes_i[0]) & 15))
        back_i, back_q = unpack_ring_words([word])
        np.testing.assert_array_equal(back_i, codes_i)
        np.testing.assert_array_equal(back_q, codes_q)


if __name__ == "__main__":
    unittest.main()

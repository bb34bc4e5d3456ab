import random
import unittest

import numpy as np

from dv.model import dec

G0, G1 = dec.G0_171, dec.G1_133


def noisy_soft(symbols, rng, amplitude=3.0, sigma=2.5):
    values = np.array([-amplitude if symbol else amplitude for symbol in symbols])
    soft = np.clip(np.round(values + rng.normal(0, sigma, values.shape)), -7, 7).astype(int)
    soft[soft == 0] = 1
    return [int(value) for value in soft]


def stream_reference(q, W, D, windows):
    """Windows of one unbroken Viterbi run, each traced back from its own lowest metric."""
    outputs = dec.branch_outputs(G0, G1, 0, 1)
    metrics = [0] * dec.VIT_STATES
    decisions = []
    history = []
    for step in range(len(q) // 2):
        metrics, chosen = dec.viterbi_step(metrics, q[2 * step], q[2 * step + 1], outputs)
        low = min(metrics)
        metrics = [metric - low for metric in metrics]
        decisions.append(chosen)
        history.append(metrics)
    bits = []
    for window in range(windows):
        end = W * window + W + D
        state = history[end - 1].index(0)
        bits += dec.traceback(decisions[:end], state, end)[W * window:W * window + W]
    return bits


class Scaling(unittest.TestCase):
    def test_worked_sequence(self):
        values = [1000, -1000 & dec.MASK24, 500, 0]
        self.assertEqual(dec.scale_symbols(values), [6, -6, 3, 1])
        soft, mean = dec.scale_step(0, 968)
        self.assertEqual((soft, mean), (1, 907))
        self.assertEqual(dec.scale_step(500, 1000), (3, 968))

    def test_rounding_edges(self):
        self.assertEqual(dec.scale_step(383, 1024), (1, 983))
        self.assertEqual(dec.scale_step(384, 1024), (2, 984))
        self.assertEqual(dec.scale_step(1663, 1024), (6, 1063))
        self.assertEqual(dec.scale_step(1664, 1024), (7, 1064))
        self.assertEqual(dec.scale_step(511, 1536), (1, 1471))
        self.assertEqual(dec.scale_step(512, 1536), (2, 1472))
        self.assertEqual(dec.scale_step(853, 1536), (2, 1493))
        self.assertEqual(dec.scale_step(854, 1536), (3, 1493))

    def test_small_and_extreme_means(self):
        self.assertEqual(dec.scale_symbols([1, 1]), [4, 4])
        self.assertEqual(dec.scale_symbols([-2 & dec.MASK24]), [-4])
        self.assertEqual(dec.scale_symbols([0]), [1])
        self.assertEqual(dec.scale_symbols([1 << 23]), [-4])
        self.assertEqual(dec.scale_symbols([(1 << 23) - 1]), [6])
        self.assertEqual(dec.scale_symbols([4, 100]), [4, 7])

    def test_batch_matches(self):
        rng = np.random.default_rng(5)
        values = rng.integers(-(1 << 23), 1 << 23, size=(6, 200))
        values[1] >>= 12
        values[2] >>= 21
        values[3, 50:] = 0
        soft = dec.scale_batch(values)
        for row in range(values.shape[0]):
            expected = dec.scale_symbols([int(value) & dec.MASK24 for value in values[row]])
            self.assertEqual(list(soft[row]), expected)


class Convolutional(unittest.TestCase):
    def test_impulse_response(self):
        pairs = [(1, 1), (1, 0), (1, 1), (1, 1), (0, 0), (0, 1), (1, 1)]
        expected = [bit for pair in pairs for bit in pair]
        self.assertEqual(dec.conv_encode([1], G0, G1, 0, 0), expected)
        inverted = [bit ^ (index & 1) for index, bit in enumerate(expected)]
        self.assertEqual(dec.conv_encode([1], G0, G1, 0, 1), inverted)
        self.assertEqual(dec.conv_encode([1], G0, G1, 0, 0, tail=False), expected[:2])

    def test_block_round_trip(self):
        generator = random.Random(11)
        for k, inv0, inv1 in ((1, 0, 0), (114, 0, 1), (238, 1, 0), (506, 1, 1)):
            bits = [generator.getrandbits(1) for _ in range(k)]
            symbols = dec.conv_encode(bits, G0, G1, inv0, inv1)
            self.assertEqual(len(symbols), 2 * (k + 6))
            soft = [-7 if symbol else 7 for symbol in symbols]
            self.assertEqual(dec.viterbi_block(soft, k, G0, G1, inv0, inv1), (bits, 0))

    def test_single_error_cost(self):
        bits = [random.Random(3).getrandbits(1) for _ in range(40)]
        soft = [-7 if symbol else 7 for symbol in dec.conv_encode(bits, G0, G1, 0, 1)]
        soft[31] = -soft[31]
        self.assertEqual(dec.viterbi_block(soft, 40, G0, G1, 0, 1), (bits, 7))

    def test_tie_decides_zero(self):
        outputs = dec.branch_outputs(G0, G1, 0, 0)
        metrics, decisions = dec.viterbi_step([0] * 64, 1, -1, outputs)
        for state in range(64):
            first = outputs[2 * state]
            self.assertEqual(decisions[state], 1 if first == (1, 0) else 0)
            self.assertEqual(metrics[state], 0 if first != (1, 1) and first != (0, 0) else 1)

    def test_batch_matches_block(self):
        rng = np.random.default_rng(7)
        bits = rng.integers(0, 2, size=(12, 60))
        rows = [noisy_soft(dec.conv_encode(list(row), G0, G1, 0, 1), rng) for row in bits]
        decoded, cost = dec.viterbi_batch(np.array(rows), 60, G0, G1, 0, 1)
        for index, row in enumerate(rows):
            expected_bits, expected_cost = dec.viterbi_block(row, 60, G0, G1, 0, 1)
            self.assertEqual(list(decoded[index]), expected_bits)
            self.assertEqual(int(cost[index]), expected_cost)

    def test_windows_follow_unbroken_stream(self):
        rng = np.random.default_rng(9)
        W, D, windows = 50, dec.VIT_DEPTH, 6
        source = [int(bit) for bit in rng.integers(0, 2, W * windows + D)]
        q = noisy_soft(dec.conv_encode(source, G0, G1, 0, 1, tail=False), rng)
        saved = None
        bits = []
        for window in range(windows):
            part = q[2 * W * window:2 * W * window + 2 * (W + D)]
            window_bits, cost, saved = dec.viterbi_window(part, W, D, G0, G1, 0, 1, saved)
            self.assertEqual(min(saved), 0)
            self.assertLessEqual(max(saved), 84)
            self.assertGreaterEqual(cost, 0)
            bits += window_bits
        self.assertEqual(bits, stream_reference(q, W, D, windows))
        errors = sum(a != b for a, b in zip(bits, source))
        self.assertLess(errors, len(bits) // 20)

    def test_noiseless_window_costs(self):
        bits = [random.Random(4).getrandbits(1) for _ in range(200)]
        soft = [-7 if symbol else 7 for symbol in dec.conv_encode(bits, G0, G1, 0, 1, tail=False)]
        first, cost, saved = dec.viterbi_window(soft[:2 * 164], 100, 64, G0, G1, 0, 1)
        self.assertEqual((first, cost), (bits[:100], 0))
        state = sum(bits[99 - shift] << (5 - shift) for shift in range(6))
        self.assertEqual(saved[state], 0)


class Ldpc(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        rng = np.random.default_rng(2026)
        cls.codes = {(n, m): dec.ldpc_make_code(n, m, rng) for n, m in ((1200, 600), (548, 274))}

    def test_code_shape(self):
        for (n, m), rows in self.codes.items():
            self.assertEqual(len(rows), m)
            columns = {}
            for row in rows:
                self.assertEqual(len(row), len(set(row)))
                self.assertLessEqual(len(row), dec.LDPC_DEGREE_MAX)
                for column in row:
                    columns.setdefault(column, set()).add(tuple(row))
            self.assertEqual(sorted(columns), list(range(n)))
            weights = [len(row) for row in rows]
            self.assertTrue(6 <= np.mean(weights) <= 8)
            pairs = set()
            for row in rows:
                for a in row:
                    for b in row:
                        if a < b:
                            self.assertNotIn((a, b), pairs, "4-cycle")
                            pairs.add((a, b))

    def test_round_trip(self):
        generator = random.Random(8)
        for (n, m), rows in self.codes.items():
            info = [generator.getrandbits(1) for _ in range(n - m)]
            bits = dec.ldpc_encode(info, rows, n, m)
            self.assertEqual(bits[:n - m], info)
            self.assertTrue(dec.ldpc_syndrome_zero(bits, rows))
            soft = [-2 if bit else 2 for bit in bits]
            self.assertEqual(dec.ldpc_decode(soft, rows, n, m, 20), (info, True, 1))

    def test_worked_row(self):
        self.assertEqual(dec.ldpc_decode([5, -3, 7], [[0, 1, 2]], 3, 1, 4), ([0, 0], True, 1))
        self.assertEqual(dec.ldpc_decode([4, -4, 6], [[0, 1, 2]], 3, 1, 3), ([0, 1], False, 3))
        self.assertEqual(dec.ldpc_decode([4, -4, 6], [[0, 1, 2]], 3, 1, 1), ([0, 1], False, 1))

    def test_corrects_errors(self):
        rng = np.random.default_rng(13)
        n, m = 548, 274
        rows = self.codes[(n, m)]
        info = [int(bit) for bit in rng.integers(0, 2, n - m)]
        bits = dec.ldpc_encode(info, rows, n, m)
        soft = [-3 if bit else 3 for bit in bits]
        for column in rng.choice(n, 30, replace=False):
            soft[column] = -soft[column]
        decoded, zero, iterations = dec.ldpc_decode(soft, rows, n, m, 20)
        self.assertEqual((decoded, zero), (info, True))
        self.assertGreater(iterations, 1)

    def test_batch_matches_scalar(self):
        rng = np.random.default_rng(17)
        n, m = 548, 274
        rows = self.codes[(n, m)]
        codewords = []
        for trial in range(10):
            info = [int(bit) for bit in rng.integers(0, 2, n - m)]
            codewords.append(dec.ldpc_encode(info, rows, n, m))
        signs = 1 - 2 * np.array(codewords)
        soft = np.clip(np.round(signs * 2.0 + rng.normal(0, 1.6, signs.shape)), -7, 7).astype(int)
        soft[:2] = np.clip(signs[:2] * 100 + rng.integers(-150, 60, (2, n)), -127, 127)
        hard, zero, iterations = dec.ldpc_decode_batch(soft, rows, n, m, 12)
        for trial in range(len(soft)):
            expected = dec.ldpc_decode([int(value) for value in soft[trial]], rows, n, m, 12)
            self.assertEqual((list(hard[trial, :n - m]), bool(zero[trial]),
                              int(iterations[trial])), expected)
        self.assertTrue(zero.any() and not zero.all())


if __name__ == "__main__":
    unittest.main()

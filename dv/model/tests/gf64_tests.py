import unittest

import numpy as np

from dv.model import gf64

VALUE_MAX = 63


def scalar_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a & 64:
            a ^= gf64.GF_POLY
    return product


def scalar_decode(rows, n, soft, iter_limit, saturate=True):
    """The min-max rule written out element by element, the other entries of a row combined
    one at a time in list order."""
    limit = VALUE_MAX if saturate else float("inf")
    posterior = []
    for j in range(n):
        costs = []
        for x in range(64):
            cost = 0
            for i in range(6):
                value = soft[6 * j + i]
                if (x >> (5 - i) & 1) != (value < 0):
                    cost += abs(value)
            costs.append(cost)
        posterior.append(costs)
    messages = [[[0] * 64 for _ in row] for row in rows]
    iterations = 0
    zero = False
    decisions = [0] * n

    while iterations < iter_limit and not zero:
        for r, row in enumerate(rows):
            extrinsic = []
            for e, (column, _) in enumerate(row):
                t = [posterior[column][x] - messages[r][e][x] for x in range(64)]
                low = min(t)
                extrinsic.append([min(value - low, limit) for value in t])
            u = []
            for e, (_, coef) in enumerate(row):
                vector = [None] * 64
                for x in range(64):
                    vector[scalar_mul(coef, x)] = extrinsic[e][x]
                u.append(vector)
            for e, (column, coef) in enumerate(row):
                combined = None
                for other in range(len(row)):
                    if other == e:
                        continue
                    if combined is None:
                        combined = list(u[other])
                        continue
                    combined = [min(max(combined[a], u[other][a ^ c]) for a in range(64))
                                for c in range(64)]
                message = [combined[scalar_mul(coef, x)] for x in range(64)]
                messages[r][e] = message
                total = [extrinsic[e][x] + message[x] for x in range(64)]
                low = min(total)
                posterior[column] = [min(value - low, limit) for value in total]
        iterations += 1
        decisions = [costs.index(0) for costs in posterior]
        zero = all(not _row_sum(row, decisions) for row in rows)
    return decisions, zero, iterations


def _row_sum(row, symbols):
    total = 0
    for column, coef in row:
        total ^= scalar_mul(coef, symbols[column])
    return total


def noisy_soft(bits, rng, amplitude=3.0, sigma=2.0):
    values = (1 - 2 * np.asarray(bits)) * amplitude + rng.normal(0, sigma, len(bits))
    soft = np.clip(np.round(values), -7, 7).astype(int)
    soft[soft == 0] = 1
    return [int(value) for value in soft]


class Field(unittest.TestCase):
    def test_tables(self):
        self.assertEqual(gf64.gf_exp(0), 1)
        self.assertEqual(gf64.gf_exp(6), 0b000011)
        self.assertEqual(gf64.gf_exp(63), 1)
        self.assertEqual(sorted(gf64.gf_exp(k) for k in range(63)), list(range(1, 64)))
        for a in range(1, 64):
            self.assertEqual(gf64.gf_exp(gf64.gf_log(a)), a)
            self.assertEqual(gf64.gf_mul(a, gf64.gf_inverse(a)), 1)
            for b in range(64):
                self.assertEqual(gf64.gf_mul(a, b), scalar_mul(a, b))

    def test_bits_and_entries(self):
        self.assertEqual(gf64.symbols_to_bits([0b100001, 0b010110]),
                         [1, 0, 0, 0, 0, 1, 0, 1, 0, 1, 1, 0])
        code = gf64.GfCode(3, 1, [[(0, 5), (2, 63)]])
        self.assertEqual(gf64.code_entries(code), [0 | 5 << 12, 2 | 1 << 11 | 63 << 12])
        again = gf64.code_from_entries(gf64.code_entries(code) + [7], 3, 1)
        self.assertEqual(again.rows, code.rows)


class Codes(unittest.TestCase):
    def test_standard_shapes(self):
        for n, m in gf64.STANDARD_CODES:
            code = gf64.make_code(n, m, seed=n)
            self.assertEqual((code.n, code.m, code.k, code.entries), (n, m, n - m, 4 * m))
            weights = np.count_nonzero(code.matrix, axis=0)
            self.assertTrue((weights == 2).all())
            self.assertTrue(all(len(row) == 4 for row in code.rows))
            # two columns never share both rows
            pairs = {tuple(np.nonzero(code.matrix[:, j])[0]) for j in range(n)}
            self.assertEqual(len(pairs), n)

    def test_random_shapes(self):
        for seed in range(4):
            code = gf64.make_random_code(120, 60, seed)
            weights = [len(row) for row in code.rows]
            self.assertTrue(2 <= min(weights) and max(weights) <= 8)
            self.assertLessEqual(code.entries, gf64.GF_ENTRIES_MAX)
            code.check()


class Encoding(unittest.TestCase):
    def test_encode_gives_zero_syndrome(self):
        rng = np.random.default_rng(1)
        codes = [gf64.make_code(n, m, seed=n) for n, m in gf64.STANDARD_CODES]
        codes += [gf64.make_random_code(40, 20, seed) for seed in range(3)]
        for code in codes:
            for _ in range(5):
                info = [int(symbol) for symbol in rng.integers(0, 64, code.k)]
                codeword = gf64.encode(code, info)
                self.assertEqual(codeword[:code.k], info)
                self.assertTrue(gf64.syndrome_zero(code, codeword))
                for column, symbol in ((0, 1), (code.n - 1, 33)):
                    broken = list(codeword)
                    broken[column] ^= symbol
                    self.assertFalse(gf64.syndrome_zero(code, broken))


class Decoding(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.codes = {(n, m): gf64.make_code(n, m, seed=n) for n, m in gf64.STANDARD_CODES}

    def test_noiseless_in_one_iteration(self):
        rng = np.random.default_rng(2)
        for code in self.codes.values():
            info = [int(symbol) for symbol in rng.integers(0, 64, code.k)]
            codeword = gf64.encode(code, info)
            bits = gf64.symbols_to_bits(codeword)
            for amplitude in (1, 7):
                soft = [-amplitude if bit else amplitude for bit in bits]
                decisions, zero, iterations = gf64.decode_fixed(code, soft, 20)
                self.assertEqual((decisions, zero, iterations), (codeword, True, 1))
                self.assertEqual(gf64.info_bits(code, decisions), bits[:6 * code.k])

    def test_known_errors(self):
        code = self.codes[(200, 100)]
        rng = np.random.default_rng(3)
        info = [int(symbol) for symbol in rng.integers(0, 64, code.k)]
        codeword = gf64.encode(code, info)
        soft = [-4 if bit else 4 for bit in gf64.symbols_to_bits(codeword)]

        # one wrong bit in each of ten symbols, soft values at the middle of the range
        for j in rng.choice(code.n, 10, replace=False):
            soft[6 * j + int(rng.integers(0, 6))] *= -1
        received = gf64.decode_fixed(code, soft, 1)[0]
        self.assertNotEqual(received, codeword)
        decisions, zero, iterations = gf64.decode_fixed(code, soft, 20)
        self.assertEqual((decisions, zero), (codeword, True))
        self.assertGreater(iterations, 1)

    def test_worked_row(self):
        # a single row 1 x(0) + 1 x(1) = 0 and a third column outside it
        code = gf64.GfCode(3, 1, [[(0, 1), (1, 1)]])
        soft = [3, 3, 3, 3, 3, -2] + [3, 3, 3, 3, 3, 3] + [-1, 2, 2, 2, 2, 2]
        decisions, zero, iterations = gf64.decode_fixed(code, soft, 5)
        # L(0) = (2, 0 at x = 0) and L(1) = (0 at x = 0, 3 at x = 1), so x(0) = 0 wins
        self.assertEqual((decisions, zero, iterations), ([0, 0, 32], True, 1))
        code = gf64.GfCode(3, 1, [[(0, 1), (1, 1)]])
        soft = [3, 3, 3, 3, 3, -4] + [3, 3, 3, 3, 3, 3] + [1] * 6
        self.assertEqual(gf64.decode_fixed(code, soft, 5), ([1, 1, 0], True, 1))

    def test_matches_scalar_rule(self):
        rng = np.random.default_rng(4)
        cases = [gf64.make_random_code(14, 7, seed, degree_max=5) for seed in range(3)]
        cases.append(gf64.make_code(16, 8, seed=5))
        for code in cases:
            info = [int(symbol) for symbol in rng.integers(0, 64, code.k)]
            bits = gf64.symbols_to_bits(gf64.encode(code, info))
            for sigma, limit in ((2.5, 3), (3.5, 4)):
                soft = noisy_soft(bits, rng, sigma=sigma)
                expected = scalar_decode(code.rows, code.n, soft, limit)
                self.assertEqual(gf64.decode_fixed(code, soft, limit), expected)
                llr = [value * 0.7 for value in soft]
                expected = scalar_decode(code.rows, code.n, llr, limit, saturate=False)
                self.assertEqual(gf64.decode_double(code, llr, limit), expected)

    def test_batch_matches_single(self):
        code = self.codes[(88, 44)]
        rng = np.random.default_rng(6)
        info = rng.integers(0, 64, (40, code.k))
        bits = gf64.symbols_to_bits_batch(gf64.encode_batch(code, info))
        soft = np.array([noisy_soft(row, rng, amplitude=2.0, sigma=1.6) for row in bits])
        decisions, zero, iterations = gf64.decode_fixed_batch(code, soft, 6)
        self.assertTrue(zero.any() and not zero.all())
        for frame in range(len(soft)):
            expected = gf64.decode_fixed(code, list(soft[frame]), 6)
            self.assertEqual((list(decisions[frame]), bool(zero[frame]),
                              int(iterations[frame])), expected)

    def test_double_and_fixed_agree(self):
        rng = np.random.default_rng(7)
        for code in self.codes.values():
            info = rng.integers(0, 64, (30, code.k))
            codewords = gf64.encode_batch(code, info)
            signs = 1 - 2 * gf64.symbols_to_bits_batch(codewords).astype(float)
            received = signs + rng.normal(0, 0.45, signs.shape)
            llr = 2 * received / 0.45 ** 2
            soft = np.clip(np.round(received * 4), -7, 7).astype(int)
            soft[soft == 0] = 1
            fixed = gf64.decode_fixed_batch(code, soft, 20)
            double = gf64.decode_double_batch(code, llr, 20)
            self.assertTrue(fixed[1].all() and double[1].all())
            self.assertTrue((fixed[0] == codewords).all())
            self.assertTrue((double[0] == codewords).all())

    def test_iteration_limit(self):
        code = self.codes[(96, 48)]
        rng = np.random.default_rng(8)
        soft = [int(value) for value in rng.choice([-1, 1], 6 * code.n)]
        decisions, zero, iterations = gf64.decode_fixed(code, soft, 3)
        self.assertEqual((zero, iterations, len(decisions)), (False, 3, code.n))

    def test_limits_refused(self):
        with self.assertRaises(ValueError):
            gf64.decode_fixed(gf64.GfCode(3, 1, [[(0, 1)]]), [1] * 18, 1)
        with self.assertRaises(ValueError):
            gf64.decode_fixed(gf64.GfCode(3, 1, [[(0, 1), (0, 2)]]), [1] * 18, 1)
        with self.assertRaises(ValueError):
            gf64.decode_fixed(gf64.GfCode(3, 1, [[(0, 1), (1, 2)]]), [8] * 18, 1)


if __name__ == "__main__":
    unittest.main()

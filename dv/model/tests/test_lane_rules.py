import unittest

import numpy as np

from dv.model import lane
from dv.model.codes import CodeSlot, CodeStore, random_code, team_lfsr_slot

MASK32 = (1 << 32) - 1
RATE = 1 << 30
LENGTH = 1023
MODULUS = LENGTH << 32


def ones(count=2):
    zero = np.zeros(lane.CHUNK, dtype=np.int64)
    return [(zero, zero)] * count


class Rules(unittest.TestCase):
    def setUp(self):
        self.codes = CodeStore()
        self.codes.load_ram(0, random_code(LENGTH, 11))
        self.codes.set_slot(0, CodeSlot(length=LENGTH))
        self.codes.load_ram(2048, random_code(LENGTH, 12))
        self.codes.set_slot(1, CodeSlot(ram_base=2048, length=LENGTH))
        self.codes.set_slot(2, team_lfsr_slot(LENGTH, 13))
        self.codes.set_slot(3, team_lfsr_slot(LENGTH, 14))
        self.rng = np.random.Generator(np.random.PCG64(5))

    def samples(self, count=2):
        return [(self.rng.integers(-8, 8, lane.CHUNK), self.rng.integers(-8, 8, lane.CHUNK))
                for _ in range(count)]

    def job(self, start, rate=RATE, **cfg):
        job = lane.Job(ch=3, chunk=77, cfg=lane.LaneCfg(code_len=LENGTH, **cfg))
        job.ctl.code_rate = rate
        job.ctl.carr_rate = 0x01234567
        job.dyn.nco.code_idx = start >> 32
        job.dyn.nco.code_frac = start & MASK32
        return job

    # end-of-chunk epoch wrap

    def test_end_wrap_without_boundary_advances_epoch_and_secondary(self):
        self.codes.load_secondary(3, 0, [0, 0, 0, 0, 1])
        start = MODULUS - 1024 * RATE + 5
        plain = self.job(start, int_len=2)
        coded = self.job(start, int_len=2, sec_len=[5, 0, 0, 0])
        coded.dyn.nco.sec_idx = [4, 0, 0, 0]
        samples = self.samples()
        result = lane.run_job(coded, samples, self.codes)
        reference = lane.run_job(plain, samples, self.codes)
        self.assertTrue(result.end_wrap)
        self.assertFalse(result.boundary)
        self.assertEqual(result.dyn.nco.epoch, 1)
        self.assertEqual(result.dyn.nco.sec_idx, [0, 0, 0, 0])
        self.assertEqual((result.dyn.nco.code_idx, result.dyn.nco.code_frac), (0, 5))
        np.testing.assert_array_equal(result.post, 0)
        np.testing.assert_array_equal(result.pre[0, lane.TAP_P], -reference.pre[0, lane.TAP_P])
        np.testing.assert_array_equal(result.dyn.sums, result.pre)

    def test_end_wrap_boundary_belongs_to_this_chunk(self):
        start = MODULUS - 1024 * RATE + 9
        job = self.job(start, int_len=1, sec_len=[4, 0, 0, 0])
        job.dyn.nco.sec_idx = [2, 0, 0, 0]
        job.dyn.sums[0] = self.rng.integers(-(1 << 20), 1 << 20, size=(lane.N_TAPS, 2))
        job.dyn.nco.saturated = [1, 0]
        job.dyn.nco.overrun = 1
        result = lane.run_job(job, self.samples(), self.codes)
        self.assertTrue(result.end_wrap)
        self.assertTrue(result.boundary)
        self.assertEqual((result.dump_chunk, result.offset), (78, 0))
        self.assertEqual((result.boundary_idx, result.boundary_frac), (0, 9))
        self.assertEqual(result.dump_sec_idx, [2, 0, 0, 0])
        self.assertEqual(result.dyn.nco.sec_idx, [3, 0, 0, 0])
        self.assertEqual(result.dyn.nco.epoch, 0)
        np.testing.assert_array_equal(result.dump_sums, job.dyn.sums + result.pre)
        self.assertEqual((result.dump_saturated, result.dump_overrun), ([1, 0], 1))
        np.testing.assert_array_equal(result.dyn.sums, 0)
        self.assertEqual((result.dyn.nco.saturated, result.dyn.nco.overrun), ([0, 0], 0))

    def test_wrap_one_sample_earlier_is_sample_1023(self):
        result = lane.run_job(self.job(MODULUS - 1023 * RATE, int_len=1), self.samples(),
                              self.codes)
        self.assertFalse(result.end_wrap)
        self.assertEqual((result.dump_chunk, result.offset), (77, 1023))
        self.assertTrue(result.post.any())

    # epoch and secondary-code alignment

    def aligned_job(self, start, int_len, epoch, epoch_delta):
        job = self.job(start, int_len=int_len, sec_len=[7, 0, 9, 3])
        job.dyn.nco.epoch = epoch
        job.dyn.nco.sec_idx = [1, 0, 8, 2]
        job.dyn.nco.saturated = [1, 1]
        job.dyn.nco.overrun = 1
        job.dyn.sums[:] = 12345
        job.ctl.sync_toggle = 1
        job.ctl.epoch_delta = epoch_delta
        job.ctl.sec_delta = [0xFFE, 0x005, 0x003, 0xFFF]
        return job

    def test_alignment_deltas_are_twos_complement_and_flags_clear(self):
        job = self.aligned_job(0, int_len=5, epoch=1, epoch_delta=0xFD)
        result = lane.run_job(job, self.samples(), self.codes)
        self.assertEqual(result.wrap, -1)
        self.assertEqual(result.dyn.nco.epoch, 3)
        self.assertEqual(result.dyn.nco.sec_idx, [6, 0, 2, 1])
        np.testing.assert_array_equal(result.dyn.sums, result.pre)
        self.assertEqual((result.dyn.nco.saturated, result.dyn.nco.overrun), ([0, 0], 0))
        self.assertEqual((result.dyn.nco.sync_toggle, result.dyn.nco.sync_pending), (1, 1))

        # the mark waits for the next dump, and only that dump carries it
        follow = self.continued(result, int_len=5, sec_len=[7, 0, 9, 3])
        follow.dyn.nco.epoch = 4
        first = lane.run_job(follow, self.samples(), self.codes)
        self.assertTrue(first.boundary)
        self.assertEqual(first.sync_applied, 1)
        again = self.continued(first, int_len=1)
        self.assertEqual(lane.run_job(again, self.samples(), self.codes).sync_applied, 0)

    def continued(self, result, **cfg):
        job = self.job(MODULUS - 100 * RATE, **cfg)
        job.dyn = result.dyn.copy()
        job.dyn.nco.code_idx = (MODULUS - 100 * RATE) >> 32
        job.dyn.nco.code_frac = 0
        job.ctl.sync_toggle = 1
        return job

    def test_alignment_applies_before_the_chunk_advance(self):
        job = self.aligned_job(MODULUS - 300 * RATE, int_len=4, epoch=0, epoch_delta=0xFF)
        result = lane.run_job(job, self.samples(), self.codes)
        self.assertTrue(result.boundary)
        self.assertEqual(result.offset, 300)
        self.assertEqual(result.dump_sec_idx, [6, 0, 2, 1])
        self.assertEqual(result.dyn.nco.sec_idx, [0, 0, 3, 2])
        np.testing.assert_array_equal(result.dump_sums, result.pre)
        self.assertEqual((result.dump_saturated, result.dump_overrun), ([0, 0], 0))
        self.assertEqual(result.sync_applied, 1)

    def test_no_alignment_while_toggles_agree(self):
        job = self.aligned_job(0, int_len=5, epoch=1, epoch_delta=0xFD)
        job.dyn.nco.sync_toggle = 1
        result = lane.run_job(job, self.samples(), self.codes)
        self.assertEqual(result.dyn.nco.epoch, 1)
        self.assertEqual(result.dyn.nco.sec_idx, [1, 0, 8, 2])
        self.assertEqual(result.dyn.nco.sync_pending, 0)

    # stream offset phase

    def omega(self, chunk, rate):
        return [(((chunk * 1024 * rate) % (1 << 48)) // (1 << 16) + n * (rate // (1 << 16)))
                % (1 << 32) for n in range(lane.CHUNK)]

    def test_offset_phase_depends_on_receiver_time_only(self):
        low, high = 0x7FFF_1234_ABCD, 0x8000_0000_FFFF
        for chunk in (0, 77, (1 << 32) - 3):
            for start in (0, MODULUS - 1):
                job = self.job(start, split=1, lobe_ratio=0)
                job.ctl.carr_rate = 0
                job.chunk = chunk
                job.if_rate_lo, job.if_rate_hi = low, high
                job.dyn.nco.carr_phase = 0
                job.dyn.nco.carr_cycles = 12345
                with self.subTest(chunk=chunk, start=start):
                    self.assertEqual(lane.wipeoff_phase(job, 0).tolist(), self.omega(chunk, low))
                    self.assertEqual(lane.wipeoff_phase(job, 1).tolist(), self.omega(chunk, high))

    def test_offset_phase_joins_across_chunks(self):
        rate = 0x0123_4567_89AB
        for chunk in (5, 1 << 20):
            end = (self.omega(chunk, rate)[-1] + (rate >> 16)) % (1 << 32)
            step = (self.omega(chunk + 1, rate)[0] - end) % (1 << 32)
            self.assertLessEqual(step, 1024)

    def test_single_lobe_pass_uses_the_low_rate(self):
        job = self.job(0)
        job.ctl.carr_rate = 0
        job.dyn.nco.carr_phase = 0
        job.if_rate_lo, job.if_rate_hi = 3 << 40, 5 << 40
        self.assertEqual(lane.wipeoff_phase(job, 0).tolist(), self.omega(77, 3 << 40))

    # state written back

    def test_lfsr_states_written_back(self):
        stale = [0x1111, 0x2222, 0x3333, 0x4444]
        capture = lambda result: (result.dyn.nco.code_idx - 2) % LENGTH  # noqa: E731

        job = self.job(1 << 40, data_en=1, pilot_slot0=2, data_slot0=0)
        job.dyn.lfsr = list(stale)
        result = lane.run_job(job, ones(), self.codes)
        self.assertEqual(result.dyn.lfsr, [self.codes.lfsr_state_at(2, capture(result)), 0,
                                           0x3333, 0x4444])

        job = self.job(1 << 40, data_en=0, pilot_slot0=0, data_slot0=3)
        job.dyn.lfsr = list(stale)
        self.assertEqual(lane.run_job(job, ones(), self.codes).dyn.lfsr, [0, 0, 0x3333, 0x4444])

        job = self.job(1 << 40, split=1, data_en=1, pilot_slot0=1, data_slot0=2,
                       pilot_slot1=3, data_slot1=0)
        job.dyn.lfsr = list(stale)
        result = lane.run_job(job, ones(), self.codes)
        self.assertEqual(result.dyn.lfsr, [0, self.codes.lfsr_state_at(2, capture(result)),
                                           self.codes.lfsr_state_at(3, capture(result)), 0])

        job = self.job(1 << 40, split=1, data_en=0, pilot_slot0=2, data_slot0=3,
                       pilot_slot1=1, data_slot1=3)
        job.dyn.lfsr = list(stale)
        result = lane.run_job(job, ones(), self.codes)
        self.assertEqual(result.dyn.lfsr, [self.codes.lfsr_state_at(2, capture(result)), 0, 0, 0])

    # integration flags

    def test_overrun_words_split_at_the_boundary(self):
        for words, before, after in (((0,), 1, 0), ((1,), 1, 1), ((2,), 0, 1), ((), 0, 0)):
            flags = [0] * 32
            for word in words:
                flags[word] = 1
            job = self.job(MODULUS - 40 * RATE, int_len=1)
            result = lane.run_job(job, self.samples(1), self.codes, [flags])
            with self.subTest(words=words):
                self.assertEqual(result.offset, 40)
                self.assertEqual((result.dump_overrun, result.dyn.nco.overrun), (before, after))
                self.assertEqual(result.chunk_overrun, int(bool(words)))

    def test_saturation_flag_per_lobe(self):
        job = self.job(0, split=1, lobe_ratio=3072)
        job.dyn.sums[0, lane.TAP_P, 0] = lane.SUM_MAX
        job.dyn.sums[1, lane.TAP_P, 0] = lane.SUM_MIN
        samples = [(np.full(lane.CHUNK, 7), np.full(lane.CHUNK, 7)),
                   (np.zeros(lane.CHUNK, dtype=np.int64), np.zeros(lane.CHUNK, dtype=np.int64))]
        result = lane.run_job(job, samples, self.codes)
        total = job.dyn.sums + result.pre
        expected = [int((total[lobe] > lane.SUM_MAX).any() or (total[lobe] < lane.SUM_MIN).any())
                    for lobe in range(2)]
        self.assertEqual(result.dyn.nco.saturated, expected)
        self.assertIn(1, expected)
        np.testing.assert_array_equal(result.dyn.sums, np.clip(total, lane.SUM_MIN, lane.SUM_MAX))


if __name__ == "__main__":
    unittest.main()

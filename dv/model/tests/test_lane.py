import unittest

import numpy as np

from dv.model import cases, lane
from dv.model.codes import CodeSlot, CodeStore, random_code
from dv.model.stimulus import pass_stream
from dv.model.tests import scalar_lane


class RandomJobs(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.case = cases.case_random(count=24, seed=7)

    def test_sums_match_scalar_rendering(self):
        for job, result in zip(self.case.jobs, self.case.results):
            samples = [None, None]
            for lobe in job.passes():
                samples[lobe], _ = self.case.samples(pass_stream(job, lobe), job.chunk)
            pre, post, wrap, boundary = scalar_lane.run(job, samples, self.case.codes)
            with self.subTest(chunk=job.chunk):
                self.assertEqual(wrap, result.wrap)
                self.assertEqual(boundary, result.boundary)
                np.testing.assert_array_equal(np.array(pre), result.pre)
                np.testing.assert_array_equal(np.array(post), result.post)

    def test_sums_saturate_and_flag(self):
        for job, result in zip(self.case.jobs, self.case.results):
            total = job.dyn.sums + result.pre if not (job.ctl.sync_toggle != job.dyn.nco.sync_toggle) \
                else result.pre
            expected = np.clip(total, -(1 << 31), (1 << 31) - 1)
            final = result.dump_sums if result.boundary else result.dyn.sums
            np.testing.assert_array_equal(expected, final)
            if result.boundary:
                np.testing.assert_array_equal(result.dyn.sums, result.post)


class StateAdvance(unittest.TestCase):
    def setUp(self):
        self.codes = CodeStore()
        self.codes.load_ram(0, random_code(1023, 1))
        self.codes.set_slot(0, CodeSlot(length=1023))
        self.zero = [(np.zeros(1024, dtype=np.int64), np.zeros(1024, dtype=np.int64))] * 2

    def job(self, code_idx, code_frac, code_rate, int_len=1, epoch=0):
        job = lane.Job(cfg=lane.LaneCfg(code_len=1023, int_len=int_len))
        job.ctl.code_rate = code_rate
        job.ctl.carr_rate = (-12345) & 0xFFFFFFFF
        job.dyn.nco.code_idx = code_idx
        job.dyn.nco.code_frac = code_frac
        job.dyn.nco.epoch = epoch
        job.dyn.nco.carr_phase = 0xFFFFF000
        job.dyn.nco.carr_cycles = 7
        return job

    def test_wrap_in_last_sample(self):
        rate = 1 << 30
        start = (1023 << 32) - 1023 * rate
        result = lane.run_job(self.job(start >> 32, start & 0xFFFFFFFF, rate), self.zero, self.codes)
        self.assertEqual(result.wrap, 1023)
        self.assertTrue(result.boundary)
        self.assertEqual(result.offset, 1023)

    def test_wrap_at_chunk_end_counts_in_chunk(self):
        rate = 1 << 30
        start = (1023 << 32) - 1024 * rate
        first = self.job(start >> 32, start & 0xFFFFFFFF, rate)
        first.chunk = 40
        result = lane.run_job(first, self.zero, self.codes)
        self.assertEqual(result.wrap, -1)
        self.assertTrue(result.end_wrap)
        self.assertTrue(result.boundary)
        self.assertEqual((result.dump_chunk, result.offset), (41, 0))
        self.assertEqual((result.dyn.nco.code_idx, result.dyn.nco.code_frac), (0, 0))
        np.testing.assert_array_equal(result.dyn.sums, 0)
        second = self.job(0, 0, rate)
        second.dyn = result.dyn
        self.assertEqual(lane.run_job(second, self.zero, self.codes).wrap, -1)

    def test_epoch_counts_to_integration_length(self):
        rate = 1 << 30
        start = (1023 << 32) - 10 * rate
        result = lane.run_job(self.job(start >> 32, start & 0xFFFFFFFF, rate, int_len=3, epoch=1),
                              self.zero, self.codes)
        self.assertFalse(result.boundary)
        self.assertEqual(result.dyn.nco.epoch, 2)

    def test_carrier_phase_is_64_bits(self):
        result = lane.run_job(self.job(0, 0, 1 << 28), self.zero, self.codes)
        total = (7 << 32) + 0xFFFFF000 - 1024 * 12345
        self.assertEqual((result.dyn.nco.carr_cycles << 32) | result.dyn.nco.carr_phase, total)

    def test_trig_table(self):
        self.assertEqual(lane.COS_TABLE[0], 31)
        self.assertEqual(lane.SIN_TABLE[0], 2)
        self.assertEqual(lane.COS_TABLE[16], -2)
        np.testing.assert_array_equal(lane.COS_TABLE[:32], -lane.COS_TABLE[32:])


if __name__ == "__main__":
    unittest.main()

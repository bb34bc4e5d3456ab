import unittest

from dv.model import loop
from dv.model.loop import (MODE_CODE_ONLY, MODE_COAST, MODE_FLL, MODE_OPEN, MODE_PLL,
                           MODE_SUBCARRIER, Loop)

def unit_gain(shift=22):
    """Gain field whose term is exactly e * 2^(22 - shift) with mantissa 1,024."""
    return shift << 11 | 1024


def loop_cfg(**changes):
    cfg = dict(dll_type=0, dll_norm=1, pll_type=1, loop_closed=1, dump_ms_log2=0,
               cn0_threshold=30, lobe_phase=0, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0,
               fll_k2=0, dll_k1=0, code_rate_nominal=1000, carrier_to_code=0, pli_threshold=0,
               sdll_k1=0, sc_half_period=0, dll_k2=0)
    cfg.update(changes)
    return cfg


def disc(ch=3, gen=1, split=1, code=0, pll=0, fll=0, sc=0, sp=0, code_lock=1, phase_lock=1,
         sc_offset=0, mode=MODE_CODE_ONLY, cfg=None):
    ctl = {"carr_rate": 0, "code_rate": 0, "sc_offset": sc_offset, "mode": mode,
           "sync_toggle": 1, "epoch_delta": 5, "sec_delta": [1, 2, 3, 4]}
    return {"ch": ch, "gen": gen, "chunk": 0, "offset": 0, "split": split, "code_disc": code,
            "pll_disc": pll, "fll_disc": fll, "sc_disc": sc, "sp_disc": sp, "cn0": 0,
            "code_lock": code_lock, "phase_lock": phase_lock, "prev_valid": 1, "null_disc": 0,
            "ctl": ctl, "cfg": cfg or loop_cfg()}


class Gains(unittest.TestCase):
    def test_unit_gain(self):
        self.assertEqual(loop.gain(unit_gain(22), 7), 7)
        self.assertEqual(loop.gain(unit_gain(22), -7), -7)
        self.assertEqual(loop.gain(unit_gain(23), -7), -3)
        self.assertEqual(loop.gain(unit_gain(23), 7), 4)
        self.assertEqual(loop.gain(unit_gain(24), -6), -1)
        self.assertEqual(loop.gain(unit_gain(24), -5), -1)
        self.assertEqual(loop.gain(unit_gain(24), 5), 1)
        self.assertEqual(loop.gain(unit_gain(12), 3), 3 << 10)


class Rounding(unittest.TestCase):
    def setUp(self):
        self.loop = Loop()
        self.loop.start(3, 1, 0, 1 << 28)

    def carrier_rate(self, w):
        self.loop.state[3].w = w
        self.loop.state[3].a = 0
        return loop.to_signed(self.loop.update(disc(split=0))["ctl"]["carr_rate"], 32)

    def test_carrier_rate_to_nearest(self):
        self.assertEqual(self.carrier_rate(0x8000), 1)
        self.assertEqual(self.carrier_rate(0x7FFF), 0)
        self.assertEqual(self.carrier_rate(-0x8000), 0)
        self.assertEqual(self.carrier_rate(-0x8001), -1)
        self.assertEqual(self.carrier_rate((5 << 16) + 0xC000), 6)

    def test_proportional_term_rounds_with_the_integrator(self):
        cfg = loop_cfg(pll_k1=unit_gain(6))
        self.loop.state[3].w = 0x4000
        update = self.loop.update(disc(split=0, pll=1, cfg=cfg))
        self.assertEqual(update["ctl"]["carr_rate"], 1)

    def test_code_aiding_to_nearest(self):
        cfg = loop_cfg(carrier_to_code=1 << 31)
        for w, code in ((1 << 16, 1001), (-1 << 16, 1000), (3 << 16, 1002), (-3 << 16, 999)):
            self.loop.state[3].w = w
            self.loop.state[3].a = 0
            update = self.loop.update(disc(split=0, cfg=cfg))
            self.assertEqual(update["ctl"]["code_rate"], code, w)

    def test_subcarrier_term_to_nearest(self):
        self.loop.state[3].mode = MODE_SUBCARRIER
        cfg = loop_cfg(sdll_k1=unit_gain(24), dll_k2=unit_gain(24))
        offsets = []
        for error in (2, -2, 1, -1, 3):
            update = self.loop.update(disc(sc=error, code=error, mode=MODE_SUBCARRIER, sc_offset=100,
                                           cfg=cfg))
            offsets.append((loop.to_signed(update["ctl"]["sc_offset"], 32),
                            update["ctl"]["code_rate"] - 1000))
        self.assertEqual(offsets, [(101, 1), (100, 0), (100, 0), (100, 0), (101, 1)])


class Aiding(unittest.TestCase):
    def setUp(self):
        self.loop = Loop()
        self.loop.start(3, 1, 5000, 1 << 28)
        self.loop.regs.aid_limit = 100

    def test_switch_on_moves_rate_out_of_integrator(self):
        self.loop.aid[3].rate = 4000
        self.loop.aid[3].valid = 1
        update = self.loop.update(disc(split=0))
        state = self.loop.state[3]
        self.assertEqual(state.w, (5000 - 4000) << 16)
        self.assertEqual(update["ctl"]["carr_rate"], 5000)
        self.assertEqual(state.aid_on, 1)
        self.assertEqual(state.aid_prev, 4000)
        self.assertEqual(update["ctl"]["mode"], MODE_PLL)

    def test_switch_off_restores_rate(self):
        self.loop.aid[3].rate = 4000
        self.loop.aid[3].valid = 1
        self.loop.update(disc(split=0))
        self.loop.aid[3].valid = 0
        self.loop.aid[3].rate = -7
        update = self.loop.update(disc(split=0))
        self.assertEqual(self.loop.state[3].w, 5000 << 16)
        self.assertEqual(update["ctl"]["carr_rate"], 5000)
        self.assertEqual(self.loop.state[3].aid_on, 0)
        self.assertEqual(self.loop.state[3].aid_prev, 4000)

    def test_jump_resets_to_aiding(self):
        cfg = loop_cfg(pll_k1=unit_gain(6), fll_k1=unit_gain(6))
        self.loop.aid[3].rate = 4000
        self.loop.aid[3].valid = 1
        self.loop.update(disc(split=0, cfg=cfg))
        self.loop.aid[3].rate = 4101
        update = self.loop.update(disc(split=0, pll=300, fll=40, cfg=cfg))
        self.assertEqual(self.loop.state[3].w, 0)
        self.assertEqual(self.loop.state[3].a, 0)
        self.assertEqual(update["ctl"]["carr_rate"], 4101)

    def test_step_within_limit_is_no_jump(self):
        self.loop.aid[3].rate = 4000
        self.loop.aid[3].valid = 1
        self.loop.update(disc(split=0))
        self.loop.aid[3].rate = 4100
        update = self.loop.update(disc(split=0))
        self.assertEqual(update["ctl"]["carr_rate"], 4100 + 1000)

    def test_sums_saturate(self):
        top = (1 << 31) - 1
        self.loop.aid[3].rate = top
        self.loop.aid[3].valid = 1
        self.loop.state[3].w = -(1 << 47)
        update = self.loop.update(disc(split=0))
        self.assertEqual(self.loop.state[3].w, -(1 << 47))
        self.assertEqual(update["ctl"]["carr_rate"], 0xFFFFFFFF)
        self.loop.state[3].w = (1 << 47) - 1
        update = self.loop.update(disc(split=0))
        self.assertEqual(update["ctl"]["carr_rate"], top)


class Monitor(unittest.TestCase):
    def setUp(self):
        self.loop = Loop()
        self.loop.start(3, 1, 0, 1 << 28)
        self.loop.aid[3].monitor = 1
        self.loop.state[3].mode = MODE_PLL
        self.loop.state[3].count = 20
        self.cfg = loop_cfg(pll_k1=unit_gain(22), pll_k2=unit_gain(22), pll_k3=unit_gain(22),
                            fll_k1=unit_gain(22), fll_k2=unit_gain(22), dll_k1=unit_gain(22))

    def test_phase_lock_loss_opens_pll(self):
        update = self.loop.update(disc(split=0, pll=10, fll=3, code=2, phase_lock=0,
                                       cfg=self.cfg))
        self.assertEqual(update["ctl"]["mode"], MODE_FLL)
        self.assertEqual(update["irq_lock"], 1)
        state = self.loop.state[3]
        self.assertEqual(state.a, 3)
        self.assertEqual(state.w, 6)
        self.assertEqual(update["ctl"]["carr_rate"], 0)
        self.assertEqual(update["ctl"]["code_rate"], 1002)
        self.assertEqual(state.count, 1)

    def test_grace_after_entering_tracking(self):
        self.loop.state[3].count = 18
        first = self.loop.update(disc(split=0, code_lock=0, phase_lock=0, cfg=self.cfg))
        second = self.loop.update(disc(split=0, code_lock=0, phase_lock=0, cfg=self.cfg))
        self.assertEqual(first["ctl"]["mode"], MODE_PLL)
        self.assertEqual(first["irq_lock"], 0)
        self.assertEqual(self.loop.state[3].count, 20)
        third = self.loop.update(disc(split=0, code_lock=0, phase_lock=0, cfg=self.cfg))
        self.assertEqual((second["ctl"]["mode"], third["ctl"]["mode"]), (MODE_PLL, MODE_COAST))
        self.assertEqual(third["irq_lock"], 1)
        self.assertEqual(self.loop.state[3].count, 1)

    def test_cn0_loss_coasts(self):
        self.loop.state[3].w = 80 << 16
        self.loop.state[3].w_avg = 77 << 16
        self.loop.state[3].a = 5
        update = self.loop.update(disc(split=0, pll=10, fll=3, code=2, code_lock=0,
                                       cfg=self.cfg))
        self.assertEqual(update["ctl"]["mode"], MODE_COAST)
        self.assertEqual(update["irq_lock"], 1)
        state = self.loop.state[3]
        self.assertEqual((state.a, state.w, state.w_avg), (5, 77 << 16, 77 << 16))
        self.assertEqual(update["ctl"]["carr_rate"], 77)
        self.assertEqual(update["ctl"]["code_rate"], 1000)

    def test_average_follows_w(self):
        for count, average in ((63, (1 << 16) - 1), (2, (1 << 21) - 1)):
            state = self.loop.state[3]
            state.w, state.w_avg, state.count = (64 << 16) - 1, 0, count
            self.loop.update(disc(split=0, cfg=self.cfg))
            self.assertEqual(state.w, (64 << 16) - 1)
            self.assertEqual(state.w_avg, average)

    def test_coast_on_aiding_and_timeout(self):
        self.loop.regs.coast_timeout = 3
        self.loop.aid[3].rate = 900
        self.loop.aid[3].valid = 1
        self.loop.state[3].aid_on = 1
        self.loop.state[3].aid_prev = 900
        modes = []
        for _ in range(3):
            update = self.loop.update(disc(split=0, code_lock=0, cfg=self.cfg))
            modes.append((update["ctl"]["mode"], update["irq_coast_timeout"],
                          update["ctl"]["carr_rate"]))
        self.assertEqual(modes, [(MODE_COAST, 0, 900), (MODE_COAST, 0, 900),
                                 (MODE_CODE_ONLY, 1, 900)])
        self.assertEqual(self.loop.regs.coast_total, 1)

    def test_recovery_closes_fll_then_pll(self):
        self.loop.state[3].mode = MODE_COAST
        self.loop.regs.flock_dumps = 2
        self.loop.regs.flock_threshold = 10
        first = self.loop.update(disc(split=0, fll=5, phase_lock=0, cfg=self.cfg))
        second = self.loop.update(disc(split=0, fll=11, phase_lock=1, cfg=self.cfg))
        third = self.loop.update(disc(split=0, fll=-10, cfg=self.cfg))
        fourth = self.loop.update(disc(split=0, fll=0, cfg=self.cfg))
        self.assertEqual([u["ctl"]["mode"] for u in (first, second, third, fourth)],
                         [MODE_FLL, MODE_FLL, MODE_FLL, MODE_PLL])
        self.assertEqual([u["irq_lock"] for u in (first, second, third, fourth)], [0, 0, 0, 0])

    def test_monitor_off_single_lobe_tracks_at_once(self):
        loop_unit = Loop()
        loop_unit.start(2, 0, 0, 0)
        update = loop_unit.update(disc(ch=2, gen=0, split=0, code_lock=0, phase_lock=0,
                                       sc_offset=-5))
        self.assertEqual(update["ctl"]["mode"], MODE_PLL)
        self.assertEqual(update["ctl"]["sc_offset"], -5)
        self.assertEqual(update["ctl"]["sync_toggle"], 1)
        self.assertEqual(update["ctl"]["sec_delta"], [1, 2, 3, 4])


class Sequencing(unittest.TestCase):
    def setUp(self):
        self.loop = Loop()
        self.loop.start(3, 1, 0, 1 << 28)
        self.loop.regs.settle_threshold = 100
        self.loop.regs.settle_dumps = 3
        self.cfg = loop_cfg(dll_k1=unit_gain(22), dll_k2=unit_gain(24), sdll_k1=unit_gain(6),
                            sc_half_period=21845, pll_k1=unit_gain(6))

    def test_settling_filter_and_switch(self):
        codes = [400, 80, 80, 80, 80]
        modes = []
        for value in codes:
            update = self.loop.update(disc(code=value, pll=50, sc_offset=1234, cfg=self.cfg))
            modes.append((update["ctl"]["mode"], update["ctl"]["sc_offset"],
                          update["ctl"]["code_rate"] - 1000, self.loop.state[3].count))
        # cf: 400, 380, 361, 343, 326, ... never below 100, so no settling yet
        self.assertEqual(modes[0], (MODE_CODE_ONLY, 1234, 400, 0))
        self.assertEqual(update["ctl"]["carr_rate"], 0)
        self.assertEqual(self.loop.state[3].cf, 326)
        self.assertEqual([mode[3] for mode in modes], [0, 0, 0, 0, 0])
        self.loop.state[3].cf = 0
        first = self.loop.update(disc(code=40, cfg=self.cfg))
        second = self.loop.update(disc(code=-40, cfg=self.cfg))
        third = self.loop.update(disc(code=40, sc_offset=99, cfg=self.cfg))
        self.assertEqual([first["ctl"]["mode"], second["ctl"]["mode"]],
                         [MODE_CODE_ONLY, MODE_CODE_ONLY])
        self.assertEqual(third["ctl"]["mode"], MODE_SUBCARRIER)
        self.assertEqual(third["ctl"]["sc_offset"], 0)
        self.assertEqual(self.loop.state[3].cf_valid, 0)
        self.assertEqual(self.loop.state[3].count, 0)

    def test_monitored_settling_waits_for_code_lock(self):
        self.loop.aid[3].monitor = 1
        self.loop.regs.settle_dumps = 1
        update = self.loop.update(disc(code=10, code_lock=0, cfg=self.cfg))
        self.assertEqual((update["ctl"]["mode"], self.loop.state[3].count), (MODE_CODE_ONLY, 1))
        update = self.loop.update(disc(code=10, code_lock=1, cfg=self.cfg))
        self.assertEqual(update["ctl"]["mode"], MODE_SUBCARRIER)

    def test_subcarrier_mode_gains(self):
        self.loop.state[3].mode = MODE_SUBCARRIER
        update = self.loop.update(disc(code=40, sc=3, pll=2, mode=MODE_SUBCARRIER,
                                       sc_offset=1000, cfg=self.cfg))
        self.assertEqual(update["ctl"]["code_rate"], 1000 + 10)
        self.assertEqual(update["ctl"]["sc_offset"], 1000 + (3 << 16))
        self.assertEqual(update["ctl"]["carr_rate"], 2)
        self.assertEqual(self.loop.state[3].w, 0)

    def test_side_peak_step_and_return(self):
        self.loop.state[3].mode = MODE_SUBCARRIER
        quarter = 21845 << 15
        half = 21845 << 16
        update = self.loop.update(disc(sc=1, sc_offset=quarter, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], quarter + (1 << 16) - half)
        update = self.loop.update(disc(sc=-1, sc_offset=-quarter, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], -quarter - (1 << 16) + half)
        self.assertEqual(self.loop.state[3].sp_events, 2)
        self.assertEqual(update["ctl"]["mode"], MODE_SUBCARRIER)
        update = self.loop.update(disc(sc=0, sc_offset=quarter + 1, cfg=self.cfg))
        self.assertEqual(update["ctl"]["mode"], MODE_CODE_ONLY)
        self.assertEqual(update["ctl"]["sc_offset"], quarter + 1 - half)
        self.assertEqual(self.loop.regs.sp_total, 3)
        self.assertEqual(self.loop.state[3].sp_steps, 3)
        self.assertEqual(self.loop.status(3) & 0xFFFF, MODE_CODE_ONLY | 3 << 4 | 3 << 8)

    def test_untrusted_code_estimate_defers_the_check(self):
        self.loop.state[3].mode = MODE_SUBCARRIER
        self.loop.regs.sp_threshold = 500
        quarter = 21845 << 15
        half = 21845 << 16
        update = self.loop.update(disc(sp=501, sc_offset=quarter + 10, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], quarter + 10)
        update = self.loop.update(disc(sp=-501, sc_offset=-quarter - 10, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], -quarter - 10)
        self.assertEqual(self.loop.state[3].sp_events, 0)
        update = self.loop.update(disc(sp=-500, sc_offset=quarter + 10, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], quarter + 10 - half)
        update = self.loop.update(disc(sp=500, sc_offset=10, cfg=self.cfg))
        self.assertEqual(update["ctl"]["sc_offset"], 10)
        self.assertEqual(self.loop.state[3].sp_events, 1)

    def test_check_off_without_half_period(self):
        self.loop.state[3].mode = MODE_SUBCARRIER
        cfg = dict(self.cfg, sc_half_period=0)
        update = self.loop.update(disc(sc=0, sc_offset=1 << 30, cfg=cfg))
        self.assertEqual(update["ctl"]["sc_offset"], 1 << 30)
        self.assertEqual(self.loop.state[3].sp_events, 0)


class NullUpdates(unittest.TestCase):
    def test_null_cases(self):
        loop_unit = Loop()
        self.assertEqual(loop_unit.update(disc())["ctl"]["mode"], MODE_CODE_ONLY)
        loop_unit.start(3, 1, 0, 0)
        self.assertEqual(loop_unit.update(disc(gen=2))["ctl"]["code_rate"], 0)
        self.assertEqual(loop_unit.update(disc(cfg=loop_cfg(loop_closed=0)))["ctl"]["mode"],
                         MODE_OPEN)
        self.assertEqual(loop_unit.state[3].mode, MODE_CODE_ONLY)
        self.assertEqual(loop_unit.status(3), MODE_CODE_ONLY)
        self.assertEqual(loop_unit.status(4), 0)


if __name__ == "__main__":
    unittest.main()

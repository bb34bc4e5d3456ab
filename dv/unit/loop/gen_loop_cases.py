#!/usr/bin/env python3
"""Operation lists with expected answers for the loop unit testbench, from the reference model."""

import argparse
import copy
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.loop import (Loop, MASK32, MODE_CODE_ONLY, MODE_COAST, MODE_FLL,  # noqa: E402
                        MODE_OPEN, MODE_PLL, MODE_SUBCARRIER, gain, saturate, to_signed)

GLOBAL_BASE = 0x0000
CHANNEL_FLAG = 0x8000
AID_RATE, AID_CTL, LOOP_STATUS = 0, 1, 2
SETTLE, FLOCK, COAST, SIDEPEAK, AID_LIMIT, EVENTS = range(6)


class SpecLoop(Loop):
    """The loop unit's closed update as doc/interface/loop.rst gives it, written apart from the
    reference model and run beside it, on the model's state, registers and start
    initialization."""

    def update(self, disc):
        state = self.state[disc["ch"]]
        cfg = disc["cfg"]
        ctl = dict(disc["ctl"])
        ctl["sec_delta"] = list(ctl["sec_delta"])
        out = {"ch": disc["ch"], "gen": disc["gen"], "write": 1, "ctl": ctl, "irq_lock": 0,
               "irq_coast_timeout": 0}
        if not state.started or disc["gen"] != state.gen or disc["null_disc"]:
            return out
        if not cfg["loop_closed"]:
            ctl["mode"] = MODE_OPEN
            return out
        regs, aid = self.regs, self.aid[disc["ch"]]
        split = bool(disc["split"])
        track = MODE_SUBCARRIER if split else MODE_PLL
        e_p, e_f, e_c, e_s, e_x = (to_signed(disc[name], 16) for name in (
            "pll_disc", "fll_disc", "code_disc", "sc_disc", "sp_disc"))
        sc = to_signed(ctl["sc_offset"], 32)
        valid, rate = aid.valid & 1, to_signed(aid.rate, 32)

        # 1. aiding monitor
        jump = valid and state.aid_on and abs(rate - state.aid_prev) > regs.aid_limit
        a0, w0, mean0 = state.a, state.w, state.w_avg
        if jump:
            a0, w0, mean0 = 0, 0, 0
        elif valid and not state.aid_on:
            w0 = saturate(state.w - rate * 2 ** 16, 48)
            mean0 = saturate(state.w_avg - rate * 2 ** 16, 48)
        elif state.aid_on and not valid:
            w0 = saturate(state.w + state.aid_prev * 2 ** 16, 48)
            mean0 = saturate(state.w_avg + state.aid_prev * 2 ** 16, 48)

        # 2. mode decision
        mode = state.mode
        if not aid.monitor:
            run = MODE_CODE_ONLY if split and mode == MODE_CODE_ONLY else track
        elif mode == MODE_CODE_ONLY:
            run = MODE_CODE_ONLY
        elif mode in (MODE_PLL, MODE_SUBCARRIER):
            if state.count < regs.pll_grace:
                run = track
            elif not disc["code_lock"]:
                run = MODE_COAST
            elif not disc["phase_lock"]:
                run = MODE_FLL
            else:
                run = track
        else:
            run = MODE_FLL if disc["code_lock"] else MODE_COAST
        lost = (mode in (MODE_PLL, MODE_SUBCARRIER) and run in (MODE_FLL, MODE_COAST)) or \
            (mode == MODE_FLL and run == MODE_COAST)
        n0 = state.count if run == mode else 0
        n1 = min(65535, n0 + 1)
        if run == MODE_COAST and mode != MODE_COAST:
            w0 = mean0

        # 3. carrier loop
        pll_on = run == track and not jump
        fll_on = run != MODE_COAST and not jump

        def p_term(name):
            return gain(cfg[name], e_p) if pll_on else 0

        def f_term(name):
            return gain(cfg[name], e_f) if fll_on else 0

        a1 = saturate(a0 + p_term("pll_k3") + f_term("fll_k2"), 48)
        w1 = saturate(w0 + (0 if run == MODE_COAST else a1) + p_term("pll_k2")
                      + f_term("fll_k1"), 48)
        residual = saturate((w1 + p_term("pll_k1") + (1 << 15)) >> 16, 32)
        carrier = saturate(rate + residual, 32) if valid else residual

        # 4. code loop
        dll_gain = cfg["dll_k2"] if split and run != MODE_CODE_ONLY else cfg["dll_k1"]
        dll = 0 if run == MODE_COAST else gain(dll_gain, e_c)
        aiding = (carrier * cfg["carrier_to_code"] + (1 << 31)) >> 32
        code = min((1 << 30) + (1 << 16), max(0, cfg["code_rate_nominal"] + aiding + dll))

        # 5. subcarrier loop and side-peak check
        offset, event = sc, False
        if split and run == MODE_SUBCARRIER:
            offset = saturate(sc + gain(cfg["sdll_k1"], e_s), 32)
            half = cfg["sc_half_period"]
            trusted = regs.sp_threshold == 0 or abs(e_x) <= regs.sp_threshold
            if half and trusted and abs(offset) > half << 15:
                offset += -(half << 16) if offset > 0 else half << 16
                event = True
        if event:
            state.sp_events = min(15, state.sp_events + 1)
            state.sp_steps = min(255, state.sp_steps + 1)
            regs.sp_total = min(65535, regs.sp_total + 1)

        # 6. counters and the next mode
        timed_out = False
        if run == MODE_CODE_ONLY:
            filtered = state.cf + ((e_c - state.cf) >> 4) if state.cf_valid else e_c
            quiet = abs(filtered) < regs.settle_threshold
            if quiet and n1 >= regs.settle_dumps and (disc["code_lock"] or not aid.monitor):
                next_mode = track
                state.count, state.cf_valid, state.sp_events = 0, 0, 0
                if split:
                    offset = 0
            else:
                next_mode = MODE_CODE_ONLY
                state.count, state.cf, state.cf_valid = n1 if quiet else 0, filtered, 1
        elif run == track:
            next_mode, state.count = track, n1
            if event and regs.sp_limit and state.sp_events == regs.sp_limit:
                next_mode, state.count, state.cf_valid = MODE_CODE_ONLY, 0, 0
        elif run == MODE_FLL:
            locked = abs(e_f) <= regs.flock_threshold
            if locked and n1 >= regs.flock_dumps:
                next_mode, state.count = track, 0
            else:
                next_mode, state.count = MODE_FLL, n1 if locked else 0
        elif regs.coast_timeout and n1 >= regs.coast_timeout:
            next_mode, state.count, state.cf_valid = MODE_CODE_ONLY, 0, 0
            regs.coast_total = min(65535, regs.coast_total + 1)
            timed_out = True
        else:
            next_mode, state.count = MODE_COAST, n1

        # 7. state and update
        state.a, state.w, state.mode = a1, w1, next_mode
        weight = 6
        if run == MODE_CODE_ONLY:
            weight = 0
        elif run == track:
            weight = next(k for k in range(7) if k == 6 or n1 < 2 << k)
        state.w_avg = mean0 + (w1 - mean0) // 2 ** weight
        state.aid_on = int(bool(valid))
        if valid:
            state.aid_prev = rate
        ctl.update(carr_rate=carrier & MASK32, code_rate=code, sc_offset=offset, mode=next_mode)
        out["irq_lock"], out["irq_coast_timeout"] = int(lost), int(timed_out)
        return out


def chan_addr(ch, word):
    return CHANNEL_FLAG + 16 * ch + word


def merge(old, data, strobe):
    for lane in range(4):
        if strobe >> lane & 1:
            old = (old & ~(0xFF << 8 * lane)) | (data & (0xFF << 8 * lane))
    return old & MASK32


class Bench:
    """The loop model behind its register port, writing one line per operation."""

    def __init__(self, seed, channels=8):
        self.rng = random.Random(seed)
        self.channels = channels
        self.lines = []
        self.reset()

    def reset(self):
        self.loop = SpecLoop(128)
        self.model = Loop(128)
        self.rate_written = [False] * 128
        self.ctl = {}
        self.gen = {}

    def do_reset(self):
        self.reset()
        self.lines.append("X")

    def reset_mid_update(self, disc, delay, addr):
        # the request is abandoned, so the model never sees the set
        self.reset()
        self.lines.append("Y %s %x %x %x" % (self.disc_fields(disc), delay, addr,
                                            self.reg_read_value(addr)))

    # register port

    def global_word(self, word):
        words = self.loop.regs.words()
        return words[word] if word < len(words) else None

    def reg_read_value(self, addr):
        if addr & CHANNEL_FLAG:
            ch, word = (addr >> 4) & 0x7F, addr & 0xF
            if (addr >> 11) & 0xF:
                return None
            aid = self.loop.aid[ch]
            if word == AID_RATE:
                return aid.rate & MASK32 if self.rate_written[ch] else 0
            if word == AID_CTL:
                return aid.ctl_word()
            if word == LOOP_STATUS:
                return self.loop.status(ch)
            return None
        return self.global_word(addr)

    def write(self, addr, data, strobe=0xF):
        regs = self.loop.regs
        err = 0
        if addr & CHANNEL_FLAG:
            ch, word = (addr >> 4) & 0x7F, addr & 0xF
            aid = self.loop.aid[ch]
            if (addr >> 11) & 0xF or word not in (AID_RATE, AID_CTL):
                err = 1
            elif word == AID_RATE:
                old = aid.rate & MASK32 if self.rate_written[ch] else 0
                aid.rate = merge(old, data, strobe)
                self.rate_written[ch] = True
            elif strobe & 1:
                aid.valid, aid.monitor = data & 1, (data >> 1) & 1
        elif addr > EVENTS:
            err = 1
        else:
            value = merge(self.global_word(addr), data, strobe)
            if addr == SETTLE:
                regs.settle_threshold, regs.settle_dumps = value & 0xFFFF, value >> 16
            elif addr == FLOCK:
                regs.flock_threshold, regs.flock_dumps = value & 0xFFFF, value >> 16
            elif addr == COAST:
                regs.coast_timeout, regs.pll_grace = value & 0xFFFF, value >> 16
            elif addr == SIDEPEAK:
                regs.sp_limit, regs.sp_threshold = value & 0xF, (value >> 16) & 0x7FFF
            elif addr == AID_LIMIT:
                regs.aid_limit = value
            elif strobe:
                regs.sp_total, regs.coast_total = 0, 0
        self.lines.append("W %x %x %x %x" % (addr, data & MASK32, strobe, err))

    def read(self, addr):
        value = self.reg_read_value(addr)
        err = int(value is None)
        self.lines.append("R %x %x %x" % (addr, 0 if err else value, err))

    # loop requests

    def init(self, ch, gen, carr, code):
        out = self.loop.start(ch, gen, carr & MASK32, code & MASK32)
        self.model.start(ch, gen, carr & MASK32, code & MASK32)
        self.ctl[ch] = dict(out["ctl"])
        self.gen[ch] = gen
        self.lines.append("I %x %x %x %x %s" % (ch, gen, carr & MASK32, code & MASK32,
                                                 self.expect(out)))

    def expect(self, out):
        ctl = out["ctl"]
        sec = 0
        for index, value in enumerate(ctl["sec_delta"]):
            sec |= (value & 0xFFF) << (12 * index)
        return "%x %x %x %x %x %x %x %x %x" % (
            ctl["mode"], ctl["carr_rate"] & MASK32, ctl["code_rate"] & MASK32,
            ctl["sc_offset"] & MASK32, ctl["sync_toggle"], ctl["epoch_delta"] & 0xFF, sec,
            out["irq_lock"], out["irq_coast_timeout"])

    def disc_fields(self, disc):
        ctl, cfg = disc["ctl"], disc["cfg"]
        sec = 0
        for index, value in enumerate(ctl["sec_delta"]):
            sec |= (value & 0xFFF) << (12 * index)
        values = [disc["ch"], disc["gen"], disc["split"], disc["null_disc"], disc["code_lock"],
                  disc["phase_lock"], disc["pll_disc"] & 0xFFFF, disc["fll_disc"] & 0xFFFF,
                  disc["code_disc"] & 0xFFFF, disc["sc_disc"] & 0xFFFF, disc["sp_disc"] & 0xFFFF,
                  sec, ctl["epoch_delta"] & 0xFF, ctl["sync_toggle"], ctl["mode"],
                  ctl["sc_offset"] & MASK32, ctl["code_rate"] & MASK32, ctl["carr_rate"] & MASK32,
                  cfg["loop_closed"], cfg["pll_k1"], cfg["pll_k2"], cfg["pll_k3"], cfg["fll_k1"],
                  cfg["fll_k2"], cfg["dll_k1"], cfg["dll_k2"], cfg["sdll_k1"],
                  cfg["sc_half_period"], cfg["code_rate_nominal"] & MASK32,
                  cfg["carrier_to_code"] & MASK32]
        return " ".join("%x" % value for value in values)

    def make_disc(self, ch, cfg, split, **fields):
        ctl = dict(self.ctl.get(ch, random_ctl(self.rng)))
        ctl["sec_delta"] = list(ctl["sec_delta"])
        disc = dict(ch=ch, gen=self.gen.get(ch, 0), split=split, null_disc=0, code_lock=1,
                    phase_lock=1, pll_disc=0, fll_disc=0, code_disc=0, sc_disc=0, sp_disc=0,
                    ctl=ctl, cfg=cfg)
        disc.update(fields)
        return disc

    def dump(self, disc, meet=None):
        # the reference model answers the same set with the same registers
        self.model.regs = copy.deepcopy(self.loop.regs)
        self.model.aid[disc["ch"]] = copy.deepcopy(self.loop.aid[disc["ch"]])
        expected = self.model.update(copy.deepcopy(disc))
        # the scheduler writes the update's ctl, and the next dump carries it back
        out = self.loop.update(disc)
        if self.expect(out) != self.expect(expected) \
                or self.loop.status(disc["ch"]) != self.model.status(disc["ch"]):
            raise SystemExit("loop cases: the closed update and the reference model differ on "
                             "channel %d: %s against %s" % (disc["ch"], self.expect(out),
                                                            self.expect(expected)))
        if out["gen"] == self.gen.get(disc["ch"]):
            self.ctl[disc["ch"]] = dict(out["ctl"])
        if meet is None:
            self.lines.append("D %s %s" % (self.disc_fields(disc), self.expect(out)))
            return out
        addr, data, strobe = meet
        before = len(self.lines)
        self.write(addr, data, strobe)
        err = self.lines.pop(before).split()[-1]
        self.lines.append("M %s %x %x %x %s %s" % (self.disc_fields(disc), addr, data & MASK32,
                                                    strobe, self.expect(out), err))
        return out


# stimulus helpers

def signed16(rng, scale=32767):
    return rng.randint(-scale, scale)


def random_gain(rng, low_shift, high_shift):
    return (rng.randint(low_shift, high_shift) << 11) | rng.randint(0, 2047)


def random_cfg(rng, closed=1):
    return dict(loop_closed=closed, pll_k1=random_gain(rng, 4, 12),
                pll_k2=random_gain(rng, 10, 18), pll_k3=random_gain(rng, 16, 31),
                fll_k1=random_gain(rng, 8, 16), fll_k2=random_gain(rng, 14, 24),
                dll_k1=random_gain(rng, 12, 22), dll_k2=random_gain(rng, 14, 24),
                sdll_k1=random_gain(rng, 6, 16),
                sc_half_period=rng.choice([21845, 32768, 10923, rng.randint(1, 65535)]),
                code_rate_nominal=rng.choice([107374182, 536870912, rng.getrandbits(30)]),
                carrier_to_code=rng.choice([2788230, 36860000, rng.getrandbits(32)]))


def random_ctl(rng):
    return dict(sec_delta=[rng.getrandbits(12) for _ in range(4)], epoch_delta=rng.getrandbits(8),
                sync_toggle=rng.getrandbits(1), mode=rng.randint(0, 5),
                sc_offset=rng.getrandbits(32), code_rate=rng.getrandbits(30),
                carr_rate=rng.getrandbits(32))


def random_rate(rng):
    return rng.choice([rng.randint(-(1 << 31), (1 << 31) - 1), rng.randint(-(1 << 20), 1 << 20),
                       (1 << 31) - 1, -(1 << 31)])


# scenarios

def scenario_single(bench):
    rng = bench.rng
    cfgs = {}
    for ch in range(4):
        bench.init(ch, rng.randint(0, 3), random_rate(rng), rng.getrandbits(30))
        cfgs[ch] = random_cfg(rng)
    for _ in range(200):
        ch = rng.randrange(4)
        cfg = dict(cfgs[ch])
        cfg["loop_closed"] = rng.choice([1, 1, 1, 1, 0])
        fields = dict(pll_disc=signed16(rng), fll_disc=signed16(rng), code_disc=signed16(rng),
                      sc_disc=signed16(rng), sp_disc=signed16(rng),
                      code_lock=rng.getrandbits(1), phase_lock=rng.getrandbits(1))
        if rng.random() < 0.05:
            fields["null_disc"] = 1
        if rng.random() < 0.05:
            fields["gen"] = (bench.gen[ch] + 1) % 4
        bench.dump(bench.make_disc(ch, cfg, 0, **fields))
    # a channel that was never started
    bench.dump(bench.make_disc(9, random_cfg(bench.rng), 0, pll_disc=100))


def settle_run(bench, ch, cfg, split, dumps, start_error=12000, **extra):
    rng = bench.rng
    error = start_error
    for _ in range(dumps):
        error = int(error * 0.8)
        fields = dict(code_disc=error + rng.randint(-200, 200), fll_disc=signed16(rng, 800),
                      pll_disc=signed16(rng, 3000), sc_disc=signed16(rng, 3000),
                      sp_disc=signed16(rng, 500))
        fields.update(extra)
        bench.dump(bench.make_disc(ch, cfg, split, **fields))


def scenario_split(bench):
    rng = bench.rng
    bench.write(SETTLE, 0x0006_0400)
    bench.write(SIDEPEAK, 0x1000_0003)
    cfg = random_cfg(rng)
    cfg["sc_half_period"] = 21845
    cfg["sdll_k1"] = (14 << 11) | 1500
    bench.init(1, 2, random_rate(rng), 107374182)
    bench.read(chan_addr(1, LOOP_STATUS))
    # code-only pull-in, then subcarrier tracking
    settle_run(bench, 1, cfg, 1, 30)
    bench.read(chan_addr(1, LOOP_STATUS))
    for _ in range(40):
        bench.dump(bench.make_disc(1, cfg, 1, code_disc=signed16(rng, 300),
                                   sc_disc=signed16(rng, 6000), pll_disc=signed16(rng, 2000),
                                   fll_disc=signed16(rng, 300), sp_disc=signed16(rng, 1000)))
    # the SDLL walks toward a side peak and is stepped back, until the channel gives up
    for _ in range(12):
        bench.dump(bench.make_disc(1, cfg, 1, sc_disc=32767, code_disc=signed16(rng, 300)))
        bench.read(chan_addr(1, LOOP_STATUS))
    bench.read(EVENTS)
    # an envelope off the prompt defers the check
    settle_run(bench, 1, cfg, 1, 30)
    for value in (0x2000, -0x2000, 0x1000, -0x1000, 0x1001, -0x1001, 0x7FFF, 0):
        bench.dump(bench.make_disc(1, cfg, 1, sp_disc=value, sc_disc=20000))
    bench.read(chan_addr(1, LOOP_STATUS))
    # side-peak check off and limit off
    cfg_off = dict(cfg, sc_half_period=0)
    for _ in range(8):
        bench.dump(bench.make_disc(1, cfg_off, 1, sc_disc=32767, sp_disc=0x7FFF))
    bench.write(SIDEPEAK, 0x0000_0000)
    for _ in range(20):
        bench.dump(bench.make_disc(1, cfg, 1, sc_disc=32767, sp_disc=signed16(rng)))
    bench.read(chan_addr(1, LOOP_STATUS))
    bench.read(EVENTS)
    bench.write(EVENTS, 0, 0x0)
    bench.read(EVENTS)
    bench.write(EVENTS, 0, 0x8)
    bench.read(EVENTS)
    # a second split channel of another signal, and a single-lobe channel beside them
    cfg2 = random_cfg(rng)
    cfg2["sc_half_period"] = 32768
    bench.init(5, 0, random_rate(rng), 536870912)
    bench.init(6, 3, random_rate(rng), 536870912)
    cfg6 = random_cfg(rng)
    bench.write(SIDEPEAK, 0x0800_0002)
    for _ in range(60):
        ch = rng.choice([5, 6])
        bench.dump(bench.make_disc(ch, cfg2 if ch == 5 else cfg6, int(ch == 5),
                                   code_disc=signed16(rng, 1500), sc_disc=signed16(rng),
                                   sp_disc=signed16(rng, 4000), pll_disc=signed16(rng),
                                   fll_disc=signed16(rng, 2000)))
    bench.read(chan_addr(5, LOOP_STATUS))
    bench.read(chan_addr(6, LOOP_STATUS))


def scenario_aiding(bench):
    rng = bench.rng
    bench.write(FLOCK, 0x0004_0100)
    bench.write(COAST, 12)
    bench.write(SETTLE, 0x0003_1000)
    bench.write(AID_LIMIT, 1 << 22)
    cfg = random_cfg(rng)
    bench.init(2, 1, 0x0123_4567, 107374182)
    bench.write(chan_addr(2, AID_RATE), 0x0120_0000)
    bench.write(chan_addr(2, AID_CTL), 3)
    bench.read(chan_addr(2, AID_RATE))
    bench.read(chan_addr(2, AID_CTL))
    settle_run(bench, 2, cfg, 0, 6, start_error=3000)
    bench.read(chan_addr(2, LOOP_STATUS))

    def track(count, **fields):
        for _ in range(count):
            base = dict(pll_disc=signed16(rng, 2000), fll_disc=signed16(rng, 200),
                        code_disc=signed16(rng, 500))
            base.update(fields)
            bench.dump(bench.make_disc(2, cfg, 0, **base))

    track(10)
    # aiding moves slowly, then jumps
    for step in range(6):
        bench.write(chan_addr(2, AID_RATE), 0x0120_0000 + step * 0x1000)
        track(1)
    bench.write(chan_addr(2, AID_RATE), 0x0920_0000)
    track(2)
    bench.write(chan_addr(2, AID_RATE), 0x0110_0000)
    track(1)
    # phase lock lost: FLL, then frequency lock brings the PLL back
    track(3, phase_lock=0)
    track(6, phase_lock=0, fll_disc=signed16(rng, 0x80))
    bench.read(chan_addr(2, LOOP_STATUS))
    track(3)
    # C/N0 lost: coast on aiding, recover through the FLL
    track(5, code_lock=0, phase_lock=0)
    bench.read(chan_addr(2, LOOP_STATUS))
    track(5, phase_lock=0, fll_disc=signed16(rng, 0x40))
    track(4)
    # aiding off while locked, then a long coast without aiding times out
    bench.write(chan_addr(2, AID_CTL), 2)
    track(3)
    track(14, code_lock=0)
    bench.read(chan_addr(2, LOOP_STATUS))
    bench.read(EVENTS)
    settle_run(bench, 2, cfg, 0, 5, start_error=2000)
    # aiding back on while locked
    bench.write(chan_addr(2, AID_RATE), 0xFEDC_0000, 0xC)
    bench.write(chan_addr(2, AID_CTL), 3)
    track(4)
    # an aiding write in the same cycle as the take of a set of the channel
    disc = bench.make_disc(2, cfg, 0, pll_disc=200, fll_disc=20, code_disc=30)
    bench.dump(disc, meet=(chan_addr(2, AID_RATE), 0x0200_0000, 0xF))
    track(2)
    disc = bench.make_disc(2, cfg, 0, pll_disc=-200, fll_disc=-20, code_disc=-30)
    bench.dump(disc, meet=(chan_addr(2, AID_CTL), 2, 0x1))
    track(2)
    disc = bench.make_disc(2, cfg, 0, pll_disc=50)
    bench.dump(disc, meet=(chan_addr(2, AID_RATE), 0x0000_0055, 0x1))
    bench.dump(bench.make_disc(2, cfg, 0, pll_disc=50), meet=(chan_addr(2, AID_CTL), 3, 0xF))
    track(3)
    # a global register write meeting a set of another channel
    bench.init(3, 0, 0, 107374182)
    bench.dump(bench.make_disc(3, cfg, 0, pll_disc=7), meet=(COAST, 3, 0x3))
    track(2)
    # monitor on a split channel
    cfg_split = random_cfg(rng)
    bench.init(4, 2, random_rate(rng), 107374182)
    bench.write(chan_addr(4, AID_CTL), 2)
    settle_run(bench, 4, cfg_split, 1, 6, start_error=2000)
    for lock, phase in ((1, 1), (1, 0), (1, 0), (0, 0), (0, 0), (1, 1), (1, 1), (1, 1), (1, 1),
                        (1, 1), (1, 1), (0, 1), (0, 1), (0, 1), (0, 1)):
        bench.dump(bench.make_disc(4, cfg_split, 1, code_lock=lock, phase_lock=phase,
                                   fll_disc=signed16(rng, 0x80), sc_disc=signed16(rng, 2000),
                                   pll_disc=signed16(rng, 3000), code_disc=signed16(rng, 400)))
    bench.read(chan_addr(4, LOOP_STATUS))


def scenario_regs(bench):
    rng = bench.rng
    for addr in list(range(8)) + [0x3FF, 0x7FFF]:
        bench.read(addr)
    for ch in (0, 1, 77, 127):
        for word in range(4):
            bench.read(chan_addr(ch, word))
    bench.read(chan_addr(3, 15))
    bench.read(0x8800 + 3)
    for addr in range(6):
        bench.write(addr, rng.getrandbits(32), rng.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0]))
        bench.read(addr)
    bench.write(6, 1)
    bench.write(0x100, 1)
    bench.write(chan_addr(5, LOOP_STATUS), 1)
    bench.write(chan_addr(5, 7), 1)
    bench.write(0x8800 + 1, 1)
    for ch in (0, 5, 127):
        bench.write(chan_addr(ch, AID_RATE), rng.getrandbits(32), rng.choice([0x3, 0xF, 0x8]))
        bench.read(chan_addr(ch, AID_RATE))
        bench.write(chan_addr(ch, AID_RATE), rng.getrandbits(32), 0x6)
        bench.read(chan_addr(ch, AID_RATE))
        bench.write(chan_addr(ch, AID_CTL), rng.getrandbits(32), rng.choice([0xF, 0x2, 0x1]))
        bench.read(chan_addr(ch, AID_CTL))
    # register traffic between the requests of a started channel
    cfg = random_cfg(rng)
    bench.init(5, 1, random_rate(rng), 536870912)
    for _ in range(30):
        choice = rng.random()
        if choice < 0.3:
            bench.write(chan_addr(5, rng.choice([AID_RATE, AID_CTL])), rng.getrandbits(32),
                        rng.getrandbits(4))
        elif choice < 0.5:
            bench.read(chan_addr(5, rng.choice([AID_RATE, AID_CTL, LOOP_STATUS])))
        bench.dump(bench.make_disc(5, cfg, rng.getrandbits(1), pll_disc=signed16(rng, 4000),
                                   fll_disc=signed16(rng, 1000), code_disc=signed16(rng, 2000),
                                   code_lock=rng.getrandbits(1), phase_lock=rng.getrandbits(1)))
    # core resets in the middle of closed updates, each followed by a read in its first cycle
    bench.write(SETTLE, 0x1234_5678)
    for delay, addr in ((0, SETTLE), (7, chan_addr(5, AID_RATE)), (15, chan_addr(5, LOOP_STATUS))):
        bench.init(5, 2, random_rate(rng), 536870912)
        bench.write(chan_addr(5, AID_RATE), rng.getrandbits(32))
        bench.reset_mid_update(bench.make_disc(5, cfg, 1, pll_disc=300, code_disc=-700), delay,
                               addr)
    # a core reset clears every register and forgets the start
    bench.do_reset()
    for addr in range(6):
        bench.read(addr)
    for word in range(3):
        bench.read(chan_addr(5, word))
    bench.dump(bench.make_disc(5, cfg, 0, pll_disc=100))


def scenario_random(bench):
    rng = bench.rng
    channels = list(range(0, 128, 17))
    cfgs = {ch: random_cfg(rng) for ch in channels}
    splits = {ch: rng.getrandbits(1) for ch in channels}
    for ch in channels:
        bench.init(ch, rng.randint(0, 3), random_rate(rng), rng.getrandbits(30))
    bench.write(SETTLE, 0x0004_0C00)
    bench.write(FLOCK, 0x0003_0400)
    bench.write(COAST, 20)
    bench.write(SIDEPEAK, 0x1800_0004)
    bench.write(AID_LIMIT, 1 << 24)
    for _ in range(900):
        ch = rng.choice(channels)
        choice = rng.random()
        if choice < 0.02:
            bench.init(ch, (bench.gen[ch] + 1) % 4, random_rate(rng), rng.getrandbits(30))
            continue
        if choice < 0.07:
            bench.write(chan_addr(ch, AID_RATE), (bench.loop.aid[ch].rate
                                                  + rng.randint(-(1 << 25), 1 << 25)) & MASK32,
                        rng.choice([0xF, 0xF, 0x3]))
            continue
        if choice < 0.10:
            bench.write(chan_addr(ch, AID_CTL), rng.getrandbits(2))
            continue
        if choice < 0.13:
            bench.read(chan_addr(ch, rng.choice([AID_RATE, AID_CTL, LOOP_STATUS])))
            continue
        if choice < 0.14:
            bench.read(EVENTS)
            continue
        fields = dict(pll_disc=signed16(rng, 6000), fll_disc=signed16(rng, 1500),
                      code_disc=signed16(rng, 5000), sc_disc=signed16(rng, 20000),
                      sp_disc=signed16(rng, 8000), code_lock=int(rng.random() < 0.85),
                      phase_lock=int(rng.random() < 0.8))
        if rng.random() < 0.03:
            fields["null_disc"] = 1
        if rng.random() < 0.03:
            fields["gen"] = (bench.gen[ch] + 2) % 4
        meet = None
        if rng.random() < 0.05:
            meet = (chan_addr(ch, rng.choice([AID_RATE, AID_CTL])), rng.getrandbits(32),
                    rng.getrandbits(4))
        bench.dump(bench.make_disc(ch, cfgs[ch], splits[ch], **fields), meet=meet)
    for ch in channels:
        bench.read(chan_addr(ch, LOOP_STATUS))
    bench.read(EVENTS)


def scenario_extremes(bench):
    """Rates, offsets and aiding at their limits, so every clamp of the closed update acts."""
    rng = bench.rng
    cfg = random_cfg(rng)
    cfg.update(pll_k1=(4 << 11) | 2047, pll_k2=(4 << 11) | 2047, pll_k3=(8 << 11) | 2047,
               fll_k1=(4 << 11) | 2047, fll_k2=(8 << 11) | 2047, dll_k1=(0 << 11) | 2047,
               dll_k2=(0 << 11) | 2047, sdll_k1=(0 << 11) | 2047, sc_half_period=0)
    edges = [(1 << 31) - 1, -(1 << 31), (1 << 30), -(1 << 30), 0]
    for index, carr in enumerate(edges):
        ch = 20 + index
        bench.init(ch, index & 3, carr, rng.getrandbits(30))
        for aid in ((1 << 31) - 1, -(1 << 31), 0):
            bench.write(chan_addr(ch, AID_RATE), aid & MASK32)
            bench.write(chan_addr(ch, AID_CTL), rng.choice([0, 1, 1]))
            for sign in (1, -1, 1, 1, -1, -1):
                bench.dump(bench.make_disc(ch, cfg, rng.getrandbits(1), pll_disc=sign * 32767,
                                           fll_disc=sign * 32767, code_disc=sign * 32767,
                                           sc_disc=sign * 32767, sp_disc=0))
    # subcarrier offsets driven into both limits, then stepped by the widest half period
    bench.init(30, 1, 0, 536870912)
    cfg_sc = dict(cfg, sc_half_period=65535)
    settle_cfg = dict(cfg_sc)
    bench.write(SETTLE, 0x0000_7FFF)
    bench.dump(bench.make_disc(30, settle_cfg, 1))
    for sign in [1] * 12 + [-1] * 24 + [1] * 6:
        bench.dump(bench.make_disc(30, cfg, 1, sc_disc=sign * 32767))
    for sign in [1] * 6 + [-1] * 6:
        bench.dump(bench.make_disc(30, cfg_sc, 1, sc_disc=sign * 32767))
    for ch in (20, 21, 30):
        bench.read(chan_addr(ch, LOOP_STATUS))


SCENARIOS = dict(single=scenario_single, split=scenario_split, aiding=scenario_aiding,
                 regs=scenario_regs, random=scenario_random, extremes=scenario_extremes)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(SCENARIOS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    bench = Bench(args.seed)
    SCENARIOS[args.case](bench)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "ops.txt").write_text("\n".join(bench.lines) + "\nE\n")
    modes = [line.split()[31] for line in bench.lines if line.startswith("D ")]
    print("loop cases: %d operations, %d sets, %d in subcarrier mode, %d in pll mode, "
          "%d in code-only mode" % (len(bench.lines), len(modes),
                                    modes.count("%x" % MODE_SUBCARRIER),
                                    modes.count("%x" % MODE_PLL),
                                    modes.count("%x" % MODE_CODE_ONLY)))


if __name__ == "__main__":
    main()

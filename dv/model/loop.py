"""Bit-exact loop unit: closed, null and start updates of the loop section.

API for other models (the dump-level generator among them):

* ``Loop(channels, combiner)`` holds the per-channel state, the global loop registers
  (``Loop.regs``, a ``LoopRegs``) and the per-channel aiding registers (``Loop.aid[ch]``,
  an ``AidRegs``). Change them between calls as the host would between updates.
* ``Loop.start(ch, gen, carr_rate, code_rate)`` is the start initialization and returns its
  update. It also clears the combiner's state of the channel.
* ``Loop.update(disc)`` takes one discriminator set (the dict that ``Combiner.process``
  returns) and returns the NCO update ``{"ch", "gen", "write", "ctl", "irq_lock",
  "irq_coast_timeout"}``.
* ``Loop.status(ch)`` is the LOOP_STATUS register.
"""

from dataclasses import dataclass

MODE_OPEN, MODE_CODE_ONLY, MODE_FLL, MODE_PLL, MODE_SUBCARRIER, MODE_COAST = range(6)

MASK32 = (1 << 32) - 1
AVERAGE_SHIFT = 6


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gain(field_value, error):
    shift = (field_value >> 11) & 0x1F
    mantissa = field_value & 0x7FF
    product = mantissa * error
    if shift <= 12:
        return product << (12 - shift)
    return (product + (1 << (shift - 13))) >> (shift - 12)


@dataclass
class LoopRegs:
    """Global loop registers, with their reset values."""

    settle_threshold: int = 0x0800
    settle_dumps: int = 0x0010
    flock_threshold: int = 0x0200
    flock_dumps: int = 0x0008
    coast_timeout: int = 0x03E8
    pll_grace: int = 0x0014
    sp_limit: int = 3
    sp_threshold: int = 0
    aid_limit: int = MASK32
    sp_total: int = 0
    coast_total: int = 0

    def words(self):
        """Register values at byte offsets 0x00 to 0x14 of the global loop range."""
        return [self.settle_threshold | self.settle_dumps << 16,
                self.flock_threshold | self.flock_dumps << 16,
                self.coast_timeout | self.pll_grace << 16,
                self.sp_limit | self.sp_threshold << 16,
                self.aid_limit,
                self.sp_total | self.coast_total << 16]


@dataclass
class AidRegs:
    """Per-channel AID_RATE and AID_CTL."""

    rate: int = 0
    valid: int = 0
    monitor: int = 0

    def ctl_word(self):
        return (self.valid & 1) | (self.monitor & 1) << 1


@dataclass
class LoopState:
    w: int = 0
    a: int = 0
    w_avg: int = 0
    gen: int = 0
    started: bool = False
    mode: int = MODE_CODE_ONLY
    aid_on: int = 0
    aid_prev: int = 0
    cf: int = 0
    cf_valid: int = 0
    count: int = 0
    sp_events: int = 0
    sp_steps: int = 0


def tracking_mode(split):
    return MODE_SUBCARRIER if split else MODE_PLL


def decide_mode(state, split, monitor, code_lock, phase_lock, grace=0):
    """Mode C of an update and whether it loses lock."""
    mode = state.mode
    target = tracking_mode(split)
    if not monitor:
        chosen = MODE_CODE_ONLY if split and mode == MODE_CODE_ONLY else target
    elif mode == MODE_CODE_ONLY:
        chosen = MODE_CODE_ONLY
    elif mode in (MODE_PLL, MODE_SUBCARRIER) and state.count < grace:
        chosen = target
    elif mode in (MODE_PLL, MODE_SUBCARRIER):
        chosen = MODE_COAST if not code_lock else (MODE_FLL if not phase_lock else target)
    elif mode == MODE_FLL:
        chosen = MODE_COAST if not code_lock else MODE_FLL
    else:
        chosen = MODE_COAST if not code_lock else MODE_FLL
    lost = (mode in (MODE_PLL, MODE_SUBCARRIER) and chosen in (MODE_FLL, MODE_COAST)) \
        or (mode == MODE_FLL and chosen == MODE_COAST)
    return chosen, lost


def side_peak_step(sc, e_s, e_x, cfg, regs):
    """Subcarrier-delay offset after the SDLL and the side-peak check, and the event."""
    s1 = saturate(sc + gain(cfg.get("sdll_k1", 0), e_s), 32)
    half = cfg.get("sc_half_period", 0) & 0xFFFF
    trusted = regs.sp_threshold == 0 or abs(e_x) <= regs.sp_threshold
    if half == 0 or not trusted:
        return s1, False
    step = half << 16
    quarter = half << 15
    if s1 > quarter:
        return s1 - step, True
    if s1 < -quarter:
        return s1 + step, True
    return s1, False


class Loop:
    def __init__(self, channels=128, combiner=None):
        self.state = [LoopState() for _ in range(channels)]
        self.aid = [AidRegs() for _ in range(channels)]
        self.regs = LoopRegs()
        self.combiner = combiner

    def start(self, channel, gen, carr_rate, code_rate):
        carr_rate = to_signed(carr_rate, 32)
        self.state[channel] = LoopState(w=carr_rate << 16, a=0, w_avg=carr_rate << 16, gen=gen,
                                        started=True)
        if self.combiner is not None:
            self.combiner.clear(channel)
        ctl = {"carr_rate": carr_rate & MASK32, "code_rate": code_rate & MASK32,
               "sc_offset": 0, "mode": MODE_CODE_ONLY, "sync_toggle": 0, "epoch_delta": 0,
               "sec_delta": [0, 0, 0, 0]}
        return {"ch": channel, "gen": gen, "write": 1, "ctl": ctl, "irq_lock": 0,
                "irq_coast_timeout": 0}

    def status(self, channel):
        state = self.state[channel]
        if not state.started:
            return 0
        return (state.mode & 7) | (state.aid_on << 3) | (state.sp_events << 4) \
            | (state.sp_steps << 8) | ((state.count & 0xFFFF) << 16)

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

        regs = self.regs
        aid = self.aid[disc["ch"]]
        split = bool(disc.get("split", 0))
        target = tracking_mode(split)
        e_p = to_signed(disc["pll_disc"], 16)
        e_f = to_signed(disc["fll_disc"], 16)
        e_c = to_signed(disc["code_disc"], 16)
        e_s = to_signed(disc.get("sc_disc", 0), 16)
        e_x = to_signed(disc.get("sp_disc", 0), 16)
        sc = to_signed(ctl["sc_offset"], 32)
        valid = aid.valid & 1
        rate = to_signed(aid.rate, 32)

        # aiding monitor
        switch_on = valid and not state.aid_on
        switch_off = state.aid_on and not valid
        jump = valid and state.aid_on and abs(rate - state.aid_prev) > (regs.aid_limit & MASK32)
        a0, w0, v0 = state.a, state.w, state.w_avg
        if jump:
            a0, w0, v0 = 0, 0, 0
        elif switch_on:
            w0 = saturate(state.w - rate * (1 << 16), 48)
            v0 = saturate(state.w_avg - rate * (1 << 16), 48)
        elif switch_off:
            w0 = saturate(state.w + state.aid_prev * (1 << 16), 48)
            v0 = saturate(state.w_avg + state.aid_prev * (1 << 16), 48)

        # mode decision
        chosen, lost = decide_mode(state, split, aid.monitor & 1, disc["code_lock"],
                                   disc["phase_lock"], regs.pll_grace)
        count0 = state.count if chosen == state.mode else 0
        if chosen == MODE_COAST and state.mode != MODE_COAST:
            w0 = v0

        # carrier loop
        def pll(field_name):
            return gain(cfg[field_name], e_p) if chosen == target and not jump else 0

        def fll(field_name):
            return gain(cfg[field_name], e_f) if chosen != MODE_COAST and not jump else 0

        a1 = saturate(a0 + pll("pll_k3") + fll("fll_k2"), 48)
        hold = 0 if chosen == MODE_COAST else a1
        w1 = saturate(w0 + hold + pll("pll_k2") + fll("fll_k1"), 48)
        residual = saturate((w1 + pll("pll_k1") + (1 << 15)) >> 16, 32)
        carrier = saturate(rate + residual, 32) if valid else residual

        # code loop
        code_gain = cfg.get("dll_k2", 0) if split and chosen != MODE_CODE_ONLY else cfg["dll_k1"]
        dll = 0 if chosen == MODE_COAST else gain(code_gain, e_c)
        aiding = (carrier * (cfg["carrier_to_code"] & MASK32) + (1 << 31)) >> 32
        code = min((1 << 30) + (1 << 16), max(0, (cfg["code_rate_nominal"] & MASK32) + aiding
                                                + dll))

        # subcarrier loop and side-peak check
        offset, event = sc, False
        if split and chosen == MODE_SUBCARRIER:
            offset, event = side_peak_step(sc, e_s, e_x, cfg, regs)
        if event:
            state.sp_events = min(15, state.sp_events + 1)
            state.sp_steps = min(255, state.sp_steps + 1)
            regs.sp_total = min(65535, regs.sp_total + 1)

        # mode counters and the next mode
        timed_out = False
        if chosen == MODE_CODE_ONLY:
            filtered = state.cf + ((e_c - state.cf) >> 4) if state.cf_valid else e_c
            quiet = abs(filtered) < regs.settle_threshold
            count1 = min(65535, count0 + 1) if quiet else 0
            locked = disc["code_lock"] or not aid.monitor & 1
            if quiet and count1 >= regs.settle_dumps and locked:
                next_mode = target
                state.count, state.cf_valid, state.sp_events = 0, 0, 0
                if split:
                    offset = 0
            else:
                next_mode = MODE_CODE_ONLY
                state.count, state.cf, state.cf_valid = count1, filtered, 1
        elif chosen == target:
            next_mode = target
            state.count = min(65535, count0 + 1)
            if event and regs.sp_limit and state.sp_events == regs.sp_limit:
                next_mode = MODE_CODE_ONLY
                state.count, state.cf_valid = 0, 0
        elif chosen == MODE_FLL:
            locked = abs(e_f) <= regs.flock_threshold
            count1 = min(65535, count0 + 1) if locked else 0
            if locked and count1 >= regs.flock_dumps:
                next_mode, state.count = target, 0
            else:
                next_mode, state.count = MODE_FLL, count1
        else:
            count1 = min(65535, count0 + 1)
            if regs.coast_timeout and count1 >= regs.coast_timeout:
                next_mode = MODE_CODE_ONLY
                state.count, state.cf_valid = 0, 0
                regs.coast_total = min(65535, regs.coast_total + 1)
                timed_out = True
            else:
                next_mode, state.count = MODE_COAST, count1

        state.a, state.w = a1, w1
        if chosen == MODE_CODE_ONLY:
            shift = 0
        elif chosen == target:
            shift = min(AVERAGE_SHIFT, min(65535, count0 + 1).bit_length() - 1)
        else:
            shift = AVERAGE_SHIFT
        state.w_avg = v0 + ((w1 - v0) >> shift)
        state.mode = next_mode
        state.aid_on = int(bool(valid))
        if valid:
            state.aid_prev = rate
        ctl["carr_rate"] = carrier & MASK32
        ctl["code_rate"] = code
        ctl["sc_offset"] = offset
        ctl["mode"] = next_mode
        out["irq_lock"] = int(lost)
        out["irq_coast_timeout"] = int(timed_out)
        return out

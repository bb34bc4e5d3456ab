"""Bit-exact loop unit: closed, null and start updates of the loop section."""

from dataclasses import dataclass

MODE_OPEN, MODE_CODE_ONLY, MODE_FLL, MODE_PLL, MODE_SUBCARRIER, MODE_COAST = range(6)


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gain(field, error):
    shift = (field >> 11) & 0x1F
    mantissa = field & 0x7FF
    product = mantissa * error
    return product << (12 - shift) if shift <= 12 else product >> (shift - 12)


@dataclass
class LoopState:
    w: int = 0
    a: int = 0
    gen: int = 0
    started: bool = False


class Loop:
    def __init__(self, channels=128, combiner=None):
        self.state = [LoopState() for _ in range(channels)]
        self.combiner = combiner

    def start(self, channel, gen, carr_rate, code_rate):
        carr_rate = to_signed(carr_rate, 32)
        self.state[channel] = LoopState(w=carr_rate << 16, a=0, gen=gen, started=True)
        if self.combiner is not None:
            self.combiner.clear(channel)
        ctl = {"carr_rate": carr_rate & 0xFFFFFFFF, "code_rate": code_rate & 0xFFFFFFFF,
               "sc_offset": 0, "mode": MODE_CODE_ONLY, "sync_toggle": 0, "epoch_delta": 0,
               "sec_delta": [0, 0, 0, 0]}
        return {"ch": channel, "gen": gen, "write": 1, "ctl": ctl}

    def update(self, disc):
        state = self.state[disc["ch"]]
        cfg = disc["cfg"]
        ctl = dict(disc["ctl"])
        if not state.started or disc["gen"] != state.gen or disc["null_disc"]:
            return {"ch": disc["ch"], "gen": disc["gen"], "write": 1, "ctl": ctl}
        if not cfg["loop_closed"]:
            ctl["mode"] = MODE_OPEN
            return {"ch": disc["ch"], "gen": disc["gen"], "write": 1, "ctl": ctl}

        phase_error = to_signed(disc["pll_disc"], 16)
        frequency_error = to_signed(disc["fll_disc"], 16)
        code_error = to_signed(disc["code_disc"], 16)
        a = saturate(state.a + gain(cfg["pll_k3"], phase_error) + gain(cfg["fll_k2"], frequency_error), 48)
        w = saturate(state.w + a + gain(cfg["pll_k2"], phase_error)
                     + gain(cfg["fll_k1"], frequency_error), 48)
        carrier = saturate((w + gain(cfg["pll_k1"], phase_error)) >> 16, 32)
        aid = (carrier * (cfg["carrier_to_code"] & 0xFFFFFFFF)) >> 32
        code = min(1 << 30, max(0, (cfg["code_rate_nominal"] & 0xFFFFFFFF) + aid
                                + gain(cfg["dll_k1"], code_error)))
        state.a, state.w = a, w
        ctl["carr_rate"] = carrier & 0xFFFFFFFF
        ctl["code_rate"] = code
        ctl["mode"] = MODE_PLL
        return {"ch": disc["ch"], "gen": disc["gen"], "write": 1, "ctl": ctl}

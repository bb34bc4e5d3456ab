"""Bit-exact combiner: discriminators, detectors and dump records of the combiner section."""

from dataclasses import dataclass

from .lane import N_TAPS, TAP_E, TAP_L, TAP_P

ATAN_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)
MASK32 = (1 << 32) - 1


def sat16(value):
    return max(-32768, min(32767, value))


def wrap16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def block_shift(values):
    magnitude = 0
    for value in values:
        magnitude |= value ^ (value >> 63)
    if magnitude == 0:
        return 0
    return max(0, magnitude.bit_length() - 1 - 14)


def div(numerator, denominator):
    if denominator == 0:
        return 0
    quotient = min((abs(numerator) << 15) // denominator, 32767)
    return -quotient if numerator < 0 else quotient


def cordic(p0, p1):
    """Angle (binary, 16 bits) and magnitude of the scaled prompt."""
    if p0 < 0:
        x, y, z = -4 * p0, -4 * p1, -32768
    else:
        x, y, z = 4 * p0, 4 * p1, 0
    for i, step in enumerate(ATAN_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        z = wrap16(z)
    return z, (x * 39797) >> 18


def fold(angle):
    if angle >= 16384:
        return angle - 32768
    if angle < -16384:
        return angle + 32768
    return angle


def lg(value):
    if value == 0:
        return 0
    top = value.bit_length() - 1
    return 256 * top + (((value << 8) >> top) & 0xFF)


def code_discriminator(sums, cfg):
    k = cfg["dump_ms_log2"]
    early, late, prompt = sums[0][TAP_E], sums[0][TAP_L], sums[0][TAP_P]
    if cfg["dll_type"] == 0:
        group = [early[0], early[1], late[0], late[1]]
    else:
        group = [early[0] - late[0], early[1] - late[1], prompt[0], prompt[1]]
    if cfg["dll_norm"]:
        shift = block_shift(group)
        c0, c1, c2, c3 = (value >> shift for value in group)
    else:
        c0, c1, c2, c3 = (sat16(value >> (9 + k)) for value in group)
    if cfg["dll_type"] == 0:
        numerator = c0 * c0 + c1 * c1 - c2 * c2 - c3 * c3
        denominator = c0 * c0 + c1 * c1 + c2 * c2 + c3 * c3
    else:
        numerator = c0 * c2 + c1 * c3
        denominator = c2 * c2 + c3 * c3
    if cfg["dll_norm"]:
        return div(numerator, denominator)
    return sat16(numerator >> 15)


@dataclass
class ChannelState:
    seq: int = 0
    theta_prev: int = 0
    mean: int = 0
    variance: int = 0
    lock_filter: int = 0
    count: int = 0
    gen: int = 0
    cleared: bool = True


class Combiner:
    """Per-channel detector state and the processing of one dump at a time, in order."""

    def __init__(self, channels=128):
        self.state = [ChannelState() for _ in range(channels)]

    def clear(self, channel):
        self.state[channel] = ChannelState(gen=self.state[channel].gen)

    def process(self, dump):
        """Discriminator set (disc_t fields) and record beats of one dump."""
        cfg = dump["cfg"]
        state = self.state[dump["ch"]]
        first = state.cleared or state.gen != dump["gen"]
        seq = 0 if first else state.seq
        sums = dump["sums"]
        out = {"code_disc": 0, "pll_disc": 0, "fll_disc": 0, "sc_disc": 0, "cn0": 0,
               "phase_lock": 0, "code_lock": 0, "prev_valid": 0, "null_disc": 0}

        if dump["split"]:
            state.count = 0
            out["null_disc"] = 1
        else:
            k = cfg["dump_ms_log2"]
            out["code_disc"] = code_discriminator(sums, cfg)
            prompt = sums[0][TAP_P]
            shift = block_shift(list(prompt))
            p0, p1 = prompt[0] >> shift, prompt[1] >> shift
            theta, magnitude = cordic(p0, p1)
            envelope = min(65535, (magnitude << shift) >> (9 + k))
            lock = div(p0 * p0 - p1 * p1, p0 * p0 + p1 * p1)

            restart = first or state.count == 0
            if restart:
                state.mean = envelope * 256
                state.variance = 0
                state.lock_filter = lock
                state.count = 0

            costas = cfg["pll_type"] == 0
            out["pll_disc"] = fold(theta) if costas else theta
            if not restart:
                step = wrap16(theta - state.theta_prev)
                out["fll_disc"] = fold(step) if costas else step
                out["prev_valid"] = 1

            delta = envelope * 256 - state.mean
            state.mean += delta >> 4
            error = sat16(delta >> 4)
            state.variance += (error * error - state.variance) >> 4
            x = 2 * lg(state.mean) - lg(state.variance) - 256 * (9 + k)
            out["cn0"] = min(65535, max(0, ((x * 49321) >> 14) + 7680))

            state.lock_filter = wrap16(state.lock_filter + ((lock - state.lock_filter) >> 4))
            state.count = min(16, state.count + 1)
            if state.count >= 16:
                pli_threshold = wrap16(cfg["pli_threshold"])
                out["phase_lock"] = int(state.lock_filter > pli_threshold)
                out["code_lock"] = int((out["cn0"] >> 8) >= cfg["cn0_threshold"])
            state.theta_prev = theta

        state.seq = (seq + 1) & 0xFFFF
        state.gen = dump["gen"]
        state.cleared = False

        disc = {"ch": dump["ch"], "gen": dump["gen"], "chunk": dump["chunk"],
                "offset": dump["offset"], "ctl": dump["ctl"], "cfg": cfg, **out}
        return disc, record_beats(dump, out, seq)


def record_beats(dump, out, seq):
    saturated = dump["saturated"]
    if isinstance(saturated, (list, tuple)):
        saturated = int(any(saturated))
    flags = (dump["split"] & 1) | ((dump["overrun"] & 1) << 1) | ((1 if saturated else 0) << 2) \
        | ((dump["sync_applied"] & 1) << 3)
    header = 1 | (dump["ch"] << 8) | (dump["gen"] << 16) | (8 << 18) | (seq << 22) | (flags << 56)
    sample = dump["chunk"] * 1024 + dump["offset"]
    beats = [header | ((sample & ((1 << 42) - 1)) << 64)]
    ctl = dump["ctl"]
    beat = (out["code_disc"] & 0xFFFF) | ((out["pll_disc"] & 0xFFFF) << 16) \
        | ((out["fll_disc"] & 0xFFFF) << 32) | ((out["sc_disc"] & 0xFFFF) << 48) \
        | (out["cn0"] << 64) | (out["phase_lock"] << 80) | (out["code_lock"] << 81) \
        | ((ctl["mode"] & 7) << 82) | (out["prev_valid"] << 85) | (out["null_disc"] << 86) \
        | ((ctl["sc_offset"] & MASK32) << 96)
    beats.append(beat)
    for lobe in range(2):
        taps = [(dump["sums"][lobe][tap][0] & MASK32) | ((dump["sums"][lobe][tap][1] & MASK32) << 32)
                for tap in range(N_TAPS)]
        for pair in range(3):
            beats.append(taps[2 * pair] | (taps[2 * pair + 1] << 64))
    return beats


def record_word(beats):
    """A record's beats as one integer, beat 0 in the low bits."""
    word = 0
    for position, beat in enumerate(beats):
        word |= beat << (128 * position)
    return word

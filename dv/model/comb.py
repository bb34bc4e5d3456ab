"""Bit-exact combiner: discriminators, detectors and dump records of the combiner section."""

from dataclasses import dataclass

from .lane import N_TAPS, TAP_DP, TAP_E, TAP_L, TAP_P, TAP_VE, TAP_VL

ATAN_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)
LG_TABLE = (0, 358, 696, 1016, 1319, 1607, 1882, 2145, 2396, 2637, 2869, 3092, 3307, 3514, 3715,
            3908, 4096)
GL_TABLE = (4096, 3160, 2396, 1789, 1319, 962, 696, 501, 358, 256, 182, 129, 92, 65, 46, 33, 23, 16,
            12, 8, 6, 4, 3, 2, 1, 1, 1, 1, 0, 0, 0, 0, 0)
MASK32 = (1 << 32) - 1
POWER_MAX = (1 << 22) - 1
SYM_QUAD = 1 << 15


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
    """Angle of a scaled pair, 16-bit binary angle."""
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
    return z


def fold(angle):
    if angle >= 16384:
        return angle - 32768
    if angle < -16384:
        return angle + 32768
    return angle


def lg(value):
    """Base-2 logarithm of a positive integer, 12 fraction bits."""
    top = value.bit_length() - 1
    fraction = ((value << 12) >> top) & 0xFFF
    index, step = fraction >> 8, fraction & 0xFF
    return 4096 * top + LG_TABLE[index] + (((LG_TABLE[index + 1] - LG_TABLE[index]) * step) >> 8)


def gl(value):
    """log2(1 + 2^(-value / 4096)) for value >= 0, 12 fraction bits."""
    if value >= 65536:
        return 0
    index, step = value >> 11, (value >> 3) & 0xFF
    return GL_TABLE[index] + (((GL_TABLE[index + 1] - GL_TABLE[index]) * step) >> 8)


def dump_power(q, shift_q, k):
    """Prompt power of a dump from the scaled lobe prompt group."""
    power = sum(value * value for value in q)
    exponent = 2 * shift_q - 2 * k - 22
    power = power << exponent if exponent >= 0 else power >> -exponent
    return min(POWER_MAX, power)


def cn0_estimate(acc_p, acc_q, n, k, lobes):
    """Variance summing estimate of a closed block of 2^n dump powers, dB-Hz with 8 fraction bits."""
    total = acc_p * acc_p
    spread = (acc_q << n) - total
    signal = total - lobes * spread
    if acc_p == 0 or signal <= 0:
        return 0
    if spread == 0:
        return 65535
    root = lg(signal) >> 1
    mean = lg(acc_p)
    x = root + mean + gl(max(0, mean - root)) - lg(spread)
    return min(65535, max(0, (((x - 4096 * k) * 49321) >> 18) + 7680))


def cn0_block_length(setting):
    return min(10, max(1, setting & 0xF))


def rotate(value, angle):
    """Rotation CORDIC: (I, Q) times e^(j 2 pi angle / 65536)."""
    x, y = value
    angle = wrap16(angle)
    if angle >= 16384 or angle < -16384:
        x, y, z = -4 * x, -4 * y, wrap16(angle - 32768)
    else:
        x, y, z = 4 * x, 4 * y, angle
    for i, step in enumerate(ATAN_TABLE):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + step
    return (x * 39797) >> 18, (y * 39797) >> 18


def rotation_shift(values):
    """Block shift with m - 13 in place of m - 14, for the rotation operands."""
    magnitude = 0
    for value in values:
        magnitude |= value ^ (value >> 63)
    if magnitude == 0:
        return 0
    return max(0, magnitude.bit_length() - 1 - 13)


def scaled(values):
    shift = block_shift(values)
    return [value >> shift for value in values], shift


def cadd(a, b):
    return a[0] + b[0], a[1] + b[1]


def csub(a, b):
    return a[0] - b[0], a[1] - b[1]


def lobe_angles(dump, sb_cal, e5_mode):
    """Rotation angles a0 and a1 of lobes 0 and 1."""
    cfg = dump["cfg"]
    product = to_signed32(dump["ctl"]["sc_offset"]) * (dump["lobe_ratio"] & 0xFFFF)
    b = wrap16(product >> 27)
    h = (cfg["lobe_phase"] & 0xFFFF) >> 1
    c = sb_cal & 0xFFFF if dump.get("band", 0) == 1 and e5_mode == 1 else 0
    return wrap16(b - h - c), wrap16(h - b)


def operands(dump, sb_cal=0, e5_mode=0):
    """Complex operands of the operand table, as (I, Q) pairs."""
    sums = dump["sums"]
    tap = {lobe: {index: (sums[lobe][index][0], sums[lobe][index][1]) for index in range(N_TAPS)}
           for lobe in range(2)}
    zero = (0, 0)
    if not dump["split"]:
        lobe = tap[0]
        return {"Ea": lobe[TAP_E], "Pa": lobe[TAP_P], "La": lobe[TAP_L], "Eb": zero, "Pb": zero,
                "Lb": zero, "VEa": lobe[TAP_VE], "VLa": lobe[TAP_VL], "VEb": zero, "VLb": zero,
                "X": lobe[TAP_P], "Xd": zero, "S": lobe[TAP_DP], "Sa": zero, "Sb": zero}

    angles = lobe_angles(dump, sb_cal, e5_mode)
    rotated_taps = (TAP_E, TAP_P, TAP_L, TAP_DP)
    shift = rotation_shift([part for lobe in range(2) for index in rotated_taps
                            for part in tap[lobe][index]])
    rotated = {lobe: {index: rotate((tap[lobe][index][0] >> shift, tap[lobe][index][1] >> shift),
                                    angles[lobe])
                      for index in rotated_taps} for lobe in range(2)}

    def widen(value):
        return value[0] << shift, value[1] << shift

    def half(value):
        return value[0] >> 1, value[1] >> 1

    coherent = half(cadd(rotated[1][TAP_P], rotated[0][TAP_P]))
    difference = half(csub(rotated[1][TAP_P], rotated[0][TAP_P]))
    data = half(cadd(rotated[1][TAP_DP], rotated[0][TAP_DP]))
    return {"Ea": widen(rotated[1][TAP_E]), "Pa": widen(rotated[1][TAP_P]),
            "La": widen(rotated[1][TAP_L]), "Eb": widen(rotated[0][TAP_E]),
            "Pb": widen(rotated[0][TAP_P]), "Lb": widen(rotated[0][TAP_L]),
            "VEa": tap[1][TAP_VE], "VLa": tap[1][TAP_VL], "VEb": tap[0][TAP_VE],
            "VLb": tap[0][TAP_VL], "X": widen(coherent), "Xd": widen(difference),
            "S": widen(data), "Sa": widen(rotated[1][TAP_DP]), "Sb": widen(rotated[0][TAP_DP])}


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def code_discriminator(ops, cfg):
    k = cfg["dump_ms_log2"]
    if cfg["dll_type"] == 0:
        group = [*ops["Ea"], *ops["Eb"], *ops["La"], *ops["Lb"]]
    else:
        group = [*csub(ops["Ea"], ops["La"]), *csub(ops["Eb"], ops["Lb"]), *ops["Pa"], *ops["Pb"]]
    if cfg["dll_norm"]:
        c, _ = scaled(group)
    else:
        c = [sat16(value >> (9 + k)) for value in group]
    if cfg["dll_type"] == 0:
        numerator = sum(value * value for value in c[:4]) - sum(value * value for value in c[4:])
        denominator = sum(value * value for value in c)
    else:
        numerator = sum(c[j] * c[j + 4] for j in range(4))
        denominator = sum(value * value for value in c[4:])
    if cfg["dll_norm"]:
        return div(numerator, denominator)
    return sat16(numerator >> 15)


def subcarrier_discriminator(ops):
    x, _ = scaled([*ops["X"], *ops["Xd"]])
    return div(2 * (x[0] * x[3] - x[1] * x[2]), sum(value * value for value in x))


def side_peak_discriminator(ops):
    v, _ = scaled([*ops["VEa"], *ops["VEb"], *ops["VLa"], *ops["VLb"]])
    return div(sum(value * value for value in v[:4]) - sum(value * value for value in v[4:]),
               sum(value * value for value in v))


MODE_OPEN, MODE_CODE_ONLY, MODE_FLL = 0, 1, 2


@dataclass
class ChannelState:
    seq: int = 0
    theta_prev: int = 0
    prev_b: int = 0
    env: int = 0
    acc_p: int = 0
    acc_q: int = 0
    blk: int = 0
    blk_n: int = 0
    sh_p: int = 0
    sh_q: int = 0
    est: int = 0
    lock: int = 0
    lock_filter: int = 0
    count: int = 0
    gen: int = 0
    cleared: bool = True


class Combiner:
    """Per-channel detector state and the processing of one dump at a time, in order.

    ``process(dump)`` takes a dump dict as ``tlm.dump_of`` builds it (``sums[lobe][tap]``
    as (I, Q), ``split``, ``band``, ``lobe_ratio``, ``ctl``, ``cfg`` with the loop
    configuration) and returns the discriminator set and the record beats. ``sb_cal``,
    ``cn0_avg`` and ``cn0_hyst`` are the SB_CAL and COMB_CN0 register fields and ``e5_mode``
    the E5 mode.
    """

    def __init__(self, channels=128):
        self.state = [ChannelState() for _ in range(channels)]
        self.sb_cal = 0
        self.cn0_avg = 4
        self.cn0_hyst = 0
        self.e5_mode = 0

    def clear(self, channel):
        self.state[channel] = ChannelState(gen=self.state[channel].gen)

    def process(self, dump):
        """Discriminator set (disc_t fields) and record beats of one dump."""
        cfg = dump["cfg"]
        k = cfg["dump_ms_log2"]
        state = self.state[dump["ch"]]
        first = state.cleared or state.gen != dump["gen"]
        seq = 0 if first else state.seq
        split = dump["split"] & 1
        envelope = bool(split) and dump["ctl"]["mode"] in (MODE_OPEN, MODE_CODE_ONLY, MODE_FLL)
        ops = operands(dump, self.sb_cal, self.e5_mode)
        part = 1 if dump.get("sym", 0) & SYM_QUAD else 0
        out = {"code_disc": code_discriminator(ops, cfg), "pll_disc": 0, "fll_disc": 0,
               "sc_disc": subcarrier_discriminator(ops) if split else 0,
               "sp_disc": side_peak_discriminator(ops), "cn0": 0, "phase_lock": 0,
               "code_lock": 0, "prev_valid": 0, "null_disc": 0, "split": split,
               "sync_applied": dump.get("sync_applied", 0) & 1, "int_len": dump.get("int_len", 1),
               "sec_base": dump.get("sec_base", 0), "sec_len": dump.get("sec_len", 0),
               "sec_idx": (dump.get("sec_idx") or [0])[0],
               "sym_p": sat16(ops["X"][0] >> (9 + k)),
               "sym_dp": sat16(ops["S"][part] >> (9 + k))}
        if split:
            out["sym_p0"] = sat16(ops["Pb"][0] >> (10 + k))
            out["sym_dp0"] = sat16(ops["Sb"][part] >> (10 + k))
            out["sym_dp1"] = sat16(ops["Sa"][part] >> (10 + k))
        else:
            out["sym_p0"], out["sym_dp0"], out["sym_dp1"] = out["sym_p"], out["sym_dp"], 0
        indices = list(dump.get("sec_idx") or [0, 0, 0, 0])
        data_sec = dump.get("data_sec") or [0, 0]
        out["data_idx"] = [indices[1] if data_sec[0] else indices[0],
                           indices[3] if data_sec[1] else indices[0]]
        out["sym"] = dump.get("sym", 0)
        out["bit_win"] = dump.get("bit_win", 0)
        out["sec_win"] = dump.get("sec_win", 0)
        out["data_en"] = dump.get("data_en", 0)

        p, _ = scaled(list(ops["X"]))
        theta = cordic(p[0], p[1])
        q, shift_q = scaled([*ops["Pa"], *ops["Pb"]])
        phi_a = cordic(q[0], q[1])
        phi_b = cordic(q[2], q[3])
        if envelope:
            lock = div(q[0] * q[0] - q[1] * q[1] + q[2] * q[2] - q[3] * q[3],
                       sum(value * value for value in q))
        else:
            lock = div(p[0] * p[0] - p[1] * p[1], p[0] * p[0] + p[1] * p[1])
        power = dump_power(q, shift_q, k)

        restart = first or state.count == 0
        fresh = restart or bool(state.env) != envelope
        if restart:
            state.lock_filter = lock
            state.count = 0

        costas = cfg["pll_type"] == 0

        def carrier(angle):
            return fold(angle) if costas else angle

        out["pll_disc"] = carrier(theta)
        if not fresh:
            if envelope:
                out["fll_disc"] = (carrier(wrap16(phi_a - state.theta_prev))
                                   + carrier(wrap16(phi_b - state.prev_b))) >> 1
            else:
                out["fll_disc"] = carrier(wrap16(theta - state.theta_prev))
            out["prev_valid"] = 1

        # c/n0 blocks
        n = cn0_block_length(self.cn0_avg)
        lobes = 2 if split else 1
        gain_threshold = cfg["cn0_threshold"] & 0xFF
        loss_threshold = max(0, gain_threshold - (self.cn0_hyst & 0xFF))
        if restart:
            state.est, state.lock = 0, 0
            state.acc_p, state.acc_q, state.blk, state.blk_n = power, power * power, 1, n
            state.sh_p, state.sh_q = power, power * power
        elif state.blk_n != n:
            state.acc_p, state.acc_q, state.blk, state.blk_n = power, power * power, 1, n
            state.sh_p, state.sh_q = power, power * power
        elif state.blk == 1 << n:
            state.est = cn0_estimate(state.acc_p, state.acc_q, n, k, lobes)
            if state.lock:
                state.lock = int((state.est >> 8) >= loss_threshold)
            else:
                state.lock = int((state.est >> 8) >= gain_threshold)
            state.acc_p, state.acc_q, state.blk = power, power * power, 1
            state.sh_p, state.sh_q = power, power * power
        else:
            # a short block of 16 dumps can only end code lock, and is never reported
            if n > 4 and state.blk % 16 == 0:
                short = cn0_estimate(state.sh_p, state.sh_q, 4, k, lobes)
                if (short >> 8) < loss_threshold:
                    state.lock = 0
                state.sh_p, state.sh_q = power, power * power
            else:
                state.sh_p += power
                state.sh_q += power * power
            state.acc_p += power
            state.acc_q += power * power
            state.blk += 1
        out["cn0"] = state.est
        out["code_lock"] = state.lock

        state.lock_filter = wrap16(state.lock_filter + ((lock - state.lock_filter) >> 4))
        state.count = min(16, state.count + 1)
        if state.count >= 16:
            out["phase_lock"] = int(state.lock_filter > wrap16(cfg["pli_threshold"]))

        state.theta_prev = phi_a if envelope else theta
        state.prev_b = phi_b
        state.env = int(envelope)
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

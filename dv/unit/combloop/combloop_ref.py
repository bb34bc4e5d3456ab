#!/usr/bin/env python3
"""Stimulus and expected records and updates for tb_combloop, one folder per case."""

import argparse
import collections
import copy
import math
import os
import random

MASK32 = (1 << 32) - 1

MODE_OPEN = 0
MODE_CODE_ONLY = 1
MODE_FLL = 2
MODE_PLL = 3
MODE_SUBCARRIER = 4
MODE_COAST = 5

ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]

TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_DP = range(6)

# sym.quad within the sym field (CFG3 bit 29)
SYM_QUAD_BIT = 15

SUM_MIN = -(1 << 31)
SUM_MAX = (1 << 31) - 1

# limits and clamps reached by the generated dumps, checked per case
hits = collections.Counter()


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


def sat16(value):
    return clamp(value, -32768, 32767)


def pack(fields):
    """Concatenate (value, width) pairs, first pair in the most significant bits."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def width(fields):
    return sum(bits for _, bits in fields)


# combiner arithmetic

def block_shift(values):
    mask = 0
    for value in values:
        mask |= value ^ (-1 if value < 0 else 0)
    top = mask.bit_length() - 1
    return max(0, top - 14)


def divide(numerator, denominator, label="div"):
    if denominator == 0:
        return 0
    magnitude = min((abs(numerator) << 15) // denominator, 32767)
    if magnitude == 32767 and abs(numerator) >= denominator:
        hits[label + "_full_scale"] += 1
    return -magnitude if numerator < 0 else magnitude


def cordic(x_in, y_in):
    if x_in < 0:
        x, y, z = -4 * x_in, -4 * y_in, -32768
    else:
        x, y, z = 4 * x_in, 4 * y_in, 0
    for index in range(16):
        if y >= 0:
            x, y, z = x + (y >> index), y - (x >> index), z + ATAN[index]
        else:
            x, y, z = x - (y >> index), y + (x >> index), z - ATAN[index]
    return wrap(z, 16), (x * 39797) >> 18


def fold(angle):
    if angle >= 16384:
        return angle - 32768
    if angle < -16384:
        return angle + 32768
    return angle


LOG_STEPS = [0, 358, 696, 1016, 1319, 1607, 1882, 2145, 2396, 2637, 2869, 3092, 3307, 3514, 3715,
             3908, 4096]
SUM_STEPS = [4096, 3160, 2396, 1789, 1319, 962, 696, 501, 358, 256, 182, 129, 92, 65, 46, 33, 23,
             16, 12, 8, 6, 4, 3, 2, 1, 1, 1, 1, 0, 0, 0, 0, 0]


def log2_fixed(value):
    top = value.bit_length() - 1
    if top >= 12:
        fraction = (value >> (top - 12)) & 0xFFF
    else:
        fraction = (value << (12 - top)) & 0xFFF
    low = LOG_STEPS[fraction >> 8]
    return 4096 * top + low + (((LOG_STEPS[(fraction >> 8) + 1] - low) * (fraction & 255)) >> 8)


def log2_one_plus(value):
    if value >= 65536:
        return 0
    low = SUM_STEPS[value >> 11]
    return low + (((SUM_STEPS[(value >> 11) + 1] - low) * ((value >> 3) & 255)) >> 8)


def cn0_from_block(total, squares, length_log2, k, lobes):
    mean_square = total * total
    spread = (squares << length_log2) - mean_square
    signal = mean_square - lobes * spread
    if total == 0 or signal <= 0:
        hits["cn0_zero"] += 1
        return 0
    if spread == 0:
        hits["cn0_no_spread"] += 1
        return 65535
    root = log2_fixed(signal) >> 1
    level = log2_fixed(total)
    ratio = root + level + log2_one_plus(max(0, level - root)) - log2_fixed(spread)
    value = (((ratio - 4096 * k) * 49321) >> 18) + 7680
    if value != clamp(value, 0, 65535):
        hits["cn0_clamp"] += 1
    return clamp(value, 0, 65535)


def rotate(x_in, y_in, angle):
    """Rotation CORDIC of the split-lobe combination."""
    angle = wrap(angle, 16)
    if angle >= 16384 or angle < -16384:
        x, y, z = -4 * x_in, -4 * y_in, wrap(angle - 32768, 16)
    else:
        x, y, z = 4 * x_in, 4 * y_in, angle
    for index in range(16):
        if z >= 0:
            x, y, z = x - (y >> index), y + (x >> index), z - ATAN[index]
        else:
            x, y, z = x + (y >> index), y - (x >> index), z + ATAN[index]
    return (x * 39797) >> 18, (y * 39797) >> 18


def scaled_group(values, shift=None, top=14):
    if shift is None:
        mask = 0
        for value in values:
            mask |= value ^ (-1 if value < 0 else 0)
        shift = max(0, mask.bit_length() - 1 - top)
    return [sat16(value >> shift) for value in values], shift


class CombChannel:
    def __init__(self):
        self.cleared = True
        self.seq = 0
        self.angle = 0
        self.angle_b = 0
        self.envelope = 0
        self.total = 0
        self.squares = 0
        self.dumps = 0
        self.length_log2 = 0
        self.short_total = 0
        self.short_squares = 0
        self.cn0 = 0
        self.code_lock = 0
        self.lock = 0
        self.count = 0
        self.gen = 0


def operands(dump, sideband_cal):
    """Complex operands of the discriminators, per the operand table."""
    sums = dump["sums"]
    if not dump["split"]:
        zero = (0, 0)
        lobe = sums[0]
        return dict(ea=lobe[TAP_E], eb=zero, pa=lobe[TAP_P], pb=zero, la=lobe[TAP_L], lb=zero,
                    vea=lobe[TAP_VE], veb=zero, vla=lobe[TAP_VL], vlb=zero, x=lobe[TAP_P],
                    xd=zero, s=lobe[TAP_DP], sa=zero, sb=zero, shift=0)
    product = wrap(dump["ctl"]["sc_offset"], 32) * dump["lobe_ratio"]
    subcarrier = (product >> 27) & 0xFFFF
    half = (dump["cfg"]["lobe_phase"] & 0xFFFF) >> 1
    cal = sideband_cal if dump.get("sideband") else 0
    angles = [(subcarrier - half - cal) & 0xFFFF, (half - subcarrier) & 0xFFFF]
    taps = (TAP_E, TAP_P, TAP_L, TAP_DP)
    flat = [part for lobe in range(2) for tap in taps for part in sums[lobe][tap]]
    _, shift = scaled_group(flat, top=13)
    rot = [[None] * 6 for _ in range(2)]
    for lobe in range(2):
        for tap in taps:
            i_sum, q_sum = sums[lobe][tap]
            rot[lobe][tap] = rotate(i_sum >> shift, q_sum >> shift, angles[lobe])
            hits["rotated"] += 1

    def full(value):
        return (value[0] << shift, value[1] << shift)

    def half_sum(tap, sign):
        return tuple((rot[1][tap][part] + sign * rot[0][tap][part]) >> 1 for part in range(2))

    if shift >= 17:
        hits["rotate_shift_17"] += 1
    return dict(ea=full(rot[1][TAP_E]), eb=full(rot[0][TAP_E]), pa=full(rot[1][TAP_P]),
                pb=full(rot[0][TAP_P]), la=full(rot[1][TAP_L]), lb=full(rot[0][TAP_L]),
                vea=sums[1][TAP_VE], veb=sums[0][TAP_VE], vla=sums[1][TAP_VL],
                vlb=sums[0][TAP_VL], x=full(half_sum(TAP_P, 1)), xd=full(half_sum(TAP_P, -1)),
                s=full(half_sum(TAP_DP, 1)), sa=full(rot[1][TAP_DP]), sb=full(rot[0][TAP_DP]),
                shift=shift)


def comb_dump(state, dump, sideband_cal=0, cn0_ctl=(4, 0)):
    """Return the discriminator values of one dump and update the channel."""
    cfg = dump["cfg"]
    first = state.cleared or state.gen != dump["gen"]
    seq = 0 if first else state.seq
    out = dict(seq=seq)
    state.cleared = False
    state.gen = dump["gen"]
    state.seq = (seq + 1) & 0xFFFF
    split = dump["split"]
    envelope = int(split and dump["ctl"]["mode"] in (MODE_OPEN, MODE_CODE_ONLY, MODE_FLL))
    if split:
        hits["envelope" if envelope else "coherent"] += 1
    op = operands(dump, sideband_cal)
    k = cfg["dump_ms_log2"]

    # code discriminator, lobes in power
    if cfg["dll_type"]:
        group = [op["ea"][0] - op["la"][0], op["ea"][1] - op["la"][1],
                 op["eb"][0] - op["lb"][0], op["eb"][1] - op["lb"][1],
                 op["pa"][0], op["pa"][1], op["pb"][0], op["pb"][1]]
    else:
        group = list(op["ea"] + op["eb"] + op["la"] + op["lb"])
    c, used = scaled_group(group, None if cfg["dll_norm"] else 9 + k)
    if cfg["dll_type"] and not SUM_MIN <= group[0] <= SUM_MAX:
        hits["dot_difference_33_bits"] += 1
    if any(sat16(value >> used) != value >> used for value in group):
        hits["code_operand_sat16"] += 1
    if cfg["dll_type"]:
        numerator = sum(c[j] * c[j + 4] for j in range(4))
        denominator = sum(c[j] * c[j] for j in range(4, 8))
    else:
        numerator = sum(c[j] * c[j] for j in range(4)) - sum(c[j] * c[j] for j in range(4, 8))
        denominator = sum(value * value for value in c)
        if denominator == 1 << 32:
            hits["nemlp_denominator_2_32"] += 1
    if cfg["dll_norm"]:
        out["code"] = divide(numerator, denominator, "code_div")
    else:
        out["code"] = sat16(numerator >> 15)
        if out["code"] != numerator >> 15:
            hits["code_disc_sat16"] += 1

    # subcarrier and side-peak discriminators, symbol values
    x, _ = scaled_group(list(op["x"] + op["xd"]))
    sc = divide(2 * (x[0] * x[3] - x[1] * x[2]), sum(value * value for value in x), "sc_div")
    out["sc"] = sc if split else 0
    v, _ = scaled_group(list(op["vea"] + op["veb"] + op["vla"] + op["vlb"]))
    out["sp"] = divide(sum(value * value for value in v[:4]) - sum(value * value for value in v[4:]),
                       sum(value * value for value in v), "sp_div")
    quad = (dump["sym"] >> SYM_QUAD_BIT) & 1
    hits["quad%d_%s" % (quad, "split" if split else "single")] += 1
    out["sym_p"] = sat16(op["x"][0] >> (9 + k))
    out["sym_dp"] = sat16(op["s"][quad] >> (9 + k))
    out["sym_p0"] = sat16(op["pb"][0] >> (10 + k)) if split else out["sym_p"]
    if split:
        clipped = False
        for lobe, name in ((0, "sb"), (1, "sa")):
            exact = op[name][quad] >> (10 + k)
            out["sym_dp%d" % lobe] = sat16(exact)
            if exact != sat16(exact):
                clipped = True
                hits["sym_dp%d_%s" % (lobe, "high" if exact > 0 else "low")] += 1
        if op["s"][quad] >> (9 + k) != out["sym_dp"]:
            clipped = True
        # the lobe terms add up to the split data prompt within the halving of C_DP, which
        # W scales up by 2^(sh_r - 10 - k)
        tolerance = max(2, 1 << max(0, op["shift"] - 10 - k))
        if not clipped and abs(out["sym_dp0"] + out["sym_dp1"] - out["sym_dp"]) > tolerance:
            raise SystemExit("lobe data terms %d and %d against sym_dp %d" % (
                out["sym_dp0"], out["sym_dp1"], out["sym_dp"]))
    else:
        out["sym_dp0"], out["sym_dp1"] = out["sym_dp"], 0

    # data indices, the lobe's data code or else the lobe 0 pilot
    indices = [(dump["sec_idx"] >> (11 * code)) & 0x7FF for code in range(4)]
    out["data_idx"] = 0
    for lobe in range(2):
        own = (dump["data_sec"] >> lobe) & 1
        out["data_idx"] |= (indices[2 * lobe + 1] if own else indices[0]) << (11 * lobe)
        hits["data_idx%d_sec%d_%s" % (lobe, own, "split" if split else "single")] += 1

    # prompt angle, lobe angles, envelope and lock quotient
    p, prompt_shift = scaled_group(list(op["x"]))
    theta, magnitude = cordic(p[0], p[1])
    q, lobe_shift = scaled_group(list(op["pa"] + op["pb"]))
    phi_a, mag_a = cordic(q[0], q[1])
    phi_b, mag_b = cordic(q[2], q[3])
    if envelope:
        lock_raw = divide(q[0] * q[0] - q[1] * q[1] + q[2] * q[2] - q[3] * q[3],
                          sum(value * value for value in q), "lock_div")
    else:
        lock_raw = divide(p[0] * p[0] - p[1] * p[1], p[0] * p[0] + p[1] * p[1], "lock_div")
    if prompt_shift == 16 and p[0] == -32768:
        hits["cordic_full_scale_left"] += 1

    restart = first or state.count == 0
    no_prev = restart or state.envelope != envelope
    four_quad = cfg["pll_type"]

    def g(angle):
        angle = wrap(angle, 16)
        return angle if four_quad else fold(angle)

    out["pll"] = g(theta)
    if restart:
        lock, count = lock_raw, 0
    else:
        lock, count = state.lock, state.count
    if no_prev:
        out["fll"] = 0
        if not restart:
            hits["form_change"] += 1
    elif envelope:
        out["fll"] = (g(phi_a - state.angle) + g(phi_b - state.angle_b)) >> 1
        hits["envelope_fll"] += 1
    else:
        out["fll"] = g(theta - state.angle)
    out["prev_valid"] = 0 if no_prev else 1

    # C/N0 over blocks of dump powers
    shift = 2 * lobe_shift - 2 * k - 22
    power = sum(value * value for value in q)
    power = power << shift if shift >= 0 else power >> -shift
    if power > (1 << 22) - 1:
        hits["power_clamp"] += 1
    power = min(power, (1 << 22) - 1)
    length_log2 = clamp(cn0_ctl[0], 1, 10)
    loss = max(0, cfg["cn0_threshold"] - cn0_ctl[1])
    lobes = 2 if split else 1
    if restart:
        state.cn0, state.code_lock = 0, 0
        state.total, state.squares, state.dumps, state.length_log2 = power, power * power, 1, length_log2
        state.short_total, state.short_squares = power, power * power
    elif state.length_log2 != length_log2:
        hits["cn0_setting_change"] += 1
        state.total, state.squares, state.dumps, state.length_log2 = power, power * power, 1, length_log2
        state.short_total, state.short_squares = power, power * power
    elif state.dumps == 1 << length_log2:
        hits["cn0_block"] += 1
        state.cn0 = cn0_from_block(state.total, state.squares, length_log2, k, lobes)
        if state.code_lock:
            state.code_lock = int(state.cn0 >> 8 >= loss)
            hits["code_lock_held" if state.code_lock else "code_lock_lost"] += 1
        else:
            state.code_lock = int(state.cn0 >> 8 >= cfg["cn0_threshold"])
            hits["code_lock_gained"] += state.code_lock
        state.total, state.squares, state.dumps = power, power * power, 1
        state.short_total, state.short_squares = power, power * power
    else:
        if length_log2 > 4 and state.dumps % 16 == 0:
            hits["cn0_short_block"] += 1
            short = cn0_from_block(state.short_total, state.short_squares, 4, k, lobes)
            if state.code_lock and short >> 8 < loss:
                hits["code_lock_short_lost"] += 1
                state.code_lock = 0
            state.short_total, state.short_squares = power, power * power
        else:
            state.short_total += power
            state.short_squares += power * power
        state.total += power
        state.squares += power * power
        state.dumps += 1

    # lock indicators
    lock = lock + ((lock_raw - lock) >> 4)
    count = min(16, count + 1)
    out["cn0"] = state.cn0
    out["phase_lock"] = int(count >= 16 and lock > wrap(cfg["pli_threshold"], 16))
    out["code_lock"] = state.code_lock

    state.angle = (phi_a if envelope else theta) & 0xFFFF
    state.angle_b = phi_b & 0xFFFF
    state.envelope = envelope
    state.lock, state.count = lock, count
    return out


# loop arithmetic

def gain_term(gain, error):
    shift, mantissa = gain >> 11, gain & 0x7FF
    product = mantissa * error
    if shift <= 12:
        return product << (12 - shift)
    return (product + (1 << (shift - 13))) >> (shift - 12)


class LoopChannel:
    def __init__(self):
        self.initialized = False
        self.gen = 0
        self.acc = 0
        self.vel = 0
        self.carrier_sum = 0


def loop_init(state, gen, carr, code):
    state.initialized, state.gen, state.acc, state.vel = True, gen, 0, carr << 16
    return dict(sec_delta=0, epoch_delta=0, sync_toggle=0, mode=MODE_CODE_ONLY,
                sc_offset=0, code_rate=code & MASK32, carr_rate=carr)


def loop_update(state, dump, disc):
    cfg = dump["cfg"]
    ctl = dict(dump["ctl"])
    if not state.initialized or state.gen != dump["gen"]:
        return ctl
    if not cfg["loop_closed"]:
        ctl["mode"] = MODE_OPEN
        return ctl
    e_p, e_f, e_c = disc["pll"], disc["fll"], disc["code"]
    limit = 1 << 47
    acc_sum = state.acc + gain_term(cfg["pll_k3"], e_p) + gain_term(cfg["fll_k2"], e_f)
    acc = clamp(acc_sum, -limit, limit - 1)
    vel_sum = state.vel + acc + gain_term(cfg["pll_k2"], e_p) + gain_term(cfg["fll_k1"], e_f)
    vel = clamp(vel_sum, -limit, limit - 1)
    state.carrier_sum = vel + gain_term(cfg["pll_k1"], e_p)
    carr_sum = (state.carrier_sum + (1 << 15)) >> 16
    carr = clamp(carr_sum, -(1 << 31), (1 << 31) - 1)
    aid = (carr * cfg["carrier_to_code"] + (1 << 31)) >> 32
    code_sum = cfg["code_rate_nominal"] + aid + gain_term(cfg["dll_k1"], e_c)
    code = clamp(code_sum, 0, (1 << 30) + (1 << 16))
    for name, exact, value, held in (("a", acc_sum, acc, state.acc), ("w", vel_sum, vel, state.vel),
                                     ("carr", carr_sum, carr, None), ("code", code_sum, code, None)):
        if exact != value:
            hits["%s_%s" % (name, "high" if exact > value else "low")] += 1
            if held == value:
                hits["%s_held_%s" % (name, "high" if exact > value else "low")] += 1
    if abs(vel_sum) >= 1 << 48:
        hits["w_sum_past_49_bits"] += 1
    state.acc, state.vel = acc, vel
    ctl.update(mode=MODE_PLL, carr_rate=carr, code_rate=code)
    return ctl


# packing per rb_pkg

def ctl_fields(ctl):
    return [(ctl["sec_delta"], 48), (ctl["epoch_delta"], 8), (ctl["sync_toggle"], 1),
            (ctl["mode"], 3), (ctl["sc_offset"], 32), (ctl["code_rate"], 32),
            (ctl["carr_rate"], 32)]


def cfg_fields(cfg):
    return [(0, 32), (0, 16), (cfg["pli_threshold"], 16), (cfg["carrier_to_code"], 32),
            (cfg["code_rate_nominal"], 32), (cfg["dll_k1"], 16), (cfg["fll_k2"], 16),
            (cfg["fll_k1"], 16), (cfg["pll_k3"], 16), (cfg["pll_k2"], 16),
            (cfg["pll_k1"], 16), (cfg["lobe_phase"], 16), (cfg["cn0_threshold"], 8),
            (cfg["dump_ms_log2"], 4), (cfg["loop_closed"], 1), (cfg["pll_type"], 1),
            (cfg["dll_norm"], 1), (cfg["dll_type"], 1)]


def sums_word(sums):
    word = 0
    for lobe in range(2):
        for tap in range(6):
            i_sum, q_sum = sums[lobe][tap]
            word |= pack([(q_sum, 32), (i_sum, 32)]) << (64 * (6 * lobe + tap))
    return word


def sync_settings(rng=None):
    """Synchronization fields of a dump, drawn at random or zero."""
    if rng is None:
        return dict(sym=0, bit_win=0, sec_win=0, data_en=0, data_sec=0)
    return dict(sym=rng.getrandbits(18), bit_win=rng.getrandbits(4), sec_win=rng.getrandbits(4),
                data_en=rng.getrandbits(1), data_sec=rng.getrandbits(2))


def sync_fields(dump):
    return [(dump["sym"], 18), (dump["bit_win"], 4), (dump["sec_win"], 4), (dump["data_en"], 1)]


def dump_word(dump):
    fields = [(dump["ch"], 7), (dump["gen"], 2), (dump["chunk"], 32), (dump["offset"], 10),
              (dump["split"], 1), (dump["saturated"], 2), (dump["overrun"], 1),
              (dump["sync_applied"], 1)] + sync_fields(dump) + [(dump["data_sec"], 2),
              (dump["lobe_ratio"], 16), (dump["int_len"], 8),
              (dump["sec_base"], 11), (dump["sec_len"], 12),
              (dump["sec_idx"], 44), (dump["code_idx"], 14),
              (dump["code_frac"], 32)] + ctl_fields(dump["ctl"]) + cfg_fields(dump["cfg"])
    return (pack(fields) << 768) | sums_word(dump["sums"]), width(fields) + 768


def disc_word(dump, disc):
    fields = [(dump["ch"], 7), (dump["gen"], 2), (dump["chunk"], 32), (dump["offset"], 10),
              (dump["split"], 1), (dump["sync_applied"], 1)] + sync_fields(dump) + [
              (disc["data_idx"], 22), (dump["int_len"], 8),
              (dump["sec_base"], 11), (dump["sec_len"], 12), (dump["sec_idx"] & 0x7FF, 11),
              (0, 1),
              (disc["prev_valid"], 1), (disc["code_lock"], 1),
              (disc["phase_lock"], 1), (disc["cn0"], 16), (disc["sym_dp1"], 16),
              (disc["sym_dp0"], 16), (disc["sym_p0"], 16), (disc["sym_dp"], 16),
              (disc["sym_p"], 16), (disc["sp"], 16), (disc["sc"], 16), (disc["code"], 16),
              (disc["fll"], 16), (disc["pll"], 16)] + ctl_fields(dump["ctl"]) + \
        cfg_fields(dump["cfg"])
    return pack(fields), width(fields)


def update_word(ch, gen, ctl):
    fields = [(ch, 7), (gen, 2), (1, 1)] + ctl_fields(ctl)
    return pack(fields), width(fields)


def record_beats(dump, disc):
    header = pack([(dump["split"] | dump["overrun"] << 1 | int(dump["saturated"] != 0) << 2
                    | dump["sync_applied"] << 3, 8), (0, 18), (disc["seq"], 16), (8, 4),
                   (dump["gen"], 2), (0, 1), (dump["ch"], 7), (0, 4), (1, 4)])
    beats = [pack([(0, 22), (dump["chunk"] * 1024 + dump["offset"], 42), (header, 64)])]
    beats.append(pack([(dump["ctl"]["sc_offset"], 32), (0, 10),
                       (disc["prev_valid"], 1), (dump["ctl"]["mode"], 3),
                       (disc["code_lock"], 1), (disc["phase_lock"], 1), (disc["cn0"], 16),
                       (disc["sc"], 16), (disc["fll"], 16), (disc["pll"], 16), (disc["code"], 16)]))
    for lobe in range(2):
        for low, high in ((TAP_VE, TAP_E), (TAP_P, TAP_L), (TAP_VL, TAP_DP)):
            pair = []
            for tap in (high, low):
                i_sum, q_sum = dump["sums"][lobe][tap]
                pair += [(q_sum, 32), (i_sum, 32)]
            beats.append(pack(pair))
    word = 0
    for index, beat in enumerate(beats):
        word |= beat << (128 * index)
    return word


# stimulus

def random_gain(rng, low_shift, high_shift):
    return (rng.randint(low_shift, high_shift) << 11) | rng.randint(0, 2047)


def random_cfg(rng, closed=None):
    return dict(
        dll_type=rng.randint(0, 1), dll_norm=rng.choice([0, 1, 1]), pll_type=rng.randint(0, 1),
        loop_closed=rng.choice([1, 1, 1, 0]) if closed is None else closed,
        dump_ms_log2=rng.choice([0, 0, 1, 2, 3, 4]), cn0_threshold=rng.randint(20, 45),
        lobe_phase=rng.getrandbits(16), pll_k1=random_gain(rng, 4, 12),
        pll_k2=random_gain(rng, 10, 18), pll_k3=random_gain(rng, 16, 31),
        fll_k1=random_gain(rng, 8, 16), fll_k2=random_gain(rng, 14, 24),
        dll_k1=random_gain(rng, 12, 22),
        code_rate_nominal=rng.choice([107374182, 536870912, rng.getrandbits(30)]),
        carrier_to_code=rng.choice([2788230, 36860000, rng.getrandbits(32)]),
        pli_threshold=rng.choice([0x6000, 0x4000, rng.getrandbits(16)]))


def random_ctl(rng):
    return dict(sec_delta=rng.getrandbits(48), epoch_delta=rng.getrandbits(8),
                sync_toggle=rng.getrandbits(1), mode=rng.randint(0, 5),
                sc_offset=rng.getrandbits(32), code_rate=rng.getrandbits(30),
                carr_rate=wrap(rng.getrandbits(32), 32))


class Signal:
    """Correlator sums of a tracked signal with noise, per channel."""

    def __init__(self, rng):
        self.rng = rng
        self.amplitude = 2.0 ** rng.uniform(8, 29)
        self.noise = self.amplitude / 2.0 ** rng.uniform(1, 9)
        self.phase = rng.uniform(0, 2 * math.pi)
        self.frequency = rng.uniform(-0.3, 0.3)
        self.code_error = rng.uniform(-0.4, 0.4)

    def tap(self, offset):
        shape = max(0.0, 1.0 - abs(self.code_error - offset))
        value = []
        for part in (math.cos(self.phase), math.sin(self.phase)):
            sample = self.amplitude * shape * part + self.rng.gauss(0, self.noise)
            value.append(int(clamp(round(sample), -(1 << 31), (1 << 31) - 1)))
        return tuple(value)

    def sums(self):
        self.phase += self.frequency
        self.code_error = clamp(self.code_error + self.rng.gauss(0, 0.02), -0.9, 0.9)
        rng = self.rng
        if rng.random() < 0.04:
            extreme = [-(1 << 31), (1 << 31) - 1, 0, 1, -1]
            lobe = [(rng.choice(extreme), rng.choice(extreme)) for _ in range(6)]
        else:
            lobe = [self.tap(1.0), self.tap(0.5), self.tap(0.0), self.tap(-0.5), self.tap(-1.0),
                    self.tap(0.0)]
        other = [(rng.getrandbits(16) - 32768, rng.getrandbits(16) - 32768) for _ in range(6)]
        return [lobe, other]


class Steer:
    """Sums that hold the discriminators at one end of their range, per script step.

    A step is (kind, direction, code_sign, dumps). "phase" holds the prompt near
    the largest angle the carrier discriminator reports, "spin" turns it by
    nearly the largest step the frequency discriminator reports.
    """

    def __init__(self, rng, four_quad, script):
        self.rng = rng
        self.half = 32768 if four_quad else 16384
        self.script = [list(step) for step in script]
        self.angle = rng.uniform(-1000, 1000)
        self.amplitude = 2.0 ** rng.uniform(26, 30.5)

    def remaining(self):
        return sum(step[3] for step in self.script)

    def sums(self):
        rng = self.rng
        kind, direction, code_sign, _ = self.script[0]
        self.script[0][3] -= 1
        if self.script[0][3] == 0:
            self.script.pop(0)
        margin = rng.uniform(30, 60)
        if kind == "phase":
            self.angle = direction * (self.half - margin)
        else:
            self.angle += direction * (self.half - 8 * margin)
        turn = 2 * math.pi * self.angle / 65536
        prompt = tuple(int(clamp(round(self.amplitude * part), SUM_MIN, SUM_MAX))
                       for part in (math.cos(turn), math.sin(turn)))
        half = (prompt[0] >> 1, prompt[1] >> 1)
        if code_sign > 0:
            early, late = prompt, (0, 0)
        elif code_sign < 0:
            early, late = (0, 0), prompt
        else:
            early, late = half, half
        lobe = [half, early, prompt, late, half, prompt]
        other = [(rng.getrandbits(16) - 32768, rng.getrandbits(16) - 32768) for _ in range(6)]
        return [lobe, other]


class FullScale:
    """Lobe sums taken from the ends of the 32-bit range, prompt pairs in turn."""

    VALUES = [SUM_MIN, SUM_MAX, 0, -1, 1]

    def __init__(self, rng):
        self.rng = rng
        self.prompts = [(i_sum, q_sum) for i_sum in self.VALUES for q_sum in self.VALUES]
        rng.shuffle(self.prompts)
        self.index = 0

    def sums(self):
        rng = self.rng
        prompt = self.prompts[self.index % len(self.prompts)]
        self.index += 1
        extreme = [SUM_MIN, SUM_MAX, SUM_MAX, SUM_MIN, 0]
        pick = rng.random()
        if pick < 0.2:
            early, late = (SUM_MAX, SUM_MAX), (SUM_MIN, SUM_MIN)
        elif pick < 0.4:
            early, late = (SUM_MIN, SUM_MIN), (SUM_MAX, SUM_MAX)
        elif pick < 0.5:
            early, late = prompt, (0, 0)
        else:
            early = (rng.choice(extreme), rng.choice(extreme))
            late = (rng.choice(extreme), rng.choice(extreme))
        lobes = []
        for _ in range(2):
            taps = [(rng.choice(extreme), rng.choice(extreme)) for _ in range(6)]
            lobes.append(taps)
        lobes[0][TAP_E], lobes[0][TAP_P], lobes[0][TAP_L] = early, prompt, late
        return lobes


FULL_GAIN = 0x07FF


class Fixed:
    def __init__(self, sums):
        self.value = sums

    def sums(self):
        return self.value


class SplitSignal:
    """Lobe sums of a BOC or AltBOC signal in the two-lobe approximation.

    The lane's lobe phase follows the code NCO, so the received subcarrier is
    lobe_ratio * code_error cycles ahead of it. Lobe 1 arrives at minus half the
    lobe phase constant and lobe 0 at plus half of it, plus the E5L path phase.
    """

    def __init__(self, rng, lobe_ratio, lobe_phase, path_phase, noise=True):
        self.rng = rng
        self.lobe_ratio = lobe_ratio / 2048.0
        self.half = (lobe_phase >> 1) / 65536.0
        self.path = path_phase / 65536.0
        self.amplitude = 2.0 ** rng.uniform(12, 29)
        self.noise = self.amplitude / 2.0 ** rng.uniform(3, 9) if noise else 0.0
        self.phase = rng.uniform(0, 1)
        self.frequency = rng.uniform(-0.02, 0.02)
        self.code_error = rng.uniform(-0.3, 0.3)

    def lobe(self, offset, turn):
        shape = max(0.0, 1.0 - abs(self.code_error - offset))
        value = []
        for part in (math.cos(2 * math.pi * turn), math.sin(2 * math.pi * turn)):
            sample = self.amplitude * shape * part + self.rng.gauss(0, self.noise)
            value.append(int(clamp(round(sample), SUM_MIN, SUM_MAX)))
        return tuple(value)

    def step(self):
        self.phase += self.frequency
        self.code_error = clamp(self.code_error + self.rng.gauss(0, 0.01), -0.45, 0.45)

    def sums(self):
        sub = self.lobe_ratio * self.code_error
        upper = self.phase - self.half + sub
        lower = self.phase + self.half + self.path - sub
        offsets = (0.5, 0.1, 0.0, -0.1, -0.5, 0.0)
        return [[self.lobe(offset, lower) for offset in offsets],
                [self.lobe(offset, upper) for offset in offsets]]


class Case:
    def __init__(self, seed, lanes):
        self.rng = random.Random(seed)
        # the synchronization settings, which the combiner passes on, come from a stream of
        # their own, so that the other draws of a case stay as they were
        self.sync_rng = random.Random(seed + 1)
        self.lanes = lanes
        self.e5_mode = 0
        self.sideband_cal = 0
        self.cn0_ctl = (4, 0)
        self.l1_channels = 48
        self.comb = {}
        self.loop = {}
        self.events = []
        self.inits = []
        self.dumps = []
        self.chunk = {}

    def init(self, ch, gen, carr=None, code=None):
        rng = self.rng
        if carr is None:
            carr = wrap(rng.getrandbits(32), 32) >> rng.randint(0, 12)
        if code is None:
            code = rng.getrandbits(30)
        ctl = loop_init(self.loop.setdefault(ch, LoopChannel()), gen, carr, code)
        self.comb.setdefault(ch, CombChannel()).cleared = True
        word, _ = update_word(ch, gen, ctl)
        self.events.append((0, 0, len(self.inits)))
        self.inits.append((pack([(ch, 7), (gen, 2), (carr, 32), (code, 32)]), word))

    def dump(self, ch, gen, cfg, signal, lane, split=0, saturated=None, lobe_ratio=None,
             ctl=None):
        rng = self.rng
        self.chunk[ch] = self.chunk.get(ch, rng.getrandbits(20)) + rng.randint(1, 40)
        if saturated is None:
            saturated = rng.choice([0, 0, 0, 1, 2, 3])
        dump = dict(ch=ch, gen=gen, chunk=self.chunk[ch], offset=rng.getrandbits(10),
                    split=split, saturated=saturated,
                    overrun=int(rng.random() < 0.1), sync_applied=int(rng.random() < 0.1),
                    sec_idx=rng.getrandbits(44), code_idx=rng.getrandbits(14),
                    code_frac=rng.getrandbits(32), ctl=ctl or random_ctl(rng), cfg=cfg,
                    lobe_ratio=rng.getrandbits(16) if lobe_ratio is None else lobe_ratio,
                    int_len=1 + len(self.dumps) % 255, sec_base=(len(self.dumps) * 37) % 2048,
                    sec_len=(len(self.dumps) * 11) % 4096,
                    sideband=int(ch >= self.l1_channels and self.e5_mode == 1),
                    sums=signal.sums(), **sync_settings(self.sync_rng))
        disc = comb_dump(self.comb.setdefault(ch, CombChannel()), dump, self.sideband_cal, self.cn0_ctl)
        ctl = loop_update(self.loop.setdefault(ch, LoopChannel()), dump, disc)
        word, bits = dump_word(dump)
        self.sample = dump
        self.last_disc = disc
        self.events.append((1, lane, len(self.dumps)))
        self.dumps.append((word, record_beats(dump, disc), update_word(ch, gen, ctl)[0],
                           disc_word(dump, disc)[0]))
        return bits

    def probe(self, ch, gen, cfg, lane, fraction):
        """A dump whose carrier sum has the given low 16 bits before the shift to the rate.

        With the fraction at 0x8000 (or 0x7FFF) an integrator that is one unit low (or high)
        moves the carrier rate by one, which the rounded rate would otherwise hide.
        Only pll_k1 of this dump is changed, because it alone does not reach the state.
        """
        rng = self.rng
        saved = hits.copy()
        for _ in range(2000):
            angle = rng.choice([1, -1]) * rng.uniform(300, 30000)
            turn = 2 * math.pi * angle / 65536
            amplitude = 2.0 ** rng.uniform(26, 30)
            prompt = (int(round(amplitude * math.cos(turn))), int(round(amplitude * math.sin(turn))))
            lobe = [prompt] * 6
            sums = [lobe, [(0, 0)] * 6]
            trial_cfg = dict(cfg, pll_k1=13 << 11)
            dump = dict(ch=ch, gen=gen, split=0, cfg=trial_cfg, ctl=random_ctl(rng), sums=sums,
                        lobe_ratio=0, int_len=1, sec_base=0, sec_len=0, sec_idx=0,
                        **sync_settings())
            disc = comb_dump(copy.deepcopy(self.comb[ch]), dump)
            state = copy.deepcopy(self.loop[ch])
            loop_update(state, dump, disc)
            base, error = state.carrier_sum, disc["pll"]
            # every angle is even, so the term is halved to reach odd fractions
            half = error // 2
            if half == 0:
                continue
            target = (fraction - base) & 0xFFFF
            zeros = (half & -half).bit_length() - 1
            if zeros > 15 or target & ((1 << zeros) - 1):
                continue
            modulus = 1 << (16 - zeros)
            odd = (half >> zeros) % modulus
            lowest = ((target >> zeros) * pow(odd, -1, modulus)) % modulus
            for mantissa in range(lowest or modulus, 2048, modulus):
                total = base + gain_term((13 << 11) | mantissa, error)
                if total & 0xFFFF == fraction and -(1 << 47) <= total < 1 << 47:
                    hits.clear()
                    hits.update(saved)
                    hits["probe"] += 1
                    probe_cfg = dict(cfg, pll_k1=(13 << 11) | mantissa)
                    return self.dump(ch, gen, probe_cfg, Fixed(sums), lane)
        raise SystemExit("no probe found for channel %d" % ch)

    def barrier(self):
        self.events.append((2, 0, 0))

    def reset(self):
        self.events.append((3, 0, 0))
        for state in self.comb.values():
            state.cleared = True
        for state in self.loop.values():
            state.initialized = False

    def write(self, folder, mode):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "events.hex"), "w") as out:
            for kind, lane, index in self.events:
                out.write("%08x\n" % pack([(kind, 4), (lane, 4), (index, 24)]))
        with open(os.path.join(folder, "inits.hex"), "w") as out:
            for request, update in self.inits:
                out.write("%x %x\n" % (request, update))
        with open(os.path.join(folder, "dumps.hex"), "w") as out:
            for dump, record, update, disc in self.dumps:
                out.write("%x %x %x %x\n" % (dump, record, update, disc))
        dump_bits = dump_word(self.sample)[1] if self.dumps else 0
        update_bits = update_word(0, 0, random_ctl(random.Random(0)))[1]
        disc_bits = disc_word(self.sample, self.last_disc)[1] if self.dumps else 0
        if self.cn0_ctl != (4, 0):
            with open(os.path.join(folder, "cn0_ctl.hex"), "w") as out:
                out.write("%08x\n" % (self.cn0_ctl[1] << 8 | self.cn0_ctl[0]))
        with open(os.path.join(folder, "counts.txt"), "w") as out:
            out.write("%d %d %d %d %d %d %d %d %d\n" % (
                len(self.events), len(self.inits), len(self.dumps), mode, dump_bits, update_bits,
                disc_bits, self.e5_mode, self.sideband_cal))


def check_physics(disc, cfg, ctl, signal):
    """A noise-free split dump against the two-lobe model, to a few units of rounding."""
    error = signal.lobe_ratio * (signal.code_error - wrap(ctl["sc_offset"], 32) / 2.0 ** 32)
    if ctl["mode"] in (MODE_OPEN, MODE_CODE_ONLY):
        return
    expect_sc = 32767 * math.sin(4 * math.pi * error)
    if abs(disc["sc"] - expect_sc) > 700:
        raise SystemExit("sc_disc %d, model %.0f at error %.3f" % (disc["sc"], expect_sc, error))
    hits["physics_sc"] += 1
    if abs(math.cos(2 * math.pi * error)) > 0.3 and cfg["pll_type"]:
        carrier = signal.phase + (0.5 if math.cos(2 * math.pi * error) < 0 else 0.0)
        expect = int(round(carrier * 65536))
        if abs(wrap(disc["pll"] - expect, 16)) > 120:
            raise SystemExit("pll_disc %d, model %d" % (disc["pll"], wrap(expect, 16)))
        hits["physics_pll"] += 1
    if cfg["dll_norm"] and 0.03 < abs(signal.code_error) < 0.4:
        if (disc["code"] > 0) != (signal.code_error > 0):
            raise SystemExit("code_disc %d at code error %.3f" % (disc["code"],
                                                                  signal.code_error))
        hits["physics_code"] += 1


def build(name, seed, lanes, cn0_ctl=(4, 0)):
    case = Case(seed, lanes)
    case.cn0_ctl = cn0_ctl
    rng = case.rng
    gens = {}
    mode = 0
    required = []

    if name in ("basic", "restart"):
        channels = list(range(0, 80, 7)) + [127]
        cfgs = {ch: random_cfg(rng) for ch in channels}
        signals = {ch: Signal(rng) for ch in channels}
        for ch in channels[:-1]:
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
        gens[channels[-1]] = 1
        rounds = 60 if name == "basic" else 25
        for round_index in range(rounds):
            for ch in rng.sample(channels, len(channels)):
                gen = gens[ch]
                split = int(rng.random() < 0.05)
                if rng.random() < 0.03:
                    gen = (gen + rng.randint(1, 3)) & 3
                # split dumps are answered open, whatever the loop's split-lobe rules
                cfg = dict(cfgs[ch], loop_closed=0) if split else cfgs[ch]
                case.dump(ch, gen, cfg, signals[ch], rng.randrange(lanes), split)
        if name == "restart":
            case.barrier()
            for ch in channels[:4]:
                # four starts wrap the generation back to the stored value
                for _ in range(4 if ch == channels[0] else 1):
                    gens[ch] = (gens[ch] + 1) & 3
                    case.init(ch, gens[ch])
                cfgs[ch] = random_cfg(rng, closed=1)
            for round_index in range(25):
                for ch in rng.sample(channels, len(channels)):
                    case.dump(ch, gens[ch], cfgs[ch], signals[ch], rng.randrange(lanes))
        required = ["data_idx%d_sec%d_%s" % (lobe, own, form) for lobe in range(2)
                    for own in range(2) for form in ("split", "single")]
        required += ["quad%d_%s" % (quad, form) for quad in range(2)
                     for form in ("split", "single")]
    elif name == "reset":
        channels = list(range(0, 80, 5))
        cfgs = {ch: random_cfg(rng, closed=1) for ch in channels}
        signals = {ch: Signal(rng) for ch in channels}
        for ch in channels:
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
        for round_index in range(20):
            for ch in rng.sample(channels, len(channels)):
                case.dump(ch, gens[ch], cfgs[ch], signals[ch], rng.randrange(lanes))
        # the reset comes while these dumps are in flight
        case.reset()
        for ch in channels[: len(channels) // 2]:
            gens[ch] = (gens[ch] + 1) & 3
            case.init(ch, gens[ch])
        for round_index in range(20):
            for ch in rng.sample(channels, len(channels)):
                case.dump(ch, gens[ch], cfgs[ch], signals[ch], rng.randrange(lanes))
    elif name in ("burst", "sustained"):
        mode = 1 if name == "burst" else 2
        channels = list(range(80))
        cfgs = {ch: random_cfg(rng, closed=1) for ch in channels}
        signals = {ch: Signal(rng) for ch in channels}
        for ch in channels:
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
        case.barrier()
        waves = 12 if name == "burst" else 1
        for wave in range(waves):
            order = rng.sample(channels, len(channels))
            per_wave = lanes if name == "burst" else len(channels)
            for index in range(per_wave):
                ch = order[index]
                case.dump(ch, gens[ch], cfgs[ch], signals[ch], index % lanes)
            if name == "burst":
                case.barrier()
        if name == "sustained":
            for round_index in range(4):
                for index, ch in enumerate(rng.sample(channels, len(channels))):
                    case.dump(ch, gens[ch], cfgs[ch], signals[ch], index % lanes)
    elif name == "saturate":
        # per channel: four-quadrant, gains, start rate, script, then an optional restart
        plans = [
            (5, 1, dict(pll_k1=FULL_GAIN, pll_k2=FULL_GAIN, pll_k3=FULL_GAIN, fll_k1=0, fll_k2=0,
                        dll_k1=FULL_GAIN),
             0, [("phase", 1, 1, 560), ("phase", -1, -1, 1100), ("phase", 1, 1, 600)], None),
            (17, 1, dict(pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=FULL_GAIN, fll_k2=FULL_GAIN,
                         dll_k1=0, carrier_to_code=MASK32, code_rate_nominal=1 << 29),
             0, [("spin", 1, 1, 580), ("spin", -1, -1, 1150)], None),
            (42, 0, dict(pll_k1=FULL_GAIN, pll_k2=FULL_GAIN, pll_k3=FULL_GAIN, fll_k1=FULL_GAIN,
                         fll_k2=FULL_GAIN, dll_k1=(1 << 11) | 2047),
             0, [("phase", -1, -1, 1100)], ((1 << 31) - 1, [("phase", 1, 1, 100)])),
            (79, 1, dict(pll_k1=FULL_GAIN, pll_k2=(6 << 11) | 1000, pll_k3=(14 << 11) | 500,
                         fll_k1=0, fll_k2=0, dll_k1=(4 << 11) | 1500),
             -(1 << 31), [("phase", -1, -1, 40), ("phase", 1, 1, 80)], None),
            (64, 1, dict(pll_k1=(2 << 11) | 1800, pll_k2=(1 << 11) | 2047, pll_k3=(3 << 11) | 1900,
                         fll_k1=(2 << 11) | 1024, fll_k2=(4 << 11) | 2000,
                         dll_k1=(3 << 11) | 700),
             rng.getrandbits(20), [("phase", 1, 1, 300), ("spin", -1, -1, 300),
                                   ("phase", 1, -1, 200)], None),
            (100, 0, dict(pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=FULL_GAIN, fll_k2=FULL_GAIN,
                          dll_k1=FULL_GAIN, carrier_to_code=MASK32),
             0, [("spin", 1, 1, 1150)], None),
        ]
        steers, cfgs, restarts = {}, {}, {}
        # carrier sums on a step of the rate, so a clamp one unit off shows
        probed = (5, 42, 79, 64)
        clamped = set()
        for ch, four_quad, gains, carr, script, restart in plans:
            cfgs[ch] = dict(random_cfg(rng, closed=1), pll_type=four_quad, **gains)
            steers[ch] = Steer(rng, four_quad, script)
            restarts[ch] = restart
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch], carr=carr, code=1 << 29)
        while any(steer.remaining() for steer in steers.values()):
            for ch in rng.sample(sorted(steers), len(steers)):
                if not steers[ch].remaining() and restarts[ch]:
                    carr, script = restarts[ch]
                    restarts[ch] = None
                    gens[ch] = (gens[ch] + 1) & 3
                    case.init(ch, gens[ch], carr=carr, code=1 << 29)
                    steers[ch] = Steer(rng, cfgs[ch]["pll_type"], script)
                if steers[ch].remaining():
                    case.dump(ch, gens[ch], cfgs[ch], steers[ch], rng.randrange(lanes))
                    state = case.loop[ch]
                    if abs(state.acc) >= (1 << 47) - (1 << 20):
                        clamped.add(ch)
                    inside = -(1 << 47) < state.vel < (1 << 47) - 1
                    if ch in probed and (steers[ch].remaining() % 10 == 0 or
                                         ch in clamped and inside):
                        case.probe(ch, gens[ch], cfgs[ch], rng.randrange(lanes),
                                   rng.choice([0x8000, 0x7FFF]))
        required = ["%s_%s" % (name, side) for name in ("a", "w", "carr", "code")
                    for side in ("high", "low")]
        required += ["%s_held_%s" % (name, side) for name in ("a", "w") for side in ("high", "low")]
        required += ["w_sum_past_49_bits", "probe"]
    elif name == "full_scale":
        channels = list(range(3, 128, 8))
        for index, ch in enumerate(channels):
            cfg = random_cfg(rng, closed=1)
            cfg.update(dll_type=index & 1, dll_norm=(index >> 1) & 1, pll_type=(index >> 2) & 1,
                       dump_ms_log2=15 if index & 8 else rng.choice([0, 1]))
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
            signal = FullScale(rng)
            for _ in range(50):
                case.dump(ch, gens[ch], cfg, signal, rng.randrange(lanes), saturated=3)
        required = ["code_div_full_scale", "lock_div_full_scale", "dot_difference_33_bits",
                    "code_operand_sat16", "nemlp_denominator_2_32", "code_disc_sat16",
                    "cordic_full_scale_left", "power_clamp", "cn0_zero", "cn0_block"]
    elif name in ("split", "split_sideband"):
        case.e5_mode = int(name == "split_sideband")
        case.sideband_cal = rng.getrandbits(16)
        channels = [2, 9, 20, 33, 47, 48, 55, 63, 70, 79]
        kinds = ["sine_boc11", "cosine_boc11", "altboc", "sine_boc61", "other"]
        plans = {}
        for index, ch in enumerate(channels):
            kind = kinds[index % len(kinds)]
            lobe_ratio = dict(sine_boc11=2048, cosine_boc11=2048, altboc=3072,
                              sine_boc61=12288).get(kind, rng.randint(1, 0xFFFF))
            lobe_phase = dict(sine_boc11=32768, sine_boc61=32768).get(kind, 0)
            if kind == "other":
                lobe_phase = rng.getrandbits(16)
            cfg = dict(random_cfg(rng, closed=0), lobe_phase=lobe_phase)
            path = case.sideband_cal if ch >= case.l1_channels and case.e5_mode else 0
            quiet = index % 3 == 0
            plans[ch] = (cfg, SplitSignal(rng, lobe_ratio, lobe_phase, path, noise=not quiet),
                         lobe_ratio, quiet)
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
        forms = [(MODE_CODE_ONLY, MODE_OPEN), (MODE_SUBCARRIER, MODE_PLL, MODE_FLL, MODE_COAST)]
        for round_index in range(48):
            for ch in rng.sample(channels, len(channels)):
                cfg, signal, lobe_ratio, quiet = plans[ch]
                signal.step()
                ctl = random_ctl(rng)
                # the form holds for stretches so the detectors warm up between changes
                ctl["mode"] = rng.choice(forms[(round_index // 12) % 2])
                miss = rng.uniform(-0.15, 0.15) / signal.lobe_ratio
                ctl["sc_offset"] = int(round((signal.code_error + miss) * 2.0 ** 32)) & MASK32
                split = int(rng.random() > 0.04)
                case.dump(ch, gens[ch], cfg, signal, rng.randrange(lanes), split,
                          lobe_ratio=lobe_ratio, ctl=ctl)
                if quiet and split:
                    check_physics(case.last_disc, cfg, ctl, signal)
        # full-scale lobe sums through the rotations
        for ch in channels[:3]:
            cfg = dict(random_cfg(rng, closed=0), lobe_phase=rng.getrandbits(16))
            signal = FullScale(rng)
            for _ in range(30):
                case.dump(ch, gens[ch], cfg, signal, rng.randrange(lanes), 1,
                          saturated=3, lobe_ratio=rng.choice([0xFFFF, 1, 3072]))
        required = ["envelope", "coherent", "envelope_fll", "form_change", "rotate_shift_17",
                    "physics_sc",
                    "physics_pll", "physics_code"]
        required += ["sym_dp%d_%s" % (lobe, side) for lobe in range(2) for side in ("high", "low")]
        required += ["data_idx%d_sec%d_%s" % (lobe, own, form) for lobe in range(2)
                     for own in range(2) for form in ("split", "single")]
        required += ["quad%d_%s" % (quad, form) for quad in range(2)
                     for form in ("split", "single")]
    elif name == "cn0_blocks":
        # strong signals through an outage, so code lock is gained at a block close and lost
        # on a short block inside the next one
        channels = [1, 30, 50, 77]
        plans = {}
        for index, ch in enumerate(channels):
            cfg = dict(random_cfg(rng, closed=0), dump_ms_log2=0, cn0_threshold=37)
            signal = Signal(rng)
            signal.amplitude = 2.0 ** rng.uniform(18, 26)
            signal.noise = signal.amplitude / 2.0 ** rng.uniform(4, 6)
            gens[ch] = rng.randint(0, 3)
            case.init(ch, gens[ch])
            plans[ch] = (cfg, signal, int(index % 2 == 1))
        for round_index in range(420):
            for ch in rng.sample(channels, len(channels)):
                cfg, signal, split = plans[ch]
                level = signal.amplitude
                if 200 <= round_index < 260:
                    signal.amplitude = 0.0
                fixed = Fixed(signal.sums())
                signal.amplitude = level
                if split:
                    fixed.value = [fixed.value[0], fixed.value[0]]
                ctl = dict(random_ctl(rng), mode=MODE_SUBCARRIER)
                case.dump(ch, gens[ch], cfg, fixed, rng.randrange(lanes), split, lobe_ratio=3072,
                          ctl=ctl)
        required = ["cn0_block", "cn0_short_block", "code_lock_gained", "code_lock_short_lost"]
    else:
        raise SystemExit("unknown case " + name)
    missing = [label for label in required if hits[label] == 0]
    if missing:
        raise SystemExit("case %s never reaches %s" % (name, ", ".join(missing)))
    return case, mode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cn0-ctl", type=lambda text: int(text, 16), default=4,
                        help="COMB_CN0 word, hex")
    args = parser.parse_args()
    case, mode = build(args.case, args.seed, args.lanes, (args.cn0_ctl & 0xF, args.cn0_ctl >> 8 & 0xFF))
    case.write(args.out, mode)
    print(" ".join("%s=%d" % item for item in sorted(hits.items())))


if __name__ == "__main__":
    main()

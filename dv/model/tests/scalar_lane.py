"""Sample-by-sample rendering of the lane arithmetic in plain integers, to check the vector model."""

import math

M32 = (1 << 32) - 1


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def table(m):
    angle = 2 * math.pi * (m + 0.5) / 64
    return math.floor(31 * math.cos(angle) + 0.5), math.floor(31 * math.sin(angle) + 0.5)


def code_sign(codes, slot, chip):
    return 1 - 2 * int(codes.code_bits(slot)[chip])


def secondary_sign(codes, channel, base, length, index):
    if length == 0:
        return 1
    return 1 - 2 * int(codes.secondary[channel][base + index % length])


def run(job, samples, codes):
    """Pre and post sums [lobe][tap][component], the wrap sample and the boundary flag."""
    cfg, ctl, nco = job.cfg, job.ctl, job.dyn.nco
    length = cfg.code_len
    modulus = length << 32
    epoch = nco.epoch
    sec_idx = list(nco.sec_idx)
    if (ctl.sync_toggle & 1) != (nco.sync_toggle & 1):
        epoch = (epoch + to_signed(ctl.epoch_delta, 8)) % cfg.int_len
        sec_idx = [(sec_idx[j] + to_signed(ctl.sec_delta[j], 12)) % cfg.sec_len[j]
                   if cfg.sec_len[j] else 0 for j in range(4)]

    rate = to_signed(ctl.carr_rate, 32)
    code_rate = ctl.code_rate & M32
    start = (nco.code_idx << 32) + nco.code_frac

    wrap = -1
    phases = []
    for n in range(1024):
        phase = start + n * code_rate
        if phase >= modulus:
            phase -= modulus
            if wrap < 0:
                wrap = n
        phases.append(phase)
    end_wrap = wrap < 0 and phases[1023] + code_rate >= modulus
    boundary = (wrap >= 0 or end_wrap) and epoch + 1 == cfg.int_len
    new_sec = [(sec_idx[j] + 1) % cfg.sec_len[j] if cfg.sec_len[j] else 0 for j in range(4)]

    pre = [[[0, 0] for _ in range(6)] for _ in range(2)]
    post = [[[0, 0] for _ in range(6)] for _ in range(2)]
    offsets = [cfg.vel_off * 2 ** 22, cfg.el_off * 2 ** 22, 0, -cfg.el_off * 2 ** 22,
               -cfg.vel_off * 2 ** 22, 0]
    for lobe in ((0, 1) if cfg.split else (0,)):
        pilot_slot = cfg.pilot_slot0 if lobe == 0 else cfg.pilot_slot1
        data_slot = cfg.data_slot0 if lobe == 0 else cfg.data_slot1
        pilot_j, data_j = (0, 1) if lobe == 0 else (2, 3)
        if_rate = job.if_rate_lo if lobe == 0 else job.if_rate_hi
        omega0 = ((job.chunk * 1024 * if_rate) % 2 ** 48) // 2 ** 16
        ratio = cfg.lobe_ratio
        lambda0 = ((ratio * nco.code_idx) * 2 ** 21 + (ratio * nco.code_frac) // 2 ** 11) % 2 ** 32
        lambda_rate = (ratio * code_rate) // 2 ** 11
        for n in range(1024):
            theta = (nco.carr_phase + n * rate) % 2 ** 32
            omega = (omega0 + n * (if_rate // 2 ** 16)) % 2 ** 32
            lobe_phase = (lambda0 + n * lambda_rate) % 2 ** 32
            if not cfg.split:
                phi = theta + omega
            elif lobe == 0:
                phi = theta - lobe_phase + omega
            else:
                phi = theta + lobe_phase + omega
            cosine, sine = table((phi % 2 ** 32) // 2 ** 26)
            level_i = 2 * int(samples[lobe][0][n]) + 1
            level_q = 2 * int(samples[lobe][1][n]) + 1
            wiped_i = level_i * cosine + level_q * sine
            wiped_q = level_q * cosine - level_i * sine
            current = new_sec if (wrap >= 0 and n >= wrap) else sec_idx
            for tap in range(6):
                data = tap == 5
                if data and not cfg.data_en:
                    continue
                tap_phase = phases[n] + offsets[tap]
                step = 0
                if tap_phase >= modulus:
                    tap_phase -= modulus
                    step = 1
                elif tap_phase < 0:
                    tap_phase += modulus
                    step = -1
                chip = tap_phase // 2 ** 32
                frac = tap_phase % 2 ** 32
                replica = code_sign(codes, data_slot if data else pilot_slot, chip)
                if cfg.sym_per_chip != 1:
                    symbol = ((frac // 2 ** 24) * cfg.sym_per_chip) // 2 ** 8
                    replica *= -1 if symbol % 2 else 1
                j = data_j if data else pilot_j
                replica *= secondary_sign(codes, job.ch, cfg.sec_base[j], cfg.sec_len[j],
                                          current[j] + step)
                target = post if (boundary and 0 <= wrap <= n) else pre
                target[lobe][tap][0] += wiped_i * replica
                target[lobe][tap][1] += wiped_q * replica
    return pre, post, wrap, boundary

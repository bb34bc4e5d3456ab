"""Bit-exact model of one lane job, as the lane arithmetic section defines it."""

from dataclasses import dataclass, field, replace

import numpy as np

CHUNK = 1024
WORD_SAMPLES = 32
MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
SUM_MAX = (1 << 31) - 1
SUM_MIN = -(1 << 31)
TAPS = ("VE", "E", "P", "L", "VL", "DP")
TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_DP = range(6)
N_TAPS = 6
N_LOBES = 2
N_CODES = 4

_table_phase = 2.0 * np.pi * (np.arange(64) + 0.5) / 64.0
COS_TABLE = np.floor(31.0 * np.cos(_table_phase) + 0.5).astype(np.int64)
SIN_TABLE = np.floor(31.0 * np.sin(_table_phase) + 0.5).astype(np.int64)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class LaneCfg:
    split: int = 0
    sideband_sel: int = 0
    altboc: int = 0
    data_en: int = 0
    sym_per_chip: int = 1
    int_len: int = 1
    code_len: int = 1023
    el_off: int = 512
    vel_off: int = 1024
    lobe_ratio: int = 0
    pilot_slot0: int = 0
    pilot_slot1: int = 0
    data_slot0: int = 0
    data_slot1: int = 0
    sec_base: list = field(default_factory=lambda: [0, 0, 0, 0])
    sec_len: list = field(default_factory=lambda: [0, 0, 0, 0])
    sec_offset: list = field(default_factory=lambda: [0, 0, 0, 0])
    sec_follow: list = field(default_factory=lambda: [0, 0, 0, 0])
    sym: int = 0
    bit_win: int = 0
    sec_win: int = 0


def data_sec(cfg):
    """Whether each lobe's data code (codes 1 and 3) has a secondary code."""
    return [int(cfg.sec_len[1] != 0), int(cfg.sec_len[3] != 0)]


@dataclass
class NcoCtl:
    carr_rate: int = 0
    code_rate: int = 0
    sc_offset: int = 0
    mode: int = 0
    sync_toggle: int = 0
    epoch_delta: int = 0
    sec_delta: list = field(default_factory=lambda: [0, 0, 0, 0])


@dataclass
class NcoState:
    carr_phase: int = 0
    carr_cycles: int = 0
    code_idx: int = 0
    code_frac: int = 0
    epoch: int = 0
    sec_idx: list = field(default_factory=lambda: [0, 0, 0, 0])
    saturated: list = field(default_factory=lambda: [0, 0])
    overrun: int = 0
    sync_toggle: int = 0
    sync_pending: int = 0


def zero_sums():
    return np.zeros((N_LOBES, N_TAPS, 2), dtype=np.int64)


@dataclass
class DynState:
    nco: NcoState = field(default_factory=NcoState)
    sums: np.ndarray = field(default_factory=zero_sums)
    lfsr: list = field(default_factory=lambda: [0, 0, 0, 0])

    def copy(self):
        nco = replace(self.nco, sec_idx=list(self.nco.sec_idx), saturated=list(self.nco.saturated))
        return DynState(nco=nco, sums=self.sums.copy(), lfsr=list(self.lfsr))


@dataclass
class Job:
    ch: int = 0
    gen: int = 0
    band: int = 0
    e5_mode: int = 0
    chunk: int = 0
    first: int = 0
    if_rate_lo: int = 0
    if_rate_hi: int = 0
    cfg: LaneCfg = field(default_factory=LaneCfg)
    ctl: NcoCtl = field(default_factory=NcoCtl)
    dyn: DynState = field(default_factory=DynState)

    def passes(self):
        return (0, 1) if self.cfg.split else (0,)


@dataclass
class LaneResult:
    pre: np.ndarray
    post: np.ndarray
    wrap: int
    end_wrap: bool
    boundary: bool
    offset: int
    dump_chunk: int
    dump_sec_idx: list
    dump_sums: np.ndarray
    dump_saturated: list
    dump_overrun: int
    sync_applied: int
    chunk_overrun: int
    boundary_idx: int
    boundary_frac: int
    dyn: DynState


def pass_codes(lobe):
    """Code numbers j of the pilot and data codes of a lobe pass."""
    return (0, 1) if lobe == 0 else (2, 3)


def pass_slots(cfg, lobe):
    if lobe == 0:
        return cfg.pilot_slot0, cfg.data_slot0
    return cfg.pilot_slot1, cfg.data_slot1


def codes_in_use(cfg):
    used = [0]
    if cfg.data_en:
        used.append(1)
    if cfg.split:
        used.append(2)
        if cfg.data_en:
            used.append(3)
    return used


def aligned_state(job):
    """Epoch and secondary indices after a pending alignment, and whether it applied."""
    nco = job.dyn.nco
    epoch = nco.epoch
    sec_idx = list(nco.sec_idx)
    if (job.ctl.sync_toggle & 1) == (nco.sync_toggle & 1):
        return epoch, sec_idx, False
    epoch = (epoch + signed(job.ctl.epoch_delta, 8)) % job.cfg.int_len
    for j in range(N_CODES):
        length = job.cfg.sec_len[j]
        sec_idx[j] = (sec_idx[j] + signed(job.ctl.sec_delta[j], 12)) % length if length else 0
    for j in range(1, N_CODES):
        length = job.cfg.sec_len[j]
        if job.cfg.sec_follow[j] & 1 and length:
            sec_idx[j] = (sec_idx[0] + (job.cfg.sec_offset[j] & 0x1F)) % length
    return epoch, sec_idx, True


def prompt_phases(job):
    """Reduced prompt phase per sample and the epoch wrap sample (or -1)."""
    cfg, nco = job.cfg, job.dyn.nco
    modulus = cfg.code_len << 32
    start = (nco.code_idx << 32) | nco.code_frac
    n = np.arange(CHUNK, dtype=np.int64)
    raw = start + n * (job.ctl.code_rate & MASK32)
    wrapped = raw >= modulus
    wrap = int(np.argmax(wrapped)) if wrapped.any() else -1
    return raw - modulus * wrapped.astype(np.int64), wrap


def wipeoff_phase(job, lobe):
    cfg, nco = job.cfg, job.dyn.nco
    n = np.arange(CHUNK, dtype=np.int64)
    rate = signed(job.ctl.carr_rate, 32)
    theta = (nco.carr_phase + n * rate) & MASK32

    if_rate = (job.if_rate_hi if lobe == 1 else job.if_rate_lo) & MASK48
    omega0 = ((job.chunk * CHUNK * if_rate) & MASK48) >> 16
    omega = (omega0 + n * (if_rate >> 16)) & MASK32
    if not cfg.split:
        return (theta + omega) & MASK32

    ratio = cfg.lobe_ratio
    lambda0 = (((ratio * nco.code_idx) << 21) + ((ratio * nco.code_frac) >> 11)) & MASK32
    lambda_rate = (ratio * (job.ctl.code_rate & MASK32)) >> 11
    lobe_phase = (lambda0 + n * lambda_rate) & MASK32
    if lobe == 0:
        return (theta - lobe_phase + omega) & MASK32
    return (theta + lobe_phase + omega) & MASK32


def replicas(job, lobe, codes, phase, wrap, sec_idx_old, sec_idx_new):
    """Replica of every tap per sample, shape (6, 1024), values -1, 0 or +1."""
    cfg = job.cfg
    modulus = cfg.code_len << 32
    pilot_j, data_j = pass_codes(lobe)
    pilot_slot, data_slot = pass_slots(cfg, lobe)
    offsets = [cfg.vel_off << 22, cfg.el_off << 22, 0, -(cfg.el_off << 22), -(cfg.vel_off << 22), 0]
    n = np.arange(CHUNK, dtype=np.int64)
    after_wrap = (n >= wrap) if wrap >= 0 else np.zeros(CHUNK, dtype=bool)
    out = np.zeros((N_TAPS, CHUNK), dtype=np.int64)

    for tap in range(N_TAPS):
        is_data = tap == TAP_DP
        if is_data and not cfg.data_en:
            continue
        j = data_j if is_data else pilot_j
        code = codes.code_signs(data_slot if is_data else pilot_slot)[:cfg.code_len]
        tap_phase = phase + offsets[tap]
        epoch_step = (tap_phase >= modulus).astype(np.int64) - (tap_phase < 0).astype(np.int64)
        tap_phase = tap_phase - epoch_step * modulus
        chip = tap_phase >> 32
        frac = tap_phase & MASK32
        value = code[chip]

        if cfg.sym_per_chip != 1:
            symbol = ((frac >> 24) * cfg.sym_per_chip) >> 8
            value = value * (1 - 2 * (symbol & 1))

        length = cfg.sec_len[j]
        if length:
            secondary = codes.secondary_signs(job.ch, cfg.sec_base[j], length)
            current = np.where(after_wrap, sec_idx_new[j], sec_idx_old[j])
            value = value * secondary[(current + epoch_step) % length]
        out[tap] = value
    return out


def correlate(levels_i, levels_q, phase, replica, split_at):
    """Pre and post sums per tap and component, shape (6, 2) each."""
    index = (phase >> 26).astype(np.int64)
    cosine = COS_TABLE[index]
    sine = SIN_TABLE[index]
    wiped_i = levels_i * cosine + levels_q * sine
    wiped_q = levels_q * cosine - levels_i * sine
    wiped = np.stack((wiped_i, wiped_q), axis=1)
    pre = replica[:, :split_at] @ wiped[:split_at]
    post = replica[:, split_at:] @ wiped[split_at:]
    return pre, post


def sat32(values):
    clamped = np.clip(values, SUM_MIN, SUM_MAX)
    return clamped, clamped != values


def run_job(job, samples, codes, word_overrun=None):
    """Correlate one chunk.

    `samples[lobe]` holds the pass's 1,024 sample codes as a pair (I, Q) of integer arrays,
    with overwritten ring words already zero. `word_overrun[lobe]` flags the chunk's 32 ring
    words that were read after being overwritten.
    """
    cfg = job.cfg
    nco = job.dyn.nco
    epoch, sec_idx_old, aligned = aligned_state(job)
    sums_in = zero_sums() if aligned else job.dyn.sums.copy()
    saturated_in = [0, 0] if aligned else list(nco.saturated)
    overrun_in = 0 if aligned else nco.overrun
    sync_pending = 1 if aligned else nco.sync_pending

    phase, wrap = prompt_phases(job)
    code_rate = job.ctl.code_rate & MASK32
    modulus = cfg.code_len << 32
    end_phase = int(phase[CHUNK - 1]) + code_rate
    end_wrap = wrap < 0 and end_phase >= modulus
    if end_wrap:
        end_phase -= modulus
    sec_idx_new = list(sec_idx_old)
    boundary = False
    if wrap >= 0 or end_wrap:
        epoch += 1
        for j in range(N_CODES):
            length = cfg.sec_len[j]
            sec_idx_new[j] = (sec_idx_old[j] + 1) % length if length else 0
        if epoch == cfg.int_len:
            epoch = 0
            boundary = True
    split_at = wrap if boundary and not end_wrap else CHUNK

    pre = zero_sums()
    post = zero_sums()
    for lobe in job.passes():
        levels_i = 2 * np.asarray(samples[lobe][0], dtype=np.int64) + 1
        levels_q = 2 * np.asarray(samples[lobe][1], dtype=np.int64) + 1
        replica = replicas(job, lobe, codes, phase, wrap, sec_idx_old, sec_idx_new)
        pre[lobe], post[lobe] = correlate(levels_i, levels_q, wipeoff_phase(job, lobe), replica,
                                          split_at)

    overrun_pre = overrun_post = chunk_overrun = 0
    if word_overrun is not None:
        for lobe in job.passes():
            flags = np.asarray(word_overrun[lobe], dtype=bool)
            first_post_word = split_at // WORD_SAMPLES
            last_pre_word = (split_at - 1) // WORD_SAMPLES
            chunk_overrun |= int(flags.any())
            overrun_pre |= int(flags[:last_pre_word + 1].any()) if split_at > 0 else 0
            overrun_post |= int(flags[first_post_word:].any()) if split_at < CHUNK else 0

    closed, clamped = sat32(sums_in + pre)
    saturated = [saturated_in[lobe] | int(clamped[lobe].any()) for lobe in range(N_LOBES)]
    dyn = job.dyn.copy()
    if boundary:
        dump_sums = closed
        dump_saturated = saturated
        dump_overrun = overrun_in | overrun_pre
        dyn.sums = post.copy()
        dyn.nco.saturated = [0, 0]
        dyn.nco.overrun = overrun_post
        sync_applied = sync_pending
        dyn.nco.sync_pending = 0
    else:
        dump_sums = None
        dump_saturated = None
        dump_overrun = 0
        dyn.sums = closed
        dyn.nco.saturated = saturated
        dyn.nco.overrun = overrun_in | overrun_pre
        sync_applied = 0
        dyn.nco.sync_pending = sync_pending

    phase64 = ((nco.carr_cycles << 32) | nco.carr_phase) + CHUNK * signed(job.ctl.carr_rate, 32)
    phase64 &= MASK64
    dyn.nco.carr_phase = phase64 & MASK32
    dyn.nco.carr_cycles = phase64 >> 32
    code_phase = end_phase
    dyn.nco.code_idx = code_phase >> 32
    dyn.nco.code_frac = code_phase & MASK32
    dyn.nco.epoch = epoch
    dyn.nco.sec_idx = sec_idx_new
    dyn.nco.sync_toggle = job.ctl.sync_toggle & 1

    # codes 2 and 3 of a single-lobe channel keep their states
    capture = (dyn.nco.code_idx - 2) % cfg.code_len
    used = codes_in_use(cfg)
    for lobe in job.passes():
        for j in pass_codes(lobe):
            slot = (cfg.pilot_slot0, cfg.data_slot0, cfg.pilot_slot1, cfg.data_slot1)[j]
            lfsr = j in used and codes.slots[slot].source == 1
            dyn.lfsr[j] = codes.lfsr_state_at(slot, capture) if lfsr else 0

    # a wrap between the chunk's last sample and the next chunk's first is counted in this
    # chunk, and its boundary is reported as sample 0 of the next chunk
    boundary_idx = boundary_frac = 0
    dump_chunk = job.chunk
    if boundary:
        boundary_phase = code_phase if end_wrap else int(phase[wrap])
        boundary_idx = boundary_phase >> 32
        boundary_frac = boundary_phase & MASK32
        if end_wrap:
            dump_chunk = job.chunk + 1

    return LaneResult(pre=pre, post=post, wrap=wrap, end_wrap=end_wrap, boundary=boundary,
                      offset=wrap if boundary and not end_wrap else 0, dump_chunk=dump_chunk,
                      dump_sec_idx=sec_idx_old, dump_sums=dump_sums,
                      dump_saturated=dump_saturated, dump_overrun=dump_overrun,
                      sync_applied=sync_applied, chunk_overrun=chunk_overrun,
                      boundary_idx=boundary_idx, boundary_frac=boundary_frac, dyn=dyn)

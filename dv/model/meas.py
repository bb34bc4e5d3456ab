"""Bit-exact model of the measurement records, from the specification's "Measurement
epochs", "Extrapolation" and "Records" parts of the measurement section."""

from .lane import MASK32

MASK64 = (1 << 64) - 1
REC_MEAS = 2
KIND_CHANNEL, KIND_EPOCH, KIND_MARK = 0, 1, 2
EPOCH_CHANNEL = 127

# ticks per sample of each stream: L1, E5, E5L, E5U
TICKS = {0: 2, 1: 1, 2: 2, 3: 2}


def locate(offset, stream):
    """Chunk and tick offset of an instant `offset` ticks after the stream's origin."""
    ticks = TICKS[stream]
    return (offset >> (9 + ticks)) & MASK32, offset & ((1 << (9 + ticks)) - 1)


def header(ch, gen, seq, flags, beats=4):
    return REC_MEAS | (ch & 0x7F) << 8 | (gen & 3) << 16 | beats << 18 | (seq & 0xFFFF) << 22 \
        | (flags & 0xFF) << 56


def wrap(value, modulus):
    return value % modulus if modulus else 0


def extrapolate(job, offset_ticks, stream):
    """The member's values at the instant, from the job of the chunk that holds it."""
    nco = job.dyn.nco
    ctl = job.ctl
    cfg = job.cfg
    ticks = TICKS[stream]
    epoch = nco.epoch
    sec0 = nco.sec_idx[0]
    if ctl.sync_toggle != nco.sync_toggle:
        epoch = wrap(epoch + ctl.epoch_delta, cfg.int_len)
        sec0 = wrap(sec0 + ctl.sec_delta[0], cfg.sec_len[0])
    rate = ctl.carr_rate - (1 << 32) if ctl.carr_rate >> 31 else ctl.carr_rate
    carrier = ((nco.carr_cycles << 32) + nco.carr_phase + ((rate * offset_ticks) >> (ticks - 1)))
    carrier &= MASK64
    modulus = cfg.code_len << 32
    code = (nco.code_idx << 32) + nco.code_frac + ((ctl.code_rate * offset_ticks) >> (ticks - 1))
    wrapped = int(code >= modulus)
    phase = code - modulus if wrapped else code
    if wrapped:
        epoch = (epoch + 1) % cfg.int_len
        sec0 = wrap(sec0 + 1, cfg.sec_len[0])
    offset = ctl.sc_offset - (1 << 32) if ctl.sc_offset >> 31 else ctl.sc_offset
    fine = phase
    if cfg.split:
        fine = phase + offset
        if fine < 0:
            fine += modulus
        elif fine >= modulus:
            fine -= modulus
    return {"carrier": carrier, "phase": phase, "fine": fine, "wrapped": wrapped,
            "epoch": epoch, "sec0": sec0}


def channel_record(job, epoch_number, offset_ticks, stream, seq):
    """The four beats of a member's channel record, as one 512-bit integer."""
    chunk, tick_offset = locate(offset_ticks, stream)
    values = extrapolate(job, tick_offset, stream)
    ctl = job.ctl
    flags = KIND_CHANNEL | job.cfg.split << 2 | values["wrapped"] << 3
    beat0 = header(job.ch, job.gen, seq, flags) | (epoch_number & MASK32) << 64 | chunk << 96
    beat1 = values["carrier"] | values["phase"] << 64
    beat2 = values["fine"] | (ctl.carr_rate & MASK32) << 64 | (ctl.code_rate & MASK32) << 96
    beat3 = (ctl.sc_offset & MASK32) | (values["epoch"] & 0xFF) << 32 \
        | (values["sec0"] & 0x7FF) << 40 | (ctl.mode & 7) << 52 | tick_offset << 64 \
        | stream << 80
    return beat0 | beat1 << 128 | beat2 << 256 | beat3 << 384


def epoch_record(epoch_number, instant, reported, absent, missing, bound=0, commanded=0):
    """The epoch record; `reported`, `absent` and `missing` are channel numbers."""
    def mask(channels):
        value = 0
        for ch in channels:
            value |= 1 << ch
        return value

    flags = KIND_EPOCH | bound << 2 | commanded << 3
    beat0 = header(EPOCH_CHANNEL, 0, epoch_number, flags) | (instant & MASK64) << 64
    return beat0 | mask(reported) << 128 | mask(absent) << 256 | mask(missing) << 384

"""Hex files for the lane and top testbenches, read with $readmemh."""

import os

import numpy as np

from .lane import N_CODES, N_LOBES, N_TAPS, WORD_SAMPLES, data_sec, signed
from .packing import hex_line

STREAM_L1, STREAM_E5, STREAM_E5L, STREAM_E5U = range(4)
STREAM_NAMES = ("l1", "e5", "e5l", "e5u")


def pass_stream(job, lobe):
    """Stream read by a lobe pass, from the band, the E5 mode and the configuration."""
    if job.band == 0:
        return STREAM_L1
    if job.e5_mode == 0:
        return STREAM_E5
    if job.cfg.split:
        return STREAM_E5L if lobe == 0 else STREAM_E5U
    return STREAM_E5U if job.cfg.sideband_sel else STREAM_E5L


def sums_value(sums):
    return [[{"i": int(sums[lobe, tap, 0]), "q": int(sums[lobe, tap, 1])} for tap in range(N_TAPS)]
            for lobe in range(N_LOBES)]


def lfsr_value(states):
    return [{"a": state & 0x3FFF, "b": state >> 14} for state in states]


def lane_cfg_value(cfg):
    value = dict(cfg.__dict__)
    value["sec"] = [{"base": cfg.sec_base[j], "len": cfg.sec_len[j], "offset": cfg.sec_offset[j],
                     "follow": cfg.sec_follow[j]} for j in range(N_CODES)]
    return value


def nco_value(nco):
    return dict(nco.__dict__)


def dyn_value(dyn):
    return {"nco": nco_value(dyn.nco), "sums": sums_value(dyn.sums), "lfsr": lfsr_value(dyn.lfsr)}


def job_value(job, loop_cfg=None):
    return {
        "ch": job.ch, "gen": job.gen, "band": job.band, "e5_mode": job.e5_mode,
        "chunk": job.chunk, "first": job.first, "if_rate_lo": job.if_rate_lo,
        "if_rate_hi": job.if_rate_hi,
        "cfg": {"lane": lane_cfg_value(job.cfg), "loop": loop_cfg or {}},
        "ctl": dict(job.ctl.__dict__), "dyn": dyn_value(job.dyn),
    }


def writeback_value(job, result):
    return {"ch": job.ch, "gen": job.gen, "chunk": job.chunk, "boundary": int(result.boundary),
            "overrun": result.chunk_overrun, "dyn": dyn_value(result.dyn)}


def dump_value(job, result, loop_cfg=None):
    if not result.boundary:
        return None
    return {"ch": job.ch, "gen": job.gen, "chunk": result.dump_chunk, "offset": result.offset,
            "split": job.cfg.split, "lobe_ratio": job.cfg.lobe_ratio, "int_len": job.cfg.int_len,
            "sec_base": job.cfg.sec_base[0], "sec_len": job.cfg.sec_len[0],
            "sym": job.cfg.sym, "bit_win": job.cfg.bit_win, "sec_win": job.cfg.sec_win,
            "data_en": job.cfg.data_en, "data_sec": data_sec(job.cfg),
            "saturated": result.dump_saturated,
            "overrun": result.dump_overrun, "sync_applied": result.sync_applied,
            "sec_idx": result.dump_sec_idx, "code_idx": result.boundary_idx,
            "code_frac": result.boundary_frac, "ctl": dict(job.ctl.__dict__),
            "cfg": loop_cfg or {}, "sums": sums_value(result.dump_sums)}


def ring_words(codes_i, codes_q):
    """256-bit ring words of consecutive samples, sample k in bits 8k+7..8k, I low."""
    codes_i = np.asarray(codes_i, dtype=np.int64) & 15
    codes_q = np.asarray(codes_q, dtype=np.int64) & 15
    packed = (codes_q << 4) | codes_i
    words = []
    for start in range(0, len(packed), WORD_SAMPLES):
        value = 0
        for k, byte in enumerate(packed[start:start + WORD_SAMPLES]):
            value |= int(byte) << (8 * k)
        words.append(value)
    return words


def unpack_ring_words(words):
    codes_i = []
    codes_q = []
    for word in words:
        for k in range(WORD_SAMPLES):
            byte = (word >> (8 * k)) & 0xFF
            codes_i.append(signed(byte & 15, 4))
            codes_q.append(signed(byte >> 4, 4))
    return np.array(codes_i, dtype=np.int64), np.array(codes_q, dtype=np.int64)


class HexWriter:
    def __init__(self, directory, banner):
        self.directory = directory
        self.banner = banner
        os.makedirs(directory, exist_ok=True)

    def write(self, name, lines):
        with open(os.path.join(self.directory, name), "w") as handle:
            handle.write("// {}\n".format(self.banner))
            for line in lines:
                handle.write(line + "\n")

    def records(self, name, package, type_name, values):
        width = package.width(type_name)
        self.write(name, [hex_line(package.pack(type_name, value), width) for value in values])

    def sparse_words(self, name, words, width=32):
        lines = []
        expected = None
        for address, word in enumerate(words):
            if word == 0:
                continue
            if address != expected:
                lines.append("@{:x}".format(address))
            lines.append(hex_line(int(word), width))
            expected = address + 1
        self.write(name, lines)


def write_codes(writer, package, codes, channels):
    writer.sparse_words("code_ram.hex", codes.ram_window_words())
    writer.records("slots.hex", package, "code_slot_t", [slot.__dict__ for slot in codes.slots])
    secondary = np.packbits(codes.secondary[:channels].reshape(-1, 8), axis=1, bitorder="little")
    writer.sparse_words("secondary.hex", secondary.reshape(-1, 4).view("<u4").reshape(-1))

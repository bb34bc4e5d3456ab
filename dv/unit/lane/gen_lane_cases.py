#!/usr/bin/env python3
"""Write the lane testbench's input and expected files for one case from the reference model."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, ROOT)

from dv.model import lane as model  # noqa: E402
from dv.model import signals  # noqa: E402
from dv.model.codes import CodeStore, CodeSlot, random_code, team_lfsr_slot  # noqa: E402

MASK32 = (1 << 32) - 1
WINDOW_CHIPS = 288
STREAM_L1, STREAM_E5, STREAM_E5L, STREAM_E5U = range(4)
DUMP_BITS = 1402


class Packer:
    """Packs fields MSB first into one integer."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, value, width):
        self.value = (self.value << width) | (int(value) & ((1 << width) - 1))
        self.width += width
        return self

    def hex(self):
        return format(self.value, "0{}x".format((self.width + 3) // 4))


def pack_lane_cfg(p, cfg):
    for j in (3, 2, 1, 0):
        p.put(cfg.sec_follow[j], 1).put(0, 3).put(cfg.sec_len[j], 12)
        p.put(cfg.sec_offset[j], 5).put(cfg.sec_base[j], 11)
    p.put(getattr(cfg, "sym", 0), 18).put(cfg.data_slot1, 6).put(0, 2).put(cfg.data_slot0, 6)
    p.put(0, 2).put(cfg.pilot_slot1, 6).put(0, 2).put(cfg.pilot_slot0, 6)
    p.put(cfg.lobe_ratio, 16).put(getattr(cfg, "sec_win", 0), 4).put(cfg.vel_off, 12)
    p.put(getattr(cfg, "bit_win", 0), 4).put(cfg.el_off, 12)
    p.put(0, 2).put(cfg.code_len, 14).put(cfg.int_len, 8).put(cfg.sym_per_chip, 4)
    p.put(cfg.data_en, 1).put(cfg.altboc, 1).put(cfg.sideband_sel, 1).put(cfg.split, 1)


def pack_ctl(p, ctl):
    for j in (3, 2, 1, 0):
        p.put(ctl.sec_delta[j], 12)
    p.put(ctl.epoch_delta, 8).put(ctl.sync_toggle, 1).put(ctl.mode, 3).put(ctl.sc_offset, 32)
    p.put(ctl.code_rate, 32).put(ctl.carr_rate, 32)


def pack_nco(p, nco):
    p.put(0, 89).put(nco.sync_pending, 1).put(nco.sync_toggle, 1).put(nco.overrun, 1)
    p.put(nco.saturated[1], 1).put(nco.saturated[0], 1)
    for j in (3, 2, 1, 0):
        p.put(nco.sec_idx[j], 11)
    p.put(nco.epoch, 8).put(nco.code_frac, 32).put(nco.code_idx, 14)
    p.put(nco.carr_cycles, 32).put(nco.carr_phase, 32)


def pack_sums(p, sums):
    for lobe in (1, 0):
        for tap in range(5, -1, -1):
            p.put(sums[lobe][tap][1], 32).put(sums[lobe][tap][0], 32)


def pack_dyn(p, dyn):
    for j in (3, 2, 1, 0):
        p.put(dyn.lfsr[j], 28)
    pack_sums(p, dyn.sums)
    pack_nco(p, dyn.nco)


def pack_job(job, loop_cfg):
    p = Packer()
    p.put(job.ch, 7).put(job.gen, 2).put(job.band, 1).put(job.e5_mode, 1).put(job.chunk, 32)
    p.put(job.first, 1).put(job.if_rate_lo, 48).put(job.if_rate_hi, 48)
    p.put(loop_cfg, 256)
    pack_lane_cfg(p, job.cfg)
    pack_ctl(p, job.ctl)
    pack_dyn(p, job.dyn)
    assert p.width == 1944
    return p.hex()


def pack_writeback(job, result):
    p = Packer()
    p.put(job.ch, 7).put(job.gen, 2).put(job.chunk, 32).put(int(result.boundary), 1)
    p.put(result.chunk_overrun, 1)
    pack_dyn(p, result.dyn)
    assert p.width == 1179
    return p.hex()


def pack_dump(job, result, loop_cfg):
    p = Packer()
    if not result.boundary:
        return "0" * ((DUMP_BITS + 3) // 4)
    _, sec_old, _ = model.aligned_state(job)
    p.put(job.ch, 7).put(job.gen, 2).put(result.dump_chunk, 32).put(result.offset, 10)
    p.put(job.cfg.split, 1).put(result.dump_saturated[1], 1).put(result.dump_saturated[0], 1)
    p.put(result.dump_overrun, 1).put(result.sync_applied, 1)
    cfg = job.cfg
    p.put(getattr(cfg, "sym", 0), 18).put(getattr(cfg, "bit_win", 0), 4)
    p.put(getattr(cfg, "sec_win", 0), 4).put(cfg.data_en, 1)
    p.put(int(cfg.sec_len[3] != 0), 1).put(int(cfg.sec_len[1] != 0), 1)
    p.put(cfg.lobe_ratio, 16)
    p.put(job.cfg.int_len, 8).put(job.cfg.sec_base[0], 11).put(job.cfg.sec_len[0], 12)
    for j in (3, 2, 1, 0):
        p.put(sec_old[j], 11)
    p.put(result.boundary_idx, 14).put(result.boundary_frac, 32)
    pack_ctl(p, job.ctl)
    p.put(loop_cfg, 256)
    pack_sums(p, result.dump_sums)
    assert p.width == DUMP_BITS
    return p.hex()


def pass_stream(job, lobe):
    if job.band == 0:
        return STREAM_L1
    if job.e5_mode == 0:
        return STREAM_E5
    if job.cfg.split:
        return STREAM_E5U if lobe else STREAM_E5L
    return STREAM_E5U if job.cfg.sideband_sel else STREAM_E5L


def chip_request(job, lobe, codes, result):
    """Request the lane must make for a pass, and the code generator's answer."""
    cfg = job.cfg
    length = cfg.code_len
    pilot_j, data_j = model.pass_codes(lobe)
    pilot_slot, data_slot = model.pass_slots(cfg, lobe)
    _, sec_start, _ = model.aligned_state(job)
    start = (job.dyn.nco.code_idx - 2) % length
    capture = (result.dyn.nco.code_idx - 2) % length
    window = (start + np.arange(WINDOW_CHIPS)) % length
    pilot_bits = codes.code_bits(pilot_slot)[window]
    data_bits = codes.code_bits(data_slot)[window] if cfg.data_en else np.zeros(WINDOW_CHIPS)

    def secondary(j):
        count = cfg.sec_len[j]
        if not count:
            return 0
        bits = codes.secondary[job.ch, cfg.sec_base[j]:cfg.sec_base[j] + count]
        x = sec_start[j]
        return int(bits[(x - 1) % count]) | int(bits[x]) << 1 | int(bits[(x + 1) % count]) << 2

    def next_state(slot, enabled):
        if not enabled or codes.slots[slot].source != 1:
            return 0
        return codes.lfsr_state_at(slot, capture)

    p = Packer()
    p.put(job.ch, 7).put(pilot_slot, 6).put(data_slot, 6).put(cfg.data_en, 1).put(start, 14)
    p.put(9, 4).put(job.dyn.lfsr[pilot_j], 28).put(job.dyn.lfsr[data_j], 28).put(capture, 14)
    p.put(cfg.sec_base[pilot_j], 11).put(cfg.sec_len[pilot_j], 12).put(sec_start[pilot_j], 11)
    p.put(cfg.sec_base[data_j], 11).put(cfg.sec_len[data_j], 12).put(sec_start[data_j], 11)
    for bits in (pilot_bits, data_bits):
        word = 0
        for i in range(WINDOW_CHIPS - 1, -1, -1):
            word = (word << 1) | int(bits[i])
        p.put(word, WINDOW_CHIPS)
    p.put(secondary(pilot_j), 3).put(secondary(data_j), 3)
    p.put(next_state(pilot_slot, True), 28).put(next_state(data_slot, cfg.data_en), 28)
    return p.hex()


def ring_words(job, lobe, codes_i, codes_q, overrun):
    lines = []
    stream = pass_stream(job, lobe)
    for w in range(32):
        word = 0
        for k in range(31, -1, -1):
            n = 32 * w + k
            word = (word << 8) | ((int(codes_q[n]) & 15) << 4) | (int(codes_i[n]) & 15)
        p = Packer().put(stream, 2).put(32 * job.chunk + w, 37).put(overrun[w], 1).put(word, 256)
        lines.append(p.hex())
    return lines


def end_of_chunk_wrap(job):
    """True when only the written-back phase wraps, at the end of the chunk."""
    modulus = job.cfg.code_len << 32
    start = (job.dyn.nco.code_idx << 32) | job.dyn.nco.code_frac
    rate = job.ctl.code_rate & MASK32
    return start + 1023 * rate < modulus <= start + 1024 * rate


class Case:
    def __init__(self, seed):
        self.rng = np.random.Generator(np.random.PCG64(seed))
        # a stream of its own, so that the other draws of a case stay as they were
        self.sync_rng = np.random.Generator(np.random.PCG64(seed + 1))
        self.codes = CodeStore()
        self.jobs = []
        self.words = []
        self.chips = []
        self.writebacks = []
        self.dumps = []
        self.loss_ref = []
        self.channels = set()

    def random_samples(self, count=1024):
        return (self.rng.integers(-8, 8, count), self.rng.integers(-8, 8, count))

    def run(self, job, samples, overrun=None, loop_cfg=None):
        """Add a job, returning the model's result so a chain can continue from it."""
        loop_cfg = int(self.rng.integers(0, 1 << 62)) if loop_cfg is None else loop_cfg
        overrun = overrun or {lobe: [0] * 32 for lobe in job.passes()}
        for lobe in job.passes():
            codes_i, codes_q = samples[lobe]
            for w in range(32):
                if overrun[lobe][w]:
                    codes_i[32 * w:32 * w + 32] = 0
                    codes_q[32 * w:32 * w + 32] = 0
        result = model.run_job(job, samples, self.codes, overrun)
        self.jobs.append(pack_job(job, loop_cfg))
        self.channels.add(job.ch)
        for lobe in job.passes():
            self.words.extend(ring_words(job, lobe, samples[lobe][0], samples[lobe][1],
                                         overrun[lobe]))
            self.chips.append(chip_request(job, lobe, self.codes, result))
        self.writebacks.append(pack_writeback(job, result))
        self.dumps.append(("1" if result.boundary else "0") + " " + pack_dump(job, result, loop_cfg))
        return result

    def memory_writes(self):
        """Host writes that load the code generator with the case's codes."""
        lines = []
        words = self.codes.ram.reshape(-1, 256)
        for address in np.nonzero(words.any(axis=1))[0]:
            value = 0
            for bit in words[address][::-1]:
                value = (value << 1) | int(bit)
            lines.append(Packer().put(0, 2).put(int(address), 12).put(value, 256).hex())
        # every slot is written, because the slot memory keeps no reset value and a used
        # slot can equal the model's default descriptor
        for index, slot in enumerate(self.codes.slots):
            p = Packer().put(0, 115).put(slot.source, 1).put(slot.ram_base, 20)
            p.put(slot.length, 14).put(slot.lfsr_len_a, 4).put(slot.lfsr_len_b, 4)
            for value in (slot.taps_a, slot.taps_b, slot.init_a, slot.init_b, slot.out_a,
                          slot.out_b, slot.short_len_a):
                p.put(value, 14)
            lines.append(Packer().put(2, 2).put(index, 12).put(p.value, 256).hex())
        for channel in sorted(self.channels):
            bits = self.codes.secondary[channel].reshape(-1, 256)
            for word in range(bits.shape[0]):
                value = 0
                for bit in bits[word][::-1]:
                    value = (value << 1) | int(bit)
                lines.append(Packer().put(1, 2).put(8 * channel + word, 12).put(value, 256).hex())
        return lines

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        for name, lines in (("jobs", self.jobs), ("words", self.words), ("chips", self.chips),
                            ("writebacks", self.writebacks), ("dumps", self.dumps),
                            ("loss_ref", self.loss_ref), ("memory", self.memory_writes())):
            with open(os.path.join(out, name + ".txt"), "w") as handle:
                handle.write("%d\n" % len(lines))
                for line in lines:
                    handle.write(line + "\n")


def next_job(job, result):
    nxt = model.Job(ch=job.ch, gen=job.gen, band=job.band, e5_mode=job.e5_mode,
                    chunk=job.chunk + 1, first=0, if_rate_lo=job.if_rate_lo,
                    if_rate_hi=job.if_rate_hi, cfg=job.cfg, ctl=job.ctl, dyn=result.dyn.copy())
    return nxt


def phase_before_wrap(length, rate, samples_before):
    """Prompt phase that reaches the epoch end after the given number of samples (fractional)."""
    return (length << 32) - int(samples_before * rate)


def set_phase(job, phase):
    job.dyn.nco.code_idx = phase >> 32
    job.dyn.nco.code_frac = phase & MASK32


def ram_slot(case, slot, length, seed, base):
    bits = random_code(length, seed)
    case.codes.load_ram(base, bits)
    case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=length))


def l1_job(case, ch=3, length=1023, rate_chips=1.023e6, fs=40.92e6):
    cfg = model.LaneCfg(code_len=length, int_len=1, el_off=512, vel_off=1024, data_en=1,
                        pilot_slot0=1, data_slot0=2)
    ctl = model.NcoCtl(carr_rate=int(case.rng.integers(0, 1 << 32)),
                       code_rate=signals.rate_word(rate_chips * 1.00001, fs))
    dyn = model.DynState()
    dyn.nco.carr_phase = int(case.rng.integers(0, 1 << 32))
    dyn.nco.carr_cycles = int(case.rng.integers(0, 1 << 32))
    job = model.Job(ch=ch, gen=1, band=0, chunk=int(case.rng.integers(0, 1 << 20)),
                    if_rate_lo=int(case.rng.integers(0, 1 << 48)), cfg=cfg, ctl=ctl, dyn=dyn)
    random_follow(case, cfg)
    return job


def random_follow(case, cfg):
    """Follower fields drawn at random; they act only on an alignment of a code with a length.
    The synchronization settings are drawn too, which the lane only passes on in the dump."""
    cfg.sec_follow = [int(value) for value in case.rng.integers(0, 2, 4)]
    cfg.sec_offset = [int(value) for value in case.rng.integers(0, 32, 4)]
    cfg.sym = int(case.sync_rng.integers(0, 1 << 18))
    cfg.bit_win = int(case.sync_rng.integers(0, 16))
    cfg.sec_win = int(case.sync_rng.integers(0, 16))


def chain(case, job, count, samples=None, overrun=None):
    for index in range(count):
        result = case.run(job, samples(index) if samples else
                          {lobe: case.random_samples() for lobe in job.passes()},
                          overrun(index) if overrun else None)
        job = next_job(job, result)
    return job


def case_bpsk_ram(case):
    ram_slot(case, 1, 1023, 1, 0)
    ram_slot(case, 2, 1023, 2, 4096)
    job = l1_job(case)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 700.3))
    chain(case, job, 3)


def case_boc11(case):
    ram_slot(case, 1, 4092, 3, 0)
    ram_slot(case, 2, 4092, 4, 8192)
    job = l1_job(case, length=4092)
    job.cfg.sym_per_chip = 2
    job.cfg.el_off = 100
    job.cfg.vel_off = 300
    set_phase(job, phase_before_wrap(4092, job.ctl.code_rate, 333.7))
    chain(case, job, 2)


def case_split(case, sideband):
    ram_slot(case, 4, 10230, 5, 0)
    ram_slot(case, 5, 10230, 6, 16384)
    case.codes.set_slot(6, team_lfsr_slot(10230, 7))
    case.codes.set_slot(7, team_lfsr_slot(10230, 8))
    cfg = model.LaneCfg(split=1, altboc=1, data_en=1, code_len=10230, int_len=1, el_off=150,
                        vel_off=600, lobe_ratio=3072, pilot_slot0=4, data_slot0=5,
                        pilot_slot1=6, data_slot1=7)
    fs = 40.92e6 if sideband else 81.84e6
    ctl = model.NcoCtl(carr_rate=int(case.rng.integers(0, 1 << 32)),
                       code_rate=signals.rate_word(10.23e6 * 0.99999, fs))
    job = model.Job(ch=40, gen=2, band=1, e5_mode=int(sideband),
                    chunk=int(case.rng.integers(0, 1 << 32)),
                    if_rate_lo=int(case.rng.integers(0, 1 << 48)),
                    if_rate_hi=int(case.rng.integers(0, 1 << 48)), cfg=cfg, ctl=ctl)
    job.dyn.nco.carr_phase = int(case.rng.integers(0, 1 << 32))
    set_phase(job, phase_before_wrap(10230, ctl.code_rate, 512.5))
    for j, slot in ((2, 6), (3, 7)):
        job.dyn.lfsr[j] = case.codes.lfsr_state_at(slot, (job.dyn.nco.code_idx - 2) % 10230)
    chain(case, job, 3)


def case_lfsr(case):
    case.codes.set_slot(8, team_lfsr_slot(10230, 9))
    cfg = model.LaneCfg(code_len=10230, int_len=2, el_off=200, vel_off=2048, pilot_slot0=8,
                        data_slot0=8)
    ctl = model.NcoCtl(carr_rate=123456789, code_rate=signals.rate_word(10.23e6, 81.84e6))
    job = model.Job(ch=33, gen=0, band=1, e5_mode=0, chunk=77, if_rate_lo=5 << 40, cfg=cfg, ctl=ctl)
    set_phase(job, phase_before_wrap(10230, ctl.code_rate, 1100.0))
    job.dyn.nco.epoch = 1
    job.dyn.lfsr[0] = case.codes.lfsr_state_at(8, (job.dyn.nco.code_idx - 2) % 10230)
    chain(case, job, 3)


def case_secondary(case):
    ram_slot(case, 1, 1023, 11, 0)
    ram_slot(case, 2, 1023, 12, 2048)
    case.codes.load_secondary(3, 100, case.rng.integers(0, 2, 20))
    case.codes.load_secondary(3, 300, [1, 0, 1, 1])
    job = l1_job(case)
    job.cfg.sec_base = [100, 300, 0, 0]
    job.cfg.sec_len = [20, 4, 0, 0]
    job.cfg.vel_off = 2048
    job.cfg.el_off = 1000
    job.dyn.nco.sec_idx = [19, 3, 0, 0]
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 900.0))
    chain(case, job, 3)
    set_phase(job, 1 << 31)
    job.dyn.nco.sec_idx = [7, 2, 0, 0]
    chain(case, job, 1)


def case_last_group(case):
    ram_slot(case, 1, 1023, 13, 0)
    ram_slot(case, 2, 1023, 14, 1024)
    for position in (1020.5, 1021.5, 1022.5, 1023.5):
        job = l1_job(case)
        job.cfg.int_len = 1
        set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, position))
        chain(case, job, 1)


def case_sample0(case):
    ram_slot(case, 1, 1023, 15, 0)
    ram_slot(case, 2, 1023, 16, 1024)
    job = l1_job(case)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 1023.5))
    assert end_of_chunk_wrap(job)
    result = case.run(job, {0: case.random_samples()})
    chain(case, next_job(job, result), 1)


def case_saturation(case):
    ram_slot(case, 1, 1023, 17, 0)
    ram_slot(case, 2, 1023, 18, 1024)
    job = l1_job(case)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 1500.0))
    top, bottom = (1 << 31) - 1, -(1 << 31)
    job.dyn.sums[0] = np.where(case.rng.integers(0, 2, (6, 2)) == 1, top - 5, bottom + 5)
    job = chain(case, job, 2)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 400.0))
    job.dyn.sums[0] = np.where(case.rng.integers(0, 2, (6, 2)) == 1, top, bottom)
    chain(case, job, 1)


def case_overrun(case):
    ram_slot(case, 1, 1023, 19, 0)
    ram_slot(case, 2, 1023, 20, 1024)
    job = l1_job(case)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 1300.0))
    flags = [[0] * 32, [0] * 30 + [1, 0], [0] * 32, [0] * 12 + [1] + [0] * 19]
    chain(case, job, 4, overrun=lambda index: {0: list(flags[index])})


def case_sync(case):
    ram_slot(case, 1, 1023, 21, 0)
    ram_slot(case, 2, 1023, 22, 1024)
    case.codes.load_secondary(3, 0, case.rng.integers(0, 2, 25))
    job = l1_job(case)
    job.cfg.int_len = 4
    job.cfg.sec_len = [25, 0, 0, 0]
    job.dyn.nco.epoch = 1
    job.dyn.nco.sec_idx = [4, 0, 0, 0]
    job.dyn.sums[0][2] = [1000, -1000]
    job.ctl.sync_toggle = 1
    job.ctl.epoch_delta = 2
    job.ctl.sec_delta = [(-6) & 0xFFF, 5, 0, 0]
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 2000.0))
    job = chain(case, job, 3)
    job.ctl = model.NcoCtl(carr_rate=job.ctl.carr_rate, code_rate=job.ctl.code_rate,
                           sync_toggle=0, epoch_delta=(-1) & 0xFF,
                           sec_delta=[24, (-7) & 0xFFF, 0, 0])
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 300.0))
    chain(case, job, 1)


def random_deltas(case, lengths):
    """Secondary index deltas of magnitude below each code's length."""
    return [int(case.rng.integers(1 - length, length)) & 0xFFF for length in lengths]


def case_sync_follow(case):
    """Alignments of a split channel whose four codes have secondary codes, some following
    code 0 at random offsets."""
    ram_slot(case, 4, 10230, 71, 0)
    ram_slot(case, 5, 10230, 72, 16384)
    case.codes.set_slot(6, team_lfsr_slot(10230, 73))
    case.codes.set_slot(7, team_lfsr_slot(10230, 74))
    channel = 44
    lengths = [100, 20, 4, 100]
    bases = [0, 128, 160, 192]
    for j in range(4):
        case.codes.load_secondary(channel, bases[j], case.rng.integers(0, 2, lengths[j]))
    cfg = model.LaneCfg(split=1, altboc=1, data_en=1, code_len=10230, int_len=1, el_off=150,
                        vel_off=600, lobe_ratio=3072, pilot_slot0=4, data_slot0=5,
                        pilot_slot1=6, data_slot1=7, sec_base=bases, sec_len=lengths)
    random_follow(case, cfg)
    cfg.sec_follow[1:3] = [1, 1]
    ctl = model.NcoCtl(carr_rate=int(case.rng.integers(0, 1 << 32)),
                       code_rate=signals.rate_word(10.23e6 * 1.00001, 81.84e6),
                       sync_toggle=1, epoch_delta=0,
                       sec_delta=random_deltas(case, lengths))
    job = model.Job(ch=channel, gen=2, band=1, e5_mode=0,
                    chunk=int(case.rng.integers(0, 1 << 32)),
                    if_rate_lo=int(case.rng.integers(0, 1 << 48)),
                    if_rate_hi=int(case.rng.integers(0, 1 << 48)), cfg=cfg, ctl=ctl)
    job.dyn.nco.carr_phase = int(case.rng.integers(0, 1 << 32))
    job.dyn.nco.sec_idx = [int(case.rng.integers(0, length)) for length in lengths]
    job.dyn.sums[0][2] = [1000, -1000]

    def lfsr_states(target):
        for j, slot in ((2, 6), (3, 7)):
            target.dyn.lfsr[j] = case.codes.lfsr_state_at(slot,
                                                          (target.dyn.nco.code_idx - 2) % 10230)

    # the first alignment lands in a chunk with an epoch wrap, the second in one without
    set_phase(job, phase_before_wrap(10230, ctl.code_rate, 600.5))
    lfsr_states(job)
    job = chain(case, job, 2)
    job.ctl = model.NcoCtl(carr_rate=ctl.carr_rate, code_rate=ctl.code_rate, sync_toggle=0,
                           epoch_delta=0,
                           sec_delta=random_deltas(case, lengths))
    job.cfg.sec_offset = [int(value) for value in case.rng.integers(0, 32, 4)]
    set_phase(job, 3000 << 32)
    lfsr_states(job)
    chain(case, job, 2)


def case_back_to_back(case):
    ram_slot(case, 1, 1023, 23, 0)
    ram_slot(case, 2, 1023, 24, 1024)
    ram_slot(case, 4, 10230, 25, 4096)
    ram_slot(case, 5, 10230, 26, 16384)
    case.codes.set_slot(6, team_lfsr_slot(10230, 27))
    case.codes.set_slot(7, team_lfsr_slot(10230, 28))
    for index in range(12):
        if index % 3 == 2:
            cfg = model.LaneCfg(split=1, altboc=1, data_en=1, code_len=10230, el_off=150,
                                vel_off=600, lobe_ratio=3072, pilot_slot0=4, data_slot0=5,
                                pilot_slot1=6, data_slot1=7)
            ctl = model.NcoCtl(carr_rate=int(case.rng.integers(0, 1 << 32)),
                               code_rate=signals.rate_word(10.23e6, 81.84e6))
            job = model.Job(ch=48 + index, gen=1, band=1, chunk=1000 + index,
                            if_rate_lo=int(case.rng.integers(0, 1 << 48)),
                            if_rate_hi=int(case.rng.integers(0, 1 << 48)), cfg=cfg, ctl=ctl)
            set_phase(job, int(case.rng.integers(0, 10000)) << 32)
            for j, slot in ((2, 6), (3, 7)):
                job.dyn.lfsr[j] = case.codes.lfsr_state_at(slot,
                                                           (job.dyn.nco.code_idx - 2) % 10230)
        else:
            job = l1_job(case, ch=index)
            set_phase(job, int(case.rng.integers(0, 1000)) << 32)
        chain(case, job, 1)


def case_loss(case, chunks):
    """Prompt sums of a double-precision correlator on the samples the lane gets."""
    bits = random_code(1023, 31)
    case.codes.load_ram(0, bits)
    case.codes.set_slot(1, CodeSlot(source=0, ram_base=0, length=1023))
    signal = signals.bpsk_signal(bits, doppler=1234.5, code_phase=100.25, carrier_phase=0.3,
                                 cn0_dbhz=45.0)
    stream = signals.l1_stream(seed=5)
    first_chunk = 40
    for index in range(chunks):
        chunk = first_chunk + index
        start = chunk * 1024
        state = signals.true_state(signal, stream, start, 1023)
        cfg = model.LaneCfg(code_len=1023, int_len=1, pilot_slot0=1, data_slot0=1)
        ctl = model.NcoCtl(carr_rate=state["carr_rate"], code_rate=state["code_rate"])
        job = model.Job(ch=2, gen=0, band=0, chunk=chunk, if_rate_lo=state["if_rate"], cfg=cfg,
                        ctl=ctl)
        job.dyn.nco.carr_phase = state["carr_phase"]
        job.dyn.nco.carr_cycles = state["carr_cycles"]
        job.dyn.nco.code_idx = state["code_idx"]
        job.dyn.nco.code_frac = state["code_frac"]
        codes_i, codes_q = signals.generate(stream, [signal], start, 1024)
        case.run(job, {0: (codes_i.copy(), codes_q.copy())}, loop_cfg=0)

        t = np.arange(start, start + 1024) / stream.rate
        chip_phase = signal.chip_phase(t)
        replica = signals.bits_to_signs(bits)[np.floor(chip_phase).astype(np.int64) % 1023]
        cycles = signal.carrier_cycles(t) + np.arange(start, start + 1024) * (
            stream.offset_frequency() / stream.rate)
        wiped = (signals.levels(codes_i) + 1j * signals.levels(codes_q)) * np.exp(
            -2j * np.pi * np.mod(cycles, 1.0))
        prompt = np.sum(wiped * replica)
        case.loss_ref.append("%.17g %.17g" % (prompt.real, prompt.imag))


def case_lfsr_writeback(case):
    ram_slot(case, 1, 1023, 41, 0)
    ram_slot(case, 2, 1023, 42, 1024)
    case.codes.set_slot(8, team_lfsr_slot(10230, 43))
    stale = [int(value) for value in case.rng.integers(1, 1 << 28, 4)]

    # ram pilot, data code off
    job = l1_job(case, ch=6)
    job.cfg.data_en = 0
    job.dyn.lfsr = list(stale)
    chain(case, job, 1)

    # ram pilot and data
    job = l1_job(case, ch=7)
    job.dyn.lfsr = list(stale)
    chain(case, job, 1)

    # lfsr pilot, ram data code off
    cfg = model.LaneCfg(code_len=10230, el_off=200, vel_off=400, pilot_slot0=8, data_slot0=2)
    ctl = model.NcoCtl(carr_rate=987654321, code_rate=signals.rate_word(10.23e6, 81.84e6))
    job = model.Job(ch=50, gen=3, band=1, e5_mode=0, chunk=4242, if_rate_lo=3 << 41, cfg=cfg,
                    ctl=ctl)
    set_phase(job, phase_before_wrap(10230, ctl.code_rate, 600.0))
    job.dyn.lfsr = list(stale)
    job.dyn.lfsr[0] = case.codes.lfsr_state_at(8, (job.dyn.nco.code_idx - 2) % 10230)
    chain(case, job, 2)


def case_if_offset(case):
    """Sideband channel with a 4 MHz offset on E5L only, at two chunks 2^20 apart."""
    ram_slot(case, 4, 10230, 51, 0)
    ram_slot(case, 5, 10230, 52, 16384)
    case.codes.set_slot(6, team_lfsr_slot(10230, 53))
    case.codes.set_slot(7, team_lfsr_slot(10230, 54))
    if_rate = int(round(4.0e6 / 40.92e6 * (1 << 48)))
    carr_rate = int(case.rng.integers(0, 1 << 32))
    carr_phase = int(case.rng.integers(0, 1 << 32))
    samples = {lobe: case.random_samples() for lobe in (0, 1)}
    lobe_sums = []
    for split, channel in ((1, 41), (0, 42)):
        for chunk in (5, (1 << 20) + 5):
            cfg = model.LaneCfg(split=split, altboc=split, data_en=1, code_len=10230,
                                el_off=150, vel_off=600, lobe_ratio=3072 if split else 0,
                                pilot_slot0=4, data_slot0=5, pilot_slot1=6, data_slot1=7)
            ctl = model.NcoCtl(carr_rate=carr_rate,
                               code_rate=signals.rate_word(10.23e6 * 1.00001, 40.92e6))
            job = model.Job(ch=channel, gen=1, band=1, e5_mode=1, chunk=chunk,
                            if_rate_lo=if_rate, if_rate_hi=0, cfg=cfg, ctl=ctl)
            job.dyn.nco.carr_phase = carr_phase
            set_phase(job, 1234 << 32)
            if split:
                for j, slot in ((2, 6), (3, 7)):
                    job.dyn.lfsr[j] = case.codes.lfsr_state_at(slot,
                                                               (job.dyn.nco.code_idx - 2) % 10230)
            result = case.run(job, {lobe: (samples[lobe][0].copy(), samples[lobe][1].copy())
                                    for lobe in job.passes()})
            lobe_sums.append(result.dyn.sums)

    # the offset phase follows the chunk number, so only the offset lobe differs
    assert not np.array_equal(lobe_sums[0][0], lobe_sums[1][0])
    assert np.array_equal(lobe_sums[0][1], lobe_sums[1][1])
    assert not np.array_equal(lobe_sums[2][0], lobe_sums[3][0])


def case_reset(case):
    """Jobs around a core reset; the testbench resets the lane while job 1 is in flight."""
    ram_slot(case, 1, 1023, 61, 0)
    ram_slot(case, 2, 1023, 62, 1024)
    ram_slot(case, 4, 10230, 63, 4096)
    ram_slot(case, 5, 10230, 64, 16384)
    chain(case, l1_job(case, ch=3), 1)
    chain(case, l1_job(case, ch=5), 1)
    job = l1_job(case, ch=5)
    set_phase(job, phase_before_wrap(1023, job.ctl.code_rate, 500.0))
    chain(case, job, 2)
    cfg = model.LaneCfg(split=1, altboc=1, data_en=1, code_len=10230, el_off=150, vel_off=600,
                        lobe_ratio=3072, pilot_slot0=4, data_slot0=5, pilot_slot1=4,
                        data_slot1=5)
    ctl = model.NcoCtl(carr_rate=int(case.rng.integers(0, 1 << 32)),
                       code_rate=signals.rate_word(10.23e6, 81.84e6))
    job = model.Job(ch=40, gen=2, band=1, chunk=99, if_rate_lo=int(case.rng.integers(0, 1 << 48)),
                    if_rate_hi=int(case.rng.integers(0, 1 << 48)), cfg=cfg, ctl=ctl)
    set_phase(job, 5000 << 32)
    chain(case, job, 1)


CASES = {
    "bpsk_ram": case_bpsk_ram,
    "boc11": case_boc11,
    "split_full": lambda case: case_split(case, False),
    "split_sideband": lambda case: case_split(case, True),
    "lfsr": case_lfsr,
    "secondary": case_secondary,
    "last_group": case_last_group,
    "sample0": case_sample0,
    "saturation": case_saturation,
    "overrun": case_overrun,
    "sync": case_sync,
    "sync_follow": case_sync_follow,
    "back_to_back": case_back_to_back,
    "loss": lambda case: case_loss(case, 160),
    "lfsr_writeback": case_lfsr_writeback,
    "if_offset": case_if_offset,
    "reset": case_reset,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = Case(args.seed)
    CASES[args.case](case)
    case.write(args.out)


if __name__ == "__main__":
    main()

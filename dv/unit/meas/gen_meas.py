#!/usr/bin/env python3
"""Scripts and expected records for the measurement unit's testbench.

The expected channel and epoch records are computed here from the
measurement section of the specification, with Python integers, never from
the design.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", ".."))
from dv.model.packing import Package  # noqa: E402

PKG = Package()
P = PKG.params

CHANNELS = 8
L1_CHANNELS = 4
LANES = 2
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

STREAM_L1, STREAM_E5, STREAM_E5L, STREAM_E5U = 0, 1, 2, 3
TICKS = {STREAM_L1: 2, STREAM_E5: 1, STREAM_E5L: 2, STREAM_E5U: 2}

# register word offsets of the unit, as byte offsets from the range base
REG = dict(CTRL=0x00, COMMAND=0x04, INTERVAL=0x08, BOUND=0x0C, NEXT_LO=0x10, NEXT_HI=0x14,
           EPOCH_COUNT=0x18, SKIP_COUNT=0x1C, STATUS=0x20, TIME_LO=0x24, TIME_HI=0x28,
           LAST_T_LO=0x2C, LAST_T_HI=0x30)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap_into(value, modulus):
    if modulus == 0:
        return 0
    if value < 0:
        return value + modulus
    if value >= modulus:
        return value - modulus
    return value


def locate(instant, origin, stream):
    """Chunk and tick offset of the instant on a stream, or None."""
    ticks = TICKS[stream]
    rel = (instant - origin) & MASK64
    if rel >> 63:
        return None
    return (rel >> (9 + ticks)) & MASK32, rel & ((1 << (9 + ticks)) - 1)


def extrapolate(job, offset, stream):
    """The channel record's fields for a member job, per the extrapolation rules."""
    ticks = TICKS[stream]
    code_len = job["code_len"]
    int_len = job["int_len"]
    sec_len = job["sec_len"]
    epoch = job["epoch"]
    sec_idx = job["sec_idx"]
    if job["sync_ctl"] != job["sync_dyn"]:
        epoch = wrap_into(epoch + job["epoch_delta"], int_len)
        sec_idx = wrap_into(sec_idx + job["sec_delta"], sec_len)
    carr_rate = signed(job["carr_rate"], 32)
    carrier = ((job["cycles"] << 32) + job["theta"] + ((carr_rate * offset) >> (ticks - 1))) & MASK64
    code = (job["idx"] << 32) + job["frac"] + ((job["code_rate"] * offset) >> (ticks - 1))
    wrapped = code >= code_len << 32
    phase = code - (code_len << 32) if wrapped else code
    if wrapped:
        epoch = 0 if epoch + 1 == int_len else epoch + 1
        sec_idx = 0 if sec_len == 0 or sec_idx + 1 >= sec_len else sec_idx + 1
    fine = phase
    if job["split"]:
        fine = phase + signed(job["sc_offset"], 32)
        if fine < 0:
            fine += code_len << 32
        elif fine >= code_len << 32:
            fine -= code_len << 32
    return dict(wrapped=wrapped, carrier=carrier, phase=phase, fine=fine, epoch=epoch,
                sec_idx=sec_idx)


def header(kind, ch, gen, seq, flag_a, flag_b):
    flags = kind | (flag_a << 2) | (flag_b << 3)
    return (P["REC_MEAS"] | ch << 8 | gen << 16 | P["MEAS_BEATS"] << 18 | seq << 22
            | flags << 56)


def channel_record(job, epoch_number, chunk, stream, offset, seq):
    result = extrapolate(job, offset, stream)
    beat0 = (header(0, job["ch"], job["gen"], seq, job["split"], int(result["wrapped"]))
             | epoch_number << 64 | chunk << 96)
    beat1 = result["carrier"] | result["phase"] << 64
    beat2 = result["fine"] | job["carr_rate"] << 64 | job["code_rate"] << 96
    beat3 = (job["sc_offset"] | result["epoch"] << 32 | result["sec_idx"] << 40
             | job["mode"] << 52 | offset << 64 | stream << 80)
    return [beat0, beat1, beat2, beat3]


def epoch_record(epoch_number, instant, bounded, commanded, reported, absent, missing):
    mask = lambda chans: sum(1 << c for c in chans)  # noqa: E731
    beat0 = header(1, 127, 0, epoch_number & 0xFFFF, bounded, commanded) | instant << 64
    return [beat0, mask(reported), mask(absent), mask(missing)]


def job_bits(job, stream):
    band = 1 if job["ch"] >= L1_CHANNELS else 0
    e5_mode = 1 if stream in (STREAM_E5L, STREAM_E5U) else 0
    sec = [dict(base=0, len=0) for _ in range(4)]
    sec[0]["len"] = job["sec_len"]
    lane = dict(split=job["split"], sideband_sel=job.get("sideband_sel", 0), altboc=0, data_en=0,
                sym_per_chip=1, int_len=job["int_len"], code_len=job["code_len"], el_off=0,
                vel_off=0, lobe_ratio=0, sec=sec)
    sec_idx = [0, 0, 0, 0]
    sec_idx[0] = job["sec_idx"]
    sec_delta = [0, 0, 0, 0]
    sec_delta[0] = job["sec_delta"]
    nco = dict(carr_phase=job["theta"], carr_cycles=job["cycles"], code_idx=job["idx"],
               code_frac=job["frac"], epoch=job["epoch"], sec_idx=sec_idx,
               sync_toggle=job["sync_dyn"])
    ctl = dict(sec_delta=sec_delta, epoch_delta=job["epoch_delta"], sync_toggle=job["sync_ctl"],
               mode=job["mode"], sc_offset=job["sc_offset"], code_rate=job["code_rate"],
               carr_rate=job["carr_rate"])
    value = dict(ch=job["ch"], gen=job["gen"], band=band, e5_mode=e5_mode, chunk=job["chunk"],
                 first=0, cfg=dict(lane=lane, loop={}), ctl=ctl, dyn=dict(nco=nco))
    return PKG.pack("job_t", value)


class Script:
    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def wr(self, name, value):
        self.add("wr", "%x" % REG[name], "%x" % value)

    def rd(self, name, value, mask=MASK32):
        self.add("rd", "%x" % REG[name], "%x" % value, "%x" % mask)

    def job(self, lane, job, stream):
        self.add("job", lane, "%x" % job_bits(job, stream))

    def expect(self, beats):
        self.add("expect", "".join("%032x" % beat for beat in reversed(beats)))

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


class Tracker:
    """Per-channel sequence numbers of channel records, by generation."""

    def __init__(self):
        self.seq = [0] * CHANNELS
        self.gen = [0] * CHANNELS

    def next(self, ch, gen):
        seq = self.seq[ch] if self.gen[ch] == gen else 0
        self.gen[ch] = gen
        self.seq[ch] = (seq + 1) & 0xFFFF
        return seq


def random_job(rng, ch, gen, chunk, split=None):
    code_len = rng.choice([511, 1023, 4092, 10230, 16383])
    int_len = rng.randint(1, 20)
    sec_len = rng.choice([0, 0, 4, 25, 100, 2048])
    job = dict(ch=ch, gen=gen, chunk=chunk, split=rng.randint(0, 1) if split is None else split,
               code_len=code_len, int_len=int_len, sec_len=sec_len,
               epoch=rng.randrange(int_len), sec_idx=rng.randrange(sec_len) if sec_len else 0,
               theta=rng.getrandbits(32), cycles=rng.getrandbits(32),
               idx=rng.randrange(code_len), frac=rng.getrandbits(32),
               carr_rate=rng.getrandbits(32), code_rate=rng.randint(0, 1 << 30),
               sc_offset=rng.getrandbits(32), mode=rng.randint(0, 5),
               sync_dyn=rng.randint(0, 1), sync_ctl=rng.randint(0, 1))
    job["epoch_delta"] = rng.randint(-(int_len - 1), int_len - 1)
    job["sec_delta"] = rng.randint(-(sec_len - 1), sec_len - 1) if sec_len else 0
    return job


def encode_job(job):
    """Two's complement fields as the packer wants them."""
    out = dict(job)
    out["epoch_delta"] = job["epoch_delta"] & 0xFF
    out["sec_delta"] = job["sec_delta"] & 0xFFF
    return out


def near_wrap(rng, job, offset, stream, exact):
    """Place the code phase so that the code wraps exactly at the instant or just before it."""
    ticks = TICKS[stream]
    step = (job["code_rate"] * offset) >> (ticks - 1)
    extra = 0 if exact or step == 0 else rng.randint(0, min(step - 1, 1 << 20))
    start = (job["code_len"] << 32) + extra - step
    job["idx"], job["frac"] = start >> 32, start & MASK32
    job["epoch"] = job["int_len"] - 1
    job["sync_ctl"] = job["sync_dyn"]


def setup_streams(script, origins, running=(1, 1, 1, 1)):
    for stream, origin in enumerate(origins):
        script.add("origin", stream, running[stream], "%x" % origin)


def periodic_epoch(script, instant, interval=0x100000):
    script.wr("INTERVAL", interval)
    script.wr("NEXT_LO", instant & MASK32)
    script.wr("NEXT_HI", instant >> 32)
    script.wr("CTRL", 1)
    script.add("wait_tick", "%x" % (instant - 200))
    script.add("wait_open", 1)
    script.wr("CTRL", 0)


def case_mix(rng):
    """Full band: reports, an earlier chunk, an end, a later chunk, an outsider and the bound."""
    script = Script()
    tracker = Tracker()
    origins = [0x1000, 0x1001, 0x1002, 0x1003]
    setup_streams(script, origins)
    instant = 0x40000 + rng.randrange(2048)
    streams = [STREAM_L1] * L1_CHANNELS + [STREAM_E5] * (CHANNELS - L1_CHANNELS)
    chunks = {}
    for ch in range(CHANNELS):
        chunks[ch], _ = locate(instant, origins[streams[ch]], streams[ch])
    live = [1, 1, 1, 1, 1, 1, 1, 0]
    next_chunk = [chunks[ch] - rng.randint(0, 3) for ch in range(CHANNELS)]
    next_chunk[3] = chunks[3] + 5
    for ch in range(CHANNELS):
        script.add("chan", ch, live[ch], "%x" % next_chunk[ch], streams[ch])
    script.wr("BOUND", 3000)
    periodic_epoch(script, instant)
    script.rd("STATUS", 0x3)
    script.rd("LAST_T_LO", instant & MASK32)
    script.add("wait_tick", "%x" % (instant + 16))

    reported, absent, missing = [], [], []
    gens = [1] * CHANNELS

    def send(lane, job):
        stream = streams[job["ch"]]
        script.job(lane, encode_job(job), stream)

    def report(lane, job):
        send(lane, job)
        stream = streams[job["ch"]]
        chunk, offset = locate(instant, origins[stream], stream)
        seq = tracker.next(job["ch"], job["gen"])
        script.expect(channel_record(job, 0, chunk, stream, offset, seq))
        reported.append(job["ch"])

    # channel 0: an earlier chunk first, then its member chunk
    send(0, random_job(rng, 0, gens[0], chunks[0] - 1))
    report(1, random_job(rng, 0, gens[0], chunks[0]))
    # channel 1: split-lobe with the fine delay
    report(0, random_job(rng, 1, gens[1], chunks[1], split=1))
    # channel 2: its run ends, and the new run's job is ignored
    script.add("ended", 2)
    absent.append(2)
    send(1, random_job(rng, 2, gens[2] + 1, chunks[2]))
    # channel 3: outside the set
    send(0, random_job(rng, 3, gens[3], chunks[3] + 5))
    # channel 4: the code wraps exactly at the instant, on an integration boundary
    job = random_job(rng, 4, gens[4], chunks[4], split=0)
    _, offset = locate(instant, origins[STREAM_E5], STREAM_E5)
    near_wrap(rng, job, offset, STREAM_E5, exact=True)
    report(1, job)
    # channel 5: a later chunk ends it
    send(0, random_job(rng, 5, gens[5], chunks[5] + 1))
    absent.append(5)
    # channel 6 never reports and is missing at the bound
    missing.append(6)
    script.expect(epoch_record(0, instant, 1, 0, reported, absent, missing))
    script.add("check")
    script.add("wait_open", 0)
    script.rd("EPOCH_COUNT", 1)
    script.rd("SKIP_COUNT", 0)
    return script


def case_sideband(rng):
    """Sideband mode: reference streams by lobe and sideband, sync alignment, every member."""
    script = Script()
    tracker = Tracker()
    origins = [0x2000, 0x1fff, 0x2101, 0x2100]
    setup_streams(script, origins, running=(1, 0, 1, 1))
    streams = [STREAM_L1] * L1_CHANNELS + [STREAM_E5L, STREAM_E5U, STREAM_E5L, STREAM_E5U]
    for epoch_number in range(3):
        instant = 0x6000 * (epoch_number + 1) + rng.randrange(4096)
        chunks = {ch: locate(instant, origins[streams[ch]], streams[ch]) for ch in range(CHANNELS)}
        for ch in range(CHANNELS):
            script.add("chan", ch, 1, "%x" % (chunks[ch][0] - rng.randint(0, 2)), streams[ch])
        script.wr("BOUND", 100000)
        periodic_epoch(script, instant)
        script.add("wait_tick", "%x" % (instant + 16))
        order = list(range(CHANNELS))
        rng.shuffle(order)
        for position, ch in enumerate(order):
            stream = streams[ch]
            split = 1 if ch == 4 else 0
            job = random_job(rng, ch, 1 + epoch_number // 2, chunks[ch][0], split=split)
            job["sideband_sel"] = 1 if stream == STREAM_E5U else 0
            if ch == 6:
                job["sync_ctl"] = 1 - job["sync_dyn"]
            if ch == 2 and epoch_number == 1:
                near_wrap(rng, job, chunks[ch][1], stream, exact=False)
            script.job(position % LANES, encode_job(job), stream)
            seq = tracker.next(ch, job["gen"])
            script.expect(channel_record(job, epoch_number, chunks[ch][0], stream, chunks[ch][1],
                                         seq))
        script.expect(epoch_record(epoch_number, instant, 0, 0, order, [], []))
        script.add("check")
        script.add("wait_open", 0)
    script.rd("EPOCH_COUNT", 3)
    return script


def case_random(rng):
    """Random NCO states and rates over many epochs, full band, every channel a member."""
    script = Script()
    tracker = Tracker()
    origins = [rng.randrange(1 << 12) for _ in range(4)]
    setup_streams(script, origins)
    streams = [STREAM_L1] * L1_CHANNELS + [STREAM_E5] * (CHANNELS - L1_CHANNELS)
    instant = 0x10000
    for epoch_number in range(12):
        instant += 0x800 + rng.randrange(0x2000)
        chunks = {ch: locate(instant, origins[streams[ch]], streams[ch]) for ch in range(CHANNELS)}
        for ch in range(CHANNELS):
            script.add("chan", ch, 1, "%x" % chunks[ch][0], streams[ch])
        periodic_epoch(script, instant)
        script.add("wait_tick", "%x" % (instant + 8))
        for ch in range(CHANNELS):
            stream = streams[ch]
            job = random_job(rng, ch, rng.randint(0, 3), chunks[ch][0])
            if rng.random() < 0.25:
                near_wrap(rng, job, chunks[ch][1], stream, exact=rng.random() < 0.5)
            script.job(rng.randrange(LANES), encode_job(job), stream)
            seq = tracker.next(ch, job["gen"])
            script.expect(channel_record(job, epoch_number, chunks[ch][0], stream, chunks[ch][1],
                                         seq))
        script.expect(epoch_record(epoch_number, instant, 0, 0, list(range(CHANNELS)), [], []))
        script.add("check")
        script.add("wait_open", 0)
    return script


CASES = dict(mix=case_mix, sideband=case_sideband, random=case_random)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    CASES[args.case](rng).write(args.output)


if __name__ == "__main__":
    main()

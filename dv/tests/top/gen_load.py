#!/usr/bin/env python3
"""Full-load case for tb_top: every channel of the full build split into two lobe streams."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

from dv.model import acq, signals  # noqa: E402
from dv.model.codes import CodeSlot, random_code, team_lfsr_slot  # noqa: E402
from dv.model.lane import CHUNK, MASK32, LaneCfg  # noqa: E402
from dv.model.stimulus import STREAM_E5, STREAM_L1  # noqa: E402
from gen_acq import AcqCase, reg_acq  # noqa: E402
from gen_top import (REG_LATE, REG_OVERRUN, REG_REFUSED, default_loop_cfg,  # noqa: E402
                     reg_ring, RING_STATUS, start_state)

L1_CHANNELS = 48
E5_CHANNELS = 32
LANES = 8
L1_SLOTS = 32
E5_SLOTS = 32
CN0_DBHZ = 50.0

# ten milliseconds of tracking
L1_RUN_CHUNKS = 400
E5_RUN_CHUNKS = 800

# samples between the end of the start commands and each band's start chunk
START_LEAD_CHUNKS = 3

# boundary to applied update, 20 us of core cycles, and the least ring slack
LATENCY_LIMIT = 8184
SLACK_LIMIT_PERCENT = 25

# channels whose records are compared with the model bit for bit
CHECKED = (5, L1_CHANNELS + 7)


class LoadChannel:
    """One split channel, open loop, started exactly on its own signal."""

    def __init__(self, ch, stream, cfg, signal, start_chunk, chunks, lfsr_slots):
        self.ch = ch
        self.cfg = cfg
        self.signal = signal
        self.start_chunk = start_chunk
        self.chunks = chunks
        self.nco, self.state = start_state(signal, stream, start_chunk, cfg)
        self.lfsr = [0, 0, 0, 0]
        self.lfsr_slots = lfsr_slots
        self.loop_cfg = default_loop_cfg()


def l1_channel(case, ch, stream, start_chunk, shift=0.0):
    """Sine-phased BOC(1,1) on a 1,023-chip RAM code, tracked as two BPSK lobes."""
    slot = ch % L1_SLOTS
    bits = random_code(1023, 4000 + slot)
    if ch < L1_SLOTS:
        base = slot * 1024
        case.codes.load_ram(base, bits)
        case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=1023))
    # the boundaries of all channels fall in one chunk; channels sharing a code sit 16 chips
    # apart, so a lane that reads the other one's context correlates nothing
    code_phase = 1023 * 2 + 100.25 + shift + 0.5 * ch
    doppler = -3000.0 + 125.0 * ch
    signal = signals.boc_signal(bits, 2, chip_rate=signals.F_CHIP_L1, carrier=signals.F_L1,
                                doppler=doppler, code_phase=code_phase, cn0_dbhz=CN0_DBHZ)
    cfg = LaneCfg(split=1, int_len=1, code_len=1023, el_off=512, vel_off=1024, lobe_ratio=2048,
                  pilot_slot0=slot, pilot_slot1=slot, sec_base=[0, 0, 0, 0],
                  sec_len=[0, 0, 0, 0])
    return LoadChannel(ch, stream, cfg, signal, start_chunk, L1_RUN_CHUNKS, ())


def e5_channel(case, ch, stream, start_chunk, shift=0.0):
    """AltBOC(15,10) on 10,230-chip LFSR pilot codes, tracked as two BPSK lobes."""
    index = ch - L1_CHANNELS
    slot_a = L1_SLOTS + index
    slot_b = L1_SLOTS + (index + 1) % E5_SLOTS
    for slot in (slot_a, slot_b):
        if case.codes.slots[slot].source == 0:
            case.codes.set_slot(slot, team_lfsr_slot(10230, 5000 + slot))
    pilot_a = case.codes.code_bits(slot_a)
    pilot_b = case.codes.code_bits(slot_b)
    data_a = random_code(10230, 6000 + 2 * index)
    data_b = random_code(10230, 6001 + 2 * index)
    code_phase = 10230 * 2 + 300.5 + shift + 3.5 * index
    doppler = 2500.0 - 150.0 * index
    signal = signals.altboc_signal([data_a, pilot_a, data_b, pilot_b], doppler=doppler,
                                   code_phase=code_phase, cn0_dbhz=CN0_DBHZ)
    cfg = LaneCfg(split=1, altboc=1, int_len=1, code_len=10230, el_off=128, vel_off=256,
                  lobe_ratio=3072, pilot_slot0=slot_a, pilot_slot1=slot_b,
                  sec_base=[0, 0, 0, 0], sec_len=[0, 0, 0, 0])
    channel = LoadChannel(ch, stream, cfg, signal, start_chunk, E5_RUN_CHUNKS, (slot_a, slot_b))
    prompt = channel.nco["code_idx"]
    channel.lfsr[0] = case.codes.lfsr_state_at(slot_a, (prompt - 2) % 10230)
    channel.lfsr[2] = case.codes.lfsr_state_at(slot_b, (prompt - 2) % 10230)
    channel.state["lfsr"] = list(channel.lfsr)
    return channel


def boundary_chunk(channel):
    """Chunk that holds the channel's first integration boundary."""
    modulus = channel.cfg.code_len << 32
    phase = (channel.nco["code_idx"] << 32) | channel.nco["code_frac"]
    samples = -(-(modulus - phase) // channel.state["code_rate"])
    return channel.start_chunk + samples // CHUNK


def aligned(build):
    """The band's channels with the code delay shifted, a chip at a time, until every first
    boundary lies in one chunk, the worst burst of updates."""
    for shift in range(128):
        members = build(float(shift))
        if len({boundary_chunk(channel) for channel in members}) == 1:
            return members
    raise SystemExit("full_load: no delay puts every first boundary of a band in one chunk")


def prompt_floor(records):
    """A quarter of the weakest prompt of the model's records, the least a channel of the
    same band must show when its lane correlates its own code."""
    weakest = None
    for record, _ in records:
        total = 0
        for beat in (3, 6):
            for part in range(2):
                value = (record >> (128 * beat + 32 * part)) & MASK32
                total += abs(value - (1 << 32) if value >> 31 else value)
        weakest = total if weakest is None else min(weakest, total)
    return weakest // 4


def search_cfg(channel):
    """An L1 search for channel 0's own BOC(1,1) code, three Doppler bins around it."""
    decimation = 10
    rate = signals.FS_HALF / decimation
    period = 1023 * 4
    first = channel.signal.doppler - 500.0
    cfg = acq.AcqCfg(stream=STREAM_L1, decim=decimation, shift=8,
                     freq=signals.rate_word(4.092e6, signals.FS_HALF), slot=0, sym=2,
                     ch=channel.ch, code_len=1023, period=period,
                     code_rate=(1023 << 32) // period, bin_first=signals.rate_word(first, rate),
                     bin_step=signals.rate_word(500.0, rate), bins=3, mask_d=0x1F,
                     mask_c=0x1FFF, mask_i=0x1FFF, psh=5)
    cfg.words = -(-cfg.needed_samples() // 32)
    return cfg


def search_record(cfg):
    """The header and snapshot stream of a whole search; its start sample, sums and peaks
    depend on when the search starts and are left unchecked."""
    header = 4 | cfg.ch << 8 | 4 << 18 | acq.FLAG_DONE << 56
    mask = (1 << 64) - 1 | 3 << 106
    return header | STREAM_L1 << 106, mask


def case_full_load():
    case = AcqCase("full_load", lanes=LANES, l1_channels=L1_CHANNELS, e5_channels=E5_CHANNELS)
    l1 = signals.l1_stream(seed=81)
    e5 = signals.e5_stream(seed=82)
    l1_start = 8
    e5_start = 2 * l1_start
    l1_members = aligned(lambda shift: [l1_channel(case, ch, l1, l1_start, shift)
                                        for ch in range(L1_CHANNELS)])
    e5_members = aligned(lambda shift: [e5_channel(case, ch, e5, e5_start, shift)
                                        for ch in range(L1_CHANNELS, L1_CHANNELS + E5_CHANNELS)])
    channels = l1_members + e5_members
    l1_end = l1_start + L1_RUN_CHUNKS
    e5_end = e5_start + E5_RUN_CHUNKS
    case.add_stream(STREAM_L1, l1, [channel.signal for channel in l1_members], l1_end + 4)
    case.add_stream(STREAM_E5, e5, [channel.signal for channel in e5_members], e5_end + 8)

    script = case.script
    script.wait(0x1000)
    # a ring of 1,023 records holds the whole run, so software reads it only at the end
    case.setup(ring_size_log2=17)
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.note("both streams from sample 0, starts a few chunks ahead")
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    script.add("wait_samples", "l1", "%x" % ((l1_start - START_LEAD_CHUNKS) * CHUNK), "%x" % 0x40000)
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    cfg = search_cfg(l1_members[0])
    case.acq_ring()
    case.configure(cfg)
    script.note("an acquisition snapshot and search beside the tracking load")
    script.add("wait_samples", "l1", "%x" % ((l1_start + 40) * CHUNK), "%x" % 0x800000)
    script.wr(reg_acq(acq.REG_CTRL), acq.CTRL_START)
    case.acq_records.append(search_record(cfg))

    for channel in channels:
        if channel.ch in CHECKED:
            case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                       channel.state, channel.chunks - 2, 8)
    floors = {}
    for band, members in ((0, l1_members), (1, e5_members)):
        mine = [record for record in case.records
                if ((record[0] >> 8) & 0x7F) in [channel.ch for channel in members]]
        floors[band] = prompt_floor(mine)
    for channel in channels:
        if channel.ch not in CHECKED:
            script.add("loose", "%x" % channel.ch, "%x" % floors[int(channel.ch >= L1_CHANNELS)])

    script.note("ten milliseconds of full load")
    script.add("wait_samples", "l1", "%x" % (l1_end * CHUNK), "%x" % 0x800000)
    script.add("wait_samples", "e5", "%x" % (e5_end * CHUNK), "%x" % 0x100000)
    script.add("dumps", "%x" % (8 * (L1_CHANNELS + E5_CHANNELS)), "%x" % 0x100000)
    script.add("acq_records", "1", "%x" % 0x800000)
    script.add("load_check", "%x" % SLACK_LIMIT_PERCENT, "%x" % LATENCY_LIMIT)
    for channel in channels:
        case.stop(channel.ch)
    script.add("allow_drops", "0")
    script.add("acq_final")
    script.add("final", "%x" % 0x8000)
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, 0)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    case = case_full_load()
    case.write(args.out, "dv/tests/top/gen_load.py")
    print("full_load: %d model records for channels %s" % (len(case.records), list(CHECKED)))
    return 0


if __name__ == "__main__":
    sys.exit(main())

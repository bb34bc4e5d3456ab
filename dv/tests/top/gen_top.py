#!/usr/bin/env python3
"""Case folders for tb_top: sample streams, host script and expected dump records."""

import argparse
import copy
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import signals, tlm  # noqa: E402
from dv.model.codes import CodeSlot, CodeStore, random_code, team_lfsr_slot  # noqa: E402
from dv.model.comb import record_word  # noqa: E402
from dv.model.lane import CHUNK, MASK32, LaneCfg, NcoState  # noqa: E402
from dv.model.packing import Package  # noqa: E402
from dv.model.stimulus import (STREAM_E5, STREAM_E5L, STREAM_E5U, STREAM_L1,  # noqa: E402
                               lane_cfg_value, pass_stream)

STREAM_FILES = {STREAM_L1: "l1", STREAM_E5: "e5", STREAM_E5L: "e5l", STREAM_E5U: "e5u"}
RATES = {STREAM_L1: signals.FS_HALF, STREAM_E5: signals.FS_FULL, STREAM_E5L: signals.FS_HALF,
         STREAM_E5U: signals.FS_HALF}

# registers
REG_ID, REG_VERSION, REG_BUILD, REG_CTRL, REG_E5_MODE, REG_CMD_STATUS = 0x0, 0x4, 0x8, 0x10, 0x14, 0x18
REG_LATE, REG_OVERRUN, REG_REFUSED, REG_FE_STATUS = 0x40, 0x44, 0x48, 0x4C
REG_L1_DROPS = 0x50
REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_IRQ_RAW = 0x80, 0x84, 0x88


def reg_if_rate(stream):
    return 0x20 + 8 * stream


def reg_ring(ring, offset):
    return 0x100 + 0x40 * ring + offset


def reg_chan(ch, offset):
    return 0x10000 + 0x100 * ch + offset


RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_WR, RING_RD, RING_CTRL = 0x0, 0x4, 0x8, 0xC, 0x10, 0x14
RING_STATUS, RING_DROPS, RING_RECORDS = 0x18, 0x1C, 0x20
CHAN_COMMIT, CHAN_START, CHAN_STOP, CHAN_STATUS, CHAN_NEXT = 0x40, 0x44, 0x48, 0x4C, 0x50
CHAN_START_PARAM = 0x80

ST_ACTIVE, ST_BUSY, ST_UPDATE, ST_COMMIT, ST_START = 0x1, 0x2, 0x4, 0x8, 0x10
ST_OUTSTANDING, ST_ERROR = 0x100, 0xF000

CODE_WINDOW, SECONDARY_WINDOW, SLOT_WINDOW = 0x20000, 0x40000, 0x48000
IRQ_DUMP_RING, IRQ_CFG_ERROR, IRQ_STREAM_RESTART = 1 << 0, 1 << 8, 1 << 10

PACKAGE = Package()


def default_loop_cfg(**changes):
    cfg = dict(dll_type=0, dll_norm=1, pll_type=0, loop_closed=0, dump_ms_log2=0,
               cn0_threshold=30, lobe_phase=0, pll_k1=0, pll_k2=0, pll_k3=0, fll_k1=0,
               fll_k2=0, dll_k1=0, code_rate_nominal=0, carrier_to_code=0, pli_threshold=0x4000)
    cfg.update(changes)
    return cfg


class Script:
    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(words))

    def note(self, text):
        self.lines.append("# " + text)

    def wr(self, address, data, resp=0):
        self.add("wr", "%x" % address, "%x" % (data & MASK32), "%x" % resp)

    def rd(self, address, value, mask=MASK32, resp=0):
        self.add("rd", "%x" % address, "%x" % (value & MASK32), "%x" % mask, "%x" % resp)

    def poll(self, address, value, mask, timeout):
        self.add("poll", "%x" % address, "%x" % value, "%x" % mask, "%x" % timeout)

    def wait(self, cycles):
        self.add("wait", "%x" % cycles)


class Case:
    """One top-level scenario: what the host does and what the dump ring must show."""

    def __init__(self, name, lanes=1, l1_channels=4, e5_channels=4):
        self.name = name
        self.lanes = lanes
        self.l1_channels = l1_channels
        self.e5_channels = e5_channels
        self.codes = CodeStore(channels=l1_channels + e5_channels)
        self.streams = {}
        self.if_rates = {STREAM_L1: 0, STREAM_E5: 0, STREAM_E5L: 0, STREAM_E5U: 0}
        self.script = Script()
        self.records = []
        self.gen = {}
        # model channels whose symbol link items are expected, with the last boundary sample
        # up to which every item is required
        self.links = []

    # streams
    def add_stream(self, stream_id, stream, signal_list, chunks):
        codes_i, codes_q = signals.generate(stream, signal_list, 0, chunks * CHUNK)
        self.streams[stream_id] = (codes_i, codes_q)
        self.if_rates[stream_id] = signals.rate_word(stream.offset_frequency(), stream.rate, 48)

    def chunk_samples(self, stream_id, chunk):
        codes_i, codes_q = self.streams[stream_id]
        part = slice(chunk * CHUNK, (chunk + 1) * CHUNK)
        if part.stop > len(codes_i):
            raise SystemExit("%s: chunk %d of stream %d lies past the generated samples"
                             % (self.name, chunk, stream_id))
        return codes_i[part], codes_q[part]

    # host set-up
    def setup(self, ring_size_log2=14, base=0x12_3450_0000):
        script = self.script
        script.note("identification and global set-up")
        script.rd(REG_ID, 0x52424753)
        script.rd(REG_VERSION, 0x00010000)
        build = self.l1_channels | self.e5_channels << 8 | self.lanes << 16
        script.rd(REG_BUILD, build, 0x000FFFFF)
        script.wr(REG_CTRL, 1)
        script.wr(REG_IRQ_ENABLE, 0xFFF)
        for stream_id, rate in self.if_rates.items():
            script.wr(reg_if_rate(stream_id), rate & MASK32)
            script.wr(reg_if_rate(stream_id) + 4, rate >> 32)
            script.rd(reg_if_rate(stream_id), rate & MASK32)
        self.ring_base = base & ~((1 << ring_size_log2) - 1)
        self.ring_size_log2 = ring_size_log2
        script.note("dump ring")
        script.wr(reg_ring(0, RING_BASE_LO), self.ring_base & 0xFFFFF000)
        script.wr(reg_ring(0, RING_BASE_HI), self.ring_base >> 32)
        script.wr(reg_ring(0, RING_SIZE), ring_size_log2)
        script.wr(reg_ring(0, RING_CTRL), 1)
        script.add("ring", "%x" % (self.ring_base & MASK32), "%x" % (self.ring_base >> 32),
                   "%x" % ring_size_log2)

    def load_codes(self):
        script = self.script
        script.note("code RAM, code slots and secondary memory")
        # the code RAM and slot memory keep no reset value, so every slot and
        # every RAM word that a RAM code covers is written, zero or not
        words = self.codes.ram_window_words()
        used = {index // 8 for index in np.flatnonzero(words)}
        for slot in self.codes.slots:
            if slot.source == 0 and slot.length:
                used.update(range(slot.ram_base // 256, (slot.ram_base + slot.length - 1) // 256 + 1))
        for word in sorted(used):
            for k in range(8):
                script.wr(CODE_WINDOW + 32 * word + 4 * k, int(words[8 * word + k]))
        for index, slot in enumerate(self.codes.slots):
            value = PACKAGE.pack("code_slot_t", slot.__dict__)
            for k in range(8):
                script.wr(SLOT_WINDOW + 0x20 * index + 4 * k, (value >> (32 * k)) & MASK32)
        channels = self.l1_channels + self.e5_channels
        for ch in range(channels):
            bits = self.codes.secondary[ch]
            if not bits.any():
                continue
            packed = np.packbits(bits.reshape(-1, 8), axis=1, bitorder="little")
            registers = packed.reshape(-1, 4).view("<u4").reshape(-1)
            for k, value in enumerate(registers):
                script.wr(SECONDARY_WINDOW + 0x100 * ch + 4 * k, int(value))

    def commit(self, ch, cfg, loop_cfg, error=0):
        script = self.script
        value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(cfg), "loop": loop_cfg})
        for k in range(16):
            script.wr(reg_chan(ch, 4 * k), (value >> (32 * k)) & MASK32)
        script.rd(reg_chan(ch, 0), value & MASK32)
        script.wr(reg_chan(ch, CHAN_COMMIT), 0)
        script.poll(reg_chan(ch, CHAN_STATUS), error << 12, ST_COMMIT | ST_OUTSTANDING | ST_ERROR,
                    0x4000)

    def start(self, ch, chunk, nco, carr_rate, code_rate, lfsr=(0, 0, 0, 0), error=0):
        script = self.script
        nco_word = PACKAGE.pack("nco_state_t", nco)
        for k in range(8):
            script.wr(reg_chan(ch, CHAN_START_PARAM + 4 * k), (nco_word >> (32 * k)) & MASK32)
        script.wr(reg_chan(ch, CHAN_START_PARAM + 32), chunk)
        script.wr(reg_chan(ch, CHAN_START_PARAM + 36), carr_rate & MASK32)
        script.wr(reg_chan(ch, CHAN_START_PARAM + 40), code_rate & MASK32)
        lfsr_word = PACKAGE.pack("lfsr_states_t", [{"a": s & 0x3FFF, "b": s >> 14} for s in lfsr])
        for k in range(4):
            script.wr(reg_chan(ch, CHAN_START_PARAM + 44 + 4 * k), (lfsr_word >> (32 * k)) & MASK32)
        script.wr(reg_chan(ch, CHAN_START), 0)
        if error:
            script.poll(reg_chan(ch, CHAN_STATUS), error << 12, ST_OUTSTANDING | ST_ERROR, 0x4000)
            return
        self.gen[ch] = (self.gen.get(ch, 0) + 1) & 3
        script.poll(reg_chan(ch, CHAN_STATUS), ST_ACTIVE, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR,
                    0x8000)

    def stop(self, ch):
        """Stop an active channel, which advances its generation."""
        self.script.wr(reg_chan(ch, CHAN_STOP), 0)
        self.gen[ch] = (self.gen.get(ch, 0) + 1) & 3

    # expected records
    def track(self, ch, cfg, loop_cfg, start_chunk, state, chunks, mandatory, e5_mode=0,
              commits=None):
        """Run the model over `chunks` chunks from a start; the first `mandatory` dumps must
        arrive, later ones may be cut off by a stop or the end of the test. `commits` maps a
        chunk to the lane configuration that applies from that chunk on."""
        band = 1 if ch >= self.l1_channels else 0
        block = tlm.Block(self.codes, e5_mode=e5_mode, if_rates=dict(self.if_rates))
        block.keep_jobs = False
        nco = NcoState(**{name: list(state[name]) if isinstance(state[name], list) else state[name]
                          for name in ("carr_phase", "carr_cycles", "code_idx", "code_frac",
                                       "epoch", "sec_idx")})
        channel = block.start(ch, band, cfg, loop_cfg, start_chunk, nco, state["carr_rate"],
                              state["code_rate"], lfsr=state.get("lfsr"), gen=self.gen[ch])
        for chunk in range(start_chunk, start_chunk + chunks):
            if commits and chunk in commits:
                channel.cfg = commits[chunk]
            job = block.job_for(channel)
            samples = [None, None]
            for lobe in job.passes():
                samples[lobe] = self.chunk_samples(pass_stream(job, lobe), chunk)
            block.step(channel, samples)
        dumps = len(channel.records)
        for index, beats in enumerate(channel.records):
            self.records.append((record_word(beats), 0 if index < mandatory else 1))
        if dumps < mandatory:
            raise SystemExit("%s: channel %d gives %d dumps in %d chunks, %d wanted"
                             % (self.name, ch, dumps, chunks, mandatory))
        return dumps

    def write(self, directory, command):
        os.makedirs(directory, exist_ok=True)
        banner = "generated by " + command
        counts = []
        for stream_id in (STREAM_L1, STREAM_E5, STREAM_E5L, STREAM_E5U):
            if stream_id not in self.streams:
                counts.append(0)
                continue
            codes_i, codes_q = self.streams[stream_id]
            data = ((codes_q & 15) << 4) | (codes_i & 15)
            path = os.path.join(directory, STREAM_FILES[stream_id] + ".hex")
            with open(path, "w") as handle:
                handle.write("// %s\n" % banner)
                handle.write("\n".join("%02x" % value for value in data.tolist()))
                handle.write("\n")
            counts.append(len(data))
        with open(os.path.join(directory, "stream_counts.txt"), "w") as handle:
            handle.write("%d %d %d %d\n" % tuple(counts))
        with open(os.path.join(directory, "records.txt"), "w") as handle:
            handle.write("%d\n" % len(self.records))
        with open(os.path.join(directory, "records.hex"), "w") as handle:
            handle.write("// %s\n" % banner)
            for record, _ in self.records:
                handle.write("%0256x\n" % record)
        with open(os.path.join(directory, "record_flags.hex"), "w") as handle:
            handle.write("// %s\n" % banner)
            for _, flags in self.records:
                handle.write("%02x\n" % flags)
        if self.links:
            items = [(PACKAGE.pack("sym_item_t", item), int(sample is not None and sample > last))
                     for channel, last in self.links for item, sample in channel.items]
            with open(os.path.join(directory, "sym_items.txt"), "w") as handle:
                handle.write("%d\n" % len(items))
            with open(os.path.join(directory, "sym_items.hex"), "w") as handle:
                handle.write("// %s\n" % banner)
                handle.write("".join("%023x\n" % value for value, _ in items))
            with open(os.path.join(directory, "sym_item_flags.hex"), "w") as handle:
                handle.write("// %s\n" % banner)
                handle.write("".join("%02x\n" % flags for _, flags in items))
        with open(os.path.join(directory, "script.txt"), "w") as handle:
            handle.write("# %s\n" % banner)
            handle.write("\n".join(self.script.lines))
            handle.write("\nend\n")


def open_loop_bpsk(case, ch, stream_id, stream, slot, code_seed, start_chunk, dumps, doppler,
                   code_len=511, chip_rate=10.2e6, int_len=1, extra=6, secondary=None,
                   sym_per_chip=1, loop_cfg=None):
    """An open-loop channel on a RAM code, started exactly on the signal."""
    bits = random_code(code_len, code_seed)
    base = slot * 16384
    case.codes.load_ram(base, bits)
    case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=code_len))
    carrier = signals.F_L1 if stream_id == STREAM_L1 else signals.F_E5
    sec_len = [0, 0, 0, 0]
    sec_base = [0, 0, 0, 0]
    sec_bits = None
    if secondary:
        sec_bits = random_code(secondary, code_seed + 1000)
        case.codes.load_secondary(ch, 0, sec_bits)
        sec_len[0] = secondary
    if sym_per_chip == 1:
        signal = signals.bpsk_signal(bits, secondary_bits=sec_bits, chip_rate=chip_rate,
                                     carrier=carrier, doppler=doppler,
                                     code_phase=code_len * 3 + 17.25, cn0_dbhz=55.0)
    else:
        signal = signals.boc_signal(bits, sym_per_chip, secondary_bits=sec_bits,
                                    chip_rate=chip_rate, carrier=carrier, doppler=doppler,
                                    code_phase=code_len * 3 + 17.25, cn0_dbhz=55.0)
    cfg = LaneCfg(int_len=int_len, code_len=code_len, el_off=512, vel_off=1024,
                  sym_per_chip=sym_per_chip, pilot_slot0=slot, sec_base=sec_base,
                  sec_len=sec_len)
    return signal, cfg, loop_cfg or default_loop_cfg()


def start_state(signal, stream, chunk, cfg):
    truth = signals.true_state(signal, stream, chunk * CHUNK, cfg.code_len, cfg.int_len,
                               tuple(cfg.sec_len))
    nco = {name: truth[name] for name in ("carr_phase", "carr_cycles", "code_idx", "code_frac",
                                          "epoch", "sec_idx")}
    state = dict(nco)
    state["carr_rate"] = truth["carr_rate"]
    state["code_rate"] = truth["code_rate"]
    return nco, state


def chunks_for(dumps, cfg, code_rate, extra):
    samples_per_epoch = (cfg.code_len << 32) / code_rate
    return int((dumps + extra) * cfg.int_len * samples_per_epoch / CHUNK) + 2


def case_smoke():
    """One L1 channel, open loop, BPSK from the code RAM, dumps into host memory."""
    case = Case("smoke")
    stream = signals.l1_stream(seed=21)
    start_chunk, dumps, extra = 3, 4, 6
    signal, cfg, loop_cfg = open_loop_bpsk(case, 1, STREAM_L1, stream, 0, 31, start_chunk, dumps,
                                           doppler=1500.0)
    nco, state = start_state(signal, stream, start_chunk, cfg)
    chunks = chunks_for(dumps, cfg, state["code_rate"], extra)
    case.add_stream(STREAM_L1, stream, [signal], start_chunk + chunks + 3)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(1, cfg, loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(1, start_chunk, nco, state["carr_rate"], state["code_rate"])
    case.track(1, cfg, loop_cfg, start_chunk, state, chunks, dumps)
    script.add("dumps", "%x" % dumps, "%x" % 0x80000)
    script.rd(REG_IRQ_RAW, IRQ_DUMP_RING, IRQ_DUMP_RING)
    script.add("irq", "1")
    script.wr(reg_chan(1, CHAN_STOP), 0)
    script.poll(reg_chan(1, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    script.add("final", "%x" % 0x8000)
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, 0)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    return case


CARRIERS = {STREAM_L1: signals.F_L1, STREAM_E5: signals.F_E5, STREAM_E5L: signals.F_E5,
            STREAM_E5U: signals.F_E5}


class Channel:
    """One open-loop channel of a scenario, started exactly on its own signal."""

    def __init__(self, case, ch, stream_id, stream, slot, seed, start_chunk, dumps, doppler,
                 code_len=511, chip_rate=10.2e6, int_len=1, source=0, sym_per_chip=1,
                 secondary=0, sec_base=0, code_phase=17.25, extra=4, sideband_sel=0):
        self.ch = ch
        self.stream_id = stream_id
        self.start_chunk = start_chunk
        self.dumps = dumps
        self.e5_mode = 0 if stream_id in (STREAM_L1, STREAM_E5) else 1
        if source == 0:
            bits = random_code(code_len, seed)
            base = slot * 16384
            case.codes.load_ram(base, bits)
            case.codes.set_slot(slot, CodeSlot(source=0, ram_base=base, length=code_len))
        else:
            case.codes.set_slot(slot, team_lfsr_slot(code_len, seed))
            bits = case.codes.code_bits(slot)
        sec_bits = None
        sec_len = [0, 0, 0, 0]
        sec_bases = [0, 0, 0, 0]
        if secondary:
            sec_bits = random_code(secondary, seed + 1000)
            case.codes.load_secondary(ch, sec_base, sec_bits)
            sec_len[0] = secondary
            sec_bases[0] = sec_base
        carrier = CARRIERS[stream_id]
        self.cfg = LaneCfg(int_len=int_len, code_len=code_len, el_off=512, vel_off=1024,
                           sym_per_chip=sym_per_chip, pilot_slot0=slot, sec_base=sec_bases,
                           sec_len=sec_len, sideband_sel=sideband_sel)
        phase = code_len * 3 + code_phase
        if sym_per_chip == 1:
            self.signal = signals.bpsk_signal(bits, secondary_bits=sec_bits, chip_rate=chip_rate,
                                              carrier=carrier, doppler=doppler, code_phase=phase,
                                              cn0_dbhz=55.0)
        else:
            self.signal = signals.boc_signal(bits, sym_per_chip, secondary_bits=sec_bits,
                                             chip_rate=chip_rate, carrier=carrier, doppler=doppler,
                                             code_phase=phase, cn0_dbhz=55.0)
        self.nco, self.state = start_state(self.signal, stream, start_chunk, self.cfg)
        self.chunks = chunks_for(dumps, self.cfg, self.state["code_rate"], extra)
        self.lfsr = [0, 0, 0, 0]
        if source == 1:
            self.lfsr[0] = case.codes.lfsr_state_at(slot, (self.nco["code_idx"] - 2) % code_len)
        self.state["lfsr"] = list(self.lfsr)
        self.loop_cfg = default_loop_cfg()

    def last_chunk(self):
        return self.start_chunk + self.chunks


class SplitChannel(Channel):
    """An open-loop AltBOC channel tracked as two lobe passes, on RAM codes."""

    # pylint: disable=super-init-not-called
    def __init__(self, case, ch, stream, slot, seed, start_chunk, dumps, doppler, e5_mode=0,
                 code_len=1023, secondary=(4, 5), code_phase=29.5, extra=4):
        self.ch = ch
        self.stream_id = STREAM_E5 if e5_mode == 0 else STREAM_E5L
        self.start_chunk = start_chunk
        self.dumps = dumps
        self.e5_mode = e5_mode
        bits = []
        for k in range(4):
            code = random_code(code_len, seed + k)
            base = (slot + k) * 16384
            case.codes.load_ram(base, code)
            case.codes.set_slot(slot + k, CodeSlot(source=0, ram_base=base, length=code_len))
            bits.append(code)
        sec_a = random_code(secondary[0], seed + 1000)
        sec_b = random_code(secondary[1], seed + 1001)
        case.codes.load_secondary(ch, 0, sec_a)
        case.codes.load_secondary(ch, 64, sec_b)
        # code slots: a data, a pilot, b data, b pilot
        self.cfg = LaneCfg(split=1, altboc=1, data_en=1, int_len=1, code_len=code_len,
                           el_off=128, vel_off=256, lobe_ratio=3072, pilot_slot0=slot + 1,
                           data_slot0=slot, pilot_slot1=slot + 3, data_slot1=slot + 2,
                           sec_base=[0, 0, 64, 0], sec_len=[secondary[0], 0, secondary[1], 0])
        self.signal = signals.altboc_signal(bits, secondaries=(None, sec_a, None, sec_b),
                                            doppler=doppler, code_phase=code_len * 2 + code_phase,
                                            cn0_dbhz=55.0)
        self.nco, self.state = start_state(self.signal, stream, start_chunk, self.cfg)
        self.chunks = chunks_for(dumps, self.cfg, self.state["code_rate"], extra)
        self.lfsr = [0, 0, 0, 0]
        self.state["lfsr"] = list(self.lfsr)
        self.loop_cfg = default_loop_cfg()


def build_streams(case, streams, channels, margin=3, extra=4):
    """Bring every channel to the same end time, so none outruns its expected records while
    the slowest one finishes, then generate the streams."""
    ticks = {STREAM_L1: 2, STREAM_E5: 1, STREAM_E5L: 2, STREAM_E5U: 2}
    horizon = max(channel.last_chunk() * CHUNK * ticks[channel.stream_id]
                  for channel in channels)
    for channel in channels:
        end = -(-horizon // (CHUNK * ticks[channel.stream_id])) + extra
        channel.chunks = end - channel.start_chunk
    for stream_id, stream in streams.items():
        members = [channel for channel in channels if channel.stream_id == stream_id]
        chunks = max(channel.last_chunk() for channel in members) + margin
        case.add_stream(stream_id, stream, [channel.signal for channel in members], chunks)


def start_all(case, channels):
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    for channel in channels:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
                   channel.chunks, channel.dumps, e5_mode=channel.e5_mode)


def stop_all(case, channels):
    for channel in channels:
        case.stop(channel.ch)
        case.script.poll(reg_chan(channel.ch, CHAN_STATUS), 0,
                         ST_ACTIVE | ST_BUSY | ST_UPDATE | ST_OUTSTANDING | ST_ERROR, 0x4000)


def await_records(case, timeout=0x100000):
    """Wait for every required record expected so far."""
    case.script.add("records", "%x" % timeout, "%x" % len(case.records))


def closing_checks(case, refused=0):
    script = case.script
    script.add("final", "%x" % 0x8000)
    if case.links:
        script.add("items_final")
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, refused)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)


def case_split():
    """AltBOC as two lobe passes with raw lobe sums, first on the full E5 band and then, after
    a mode change, on the two sideband streams."""
    case = Case("split")
    e5 = signals.e5_stream(seed=51)
    e5l = signals.e5l_stream(seed=52)
    e5u = signals.e5u_stream(seed=53)
    full = [SplitChannel(case, 4, e5, 0, 201, 4, 4, 1200.0),
            Channel(case, 5, STREAM_E5, e5, 8, 205, 4, 4, -600.0, chip_rate=10.23e6)]
    sideband = [SplitChannel(case, 4, e5l, 4, 211, 3, 4, -800.0, e5_mode=1),
                Channel(case, 6, STREAM_E5U, e5u, 9, 215, 3, 4, 300.0, sideband_sel=1)]
    build_streams(case, {STREAM_E5: e5}, full)
    build_streams(case, {STREAM_E5L: e5l, STREAM_E5U: e5u}, sideband)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    for channel in full + sideband[1:]:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "e5", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, full)
    await_records(case)
    stop_all(case, full)

    script.note("sideband mode")
    script.add("samples", "e5", "0")
    script.wait(0x100)
    script.wr(REG_E5_MODE, 1)
    script.rd(REG_CMD_STATUS, 0, 0xF000)
    script.rd(REG_E5_MODE, 1)
    script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    case.commit(4, sideband[0].cfg, sideband[0].loop_cfg)
    script.add("samples", "sb", "1")
    script.add("wait_samples", "e5u", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, sideband)
    await_records(case)
    stop_all(case, sideband)
    closing_checks(case)
    return case


def first_wrap(state, cfg):
    """Epoch wrap sample of a run's first chunk, 1,024 for a wrap at its end, or None."""
    modulus = cfg.code_len << 32
    phase = (state["code_idx"] << 32) | state["code_frac"]
    rate = state["code_rate"]
    if phase + CHUNK * rate < modulus:
        return None
    return -(-(modulus - phase) // rate)


def late_wrap_channel(case, ch, stream_id, stream, slot, seed, start_chunk, dumps, rate,
                      first=1023):
    """A channel whose epochs last one sample less than two chunks, so its boundaries step
    down through the last four-sample group of a chunk, from sample `first` on."""
    chip_rate = rate * 511 / 2047
    target = -chip_rate * (start_chunk * CHUNK + first - 0.5) / rate
    for step in range(16):
        code_phase = target % 511 - 511 * 3 + 0.01 * step
        channel = Channel(case, ch, stream_id, stream, slot, seed, start_chunk, dumps, 0.0,
                          chip_rate=chip_rate, code_phase=code_phase)
        if first_wrap(channel.state, channel.cfg) == first:
            return channel
    raise SystemExit("%s: no delay puts channel %d's first boundary at sample %d"
                     % (case.name, ch, first))


def case_late_boundary():
    """Integration boundaries at samples 1,023 down to 1,020 of a chunk, on both bands."""
    case = Case("late_boundary")
    l1 = signals.l1_stream(seed=61)
    e5 = signals.e5_stream(seed=62)
    channels = [late_wrap_channel(case, 0, STREAM_L1, l1, 0, 301, 3, 5, signals.FS_HALF),
                late_wrap_channel(case, 4, STREAM_E5, e5, 1, 302, 4, 5, signals.FS_FULL)]
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, channels)
    offsets = [(record >> 64) % CHUNK for record, flags in case.records if not flags & 1]
    for wanted in (1020, 1021, 1022, 1023):
        if offsets.count(wanted) < 2:
            raise SystemExit("%s: required dumps %s miss offset %d" % (case.name, offsets, wanted))
    await_records(case)
    stop_all(case, channels)
    closing_checks(case)
    return case


def case_end_wrap():
    """Integration boundaries at the end of a chunk, reported as sample 0 of the next, and
    then at samples 1,023 down to 1,020, on both bands."""
    case = Case("end_wrap")
    l1 = signals.l1_stream(seed=63)
    e5 = signals.e5_stream(seed=64)
    channels = [late_wrap_channel(case, 1, STREAM_L1, l1, 0, 303, 3, 5, signals.FS_HALF, 1024),
                late_wrap_channel(case, 5, STREAM_E5, e5, 1, 304, 4, 5, signals.FS_FULL, 1024)]
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, channels)
    samples = [(record >> 64) & ((1 << 42) - 1) for record, flags in case.records
               if not flags & 1]
    for channel in channels:
        if (channel.start_chunk + 1) * CHUNK not in samples:
            raise SystemExit("%s: channel %d has no dump at sample 0 of chunk %d"
                             % (case.name, channel.ch, channel.start_chunk + 1))
    offsets = [sample % CHUNK for sample in samples]
    for wanted in (0, 1020, 1021, 1022, 1023):
        if offsets.count(wanted) < 2:
            raise SystemExit("%s: required dumps %s miss offset %d" % (case.name, offsets, wanted))
    await_records(case)
    stop_all(case, channels)
    closing_checks(case)
    return case


def case_start_window():
    """Start chunks at both edges of the start window and just outside, and an E5 mode change
    refused while an E5 channel is active."""
    case = Case("start_window")
    l1 = signals.l1_stream(seed=71)
    e5 = signals.e5_stream(seed=72)
    near = Channel(case, 0, STREAM_L1, l1, 0, 401, 11, 1, 800.0)
    far = Channel(case, 0, STREAM_L1, l1, 0, 401, 23 + (1 << 20) - 1, 1, 800.0)
    e5_channel = Channel(case, 4, STREAM_E5, e5, 1, 402, 51, 1, -400.0, chip_rate=10.23e6)
    case.add_stream(STREAM_L1, l1, [near.signal], 44)
    case.add_stream(STREAM_E5, e5, [e5_channel.signal], 80)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    case.commit(0, near.cfg, near.loop_cfg)
    case.commit(4, e5_channel.cfg, e5_channel.loop_cfg)

    # the written count sits near the middle of chunk m when each start is taken, so its
    # window holds chunks m - 10 to m + 2^20 - 1
    script.note("near edge")
    script.add("wait_samples", "l1", "%x" % (20 * CHUNK + 512), "%x" % 0x80000)
    case.start(0, 9, near.nco, near.state["carr_rate"], near.state["code_rate"], error=8)
    script.add("wait_samples", "l1", "%x" % (21 * CHUNK + 512), "%x" % 0x80000)
    case.start(0, 11, near.nco, near.state["carr_rate"], near.state["code_rate"])
    case.track(0, near.cfg, near.loop_cfg, 11, near.state, 30, 0)
    stop_all(case, [near])

    script.note("far edge")
    script.add("wait_samples", "l1", "%x" % (23 * CHUNK + 512), "%x" % 0x80000)
    case.start(0, 23 + (1 << 20), far.nco, far.state["carr_rate"], far.state["code_rate"],
               error=8)
    case.start(0, 23 + (1 << 20) - 1, far.nco, far.state["carr_rate"], far.state["code_rate"])
    script.rd(reg_chan(0, CHAN_NEXT), 23 + (1 << 20) - 1)
    stop_all(case, [far])

    script.note("mode change refused while an E5 channel is active")
    script.add("wait_samples", "e5", "%x" % (50 * CHUNK + 512), "%x" % 0x80000)
    start_all(case, [e5_channel])
    await_records(case)
    script.wr(REG_IRQ_STATUS, IRQ_CFG_ERROR)
    script.wr(REG_E5_MODE, 1)
    script.rd(REG_E5_MODE, 0)
    script.rd(REG_CMD_STATUS, 9 << 12, 0xF000)
    script.rd(REG_IRQ_RAW, IRQ_CFG_ERROR, IRQ_CFG_ERROR)
    script.rd(REG_FE_STATUS, 1, 3)
    stop_all(case, [e5_channel])
    script.wr(REG_E5_MODE, 1)
    script.rd(REG_E5_MODE, 1)
    script.rd(REG_CMD_STATUS, 0, 0xF000)
    script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    script.add("final", "%x" % 0x8000)
    script.rd(REG_LATE, 0)
    script.rd(REG_OVERRUN, 0)
    script.rd(REG_REFUSED, 3)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    return case


def case_restart():
    """Stop and restart of channels with dumps still queued behind a stalling memory, and a
    commit that reprograms unused codes while chunks are in flight."""
    case = Case("restart", lanes=2)
    l1 = signals.l1_stream(seed=81)
    e5 = signals.e5_stream(seed=82)
    first = [Channel(case, 1, STREAM_L1, l1, 0, 501, 4, 3, 1100.0, secondary=6),
             Channel(case, 5, STREAM_E5, e5, 1, 502, 6, 3, -900.0, chip_rate=10.23e6)]
    again = []
    for channel, chunk in zip(first, (40, 80)):
        stream = l1 if channel.stream_id == STREAM_L1 else e5
        follow = copy.copy(channel)
        follow.start_chunk = chunk
        follow.nco, follow.state = start_state(channel.signal, stream, chunk, channel.cfg)
        follow.state["lfsr"] = [0, 0, 0, 0]
        follow.chunks = 16
        again.append(follow)
    case.add_stream(STREAM_L1, l1, [first[0].signal], 60)
    case.add_stream(STREAM_E5, e5, [first[1].signal], 110)
    for channel in first:
        channel.chunks = 30 if channel.stream_id == STREAM_L1 else 70

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    script.add("stall", "28", "28", "3c", "c8")
    case.load_codes()
    for channel in first:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, first)
    await_records(case)

    script.note("reprogram the codes of the unused lobe while chunks run")
    for channel in first:
        changed = copy.deepcopy(channel.cfg)
        changed.sec_base = [changed.sec_base[0], 0, 100, 200]
        changed.sec_len = [changed.sec_len[0], 0, 7, 9]
        changed.pilot_slot1 = 9
        case.commit(channel.ch, changed, channel.loop_cfg)
        channel.cfg = changed

    script.note("stop and restart at once, dumps still queued")
    for channel, follow in zip(first, again):
        follow.cfg = channel.cfg
        case.stop(channel.ch)
        case.start(follow.ch, follow.start_chunk, follow.nco, follow.state["carr_rate"],
                   follow.state["code_rate"])
        case.track(follow.ch, follow.cfg, follow.loop_cfg, follow.start_chunk, follow.state,
                   follow.chunks, 3)
    await_records(case)
    script.add("stall", "0", "0", "0", "0")
    stop_all(case, again)
    closing_checks(case)
    return case


def case_two_lane():
    """Two lanes and both bands, six open-loop channels of mixed code types."""
    case = Case("two_lane", lanes=2)
    l1 = signals.l1_stream(seed=41)
    e5 = signals.e5_stream(seed=42)
    start_chunk = 4
    channels = [
        Channel(case, 0, STREAM_L1, l1, 0, 101, start_chunk, 6, 1500.0, secondary=10),
        Channel(case, 1, STREAM_L1, l1, 1, 102, start_chunk, 6, -2200.0, code_len=1023,
                sym_per_chip=2),
        Channel(case, 2, STREAM_L1, l1, 2, 103, start_chunk, 4, 700.0, source=1, int_len=2,
                secondary=5, sec_base=300),
        Channel(case, 4, STREAM_E5, e5, 3, 104, start_chunk + 1, 6, 900.0, source=1,
                code_len=1023, secondary=20),
        Channel(case, 5, STREAM_E5, e5, 4, 105, start_chunk + 1, 6, -3100.0, chip_rate=10.23e6),
        Channel(case, 6, STREAM_E5, e5, 5, 106, start_chunk + 1, 5, 2500.0, sym_per_chip=2,
                secondary=4, sec_base=2044),
    ]
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    for channel in channels:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
                   channel.chunks, channel.dumps)
    await_records(case)
    stop_all(case, channels)
    closing_checks(case)
    return case


def six_channels(case, l1, e5, start_chunk, dumps):
    return [
        Channel(case, 0, STREAM_L1, l1, 0, 101, start_chunk, dumps, 1530.0, secondary=10,
                chip_rate=10.25e6),
        Channel(case, 1, STREAM_L1, l1, 1, 102, start_chunk, dumps, -2200.0, code_len=1023,
                sym_per_chip=2, chip_rate=10.17e6),
        Channel(case, 2, STREAM_L1, l1, 2, 103, start_chunk, dumps // 2, 700.0, source=1,
                int_len=2, secondary=5, sec_base=300, chip_rate=10.13e6),
        Channel(case, 4, STREAM_E5, e5, 3, 104, start_chunk + 1, dumps, 900.0, source=1,
                code_len=1023, secondary=20, chip_rate=10.27e6),
        Channel(case, 5, STREAM_E5, e5, 4, 105, start_chunk + 1, dumps, -3100.0,
                chip_rate=10.21e6),
        Channel(case, 6, STREAM_E5, e5, 5, 106, start_chunk + 1, dumps, 2500.0, sym_per_chip=2,
                secondary=4, sec_base=2044, chip_rate=10.19e6),
    ]


def case_dma_error():
    """A slave error on one burst among several outstanding: the ring stops, the failed and
    later bursts are counted dropped, and a re-arm resumes at the failed burst."""
    case = Case("dma_error", lanes=2)
    l1 = signals.l1_stream(seed=91)
    e5 = signals.e5_stream(seed=92)
    channels = six_channels(case, l1, e5, 4, 16)
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels)
    failed = 9

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    script.add("stall", "1e", "1e", "0", "1800")
    script.add("axi_err", "%x" % failed, "2")
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, channels)
    script.add("ring_stopped", "%x" % failed, "2", "%x" % 0x80000)
    script.add("irq", "1")
    script.add("allow_drops", "1")
    script.add("exact_drops", "1")

    script.note("re-arm with the records of the stop still dropped")
    script.wait(0x2000)
    script.wr(reg_ring(0, RING_CTRL), 3)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x7)
    script.rd(reg_ring(0, RING_CTRL), 1)
    script.wr(REG_IRQ_STATUS, 1 << 5)
    script.rd(REG_IRQ_RAW, 0, 1 << 5)
    await_records(case)
    script.add("stall", "0", "0", "0", "0")
    stop_all(case, channels)
    closing_checks(case)
    return case


def case_ring_full():
    """A 4 KB ring that software leaves unread: records wait, the record FIFO fills and later
    records are dropped whole and counted, then reading lets writing resume."""
    case = Case("ring_full", lanes=2)
    l1 = signals.l1_stream(seed=93)
    e5 = signals.e5_stream(seed=94)
    channels = six_channels(case, l1, e5, 4, 36)
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup(ring_size_log2=12)
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, channels)

    script.note("ring left unread")
    script.wait(0x70000)
    script.rd(reg_ring(0, RING_WR), 31 * 128)
    script.rd(reg_ring(0, RING_RECORDS), 31)
    script.rd(REG_IRQ_RAW, 1 << 4, 1 << 4)
    script.rd(reg_ring(0, RING_STATUS), 0, 0x1)
    script.add("allow_drops", "1")
    script.add("exact_drops", "1")
    script.add("drain")
    await_records(case, 0x200000)
    script.add("first_gap", "%x" % 60)
    stop_all(case, channels)
    closing_checks(case)
    return case


def reset_case(name, domain, held=False):
    """A reset of one clock domain while two L1 channels dump, then the same channels run
    again on the new stream numbering. With `held`, a DMA burst stalled by the memory meets
    the reset, and a core reset also meets an AXI4-Lite response that the host leaves
    waiting."""
    case = Case(name)
    l1 = signals.l1_stream(seed=95 if domain == "core" else 97)
    first = [Channel(case, 0, STREAM_L1, l1, 0, 601, 4, 3, 1250.0, chip_rate=10.25e6),
             Channel(case, 2, STREAM_L1, l1, 1, 602, 4, 3, -1750.0, chip_rate=10.17e6,
                     secondary=8)]
    restart_chunk = 6
    again = []
    for channel in first:
        follow = copy.copy(channel)
        follow.start_chunk = restart_chunk
        follow.nco, follow.state = start_state(channel.signal, l1, restart_chunk, channel.cfg)
        follow.state["lfsr"] = [0, 0, 0, 0]
        follow.dumps = 4
        follow.chunks = chunks_for(4, channel.cfg, follow.state["code_rate"], 4)
        again.append(follow)
    for channel in first:
        channel.chunks = 40
    case.add_stream(STREAM_L1, l1, [channel.signal for channel in first],
                    max(channel.last_chunk() for channel in first + again) + 3)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    if domain == "fe":
        script.wr(REG_E5_MODE, 1)
        script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    case.load_codes()
    for channel in first:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, first)
    await_records(case)

    if domain == "core":
        script.note("core reset with samples and records flowing")
        if held:
            # long enough for the front end to drop whole groups at the closed FIFO
            script.add("reset_core_held", "0", "200", "%x" % len(case.records))
        else:
            script.add("reset_core", "8", "%x" % len(case.records))
        script.add("samples", "l1", "0")
        core_reset_values(case, first, e5_mode=1 if held else 0)
        case.gen = {}
        script.add("align", "%x" % (restart_chunk * CHUNK))
        if held:
            held_core_checks(case)
            script.wr(REG_E5_MODE, 0)
            script.poll(REG_FE_STATUS, 1, 3, 0x4000)
        case.setup()
        case.load_codes()
        for channel in again:
            case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    else:
        script.note("front-end reset with samples and records flowing")
        script.add("reset_fe", "8" if not held else "20", "1" if held else "0")
        if held:
            script.note("the core registers keep their values")
            script.rd(REG_IRQ_ENABLE, 0xFFF)
            script.rd(REG_CTRL, 1)
            script.rd(reg_ring(0, RING_SIZE), 14)
            script.rd(reg_ring(0, RING_CTRL), 1)
        script.poll(REG_IRQ_RAW, IRQ_STREAM_RESTART, IRQ_STREAM_RESTART, 0x4000)
        for channel in first:
            case.gen[channel.ch] = (case.gen[channel.ch] + 1) & 3
            script.poll(reg_chan(channel.ch, CHAN_STATUS), case.gen[channel.ch] << 5,
                        ST_ACTIVE | ST_BUSY | ST_START | 0x60, 0x4000)
        script.poll(REG_FE_STATUS, 3, 3, 0x4000)
        script.rd(REG_E5_MODE, 1)
        script.add("rd_min", "%x" % REG_L1_DROPS, "1")
        script.wr(REG_IRQ_STATUS, IRQ_STREAM_RESTART)
        script.add("align", "%x" % (restart_chunk * CHUNK))
        script.rd(REG_IRQ_RAW, 0, IRQ_STREAM_RESTART)
        script.rd(0xC4, 1 << 31, 1 << 31)
        if held:
            # the receiver time restarted, and the front end opened within 128 cycles
            script.rd(0xCC, 0)
            script.rd(0xC8, 0, 0xFFFFFE00)

    script.note("the same channels on the new numbering")
    for channel in again:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"])
    script.add("samples", "l1", "1")
    for channel in again:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                   channel.state, channel.chunks, channel.dumps)
    await_records(case)
    if held and domain == "core":
        third = held_write_reset(case, again, l1, restart_chunk)
        stop_all(case, third)
    else:
        stop_all(case, again)
    closing_checks(case)
    return case


def core_reset_values(case, channels, e5_mode=0):
    """Registers read back at their reset values after a core reset, except an E5 mode that
    the first access after the reset wrote, and the front end configured again."""
    script = case.script
    for address in (REG_CTRL, REG_E5_MODE, REG_CMD_STATUS, REG_LATE, REG_OVERRUN,
                    REG_REFUSED, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_IRQ_RAW):
        script.rd(address, e5_mode if address == REG_E5_MODE else 0)
    for stream_id in (STREAM_L1, STREAM_E5, STREAM_E5L, STREAM_E5U):
        script.rd(reg_if_rate(stream_id), 0)
        script.rd(reg_if_rate(stream_id) + 4, 0)
    for offset, value in ((RING_BASE_LO, 0), (RING_BASE_HI, 0), (RING_SIZE, 12),
                          (RING_WR, 0), (RING_RD, 0), (RING_CTRL, 0), (RING_STATUS, 0),
                          (RING_DROPS, 0), (RING_RECORDS, 0)):
        script.rd(reg_ring(0, offset), value)
    for channel in channels:
        script.rd(reg_chan(channel.ch, CHAN_STATUS), 0)
    script.poll(REG_FE_STATUS, 3 if e5_mode else 1, 3, 0x4000)


def held_core_checks(case):
    """What a core reset alone leaves of the front end: its time base kept counting, so the
    new stream starts at or after the tick at which the reset ended, and its drop count holds
    only whole groups dropped at the closed FIFO."""
    script = case.script
    script.note("the front end ran through the core reset")
    script.add("origin_after_reset", "%x" % STREAM_L1)
    script.add("rd_min", "%x" % REG_L1_DROPS, "10")
    script.rd(REG_L1_DROPS, 0, 7)


def held_write_reset(case, running, l1, restart_chunk):
    """A second core reset, meeting a held write response, then two other channels on the
    same signals."""
    script = case.script
    script.note("core reset with a write response held")
    script.add("reset_core_held", "1", "200", "%x" % len(case.records))
    script.add("samples", "l1", "0")
    script.rd(REG_IRQ_ENABLE, 0)
    script.rd(REG_E5_MODE, 1)
    script.poll(REG_FE_STATUS, 3, 3, 0x4000)
    case.gen = {}
    script.add("align", "%x" % (restart_chunk * CHUNK))
    script.add("origin_after_reset", "%x" % STREAM_L1)
    script.wr(REG_E5_MODE, 0)
    script.poll(REG_FE_STATUS, 1, 3, 0x4000)
    case.setup()
    third = []
    for channel in running:
        follow = copy.copy(channel)
        follow.ch = channel.ch + 1
        bits = case.codes.secondary[channel.ch]
        if bits.any():
            case.codes.load_secondary(follow.ch, 0, bits[:channel.cfg.sec_len[0]])
        third.append(follow)
    case.load_codes()
    for channel in third:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.note("two other channels on the new numbering")
    for channel in third:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"])
    script.add("samples", "l1", "1")
    for channel in third:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                   channel.state, channel.chunks, channel.dumps)
    await_records(case)
    return third


def case_reset_core_dma():
    """Two core resets while the memory holds a W beat of a dump burst, the first on the
    burst's first beat and the second after the burst has begun. After each the host sets the
    block up again and two channels run on the new stream numbering, the second time on other
    channel numbers, so that a stale record of the earlier run cannot pass for a new one."""
    case = Case("reset_core_dma")
    l1 = signals.l1_stream(seed=99)
    first = [Channel(case, 0, STREAM_L1, l1, 0, 611, 4, 3, 1250.0, chip_rate=10.25e6),
             Channel(case, 2, STREAM_L1, l1, 1, 612, 4, 3, -1750.0, chip_rate=10.17e6,
                     secondary=8)]
    restart_chunk = 6
    again = []
    for channel in first:
        follow = copy.copy(channel)
        follow.start_chunk = restart_chunk
        follow.nco, follow.state = start_state(channel.signal, l1, restart_chunk, channel.cfg)
        follow.state["lfsr"] = [0, 0, 0, 0]
        follow.dumps = 4
        follow.chunks = chunks_for(4, channel.cfg, follow.state["code_rate"], 4)
        again.append(follow)
    moved = []
    for channel in again:
        follow = copy.copy(channel)
        follow.ch = channel.ch + 1
        bits = case.codes.secondary[channel.ch]
        if bits.any():
            case.codes.load_secondary(follow.ch, 0, bits[:channel.cfg.sec_len[0]])
        moved.append(follow)
    for channel in first:
        channel.chunks = 40
    case.add_stream(STREAM_L1, l1, [channel.signal for channel in first],
                    max(channel.last_chunk() for channel in first + again) + 3)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    for channel in first:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, first)
    await_records(case)

    running = first
    for inside, channels in ((0, again), (1, moved)):
        script.note("core reset with a W beat held, %s" %
                    ("inside a burst" if inside else "on the first beat of a burst"))
        script.add("reset_core_beat", "%x" % inside, "%x" % (8 if inside == 0 else 40),
                   "%x" % len(case.records))
        script.add("samples", "l1", "0")
        core_reset_values(case, running)
        case.gen = {}
        script.add("align", "%x" % (restart_chunk * CHUNK))
        case.setup()
        case.load_codes()
        for channel in channels:
            case.commit(channel.ch, channel.cfg, channel.loop_cfg)
        script.note("the channels again on the new numbering")
        for channel in channels:
            case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                       channel.state["code_rate"])
        script.add("samples", "l1", "1")
        for channel in channels:
            case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk,
                       channel.state, channel.chunks, channel.dumps)
        await_records(case)
        script.add("ring_restart")
        running = channels
    stop_all(case, running)
    closing_checks(case)
    script.add("dma_idle")
    return case


def case_core_reset_held():
    return reset_case("core_reset_held", "core", held=True)


def case_fe_reset_held():
    return reset_case("fe_reset_held", "fe", held=True)


def case_core_reset():
    return reset_case("core_reset", "core")


def case_fe_reset():
    return reset_case("fe_reset", "fe")


def gain_field(value):
    """Gain field (shift, mantissa) closest to `value`."""
    for shift in range(32):
        mantissa = round(value * 2.0 ** (shift - 12))
        if 1024 <= mantissa < 2048:
            return (shift << 11) | mantissa
    raise ValueError(value)


def case_closed_loop(seed=1):
    """One L1 BPSK channel with its carrier and code loops closed, started a few hertz and a
    fraction of a chip off the signal, with records from the model's own combiner and loop."""
    case = Case("closed_loop")
    stream = signals.l1_stream(seed=700 + seed)
    rate = stream.rate
    ch, slot, code_len, chip_rate, doppler = 2, 0, 511, 5.11e6, 1200.0 + 100.0 * seed
    start_chunk, dumps, chunks = 3, 20, 100
    bits = random_code(code_len, 710 + seed)
    case.codes.load_ram(0, bits)
    case.codes.set_slot(slot, CodeSlot(source=0, ram_base=0, length=code_len))
    cfg = LaneCfg(int_len=1, code_len=code_len, el_off=512, vel_off=1024, pilot_slot0=slot)

    # loop gains for the 100 us epoch of this code
    period = code_len / chip_rate
    unit = 2.0 ** 32 / rate
    omega = 60.0 / 0.7845
    loop_cfg = default_loop_cfg(
        loop_closed=1, pll_type=0, dump_ms_log2=0, cn0_threshold=35,
        pll_k1=gain_field(2.4 * omega * unit), pll_k2=gain_field(1.1 * omega ** 2 * period * unit),
        pll_k3=gain_field(omega ** 3 * period ** 2 * unit),
        fll_k1=gain_field(0.5 * unit / period), fll_k2=gain_field(0.05 * unit / period),
        dll_k1=gain_field(0.8),
        code_rate_nominal=round(chip_rate / rate * 2 ** 32),
        carrier_to_code=round(chip_rate / signals.F_L1 * 2 ** 32),
        pli_threshold=int(0.6 * 32768))

    signal = signals.bpsk_signal(bits, chip_rate=chip_rate, carrier=signals.F_L1,
                                 doppler=doppler, code_phase=code_len * 3 + 211.25,
                                 cn0_dbhz=55.0)
    nco, state = start_state(signal, stream, start_chunk, cfg)
    phase = ((nco["code_idx"] << 32) | nco["code_frac"]) + (1 << 32) // 6
    nco["code_idx"], nco["code_frac"] = phase >> 32, phase & MASK32
    carr_rate = signals.rate_word(doppler + 15.0, rate)
    code_rate = state["code_rate"] + (state["code_rate"] >> 16)
    block = tlm.Block(case.codes, if_rates=dict(case.if_rates))
    block.if_rates[STREAM_L1] = signals.rate_word(stream.offset_frequency(), rate, 48)
    channel = block.start(ch, 0, cfg, loop_cfg, start_chunk, NcoState(**nco), carr_rate,
                          code_rate)
    codes_i, codes_q = signals.generate(stream, [signal], 0, chunks * CHUNK)
    block.write(STREAM_L1, codes_i, codes_q)
    if len(channel.records) < dumps + 2:
        raise SystemExit("closed_loop: %d dumps, %d wanted" % (len(channel.records), dumps + 2))
    rates = {(update["ctl"]["carr_rate"], update["ctl"]["code_rate"])
             for update in channel.updates[:dumps]}
    if len(rates) < dumps // 2:
        raise SystemExit("closed_loop: the loop changed the rates only %d times" % len(rates))

    case.streams[STREAM_L1] = (codes_i, codes_q)
    case.if_rates[STREAM_L1] = block.if_rates[STREAM_L1]
    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(ch, cfg, loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(ch, start_chunk, nco, carr_rate, code_rate)
    for index, beats in enumerate(channel.records):
        case.records.append((record_word(beats), 0 if index < dumps else 1))
    script.add("dumps", "%x" % dumps, "%x" % 0x400000)
    script.wr(reg_chan(ch, CHAN_STOP), 0)
    script.poll(reg_chan(ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    closing_checks(case)
    return case


def case_loop_regs():
    """The loop's global and channel registers through the AXI4-Lite port: reset values, byte
    strobes as the host passes them, read-only and unmapped words answered SLVERR."""
    case = Case("loop_regs")
    script = case.script
    loop = 0x05000
    script.wait(0x100)
    script.rd(loop + 0x00, 0x0010_0800)
    script.rd(loop + 0x0C, 0x0000_0003)
    script.rd(loop + 0x10, MASK32)
    script.wr(loop + 0x04, 0x1234_5678)
    script.rd(loop + 0x04, 0x1234_5678)
    script.wr(loop + 0x0C, MASK32)
    script.rd(loop + 0x0C, 0x7FFF_000F)
    script.rd(loop + 0x08, 0x0014_03E8)
    script.wr(loop + 0x08, MASK32)
    script.rd(loop + 0x08, MASK32)
    script.rd(loop + 0x14, 0)
    script.rd(loop + 0x18, 0, 0, resp=2)
    script.wr(loop + 0x18, 1, resp=2)
    for ch in (0, 3, 7):
        script.rd(reg_chan(ch, 0xC0), 0)
        script.wr(reg_chan(ch, 0xC0), 0xCAFE_F00D + ch)
        script.rd(reg_chan(ch, 0xC0), 0xCAFE_F00D + ch)
        script.wr(reg_chan(ch, 0xC4), MASK32)
        script.rd(reg_chan(ch, 0xC4), 3)
        script.rd(reg_chan(ch, 0xC8), 0)
        script.wr(reg_chan(ch, 0xC8), 1, resp=2)
        script.rd(reg_chan(ch, 0xCC), 0, 0, resp=2)
        script.rd(reg_chan(ch, 0xFC), 0, 0, resp=2)
    script.wr(reg_chan(3, 0xC4), 0)
    script.rd(reg_chan(3, 0xC4), 0)
    closing_checks(case)
    return case


def case_closed_loop_aided(seed=1):
    """The closed L1 loop of closed_loop with Doppler aiding from the host: valid from the start,
    moved by a few hertz between two dumps and switched off between two later dumps, each write
    landing between the updates that the block model gives it."""
    case = Case("closed_loop_aided")
    stream = signals.l1_stream(seed=720 + seed)
    rate = stream.rate
    ch, slot, code_len, chip_rate, doppler = 1, 0, 511, 5.11e6, -900.0 - 50.0 * seed
    start_chunk, dumps, chunks = 3, 24, 110
    moved, switched_off = 8, 14
    bits = random_code(code_len, 730 + seed)
    case.codes.load_ram(0, bits)
    case.codes.set_slot(slot, CodeSlot(source=0, ram_base=0, length=code_len))
    cfg = LaneCfg(int_len=1, code_len=code_len, el_off=512, vel_off=1024, pilot_slot0=slot)

    period = code_len / chip_rate
    unit = 2.0 ** 32 / rate
    omega = 40.0 / 0.7845
    loop_cfg = default_loop_cfg(
        loop_closed=1, pll_type=0, dump_ms_log2=0, cn0_threshold=35,
        pll_k1=gain_field(2.4 * omega * unit), pll_k2=gain_field(1.1 * omega ** 2 * period * unit),
        pll_k3=gain_field(omega ** 3 * period ** 2 * unit),
        fll_k1=gain_field(0.05 * unit / period), fll_k2=gain_field(0.005 * unit / period),
        dll_k1=gain_field(0.8),
        code_rate_nominal=round(chip_rate / rate * 2 ** 32),
        carrier_to_code=round(chip_rate / signals.F_L1 * 2 ** 32),
        pli_threshold=int(0.6 * 32768))

    signal = signals.bpsk_signal(bits, chip_rate=chip_rate, carrier=signals.F_L1,
                                 doppler=doppler, code_phase=code_len * 2 + 97.5,
                                 cn0_dbhz=55.0)
    nco, state = start_state(signal, stream, start_chunk, cfg)
    carr_rate = signals.rate_word(doppler + 10.0, rate)
    code_rate = state["code_rate"]
    aid_first = signals.rate_word(doppler + 3.0, rate)
    aid_moved = signals.rate_word(doppler + 1.0, rate)
    block = tlm.Block(case.codes, if_rates=dict(case.if_rates))
    block.if_rates[STREAM_L1] = signals.rate_word(stream.offset_frequency(), rate, 48)
    block.loop.aid[ch].rate, block.loop.aid[ch].valid = aid_first & MASK32, 1

    def move(model):
        model.loop.aid[ch].rate = aid_moved & MASK32

    def switch_off(model):
        model.loop.aid[ch].valid = 0

    block.dump_hooks[(ch, moved)] = move
    block.dump_hooks[(ch, switched_off)] = switch_off
    channel = block.start(ch, 0, cfg, loop_cfg, start_chunk, NcoState(**nco), carr_rate,
                          code_rate)
    codes_i, codes_q = signals.generate(stream, [signal], 0, chunks * CHUNK)
    block.write(STREAM_L1, codes_i, codes_q)
    if len(channel.records) < dumps + 2:
        raise SystemExit("closed_loop_aided: %d dumps, %d wanted" % (len(channel.records), dumps + 2))
    if block.loop.state[ch].aid_on or block.loop.state[ch].mode != 3:
        raise SystemExit("closed_loop_aided: the loop ends with aiding on or out of the PLL")

    case.streams[STREAM_L1] = (codes_i, codes_q)
    case.if_rates[STREAM_L1] = block.if_rates[STREAM_L1]
    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(ch, cfg, loop_cfg)
    script.wr(reg_chan(ch, 0xC0), aid_first)
    script.wr(reg_chan(ch, 0xC4), 1)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(ch, start_chunk, nco, carr_rate, code_rate)
    for index, beats in enumerate(channel.records):
        case.records.append((record_word(beats), 0 if index < dumps else 1))
    # a dump's update is taken before its record reaches host memory, and the next dump is a
    # code period (40,920 cycles) later, so each write lands between the two updates
    script.add("dumps", "%x" % moved, "%x" % 0x400000)
    script.wr(reg_chan(ch, 0xC0), aid_moved)
    script.add("dumps", "%x" % switched_off, "%x" % 0x400000)
    script.wr(reg_chan(ch, 0xC4), 0)
    script.add("dumps", "%x" % dumps, "%x" % 0x400000)
    script.rd(reg_chan(ch, 0xC8), 3, 0xF)
    script.wr(reg_chan(ch, CHAN_STOP), 0)
    script.poll(reg_chan(ch, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    closing_checks(case)
    return case


CASES = {
    "closed_loop_aided": case_closed_loop_aided,
    "loop_regs": case_loop_regs,
    "core_reset": case_core_reset,
    "core_reset_held": case_core_reset_held,
    "reset_core_dma": case_reset_core_dma,
    "fe_reset_held": case_fe_reset_held,
    "fe_reset": case_fe_reset,
    "ring_full": case_ring_full,
    "dma_error": case_dma_error,
    "smoke": case_smoke,
    "two_lane": case_two_lane,
    "split": case_split,
    "late_boundary": case_late_boundary,
    "end_wrap": case_end_wrap,
    "start_window": case_start_window,
    "restart": case_restart,
    "closed_loop": case_closed_loop,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=None)
    parser.add_argument("--seed", type=int, default=None, help="stimulus seed of a seeded case")
    args = parser.parse_args(argv)
    out = args.out or str(ROOT / "dv" / "tests" / "cases" / "top" / args.case)
    command = "dv/tests/top/gen_top.py --case %s" % args.case
    if args.seed is not None:
        if args.case not in SEEDED:
            parser.error("--seed applies to %s only" % ", ".join(SEEDED))
        case = CASES[args.case](args.seed)
        command += " --seed %d" % args.seed
    else:
        case = CASES[args.case]()
    case.write(out, command)
    mandatory = sum(1 for _, flags in case.records if not flags & 1)
    print("%s: %d expected dump records, %d mandatory" % (args.case, len(case.records), mandatory))
    return 0


def record_chunks(records):
    """Chunk of each dump record, from its sample index."""
    return [((record >> 64) & ((1 << 42) - 1)) // CHUNK for record, _ in records]


def record_header(record):
    return dict(ch=(record >> 8) & 0x7F, gen=(record >> 16) & 3, seq=(record >> 22) & 0xFFFF)


def boundary_chunks(case, channel, chunks):
    """Chunks of an open-loop run that end an integration, found by a trial run of the model."""
    kept = len(case.records)
    generations = dict(case.gen)
    case.gen.setdefault(channel.ch, 0)
    case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
               chunks, 0)
    case.gen = generations
    found = record_chunks(case.records[kept:])
    del case.records[kept:]
    return found


def write_start_params(case, ch, chunk, nco, carr_rate, code_rate, lfsr=(0, 0, 0, 0)):
    """The start parameters alone, so that the START write can follow another command at once."""
    script = case.script
    nco_word = PACKAGE.pack("nco_state_t", nco)
    for k in range(8):
        script.wr(reg_chan(ch, CHAN_START_PARAM + 4 * k), (nco_word >> (32 * k)) & MASK32)
    script.wr(reg_chan(ch, CHAN_START_PARAM + 32), chunk)
    script.wr(reg_chan(ch, CHAN_START_PARAM + 36), carr_rate & MASK32)
    script.wr(reg_chan(ch, CHAN_START_PARAM + 40), code_rate & MASK32)
    lfsr_word = PACKAGE.pack("lfsr_states_t", [{"a": s & 0x3FFF, "b": s >> 14} for s in lfsr])
    for k in range(4):
        script.wr(reg_chan(ch, CHAN_START_PARAM + 44 + 4 * k), (lfsr_word >> (32 * k)) & MASK32)


def case_restart_busy():
    """Stop and start of a channel while a lane holds its boundary chunk and its records wait
    behind held write responses. The dump of that chunk keeps the old generation, the update
    that answers it is dropped, and the new run matches the model from a clean start."""
    case = Case("restart_busy")
    l1 = signals.l1_stream(seed=121)
    ch = 3
    first = Channel(case, ch, STREAM_L1, l1, 0, 801, 3, 3, 1350.0, secondary=6)
    case.add_stream(STREAM_L1, l1, [first.signal], first.start_chunk + 24)
    boundaries = boundary_chunks(case, first, 20)
    if len(boundaries) < 5:
        raise SystemExit("restart_busy: %d boundaries in 20 chunks" % len(boundaries))
    held = boundaries[4]
    first.chunks = held - first.start_chunk + 1
    first.dumps = 5

    again = copy.copy(first)
    again.start_chunk = held + 2
    again.nco, again.state = start_state(first.signal, l1, again.start_chunk, first.cfg)
    again.state["lfsr"] = [0, 0, 0, 0]
    # the new run's rates differ from the old run's, so an update of the old run that reached
    # the new one would change its records
    offset = signals.rate_word(250.0, l1.rate)
    again.state["carr_rate"] = (again.state["carr_rate"] + offset) & MASK32
    again.state["code_rate"] += again.state["code_rate"] >> 14
    again.dumps = 4
    again.chunks = chunks_for(again.dumps, first.cfg, again.state["code_rate"], 4)
    case.add_stream(STREAM_L1, l1, [first.signal], again.last_chunk() + 3)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(ch, first.cfg, first.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, [first])
    old_gen = case.gen[ch]
    script.add("records", "%x" % 0x100000, "3")

    script.note("hold every write response so later records wait in the host")
    script.add("stall", "0", "0", "64", "0")
    write_start_params(case, ch, again.start_chunk, again.nco, again.state["carr_rate"],
                       again.state["code_rate"])
    script.add("busy", "%x" % ch, "%x" % held, "%x" % 0x40000)
    case.stop(ch)
    script.wr(reg_chan(ch, CHAN_START), 0)
    case.gen[ch] = (case.gen[ch] + 1) & 3
    if case.gen[ch] != (old_gen + 2) & 3:
        raise SystemExit("restart_busy: generation bookkeeping")
    script.poll(reg_chan(ch, CHAN_STATUS), ST_ACTIVE | case.gen[ch] << 5,
                ST_ACTIVE | ST_OUTSTANDING | ST_ERROR | 0x60, 0x8000)
    script.rd(reg_chan(ch, CHAN_NEXT), again.start_chunk)

    kept = len(case.records)
    case.track(ch, again.cfg, again.loop_cfg, again.start_chunk, again.state, again.chunks,
               again.dumps)
    header = record_header(case.records[kept][0])
    if header["gen"] != case.gen[ch] or header["seq"] != 0:
        raise SystemExit("restart_busy: the new run's first record is %s" % header)
    if record_chunks(case.records[kept - 1:kept]) != [held]:
        raise SystemExit("restart_busy: the last record of the old run is not chunk %d" % held)

    script.note("release the responses, then every record of both runs")
    script.add("stall", "0", "0", "0", "0")
    await_records(case)
    stop_all(case, [again])
    closing_checks(case)
    return case


def case_shadow_pending():
    """A configuration write right after a commit taken while a lane holds the channel: the
    commit stays pending until the writeback, so the write is refused and the shadow kept."""
    case = Case("shadow_pending")
    l1 = signals.l1_stream(seed=123)
    ch = 2
    channel = Channel(case, ch, STREAM_L1, l1, 0, 803, 3, 6, -950.0)
    build_streams(case, {STREAM_L1: l1}, [channel])
    held = channel.start_chunk + 5
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(channel.cfg),
                                        "loop": channel.loop_cfg})
    word0 = value & MASK32
    changed = word0 ^ 1

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    start_all(case, [channel])

    script.note("commit the same shadow with a lane holding the channel, then rewrite it")
    script.add("busy", "%x" % ch, "%x" % held, "%x" % 0x40000)
    script.wr(reg_chan(ch, CHAN_COMMIT), 0)
    script.wr(reg_chan(ch, 0), changed, resp=2)
    script.rd(reg_chan(ch, 0), word0)
    script.poll(reg_chan(ch, CHAN_STATUS), 0, ST_COMMIT | ST_OUTSTANDING | ST_ERROR, 0x4000)
    script.wr(reg_chan(ch, 0), changed)
    script.rd(reg_chan(ch, 0), changed)
    script.wr(reg_chan(ch, 0), word0)
    script.rd(reg_chan(ch, 0), word0)
    script.rd(REG_CMD_STATUS, 0, 0xF000)
    await_records(case)
    stop_all(case, [channel])
    closing_checks(case)
    return case


def case_commit_inflight(seed=1):
    """A commit taken while a lane holds the channel on a boundary chunk whose dump waits
    behind held write responses. That chunk finishes with the old tap offsets and every later
    chunk uses the new ones, with the records in one unbroken sequence."""
    case = Case("commit_inflight")
    l1 = signals.l1_stream(seed=130 + seed)
    ch = 1 + seed % 3
    doppler = (-1250.0, 900.0, 1700.0)[seed % 3] + 10.0 * seed
    channel = Channel(case, ch, STREAM_L1, l1, seed % 2, 810 + seed, 3, 3, doppler,
                      secondary=4 + seed % 3)
    case.add_stream(STREAM_L1, l1, [channel.signal], channel.start_chunk + 24)
    boundaries = boundary_chunks(case, channel, 20)
    if len(boundaries) < 8:
        raise SystemExit("commit_inflight: %d boundaries in 20 chunks" % len(boundaries))
    held = boundaries[4]
    if boundaries[5] == held:
        raise SystemExit("commit_inflight: chunk %d holds two boundaries" % held)
    changed = copy.deepcopy(channel.cfg)
    changed.el_off = 256 + 64 * seed
    changed.vel_off = 768 + 128 * seed
    channel.dumps = 8
    channel.chunks = chunks_for(channel.dumps, channel.cfg, channel.state["code_rate"], 4)
    case.add_stream(STREAM_L1, l1, [channel.signal], channel.last_chunk() + 3)

    # the same run without the commit, so that the change is known to reach the records
    kept = len(case.records)
    generations = dict(case.gen)
    case.gen.setdefault(ch, 1)
    case.track(ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
               channel.chunks, channel.dumps)
    unchanged = [record for record, _ in case.records[kept:]]
    del case.records[kept:]
    case.gen = generations

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    case.load_codes()
    case.commit(ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
               channel.state["code_rate"], lfsr=channel.lfsr)
    case.track(ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
               channel.chunks, channel.dumps, commits={held + 1: changed})

    script.note("new tap offsets in the shadow while the old ones run")
    value = PACKAGE.pack("chan_cfg_t", {"lane": lane_cfg_value(changed), "loop": channel.loop_cfg})
    for k in range(16):
        script.wr(reg_chan(ch, 4 * k), (value >> (32 * k)) & MASK32)
    script.rd(reg_chan(ch, 0), value & MASK32)
    script.add("records", "%x" % 0x100000, "3")

    script.note("hold every write response, then commit with the boundary chunk in a lane")
    script.add("stall", "0", "0", "64", "0")
    script.add("busy", "%x" % ch, "%x" % held, "%x" % 0x40000)
    script.wr(reg_chan(ch, CHAN_COMMIT), 0)
    script.rd(reg_chan(ch, CHAN_STATUS), ST_ACTIVE | ST_BUSY | ST_COMMIT,
              ST_ACTIVE | ST_BUSY | ST_COMMIT)
    script.rd(reg_chan(ch, CHAN_NEXT), held + 1)
    script.poll(reg_chan(ch, CHAN_STATUS), ST_ACTIVE, ST_ACTIVE | ST_COMMIT | ST_OUTSTANDING |
                ST_ERROR, 0x8000)

    # the held chunk's dump keeps the old offsets and the next one differs
    records = [record for record, _ in case.records]
    chunks = record_chunks(case.records)
    last_old = chunks.index(held)
    if (records[last_old] >> 64) % CHUNK == 0:
        raise SystemExit("commit_inflight: the held dump lies at the end of chunk %d" % (held - 1))
    if records[:last_old + 1] != unchanged[:last_old + 1]:
        raise SystemExit("commit_inflight: a record before the commit changed")
    if records[last_old + 1] == unchanged[last_old + 1]:
        raise SystemExit("commit_inflight: the new offsets leave the next record unchanged")
    sequence = [record_header(record)["seq"] for record in records]
    if sequence != list(range(len(records))):
        raise SystemExit("commit_inflight: sequence numbers %s" % sequence)

    script.note("release the responses, then every record")
    script.add("stall", "0", "0", "0", "0")
    await_records(case)
    stop_all(case, [channel])
    closing_checks(case)
    return case


CASES.update({
    "restart_busy": case_restart_busy,
    "shadow_pending": case_shadow_pending,
    "commit_inflight": case_commit_inflight,
})

def case_meas():
    """The measurement unit at the top: its registers through the AXI4-Lite port, a commanded
    epoch whose member is a running L1 channel, a time mark and PPS. The measurement ring stays
    disabled, so each record is dropped and counted there."""
    case = Case("meas")
    meas = 0x02000
    stream = signals.l1_stream(seed=23)
    start_chunk, dumps, extra = 3, 4, 6
    signal, cfg, loop_cfg = open_loop_bpsk(case, 1, STREAM_L1, stream, 0, 33, start_chunk, dumps,
                                           doppler=-900.0)
    nco, state = start_state(signal, stream, start_chunk, cfg)
    chunks = chunks_for(dumps, cfg, state["code_rate"], extra)
    case.add_stream(STREAM_L1, stream, [signal], start_chunk + chunks + 3)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    case.setup()
    script.rd(meas + 0x08, 81840)
    script.rd(meas + 0x20, 0x2, 0x3)
    script.rd(meas + 0x34, 0, 0, resp=2)
    script.wr(meas + 0x0C, 0x4000)
    script.rd(meas + 0x0C, 0x4000)
    script.wr(meas + 0x44, 1000)
    script.wr(meas + 0x48, 10)
    script.wr(meas + 0x40, 1)
    case.load_codes()
    case.commit(1, cfg, loop_cfg)
    script.add("wait_samples", "l1", "%x" % CHUNK, "%x" % 0x10000)
    case.start(1, start_chunk, nco, state["carr_rate"], state["code_rate"])
    case.track(1, cfg, loop_cfg, start_chunk, state, chunks, dumps)
    script.add("wait_samples", "l1", "%x" % ((start_chunk + 2) * CHUNK), "%x" % 0x40000)
    script.wr(meas + 0x04, 0)
    script.poll(meas + 0x20, 0x2, 0x3, 0x20000)
    script.rd(meas + 0x18, 1)
    script.rd(meas + 0x1C, 0)
    script.poll(reg_ring(1, RING_DROPS), 2, MASK32, 0x1000)
    script.add("time_mark")
    script.poll(meas + 0x68, 1, MASK32, 0x1000)
    script.rd(REG_IRQ_RAW, 1 << 13, 1 << 13)
    script.poll(reg_ring(1, RING_DROPS), 3, MASK32, 0x1000)
    script.add("dumps", "%x" % dumps, "%x" % 0x80000)
    script.wr(reg_chan(1, CHAN_STOP), 0)
    script.poll(reg_chan(1, CHAN_STATUS), 0, ST_ACTIVE | ST_OUTSTANDING | ST_ERROR, 0x4000)
    closing_checks(case)
    return case


CASES["meas"] = case_meas

SEEDED = ("closed_loop", "commit_inflight")


if __name__ == "__main__":
    sys.exit(main())

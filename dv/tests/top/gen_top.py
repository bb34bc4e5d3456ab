#!/usr/bin/env python3
"""Case folders for tb_top: sample streams, host script and expected dump records."""

import argparse
import importlib.util
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import signals  # noqa: E402
from dv.model.codes import CodeSlot, CodeStore, random_code  # noqa: E402
from dv.model.lane import CHUNK, MASK32, DynState, Job, LaneCfg, NcoCtl, run_job, signed  # noqa: E402
from dv.model.packing import Package  # noqa: E402
from dv.model.stimulus import (STREAM_E5, STREAM_E5L, STREAM_E5U, STREAM_L1,  # noqa: E402
                               lane_cfg_value, pass_stream)

# combiner and loop reference, until the model carries its own
_spec = importlib.util.spec_from_file_location(
    "combloop_ref", ROOT / "dv" / "unit" / "combloop" / "combloop_ref.py")
combloop = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(combloop)

STREAM_FILES = {STREAM_L1: "l1", STREAM_E5: "e5", STREAM_E5L: "e5l", STREAM_E5U: "e5u"}
RATES = {STREAM_L1: signals.FS_HALF, STREAM_E5: signals.FS_FULL, STREAM_E5L: signals.FS_HALF,
         STREAM_E5U: signals.FS_HALF}

# registers
REG_ID, REG_VERSION, REG_BUILD, REG_CTRL, REG_E5_MODE, REG_CMD_STATUS = 0x0, 0x4, 0x8, 0x10, 0x14, 0x18
REG_LATE, REG_OVERRUN, REG_REFUSED = 0x40, 0x44, 0x48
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
        self.comb = {}
        self.loop = {}
        self.seq_check = {}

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
        words = self.codes.ram_window_words()
        for word in sorted({index // 8 for index in np.flatnonzero(words)}):
            for k in range(8):
                script.wr(CODE_WINDOW + 32 * word + 4 * k, int(words[8 * word + k]))
        for index, slot in enumerate(self.codes.slots):
            if slot == CodeSlot():
                continue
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

    # expected records
    def track(self, ch, cfg, loop_cfg, start_chunk, state, chunks, mandatory, e5_mode=0):
        """Run the model over `chunks` chunks from a start; the first `mandatory` dumps must
        arrive, later ones may be cut off by a stop or the end of the test."""
        band = 1 if ch >= self.l1_channels else 0
        gen = self.gen[ch]
        comb_state = combloop.CombChannel()
        loop_state = combloop.LoopChannel()
        ctl0 = combloop.loop_init(loop_state, gen, signed(state["carr_rate"], 32),
                                  state["code_rate"])
        ctl = NcoCtl(carr_rate=state["carr_rate"] & MASK32, code_rate=state["code_rate"],
                     mode=ctl0["mode"])
        dyn = DynState()
        for name in ("carr_phase", "carr_cycles", "code_idx", "code_frac", "epoch", "sec_idx"):
            setattr(dyn.nco, name, state[name] if not isinstance(state[name], list)
                    else list(state[name]))
        dyn.lfsr = list(state.get("lfsr", [0, 0, 0, 0]))
        dumps = 0
        for chunk in range(start_chunk, start_chunk + chunks):
            job = Job(ch=ch, gen=gen, band=band, e5_mode=e5_mode, chunk=chunk, cfg=cfg,
                      ctl=NcoCtl(**{**ctl.__dict__, "sec_delta": list(ctl.sec_delta)}), dyn=dyn)
            lobes = job.passes()
            job.if_rate_lo = self.if_rates[pass_stream(job, 0)]
            job.if_rate_hi = self.if_rates[pass_stream(job, 1 if cfg.split else 0)]
            samples = [None, None]
            for lobe in lobes:
                samples[lobe] = self.chunk_samples(pass_stream(job, lobe), chunk)
            start_phase = (dyn.nco.code_idx << 32) | dyn.nco.code_frac
            result = run_job(job, samples, self.codes)
            if (result.wrap < 0 and start_phase + CHUNK * ctl.code_rate >= cfg.code_len << 32):
                raise SystemExit("%s: chunk %d of channel %d ends on an epoch wrap, which the "
                                 "model does not count" % (self.name, chunk, ch))
            dyn = result.dyn
            if not result.boundary:
                continue
            sums = [[(int(result.dump_sums[lobe, tap, 0]), int(result.dump_sums[lobe, tap, 1]))
                     for tap in range(6)] for lobe in range(2)]
            dump = dict(ch=ch, gen=gen, chunk=chunk, offset=result.offset, split=cfg.split,
                        saturated=result.dump_saturated[0] | result.dump_saturated[1] << 1,
                        overrun=result.dump_overrun, sync_applied=result.sync_applied,
                        ctl=dict(sc_offset=ctl.sc_offset, mode=ctl.mode, carr_rate=ctl.carr_rate,
                                 code_rate=ctl.code_rate, sync_toggle=ctl.sync_toggle,
                                 epoch_delta=ctl.epoch_delta, sec_delta=0),
                        cfg=loop_cfg, sums=sums)
            disc = combloop.comb_dump(comb_state, dump)
            record = combloop.record_beats(dump, disc)
            self.records.append((record, 0 if dumps < mandatory else 1))
            dumps += 1
            update = combloop.loop_update(loop_state, dump, disc)
            ctl.mode = update["mode"]
            ctl.carr_rate = update["carr_rate"] & MASK32
            ctl.code_rate = update["code_rate"] & MASK32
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


CASES = {
    "smoke": case_smoke,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", default=None)
    args = parser.parse_args(argv)
    out = args.out or str(ROOT / "dv" / "tests" / "cases" / "top" / args.case)
    case = CASES[args.case]()
    case.write(out, "dv/tests/top/gen_top.py --case %s" % args.case)
    mandatory = sum(1 for _, flags in case.records if not flags & 1)
    print("%s: %d expected dump records, %d mandatory" % (args.case, len(case.records), mandatory))
    return 0


if __name__ == "__main__":
    sys.exit(main())

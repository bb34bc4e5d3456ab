"""Transaction-level model of the block: rings, channel jobs, dumps, records and updates."""

from dataclasses import dataclass, field

import numpy as np

from .comb import Combiner
from .lane import CHUNK, WORD_SAMPLES, DynState, Job, LaneCfg, NcoCtl, data_sec, run_job
from .loop import Loop
from .stimulus import STREAM_E5, STREAM_E5L, STREAM_E5U, STREAM_L1, pass_stream, ring_words
from .sync import Sync

RING_DEPTH = {STREAM_L1: 16384, STREAM_E5: 16384, STREAM_E5L: 8192, STREAM_E5U: 8192}
DEADLINE = {STREAM_L1: 12288, STREAM_E5: 12288, STREAM_E5L: 6144, STREAM_E5U: 6144}


class Ring:
    """One stream's ring: words by stream position, and overrun of words already overwritten."""

    def __init__(self, stream):
        self.stream = stream
        self.depth_words = RING_DEPTH[stream] // WORD_SAMPLES
        self.words = [0] * self.depth_words
        self.written = 0

    def write(self, codes_i, codes_q):
        for word in ring_words(codes_i, codes_q):
            self.words[self.written % self.depth_words] = word
            self.written += 1

    def read(self, position):
        """Word data and overrun flag; an overwritten word reads as zero."""
        if position >= self.written:
            raise ValueError("word {} not yet written".format(position))
        if position < self.written - self.depth_words:
            return 0, 1
        return self.words[position % self.depth_words], 0

    def chunk_complete(self, chunk):
        return self.written >= (chunk + 1) * CHUNK // WORD_SAMPLES

    def chunk_samples(self, chunk):
        codes_i = np.zeros(CHUNK, dtype=np.int64)
        codes_q = np.zeros(CHUNK, dtype=np.int64)
        flags = []
        for w in range(CHUNK // WORD_SAMPLES):
            word, overrun = self.read(chunk * CHUNK // WORD_SAMPLES + w)
            flags.append(overrun)
            for k in range(WORD_SAMPLES):
                byte = (word >> (8 * k)) & 0xFF
                codes_i[w * WORD_SAMPLES + k] = ((byte & 15) ^ 8) - 8
                codes_q[w * WORD_SAMPLES + k] = ((byte >> 4) ^ 8) - 8
        return (codes_i, codes_q), flags


def default_loop_cfg(**overrides):
    cfg = {"dll_type": 0, "dll_norm": 1, "pll_type": 1, "loop_closed": 1, "dump_ms_log2": 0,
           "cn0_threshold": 30, "lobe_phase": 0, "pll_k1": 0, "pll_k2": 0, "pll_k3": 0,
           "fll_k1": 0, "fll_k2": 0, "dll_k1": 0, "code_rate_nominal": 0, "carrier_to_code": 0,
           "pli_threshold": 0, "sdll_k1": 0, "sc_half_period": 0, "dll_k2": 0}
    cfg.update(overrides)
    return cfg


def dump_of(job, result, loop_cfg):
    """Dump fields of a job whose chunk closed an integration."""
    sums = [[[int(result.dump_sums[lobe, tap, 0]), int(result.dump_sums[lobe, tap, 1])]
             for tap in range(6)] for lobe in range(2)]
    return {"ch": job.ch, "gen": job.gen, "chunk": result.dump_chunk, "offset": result.offset,
            "split": job.cfg.split, "band": job.band, "lobe_ratio": job.cfg.lobe_ratio,
            "int_len": job.cfg.int_len, "sec_base": job.cfg.sec_base[0],
            "sec_len": job.cfg.sec_len[0], "sym": job.cfg.sym, "bit_win": job.cfg.bit_win,
            "sec_win": job.cfg.sec_win, "data_en": job.cfg.data_en,
            "data_sec": data_sec(job.cfg), "saturated": list(result.dump_saturated),
            "overrun": result.dump_overrun, "sync_applied": result.sync_applied,
            "sec_idx": list(result.dump_sec_idx), "code_idx": result.boundary_idx,
            "code_frac": result.boundary_frac,
            "ctl": {**job.ctl.__dict__, "sec_delta": list(job.ctl.sec_delta)},
            "cfg": loop_cfg, "sums": sums}


@dataclass
class Channel:
    ch: int
    band: int
    cfg: LaneCfg
    loop_cfg: dict
    gen: int = 0
    chunk: int = 0
    ctl: NcoCtl = None
    dyn: DynState = None
    jobs: list = field(default_factory=list)
    dumps: list = field(default_factory=list)
    discs: list = field(default_factory=list)
    records: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    symbols: list = field(default_factory=list)
    items: list = field(default_factory=list)
    active: bool = False


class Block:
    """Channels over shared rings, the combiner and the loop, processed chunk by chunk.

    The order of jobs between channels is free in the block, so the model processes each
    channel's chunks in order as soon as they are complete in the ring. Per channel, the
    sequence of jobs, dumps, records and updates is exact.
    """

    def __init__(self, codes, channels=128, e5_mode=0, if_rates=None):
        self.codes = codes
        self.rings = {stream: Ring(stream) for stream in RING_DEPTH}
        self.combiner = Combiner(channels)
        self.combiner.e5_mode = e5_mode
        self.loop = Loop(channels, self.combiner)
        self.sync = Sync(channels, codes)
        self.channels = {}
        self.e5_mode = e5_mode
        self.if_rates = if_rates or {stream: 0 for stream in RING_DEPTH}
        self.keep_jobs = True
        self.events = []
        # callables run before a channel's dump of a given index reaches the combiner,
        # keyed by (channel, dump index); they model host writes between two updates
        self.dump_hooks = {}

    def start(self, ch, band, cfg, loop_cfg, chunk, nco, carr_rate, code_rate, lfsr=None,
              gen=None):
        channel = self.channels.get(ch)
        if gen is None:
            gen = (channel.gen + 1) & 3 if channel else 1
        channel = Channel(ch=ch, band=band, cfg=cfg, loop_cfg=loop_cfg, gen=gen, chunk=chunk)
        update = self.loop.start(ch, gen, carr_rate, code_rate)
        first_item = len(self.sync.items)
        self.sync.start(ch, gen)
        self.events.append(("init", {"ch": ch, "gen": gen, "carr_rate": carr_rate & 0xFFFFFFFF,
                                     "code_rate": code_rate & 0xFFFFFFFF}))
        channel.updates.append(update)
        channel.items.extend((item, None) for item in self.sync.items[first_item:])
        channel.ctl = NcoCtl(**{**update["ctl"], "sec_delta": list(update["ctl"]["sec_delta"])})
        channel.dyn = DynState(nco=nco, lfsr=list(lfsr or [0, 0, 0, 0]))
        channel.active = True
        self.channels[ch] = channel
        return channel

    def stop(self, ch):
        channel = self.channels[ch]
        channel.active = False
        channel.gen = (channel.gen + 1) & 3

    def write(self, stream, codes_i, codes_q):
        """Write samples into a stream's ring a chunk at a time, running every job that is ready."""
        for first in range(0, len(codes_i), CHUNK):
            self.rings[stream].write(codes_i[first:first + CHUNK], codes_q[first:first + CHUNK])
            self.run_ready()

    def job_for(self, channel):
        stream_lo = pass_stream(Job(band=channel.band, e5_mode=self.e5_mode, cfg=channel.cfg), 0)
        stream_hi = pass_stream(Job(band=channel.band, e5_mode=self.e5_mode, cfg=channel.cfg), 1)
        return Job(ch=channel.ch, gen=channel.gen, band=channel.band, e5_mode=self.e5_mode,
                   chunk=channel.chunk, if_rate_lo=self.if_rates[stream_lo],
                   if_rate_hi=self.if_rates[stream_hi], cfg=channel.cfg,
                   ctl=NcoCtl(**{**channel.ctl.__dict__, "sec_delta": list(channel.ctl.sec_delta)}),
                   dyn=channel.dyn.copy())

    def ready(self, channel):
        job = self.job_for(channel)
        return channel.active and all(self.rings[pass_stream(job, lobe)].chunk_complete(job.chunk)
                                      for lobe in job.passes())

    def run_ready(self):
        progress = True
        while progress:
            progress = False
            for channel in self.channels.values():
                if self.ready(channel):
                    self.step(channel)
                    progress = True

    def step(self, channel, samples=None):
        """Run the channel's next chunk, from its rings or from `samples[lobe]` given whole."""
        job = self.job_for(channel)
        flags = None
        if samples is None:
            samples = [None, None]
            flags = [None, None]
            for lobe in job.passes():
                samples[lobe], flags[lobe] = \
                    self.rings[pass_stream(job, lobe)].chunk_samples(job.chunk)
        result = run_job(job, samples, self.codes, flags)
        if self.keep_jobs:
            channel.jobs.append((job, result))
        channel.dyn = result.dyn
        channel.chunk += 1
        if not result.boundary:
            return result
        dump = dump_of(job, result, channel.loop_cfg)
        hook = self.dump_hooks.get((channel.ch, len(channel.dumps)))
        if hook is not None:
            hook(self)
        self.events.append(("dump", dump))
        disc, beats = self.combiner.process(dump)
        update = self.loop.update(disc)
        first_item = len(self.sync.items)
        channel.symbols.extend(self.sync.observe(disc, update))
        sample = dump["chunk"] * CHUNK + dump["offset"]
        channel.items.extend((item, sample) for item in self.sync.items[first_item:])
        channel.dumps.append(dump)
        channel.discs.append(disc)
        channel.records.append(beats)
        channel.updates.append(update)
        if update["gen"] == channel.gen:
            channel.ctl = NcoCtl(**{**update["ctl"], "sec_delta": list(update["ctl"]["sec_delta"])})
        return result

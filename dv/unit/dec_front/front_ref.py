#!/usr/bin/env python3
"""Link traffic for the decoder front and the jobs, soft values and counts that the
decoder specification gives for it."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

L1_CHANNELS = 4
E5_CHANNELS = 4
CHANNELS = L1_CHANNELS + E5_CHANNELS
STREAMS = CHANNELS + E5_CHANNELS
MEM_WORDS = 256
JOBS = 16
DEPTH = 64
HOLD_CYCLES = 1200

ALIGN_NONE, ALIGN_PATTERN, ALIGN_SECONDARY = 0, 1, 2


class Format:
    def __init__(self, align=ALIGN_NONE, continuous=0, frame_len=1, pattern_len=0,
                 miss_limit=0, pattern=0, sec_start=0):
        self.align = align
        self.continuous = continuous
        self.frame_len = frame_len
        self.pattern_len = pattern_len
        self.miss_limit = miss_limit
        self.pattern = pattern
        self.sec_start = sec_start

    def words(self):
        word0 = (self.align | self.continuous << 2 | self.frame_len << 4 |
                 self.pattern_len << 16 | 1 << 24 | self.miss_limit << 28)
        return word0, self.pattern, self.sec_start


def stream_of(ch, lobe):
    if lobe == 0:
        return ch if ch < CHANNELS else None
    if L1_CHANNELS <= ch < CHANNELS:
        return CHANNELS + ch - L1_CHANNELS
    return None


def streams_of_channel(ch):
    return [s for s in (stream_of(ch, 0), stream_of(ch, 1)) if s is not None]


class Stream:
    def __init__(self):
        self.enable = 0
        self.format = 0
        self.base = 0
        self.size = 0
        self.flush()

    def flush(self):
        self.t = 0
        self.mean = None
        self.hist = 0
        self.mode = "search"
        self.cand = 0
        self.inverted = False
        self.frame_start = 0
        self.skip = False
        self.miss = 0
        self.missed = False
        self.number = 0
        self.s0 = None
        self.items = {}


class Front:
    def __init__(self, formats, stalled):
        self.formats = formats
        self.streams = [Stream() for _ in range(STREAMS)]
        self.memory = [0] * (MEM_WORDS * 64)
        self.stalled = stalled
        self.queue = []
        self.jobs = []
        self.drops = 0
        self.flushed = 0
        self.lost = 0
        self.cycle = 0
        self.last_job = [-1000] * STREAMS
        self.in_copy = None
        self.aborts = 0

    def recent(self, streams, cycles=80):
        return any(self.cycle - self.last_job[s] < cycles for s in streams)

    # scaling
    def scale(self, stream, value):
        magnitude = abs(value)
        if stream.mean is None:
            used = magnitude
            stream.mean = magnitude
        else:
            used = stream.mean
            stream.mean = stream.mean + ((magnitude - stream.mean) >> 4)
        k = used.bit_length() - 1 if used > 1 else 0
        weight = 3 if k and used >> (k - 1) & 1 else 4
        level = min(7, max(1, (2 * weight * magnitude + (1 << k)) >> (k + 1)))
        return -level if value < 0 else level

    def region_address(self, stream, t):
        return 64 * stream.base + t % (64 * stream.size)

    def flush_stream(self, index):
        self.streams[index].flush()
        if self.in_copy is not None and self.in_copy["stream"] == index:
            self.flushed += 1
            self.aborts += 1
            self.in_copy = None
        for entry in self.queue:
            if entry["stream"] == index and not entry["dead"]:
                entry["stale"] = True
        self.trim()

    def make_job(self, index, start_t, last_t, inverted, missed):
        stream = self.streams[index]
        fmt = self.formats[stream.format]
        _, gen, polarity = stream.items[last_t]
        start = self.region_address(stream, start_t)
        length = fmt.frame_len
        soft = [self.memory[self.region_address(stream, start_t + i)] for i in range(length)]
        job = {"stream": index, "start": start, "frame": stream.number & 0xFFFF,
               "inverted": int(inverted), "polarity": polarity, "missed": int(missed),
               "index": stream.items[last_t][0], "gen": gen, "soft": soft,
               "dead": False, "stale": False, "region": (stream.base, stream.size),
               "start_t": start_t, "length": length}
        stream.number += 1
        self.last_job[index] = self.cycle
        self.trim()
        if not self.stalled:
            self.jobs.append(job)
        elif len(self.queue) == JOBS:
            self.drops += 1
        else:
            self.queue.append(job)

    def symbol(self, index, gen, polarity, sec_idx, item_index, value):
        stream = self.streams[index]
        if not stream.enable:
            return
        fmt = self.formats[stream.format]
        t = stream.t
        address = self.region_address(stream, t)

        # protection of the oldest undecoded frame, the one in copy first
        copy = self.in_copy
        if copy is not None and copy["stream"] == index:
            if copy["start"] == address:
                self.drops += 1
                self.aborts += 1
                self.in_copy = None
            queue = []
        else:
            queue = self.queue
        for entry in queue:
            if entry["stream"] == index and not entry["dead"] and not entry["stale"]:
                if entry["start"] == address:
                    entry["dead"] = True
                    self.drops += 1
                break
        self.trim()

        self.memory[address] = self.scale(stream, value)
        hard = 1 if value < 0 else 0
        stream.items[t] = (item_index, gen, polarity)
        for old in [key for key in stream.items if key < t - 4096]:
            del stream.items[old]
        length = fmt.pattern_len
        if length:
            stream.hist = (stream.hist >> 1) | (hard << (length - 1))
        stream.t += 1

        frame = fmt.frame_len
        if fmt.align == ALIGN_PATTERN:
            self.pattern_step(index, stream, fmt, t, polarity)
            return
        if stream.s0 is None:
            if fmt.align == ALIGN_NONE or sec_idx == fmt.sec_start:
                stream.s0 = t
            else:
                return
        offset = t - stream.s0
        if fmt.continuous:
            window_end = offset - 2 * DEPTH
            if window_end > 0 and window_end % frame == 0:
                start_t = stream.s0 + window_end - frame
                self.make_job(index, start_t, start_t + frame - 1, False, False)
        elif (offset + 1) % frame == 0:
            self.make_job(index, t - frame + 1, t, False, False)

    def search(self, stream, fmt, t, polarity):
        length = fmt.pattern_len
        mask = (1 << length) - 1
        stream.mode = "search"
        stream.inverted = False
        stream.miss = 0
        if t < length - 1:
            return
        if stream.hist == fmt.pattern & mask:
            stream.mode, stream.cand, stream.inverted = "confirm", t - length + 1, False
        elif polarity == 0 and stream.hist == ~fmt.pattern & mask:
            stream.mode, stream.cand, stream.inverted = "confirm", t - length + 1, True

    def pattern_step(self, index, stream, fmt, t, polarity):
        length = fmt.pattern_len
        frame = fmt.frame_len
        mask = (1 << length) - 1
        sense = (~fmt.pattern & mask) if stream.inverted else (fmt.pattern & mask)
        if stream.mode == "search":
            self.search(stream, fmt, t, polarity)
        elif stream.mode == "confirm":
            c = stream.cand
            if t == c + frame + length - 1:
                if stream.hist == sense:
                    self.make_job(index, c, c + frame - 1, stream.inverted, False)
                    stream.mode = "aligned"
                    stream.frame_start = c + frame
                    stream.skip = True
                    stream.missed = False
                    stream.miss = 0
                    if length == frame:
                        # the frame whose pattern confirmed ends on the same symbol
                        self.make_job(index, c + frame, t, stream.inverted, False)
                        stream.frame_start = c + 2 * frame
                        stream.skip = False
                else:
                    self.search(stream, fmt, t, polarity)
        else:
            start = stream.frame_start
            miss_now = False
            if t == start + length - 1 and not stream.skip:
                if stream.hist == sense:
                    stream.miss = 0
                else:
                    miss_now = True
                    stream.miss = min(stream.miss + 1, 15)
                    stream.missed = True
                    if fmt.miss_limit and stream.miss >= fmt.miss_limit:
                        self.lost += 1
                        stream.missed = False
                        self.search(stream, fmt, t, polarity)
                        return
            if t == start + frame - 1:
                self.make_job(index, start, t, stream.inverted, stream.missed or miss_now)
                stream.frame_start = start + frame
                stream.skip = False
                stream.missed = False

    def status(self, index):
        stream = self.streams[index]
        fmt = self.formats[stream.format]
        if stream.t == 0:
            return int(bool(stream.enable) and fmt.align == ALIGN_NONE)
        if fmt.align == ALIGN_PATTERN:
            mode = stream.mode
        elif stream.s0 is None:
            mode = "search"
        else:
            mode = "aligned"
        word = int(mode == "aligned") | int(stream.inverted and mode != "search") << 1
        word |= int(mode == "confirm") << 2 | (stream.miss & 15) << 4
        return word | (stream.number & 0xFFFF) << 16

    def reset(self):
        self.streams = [Stream() for _ in range(STREAMS)]
        self.queue = []
        self.in_copy = None
        self.drops = 0
        self.flushed = 0
        self.lost = 0

    def trim(self):
        # overwritten and flushed jobs keep their place until they reach the head, where
        # they leave without the job port
        while self.queue and (self.queue[0]["dead"] or self.queue[0]["stale"]):
            if not self.queue[0]["dead"]:
                self.flushed += 1
            self.queue.pop(0)

    def take(self):
        self.trim()
        if self.queue:
            self.in_copy = self.queue.pop(0)

    def copied(self):
        job = self.in_copy
        if job is not None:
            base, size = job["region"]
            job["soft"] = [self.memory[64 * base + (job["start_t"] + i) % (64 * size)]
                           for i in range(job["length"])]
            self.jobs.append(job)
        self.in_copy = None

    def release(self):
        for entry in self.queue:
            if entry["dead"]:
                continue
            if entry["stale"]:
                self.flushed += 1
            else:
                self.jobs.append(entry)
        self.queue = []


def bits_of(value, length):
    return [(value >> j) & 1 for j in range(length)]


def scenario(kind, rng):
    """Formats, stream settings and link traffic of one test."""
    formats = [Format() for _ in range(8)]
    settings = {}
    if kind == "none":
        formats[1] = Format(ALIGN_NONE, frame_len=150)
        formats[2] = Format(ALIGN_SECONDARY, frame_len=100, sec_start=4)
        formats[3] = Format(ALIGN_NONE, frame_len=1)
        plan = {0: (1, 0, 8), 4: (2, 8, 8), 8: (1, 16, 8), 5: (3, 24, 4), 9: (2, 28, 8)}
    elif kind == "pattern":
        formats[1] = Format(ALIGN_PATTERN, frame_len=120, pattern_len=8, miss_limit=3,
                            pattern=0xB8)
        formats[2] = Format(ALIGN_PATTERN, frame_len=24, pattern_len=24, miss_limit=0,
                            pattern=0x5A3C96)
        formats[3] = Format(ALIGN_PATTERN, frame_len=60, pattern_len=1, miss_limit=1,
                            pattern=1)
        plan = {0: (1, 0, 8), 4: (2, 8, 8), 8: (1, 16, 8), 5: (3, 24, 8), 9: (1, 32, 8),
                1: (2, 40, 8)}
    elif kind == "continuous":
        formats[1] = Format(ALIGN_NONE, continuous=1, frame_len=200)
        formats[2] = Format(ALIGN_SECONDARY, continuous=1, frame_len=132, sec_start=7)
        plan = {0: (1, 0, 8), 4: (2, 8, 8), 8: (2, 16, 8)}
    else:
        # stalled and reset
        formats[1] = Format(ALIGN_NONE, frame_len=40)
        formats[2] = Format(ALIGN_PATTERN, frame_len=64, pattern_len=8, miss_limit=2,
                            pattern=0x4D)
        plan = {0: (1, 0, 4), 4: (2, 4, 5), 8: (1, 9, 4)}
    for stream, (fmt, base, size) in plan.items():
        settings[stream] = (1, fmt, base, size)
    return formats, settings


def traffic(kind, rng, formats, settings, updates):
    """Events: (cycle, item or None, commit or None)."""
    events = []
    cycle = 40
    sec_count = {}
    phase = {}
    channels = sorted({s if s < CHANNELS else s - CHANNELS + L1_CHANNELS for s in settings})
    index = {ch: rng.randrange(1 << 30) for ch in channels}
    gen = {ch: 0 for ch in channels}
    polarity = {ch: rng.randrange(2) for ch in channels}
    releases = []
    next_release = 2500
    next_reset = 3000
    next_hold = 1500
    holds = []
    for update in range(updates):
        if kind in ("stalled", "reset", "hold") and cycle > next_release:
            # the job port takes jobs only in quiet gaps of the link
            releases.append(cycle)
            cycle += 600
            next_release = cycle + 8000
            next_hold = max(next_hold, cycle + 100)
        if kind == "hold" and cycle > next_hold:
            # the job unit takes one job in a quiet moment and keeps it in copy while
            # traffic goes on
            cycle += 20
            holds.append(cycle)
            cycle += 20
            next_hold = cycle + 3000 + rng.randrange(1000)
            next_release = max(next_release, cycle + HOLD_CYCLES + 100)
        if kind == "reset" and cycle > next_reset:
            # a core reset in mid-traffic, then the settings again from the first cycle after it,
            # with a link item in that cycle
            events.append([cycle, ("X",), None])
            cycle += 3
            for number, (stream, (enable, fmt, base, size)) in enumerate(sorted(settings.items())):
                events.append([cycle + number, None, (stream, enable, fmt, base, size)])
            next_reset = cycle + 3000 + rng.randrange(2000)
            events.append([cycle, ("S", channels[0], 0, 0, 0, 0, 0, 3), None])
            cycle += len(settings)
        ch = rng.choice(channels)
        burst = []
        if rng.random() < 0.002:
            gen[ch] = (gen[ch] + 1) % 4
            burst.append(("F", ch, gen[ch]))
        sec_count[ch] = sec_count.get(ch, rng.randrange(20)) + 1
        sec = sec_count[ch] % 20
        index[ch] += 4092
        for lobe in (0, 1):
            stream = stream_of(ch, lobe)
            if stream is None:
                # lobe 1 of an L1 channel, to be ignored
                if rng.random() < 0.1:
                    burst.append(("S", ch, 1, gen[ch], polarity[ch], sec, index[ch] + 1, 5))
                continue
            if lobe == 1 and stream not in settings and rng.random() < 0.5:
                continue
            fmt = formats[settings.get(stream, (0, 0, 0, 0))[1]]
            count = phase.get(stream, rng.randrange(400))
            phase[stream] = count + 1
            hard = rng.randrange(2)
            if fmt.align == ALIGN_PATTERN:
                position = count % fmt.frame_len
                flip = phase[stream] // 2000 % 2
                if position < fmt.pattern_len and rng.random() > 0.02:
                    hard = ((fmt.pattern >> position) & 1) ^ flip
            magnitude = rng.choice([rng.randrange(1, 64), rng.randrange(1000, 60000),
                                    rng.randrange(1 << 22, 1 << 23), 0, 1])
            value = -magnitude if hard else magnitude
            if hard and magnitude == 0:
                value = -1
            burst.append(("S", ch, lobe, gen[ch], polarity[ch], sec, index[ch] + lobe, value))
        for number, item in enumerate(burst):
            events.append([cycle + number, item, None])
        gap = 8 if kind in ("burst", "stalled", "hold") else rng.choice([8, 8, 9, 12, 20, 20, 25, 40])
        cycle += max(gap, len(burst) + 5)

    # commits ride on items: a move of the region, or a disable and a later enable
    streams = sorted(settings)
    for _ in range(6):
        position = rng.randrange(len(events) // 10, len(events) * 8 // 10)
        while events[position][1] is None or events[position][1][0] == "X":
            position += 1
        stream = rng.choice(streams)
        enable, fmt, base, size = settings[stream]
        if rng.random() < 0.4:
            events[position][2] = (stream, 0, fmt, base, size)
            position += 40
        events[position][2] = (stream, 1, fmt, base, size)
    events.extend([start, ("R",), None] for start in releases)
    events.extend([start, ("H",), None] for start in holds)
    events.extend([start + HOLD_CYCLES, ("D",), None] for start in holds)
    events.sort(key=lambda event: (event[0], event[1] is None))
    return events, cycle


def run(kind, seed, updates, out):
    rng = random.Random(seed)
    formats, settings = scenario(kind, rng)
    events, end = traffic(kind, rng, formats, settings, updates)
    front = Front(formats, stalled=(kind in ("stalled", "reset", "hold")))
    out.mkdir(parents=True, exist_ok=True)
    with (out / "stimulus.txt").open("w") as stimulus:
        for number, fmt in enumerate(formats):
            word0, word1, word2 = fmt.words()
            stimulus.write(f"T {number} {word0:x} {word1:x} {word2:x}\n")
        for stream, (enable, fmt, base, size) in sorted(settings.items()):
            stimulus.write(f"C 0 {stream} {enable} {fmt} {base} {size}\n")
            front.streams[stream].enable = enable
            front.streams[stream].format = fmt
            front.streams[stream].base = base
            front.streams[stream].size = size
        for cycle, item, commit in events:
            front.cycle = cycle
            if item is not None and item[0] == "R":
                stimulus.write(f"R {cycle} {cycle + 600}\n")
                front.release()
                continue
            if item is not None and item[0] == "H":
                stimulus.write(f"H {cycle} {cycle + HOLD_CYCLES}\n")
                front.take()
                continue
            if item is not None and item[0] == "D":
                front.copied()
                continue
            if item is not None and item[0] == "X":
                stimulus.write(f"X {cycle}\n")
                front.reset()
                continue
            if item is not None and item[0] == "F":
                _, ch, gen = item
                if not front.stalled and front.recent(streams_of_channel(ch)):
                    item = None
            if item is not None and item[0] == "F":
                _, ch, gen = item
                stimulus.write(f"F {cycle} {ch} {gen}\n")
                for stream in streams_of_channel(ch):
                    front.flush_stream(stream)
            elif item is not None:
                _, ch, lobe, gen, polarity, sec, index, value = item
                stimulus.write(f"S {cycle} {ch} {lobe} {gen} {polarity} {sec} {index:x} "
                               f"{value & 0xFFFFFF:x}\n")
                stream = stream_of(ch, lobe)
                if stream is not None:
                    front.symbol(stream, gen, polarity, sec, index, value)
            if commit is not None and not front.stalled and front.recent([commit[0]]):
                commit = None
            if commit is not None:
                stream, enable, fmt, base, size = commit
                stimulus.write(f"C {cycle} {stream} {enable} {fmt} {base} {size}\n")
                target = front.streams[stream]
                target.enable, target.format, target.base, target.size = enable, fmt, base, size
                front.flush_stream(stream)
    front.release()
    if front.stalled:
        with (out / "stimulus.txt").open("a") as stimulus:
            stimulus.write(f"R {end + 200} {end + 100000}\n")
    with (out / "expected.txt").open("w") as expected:
        for job in front.jobs:
            soft = "".join(f"{value & 15:x}" for value in job["soft"])
            base, size = job["region"]
            expected.write(f"J {job['stream']} {job['start']} {job['frame']} {job['inverted']} "
                           f"{job['polarity']} {job['missed']} {job['index']:x} {job['gen']} "
                           f"{base} {size} {job['length']} {soft}\n")
        for stream in range(STREAMS):
            expected.write(f"W {stream} {front.status(stream):x}\n")
        expected.write(f"E {front.drops} {front.flushed} {front.lost} {len(front.jobs)}\n")
    print(f"front_ref: {kind} seed {seed}: {len(front.jobs)} jobs, {front.drops} drops, "
          f"{front.flushed} flushed, {front.lost} lost, {front.aborts} copies abandoned")


def check_with_model(out):
    """Replays the traffic through the decoder model and compares its jobs and status words
    with the expected ones. Only traffic whose jobs are taken as they are made is replayed,
    since the model has no clock."""
    sys.path.insert(0, str(ROOT))
    from dv.model import dec_stream as model_stream

    model = model_stream.DecoderModel(L1_CHANNELS, E5_CHANNELS, MEM_WORDS, JOBS,
                                      auto_decode=False)
    for ch in range(CHANNELS):
        model.set_four_quad(ch, 1)
    # a convolutional code in slot 0, so that every format of the traffic is valid
    model.reg_write(model_stream.CODE_BASE, 1 | 0x79 << 2 | 0x5B << 9)
    model.reg_write(model_stream.CODE_BASE + 1, 10)
    jobs = []
    for line in (out / "stimulus.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "T":
            number = int(fields[1])
            word0, word1, word2 = (int(word, 16) for word in fields[2:5])
            base = model_stream.FORMAT_BASE + 16 * number
            for offset, word in enumerate((word0, word1, word2)):
                model.reg_write(base + offset, word)
            if word0 >> 2 & 1:
                model.reg_write(base + 4, 2)
            else:
                model.reg_write(base + 4, min(max(word0 >> 4 & 0xFFF, 1), 768) << 12)
        elif fields[0] == "C":
            stream, enable, fmt, base, size = (int(word) for word in fields[2:7])
            if not model.commit(stream, enable | fmt << 1, base | size << 16) and enable:
                sys.exit(f"front_ref: the model refused the commit {line}")
        elif fields[0] == "F":
            model.link({"flush": 1, "ch": int(fields[2]), "gen": int(fields[3])})
        elif fields[0] == "S":
            ch, lobe, gen, polarity, sec = (int(word) for word in fields[2:7])
            value = int(fields[8], 16)
            value -= (value & 0x800000) << 1
            model.link({"ch": ch, "lobe": lobe, "gen": gen, "polarity": polarity,
                        "sec_idx": sec, "index": int(fields[7], 16), "value": value})
        while model.queue:
            job = model.queue.popleft()
            stream = model.streams[job.stream]
            if job.dropped or job.epoch != stream.epoch:
                sys.exit(f"front_ref: the model dropped job {job}")
            if stream.undecoded and stream.undecoded[0] is job:
                stream.undecoded.popleft()
            jobs.append((job.stream, 64 * job.base + job.start, job.frame, job.inverted,
                         job.polarity, job.pattern_missed, job.index, job.gen))
    expected = []
    status = {}
    for line in (out / "expected.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "J":
            expected.append(tuple(int(word) for word in fields[1:7])
                            + (int(fields[7], 16), int(fields[8])))
        elif fields[0] == "W":
            status[int(fields[1])] = int(fields[2], 16)
    if jobs != expected:
        first = next((number for number, pair in enumerate(zip(jobs, expected))
                      if pair[0] != pair[1]), min(len(jobs), len(expected)))
        sys.exit(f"front_ref: the model gives {len(jobs)} jobs, the reference {len(expected)}, "
                 f"first difference at job {first}")
    for stream, word in status.items():
        if model.status(model.streams[stream]) != word:
            sys.exit(f"front_ref: the model's status of stream {stream} differs")
    print(f"front_ref: the decoder model gives the same {len(jobs)} jobs and status words")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--kind", choices=["none", "pattern", "continuous", "stalled", "burst", "reset", "hold"],
                        required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--updates", type=int, default=3000)
    parser.add_argument("--out", type=Path, default=Path("cases"))
    parser.add_argument("--model", action="store_true",
                        help="check the expected jobs against the decoder model")
    arguments = parser.parse_args()
    run(arguments.kind, arguments.seed, arguments.updates, arguments.out)
    if arguments.model:
        check_with_model(arguments.out)


if __name__ == "__main__":
    main()

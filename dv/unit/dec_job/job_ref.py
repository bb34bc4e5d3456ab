#!/usr/bin/env python3
"""Cases and expected results for the decoder job path testbench.

The expected job buffer and records follow the decoder section of the
interface specification (Sections, Continuous streams, Jobs, Records). The
engines are the testbench's behavioural stand-ins, so their bits, costs and
metrics are the simple functions below, shared with tb_dec_job.sv.
"""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.dec_stream import codeword_shares, record_beats  # noqa: E402

L1_CHANNELS = 4
E5_CHANNELS = 4
CHANNELS = L1_CHANNELS + E5_CHANNELS
STREAMS = CHANNELS + E5_CHANNELS
MEM_WORDS = 256
WORD_SYMBOLS = 64
FORMATS = 8
CODES = 8
DEPTH = 64
CONV_TAIL = 6

KIND_UNCODED, KIND_INTERLEAVER, KIND_CONTINUOUS = 0, 1, 2
ALIGN_NONE, ALIGN_PATTERN, ALIGN_SECONDARY = 0, 1, 2
CODE_CONV, CODE_LDPC, CODE_GF64 = 1, 2, 3
GF_BITS = 6


# engine stand-ins, also written in the testbench
def hard(value):
    return 1 if value < 0 else 0


def viterbi_model(buffer, base, steps, bits, start_metric0, zero, continuous):
    pairs = [hard(buffer[(base + 2 * i) % 2048]) ^ hard(buffer[(base + 2 * i + 1) % 2048])
             for i in range(steps)]
    out = pairs[:bits]
    counted = bits if continuous else steps
    cost = sum(pairs[:counted])
    if continuous and not zero:
        cost += start_metric0
    return out, cost


def ldpc_model(buffer, base, columns, rows):
    decisions = [hard(buffer[(base + j) % 2048]) for j in range(columns)]
    syndrome_zero = 1 if sum(decisions) % 2 == 0 else 0
    iterations = sum(decisions) % 31 + 1
    return decisions[:columns - rows], syndrome_zero, iterations


def gf_model(buffer, base, columns, rows):
    decisions = [hard(buffer[(base + i) % 2048]) for i in range(GF_BITS * columns)]
    ones = sum(decisions)
    return decisions[:GF_BITS * (columns - rows)], int(ones % 3 != 0), ones % 29 + 1


def saved_metric0(cost):
    return (cost * 3) & 0x7F


def section_length(section):
    if section["kind"] == KIND_UNCODED:
        return section["length"]
    return section["rows"] * section["columns"]


def code_symbols(code):
    if code["type"] == CODE_CONV:
        return 2 * (code["k"] + CONV_TAIL)
    if code["type"] == CODE_GF64:
        return GF_BITS * code["n"]
    return code["n"]


# words as the registers hold them
def format_words(fmt):
    words = [0] * 16
    words[0] = (fmt["align"] | fmt["continuous"] << 2 | fmt["frame_len"] << 4 |
                len(fmt["sections"]) << 24)
    words[2] = fmt.get("slip_cost", 0) << 16 | fmt.get("slip_windows", 0) << 28
    for index, section in enumerate(fmt["sections"]):
        words[4 + 4 * index] = (section["kind"] | section.get("by_columns", 0) << 2 |
                                section.get("two", 0) << 3 | section.get("mask_split", 0) << 4 |
                                section.get("code0", 0) << 5 | section.get("code1", 0) << 8 |
                                section.get("length", 0) << 12)
        words[5 + 4 * index] = section.get("rows", 0) | section.get("columns", 0) << 16
        split = section.get("split", 0)
        words[6 + 4 * index] = split & 0xFFFFFFFF
        words[7 + 4 * index] = split >> 32
    return words


def code_words(code):
    if code is None:
        return [0, 0, 0]
    if code["type"] == CODE_CONV:
        return [CODE_CONV | 0x79 << 2 | 0x5B << 9, code["k"], 0]
    return [code["type"], code["n"] | code["m"] << 16, 10 << 16]


# random settings
def random_code(rng, symbols, gf=False):
    if gf and symbols % GF_BITS == 0 and 2 <= symbols // GF_BITS <= 200 and rng.random() < 0.6:
        n = symbols // GF_BITS
        return {"type": CODE_GF64, "n": n, "m": rng.randint(max(1, n - 128), min(100, n - 1))}
    if symbols % 2 == 0 and 1 <= symbols // 2 - CONV_TAIL <= 506 and rng.random() < 0.5:
        return {"type": CODE_CONV, "k": symbols // 2 - CONV_TAIL}
    if 2 <= symbols <= 1200:
        low = max(1, symbols - 768)
        high = min(600, symbols - 1)
        if low <= high:
            return {"type": CODE_LDPC, "n": symbols, "m": rng.randint(low, high)}
    return None


def random_interleaver(rng, codes, slot0, slot1, room, gf=False):
    for _ in range(1000):
        rows = rng.randint(1, 64)
        columns = rng.randint(1, 64)
        if gf and rng.random() < 0.5:
            columns = GF_BITS * rng.randint(1, 10)
        if rows * columns > min(room, 2048) or rows * columns < 2:
            continue
        two = rng.random() < 0.7
        section = {"kind": KIND_INTERLEAVER, "rows": rows, "columns": columns,
                   "by_columns": rng.randint(0, 1), "two": int(two), "code0": slot0,
                   "code1": slot1 if two else 0}
        total = rows * columns
        if not two:
            shares = [total]
        elif rng.random() < 0.5:
            mask = rng.getrandbits(rows)
            ones = bin(mask).count("1")
            if ones in (0, rows):
                continue
            section["mask_split"] = 1
            section["split"] = mask
            shares = [(rows - ones) * columns, ones * columns]
        else:
            split = rng.randint(1, total - 1)
            section["split"] = split
            shares = [split, total - split]
        picked = [random_code(rng, share, gf) for share in shares]
        if any(code is None for code in picked):
            continue
        codes[slot0] = picked[0]
        if two:
            codes[slot1] = picked[1]
        return section
    raise RuntimeError("no interleaver shape found")


def random_settings(rng, gf=False):
    formats = []
    codes = [None] * CODES
    for index in range(6):
        sections = []
        count = rng.randint(1, 3)
        coded = rng.randint(0, count - 1) if index < 4 else -1
        room = 2048
        for position in range(count):
            if position == coded:
                section = random_interleaver(rng, codes, 2 * index, 2 * index + 1, room - 8, gf)
            else:
                section = {"kind": KIND_UNCODED, "length": rng.randint(1, min(768, room // 3))}
            room -= section_length(section)
            sections.append(section)
        used = sum(section_length(section) for section in sections)
        frame_len = min(2048, used + rng.randint(0, 12))
        formats.append({"align": ALIGN_PATTERN, "continuous": 0, "frame_len": frame_len,
                        "sections": sections})
    if not any(code is not None and code["type"] == CODE_CONV for code in codes):
        codes[CODES - 1] = {"type": CODE_CONV, "k": 20}
    conv_slot = next(slot for slot, code in enumerate(codes)
                     if code is not None and code["type"] == CODE_CONV)
    for align in (ALIGN_NONE, ALIGN_SECONDARY):
        width = rng.randint(8, 448)
        formats.append({"align": align, "continuous": 1, "frame_len": 2 * width,
                        "slip_cost": width // 2 + rng.randint(-4, 8),
                        "slip_windows": rng.randint(0, 3),
                        "sections": [{"kind": KIND_CONTINUOUS, "code0": conv_slot}]})
    return formats, codes


def l1c_settings():
    codes = [None] * CODES
    codes[0] = {"type": CODE_LDPC, "n": 1200, "m": 600}
    codes[1] = {"type": CODE_LDPC, "n": 548, "m": 274}
    codes[2] = {"type": CODE_CONV, "k": 20}
    sections = [{"kind": KIND_UNCODED, "length": 52},
                {"kind": KIND_INTERLEAVER, "rows": 38, "columns": 46, "by_columns": 0,
                 "two": 1, "code0": 0, "code1": 1, "split": 1200}]
    formats = [{"align": ALIGN_PATTERN, "continuous": 0, "frame_len": 1800,
                "sections": sections}]
    formats += [{"align": ALIGN_NONE, "continuous": 0, "frame_len": 1,
                 "sections": [{"kind": KIND_UNCODED, "length": 1}]}] * (FORMATS - 1)
    return formats, codes


def limit_settings(rng):
    """Frames of exactly 2,048 symbols, the longest parts and the widest window."""
    codes = [None] * CODES
    mask = sum(1 << row for row in rng.sample(range(32), 18))
    codes[0] = {"type": CODE_LDPC, "n": 14 * 64, "m": 200}
    codes[1] = {"type": CODE_LDPC, "n": 18 * 64, "m": 384}
    codes[2] = {"type": CODE_CONV, "k": 506}
    codes[3] = {"type": CODE_CONV, "k": 506}
    codes[4] = {"type": CODE_LDPC, "n": 1200, "m": 432}
    codes[5] = {"type": CODE_CONV, "k": 1}
    formats = [
        {"align": ALIGN_PATTERN, "continuous": 0, "frame_len": 2048,
         "sections": [{"kind": KIND_INTERLEAVER, "rows": 32, "columns": 64, "by_columns": 1,
                       "two": 1, "mask_split": 1, "split": mask, "code0": 0, "code1": 1}]},
        {"align": ALIGN_PATTERN, "continuous": 0, "frame_len": 2048,
         "sections": [{"kind": KIND_UNCODED, "length": 768},
                      {"kind": KIND_UNCODED, "length": 768},
                      {"kind": KIND_UNCODED, "length": 512}]},
        {"align": ALIGN_PATTERN, "continuous": 0, "frame_len": 2048,
         "sections": [{"kind": KIND_INTERLEAVER, "rows": 64, "columns": 32, "by_columns": 0,
                       "two": 1, "split": 1024, "code0": 2, "code1": 3}]},
        {"align": ALIGN_PATTERN, "continuous": 0, "frame_len": 2048,
         "sections": [{"kind": KIND_UNCODED, "length": 1},
                      {"kind": KIND_INTERLEAVER, "rows": 1, "columns": 1200, "by_columns": 0,
                       "code0": 4},
                      {"kind": KIND_INTERLEAVER, "rows": 14, "columns": 1, "by_columns": 1,
                       "code0": 5}]},
        {"align": ALIGN_NONE, "continuous": 1, "frame_len": 896, "slip_cost": 236,
         "slip_windows": 1, "sections": [{"kind": KIND_CONTINUOUS, "code0": 2}]},
        {"align": ALIGN_NONE, "continuous": 1, "frame_len": 2, "slip_cost": 0,
         "slip_windows": 15, "sections": [{"kind": KIND_CONTINUOUS, "code0": 2}]},
    ]
    formats += [formats[1]] * (FORMATS - len(formats))
    return formats, codes


# the copy and the parts of one job
def copy_symbols(fmt, memory, job):
    region_symbols = job["size"] * WORD_SYMBOLS
    region_first = job["base"] * WORD_SYMBOLS
    offset = job["start"] - region_first

    def frame_symbol(index):
        address = region_first + (offset + index) % region_symbols
        value = memory[address]
        return -value if job["inverted"] else value

    buffer = []
    bases = []
    if fmt["continuous"]:
        count = fmt["frame_len"] + 2 * DEPTH + 1
        bases.append(0)
        buffer = [frame_symbol(index) for index in range(count)]
        return buffer, bases
    section_first = 0
    for section in fmt["sections"]:
        if section["kind"] == KIND_UNCODED:
            bases.append(len(buffer))
            buffer += [frame_symbol(section_first + index) for index in range(section["length"])]
        else:
            shape = {name: section.get(name, 0) for name in ("rows", "columns", "by_columns",
                                                             "two", "mask_split", "split")}
            for share in codeword_shares(shape):
                bases.append(len(buffer))
                buffer += [frame_symbol(section_first + a) for a in share]
        section_first += section_length(section)
    return buffer, bases


def pack_record(job, fmt_index, seq, flags, part, kind, fields, bits):
    return record_beats(job["ch"], job["gen"], seq, flags, job["last_index"], part, kind,
                        job["frame"], bits, format_index=fmt_index, **fields)


def job_records(fmt_index, fmt, codes, job, buffer, bases, seq, window_state):
    records = []
    common = job["lobe"] | job["inverted"] << 2 | job["polarity"] << 3 | job["pattern_missed"] << 4
    if fmt["continuous"]:
        state = window_state.setdefault(job["stream"], {"phase": 0, "poor": 0, "slip": 0,
                                                        "metric0": 0, "saved": False})
        if job["fresh"]:
            state.update(phase=0, poor=0, slip=0, saved=False)
        zero = state["slip"] or not state["saved"]
        width = fmt["frame_len"] // 2
        bits, cost = viterbi_model(buffer, bases[0] + state["phase"], width + DEPTH, width,
                                   state["metric0"], zero, True)
        flags = common | 1 << 1 | state["phase"] << 5 | state["slip"] << 6 | 1 << 7
        records.append(pack_record(job, fmt_index, seq[job["ch"]], flags, 0, 1,
                                   {"cost": cost}, bits))
        seq[job["ch"]] = (seq[job["ch"]] + 1) & 0xFFFF
        poor = cost > fmt["slip_cost"]
        count = min(state["poor"] + 1, 15) if poor else 0
        slip = (fmt["align"] == ALIGN_NONE and poor and fmt["slip_windows"] != 0 and
                count >= fmt["slip_windows"])
        if slip:
            state.update(phase=state["phase"] ^ 1, poor=0, slip=1)
        else:
            state.update(poor=count, slip=0, metric0=saved_metric0(cost), saved=True)
        return records, int(slip)
    parts = []
    for section_index, section in enumerate(fmt["sections"]):
        if section["kind"] == KIND_UNCODED:
            parts.append((section_index, 0, None))
        else:
            parts.append((section_index, 0, codes[section["code0"]]))
            if section.get("two"):
                parts.append((section_index, 1, codes[section["code1"]]))
    for part, (section_index, codeword, code) in enumerate(parts):
        base = bases[part]
        section = fmt["sections"][section_index]
        flags = common | int(part == len(parts) - 1) << 1
        fields = {"codeword": codeword, "section": section_index}
        if code is None:
            kind = 0
            bits = [hard(buffer[base + index]) for index in range(section["length"])]
        elif code["type"] == CODE_CONV:
            kind = 1
            bits, fields["cost"] = viterbi_model(buffer, base, code["k"] + CONV_TAIL, code["k"],
                                                 0, True, False)
        elif code["type"] == CODE_GF64:
            kind = 3
            bits, fields["syndrome_zero"], fields["iterations"] = gf_model(
                buffer, base, code["n"], code["m"])
        else:
            kind = 2
            bits, fields["syndrome_zero"], fields["iterations"] = ldpc_model(
                buffer, base, code["n"], code["m"])
        records.append(pack_record(job, fmt_index, seq[job["ch"]], flags, part, kind, fields,
                                   bits))
        seq[job["ch"]] = (seq[job["ch"]] + 1) & 0xFFFF
    return records, 0


def stream_channel(stream):
    if stream < CHANNELS:
        return stream, 0
    return stream - CHANNELS + L1_CHANNELS, 1


def random_jobs(rng, formats, count, resets):
    stream_format = [rng.randrange(FORMATS) for _ in range(STREAMS)]
    regions = []
    for stream in range(STREAMS):
        fmt = formats[stream_format[stream]]
        words = -(-(fmt["frame_len"] + 192) // WORD_SYMBOLS) + rng.randint(0, 8)
        words = min(words, MEM_WORDS)
        regions.append((rng.randint(0, MEM_WORDS - words), words))
    # a continuous stream may be met just ahead of its frame number's wrap
    frame_number = [rng.choice([0, 0, 0xFFFE, 0xFFFF]) if formats[stream_format[stream]]
                    ["continuous"] else 0 for stream in range(STREAMS)]
    window_first = [None] * STREAMS
    fresh = [1] * STREAMS
    jobs = []
    reset_jobs = set(rng.sample(range(2, count), resets)) if resets else set()
    for index in range(count):
        reset = int(index in reset_jobs)
        if reset:
            frame_number = [0] * STREAMS
            window_first = [None] * STREAMS
            fresh = [1] * STREAMS
            jobs[-1]["abort"] = 0
        stream = rng.randrange(STREAMS)
        fmt = formats[stream_format[stream]]
        base, size = regions[stream]
        region_symbols = size * WORD_SYMBOLS
        if rng.random() < 0.05 and frame_number[stream] != 0:
            frame_number[stream] = 0
            fresh[stream] = 1
        if fmt["continuous"]:
            if frame_number[stream] == 0 or window_first[stream] is None:
                window_first[stream] = rng.randrange(region_symbols)
            offset = (window_first[stream] + fmt["frame_len"] * frame_number[stream]) % \
                region_symbols
        else:
            offset = rng.randrange(region_symbols)
        ch, lobe = stream_channel(stream)
        copy_length = fmt["frame_len"] + 2 * DEPTH + 1 if fmt["continuous"] else \
            sum(section_length(section) for section in fmt["sections"])
        abort = 0
        if copy_length >= 64 and rng.random() < 0.08:
            abort = rng.randint(1, 24)
        jobs.append({"stream": stream, "ch": ch, "lobe": lobe, "gen": rng.randrange(4),
                     "format": stream_format[stream], "base": base, "size": size,
                     "start": base * WORD_SYMBOLS + offset,
                     "frame": frame_number[stream], "last_index": rng.getrandbits(42),
                     "inverted": 0 if fmt["continuous"] else rng.randint(0, 1),
                     "polarity": rng.randint(0, 1),
                     "pattern_missed": 0 if fmt["continuous"] else rng.randint(0, 1),
                     "abort": abort, "reset": reset, "fresh": fresh[stream]})
        # an abandoned copy leaves the stream's next job the first since its flush
        if not abort:
            fresh[stream] = 0
        frame_number[stream] = (frame_number[stream] + 1) & 0xFFFF
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=["random", "l1c", "limits"], default="random")
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--resets", type=int, default=0, help="core resets between jobs")
    parser.add_argument("--gf", action="store_true", help="GF(64) codes among the random ones")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    if args.mode == "l1c":
        formats, codes = l1c_settings()
    elif args.mode == "limits":
        formats, codes = limit_settings(rng)
    else:
        formats, codes = random_settings(rng, args.gf)
    memory = [rng.choice([v for v in range(-7, 8) if v != 0])
              for _ in range(MEM_WORDS * WORD_SYMBOLS)]
    if args.mode == "l1c":
        jobs = [{"stream": 1, "ch": 1, "lobe": 0, "gen": 2, "format": 0, "base": 10,
                 "size": 40, "start": 10 * 64 + 1000, "frame": 7, "last_index": 123456789,
                 "inverted": 1, "polarity": 1, "pattern_missed": 0, "abort": 0, "reset": 0,
                 "fresh": 1}]
    else:
        jobs = random_jobs(rng, formats, args.count, args.resets)

    seq = [0] * CHANNELS
    window_state = {}
    buffers = []
    records = []
    slips = 0
    for number, job in enumerate(jobs):
        if job["reset"]:
            seq = [0] * CHANNELS
            window_state = {}
        fmt = formats[job["format"]]
        buffer, bases = copy_symbols(fmt, memory, job)
        if job["abort"]:
            buffers.append(None)
            continue
        buffers.append(buffer)
        job_recs, slipped = job_records(job["format"], fmt, codes, job, buffer, bases, seq,
                                  window_state)
        records += [(number, beats) for beats in job_recs]
        slips += slipped

    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "settings.txt", "w") as handle:
        for fmt in formats:
            handle.write(" ".join(f"{word:08x}" for word in format_words(fmt)) + "\n")
        for code in codes:
            handle.write(" ".join(f"{word:08x}" for word in code_words(code)) + "\n")
    with open(out / "memory.hex", "w") as handle:
        for word in range(MEM_WORDS):
            value = 0
            for lane in range(WORD_SYMBOLS):
                value |= (memory[word * WORD_SYMBOLS + lane] & 0xF) << (4 * lane)
            handle.write(f"{value:064x}\n")
    with open(out / "jobs.txt", "w") as handle:
        handle.write(f"{len(jobs)}\n")
        for job, buffer in zip(jobs, buffers):
            fields = [job[name] for name in ("stream", "ch", "lobe", "gen", "format", "base",
                                             "size", "start", "frame", "inverted", "polarity",
                                             "pattern_missed", "abort", "reset", "fresh")]
            handle.write(" ".join(str(value) for value in fields) + f" {job['last_index']:x}")
            symbols = buffer or []
            handle.write(f" {len(symbols)} " + "".join(f"{value & 0xF:x}" for value in symbols)
                         + ("\n" if symbols else "-\n"))
    with open(out / "records.txt", "w") as handle:
        fails = sum(1 for _, beats in records if (beats[0] >> 110) & 3 in (2, 3) and
                    not (beats[1] >> 32) & 1)
        handle.write(f"{len(records)} {fails} {slips}\n")
        for number, beats in records:
            handle.write(f"{number} {len(beats)} " + " ".join(f"{beat:032x}" for beat in beats) + "\n")


if __name__ == "__main__":
    main()

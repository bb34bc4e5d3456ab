import unittest

import numpy as np

from dv.model import dec
from dv.model import gf64
from dv.model import dec_signals as signals
from dv.model import dec_stream as model

STEP = 4092
MATRICES = None


def l1c_matrices():
    global MATRICES
    if MATRICES is None:
        rng = np.random.default_rng(1800)
        MATRICES = (dec.ldpc_make_code(1200, 600, rng), dec.ldpc_make_code(548, 274, rng))
    return MATRICES


def frames_of(layout, count, rng, lead=0):
    symbols = [int(bit) for bit in rng.integers(0, 2, lead)]
    parts = []
    for _ in range(count):
        frame, data = layout.random_frame(rng)
        symbols += frame
        parts.append(data)
    return symbols, parts


def run(decoder, items):
    for item in items:
        decoder.link(item)
    return [model.parse_record(beats) for beats in decoder.records]


def new_decoder(layout, stream=0, format_index=0, base=0, size=8, **options):
    decoder = model.DecoderModel(**options)
    layout.load(decoder, format_index)
    ch, _ = decoder.channel_of(stream)
    decoder.set_four_quad(ch, 1)
    if not signals.enable_stream(decoder, stream, format_index, base, size):
        raise RuntimeError("stream commit refused")
    return decoder


class Registers(unittest.TestCase):
    def test_info(self):
        self.assertEqual(model.DecoderModel().reg_read(0), (12 | 256 << 8 | 16 << 20, True))
        full = model.DecoderModel(48, 32, 2048, 128)
        self.assertEqual(full.reg_read(0), (112 | 2048 << 8 | 128 << 20, True))
        self.assertEqual(model.DecoderModel(jobs=256).reg_read(0)[0] >> 20, 0)

    def test_map_and_reserved_bits(self):
        decoder = model.DecoderModel()
        for word in (0x008, 0x03F, 0x0C3, 0x0DF, 0x103, 0x100 + 4 * 12, 0x400, 0x7FFF, 0xA000):
            self.assertFalse(decoder.reg_read(word)[1], hex(word))
            self.assertFalse(decoder.reg_write(word, 1), hex(word))
        self.assertTrue(decoder.reg_write(0x003, 5))
        self.assertEqual(decoder.reg_read(0x003), (0, True))
        self.assertTrue(decoder.reg_write(0x043, 0xFFFFFFFF))
        self.assertEqual(decoder.reg_read(0x043), (0, True))
        expected = {0x040: 0xF31FFFF7, 0x041: 0xFFFFFF, 0x042: 0xFFFF07FF, 0x044: 0xFFF7FF,
                    0x045: 0x0FFF0FFF, 0x046: 0xFFFFFFFF, 0x0C0: 0x3FFFF, 0x0C1: 0x03FF07FF,
                    0x0C2: 0x1F1FFF, 0x8000: 0x3FFFF, 0x9FFF: 0x3FFFF}
        for word, mask in expected.items():
            self.assertTrue(decoder.reg_write(word, 0xFFFFFFFF))
            self.assertEqual(decoder.reg_read(word), (mask, True), hex(word))
        self.assertTrue(decoder.reg_write(0x102, 0xFFFF))
        self.assertEqual(decoder.reg_read(0x102), (0, True))

    def test_layouts_match_package(self):
        package = model.dec_package()
        fmt = model.format_words(align=2, continuous=1, frame_len=0xABC, pattern_len=21,
                                 sections=[{"kind": 1, "by_columns": 1, "two": 1, "mask_split": 1,
                                            "code0": 5, "code1": 6, "length": 0x9A5, "rows": 0x123,
                                            "columns": 0x456, "split": 0x1234567890ABCDEF}],
                                 miss_limit=9, pattern=0x5A5A5A, sec_start=0x3FE, slip_cost=0xFED,
                                 slip_windows=7)
        ctrl = package.unpack("dec_format_ctrl_t", fmt[0])
        self.assertEqual((ctrl["align"], ctrl["continuous"], ctrl["frame_len"],
                          ctrl["pattern_len"], ctrl["sections"], ctrl["miss_limit"]),
                         (2, 1, 0xABC, 21, 1, 9))
        align = package.unpack("dec_format_align_t", fmt[2])
        self.assertEqual((align["sec_start"], align["slip_cost"], align["slip_windows"]),
                         (0x3FE, 0xFED, 7))
        section = package.unpack("dec_section_ctrl_t", fmt[4])
        self.assertEqual((section["kind"], section["by_columns"], section["two"],
                          section["mask_split"], section["code0"], section["code1"],
                          section["length"]), (1, 1, 1, 1, 5, 6, 0x9A5))
        dims = package.unpack("dec_section_dims_t", fmt[5])
        self.assertEqual((dims["rows"], dims["columns"]), (0x123, 0x456))

        code = model.code_words(3, 0x55, 0x2A, 1, 0, 0x4FF, 0x2AA, 0x1ABC, 0x15)
        ctrl = package.unpack("dec_code_ctrl_t", code[0])
        self.assertEqual((ctrl["code_type"], ctrl["g0"], ctrl["g1"], ctrl["inv0"], ctrl["inv1"]),
                         (3, 0x55, 0x2A, 1, 0))
        size = package.unpack("dec_code_size_t", code[1])
        self.assertEqual((size["columns"], size["rows"]), (0x4FF, 0x2AA))
        listing = package.unpack("dec_code_list_t", code[2])
        self.assertEqual((listing["base"], listing["iter_limit"]), (0x1ABC, 0x15))
        region = package.unpack("dec_region_t", 0x7A5 | 0xBCD << 16)
        self.assertEqual((region["base"], region["size"]), (0x7A5, 0xBCD))

        beats = model.record_beats(0x55, 2, 0x1234, 0xA5, 0x3_1234_5678, 9, 2, 0xBEEF, [1] * 700,
                                   codeword=1, format_index=6, section=2, syndrome_zero=1,
                                   iterations=27, cost=70000)
        time = package.unpack("dec_rec_time_t", beats[0] >> 64)
        self.assertEqual((time["frame"], time["kind"], time["part"], time["last_index"]),
                         (0xBEEF, 2, 9, 0x3_1234_5678))
        part = package.unpack("dec_rec_part_t", beats[1] & (1 << 64) - 1)
        self.assertEqual((part["cost"], part["iterations"], part["syndrome_zero"],
                          part["section"], part["format"], part["codeword"], part["bits"]),
                         (0xFFFF, 27, 1, 2, 6, 1, 700))
        fields = model.parse_record(beats)
        self.assertEqual((fields["rec_type"], fields["ch"], fields["gen"], fields["length"],
                          fields["seq"], fields["flags"], fields["reserved"]),
                         (5, 0x55, 2, 8, 0x1234, 0xA5, 0))
        self.assertEqual(beats[-1], (1 << 700 - 5 * 128) - 1)


class Commits(unittest.TestCase):
    def setUp(self):
        self.layout = signals.inav_like(np.random.default_rng(3))
        self.decoder = model.DecoderModel()
        self.layout.load(self.decoder, 0)

    def refused(self, stream, cfg, region, code):
        word = model.STREAM_BASE + 4 * stream
        before = (self.decoder.reg_read(word)[0], self.decoder.reg_read(word + 1)[0])
        pulses = self.decoder.irq_cfg_error
        self.assertTrue(self.decoder.reg_write(word + 1, region))
        self.assertTrue(self.decoder.reg_write(word, cfg))
        if code:
            self.assertEqual(self.decoder.reg_read(1), (code | stream << 8, True))
            self.assertEqual(self.decoder.irq_cfg_error, pulses + 1)
            self.assertEqual(self.decoder.reg_read(word)[0], before[0])
        else:
            self.assertEqual(self.decoder.reg_read(word)[0], cfg)
            self.assertEqual(self.decoder.irq_cfg_error, pulses)
        self.decoder.reg_write(word, 0)

    def test_region(self):
        # frame 250 needs 64 * size >= 442
        self.refused(3, 1, 0 | 0 << 16, model.DEC_ERR_REGION)
        self.refused(3, 1, 250 | 7 << 16, model.DEC_ERR_REGION)
        self.refused(3, 1, 10 | 6 << 16, model.DEC_ERR_REGION)
        self.refused(3, 1, 249 | 7 << 16, model.DEC_OK)
        self.refused(11, 1, 0 | 0 << 16, model.DEC_ERR_REGION)

    def test_disabled_writes_apply(self):
        self.refused(2, 0, 0, model.DEC_OK)
        self.assertEqual(self.decoder.reg_read(model.STREAM_BASE + 4 * 2 + 1), (0, True))

    def test_format(self):
        cases = [
            {"frame_len": 0},
            {"sections": []},
            {"pattern_len": 0},
            {"pattern_len": 25},
            {"frame_len": 9},
            {"align": 3},
            {"frame_len": 249},
            {"sections": [{"kind": 0, "length": 769}]},
            {"sections": [{"kind": 2, "code0": 0}]},
            {"sections": [{"kind": 1, "rows": 64, "columns": 33, "code0": 0}]},
            {"sections": [{"kind": 1, "rows": 65, "columns": 2, "two": 1, "mask_split": 1,
                           "code0": 0, "code1": 0}]},
            {"sections": [{"kind": 1, "rows": 8, "columns": 30, "code0": 7}]},
            {"sections": [{"kind": 1, "rows": 8, "columns": 30, "two": 1, "code0": 0,
                           "code1": 6}]},
            {"continuous": 1},
        ]
        self.decoder.reg_write(model.CODE_BASE + 4 * 6, model.CODE_GF64)
        for number, change in enumerate(cases):
            fmt = dict(self.layout.fmt, **change)
            for offset, value in enumerate(model.format_words(**fmt)):
                self.decoder.reg_write(model.FORMAT_BASE + 16 + offset, value)
            self.refused(4, 1 | 1 << 1, 0 | 40 << 16, model.DEC_ERR_FORMAT)

    def test_codes(self):
        fmt = dict(self.layout.fmt)
        fmt["sections"] = [{"kind": 1, "rows": 8, "columns": 30, "code0": 5}]
        for offset, value in enumerate(model.format_words(**fmt)):
            self.decoder.reg_write(model.FORMAT_BASE + 32 + offset, value)
        cases = [(model.CODE_CONV, 0, 0, 0, model.DEC_ERR_FORMAT),
                 (model.CODE_CONV, 506, 0, 0, model.DEC_OK),
                 (model.CODE_CONV, 507, 0, 0, model.DEC_ERR_FORMAT),
                 (model.CODE_LDPC, 1200, 600, 20, model.DEC_OK),
                 (model.CODE_LDPC, 1201, 600, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_LDPC, 600, 600, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_LDPC, 1000, 200, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_LDPC, 968, 200, 20, model.DEC_OK),
                 (model.CODE_LDPC, 100, 50, 0, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 100, 50, 20, model.DEC_OK),
                 (model.CODE_GF64, 200, 100, 31, model.DEC_OK),
                 (model.CODE_GF64, 148, 20, 1, model.DEC_OK),
                 (model.CODE_GF64, 201, 100, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 200, 101, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 100, 100, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 149, 20, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 100, 0, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 0, 0, 20, model.DEC_ERR_FORMAT),
                 (model.CODE_GF64, 100, 50, 0, model.DEC_ERR_FORMAT),
                 (model.CODE_NONE, 100, 50, 20, model.DEC_ERR_FORMAT)]
        for code_type, columns, rows, limit, expected in cases:
            words = model.code_words(code_type, dec.G0_171, dec.G1_133, 0, 0, columns, rows, 0,
                                     limit)
            for offset, value in enumerate(words):
                self.decoder.reg_write(model.CODE_BASE + 4 * 5 + offset, value)
            self.refused(1, 1 | 2 << 1, 0 | 40 << 16, expected)

    def test_polarity(self):
        layout = signals.cnav_like(width=100, align=model.ALIGN_SECONDARY)
        layout.load(self.decoder, 3)
        self.refused(9, 1 | 3 << 1, 0 | 8 << 16, model.DEC_ERR_POLARITY)
        self.decoder.set_four_quad(5, 1)
        self.refused(9, 1 | 3 << 1, 0 | 8 << 16, model.DEC_OK)
        layout = signals.cnav_like(width=449)
        layout.load(self.decoder, 3)
        self.refused(9, 1 | 3 << 1, 0 | 30 << 16, model.DEC_ERR_FORMAT)

    def test_refused_write_keeps_stream(self):
        rng = np.random.default_rng(4)
        decoder = new_decoder(self.layout)
        symbols, parts = frames_of(self.layout, 3, rng, lead=5)
        items = signals.link_items(0, signals.link_values(symbols, None, rng))
        run(decoder, items[:400])
        decoder.reg_write(model.STREAM_BASE + 1, 0)
        self.assertEqual(decoder.reg_read(1), (model.DEC_ERR_REGION, True))
        records = run(decoder, items[400:])
        self.assertEqual([record["frame"] for record in records], [0, 0, 1, 1, 2, 2])
        decoder.reg_write(model.STREAM_BASE + 1, 0 | 8 << 16)
        self.assertEqual(decoder.reg_read(model.STREAM_BASE + 2)[0] >> 16, 0)


class Frames(unittest.TestCase):
    def check_parts(self, records, parts, first_symbol, frame_len, lead):
        for record in records:
            t = (record["last_index"] - first_symbol) // STEP
            number = (t - lead - frame_len + 1) // frame_len
            self.assertEqual((t - lead + 1) % frame_len, 0)
            self.assertEqual(record["data"], parts[number][record["part"]])

    def test_inav_frames(self):
        rng = np.random.default_rng(10)
        layout = signals.inav_like(rng)
        decoder = new_decoder(layout, stream=5, format_index=4, base=100, size=7)
        symbols, parts = frames_of(layout, 6, rng, lead=77)
        symbols += layout.random_frame(rng)[0][:10]
        items = signals.link_items(5, signals.link_values(symbols, None, rng), gen=2)
        records = run(decoder, items)
        self.assertEqual(len(records), 12)
        self.check_parts(records, parts, 0, 250, 77)
        for number, record in enumerate(records):
            self.assertEqual((record["rec_type"], record["ch"], record["gen"], record["seq"]),
                             (5, 5, 2, number))
            self.assertEqual((record["frame"], record["part"], record["section"]),
                             (number // 2, number % 2, number % 2))
            self.assertEqual(record["kind"], number % 2)
            self.assertEqual(record["last"], number % 2)
            self.assertEqual((record["format"], record["length"], record["reserved"]), (4, 8, 0))
            self.assertEqual(record["bits"], 114 if number % 2 else 10)
        self.assertEqual(decoder.reg_read(0x002), (6, True))
        self.assertEqual(decoder.reg_read(0x102 + 20), (1 | 6 << 16, True))

    def test_inverted_stream(self):
        rng = np.random.default_rng(11)
        layout = signals.inav_like(rng)
        symbols, parts = frames_of(layout, 3, rng, lead=20)
        symbols += layout.random_frame(rng)[0][:10]
        inverted = [1 - bit for bit in symbols]
        decoder = new_decoder(layout)
        records = run(decoder, signals.link_items(0, signals.link_values(inverted, None, rng)))
        self.assertEqual(len(records), 6)
        self.assertTrue(all(record["inverted"] for record in records))
        self.check_parts(records, parts, 0, 250, 20)
        self.assertEqual(decoder.reg_read(0x102)[0] & 7, 3)

        decoder = new_decoder(layout)
        records = run(decoder, signals.link_items(0, signals.link_values(inverted, None, rng),
                                                  polarity=1))
        self.assertEqual(records, [])

    def test_missed_and_lost_patterns(self):
        rng = np.random.default_rng(12)
        layout = signals.inav_like(rng, miss_limit=2)
        symbols, parts = frames_of(layout, 7, rng, lead=3)
        symbols += layout.random_frame(rng)[0][:10]
        for frame in (2, 4, 5):
            symbols[3 + 250 * frame + 4] ^= 1
        decoder = new_decoder(layout)
        records = run(decoder, signals.link_items(0, signals.link_values(symbols, None, rng)))
        numbers = [(record["frame"], record["part"], record["pattern_missed"])
                   for record in records if record["part"] == 1]
        # frame 5 (the second miss in a row) is abandoned; searching finds frame 6 again
        self.assertEqual(numbers, [(0, 1, 0), (1, 1, 0), (2, 1, 1), (3, 1, 0), (4, 1, 1),
                                   (5, 1, 0)])
        self.assertEqual(decoder.reg_read(0x005), (1, True))
        last = [record for record in records if record["frame"] == 5]
        self.assertEqual(last[1]["data"], parts[6][1])

    def test_pattern_fills_frame(self):
        # with pattern_len equal to frame_len the confirming symbol also ends the next frame
        pattern = signals.random_pattern(12, np.random.default_rng(22))
        layout = signals.Layout("bare", {"align": model.ALIGN_PATTERN, "frame_len": 12,
                                         "pattern_len": 12, "pattern": pattern,
                                         "sections": [{"kind": 0, "length": 12}]})
        decoder = new_decoder(layout)
        bits = [pattern >> j & 1 for j in range(12)]
        rng = np.random.default_rng(23)
        items = signals.link_items(0, signals.link_values([0, 1, 1] + bits * 4, None, rng))
        self.assertEqual(run(decoder, items[:3 + 12]), [])
        self.assertEqual(decoder.reg_read(0x102)[0] & 7, 4)
        records = run(decoder, items)
        self.assertEqual([(record["frame"], record["last_index"] // STEP) for record in records],
                         [(0, 14), (1, 26), (2, 38), (3, 50)])
        self.assertTrue(all(record["data"] == bits for record in records))

    def test_fnav_noisy(self):
        rng = np.random.default_rng(13)
        layout = signals.fnav_like(rng)
        symbols, parts = frames_of(layout, 4, rng, lead=300)
        symbols += layout.random_frame(rng)[0][:12]
        decoder = new_decoder(layout, size=12)
        values = signals.link_values(symbols, 6.0, rng)
        records = run(decoder, signals.link_items(0, values))
        coded = [record for record in records if record["kind"] == model.KIND_CONV]
        self.assertEqual(len(coded), 4)
        for record in coded:
            t = record["last_index"] // STEP
            self.assertEqual(record["data"], parts[(t - 300 - 499) // 500][1])

    def test_l1c_secondary(self):
        rng = np.random.default_rng(14)
        layout = signals.l1c_like(rng, sec_start=0, matrices=l1c_matrices())
        symbols, parts = frames_of(layout, 2, rng, lead=150)
        decoder = new_decoder(layout, stream=9, format_index=7, base=200, size=40)
        items = signals.link_items(5, signals.link_values(symbols, 2.0, rng), lobe=1,
                                   sec_first=1800 - 150, sec_period=1800, polarity=1)
        records = run(decoder, items)
        self.assertEqual([(record["kind"], record["bits"], record["codeword"])
                          for record in records], [(0, 52, 0), (2, 600, 0), (2, 274, 1)] * 2)
        for record in records:
            self.assertEqual((record["ch"], record["lobe"], record["polarity"]), (5, 1, 1))
            if record["kind"] == model.KIND_LDPC:
                self.assertEqual(record["syndrome_zero"], 1)
                self.assertEqual(record["data"], parts[record["frame"]][record["part"]])
        self.assertEqual(records[-1]["last_index"], (150 + 3599) * STEP)

    def test_ldpc_fails_counted(self):
        rng = np.random.default_rng(15)
        layout = signals.l1c_like(rng, iter_limit=2, matrices=l1c_matrices())
        symbols, _ = frames_of(layout, 1, rng)
        decoder = new_decoder(layout, size=40)
        records = run(decoder, signals.link_items(0, signals.link_values(symbols, -4.0, rng)))
        failed = [record for record in records if record["kind"] == model.KIND_LDPC
                  and not record["syndrome_zero"]]
        self.assertTrue(failed)
        self.assertTrue(all(record["iterations"] == 2 for record in failed))
        self.assertEqual(decoder.reg_read(0x006), (len(failed), True))

    def test_gf64_frames(self):
        rng = np.random.default_rng(21)
        layout = signals.gf64_like(rng)
        symbols, parts = frames_of(layout, 2, rng)
        decoder = new_decoder(layout, stream=2, format_index=3, base=16, size=24)
        records = run(decoder, signals.link_items(2, signals.link_values(symbols, 4.0, rng)))
        self.assertEqual([(record["kind"], record["bits"], record["codeword"], record["section"])
                          for record in records],
                         [(0, 16, 0, 0), (3, 264, 0, 1), (3, 288, 1, 1)] * 2)
        for record in records:
            self.assertEqual(record["data"], parts[record["frame"]][record["part"]])
            self.assertEqual(record["reserved"], 0)
            if record["kind"] == model.KIND_GF64:
                self.assertEqual(record["syndrome_zero"], 1)
                self.assertTrue(1 <= record["iterations"] <= 20)
        self.assertEqual(decoder.reg_read(0x006), (0, True))

    def test_gf64_inverted_pattern_frames(self):
        rng = np.random.default_rng(22)
        layout = signals.gf64_long(rng)
        symbols, parts = frames_of(layout, 2, rng, lead=30)
        symbols += layout.random_frame(rng)[0][:12]
        inverted = [1 - symbol for symbol in symbols]
        decoder = new_decoder(layout, stream=4, format_index=6, base=100, size=22)
        items = signals.link_items(4, signals.link_values(inverted, 3.0, rng))
        records = run(decoder, items)
        self.assertEqual([(record["kind"], record["bits"], record["inverted"])
                          for record in records], [(0, 12, 1), (3, 600, 1)] * 2)
        for record in records:
            self.assertEqual(record["data"], parts[record["frame"]][record["part"]])
        self.assertTrue(all(record["syndrome_zero"] for record in records[1::2]))

    def test_gf64_fails_counted(self):
        rng = np.random.default_rng(23)
        layout = signals.gf64_like(rng, iter_limit=3)
        symbols, parts = frames_of(layout, 2, rng)
        decoder = new_decoder(layout, size=24)
        records = run(decoder, signals.link_items(0, signals.link_values(symbols, -3.0, rng)))
        coded = [record for record in records if record["kind"] == model.KIND_GF64]
        failed = [record for record in coded if not record["syndrome_zero"]]
        self.assertTrue(failed)
        self.assertTrue(all(record["iterations"] == 3 for record in failed))
        self.assertTrue(all(len(record["data"]) == record["bits"] for record in coded))
        self.assertEqual(decoder.reg_read(0x006), (len(failed), True))

    def test_gf64_matches_engine(self):
        rng = np.random.default_rng(24)
        layout = signals.gf64_like(rng, iter_limit=6)
        symbols, _ = frames_of(layout, 1, rng)
        values = signals.link_values(symbols, -0.8, rng)
        decoder = new_decoder(layout, size=24)
        records = run(decoder, signals.link_items(0, values))
        soft = dec.scale_symbols([value & dec.MASK24 for value in values])
        section = layout.fmt["sections"][1]
        fields = model.format_fields(model.format_words(**layout.fmt))["section"][1]
        shares = model.codeword_shares(fields)
        for codeword, slot in enumerate((section["code0"], section["code1"])):
            matrix = layout.matrices[slot]
            share = [soft[16 + offset] for offset in shares[codeword]]
            decisions, zero, iterations = gf64.decode_fixed(matrix, share, 6)
            record = records[1 + codeword]
            self.assertEqual((record["data"], record["syndrome_zero"], record["iterations"]),
                             (gf64.info_bits(matrix, decisions), int(zero), iterations))

    def test_two_lobes_share_sequence(self):
        rng = np.random.default_rng(16)
        layout = signals.inav_like(rng)
        decoder = new_decoder(layout, stream=6)
        decoder.reg_write(model.STREAM_BASE + 4 * 10 + 1, 8 | 8 << 16)
        decoder.reg_write(model.STREAM_BASE + 4 * 10, 1)
        first, parts_first = frames_of(layout, 2, rng, lead=1)
        second, parts_second = frames_of(layout, 2, rng, lead=1)
        pattern = layout.random_frame(rng)[0][:10]
        lobe0 = signals.link_items(6, signals.link_values(first + pattern, None, rng))
        lobe1 = signals.link_items(6, signals.link_values(second + pattern, None, rng), lobe=1)
        ignored = signals.link_items(2, signals.link_values(first + pattern, None, rng), lobe=1)
        items = [item for pair in zip(lobe0, lobe1, ignored) for item in pair]
        records = run(decoder, items)
        self.assertEqual([record["seq"] for record in records], list(range(8)))
        self.assertEqual([record["lobe"] for record in records], [0, 0, 1, 1] * 2)
        self.assertTrue(all(record["ch"] == 6 for record in records))

    def test_flush_item(self):
        rng = np.random.default_rng(17)
        layout = signals.inav_like(rng)
        decoder = new_decoder(layout)
        symbols, _ = frames_of(layout, 2, rng, lead=40)
        items = signals.link_items(0, signals.link_values(symbols, None, rng))
        self.assertEqual(len(run(decoder, items[:300])), 2)
        decoder.link({"flush": 1, "ch": 0, "gen": 1})
        self.assertEqual(decoder.reg_read(0x102), (0, True))
        fresh, parts = frames_of(layout, 1, rng)
        fresh += layout.random_frame(rng)[0][:10]
        records = run(decoder, signals.link_items(0, signals.link_values(fresh, None, rng), gen=1))
        self.assertEqual([(record["frame"], record["gen"], record["seq"]) for record in records],
                         [(0, 0, 0), (0, 0, 1), (0, 1, 2), (0, 1, 3)])
        self.assertEqual(records[3]["data"], parts[0][1])

    def test_disabled_stream_ignored(self):
        rng = np.random.default_rng(19)
        layout = signals.inav_like(rng)
        decoder = new_decoder(layout)
        decoder.reg_write(model.STREAM_BASE + 4 + 1, 8 | 8 << 16)
        symbols, _ = frames_of(layout, 2, rng)
        values = signals.link_values(symbols, None, rng)
        self.assertEqual(run(decoder, signals.link_items(1, values)), [])
        self.assertEqual(run(decoder, signals.link_items(20, values)), [])
        self.assertEqual(decoder.reg_read(0x102 + 4), (0, True))

    def test_longest_record(self):
        layout = signals.Layout("long", {"frame_len": 768, "sections": [{"kind": 0,
                                                                          "length": 768}]})
        rng = np.random.default_rng(18)
        decoder = new_decoder(layout, size=16)
        symbols = [int(bit) for bit in rng.integers(0, 2, 768)]
        records = run(decoder, signals.link_items(0, signals.link_values(symbols, None, rng)))
        self.assertEqual((records[0]["length"], records[0]["data"]), (8, symbols))
        self.assertEqual(len(decoder.records[0]), 8)


class Interleavers(unittest.TestCase):
    def layout(self, mask_split, by_columns, split):
        return signals.Layout("split", {
            "frame_len": 120,
            "sections": [{"kind": model.SECTION_UNCODED, "length": 30},
                         {"kind": model.SECTION_INTERLEAVER, "rows": 21, "columns": 4,
                          "by_columns": by_columns, "two": 1, "mask_split": mask_split,
                          "split": split, "code0": 1, "code1": 6}]},
            codes={1: signals.conv_code(10, inv1=0), 6: signals.conv_code(20)})

    def check(self, layout):
        rng = np.random.default_rng(40)
        decoder = new_decoder(layout, stream=3, size=6)
        symbols, parts = frames_of(layout, 3, rng)
        records = run(decoder, signals.link_items(3, signals.link_values(symbols, None, rng)))
        self.assertEqual([(record["frame"], record["part"], record["section"],
                           record["codeword"], record["bits"]) for record in records],
                         [(frame, part, min(part, 1), max(part - 1, 0), (30, 10, 20)[part])
                          for frame in range(3) for part in range(3)])
        for record in records:
            self.assertEqual(record["data"], parts[record["frame"]][record["part"]])
            self.assertEqual(record["last_index"], (120 * record["frame"] + 119) * STEP)
            self.assertEqual(record["cost"], 0)

    def test_count_split(self):
        for by_columns in (0, 1):
            self.check(self.layout(0, by_columns, 32))

    def test_row_mask_split(self):
        rows = np.random.default_rng(41).permutation(21)[:13]
        mask = sum(1 << int(row) for row in rows)
        for by_columns in (0, 1):
            self.check(self.layout(1, by_columns, mask))

    def test_orders_by_hand(self):
        self.assertEqual(model.interleaver_order(2, 3, 0), [0, 3, 1, 4, 2, 5])
        self.assertEqual(model.interleaver_order(2, 3, 1), [0, 2, 4, 1, 3, 5])
        section = {"rows": 3, "columns": 2, "by_columns": 1, "two": 1, "mask_split": 1,
                   "split": 0b010}
        self.assertEqual(model.codeword_shares(section), [[0, 3, 2, 5], [1, 4]])
        section.update(by_columns=0, mask_split=0, split=0xF002)
        self.assertEqual(model.codeword_shares(section), [[0, 2], [4, 1, 3, 5]])


class Continuous(unittest.TestCase):
    def test_slip_finds_phase(self):
        rng = np.random.default_rng(20)
        layout = signals.cnav_like(width=200, slip_cost=40, slip_windows=2)
        decoder = new_decoder(layout, stream=4, size=12)
        bits = [int(bit) for bit in rng.integers(0, 2, 2400)]
        symbols = [1] + signals.continuous_symbols(layout, bits)
        records = run(decoder, signals.link_items(4, signals.link_values(symbols, 4.0, rng)))
        self.assertEqual(len(records), (len(symbols) - 2 * 64) // 400)
        self.assertEqual([record["phase"] for record in records[:3]], [0, 0, 1])
        self.assertEqual([record["slip"] for record in records[:4]], [0, 0, 1, 0])
        self.assertEqual(decoder.reg_read(0x007), (1, True))
        for record in records:
            self.assertEqual((record["continuous"], record["last"], record["kind"]), (1, 1, 1))
            self.assertEqual(record["last_index"], (400 * record["frame"] + 399) * STEP)
        for record in records[3:]:
            start = 200 * record["frame"]
            self.assertEqual(record["data"], bits[start:start + 200])

    def test_secondary_start(self):
        rng = np.random.default_rng(21)
        layout = signals.cnav_like(width=100, align=model.ALIGN_SECONDARY, sec_start=19)
        decoder = new_decoder(layout, size=8)
        bits = [int(bit) for bit in rng.integers(0, 2, 900)]
        lead = [int(bit) for bit in rng.integers(0, 2, 15)]
        symbols = lead + signals.continuous_symbols(layout, bits)
        items = signals.link_items(0, signals.link_values(symbols, 5.0, rng), sec_first=4,
                                   sec_period=20)
        records = run(decoder, items)
        self.assertEqual(len(records), (len(symbols) - 15 - 128) // 200)
        for record in records:
            start = 100 * record["frame"]
            self.assertEqual((record["phase"], record["slip"]), (0, 0))
            self.assertEqual(record["data"], bits[start:start + 100])
            self.assertEqual(record["last_index"], (15 + 200 * record["frame"] + 199) * STEP)


class Queue(unittest.TestCase):
    def setUp(self):
        rng = np.random.default_rng(30)
        self.layout = signals.inav_like(rng)
        self.symbols, self.parts = frames_of(self.layout, 8, rng, lead=2)
        self.values = signals.link_values(self.symbols, None, rng)

    def test_queue_full(self):
        decoder = new_decoder(self.layout, size=40, jobs=3, auto_decode=False)
        run(decoder, signals.link_items(0, self.values))
        self.assertEqual(len(decoder.queue), 3)
        self.assertEqual((decoder.reg_read(0x003), decoder.irq_drop), ((5, True), 5))
        decoder.drain()
        frames = sorted({model.parse_record(beats)["frame"] for beats in decoder.records})
        self.assertEqual(frames, [0, 1, 2])

    def test_overwrite_drop(self):
        decoder = new_decoder(self.layout, size=7, jobs=8, auto_decode=False)
        items = signals.link_items(0, self.values)
        run(decoder, items[:450])
        self.assertEqual(len(decoder.queue), 1)
        self.assertEqual(decoder.reg_read(0x003), (0, True))
        run(decoder, items[450:451])
        self.assertEqual((decoder.reg_read(0x003), decoder.irq_drop), ((1, True), 1))
        decoder.drain()
        self.assertEqual((decoder.records, decoder.reg_read(0x002)), ([], (0, True)))

    def test_flushed_jobs(self):
        decoder = new_decoder(self.layout, size=40, jobs=8, auto_decode=False)
        run(decoder, signals.link_items(0, self.values[:2 + 250 * 3 + 9]))
        self.assertEqual(len(decoder.queue), 3)
        decoder.decode_next()
        decoder.link({"flush": 1, "ch": 0, "gen": 0})
        decoder.drain()
        self.assertEqual(decoder.reg_read(0x004), (2, True))
        self.assertEqual(len(decoder.records), 2)
        self.assertEqual(decoder.reg_read(0x002), (1, True))


if __name__ == "__main__":
    unittest.main()

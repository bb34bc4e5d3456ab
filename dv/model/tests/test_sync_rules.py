import random
import unittest

import numpy as np

from dv.model.codes import CodeStore
from dv.model.lane import DynState, Job, LaneCfg, NcoCtl, NcoState, aligned_state
from dv.model.packing import Package
from dv.model.sync import (SYM_HISTOGRAM, SYM_SECONDARY, Sync, item_value, search, sym_fields,
                           sym_value, sync_refusal, window_scores)

HISTOGRAM_4 = sym_value(mode=SYM_HISTOGRAM, len0=4, out=1)


def disc(value, data=0, ch=3, gen=1, chunk=10, offset=5, sym=HISTOGRAM_4, bit_win=2, **extra):
    result = {"ch": ch, "gen": gen, "chunk": chunk, "offset": offset, "sym_p": value,
              "sym_dp": data, "sym": sym, "bit_win": bit_win, "sec_win": 0, "int_len": 1,
              "cfg": {"pll_type": 0}}
    result.update(extra)
    return result


def fresh_update(toggle=0, epoch=0, sec=(0, 0, 0, 0)):
    return {"ctl": {"sync_toggle": toggle, "epoch_delta": epoch, "sec_delta": list(sec)}}


def fields(beats):
    head, payload = beats
    return {"type": head & 15, "ch": head >> 8 & 0x7F, "gen": head >> 16 & 3,
            "length": head >> 18 & 15, "seq": head >> 22 & 0xFFFF, "flags": head >> 56 & 0xFF,
            "sample": beats[0] >> 64, "low": payload & 0xFFFFFF, "mid": payload >> 24 & 0xFFFFFF,
            "top": payload >> 48 & 0xFF, "sec_idx": payload >> 56 & 0x7FF,
            "polarity": payload >> 67 & 1, "gap": payload >> 68 & 3,
            "index": payload >> 70 & ((1 << 42) - 1), "rest": payload >> 112}


def signed24(value):
    return value - (1 << 24) if value >> 23 else value


class Settings(unittest.TestCase):
    def test_field_layout(self):
        value = sym_value(mode=2, len0=20, lobes=1, out=1, sec_search=1, len1=4, quad=1)
        cfg = Package().unpack("sym_cfg_t", value)
        self.assertEqual((cfg["mode"], cfg["len0"], cfg["lobes"], cfg["out"], cfg["sec_search"],
                          cfg["len1"], cfg["quad"], cfg["pad"]), (2, 20, 1, 1, 1, 4, 1, 0))
        self.assertEqual(sym_fields(cfg)["raw"], value)
        self.assertEqual(sym_fields(dict(cfg, pad=3))["raw"], value | 3 << 16)
        lane = Package().pack("lane_cfg_t", {"sym": value, "bit_win": 9, "sec_win": 5})
        self.assertEqual((lane >> 96 + 14 & 0x3FFFF, lane >> 32 + 12 & 15, lane >> 32 + 28 & 15),
                         (value, 9, 5))

    def test_commit_refusal(self):
        cfg = LaneCfg(int_len=10, sym=sym_value(mode=SYM_SECONDARY, len0=20))
        self.assertFalse(sync_refusal(cfg))
        cfg.int_len = 3
        self.assertTrue(sync_refusal(cfg))
        cfg.sym = sym_value(mode=0, len0=20)
        self.assertFalse(sync_refusal(cfg))
        cfg.sym = sym_value(mode=3, len0=0)
        cfg.int_len = 1
        self.assertTrue(sync_refusal(cfg))
        # len0 = 0 stands for 32 epochs
        cfg.sym, cfg.int_len = sym_value(mode=SYM_HISTOGRAM, len0=0), 8
        self.assertFalse(sync_refusal(cfg))
        # N1 counts only where stream 1 exists
        cfg = LaneCfg(int_len=4, sym=sym_value(mode=SYM_SECONDARY, len0=20, lobes=1, len1=6))
        self.assertFalse(sync_refusal(cfg))
        cfg.split = 1
        self.assertTrue(sync_refusal(cfg))
        cfg.sym = sym_value(mode=SYM_HISTOGRAM, len0=20, lobes=1, len1=6)
        self.assertFalse(sync_refusal(cfg))

    def test_link_item_packing(self):
        item = {"flush": 0, "ch": 77, "gen": 2, "lobe": 1, "polarity": 1, "sec_idx": 1799,
                "index": (1 << 41) + 12345, "value": (-5) & 0xFFFFFF}
        self.assertEqual(item_value(item), Package().pack("sym_item_t", item))


class Histogram(unittest.TestCase):
    def setUp(self):
        self.sync = Sync()
        self.sync.start(3, 1)

    def feed(self, values, data=None, first=0, **options):
        records = []
        for index, value in enumerate(values):
            records += self.sync.observe(disc(value, (data or [0] * len(values))[index],
                                              chunk=first + index, **options), None)
        return records

    def test_edge_found_and_symbols_summed(self):
        bits = [1, -1, 1, 1, -1]
        values = [100 * bit for bit in bits for _ in range(4)]
        data = [7 * bit for bit in bits for _ in range(4)]
        records = self.feed(values, data)
        self.assertEqual(len(records), 4)
        event = fields(records[0])
        # transitions at the starts of bits 1 and 2 fill bin 0, which wins at dump 8
        self.assertEqual((event["type"], event["length"], event["flags"], event["seq"]),
                         (3, 2, 3, 0))
        self.assertEqual((event["low"], event["mid"] & 0x1F, event["top"]), (0, 2, 2))
        self.assertEqual((event["sample"], event["rest"], event["index"]), (8 * 1024 + 5, 0, 0))
        symbol = fields(records[1])
        self.assertEqual((symbol["flags"], symbol["seq"], symbol["sample"]), (2, 1, 11 * 1024 + 5))
        self.assertEqual((symbol["low"], symbol["mid"], symbol["top"]), (400, 28, 4))
        # the bit that starts with the winning dump begins at the boundary before it
        self.assertEqual((symbol["index"], symbol["polarity"], symbol["gap"]), (7 * 1024 + 5, 0, 0))
        negative = fields(records[3])
        self.assertEqual((negative["low"], negative["mid"]), ((-400) & 0xFFFFFF, (-28) & 0xFFFFFF))
        self.assertEqual((negative["index"], negative["sec_idx"]), (15 * 1024 + 5, 0))

        items = [item for item in self.sync.items if not item["flush"]]
        self.assertEqual(self.sync.items[0]["flush"], 1)
        # a data-only channel (data_en 0) sends its prompt sums
        self.assertEqual([signed24(item["value"]) for item in items], [400, 400, -400])
        self.assertEqual([item["index"] for item in items],
                         [7 * 1024 + 5, 11 * 1024 + 5, 15 * 1024 + 5])

    def test_data_channel_sends_the_data_sum(self):
        bits = [1, -1, 1, 1, -1]
        values = [100 * bit for bit in bits for _ in range(4)]
        data = [7 * bit for bit in bits for _ in range(4)]
        self.feed(values, data, data_en=1)
        items = [item for item in self.sync.items if not item["flush"]]
        self.assertEqual([signed24(item["value"]) for item in items], [28, 28, -28])

    def test_majority_needed(self):
        # a sign error inside the first bit adds changes to bins 2 and 3, so bin 0 holds half
        # of the four changes at dump 8 and wins only with its third change at dump 12
        values = [100, 100, -100, 100] + [-100] * 4 + [100] * 4 + [-100] * 4
        records = self.feed(values)
        event = fields(records[0])
        self.assertEqual((event["low"], event["mid"] & 0x1F, event["top"]), (0, 3, 5))
        self.assertEqual(event["sample"], 12 * 1024 + 5)

    def test_event_without_symbol_records(self):
        quiet = sym_value(mode=SYM_HISTOGRAM, len0=4, out=0)
        records = self.feed([100 * bit for bit in (1, -1, 1, -1) for _ in range(4)], sym=quiet)
        self.assertEqual([fields(beats)["flags"] for beats in records], [3])
        self.assertEqual(len([item for item in self.sync.items if not item["flush"]]), 2)

    def test_settings_limits(self):
        single = sym_value(mode=SYM_HISTOGRAM, len0=1, out=1)
        self.assertEqual(self.feed([100, -100, 100, -100] * 4, sym=single), [])
        self.assertEqual(self.sync.state[3].pos, 0)
        self.sync.start(3, 1)
        longest = sym_value(mode=SYM_HISTOGRAM, len0=0, out=1)
        records = self.feed([100] * 31 + [-100], sym=longest, bit_win=0)
        self.assertEqual(fields(records[0])["low"], 31)
        self.assertEqual((self.sync.state[3].pos, self.sync.state[3].streams[0].pilot), (1, -100))

    def test_epoch_move_after_longer_integrations(self):
        self.feed([100 * bit for bit in (1, -1, 1) for _ in range(4)][:9])
        self.assertEqual((self.sync.state[3].bit_locked, self.sync.state[3].pos), (True, 1))
        self.sync.observe(disc(100, chunk=20), None)
        # the loop passes on the deltas of an earlier secondary move, which the epoch move clears
        update = fresh_update(sec=(5, 1, 0, 0))
        self.assertEqual(self.sync.observe(disc(-400, chunk=21, int_len=4), update), [])
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2,
                                         "sec_delta": [0, 0, 0, 0]})
        self.assertEqual(self.sync.state[3].pending, True)
        # the applied set closes a bit of L - delta = 2 epochs
        update = fresh_update(toggle=1, epoch=2)
        records = self.sync.observe(disc(-200, chunk=22, int_len=4, sync_applied=1), update)
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2,
                                         "sec_delta": [0, 0, 0, 0]})
        symbol = fields(records[0])
        self.assertEqual((symbol["low"], symbol["index"]), ((-200) & 0xFFFFFF, 21 * 1024 + 5))
        records = self.sync.observe(disc(300, chunk=23, int_len=4), update)
        self.assertEqual((fields(records[0])["low"], fields(records[0])["index"]),
                         (300, 22 * 1024 + 5))
        self.assertFalse(self.sync.state[3].pending)

    def test_pending_move_makes_no_move(self):
        self.feed([100 * bit for bit in (1, -1, 1) for _ in range(4)][:9])
        update = fresh_update()
        self.sync.observe(disc(100, chunk=20, int_len=2), update)
        self.assertTrue(self.sync.state[3].pending)
        update = fresh_update(1, 1)
        self.assertEqual(self.sync.observe(disc(100, chunk=21, int_len=2), update), [])
        self.assertEqual(update["ctl"]["sync_toggle"], 1)
        self.assertTrue(self.sync.state[3].pending)

    def test_pending_move_completes_a_bit(self):
        self.feed([100 * bit for bit in (1, -1, 1) for _ in range(4)][:9])
        state = self.sync.state[3]
        state.pending, state.delta = True, 0
        records = self.feed([100, 100, 100], first=20)
        self.assertEqual(len(records), 1)
        symbol = fields(records[0])
        self.assertEqual((symbol["low"], symbol["sample"], symbol["index"]),
                         (400, 22 * 1024 + 5, 7 * 1024 + 5))
        self.assertEqual((state.pos, state.pending), (0, True))
        # p = 3 is off the grid of L = 2, but the pending move blocks a second one
        self.feed([100], first=23)
        update = fresh_update(1)
        self.assertEqual(self.sync.observe(disc(100, chunk=24, int_len=2), update), [])
        self.assertEqual((update["ctl"]["sync_toggle"], state.pos), (1, 3))

    def test_longer_integrations_before_lock_drop_the_sign(self):
        self.feed([100])
        self.sync.observe(disc(-100, int_len=2), None)
        self.assertFalse(self.sync.state[3].prev_valid)
        self.assertEqual(self.sync.state[3].total, 0)

    def test_stale_and_unstarted_sets(self):
        self.assertEqual(self.sync.observe(disc(100, ch=4), None), [])
        self.assertEqual(self.sync.items, [{"flush": 1, "ch": 3, "gen": 1, "lobe": 0,
                                            "polarity": 0, "sec_idx": 0, "index": 0,
                                            "value": 0}])
        self.feed([100, -100, 100], gen=2)
        self.assertEqual(self.sync.state[3].total, 0)
        self.sync.start(3, 2)
        self.assertEqual((self.sync.state[3].gen, len(self.sync.items)), (2, 2))

    def test_settings_change_restarts_the_run(self):
        records = self.feed([100 * bit for bit in (1, -1, 1, -1) for _ in range(4)])
        self.assertEqual(len(records), 3)
        self.sync.state[3].pending, self.sync.state[3].delta = True, 3
        longer = sym_value(mode=SYM_HISTOGRAM, len0=8, out=1)
        update = fresh_update(toggle=1, epoch=3)
        self.assertEqual(self.sync.observe(disc(100, chunk=30, sym=longer), update), [])
        state = self.sync.state[3]
        # the generation, seq and the pending move stay, the lock and histogram go
        self.assertEqual((state.gen, state.seq, state.pending, state.delta, state.bit_locked),
                         (1, 3, True, 3, False))
        self.assertEqual(self.sync.items[-1], {"flush": 1, "ch": 3, "gen": 1, "lobe": 0,
                                               "polarity": 0, "sec_idx": 0, "index": 0,
                                               "value": 0})
        self.assertEqual((state.prev_valid, state.pos), (True, 1))
        # a commit that keeps the fields changes nothing
        flushes = sum(item["flush"] for item in self.sync.items)
        self.sync.observe(disc(100, chunk=31, sym=longer, sync_applied=1), update)
        self.assertEqual(sum(item["flush"] for item in self.sync.items), flushes)
        self.assertFalse(state.pending)
        # a change of bit_win alone is a change of the fields
        self.sync.observe(disc(100, chunk=32, sym=longer, bit_win=5), update)
        self.assertEqual(sum(item["flush"] for item in self.sync.items), flushes + 1)

    def test_settings_copy_leaves_out_the_reserved_bits(self):
        self.feed([100, -100, 100])
        flushes = sum(item["flush"] for item in self.sync.items)
        self.feed([100], first=20, sym=HISTOGRAM_4 | 3 << 16)
        self.assertEqual(sum(item["flush"] for item in self.sync.items), flushes)
        self.assertEqual(self.sync.state[3].total, 2)
        self.feed([100], first=21, sym=HISTOGRAM_4 | sym_value(quad=1))
        self.assertEqual(sum(item["flush"] for item in self.sync.items), flushes + 1)
        self.assertEqual(self.sync.state[3].total, 0)


def window_reference(chips, signs, first, signed):
    """Scores by the formula of the specification, one hypothesis at a time."""
    length = len(chips)
    width = len(signs)
    received = [signs[i] ^ chips[(first + i) % length] for i in range(width)]
    scores = []
    for h in range(length):
        def chip(i):
            return chips[(first + i + h) % length]
        if signed:
            scores.append(sum(received[i] == chip(i) for i in range(width)))
        else:
            scores.append(sum((received[i] ^ received[i - 1]) == (chip(i) ^ chip(i - 1))
                              for i in range(1, width)))
    return scores


class Engine(unittest.TestCase):
    def test_scores_follow_the_formula(self):
        generator = random.Random(5)
        for length, width, signed in ((8, 16, True), (37, 32, False), (25, 256, True),
                                      (300, 48, False)):
            chips = [generator.randrange(2) for _ in range(length)]
            signs = [generator.randrange(2) for _ in range(width)]
            first = generator.randrange(length)
            self.assertEqual(list(window_scores(np.array(chips), np.array(signs), first, signed)),
                             window_reference(chips, signs, first, signed))

    def test_threshold_and_second_score(self):
        chips = [0, 0, 0, 1, 0, 1, 1, 1]
        true = 3
        width = 16
        signs = [chips[(i + true) % 8] ^ chips[i % 8] for i in range(width)]
        locked, hypothesis, best, second = search(chips, signs, 0, True, 64)
        self.assertEqual((locked, hypothesis, best), (True, 3, 16))
        # T = 16 - (16 * 64 >> 8) = 12, and no other shift reaches it
        self.assertLess(second, 12)
        signs[0] ^= 1
        signs[5] ^= 1
        signs[9] ^= 1
        signs[12] ^= 1
        self.assertEqual(search(chips, signs, 0, True, 64)[:3], (True, 3, 12))
        signs[13] ^= 1
        self.assertFalse(search(chips, signs, 0, True, 64)[0])
        # a full tolerance takes every hypothesis, so the second score is not below T
        self.assertFalse(search(chips, signs, 0, True, 255)[0])

    def test_magnitude_ignores_data_and_carrier(self):
        chips = [0, 0, 1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 1, 1, 0, 1]
        true = 5
        signs = []
        for i in range(32):
            bit = (i + true) // 16 & 1
            signs.append(chips[(i + true) % 16] ^ chips[i % 16] ^ bit ^ 1)
        locked, hypothesis, best, _ = search(chips, signs, 0, False, 80)
        # each of the two data changes in the window costs one count
        self.assertEqual((locked, hypothesis, best), (True, 5, 29))
        self.assertFalse(search(chips, signs, 0, True, 64)[0])


def lane_sets(code, true_shift, start, count, carrier=1, data=None, errors=()):
    """(sym_p0, sec_idx) of a lane whose index starts at `start` on a signal `true_shift` chips
    ahead, with one data sign per true code period and the signs at `errors` inverted."""
    length = len(code)
    sets = []
    for step in range(count):
        index = (start + step) % length
        true = (index + true_shift) % length
        bit = data[(start + step + true_shift) // length % len(data)] if data else 1
        sign = carrier * bit * (-1 if step in errors else 1)
        sets.append((100 * sign * (1 if code[true] == code[index] else -1), index))
    return sets


class Search(unittest.TestCase):
    CODE = [0, 0, 1, 1, 1, 1, 0, 1, 0, 0, 1, 0, 0, 1, 1, 0]

    def setUp(self):
        codes = CodeStore()
        codes.load_secondary(3, 40, self.CODE)
        self.sync = Sync(codes=codes)
        self.sync.start(3, 1)

    def sym(self, mode=0, **extra):
        return sym_value(mode=mode, sec_search=1, **extra)

    def candidate(self, value, index, chunk, pll_type=1, mode=0, sec_win=1, **extra):
        options = dict(sym=self.sym(mode, len0=extra.pop("len0", 0), out=1), sec_win=sec_win,
                       sec_base=40, sec_len=len(self.CODE), sec_idx=index, sym_p0=value,
                       cfg={"pll_type": pll_type})
        options.update(extra)
        return disc(-value, chunk=chunk, **options)

    def feed(self, sets, first=0, **options):
        outcomes = []
        for step, (value, index) in enumerate(sets):
            update = fresh_update(epoch=3, sec=(0, 4, 5, 6))
            records = self.sync.observe(self.candidate(value, index, first + step, **options),
                                        update)
            outcomes.append((update, records))
        return outcomes

    @staticmethod
    def locks(outcomes):
        return [step for step, (_, records) in enumerate(outcomes) if records]

    def test_lock_at_the_set_after_the_window(self):
        outcomes = self.feed(lane_sets(self.CODE, 3, 2, 20))
        # sixteen window sets, then the result applies at the next set
        self.assertEqual(self.locks(outcomes), [16])
        update, records = outcomes[16]
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 0,
                                         "sec_delta": [3, 0, 0, 0]})
        event = fields(records[0])
        self.assertEqual((event["flags"], event["seq"], event["sample"]), (5, 0, 16 * 1024 + 5))
        payload = records[0][1]
        self.assertEqual((payload & 0x7FF, payload >> 16 & 0xFFF, payload >> 32 & 0xFFF,
                          payload >> 48 & 0xFFF, payload >> 64 & 0x1FF, payload >> 73),
                         (3, 16, 16, self.sync.searches[0]["second"], 16, 0))
        self.assertEqual(self.sync.searches[0]["first"], 2)
        # sets without a move leave the loop's deltas alone
        self.assertEqual(outcomes[15][0]["ctl"], {"sync_toggle": 0, "epoch_delta": 3,
                                                  "sec_delta": [0, 4, 5, 6]})
        self.assertEqual((self.sync.state[3].pending, self.sync.state[3].delta), (True, 0))

    def test_secondary_mode_lock_is_aligned(self):
        outcomes = self.feed(lane_sets(self.CODE, 3, 0, 17), mode=SYM_SECONDARY, len0=1)
        self.assertEqual(fields(outcomes[16][1][0])["flags"], 7)

    def test_later_result(self):
        self.sync.result_delay = 3
        outcomes = self.feed(lane_sets(self.CODE, 3, 0, 24))
        self.assertEqual(self.locks(outcomes), [18])

    def test_window_restarts_on_a_gap(self):
        sets = lane_sets(self.CODE, 3, 0, 40)
        # the index jumps after ten sets, so the window starts again there
        sets = sets[:10] + sets[12:]
        outcomes = self.feed(sets)
        self.assertEqual(self.locks(outcomes), [26])
        self.assertEqual(self.sync.searches[0]["first"], 12)

    def test_other_sets_empty_the_window(self):
        sets = lane_sets(self.CODE, 3, 0, 40)
        self.feed(sets[:10])
        self.assertEqual(self.sync.state[3].count, 10)
        self.sync.observe(self.candidate(100, 10, 10, int_len=2), fresh_update())
        self.assertEqual(self.sync.state[3].count, 0)
        self.feed(sets[11:13], first=11)
        self.sync.observe(self.candidate(100, 16, 13), fresh_update())
        self.assertEqual(self.sync.state[3].count, 0)

    def test_window_length(self):
        outcomes = self.feed(lane_sets(self.CODE, 3, 0, 40), sec_win=2)
        self.assertEqual(self.locks(outcomes), [32])
        self.assertEqual(fields(outcomes[32][1][0])["sample"], 32 * 1024 + 5)
        self.assertEqual(outcomes[32][1][0][1] >> 64, 32)

    def test_window_that_does_not_lock(self):
        sets = lane_sets(self.CODE, 3, 0, 40, errors=(1, 2, 3, 4, 5))
        outcomes = self.feed(sets)
        # the first window holds five errors, the second none
        self.assertEqual(self.locks(outcomes), [32])
        self.assertFalse(self.sync.searches[0]["locked"])

    def test_magnitude_search_of_a_costas_channel(self):
        # a data bit per code period leaves half of each window inverted
        sets = lane_sets(self.CODE, 3, 0, 70, carrier=-1, data=[1, -1])
        self.assertEqual(self.locks(self.feed(sets, sec_win=2)), [])
        self.sync.start(3, 1)
        outcomes = self.feed(sets, pll_type=0, sec_win=2)
        self.assertEqual(self.locks(outcomes), [32])
        self.assertEqual(outcomes[32][0]["ctl"]["sec_delta"], [3, 0, 0, 0])
        magnitude = [entry for entry in self.sync.searches if not entry["signed"]]
        self.assertEqual(magnitude[0]["best"], 29)

    def test_start_drops_the_result(self):
        sets = lane_sets(self.CODE, 3, 0, 40)
        self.sync.result_delay = 2
        self.feed(sets[:17])
        self.assertEqual(len(self.sync.state[3].results), 1)
        self.sync.start(3, 2)
        outcomes = self.feed(sets[17:35], first=17, gen=2)
        self.assertEqual(self.locks(outcomes), [17])

    def test_settings_change_drops_the_result(self):
        sets = lane_sets(self.CODE, 3, 0, 40)
        self.sync.result_delay = 2
        self.feed(sets[:16])
        self.feed(sets[16:17], first=16, bit_win=7)
        self.assertEqual(self.sync.state[3].results, [])

    def test_split_channel_searches_lobe_0(self):
        outcomes = self.feed(lane_sets(self.CODE, 3, 0, 17), split=1)
        self.assertEqual(self.locks(outcomes), [16])

    def test_conditions(self):
        self.sync.observe(self.candidate(100, 3, 0, sec_len=1), None)
        self.assertEqual(self.sync.state[3].count, 0)
        self.sync.observe(self.candidate(100, 3, 0, sym=sym_value(mode=0, sec_search=0)), None)
        self.assertEqual(self.sync.state[3].count, 0)
        self.sync.observe(self.candidate(100, 3, 0), None)
        self.assertEqual(self.sync.state[3].count, 1)


class Secondary(unittest.TestCase):
    def setUp(self):
        self.sync = Sync()
        self.sync.start(3, 1)

    def set_of(self, step, index, split=0, **extra):
        options = dict(sym=extra.pop("sym"), sym_p=extra.pop("pilot", 10),
                       sym_dp=extra.pop("data", 3), sec_idx=index, sec_len=20,
                       data_idx=extra.pop("data_idx", [index % 10, index % 4]),
                       cfg={"pll_type": 1}, split=split, data_en=1)
        options.update(extra)
        return dict(disc(0, chunk=step), **options)

    def test_symbols_on_the_data_code_phase(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=10, out=1)
        records = []
        for step in range(30):
            records += self.sync.observe(self.set_of(step, (step + 4) % 20, sym=sym, data=step),
                                         fresh_update())
        # data index 9 ends a symbol: steps 5, 15 and 25, the first opening at step 5
        self.assertEqual([fields(beats)["sample"] >> 10 for beats in records], [15, 25])
        first = fields(records[0])
        self.assertEqual((first["flags"], first["top"], first["polarity"], first["sec_idx"]),
                         (2, 10, 1, 19))
        self.assertEqual((first["low"], first["mid"], first["index"]),
                         (100, sum(range(6, 16)), 5 * 1024 + 5))
        items = [item for item in self.sync.items if not item["flush"]]
        self.assertEqual([item["value"] for item in items], [sum(range(6, 16)), sum(range(16, 26))])

    def test_every_dump_a_symbol_when_n_is_1(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=1, out=0)
        for step in range(5):
            self.assertEqual(self.sync.observe(self.set_of(step, step, sym=sym, data=step + 1),
                                               fresh_update()), [])
        items = [item for item in self.sync.items if not item["flush"]]
        self.assertEqual([(item["value"], item["index"] >> 10) for item in items],
                         [(2, 0), (3, 1), (4, 2), (5, 3)])

    def test_two_streams(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=10, lobes=1, out=1, len1=4)
        records = []
        for step in range(24):
            index = step % 20
            records += self.sync.observe(
                self.set_of(step, index, split=1, sym=sym, sym_dp0=1, sym_dp1=-2,
                            data_idx=[index % 10, (index + 1) % 4]), fresh_update())
        streams = [(fields(beats)["flags"], fields(beats)["sample"] >> 10) for beats in records]
        # stream 1 ends at data index 3 of its own code: steps 2, 6, 10, ...
        self.assertEqual(streams, [(10, 6), (10, 10), (10, 14), (10, 18), (2, 19), (10, 22)])
        lobe1 = fields(records[0])
        self.assertEqual((lobe1["low"], signed24(lobe1["mid"]), lobe1["top"]), (0, -8, 4))
        lobe0 = fields(records[4])
        self.assertEqual((lobe0["low"], lobe0["mid"], lobe0["top"]), (100, 10, 10))
        items = [item for item in self.sync.items if not item["flush"]]
        self.assertEqual([item["lobe"] for item in items], [1, 1, 1, 1, 0, 1])

    def test_both_streams_in_one_update(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=2, lobes=1, out=1, len1=2)
        records = []
        for step in range(4):
            records += self.sync.observe(self.set_of(step, step, split=1, sym=sym,
                                                     data_idx=[step, step]), fresh_update())
        self.assertEqual([fields(beats)["flags"] for beats in records], [2, 10])
        self.assertEqual([fields(beats)["seq"] for beats in records], [0, 1])

    def test_epoch_move_onto_the_grid(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=10, out=1)
        update = fresh_update(sec=(7, 0, 0, 0))
        # ten epochs ending at data index 6: p = 7, so the move is 7
        self.sync.observe(self.set_of(0, 6, sym=sym, int_len=10, data_idx=[6, 0]), update)
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 7,
                                         "sec_delta": [0, 0, 0, 0]})
        # the next boundary lies L - r = 3 epochs later, on the grid
        records = self.sync.observe(self.set_of(1, 9, sym=sym, int_len=10, data_idx=[9, 0],
                                                sync_applied=1), fresh_update(1, 7))
        self.assertEqual(records, [])
        self.assertTrue(self.sync.state[3].streams[0].open)
        records = self.sync.observe(self.set_of(2, 19, sym=sym, int_len=10, data_idx=[9, 0],
                                                data=50), fresh_update(1, 7))
        symbol = fields(records[0])
        self.assertEqual((symbol["mid"], symbol["index"] >> 10, symbol["sec_idx"]), (50, 1, 19))

    def test_pending_move_does_nothing(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=10, out=1)
        self.sync.observe(self.set_of(0, 6, sym=sym, int_len=10, data_idx=[6, 0]),
                          fresh_update())
        update = fresh_update(1, 7)
        self.assertEqual(self.sync.observe(self.set_of(1, 2, sym=sym, int_len=10,
                                                       data_idx=[2, 0]), update), [])
        self.assertEqual(update["ctl"]["sync_toggle"], 1)
        self.assertFalse(self.sync.state[3].streams[0].open)

    def test_unaligned_channel_waits_for_its_lock(self):
        sym = sym_value(mode=SYM_SECONDARY, len0=1, out=1, sec_search=1)
        self.sync.observe(self.set_of(0, 0, sym=sym, sec_len=1), fresh_update())
        self.sync.observe(self.set_of(1, 0, sym=sym, sec_len=1), fresh_update())
        self.assertEqual([item for item in self.sync.items if not item["flush"]], [])


class Followers(unittest.TestCase):
    def job(self, follow, offset, delta):
        cfg = LaneCfg(int_len=4, sec_len=[20, 4, 20, 0], sec_follow=follow, sec_offset=offset)
        nco = NcoState(epoch=1, sec_idx=[7, 3, 11, 0], sync_toggle=0)
        ctl = NcoCtl(sync_toggle=1, epoch_delta=1, sec_delta=delta)
        return Job(cfg=cfg, ctl=ctl, dyn=DynState(nco=nco))

    def test_codes_follow_code_0(self):
        epoch, indices, applied = aligned_state(self.job([1, 1, 1, 1], [9, 2, 31, 5],
                                                         [15, 1, 0xFFF, 2]))
        self.assertEqual((epoch, indices, applied), (2, [2, 0, 13, 0], True))

    def test_codes_without_follow_take_their_delta(self):
        _, indices, _ = aligned_state(self.job([0, 0, 1, 0], [0, 2, 3, 0], [15, 2, 1, 0]))
        self.assertEqual(indices, [2, 1, 5, 0])

    def test_no_toggle_no_change(self):
        job = self.job([0, 1, 1, 0], [0, 2, 3, 0], [15, 2, 1, 0])
        job.ctl.sync_toggle = 0
        self.assertEqual(aligned_state(job), (1, [7, 3, 11, 0], False))


if __name__ == "__main__":
    unittest.main()

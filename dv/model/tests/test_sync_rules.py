import unittest

from dv.model.codes import CodeStore
from dv.model.lane import DynState, Job, LaneCfg, NcoCtl, NcoState, aligned_state
from dv.model.sync import Sync


def disc(value, data=0, ch=3, gen=1, chunk=10, offset=5):
    return {"ch": ch, "gen": gen, "chunk": chunk, "offset": offset, "sym_p": value,
            "sym_dp": data}


def fields(beats):
    header, payload = beats
    return {"type": header & 15, "ch": header >> 8 & 0x7F, "gen": header >> 16 & 3,
            "length": header >> 18 & 15, "seq": header >> 22 & 0xFFFF, "flags": header >> 56 & 0xFF,
            "sample": beats[0] >> 64, "low": payload & 0xFFFFFF, "mid": payload >> 24 & 0xFFFFFF,
            "top": payload >> 48 & 0xFF, "rest": payload >> 56}


class BitSync(unittest.TestCase):
    def setUp(self):
        self.sync = Sync()
        self.sync.bit_epochs = 4
        self.sync.bit_win = 2
        self.sync.symbols_on = 1
        self.sync.start(3, 1)

    def feed(self, values, data=None, **options):
        records = []
        for index, value in enumerate(values):
            records += self.sync.observe(disc(value, (data or [0] * len(values))[index],
                                              chunk=index, **options), None)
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
        self.assertEqual(event["sample"], 8 * 1024 + 5)
        symbol = fields(records[1])
        self.assertEqual((symbol["flags"], symbol["seq"], symbol["sample"]), (2, 1, 11 * 1024 + 5))
        self.assertEqual((symbol["low"], symbol["mid"], symbol["top"]), (400, 28, 4))
        negative = fields(records[3])
        self.assertEqual(negative["low"], (-400) & 0xFFFFFF)
        self.assertEqual(negative["mid"], (-28) & 0xFFFFFF)
        self.assertEqual(negative["rest"], 0)

    def test_majority_needed(self):
        # a sign error inside the first bit adds changes to bins 2 and 3, so bin 0 holds half
        # of the four changes at dump 8 and wins only with its third change at dump 12
        values = [100, 100, -100, 100] + [-100] * 4 + [100] * 4 + [-100] * 4
        records = self.feed(values)
        event = fields(records[0])
        self.assertEqual((event["low"], event["mid"] & 0x1F, event["top"]), (0, 3, 5))
        self.assertEqual(event["sample"], 12 * 1024 + 5)

    def test_event_without_symbols(self):
        self.sync.symbols_on = 0
        records = self.feed([100 * bit for bit in (1, -1, 1, -1) for _ in range(4)])
        self.assertEqual([fields(beats)["flags"] for beats in records], [3])

    def test_settings_limits(self):
        self.sync.bit_epochs = 1
        self.assertEqual(self.feed([100, -100, 100, -100] * 4), [])
        self.assertEqual(self.sync.state[3].pos, 0)
        self.sync.bit_epochs = 40
        self.sync.bit_win = 0
        records = self.feed([100] * 31 + [-100])
        self.assertEqual(fields(records[0])["low"], 31)
        self.assertEqual((self.sync.state[3].pos, self.sync.state[3].sum_p), (1, -100))

    def test_epoch_move_after_longer_integrations(self):
        self.feed([100 * bit for bit in (1, -1, 1) for _ in range(4)][:9])
        self.assertEqual((self.sync.state[3].locked, self.sync.state[3].pos), (True, 1))
        self.sync.observe(disc(100, chunk=20), None)
        # the loop passes on the deltas of an earlier secondary move, which the epoch move clears
        update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0, "sec_delta": [5, 1, 0, 0]}}
        long_set = disc(-400, chunk=21)
        long_set["int_len"] = 4
        self.assertEqual(self.sync.observe(long_set, update), [])
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2,
                                         "sec_delta": [0, 0, 0, 0]})
        self.assertEqual((self.sync.state[3].pending, self.sync.state[3].sum_p), (True, 0))
        applied = dict(long_set, sym_p=-200, sync_applied=1, chunk=22)
        update = {"ctl": {"sync_toggle": 1, "epoch_delta": 2, "sec_delta": [0, 0, 0, 0]}}
        records = self.sync.observe(applied, update)
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2,
                                         "sec_delta": [0, 0, 0, 0]})
        self.assertEqual(len(records), 1)
        self.assertEqual(fields(records[0])["low"], (-200) & 0xFFFFFF)
        records = self.sync.observe(dict(long_set, sym_p=300, chunk=23), update)
        self.assertEqual(fields(records[0])["low"], 300)
        self.assertFalse(self.sync.state[3].pending)

    def test_longer_integrations_before_lock_drop_the_sign(self):
        self.feed([100])
        long_set = disc(-100)
        long_set["int_len"] = 2
        self.sync.observe(long_set, None)
        self.assertFalse(self.sync.state[3].prev_valid)
        self.assertEqual(self.sync.state[3].total, 0)

    def test_stale_and_unstarted_sets(self):
        self.assertEqual(self.sync.observe(disc(100, ch=4), None), [])
        self.feed([100, -100, 100], gen=2)
        self.assertEqual(self.sync.state[3].total, 0)
        self.sync.start(3, 2)
        self.assertEqual(self.sync.state[3].gen, 2)

    def test_position_past_a_lowered_length(self):
        # a position of N or more counts as 0, for the bin and for the advance
        self.feed([-100])
        self.sync.state[3].pos = 6
        self.feed([100])
        self.assertEqual((self.sync.state[3].pos, self.sync.state[3].bins[:8]),
                         (1, [1, 0, 0, 0, 0, 0, 0, 0]))


class SecondarySync(unittest.TestCase):
    CODE = [0, 0, 0, 1, 0, 1, 1, 1]

    def setUp(self):
        codes = CodeStore()
        codes.load_secondary(3, 40, self.CODE)
        self.sync = Sync(codes=codes)
        self.sync.sec_on = 1
        self.sync.bit_epochs = 4
        self.sync.start(3, 1)

    def run_search(self, true_shift, dumps):
        length = len(self.CODE)
        outcomes = []
        for step in range(dumps):
            index = step % length
            chip = self.CODE[(index + true_shift) % length]
            value = 100 if chip == self.CODE[index] else -100
            candidate = dict(disc(value, chunk=step), sec_base=40, sec_len=length, sec_idx=index)
            update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}}
            outcomes.append((update, self.sync.observe(candidate, update)))
        return outcomes

    def test_search_finds_the_shift(self):
        outcomes = self.run_search(3, 32)
        found = [step for step, (_, records) in enumerate(outcomes) if records]
        self.assertEqual(found, [31])
        update, records = outcomes[31]
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 0,
                                         "sec_delta": [3, 0, 0, 0]})
        event = fields(records[0])
        self.assertEqual((event["flags"], event["seq"], event["sample"]), (5, 0, 31 * 1024 + 5))
        payload = records[0][1]
        self.assertEqual((payload & 0x7FF, payload >> 16 & 0xFFF, payload >> 32 & 0xFFF),
                         (3, 8, 8))
        # the search sets leave bit synchronization alone until the lock
        self.assertEqual((self.sync.state[3].total, self.sync.state[3].prev_valid), (0, False))
        self.sync.observe(disc(100, chunk=32), None)
        self.assertTrue(self.sync.state[3].prev_valid)

    def test_every_other_shift_is_refused(self):
        length = len(self.CODE)
        for shift in range(1, length):
            differ = sum(self.CODE[i] != self.CODE[(i + shift) % length] for i in range(length))
            self.assertGreater(differ, length >> 3)
        outcomes = self.run_search(0, 8)
        self.assertEqual(outcomes[7][0]["ctl"]["sec_delta"], [0, 0, 0, 0])
        self.assertEqual(outcomes[7][0]["ctl"]["sync_toggle"], 1)

    def test_conditions(self):
        candidate = dict(disc(100), sec_base=40, sec_len=8, sec_idx=8)
        self.sync.observe(candidate, None)
        self.assertEqual(self.sync.state[3].tried, 0)
        candidate.update(sec_idx=2, int_len=2)
        self.sync.observe(candidate, None)
        self.assertEqual(self.sync.state[3].tried, 0)
        self.sync.sec_on = 0
        candidate.update(int_len=1)
        self.sync.observe(candidate, None)
        self.assertEqual(self.sync.state[3].tried, 0)


def lane_run(code, true_shift, start, dumps, carrier=1, data=None, errors=()):
    """Sets of a lane whose index starts at `start` on a signal `true_shift` chips ahead, with
    one data sign per true code period and the prompt signs at `errors` inverted."""
    length = len(code)
    sets = []
    bit = 0
    for step in range(dumps):
        index = (start + step) % length
        true = (index + true_shift) % length
        if true == 0 and step:
            bit += 1
        sign = carrier * (data[bit] if data else 1) * (-1 if step in errors else 1)
        value = 100 * sign * (1 if code[true] == code[index] else -1)
        sets.append((value, index))
    return sets


class Search(unittest.TestCase):
    CODE = [0, 0, 0, 1, 0, 1, 1, 1]

    def setUp(self):
        codes = CodeStore()
        codes.load_secondary(3, 40, self.CODE)
        self.sync = Sync(codes=codes)
        self.sync.sec_on = 1
        self.sync.start(3, 1)

    def feed(self, sets, pll_type, first=0):
        outcomes = []
        for step, (value, index) in enumerate(sets):
            candidate = dict(disc(value, chunk=first + step), sec_base=40, sec_len=len(self.CODE),
                             sec_idx=index, cfg={"pll_type": pll_type})
            update = {"ctl": {"sync_toggle": 0, "epoch_delta": 3, "sec_delta": [0, 4, 5, 6]}}
            outcomes.append((update, self.sync.observe(candidate, update)))
        return outcomes

    def locks(self, outcomes):
        return [step for step, (_, records) in enumerate(outcomes) if records]

    def test_signed_lock_gives_only_its_own_delta(self):
        outcomes = self.feed(lane_run(self.CODE, 3, 0, 32), 1)
        self.assertEqual(self.locks(outcomes), [31])
        update, records = outcomes[31]
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 0,
                                         "sec_delta": [3, 0, 0, 0]})
        payload = records[0][1]
        self.assertEqual((payload & 0x7FF, payload >> 16 & 0xFFF, payload >> 32 & 0xFFF),
                         (3, 8, 8))
        self.assertEqual((self.sync.state[3].pending, self.sync.state[3].delta), (True, 0))
        # sets without a move leave the loop's deltas alone
        self.assertEqual(outcomes[30][0]["ctl"], {"sync_toggle": 0, "epoch_delta": 3,
                                                  "sec_delta": [0, 4, 5, 6]})

    def test_split_search_takes_lobe_0(self):
        # the coherent prompt of a split set is inverted here, lobe 0's own term is not
        outcomes = []
        for step, (value, index) in enumerate(lane_run(self.CODE, 3, 0, 32)):
            candidate = dict(disc(-value, chunk=step), sym_p0=value, sec_base=40, sec_len=8,
                             sec_idx=index, cfg={"pll_type": 1})
            update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}}
            outcomes.append((update, self.sync.observe(candidate, update)))
        self.assertEqual(self.locks(outcomes), [31])

    def test_inverted_carrier(self):
        sets = lane_run(self.CODE, 3, 0, 64, carrier=-1)
        self.assertEqual(self.locks(self.feed(sets, 1)), [])
        self.sync.start(3, 1)
        outcomes = self.feed(sets, 0)
        self.assertEqual(self.locks(outcomes), [31])
        self.assertEqual(outcomes[31][0]["ctl"]["sec_delta"], [3, 0, 0, 0])

    def test_segments_take_their_own_sign(self):
        # the lane starts at 0, so the window of hypothesis 3 spans true chips 3 to 7 and then
        # 0 to 2, a segment of five sets and one of three with a new data bit
        sets = lane_run(self.CODE, 3, 0, 32, data=[1, -1, 1, -1, 1])
        self.assertEqual(self.locks(self.feed(sets, 1)), [])
        self.sync.start(3, 1)
        outcomes = self.feed(sets, 0)
        self.assertEqual(self.locks(outcomes), [31])
        self.assertEqual(outcomes[31][1][0][1] >> 16 & 0xFFF, 8)

    def test_magnitude_needs_every_chip_of_a_short_code(self):
        # K >> 4 is 0 for eight chips, so one sign error on magnitude stops the lock, while
        # the signed search keeps its tolerance of one
        sets = lane_run(self.CODE, 3, 0, 32, data=[1, -1, 1, -1, 1], errors=(30,))
        self.assertEqual(self.locks(self.feed(sets, 0)), [])
        self.sync.start(3, 1)
        outcomes = self.feed(lane_run(self.CODE, 3, 0, 32, errors=(30,)), 1)
        self.assertEqual(self.locks(outcomes), [31])
        self.assertEqual(outcomes[31][1][0][1] >> 16 & 0xFFF, 7)

    def test_score_with_sign_errors(self):
        code = [0, 0, 1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 1, 1, 0, 1]
        self.sync.codes.load_secondary(3, 40, code)
        self.CODE = code
        # the window of hypothesis 3 holds a segment of 13 sets and one of 3, and an error in
        # the short one leaves it two agreements of three with the sign that fits best
        data = [1, -1] * 3
        outcomes = self.feed(lane_run(code, 3, 0, 64, data=data, errors=(62,)), 0)
        self.assertEqual(self.locks(outcomes), [63])
        self.assertEqual(outcomes[63][1][0][1] >> 16 & 0xFFF, 15)
        self.sync.start(3, 1)
        self.feed(lane_run(code, 3, 0, 64, data=data, errors=(55, 62)), 0)
        self.assertEqual((self.sync.state[3].sec_locked, self.sync.state[3].hypothesis), (False, 4))

    def test_segment_state(self):
        self.feed(lane_run(self.CODE, 0, 6, 3), 0)
        state = self.sync.state[3]
        # indices 6 and 7, then index 0 closes the first segment with both sets agreeing
        self.assertEqual((state.score, state.agree, state.segment, state.tried), (2, 1, 1, 3))

    def test_sec_on_cleared_keeps_the_search(self):
        sets = lane_run(self.CODE, 3, 0, 32)
        self.feed(sets[:5], 1)
        self.sync.sec_on = 0
        self.feed([(100, 0)] * 3, 1, first=5)
        self.assertEqual(self.sync.state[3].tried, 5)
        self.sync.sec_on = 1
        self.assertEqual(self.locks(self.feed(sets[5:], 1, first=8)), [26])

    def test_start_clears_the_search(self):
        self.feed(lane_run(self.CODE, 3, 0, 12), 1)
        self.sync.start(3, 2)
        state = self.sync.state[3]
        self.assertEqual((state.hypothesis, state.tried, state.score, state.segment), (0, 0, 0, 0))


class Moves(unittest.TestCase):
    CODE = [0, 0, 0, 1, 0, 1, 1, 1]

    def setUp(self):
        codes = CodeStore()
        codes.load_secondary(3, 40, self.CODE)
        self.sync = Sync(codes=codes)
        self.sync.bit_epochs = 4
        self.sync.bit_win = 2
        self.sync.start(3, 1)

    def candidate(self, value, index, chunk, **extra):
        return dict(disc(value, chunk=chunk), sec_base=40, sec_len=8, sec_idx=index,
                    cfg={"pll_type": 1}, **extra)

    def test_search_waits_for_a_pending_epoch_move(self):
        for chunk, value in enumerate([100] * 4 + [-100] * 4 + [100]):
            self.sync.observe(disc(value, chunk=chunk), None)
        self.assertTrue(self.sync.state[3].locked)
        update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}}
        self.sync.observe(dict(disc(100, chunk=9), int_len=4), update)
        self.assertEqual(update["ctl"]["epoch_delta"], 1)
        self.sync.sec_on = 1
        self.sync.observe(self.candidate(100, 0, 10), None)
        self.assertEqual(self.sync.state[3].tried, 0)
        self.sync.observe(self.candidate(100, 1, 11, sync_applied=1), None)
        self.assertEqual((self.sync.state[3].tried, self.sync.state[3].pending), (1, False))

    def test_epoch_move_held_while_the_secondary_move_is_pending(self):
        self.sync.sec_on = 1
        for step, (value, index) in enumerate(lane_run(self.CODE, 0, 0, 8)):
            update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}}
            self.sync.observe(self.candidate(value, index, step), update)
        self.assertEqual((self.sync.state[3].sec_locked, self.sync.state[3].pending), (True, True))
        state = self.sync.state[3]
        state.locked, state.pos = True, 1
        update = {"ctl": {"sync_toggle": 1, "epoch_delta": 0, "sec_delta": [0, 0, 0, 0]}}
        self.sync.observe(dict(disc(100, chunk=8), int_len=4), update)
        self.assertEqual((update["ctl"]["sync_toggle"], state.pos), (1, 1))
        # the applied set ends the move with delta 0, and the next boundary may move again
        self.sync.observe(dict(disc(100, chunk=9), int_len=4, sync_applied=1), update)
        self.assertEqual((update["ctl"]["sync_toggle"], state.pos, state.pending), (0, 1, True))
        self.assertEqual(update["ctl"]["epoch_delta"], 1)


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

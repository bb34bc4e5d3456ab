import unittest

from dv.model.codes import CodeStore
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
        update = {"ctl": {"sync_toggle": 0, "epoch_delta": 0}}
        long_set = disc(-400, chunk=21)
        long_set["int_len"] = 4
        self.assertEqual(self.sync.observe(long_set, update), [])
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2})
        self.assertEqual((self.sync.state[3].pending, self.sync.state[3].sum_p), (True, 0))
        applied = dict(long_set, sym_p=-200, sync_applied=1, chunk=22)
        update = {"ctl": {"sync_toggle": 1, "epoch_delta": 2}}
        records = self.sync.observe(applied, update)
        self.assertEqual(update["ctl"], {"sync_toggle": 1, "epoch_delta": 2})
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

    def test_position_wraps_from_a_larger_value(self):
        self.sync.state[3].pos = 6
        self.feed([100])
        self.assertEqual(self.sync.state[3].pos, 0)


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


if __name__ == "__main__":
    unittest.main()

import unittest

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


if __name__ == "__main__":
    unittest.main()

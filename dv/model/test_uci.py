"""UCI-on-PUSCH placement, validation, extraction and code-block ranges."""

import dataclasses
import pathlib
import struct
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import block, uci  # noqa: E402

RES_BASE, RES_LIMIT = 0x300000, 0x400000
UCI_OUT = 0x3C0000

# Q -> (Qm, layers)
SHAPES = {1: (1, 1), 2: (2, 1), 6: (6, 1), 18: (6, 3), 24: (8, 3), 32: (8, 4)}


def record(data_res, dmrs=(), hopping=False, small_ack=False, reserved=(0, 0), ack=(0, 0), csi1=(0, 0),
           csi2=(0, 0), out_addr=UCI_OUT):
    mask = sum(1 << l for l in dmrs)
    res = list(data_res) + [0] * (uci.SYMBOLS_MAX - len(data_res))
    return uci.UciRecord(len(data_res), hopping, small_ack, mask, res, list(reserved), list(ack), list(csi1),
                         list(csi2), out_addr)


def descriptor(q=2, es=(600,), **fields):
    """Descriptor with code blocks of E es, which holds leading blocks of one E and the rest of another."""
    qm, layers = SHAPES[q]
    c_first = 0 if len(set(es)) == 1 else es.index(es[-1])
    base = dict(zc=16, bg2=1, rv=0, qm=qm, layers=layers, tbcrc24=int(len(es) > 1), kp=144, filler=16, c=len(es),
                c_first=c_first, harq=0, ndi=0, iter_cap=8, ncb=800, e_first=es[0], e_rest=es[-1], deadline=100000,
                sw_tag=0x1234, sb_offset=0, llr_addr=0x500000, out_addr=0x300000, status_addr=0x380000,
                uci_present=1, uci_addr=0x600000)
    base.update(fields)
    return block.Descriptor(**base)


def labels(text):
    """Expected symbol labels written with spaces between REs."""
    return text.split()


def counts_table(plans):
    """{symbol: {class: (m, d)}} leaving out classes that took nothing."""
    table = {}
    for hop in plans:
        for plan in hop:
            taken = {name: step for name, step in plan.counts.items() if step != (0, 0)}
            if taken:
                table[plan.symbol] = taken
    return table


# Four symbols, DMRS on the first
BASIC = dict(data_res=[6, 8, 8, 8], dmrs=[0])


class RecordFormat(unittest.TestCase):
    def test_fields_and_ignored_bits(self):
        words = [0] * 16
        words[0] = 0xC000FFC0 | 13 | 1 << 4 | 1 << 5 | 0x1234 << 16
        words[1] = 0xF000F000 | 7 | 3276 << 16
        words[7] = 0xF000F000 | 4095 | 1 << 16
        words[8] = 11 | 5 << 16
        words[9] = 22 | 33 << 16
        words[10] = 44 | 55 << 16
        words[11] = 66 | 77 << 16
        words[12] = 0x87654320
        words[13] = 0xFFFFFF9A
        words[14] = 0xFFFFFFFF
        words[15] = 0xFFFFFFFF
        found = uci.parse_record(words)
        self.assertEqual((found.symbols, found.hopping, found.small_ack, found.dmrs_mask), (13, True, True, 0x1234))
        self.assertEqual(found.data_res[:2], [7, 3276])
        self.assertEqual(found.data_res[12:], [4095, 1])
        self.assertEqual(found.data_res[2:12], [0] * 10)
        self.assertEqual((found.reserved, found.ack, found.csi1, found.csi2), ([11, 44], [5, 55], [22, 66], [33, 77]))
        self.assertEqual(found.out_addr, 0x9A87654320)
        self.assertEqual(uci.parse_record(struct.pack("<16I", *words)), found)
        self.assertEqual(uci.parse_record(uci.pack_record(found)), found)

    def test_descriptor_words(self):
        self.assertEqual(uci.descriptor_uci([0x12345681, 0xFFFFFF9A]), (True, 0x9A12345680))
        self.assertEqual(uci.descriptor_uci([0x1234567E, 0x01]), (False, 0x0112345640))
        d = descriptor(uci_addr=0x12345678C0)
        self.assertEqual(block.parse_descriptor(block.pack_descriptor(d)), d)
        words = list(struct.unpack("<16I", block.pack_descriptor(d)))
        self.assertEqual(words[14:], [0x345678C1, 0x12])

        # Without UCI the descriptor packs as before
        plain = descriptor(uci_present=0, uci_addr=0)
        self.assertEqual(block.pack_descriptor(plain)[56:], bytes(8))


class Placement(unittest.TestCase):
    def check(self, found_record, expected, counts):
        self.assertEqual(uci.place(found_record), [labels(text) for text in expected])
        self.assertEqual(counts_table(uci.place_counts(found_record)), counts)

    def test_interface_example(self):
        # Worked example of the interface specification, section UCI demultiplexing
        found = record([6, 12, 12, 12], dmrs=[0], reserved=(5, 0), csi1=(8, 0), csi2=(4, 0))
        self.check(found, ["U U U U U U", "A 1 A 1 A 1 A 1 A 1 1 1", "1 2 U 2 U 2 U 2 U U U U", " ".join("U" * 12)],
                   {1: {"R": (5, 2), "1": (7, 1)}, 2: {"1": (1, 12), "2": (4, 2)}})
        self.assertEqual(uci.output_bytes(found, 2), 34)
        first, second = uci.block_ranges(found, 2, [24, 26], llr_addr=0x500000)
        self.assertEqual([(first.start, first.end), (second.start, second.end)], [(0, 58), (58, 84)])
        self.assertEqual([first.beats, second.beats], [range(0, 2), range(1, 3)])

    def test_harq_ack_placed_directly(self):
        # The HARQ-ACK step is floor(8 / 3) = 2, CSI part 1 takes four of the five left, and
        # CSI part 2 takes the last RE of symbol 1 and every other RE of symbol 2
        self.check(record(**BASIC, reserved=(3, 0), csi1=(4, 0), csi2=(5, 0)),
                   ["U U U U U U", "A 1 A 1 A 1 1 2", "2 U 2 U 2 U 2 U", "U U U U U U U U"],
                   {1: {"R": (3, 2), "1": (4, 1), "2": (1, 1)}, 2: {"2": (4, 2)}})

    def test_harq_ack_punctures_csi2(self):
        # CSI part 2 takes the reserved REs too, and its last RE sits alone in symbol 2 at step 8
        self.check(record(**BASIC, small_ack=True, reserved=(3, 0), ack=(2, 0), csi1=(4, 0), csi2=(5, 0)),
                   ["U U U U U U", "A2 1 A2 1 2 1 1 2", "2 U U U U U U U", "U U U U U U U U"],
                   {1: {"R": (3, 2), "1": (4, 1), "2": (4, 1), "A": (2, 1)}, 2: {"2": (1, 8)}})

    def test_harq_ack_punctures_ulsch(self):
        self.check(record(**BASIC, small_ack=True, reserved=(3, 0), ack=(3, 0)),
                   ["U U U U U U", "AU U AU U AU U U U", "U U U U U U U U", "U U U U U U U U"],
                   {1: {"R": (3, 2), "A": (3, 1)}})

    def test_reserved_set_left_whole(self):
        # Reserved REs that HARQ-ACK does not take carry UL-SCH
        self.check(record(**BASIC, small_ack=True, reserved=(3, 0), ack=(1, 0)),
                   ["U U U U U U", "AU U U U U U U U", "U U U U U U U U", "U U U U U U U U"],
                   {1: {"R": (3, 2), "A": (1, 3)}})
        self.check(record(**BASIC, small_ack=True, reserved=(3, 0)),
                   ["U U U U U U", "U U U U U U U U", "U U U U U U U U", "U U U U U U U U"],
                   {1: {"R": (3, 2)}})

    def test_class_ends_at_symbol_end(self):
        # CSI part 1 fills symbol 1 exactly, so CSI part 2 skips it
        self.check(record([4, 4, 4], dmrs=[0], csi1=(4, 0), csi2=(3, 0)),
                   ["U U U U", "1 1 1 1", "2 2 2 U"],
                   {1: {"1": (4, 1)}, 2: {"2": (3, 1)}})
        self.check(record([4, 4, 4], dmrs=[0], reserved=(4, 0), csi1=(4, 0)),
                   ["U U U U", "A A A A", "1 1 1 1"],
                   {1: {"R": (4, 1)}, 2: {"1": (4, 1)}})

    def test_one_re_in_last_symbol(self):
        self.check(record([4, 5, 5], dmrs=[0], reserved=(6, 0)),
                   ["U U U U", "A A A A A", "A U U U U"],
                   {1: {"R": (5, 1)}, 2: {"R": (1, 5)}})
        self.check(record([4, 3, 7], dmrs=[0], csi1=(1, 0), csi2=(3, 0)),
                   ["U U U U", "1 2 2", "2 U U U U U U"],
                   {1: {"1": (1, 3), "2": (2, 1)}, 2: {"2": (1, 7)}})

    def test_step_floor(self):
        # Remaining 3 of 11 gives step 3, so RE 9 and 10 are left
        self.check(record([2, 11], dmrs=[0], csi2=(3, 0)),
                   ["U U", "2 U U 2 U U 2 U U U U"],
                   {1: {"2": (3, 3)}})

    def test_hopping(self):
        found = record([4] * 6, dmrs=[0, 3], hopping=True, reserved=(2, 1), csi1=(2, 3), csi2=(1, 2))
        self.check(found, ["U U U U", "A 1 A 1", "2 U U U", "U U U U", "A 1 1 1", "2 U 2 U"],
                   {1: {"R": (2, 2), "1": (2, 1)}, 2: {"2": (1, 4)}, 4: {"R": (1, 4), "1": (3, 1)}, 5: {"2": (2, 2)}})
        hops = [[(plan.hop, plan.symbol) for plan in hop] for hop in uci.place_counts(found)]
        self.assertEqual(hops, [[(0, 0), (0, 1), (0, 2)], [(1, 3), (1, 4), (1, 5)]])

    def test_hopping_odd_symbol_count(self):
        # Hop 1 starts at floor(5 / 2) = 2, and its l1 is symbol 3
        self.check(record([3] * 5, dmrs=[0, 2], hopping=True, reserved=(3, 2), csi1=(0, 1)),
                   ["U U U", "A A A", "U U U", "A A 1", "U U U"],
                   {1: {"R": (3, 1)}, 3: {"R": (2, 1), "1": (1, 1)}})

    def test_no_dmrs_in_hop(self):
        # Without a DMRS symbol there is no l1, but CSI starts at the first symbol
        self.check(record([4, 4], csi1=(2, 0), csi2=(3, 0)),
                   ["1 2 1 2", "2 U U U"],
                   {0: {"1": (2, 2), "2": (2, 1)}, 1: {"2": (1, 4)}})

    def test_double_symbol_dmrs_with_data(self):
        # DMRS symbols 1 and 2 carry two data REs each, which stay UL-SCH; l1 is symbol 3
        self.check(record([4, 2, 2, 4, 4, 4], dmrs=[1, 2], reserved=(5, 0), csi1=(3, 0), csi2=(4, 0)),
                   ["1 1 1 2", "U U", "U U", "A A A A", "A 2 2 2", "U U U U"],
                   {0: {"1": (3, 1), "2": (1, 1)}, 3: {"R": (4, 1)}, 4: {"R": (1, 4), "2": (3, 1)}})

    def test_two_dmrs_groups(self):
        # The second group takes no part in l1, and the reserved class skips its symbol
        found = record([3] * 12, dmrs=[2, 9], reserved=(19, 0), csi1=(2, 0), csi2=(4, 0))
        self.check(found, ["1 1 2", "2 2 2", "U U U"] + ["A A A"] * 6 + ["U U U", "A U U", "U U U"],
                   {0: {"1": (2, 1), "2": (1, 1)}, 1: {"2": (3, 1)}, 10: {"R": (1, 3)}}
                   | {l: {"R": (3, 1)} for l in range(3, 9)})

    def test_dmrs_at_hop_end(self):
        # A DMRS symbol that ends its hop leaves no l1, so only CSI can go there
        self.check(record([2, 2, 2, 2], dmrs=[1, 3], hopping=True, csi1=(1, 0), csi2=(0, 1)),
                   ["1 U", "U U", "2 U", "U U"],
                   {0: {"1": (1, 2)}, 2: {"2": (1, 2)}})

    def test_empty_symbols(self):
        # A symbol without data REs is skipped, and so is the record without UCI
        self.check(record([2, 0, 3], dmrs=[0], reserved=(2, 0)),
                   ["U U", "", "A A U"],
                   {2: {"R": (2, 1)}})
        self.check(record([2, 3], dmrs=[0]), ["U U", "U U U"], {})

    def test_placement_that_does_not_fit(self):
        with self.assertRaises(ValueError):
            uci.place(record([2, 3], dmrs=[0], reserved=(4, 0)))


def hop_tables(plans):
    """Per hop, {symbol: {class: (m, d)}} leaving out classes that took nothing."""
    return [counts_table([hop]) for hop in plans]


def grid_values(found, q):
    """A grid whose LLRs count up from -31, wrapping, so that each byte tells where it came from."""
    return (np.arange(q * found.grid_res()) % 63 - 31).astype(np.int8)


def re_bytes(found, grid, q, symbol, re):
    offset = q * (sum(found.data_res[:symbol]) + re)
    return list(grid[offset:offset + q])


# N = 4 with hopping, DMRS in symbols 0 and 2, and a hop 0 whose only UCI symbol has 4 REs
SHORT_HOP = dict(data_res=[12, 4, 12, 12], dmrs=[0, 2], hopping=True)
# N = 5 with hopping: hop 0 is symbols 0 and 1, hop 1 symbols 2 to 4
ODD = dict(data_res=[6, 3, 6, 6, 6], dmrs=[0, 2], hopping=True)


class Spill(unittest.TestCase):
    """Hop-0 counts that run past the hop boundary, worked by hand."""

    def check(self, found, expected, tables, q, es, output):
        self.assertEqual(uci.place(found), [labels(text) for text in expected])
        self.assertEqual(hop_tables(uci.place_counts(found)), tables)
        self.assertTrue(uci.fits(found))
        self.assertTrue(uci.placement_fits(found))
        d = descriptor(q=q, es=es)
        self.assertEqual(uci.validate(d, dataclasses.replace(found, out_addr=RES_BASE), RES_BASE, RES_LIMIT),
                         uci.ERR_NONE)
        grid = grid_values(found, q)
        streams, out = uci.extract(found, grid.tobytes(), q, list(es))
        expected_out = []
        for symbol, re in output:
            expected_out += [0] * q if re is None else re_bytes(found, grid, q, symbol, re)
        self.assertEqual(list(np.frombuffer(out, dtype=np.int8)), expected_out)
        self.assertEqual(len(out), uci.output_bytes(found, q))
        self.assertEqual(sum(len(s) for s in streams), sum(es))

    def test_interface_example(self):
        # Second worked example of the interface specification, section UCI demultiplexing
        found = record(**SHORT_HOP, csi1=(5, 5))
        self.check(found, [" ".join("U" * 12), "1 1 1 1", " ".join("U" * 12), "1 1 U 1 U 1 U 1 U 1 U U"],
                   [{1: {"1": (4, 1)}, 3: {"1": (1, 12)}}, {3: {"1": (5, 2)}}], 2, (60,),
                   [(1, 0), (1, 1), (1, 2), (1, 3), (3, 0), (3, 1), (3, 3), (3, 5), (3, 7), (3, 9)])
        hops = [[plan.symbol for plan in hop] for hop in uci.place_counts(found)]
        self.assertEqual(hops, [[0, 1, 2, 3], [2, 3]])

    def test_output_follows_the_counts(self):
        # Hop 0 spills two REs (d = 6) and its RE 6 lies after hop 1's REs 1, 3 and 5, yet comes first
        found = record(**SHORT_HOP, csi1=(6, 5))
        self.check(found, [" ".join("U" * 12), "1 1 1 1", " ".join("U" * 12), "1 1 U 1 U 1 1 U 1 U 1 U"],
                   [{1: {"1": (4, 1)}, 3: {"1": (2, 6)}}, {3: {"1": (5, 2)}}], 2, (58,),
                   [(1, 0), (1, 1), (1, 2), (1, 3), (3, 0), (3, 6), (3, 1), (3, 3), (3, 5), (3, 8), (3, 10)])

    def test_csi2_spills(self):
        found = record(**SHORT_HOP, csi2=(6, 2))
        self.check(found, [" ".join("U" * 12), "2 2 2 2", " ".join("U" * 12), "2 2 U U U U 2 2 U U U U"],
                   [{1: {"2": (4, 1)}, 3: {"2": (2, 6)}}, {3: {"2": (2, 5)}}], 2, (64,),
                   [(1, 0), (1, 1), (1, 2), (1, 3), (3, 0), (3, 6), (3, 1), (3, 7)])

    def test_every_class_spills_odd_symbol_count(self):
        # HARQ-ACK (bit 5 clear) takes all of symbol 1 and RE 0 of symbol 3, and hop 1 takes REs 1 and 3 of
        # the five left. CSI part 1 of hop 0 finds symbol 1 full and takes the three REs left in symbol 3,
        # hop 1 takes REs 0 and 3 of symbol 4, and CSI part 2 of hop 0 ends up in symbol 4 as well
        found = record(**ODD, reserved=(4, 2), csi1=(3, 2), csi2=(1, 0))
        self.check(found, ["U U U U U U", "A A A", "U U U U U U", "A A 1 A 1 1", "1 2 U 1 U U"],
                   [{1: {"R": (3, 1)}, 3: {"R": (1, 6), "1": (3, 1)}, 4: {"2": (1, 4)}},
                    {3: {"R": (2, 2)}, 4: {"1": (2, 3)}}], 2, (30,),
                   [(1, 0), (1, 1), (1, 2), (3, 0), (3, 1), (3, 3), (3, 2), (3, 4), (3, 5), (4, 0), (4, 3), (4, 1)])

    def test_harq_ack_over_spilled_reserved_set(self):
        # The reserved set is that of the case above. HARQ-ACK of hop 0 takes symbol 1 and the spilled
        # reserved RE 0 of symbol 3, so hop 1's HARQ-ACK counts only REs 1 and 3 there and takes RE 1.
        # CSI part 2 with bit 5 set goes onto reserved REs 0 and 1 of symbol 1, which HARQ-ACK punctures
        found = record(**ODD, small_ack=True, reserved=(4, 2), ack=(4, 1), csi1=(3, 2), csi2=(2, 0))
        self.check(found, ["U U U U U U", "A2 A2 AU", "U U U U U U", "AU AU 1 U 1 1", "1 U U 1 U U"],
                   [{1: {"R": (3, 1), "2": (2, 1), "A": (3, 1)}, 3: {"R": (1, 6), "1": (3, 1), "A": (1, 3)}},
                    {3: {"R": (2, 2), "A": (1, 2)}, 4: {"1": (2, 3)}}], 2, (40,),
                   [(1, 0), (1, 1), (1, 2), (3, 0), (3, 1), (3, 2), (3, 4), (3, 5), (4, 0), (4, 3),
                    (1, None), (1, None)])

    def test_cursor_carries_hop_zero(self):
        # Block 0 ends at RE 2 of DMRS symbol 2, so the walk resumes in hop 1 with hop 0's spilled
        # CSI part 1 RE still to come
        found = record(**SHORT_HOP, csi1=(5, 5))
        ranges = uci.block_ranges(found, 2, [30, 30])
        zero = {"R": 0, "1": 0, "2": 0, "A": 0}
        self.assertEqual(ranges[0].cursor, uci.Cursor(1, 2, 3, 38, dict(zero, **{"1": 5}), dict(zero, **{"1": 1})))
        self.assertEqual(uci.output_owners(found, 2, [30, 30]), [0] * 4 + [1] * 6)

    def test_hop_one_without_room(self):
        # Hop 0's spill leaves hop 1 one RE short
        self.assertFalse(uci.fits(record(**SHORT_HOP, csi1=(5, 12))))
        self.assertFalse(uci.placement_fits(record(**SHORT_HOP, csi1=(5, 12))))
        self.assertTrue(uci.fits(record(**SHORT_HOP, csi1=(5, 11))))


class FitConditions(unittest.TestCase):
    """The closed-form UCI_FIT conditions against the placement running out of symbols, and against the
    transcription of the standard, over records small enough that every edge is met often."""

    def test_sweep(self):
        import uci_standard as standard
        rng = np.random.default_rng(2027)
        outcomes = {True: 0, False: 0}
        spilled = 0
        disagree = []
        for _ in range(10000):
            symbols = int(rng.integers(1, 9))
            hopping = bool(symbols >= 2 and rng.random() < 0.8)
            dmrs = [l for l in range(symbols) if rng.random() < 0.3]
            data_res = [int(rng.integers(0, 7)) for _ in range(symbols)]
            small_ack = bool(rng.random() < 0.5)
            found = record(data_res, dmrs=dmrs, hopping=hopping, small_ack=small_ack)
            capable = sum(found.capable(l) for l in range(symbols))
            for hop in range(2 if hopping else 1):
                for name in ("reserved", "csi1", "csi2"):
                    if rng.random() < 0.6:
                        getattr(found, name)[hop] = int(rng.integers(0, capable // 2 + 2))
                if small_ack:
                    found.ack[hop] = int(rng.integers(0, found.reserved[hop] + 2))
            closed = uci.fits(found)
            placed = uci.placement_fits(found)
            fields = standard.decode(struct.unpack("<16I", uci.pack_record(found)))
            try:
                standard.place(fields)
                transcribed = True
            except ValueError:
                transcribed = False
            # Condition 7 asks A <= R of each hop, which is more than placing HARQ-ACK needs
            if small_ack and any(found.ack[h] > found.reserved[h] for h in range(2)):
                placed = transcribed = False
            if not closed == placed == transcribed:
                disagree.append((found, closed, placed, transcribed))
            outcomes[closed] += 1
            if placed and hopping:
                _, _, owner = uci._placement(found)
                spilled += any(l >= symbols // 2 and 0 in hops.values() for (l, _), hops in owner.items())
        self.assertEqual(disagree[:3], [])
        self.assertGreater(min(outcomes.values()), 2000)
        self.assertGreater(spilled, 200)


class CountsAgainstSets(unittest.TestCase):
    """place works on sets of REs and place_counts on counts alone; over random records they must agree."""

    def test_sweep(self):
        rng = np.random.default_rng(7)
        checked = 0
        while checked < 300:
            found = random_record(rng)
            if uci.ulsch_res(found):
                self.assertEqual(uci.validate(descriptor(es=(2 * uci.ulsch_res(found),)), dataclasses.replace(
                    found, out_addr=RES_BASE), RES_BASE, RES_LIMIT), uci.ERR_NONE)
            grid = uci.place(found)
            for hop in uci.place_counts(found):
                for plan in hop:
                    row = grid[plan.symbol]
                    taken = {
                        "1": row.count(uci.CSI1),
                        "2": sum(label in uci.CSI2_LABELS for label in row),
                        "A": row.count(uci.ACK_ON_ULSCH) + row.count(uci.ACK_ON_CSI2),
                    }
                    self.assertEqual(plan.counts["1"][0], taken["1"])
                    self.assertEqual(plan.counts["2"][0], taken["2"])
                    if found.small_ack:
                        self.assertEqual(plan.counts["A"][0], taken["A"])
                    else:
                        self.assertEqual(plan.counts["R"][0], row.count(uci.ACK))
                    for name, (m, d) in plan.counts.items():
                        self.assertEqual(m == 0, d == 0)
            totals = {label: sum(row.count(label) for row in grid) for label in ("A", "AU", "A2", "1", "2")}
            harq = totals["AU"] + totals["A2"] if found.small_ack else totals["A"]
            self.assertEqual(harq, sum(found.harq_res(h) for h in range(2)))
            self.assertEqual(totals["1"], sum(found.csi1))
            self.assertEqual(totals["2"] + totals["A2"], sum(found.csi2))
            checked += 1


def random_record(rng):
    symbols = int(rng.integers(1, 15))
    hopping = bool(symbols >= 2 and rng.random() < 0.4)
    dmrs = [l for l in range(symbols) if rng.random() < 0.25]
    data_res = [int(rng.integers(0, 12)) for _ in range(symbols)]
    small_ack = bool(rng.random() < 0.5)
    found = record(data_res, dmrs=dmrs, hopping=hopping, small_ack=small_ack)
    for hop, (start, end) in enumerate(found.hops()):
        capable = sum(found.capable(l) for l in range(start, end))
        l1 = found.first_after_dmrs(start, end)
        from_l1 = 0 if l1 is None else sum(found.capable(l) for l in range(l1, end))
        found.reserved[hop] = int(rng.integers(0, from_l1 + 1))
        if small_ack:
            found.ack[hop] = int(rng.integers(0, found.reserved[hop] + 1))
        found.csi1[hop] = int(rng.integers(0, capable - found.reserved[hop] + 1))
        left = capable - found.csi1[hop] - (0 if small_ack else found.reserved[hop])
        found.csi2[hop] = int(rng.integers(0, left + 1))
    return found


def balanced(found, res=300):
    """The record with symbol 0 sized so that UL-SCH takes res REs."""
    found = dataclasses.replace(found, data_res=list(found.data_res))
    found.data_res[0] += res - uci.ulsch_res(found)
    return found


class Validation(unittest.TestCase):
    # Capable REs 100 + 100 + 30, and symbol 0 sized so that UL-SCH takes 300 REs (E = 600 at Q = 2)
    def record(self, capable=(100, 100, 30), **fields):
        found = record([0] + list(capable), dmrs=[0], **fields)
        found.data_res[0] = 300 - uci.ulsch_res(found)
        self.assertTrue(0 <= found.data_res[0] <= uci.RE_MAX)
        return found

    def code(self, found, d=None, res=(RES_BASE, RES_LIMIT)):
        return uci.validate(descriptor() if d is None else d, found, *res)

    def test_accepted(self):
        self.assertEqual(self.code(self.record(reserved=(10, 0), csi1=(10, 0), csi2=(10, 0))), uci.ERR_NONE)

    def test_range(self):
        base = self.record(reserved=(10, 0))
        for symbols, code in ((0, uci.ERR_UCI_RANGE), (15, uci.ERR_UCI_RANGE), (4, uci.ERR_NONE)):
            self.assertEqual(self.code(dataclasses.replace(base, symbols=symbols)), code, symbols)

        # Data REs of one symbol
        fine = record([3276, 0], dmrs=[0])
        self.assertEqual(self.code(fine, descriptor(es=(2 * 3276,))), uci.ERR_NONE)
        over = record([3277, 0], dmrs=[0])
        self.assertEqual(self.code(over, descriptor(es=(2 * 3277,))), uci.ERR_UCI_RANGE)
        fine.data_res[5] = 4095
        self.assertEqual(self.code(fine, descriptor(es=(2 * 3276,))), uci.ERR_NONE)
        fine = record([1] * 13 + [3276])
        self.assertEqual(self.code(fine, descriptor(es=(2 * 3289,))), uci.ERR_NONE)
        fine.data_res[13] = 3277
        self.assertEqual(self.code(fine, descriptor(es=(2 * 3290,))), uci.ERR_UCI_RANGE)

        # Hopping needs two symbols
        one = record([300], hopping=True)
        self.assertEqual(self.code(one), uci.ERR_UCI_RANGE)
        self.assertEqual(self.code(dataclasses.replace(one, hopping=False)), uci.ERR_NONE)
        self.assertEqual(self.code(record([150, 150], hopping=True)), uci.ERR_NONE)

        # Hop-1 counts without hopping, and A with bit 5 clear
        for field in ("reserved", "ack", "csi1", "csi2"):
            found = self.record(small_ack=True)
            getattr(found, field)[1] = 1
            self.assertEqual(self.code(found), uci.ERR_UCI_RANGE, field)
        self.assertEqual(self.code(self.record(reserved=(4, 0), ack=(1, 0))), uci.ERR_UCI_RANGE)
        self.assertEqual(self.code(self.record(small_ack=True, reserved=(4, 0), ack=(1, 0))), uci.ERR_NONE)
        two = balanced(record([100, 50, 100, 50], dmrs=[0, 2], hopping=True, reserved=(2, 2), ack=(0, 1)))
        self.assertEqual(self.code(two), uci.ERR_UCI_RANGE)
        self.assertEqual(self.code(balanced(dataclasses.replace(two, small_ack=True))), uci.ERR_NONE)

    def test_fit_each_class(self):
        # 230 capable REs from l1 = lcsi = 1
        edges = [
            dict(reserved=(230, 0)),
            dict(reserved=(30, 0), csi1=(200, 0)),
            dict(reserved=(30, 0), csi1=(100, 0), csi2=(100, 0)),
            dict(small_ack=True, reserved=(30, 0), csi1=(200, 0), csi2=(30, 0), ack=(30, 0)),
            dict(small_ack=True, reserved=(230, 0), csi2=(230, 0), ack=(230, 0)),
        ]
        for fields in edges:
            self.assertEqual(self.code(self.record(**fields)), uci.ERR_NONE, fields)
            for name in ("reserved", "csi1", "csi2", "ack"):
                if name in fields and (name != "ack" or fields[name][0] == fields["reserved"][0]):
                    over = dict(fields, **{name: (fields[name][0] + 1, 0)})
                    self.assertEqual(self.code(self.record(**over)), uci.ERR_UCI_FIT, over)

        # Bit 5 set lets CSI part 2 onto the reserved REs, bit 5 clear does not
        self.assertEqual(self.code(self.record(reserved=(30, 0), csi2=(201, 0))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(self.record(small_ack=True, reserved=(30, 0), csi2=(230, 0))), uci.ERR_NONE)

    def test_fit_from_l1(self):
        # Symbol 1 is capable but ahead of the DMRS symbol, so the reserved class has only symbol 3
        found = record([40, 0, 100, 30], dmrs=[2], reserved=(30, 0), csi1=(40, 0))
        found.data_res[0] = 40
        found.data_res[2] = 300 - uci.ulsch_res(found) + 100
        self.assertEqual(self.code(found), uci.ERR_NONE)
        self.assertEqual(self.code(dataclasses.replace(found, reserved=[31, 0], csi1=[39, 0])), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(record([290, 10], dmrs=[1])), uci.ERR_NONE)
        self.assertEqual(self.code(record([290, 10], dmrs=[1], reserved=(1, 0), csi1=(1, 0))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(record([302], reserved=(1, 0), csi1=(1, 0))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(record([302], csi1=(1, 0), csi2=(1, 0))), uci.ERR_NONE)

    def test_fit_hop_one(self):
        def hopped(**fields):
            found = record([0, 100, 0, 100], dmrs=[0, 2], hopping=True, **fields)
            found.data_res[0] = 300 - uci.ulsch_res(found)
            return found
        self.assertEqual(self.code(hopped(reserved=(100, 100))), uci.ERR_NONE)
        self.assertEqual(self.code(hopped(reserved=(0, 101))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(hopped(reserved=(0, 60), csi1=(0, 40), csi2=(100, 0))), uci.ERR_NONE)
        self.assertEqual(self.code(hopped(reserved=(0, 60), csi1=(0, 41))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(hopped(reserved=(0, 60), csi1=(0, 20), csi2=(0, 21))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(hopped(small_ack=True, reserved=(0, 60), ack=(0, 61))), uci.ERR_UCI_FIT)

    def test_ulsch_count(self):
        found = self.record(reserved=(10, 0), csi1=(10, 0), csi2=(10, 0))
        self.assertEqual(self.code(found, descriptor(es=(602,))), uci.ERR_UCI_ULSCH)
        self.assertEqual(self.code(found, descriptor(es=(598,))), uci.ERR_UCI_ULSCH)
        self.assertEqual(self.code(found, descriptor(es=(200, 400))), uci.ERR_NONE)
        self.assertEqual(self.code(found, descriptor(es=(200, 200, 200))), uci.ERR_NONE)

        # With bit 5 set the reserved REs stay UL-SCH REs
        small = dataclasses.replace(found, small_ack=True, ack=[10, 0])
        self.assertEqual(uci.ulsch_res(small), 310)
        self.assertEqual(self.code(small), uci.ERR_UCI_ULSCH)
        self.assertEqual(self.code(small, descriptor(es=(620,))), uci.ERR_NONE)

        # Q of 18 takes 300 REs in E of 5400
        self.assertEqual(self.code(found, descriptor(q=18, es=(5400,))), uci.ERR_NONE)
        self.assertEqual(self.code(found, descriptor(q=18, es=(5418,))), uci.ERR_UCI_ULSCH)

    def test_output_range(self):
        found = self.record(reserved=(12, 0), csi1=(10, 0), csi2=(10, 0))
        total = 2 * 32
        self.assertEqual(uci.output_bytes(found, 2), total)
        cases = [
            (RES_BASE, uci.ERR_NONE), (RES_LIMIT - total, uci.ERR_NONE),
            (RES_LIMIT - total + 32, uci.ERR_UCI_OUT_RANGE),
            (RES_BASE - 32, uci.ERR_UCI_OUT_RANGE), (RES_BASE + 16, uci.ERR_UCI_OUT_RANGE),
            (RES_BASE + 1, uci.ERR_UCI_OUT_RANGE), (RES_LIMIT, uci.ERR_UCI_OUT_RANGE),
        ]
        for address, code in cases:
            self.assertEqual(self.code(dataclasses.replace(found, out_addr=address)), code, hex(address))

        # With bit 5 set T counts A, not the reserved REs, so 68 bytes fit where 84 would not
        small = balanced(dataclasses.replace(found, small_ack=True, ack=[4, 0], csi2=[20, 0], out_addr=RES_LIMIT - 64))
        self.assertEqual(uci.output_bytes(small, 2), 68)
        self.assertEqual(self.code(small), uci.ERR_UCI_OUT_RANGE)
        self.assertEqual(self.code(small, res=(RES_BASE, RES_LIMIT + 16)), uci.ERR_NONE)
        self.assertEqual(self.code(small, res=(RES_BASE, RES_LIMIT + 3)), uci.ERR_UCI_OUT_RANGE)

    def test_order_among_uci_rules(self):
        found = self.record(reserved=(231, 0), csi1=(10, 0))
        self.assertEqual(self.code(dataclasses.replace(found, symbols=15)), uci.ERR_UCI_RANGE)
        self.assertEqual(self.code(found, descriptor(es=(2,))), uci.ERR_UCI_FIT)
        self.assertEqual(self.code(dataclasses.replace(self.record(), out_addr=1), descriptor(es=(2,))),
                         uci.ERR_UCI_ULSCH)
        self.assertEqual(self.code(found, descriptor(c=0, es=(2,))), uci.ERR_NO_ULSCH)


class BlockValidation(unittest.TestCase):
    SNAP = dict(scale=0, sb_format=0, sb_base=0x100000, sb_limit=0x200000, res_base=RES_BASE, res_limit=RES_LIMIT)

    def code(self, d, found, read_error=False):
        return block.validate(d, self.SNAP, 100, block.HORIZON_RESET, (), found, read_error)

    def test_order(self):
        good = record([0, 100, 100, 30], dmrs=[0], reserved=(10, 0), csi1=(10, 0), csi2=(10, 0))
        good.data_res[0] = 300 - uci.ulsch_res(good)
        bad = dataclasses.replace(good, symbols=0)
        self.assertEqual(self.code(descriptor(), good), block.ERR_NONE)
        cases = [
            (descriptor(zc=17, c=0), bad, True, block.ERR_UCI_READ),
            (descriptor(zc=17, c=0), bad, False, block.ERR_NO_ULSCH),
            (descriptor(c=0, iter_cap=0), good, False, block.ERR_NO_ULSCH),
            (descriptor(uci_present=0, c=0), good, True, block.ERR_SIZE),
            (descriptor(zc=17), bad, False, block.ERR_GRAPH),
            (descriptor(iter_cap=0), bad, False, block.ERR_ITER),
            (descriptor(status_addr=RES_BASE - 8), bad, False, block.ERR_RESULT_RANGE),
            (descriptor(deadline=100), bad, False, block.ERR_DEADLINE_RANGE),
            (descriptor(), bad, False, block.ERR_UCI_RANGE),
            (descriptor(uci_present=0), bad, True, block.ERR_NONE),
            (descriptor(), dataclasses.replace(good, csi1=[221, 0]), False, block.ERR_UCI_FIT),
            (descriptor(), dataclasses.replace(good, csi1=[220, 0], csi2=[0, 0]), False, block.ERR_UCI_ULSCH),
            (descriptor(es=(598,)), good, False, block.ERR_UCI_ULSCH),
            (descriptor(), dataclasses.replace(good, out_addr=RES_LIMIT), False, block.ERR_UCI_OUT_RANGE),
        ]
        for d, found, read_error, code in cases:
            self.assertEqual(self.code(d, found, read_error), code, (d, found, read_error))

    def test_rejections_in_the_block(self):
        model = block.Block("small")
        base = 0x1000 + 0x80 * 2
        settings = {0x08: 0x10000, 0x10: 8, 0x20: 0x20000, 0x28: 8, 0x38: 0x100000, 0x40: 0x200000,
                    0x48: RES_BASE, 0x50: RES_LIMIT}
        for offset, value in settings.items():
            model.write_reg(base + offset, value)
        model.write_reg(base, 1)
        model.write_reg(block.REG_CTRL, 1)
        found = record([300, 10], dmrs=[0], reserved=(1, 0), csi1=(10, 0))
        model.memory.write(0x600000, uci.pack_record(found))

        for slot, (d, events, code) in enumerate([
                (descriptor(), {}, block.ERR_UCI_FIT),
                (descriptor(), {("uci_read", 2, 1): True}, block.ERR_UCI_READ),
                (descriptor(c=0), {}, block.ERR_NO_ULSCH)]):
            model.memory.write(0x10000 + block.DESC_BYTES * slot, block.pack_descriptor(d))
            model.write_reg(base + 0x14, slot + 1)
            done = model.run(cycle=100, events=events)
            self.assertEqual((done[0].rejected, done[0].error), (True, code))

        # Accepted, the job decodes its all-zero grid to a failed code block and has no UCI RE to write
        model.memory.write(0x600000, uci.pack_record(record([290, 10], dmrs=[0])))
        model.memory.write(0x10000 + block.DESC_BYTES * 3, block.pack_descriptor(descriptor()))
        model.write_reg(base + 0x14, 4)
        done = model.run(cycle=100)
        self.assertEqual((done[0].rejected, done[0].error, done[0].uci_present, done[0].uci_complete),
                         (False, block.ERR_CB_FAIL, True, True))
        self.assertEqual(struct.unpack("<8I", done[0].pack()[0])[1] >> 4 & 3, 3)


class Extraction(unittest.TestCase):
    SMALL = dict(BASIC, small_ack=True, reserved=(3, 0), ack=(2, 0), csi1=(4, 0), csi2=(5, 0))

    def test_by_hand(self):
        # Q = 1, LLR i is i - 20; HARQ-ACK sits at 6 and 8 over CSI part 2
        found = record(**self.SMALL)
        grid = np.arange(30) - 20
        streams, out = uci.extract(found, grid.astype(np.int8).tobytes(), 1, [10, 11])
        self.assertEqual([list(s) for s in streams],
                         [[-20, -19, -18, -17, -16, -15, -5, -4, -3, -2], [-1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9]])
        self.assertEqual(list(np.frombuffer(out, dtype=np.int8)),
                         [-14, -12] + [-13, -11, -9, -8] + [0, 0, -10, -7, -6])

    def test_punctured_ulsch(self):
        # Q = 2 and HARQ-ACK over UL-SCH REs 0, 2 and 4 of symbol 1
        found = record(**BASIC, small_ack=True, reserved=(3, 0), ack=(3, 0))
        grid = (np.arange(60) % 50 - 25).astype(np.int8)
        streams, out = uci.extract(found, grid.tobytes(), 2, [60])
        expected = list(grid[:12]) + [0, 0] + list(grid[14:16]) + [0, 0] + list(grid[18:20]) + [0, 0] + list(grid[22:])
        self.assertEqual(list(streams[0]), expected)
        self.assertEqual(list(np.frombuffer(out, dtype=np.int8)),
                         list(grid[12:14]) + list(grid[16:18]) + list(grid[20:22]))

    def test_hopping_order(self):
        # HARQ-ACK of hop 0 then hop 1, then CSI part 1, then CSI part 2
        found = record([4] * 6, dmrs=[0, 3], hopping=True, reserved=(2, 1), csi1=(2, 3), csi2=(1, 2))
        grid = np.arange(24).astype(np.int8)
        streams, out = uci.extract(found, grid.tobytes(), 1, [6, 7])
        self.assertEqual(list(out), [4, 6, 16] + [5, 7, 17, 18, 19] + [8, 20, 22])
        self.assertEqual([list(s) for s in streams], [[0, 1, 2, 3, 9, 10], [11, 12, 13, 14, 15, 21, 23]])

    def test_each_q(self):
        # Expected bytes come from the hand-worked labels of the punctured CSI part 2 case
        hand = [labels(text) for text in ["U U U U U U", "A2 1 A2 1 2 1 1 2", "2 U U U U U U U", "U U U U U U U U"]]
        found = record(**self.SMALL)
        rng = np.random.default_rng(3)
        for q in SHAPES:
            with self.subTest(q=q):
                grid = rng.integers(-31, 32, q * 30).astype(np.int8)
                res = [label for row in hand for label in row]
                parts = {label: [] for label in ("U", "A", "1", "2")}
                for n, label in enumerate(res):
                    values = list(grid[n * q:(n + 1) * q])
                    if label == "A2":
                        parts["A"] += values
                        parts["2"] += [0] * q
                    else:
                        parts[label] += values
                streams, out = uci.extract(found, grid.tobytes(), q, [12 * q, 9 * q])
                self.assertEqual([len(s) for s in streams], [12 * q, 9 * q])
                self.assertEqual(list(np.concatenate(streams)), parts["U"])
                self.assertEqual(list(np.frombuffer(out, dtype=np.int8)), parts["A"] + parts["1"] + parts["2"])
                self.assertEqual(len(out), uci.output_bytes(found, q))
                d = descriptor(q=q, es=(12 * q, 9 * q))
                self.assertEqual(uci.validate(d, dataclasses.replace(found, out_addr=RES_BASE), RES_BASE, RES_LIMIT),
                                 uci.ERR_NONE)

    def test_scaled_grid(self):
        raw = bytes([0x7F, 0x80, 0x05, 0xFB, 0x3E, 0xC1])
        self.assertEqual(list(uci.load_grid(raw, 0)), [31, -31, 5, -5, 31, -31])
        self.assertEqual(list(uci.load_grid(raw, 1)), [31, -31, 3, -2, 31, -31])

    def test_mismatch_raises(self):
        found = record(**self.SMALL)
        with self.assertRaises(ValueError):
            uci.extract(found, bytes(60), 2, [40])
        with self.assertRaises(ValueError):
            uci.extract(found, bytes(40), 2, [42])


class Ranges(unittest.TestCase):
    def test_by_hand_unaligned(self):
        # Q = 6 and the grid starts 20 bytes into its first beat; block 0 ends at symbol 2 RE 4
        found = record(**BASIC, small_ack=True, reserved=(3, 0), ack=(2, 0), csi1=(4, 0), csi2=(5, 0))
        ranges = uci.block_ranges(found, 6, [60, 66], llr_addr=0x500014)
        first, second = ranges
        self.assertEqual((first.start, first.end), (0, 114))
        self.assertEqual(first.ulsch_beats, {0, 1, 3, 4})
        self.assertEqual(first.uci_only_beats, {2})
        self.assertEqual(first.cursor, uci.Cursor(0, 2, 5, 114, {"R": 0, "1": 0, "2": 0, "A": 0}))
        self.assertEqual((second.start, second.end), (114, 180))
        self.assertEqual(second.ulsch_beats, {4, 5, 6})
        self.assertEqual(second.uci_only_beats, set())
        self.assertEqual(second.cursor, uci.Cursor(0, 4, 0, 180, {"R": 0, "1": 0, "2": 0, "A": 0}))

    def test_cursor_counts(self):
        # Block 0 ends at symbol 2 RE 1, ahead of three CSI part 2 REs
        found = record(**BASIC, reserved=(3, 0), csi1=(4, 0), csi2=(5, 0))
        ranges = uci.block_ranges(found, 2, [14, 22])
        self.assertEqual((ranges[0].start, ranges[0].end), (0, 32))
        self.assertEqual(ranges[0].cursor, uci.Cursor(0, 2, 2, 32, {"R": 0, "1": 0, "2": 3, "A": 0}))
        self.assertEqual(ranges[0].ulsch_beats, {0})
        self.assertEqual(ranges[1].ulsch_beats, {1})
        self.assertEqual(ranges[1].uci_only_beats, set())

    def test_trailing_uci_and_hops(self):
        # Block 0 ends ahead of the HARQ-ACK RE of hop 1; the last block runs to the grid's end over CSI part 2
        found = record([4] * 6, dmrs=[0, 3], hopping=True, reserved=(2, 1), csi1=(2, 3), csi2=(1, 2))
        ranges = uci.block_ranges(found, 8, [8 * 11, 8 * 2])
        self.assertEqual((ranges[0].start, ranges[0].end), (0, 128))
        self.assertEqual(ranges[0].cursor, uci.Cursor(1, 4, 0, 128, {"R": 1, "1": 3, "2": 2, "A": 0}))
        self.assertEqual(ranges[0].ulsch_beats, {0, 2, 3})
        self.assertEqual(ranges[0].uci_only_beats, {1})
        self.assertEqual((ranges[1].start, ranges[1].end), (128, 192))
        self.assertEqual(ranges[1].ulsch_beats, {5})
        self.assertEqual(ranges[1].uci_only_beats, {4})

        # A reserved RE that HARQ-ACK leaves counts on in R
        found = record(**BASIC, small_ack=True, reserved=(3, 0), ack=(1, 0))
        ranges = uci.block_ranges(found, 1, [7, 23])
        self.assertEqual(ranges[0].cursor, uci.Cursor(0, 1, 1, 7, {"R": 2, "1": 0, "2": 0, "A": 0}))

    def test_punctured_re_ends_block(self):
        # The last RE of block 0 is HARQ-ACK over UL-SCH, so its range takes it but no beat for it
        found = record([1, 2, 1], dmrs=[0], small_ack=True, reserved=(2, 0), ack=(2, 0))
        self.assertEqual(uci.place(found), [["U"], ["AU", "AU"], ["U"]])
        ranges = uci.block_ranges(found, 32, [64, 64])
        self.assertEqual((ranges[0].start, ranges[0].end), (0, 64))
        self.assertEqual(ranges[0].ulsch_beats, {0})
        self.assertEqual(ranges[0].uci_only_beats, {1})
        self.assertEqual((ranges[1].start, ranges[1].end), (64, 128))
        self.assertEqual(ranges[1].ulsch_beats, {3})
        self.assertEqual(ranges[1].uci_only_beats, {2})

    def test_beats_agree_with_labels(self):
        rng = np.random.default_rng(11)
        for q in SHAPES:
            for _ in range(20):
                found = random_record(rng)
                ulsch = uci.ulsch_res(found)
                if ulsch < 3:
                    continue
                cuts = sorted(int(cut) for cut in rng.choice(np.arange(1, ulsch), size=2, replace=False))
                sizes = [cuts[0], cuts[1] - cuts[0], ulsch - cuts[1]]
                es = [q * size for size in sizes]
                phase = int(rng.integers(0, 32))
                beats = uci.beat_labels(found, q, phase)
                self.assertEqual(len(beats), -(-(phase + q * found.grid_res()) // 32))
                self.assertTrue(all(len(beat) == 32 for beat in beats))
                flat = [label for beat in beats for label in beat]

                ranges = uci.block_ranges(found, q, es, llr_addr=0x1000 + phase)
                self.assertEqual([item.start for item in ranges], [0] + [item.end for item in ranges[:-1]])
                self.assertEqual(ranges[-1].end, q * found.grid_res())
                entries = uci.walk(found, q, es)
                for entry in entries:
                    if entry.block is not None:
                        self.assertTrue(ranges[entry.block].start <= entry.offset < ranges[entry.block].end)
                for item in ranges[:-1]:
                    last = max(entry.offset for entry in entries if entry.block == item.block)
                    self.assertEqual(item.end, last + q)

                for item in ranges:
                    self.assertEqual(item.beats, range((item.start + phase) // 32, (item.end - 1 + phase) // 32 + 1))
                    own, uci_beats = set(), set()
                    for beat in item.beats:
                        first = max(beat * 32, item.start + phase)
                        last = min(beat * 32 + 32, item.end + phase)
                        inside = flat[first:last]
                        if uci.ULSCH in inside:
                            own.add(beat)
                        if any(label != uci.ULSCH for label in inside):
                            uci_beats.add(beat)
                    self.assertEqual(item.ulsch_beats, own)
                    self.assertEqual(item.uci_beats, uci_beats)
                    self.assertEqual(item.uci_only_beats, set(item.beats) - own)


class ReadErrors(unittest.TestCase):
    # Symbol 1 is all CSI part 1 and shares beat 0 with block 0, so block 1's read of beat 0 holds UCI alone
    FOUND = record([2, 2, 2], dmrs=[0], csi1=(2, 0))

    def test_beats(self):
        first, second = uci.block_ranges(self.FOUND, 8, [16, 16], llr_addr=0x40)
        self.assertEqual((first.start, first.end, first.beats), (0, 16, range(0, 1)))
        self.assertEqual((first.ulsch_beats, first.uci_beats, first.uci_only_beats), ({0}, set(), set()))
        self.assertEqual(first.cursor, uci.Cursor(0, 1, 0, 16, {"R": 0, "1": 2, "2": 0, "A": 0}))
        self.assertEqual((second.start, second.end, second.beats), (16, 48, range(0, 2)))
        self.assertEqual((second.ulsch_beats, second.uci_beats, second.uci_only_beats), ({1}, {0}, {0}))

    def test_bytes_of_a_failed_read(self):
        grid = np.arange(1, 49).astype(np.int8)
        streams, out = uci.extract(self.FOUND, grid, 8, [16, 16], read_errors={(1, 0)})
        self.assertEqual([list(stream) for stream in streams], [list(range(1, 17)), list(range(33, 49))])
        self.assertEqual(out, bytes(16))

        streams, out = uci.extract(self.FOUND, grid, 8, [16, 16], read_errors={(0, 0)})
        self.assertEqual([list(stream) for stream in streams], [[0] * 16, list(range(33, 49))])
        self.assertEqual(list(out), list(range(17, 33)))

        # Unaligned by 8 bytes, block 1's second beat holds the last RE of symbol 1 and all of symbol 2
        streams, out = uci.extract(self.FOUND, grid, 8, [16, 16], read_errors={(1, 1)}, llr_addr=0x48)
        self.assertEqual([list(stream) for stream in streams], [list(range(1, 17)), [0] * 16])
        self.assertEqual(list(out), list(range(17, 25)) + [0] * 8)


class Outcomes(unittest.TestCase):
    FOUND = ReadErrors.FOUND
    GRID = np.arange(1, 49).astype(np.int8)

    def outcome(self, **events):
        return uci.outcome(self.FOUND, self.GRID, 8, [16, 16], llr_addr=0x40, **events)

    def test_clean(self):
        found = self.outcome()
        self.assertEqual((found.failed, found.complete, found.unknown), (set(), True, []))
        self.assertEqual(list(found.output), list(range(17, 33)))

    def test_read_errors(self):
        # Block 1's read of beat 0 holds UCI alone, its read of beat 1 UL-SCH alone
        cases = [({(1, 0)}, set(), False), ({(1, 1)}, {1}, True), ({(0, 0)}, {0}, True),
                 ({(0, 0), (1, 0)}, {0}, False)]
        for errors, failed, complete in cases:
            found = self.outcome(read_errors=errors)
            self.assertEqual((found.failed, found.complete), (failed, complete), errors)

    def test_write_error_and_unloaded(self):
        found = self.outcome(write_error=True)
        self.assertEqual((found.failed, found.complete, found.unknown), (set(), False, [(0, 16)]))
        found = self.outcome(unloaded={1})
        self.assertEqual((found.complete, found.unknown), (False, [(0, 16)]))
        found = self.outcome(unloaded={0})
        self.assertEqual((found.complete, found.unknown), (False, []))

    def test_owners(self):
        # Hopping case: HARQ-ACK of symbol 4 lies past block 0's range, and so does all of hop 1's UCI
        found = record([4] * 6, dmrs=[0, 3], hopping=True, reserved=(2, 1), csi1=(2, 3), csi2=(1, 2))
        self.assertEqual(uci.output_owners(found, 8, [8 * 11, 8 * 2]), [0, 0, 1] + [0, 0, 1, 1, 1] + [0, 1, 1])
        result = uci.outcome(found, np.arange(192).astype(np.int8), 8, [8 * 11, 8 * 2], unloaded={1})
        self.assertEqual(result.unknown, [(16, 24), (40, 64), (72, 88)])


class BeatLabels(unittest.TestCase):
    def test_by_hand(self):
        # Q = 18 from byte 30: RE 0 of symbol 1 straddles beats 1 and 2
        found = record([1, 2], dmrs=[0], csi1=(1, 0))
        beats = uci.beat_labels(found, 18, 30)
        self.assertEqual(len(beats), 3)
        self.assertEqual(beats[0], [None] * 30 + ["U"] * 2)
        self.assertEqual(beats[1], ["U"] * 16 + ["1"] * 16)
        self.assertEqual(beats[2], ["1"] * 2 + ["U"] * 18 + [None] * 12)


if __name__ == "__main__":
    unittest.main()

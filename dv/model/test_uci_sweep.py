"""UCI placement of the model against the transcription of the standard, RE by RE."""

import pathlib
import random
import sys
import unittest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import uci_standard as standard  # noqa: E402
from uci_standard import Record  # noqa: E402

SEED = 20261
RECORDS = 320
MAX_RES = 3276
LABELS = {"U", "A", "1", "2", "AU", "A2"}


def per_hop(values):
    return list(values) + [0] * (2 - len(values))


def record(symbols, dmrs, data_res, reserved, ack=(0, 0), csi1=(0, 0), csi2=(0, 0), hopping=False, ack_small=False):
    mask = [l in dmrs for l in range(symbols)]
    return Record(symbols, hopping, ack_small, mask, list(data_res), per_hop(reserved), per_hop(ack), per_hop(csi1),
                  per_hop(csi2))


# Worked by hand from the steps of the standard, one string per symbol
HAND_CASES = [
    (record(4, {0}, [3, 5, 4, 6], [7], [3], [6], [4], ack_small=True),
     ["U U U", "A2 A2 A2 2 U", "U 1 U 1", "1 1 1 1 U U"]),
    (record(3, {0}, [0, 10, 10], [13], [2], [4], [3], ack_small=True),
     ["", "A2 U U 2 U AU 2 U U U", "U 1 1 U 1 1 U U U U"]),
    (record(5, {2}, [4, 4, 3, 5, 5], [6], [0], [3], [4]),
     ["1 1 1 2", "2 2 2 U", "U U U", "A A A A A", "A U U U U"]),
    (record(6, {0, 3}, [0, 6, 6, 0, 6, 6], [2, 1], [0, 0], [3, 0], [0, 7], hopping=True),
     ["", "A 1 1 A 1 U", "U U U U U U", "", "A 2 2 2 2 2", "2 U U 2 U U"]),
]


# Corner records, each named for what it holds
def corner_records():
    full = [3276] * 14
    cases = {
        "reserved_under_csi2": record(6, {0}, [0, 12, 12, 12, 12, 12], [12], [5], [10], [30], ack_small=True),
        "reserved_no_ack": record(5, {0}, [0, 9, 9, 9, 9], [11], [0], [5], [9], ack_small=True),
        "ack_ends_symbol": record(5, {0}, [0, 8, 8, 8, 8], [16], csi1=[8], csi2=[4]),
        "ack_one_in_last": record(5, {0}, [0, 8, 8, 8, 8], [9], csi1=[7], csi2=[7]),
        "csi1_one_in_last": record(4, {1}, [6, 0, 6, 6], [0], csi1=[7], csi2=[4]),
        "csi2_ends_symbol": record(4, {1}, [6, 0, 6, 6], [0], csi1=[4], csi2=[8]),
        "csi_before_dmrs": record(14, {3, 11}, [300] * 14, [20], [2], [400], [900], ack_small=True),
        "double_dmrs_two_groups": record(12, {0, 1, 7, 8}, [0, 0, 24, 24, 24, 24, 24, 0, 0, 24, 24, 24],
                                         [30], [], [50], [60]),
        "dmrs_with_data": record(8, {0, 4}, [138, 275, 276, 275, 138, 276, 275, 276],
                                 [270], [3], [500], [700], ack_small=True),
        "hopping_odd": record(13, {0, 6, 7}, [0, 47, 48, 47, 48, 47, 0, 0, 48, 47, 48, 47, 48],
                              [20, 21], [1, 2], [90, 95], [40, 45], hopping=True, ack_small=True),
        "hopping_ack_wide": record(14, {0, 7}, [0] + [3276] * 6 + [0] + [3276] * 6,
                                   [3276 * 2 + 1, 3276 * 3], [], [5000, 3276], [3276, 1], hopping=True),
        "one_re_symbols": record(4, {0}, [1, 1, 1, 1], [1], [1], [1], [0], ack_small=True),
        "widest": record(14, {2, 11}, full, [3276 * 4 + 7], [3276 * 2], [3276 * 5 - 7], [3276 * 3], ack_small=True),
        "uci_fills_all": record(14, {2, 11}, full, [3276 * 4], [], [3276 * 4], [3276 * 4]),
        "no_ack_start_in_hop0": record(6, {2, 3}, [4, 4, 0, 0, 4, 4], [0, 2], [0, 1], [3, 0], [2, 1], hopping=True,
                                       ack_small=True),
        "ptrs_odd_counts": record(10, {0, 5}, [0, 621, 624, 621, 624, 0, 621, 624, 621, 624],
                                  [311], [101], [1233], [1555], ack_small=True),
    }
    return cases


def fill(sequence, count):
    """REs a class takes in each symbol of `sequence` (symbol, available) when it places `count` in order."""
    taken = {}
    for l, available in sequence:
        if count <= 0:
            break
        taken[l] = min(available, count)
        count -= taken[l]
    return taken


def pick(rng, sequence):
    """A count that fits in `sequence`, often one that ends a symbol exactly or leaves one RE in its last symbol."""
    total = sum(available for _, available in sequence)
    if total == 0:
        return 0
    mode = rng.choices(["zero", "small", "exact", "one", "random", "full"], [12, 10, 25, 20, 23, 10])[0]
    if mode == "zero":
        return 0
    if mode == "small":
        return rng.randint(1, min(3, total))
    if mode == "full":
        return total
    if mode in ("exact", "one"):
        last = rng.randrange(len(sequence))
        before = sum(available for _, available in sequence[:last])
        return before + (sequence[last][1] if mode == "exact" else 1)
    return rng.randint(1, total)


def random_dmrs(rng, start, end):
    """One or two DMRS groups of one or two symbols inside [start, end)."""
    mask = set()
    length = end - start
    first = start + rng.choice([o for o in (0, 0, 0, 1, 2, 3) if o < length])
    size = 2 if rng.random() < 0.35 and first + 1 < end else 1
    mask.update(range(first, first + size))
    if rng.random() < 0.45:
        second = first + size + rng.randint(1, 7)
        if second + size <= end:
            mask.update(range(second, second + size))
    return mask


def random_data_res(rng, symbols, dmrs):
    style = rng.choice(["small", "prbs", "prbs", "random"])
    if style == "small":
        base = rng.randint(1, 40)
    else:
        base = 12 * rng.choice([rng.randint(1, 20), rng.randint(1, 273)])
    ptrs_period = rng.choice([0, 1, 2, 4])
    ptrs_count = rng.randint(1, 2 * max(1, base // 48) + 1)
    data_res = []
    for l in range(symbols):
        if dmrs[l]:
            m = rng.choice([0, 0, base // 2, max(0, base // 2 - rng.randint(0, 3))])
        elif style == "random":
            m = rng.choice([rng.randint(1, MAX_RES), rng.randint(1, 60), 1, MAX_RES])
        else:
            m = base
            if ptrs_period and l % ptrs_period == 0:
                m = max(1, base - ptrs_count)
        data_res.append(min(m, MAX_RES))
    return data_res


def uci_symbols(fields, first, end):
    """(symbol, data REs) of the symbols from `first` to the hop's end that can carry UCI."""
    if first is None:
        return []
    return [(l, fields.data_res[l]) for l in range(first, end) if not fields.dmrs[l] and fields.data_res[l] > 0]


def random_record(rng):
    symbols = rng.randint(1, 14)
    hopping = symbols >= 2 and rng.random() < 0.4
    ack_small = rng.random() < 0.5
    hops = [(0, symbols // 2), (symbols // 2, symbols)] if hopping else [(0, symbols)]
    mask = set()
    for start, end in hops:
        mask |= random_dmrs(rng, start, end)
    dmrs = [l in mask for l in range(symbols)]
    data_res = random_data_res(rng, symbols, dmrs)
    while sum(data_res) == 0:
        data_res = random_data_res(rng, symbols, dmrs)
    fields = Record(symbols, hopping, ack_small, dmrs, data_res, [0, 0], [0, 0], [0, 0], [0, 0])

    # class counts per hop, each within what the hop leaves for it
    for hop, (start, end) in enumerate(hops):
        l_ack = standard.first_after_dmrs(fields, start, end)
        l_csi = standard.first_non_dmrs(fields, start, end)
        ack_sequence = uci_symbols(fields, l_ack, end)
        reserved = pick(rng, ack_sequence)
        taken = fill(ack_sequence, reserved)
        ack = 0
        if ack_small:
            ack = pick(rng, [(l, n) for l, n in taken.items()])
        csi_symbols = uci_symbols(fields, l_csi, end)
        csi1_sequence = [(l, n - taken.get(l, 0)) for l, n in csi_symbols if n > taken.get(l, 0)]
        csi1 = pick(rng, csi1_sequence)
        csi1_taken = fill(csi1_sequence, csi1)
        direct = {} if ack_small else taken
        csi2_sequence = [(l, n - direct.get(l, 0) - csi1_taken.get(l, 0)) for l, n in csi_symbols]
        csi2 = pick(rng, [(l, n) for l, n in csi2_sequence if n > 0])
        fields.reserved[hop], fields.ack[hop], fields.csi1[hop], fields.csi2[hop] = reserved, ack, csi1, csi2

    if hopping and rng.random() < 0.5:
        spill(rng, fields)

    # a PUSCH always carries UL-SCH
    direct = 0 if ack_small else 1
    while ulsch_count(fields) <= 0:
        hop = max(range(len(hops)), key=lambda h: fields.csi2[h] + fields.csi1[h] + direct * fields.reserved[h])
        if fields.csi2[hop]:
            fields.csi2[hop] -= 1
        elif fields.csi1[hop]:
            fields.csi1[hop] -= 1
        else:
            fields.reserved[hop] -= 1
    return fields


def places(fields):
    try:
        standard.place(fields)
    except ValueError:
        return False
    return True


def spill(rng, fields):
    """Moves part of each class's hop-1 count to hop 0 where the standard still places it, so that hop 0's
    counts often run past the hop boundary. The totals stay, so UL-SCH keeps its REs."""
    for name in ("reserved", "csi1", "csi2"):
        counts = getattr(fields, name)
        if not counts[1]:
            continue
        moved = rng.randint(1, counts[1])
        before = (list(fields.reserved), list(fields.ack), list(counts))
        counts[0] += moved
        counts[1] -= moved
        if name == "reserved" and fields.ack_small:
            fields.ack[1] = min(fields.ack[1], fields.reserved[1])
        if not places(fields):
            fields.reserved[:], fields.ack[:] = before[0], before[1]
            counts[:] = before[2]


def ulsch_count(fields):
    """REs of UL-SCH, the punctured ones included."""
    direct = 0 if fields.ack_small else sum(fields.reserved)
    return sum(fields.data_res) - direct - sum(fields.csi1) - sum(fields.csi2)


def conservation(fields, labels):
    """First way labels break the record's counts, or None."""
    if len(labels) != fields.symbols:
        return f"{len(labels)} symbols of labels for {fields.symbols}"
    for l, row in enumerate(labels):
        if len(row) != fields.data_res[l]:
            return f"symbol {l} has {len(row)} labels for {fields.data_res[l]} data REs"
        if not set(row) <= LABELS:
            return f"symbol {l} has labels {sorted(set(row) - LABELS)}"
        if fields.dmrs[l] and set(row) - {"U"}:
            return f"DMRS symbol {l} carries UCI"
    # A hop-0 count may run into hop 1, so only the totals of a class are fixed
    counts = {label: sum(row.count(label) for row in labels) for label in LABELS}
    expect = {"A": 0 if fields.ack_small else sum(fields.reserved),
              "AU+A2": sum(fields.ack) if fields.ack_small else 0,
              "1": sum(fields.csi1), "2+A2": sum(fields.csi2)}
    found = {"A": counts["A"], "AU+A2": counts["AU"] + counts["A2"],
             "1": counts["1"], "2+A2": counts["2"] + counts["A2"]}
    for name in expect:
        if expect[name] != found[name]:
            return f"{found[name]} REs of {name} for {expect[name]}"
    ulsch = sum(row.count("U") + row.count("AU") for row in labels)
    if ulsch != ulsch_count(fields):
        return f"{ulsch} REs of UL-SCH for {ulsch_count(fields)}"
    return None


def runs(row):
    """A symbol's labels with repeats folded, as in U*3 A2 1*2."""
    parts = []
    for label in row:
        if parts and parts[-1][0] == label:
            parts[-1][1] += 1
        else:
            parts.append([label, 1])
    return " ".join(label if count == 1 else f"{label}*{count}" for label, count in parts)


def describe(name, words, fields):
    hops = len(standard.hop_bounds(fields))
    dmrs = [l for l in range(fields.symbols) if fields.dmrs[l]]
    lines = [f"case {name}",
             "  words " + " ".join(f"{word:08x}" for word in words),
             f"  N {fields.symbols} hopping {int(fields.hopping)} ack_small {int(fields.ack_small)} DMRS {dmrs}",
             f"  M_l {fields.data_res}"]
    for hop in range(hops):
        lines.append(f"  hop {hop}: R {fields.reserved[hop]} A {fields.ack[hop]} "
                     f"CSI1 {fields.csi1[hop]} CSI2 {fields.csi2[hop]}")
    return lines


def compare(name, words, fields, uci):
    """Lines of a short case when the model and the standard differ on this record, else an empty list."""
    expected = standard.place(fields)
    problem = conservation(fields, expected)
    if problem:
        return describe(name, words, fields) + [f"  standard: {problem}"]
    try:
        got = uci.place(uci.parse_record(words))
    except Exception as error:  # a rejected or crashing record is a finding like any other
        return describe(name, words, fields) + [f"  model raised {type(error).__name__}: {error}"]
    got = [list(row) for row in got]
    if got == expected:
        problem = conservation(fields, got)
        return describe(name, words, fields) + [f"  model: {problem}"] if problem else []
    lines = describe(name, words, fields)
    if len(got) != len(expected):
        return lines + [f"  model gives {len(got)} symbols, standard {len(expected)}"]
    for l, (mine, theirs) in enumerate(zip(expected, got)):
        if mine != theirs:
            k = next((k for k, (a, b) in enumerate(zip(mine, theirs)) if a != b), min(len(mine), len(theirs)))
            lines.append(f"  first difference at symbol {l} RE {k}: standard {mine[k] if k < len(mine) else '-'}, "
                         f"model {theirs[k] if k < len(theirs) else '-'}")
            lines.append(f"  standard symbol {l}: {runs(mine)}")
            lines.append(f"  model    symbol {l}: {runs(theirs)}")
            problem = conservation(fields, got)
            if problem:
                lines.append(f"  model counts: {problem}")
            return lines
    return lines


def sweep_records():
    """Corner records, then the random ones, as (name, words, fields)."""
    rng = random.Random(SEED)
    for name, fields in corner_records().items():
        yield name, standard.encode(fields, 0x1000_0000 + 32 * len(name)), fields
    for index in range(RECORDS):
        fields = random_record(rng)
        address = rng.randrange(1 << 40) & ~31
        words = standard.encode(fields, address)
        if rng.random() < 0.3:
            words[14], words[15] = rng.getrandbits(32), rng.getrandbits(32)
        yield f"random_{index}", words, fields


class StandardTest(unittest.TestCase):
    def test_hand_cases(self):
        for fields, rows in HAND_CASES:
            expected = [row.split() for row in rows]
            self.assertEqual(standard.place(fields), expected)
            self.assertIsNone(conservation(fields, expected))

    def test_record_words(self):
        rng = random.Random(SEED + 1)
        for _ in range(50):
            fields = random_record(rng)
            self.assertEqual(standard.decode(standard.encode(fields)), fields)

    def test_counts_fit(self):
        for name, _, fields in sweep_records():
            self.assertIsNone(conservation(fields, standard.place(fields)), name)


class ModelSweepTest(unittest.TestCase):
    def test_against_standard(self):
        from lymodel import uci
        count = 0
        for name, words, fields in sweep_records():
            lines = compare(name, words, fields, uci)
            if lines:
                print("\n".join(lines))
                self.fail(f"the model differs from the standard on {name}")
            count += 1
        self.assertEqual(count, len(corner_records()) + RECORDS)


def every_mismatch():
    """Prints every record on which the model differs, not only the first."""
    from lymodel import uci
    total = found = 0
    for name, words, fields in sweep_records():
        total += 1
        lines = compare(name, words, fields, uci)
        if lines:
            found += 1
            print("\n".join(lines))
    print(f"{found} of {total} records differ")
    return 1 if found else 0


if __name__ == "__main__":
    if sys.argv[1:] == ["--all"]:
        sys.exit(every_mismatch())
    unittest.main()

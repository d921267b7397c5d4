#!/usr/bin/env python3
"""Records, code-block sizes and the expected walk of every code block for the
UCI walker's unit test, from the bit-exact model's placement."""

import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lymodel import uci  # noqa: E402

BEAT = 32
SEEDS = {"large": 41, "small": 42}
# Byte classes of the walker, by the model's RE label and the hops of the
# counts that placed the RE (HARQ-ACK's first, then CSI part 1 or 2)
BYTE_CLASS = {None: 0, (uci.ULSCH,): 1, (uci.ACK_ON_ULSCH, 0): 2, (uci.ACK, 0): 3, (uci.CSI1, 0): 4, (uci.CSI2, 0): 5,
              (uci.ACK_ON_CSI2, 0, 0): 6, (uci.ACK_ON_ULSCH, 1): 7, (uci.ACK, 1): 8, (uci.CSI1, 1): 9, (uci.CSI2, 1): 10,
              (uci.ACK_ON_CSI2, 0, 1): 11, (uci.ACK_ON_CSI2, 1, 0): 12, (uci.ACK_ON_CSI2, 1, 1): 13}
UCI_BYTES = {uci.ACK: 1, uci.ACK_ON_ULSCH: 1, uci.CSI1: 1, uci.CSI2: 1, uci.ACK_ON_CSI2: 2}


def class_key(record, owner, entry):
    """BYTE_CLASS key of an RE of the walk."""
    if entry.label == uci.ULSCH:
        return (uci.ULSCH,)
    hops = owner[(entry.symbol, entry.re)]
    ack = hops.get("A" if record.small_ack else "R")
    if entry.label == uci.ACK_ON_CSI2:
        return (entry.label, ack, hops["2"])
    if entry.label in uci.ACK_LABELS:
        return (entry.label, ack)
    return (entry.label, hops[entry.label])


def make_record(symbols, dmrs, data_res, hopping, small_ack, counts):
    """A record with per-hop counts (reserved, ack, csi1, csi2)."""
    zero = (0, 0, 0, 0)
    hop0, hop1 = counts[0], counts[1] if len(counts) > 1 else zero
    return uci.UciRecord(
        symbols=symbols, hopping=hopping, small_ack=small_ack,
        dmrs_mask=sum(1 << l for l in dmrs), data_res=list(data_res) + [0] * (uci.SYMBOLS_MAX - len(data_res)),
        reserved=[hop0[0], hop1[0]], ack=[hop0[1], hop1[1]], csi1=[hop0[2], hop1[2]], csi2=[hop0[3], hop1[3]],
        out_addr=0x1000)


def capacities(record, hop):
    """(REs from l1 on, UCI-capable REs) of a hop."""
    start, end = record.hops()[hop]
    l1 = record.first_after_dmrs(start, end)
    from_l1 = 0 if l1 is None else sum(record.capable(l) for l in range(l1, end))
    return from_l1, sum(record.capable(l) for l in range(start, end))


def random_counts(rng, record, density):
    """Counts of every hop that fit, about density of the capable REs each."""
    counts = []
    for hop in range(len(record.hops())):
        from_l1, total = capacities(record, hop)
        reserved = int(rng.integers(0, int(from_l1 * density) + 1))
        csi1 = int(rng.integers(0, int((total - reserved) * density) + 1))
        room = total - csi1 - (0 if record.small_ack else reserved)
        csi2 = int(rng.integers(0, int(room * density) + 1))
        ack = int(rng.integers(0, reserved + 1)) if record.small_ack else 0
        counts.append((reserved, ack, csi1, csi2))
    return counts


def check_fit(record):
    if not uci.fits(record):
        raise ValueError(f"record does not fit: {record}")


def spills(record):
    """True when some hop-0 count places REs past hop 0."""
    end = record.hops()[0][1]
    return any(plan.symbol >= end and any(m for m, d in plan.counts.values()) for plan in uci.place_counts(record)[0])


def spill_counts(rng, record):
    """Counts of both hops drawn past what each hop holds on its own, kept when they fit the grid and
    some hop-0 count passes the hop boundary."""
    for _ in range(2000):
        counts = []
        for hop in range(2):
            from_l1, total = capacities(record, hop)
            reserved = int(rng.integers(0, int(from_l1 * 1.6) + 2)) if from_l1 else 0
            csi1 = int(rng.integers(0, int(total * 0.9) + 2))
            csi2 = int(rng.integers(0, int(total * 0.7) + 2))
            ack = int(rng.integers(0, reserved + 1)) if record.small_ack else 0
            counts.append((reserved, ack, csi1, csi2))
        trial = make_record(record.symbols, [l for l in range(record.symbols) if record.is_dmrs(l)],
                            record.data_res[:record.symbols], True, record.small_ack, counts)
        if uci.fits(trial) and uci.ulsch_res(trial) >= 1 and spills(trial):
            return trial
    return None


def block_sizes(record, q, rng, blocks, forced=()):
    """UL-SCH REs of each code block. Cuts are UL-SCH ordinals after which a
    block ends: forced ones first, then random ones up to the block count."""
    total = uci.ulsch_res(record)
    cuts = set(c for c in forced if 1 <= c < total)
    while len(cuts) < min(blocks - 1, total - 1):
        cuts.add(int(rng.integers(1, total)))
    edges = [0] + sorted(cuts) + [total]
    return [b - a for a, b in zip(edges, edges[1:])]


def special_cuts(record, q, rng):
    """UL-SCH ordinals that end a block where the next RE is UCI, inside a
    mixed symbol, and at a symbol's last RE."""
    entries = uci.walk(record, q, [q * uci.ulsch_res(record)])
    ordinal = 0
    before_uci, mixed, at_end = [], [], []
    mixed_symbols = {e.symbol for e in entries if e.label not in uci.BLOCK_LABELS}
    for index, entry in enumerate(entries):
        if entry.label not in uci.BLOCK_LABELS:
            continue
        ordinal += 1
        following = entries[index + 1] if index + 1 < len(entries) else None
        if following is not None and following.label not in uci.BLOCK_LABELS:
            before_uci.append(ordinal)
        if entry.symbol in mixed_symbols and following is not None and following.symbol == entry.symbol:
            mixed.append(ordinal)
        if following is not None and following.symbol != entry.symbol:
            at_end.append(ordinal)
    picks = []
    for group in (before_uci, mixed, at_end):
        if group:
            picks.append(int(rng.choice(group)))
    return picks


def symbol_plans(record):
    """(hop of the symbol, symbol, (m, d) of every class's hop-0 and hop-1 count) of each symbol with data REs."""
    by_symbol = {}
    for hop_plans in uci.place_counts(record):
        for plan in hop_plans:
            by_symbol.setdefault(plan.symbol, {})[plan.hop] = plan.counts
    hop_of = {l: hop for hop, (start, end) in enumerate(record.hops()) for l in range(start, end)}
    plans = []
    for l in range(record.symbols):
        if record.data_res[l] == 0:
            continue
        counts = by_symbol.get(l, {})
        pairs = [counts[hop][name] if hop in counts else (0, 0) for name in uci.CLASSES for hop in range(2)]
        plans.append((hop_of[l], l, pairs))
    return plans


class Writer:
    def __init__(self, out):
        self.out = out
        self.count = 0
        self.seen = set()

    def case(self, record, q, origin, sizes, reloads=(), ready=0.8, reset_beats=0, pace=False):
        check_fit(record)
        words = np.frombuffer(uci.pack_record(record), dtype="<u4")
        es = [q * s for s in sizes]
        entries = uci.walk(record, q, es)
        ranges = uci.block_ranges(record, q, es, llr_addr=origin)
        labels = [label for entry in entries for label in [entry.label] * q]
        owner = uci._placement(record)[2]
        keys = [key for entry in entries for key in [class_key(record, owner, entry)] * q]
        grid_bytes = len(labels)
        last_ul = {}
        for entry in entries:
            if entry.block is not None:
                last_ul[entry.block] = entry.offset + q - 1

        walks = list(range(len(sizes))) + list(reloads)
        lines = [f"P {self.count} {q} {origin} {len(sizes)} {len(walks)} {int(ready * 100)} {reset_beats} {int(pace)}",
                 "R " + " ".join(f"{int(w):08x}" for w in words)]
        for block, size in enumerate(sizes):
            lines.append(f"B {block} {size}")
        for walk, block in enumerate(walks):
            lines.append(f"W {walk} {block}")

        # Expected beats of each walk
        for walk, block in enumerate(walks):
            span = ranges[block]
            first_beat = (span.start + origin) // BEAT
            end_beat = (span.end - 1 + origin) // BEAT
            cb_end = last_ul[block] + origin
            final = block == len(sizes) - 1
            for beat in range(first_beat, end_beat + 1):
                digits = []
                uci_bytes = 0
                ul_bytes = 0
                for b in range(BEAT):
                    g = beat * BEAT + b - origin
                    label = labels[g] if span.start <= g < span.end else None
                    digits.append(BYTE_CLASS[keys[g]] if label is not None else 0)
                    uci_bytes += UCI_BYTES.get(label, 0)
                    ul_bytes += label in uci.BLOCK_LABELS
                value = sum(d << (4 * b) for b, d in enumerate(digits))
                end_here = cb_end // BEAT == beat
                lines.append(f"E {walk} {beat} {value:032x} {uci_bytes} {ul_bytes} {int(end_here)} "
                             f"{cb_end % BEAT if end_here else 0} {int(beat == end_beat)} {int(final and beat == end_beat)}")

        # Where each block but the last leaves the grid
        for block, span in enumerate(ranges[:-1]):
            following = entries[span.end // q]
            lines.append(f"C {block} {span.end // q} {span.cursor.hop} {int(following.label not in uci.BLOCK_LABELS)}")

        # Plans of the symbols with data REs, (m, d) of each class's hop-0 and hop-1 count
        for hop, symbol, pairs in symbol_plans(record):
            lines.append(f"L {hop} {symbol} " + " ".join(f"{m} {d}" for m, d in pairs))

        path = self.out / f"case_{self.count:03d}.txt"
        path.write_text("\n".join(lines) + "\n")
        self.count += 1
        return grid_bytes


def random_layout(rng, symbols, double=False, data_range=(8, 80)):
    """DMRS symbols (one or two adjacent a hop) and data REs of each symbol, with
    data REs on some DMRS symbols."""
    dmrs = set()
    for start, end in ((0, symbols // 2), (symbols // 2, symbols)) if symbols >= 4 else ((0, symbols),):
        if end - start < 1:
            continue
        first = int(rng.integers(start, max(start + 1, end - 1)))
        dmrs.add(first)
        if double and first + 1 < end:
            dmrs.add(first + 1)
    data_res = []
    for l in range(symbols):
        if l in dmrs:
            data_res.append(int(rng.integers(0, data_range[1] // 2)) if rng.random() < 0.6 else 0)
        else:
            data_res.append(int(rng.integers(*data_range)))
    return sorted(dmrs), data_res


def main():
    out = pathlib.Path(sys.argv[1])
    build = sys.argv[2] if len(sys.argv) > 2 else "large"
    out.mkdir(parents=True, exist_ok=True)
    for old in out.glob("case_*.txt"):
        old.unlink()
    rng = np.random.default_rng(SEEDS.get(build, 41))
    writer = Writer(out)

    # Every Q of the list at every start alignment class, with and without hopping
    # and in both HARQ-ACK forms
    for q in (1, 2, 6, 18, 24, 32, 3, 4, 8, 12, 16):
        for hopping in (False, True):
            for small_ack in (False, True):
                symbols = int(rng.integers(4 if hopping else 2, 15))
                dmrs, data_res = random_layout(rng, symbols, double=bool(rng.random() < 0.3))
                record = make_record(symbols, dmrs, data_res, hopping, small_ack, [(0, 0, 0, 0)] * 2)
                record = make_record(symbols, dmrs, data_res, hopping, small_ack, random_counts(rng, record, 0.5))
                origin = int(rng.integers(0, BEAT))
                forced = special_cuts(record, q, rng)
                sizes = block_sizes(record, q, rng, int(rng.integers(1, 6)), forced)
                reloads = [int(rng.integers(1, len(sizes)))] if len(sizes) > 1 else []
                reset_beats = 7 if (q, hopping, small_ack) in ((6, True, True), (1, False, False)) else 0
                writer.case(record, q, origin, sizes, reloads, ready=float(rng.choice([1.0, 0.7, 0.4])), reset_beats=reset_beats)

    # A class that ends exactly at a symbol's end, and one whose last symbol
    # holds one RE of it
    for q in (2, 6, 18):
        for extra in (0, 1):
            for small_ack in (False, True):
                dmrs = [2, 3]
                data_res = [40, 36, 10, 0, 24, 30, 28, 20, 16, 32]
                symbols = len(data_res)
                reserved = 24 + extra
                csi1 = 40 + 36 + extra
                record = make_record(symbols, dmrs, data_res, False, small_ack, [(reserved, 5 if small_ack else 0, csi1, 20)])
                sizes = block_sizes(record, q, rng, 3, special_cuts(record, q, rng))
                writer.case(record, q, int(rng.integers(0, BEAT)), sizes, [1])

    # Whole symbols of UCI, steps of one, and sparse classes with long steps
    for q in (2, 18, 32):
        data_res = [3276 // 8, 200, 200, 300, 17, 1, 250]
        record = make_record(7, [0], data_res, False, True, [(0, 0, 0, 0)])
        from_l1, total = capacities(record, 0)
        record = make_record(7, [0], data_res, False, True, [(from_l1 // 3, from_l1 // 5, 3, total - from_l1 // 3 - 3 - 40)])
        writer.case(record, q, 5, block_sizes(record, q, rng, 4, special_cuts(record, q, rng)), [2, 3], ready=0.6)

    # A single-symbol grid and a grid with symbols of one RE
    record = make_record(1, [], [60], False, False, [(0, 0, 7, 9)])
    writer.case(record, 6, 31, [uci.ulsch_res(record)])
    record = make_record(6, [0], [1, 1, 2, 1, 1, 3], True, True, [(1, 1, 1, 0), (0, 0, 1, 1)])
    writer.case(record, 24, 9, block_sizes(record, 24, rng, 2), [1])

    # UCI after the last UL-SCH RE of the grid, ending the last block inside a
    # beat's first chunk at NL*Qm = 1, and a first hop whose last symbol has no
    # data REs
    record = make_record(2, [0], [20, 30], False, False, [(0, 0, 30, 0)])
    writer.case(record, 1, 0, [12, 8])
    record = make_record(2, [0], [20, 30], False, True, [(0, 0, 0, 30)])
    writer.case(record, 1, 7, [20])
    record = make_record(8, [0, 4], [10, 40, 30, 0, 12, 40, 30, 20], True, True, [(20, 3, 10, 20), (15, 2, 30, 10)])
    writer.case(record, 6, 3, block_sizes(record, 6, rng, 3, special_cuts(record, 6, rng)), [1, 2])

    # Long grids without backpressure at NL*Qm of 2 and 18, UCI on about 15% of
    # the REs in three symbols, in one code block and in four
    for q in (2, 18):
        data_res = [1092] * 14
        record = make_record(14, [2, 11], data_res, True, False, [(0, 0, 0, 0)] * 2)
        uci_res = int(0.15 * sum(data_res))
        record = make_record(14, [2, 11], data_res, True, False,
                             [(uci_res // 6, 0, uci_res // 6, uci_res // 6), (uci_res // 6, 0, uci_res // 6, uci_res // 6)])
        for blocks in (1, 4):
            writer.case(record, q, 0, block_sizes(record, q, rng, blocks), ready=1.0, pace=True)

    # Many short code blocks over sparse classes, so that cursors fall at
    # every phase of a class's step, each block walked twice
    for q in (1, 2, 2, 4, 1, 2, 6, 2):
        symbols = 12
        dmrs, data_res = random_layout(rng, symbols, data_range=(40, 160))
        record = make_record(symbols, dmrs, data_res, True, bool(rng.random() < 0.5), [(0, 0, 0, 0)] * 2)
        record = make_record(symbols, dmrs, data_res, True, record.small_ack, random_counts(rng, record, float(rng.uniform(0.05, 0.3))))
        blocks = min(60, uci.ulsch_res(record) // 4)
        sizes = block_sizes(record, q, rng, blocks, special_cuts(record, q, rng))
        writer.case(record, q, int(rng.integers(0, BEAT)), sizes, list(range(1, len(sizes))), ready=float(rng.choice([1.0, 0.5])))

    # Random records
    for _ in range(20):
        q = int(rng.choice([1, 2, 4, 6, 8, 12, 18, 24, 32]))
        hopping = bool(rng.random() < 0.5)
        small_ack = bool(rng.random() < 0.5)
        symbols = int(rng.integers(4 if hopping else 1, 15))
        dmrs, data_res = random_layout(rng, symbols, double=bool(rng.random() < 0.4), data_range=(1, 120))
        record = make_record(symbols, dmrs, data_res, hopping, small_ack, [(0, 0, 0, 0)] * 2)
        record = make_record(symbols, dmrs, data_res, hopping, small_ack, random_counts(rng, record, float(rng.uniform(0.1, 0.9))))
        if uci.ulsch_res(record) < 1:
            continue
        sizes = block_sizes(record, q, rng, int(rng.integers(1, 7)), special_cuts(record, q, rng))
        reloads = sorted(set(int(rng.integers(0, len(sizes))) for _ in range(2)))
        writer.case(record, q, int(rng.integers(0, BEAT)), sizes, reloads, ready=float(rng.uniform(0.3, 1.0)))

    # Steps of 14 to 17 REs from a symbol's first RE, where a full chunk holds
    # two REs of a class when its period is 15
    for step in (15, 16, 17):
        for q in (1, 2):
            record = make_record(2, [], [4 * step, 4 * step], False, False, [(0, 0, 4, 4)])
            writer.case(record, q, 0, [uci.ulsch_res(record)])

    # A code block for every UL-SCH RE under a step of 16 or 17, so that a
    # cursor falls at every phase, among them phase 14 ahead of a full chunk
    for step in (16, 17):
        record = make_record(1, [], [4 * step], False, False, [(0, 0, 4, 0)])
        writer.case(record, 1, 18, [1] * uci.ulsch_res(record))

    # Counts that pass the hop boundary: the worked example of the interface
    # text, spills of class R, CSI part 1, CSI part 2 and HARQ-ACK over the
    # reserved set, counts of both hops in one symbol and odd N. Every case is
    # cut into blocks at UL-SCH REs inside the shared symbols and reloaded.
    spills = [
        (4, [0, 2], [12, 4, 12, 12], False, [(0, 0, 5, 0), (0, 0, 5, 0)]),
        (4, [0, 2], [12, 4, 12, 12], False, [(6, 0, 2, 1), (3, 0, 2, 0)]),
        (4, [0, 2], [12, 4, 12, 12], False, [(0, 0, 2, 5), (0, 0, 1, 3)]),
        (4, [0, 2], [12, 4, 12, 12], True, [(6, 5, 1, 3), (4, 3, 2, 2)]),
        (4, [0, 2], [12, 4, 12, 12], True, [(7, 7, 2, 9), (5, 5, 2, 3)]),
        (2, [], [3, 10], False, [(0, 0, 7, 0), (0, 0, 2, 0)]),
        (2, [], [3, 10], True, [(0, 0, 1, 8), (0, 0, 2, 1)]),
        (5, [0, 2], [8, 3, 10, 6, 9], False, [(5, 0, 3, 2), (3, 0, 2, 2)]),
        (5, [0, 3], [9, 2, 14, 0, 11], True, [(4, 3, 2, 6), (3, 2, 1, 2)]),
        (7, [0, 4], [10, 3, 2, 1, 20, 9, 14], False, [(8, 0, 5, 3), (6, 0, 4, 2)]),
        (7, [1, 4], [6, 1, 2, 2, 30, 9, 14], True, [(3, 2, 9, 7), (6, 6, 5, 4)]),
        (6, [0, 3], [12, 2, 2, 12, 5, 20], True, [(10, 9, 0, 2), (3, 3, 1, 2)]),
    ]
    for symbols, dmrs, data_res, small_ack, counts in spills:
        record = make_record(symbols, dmrs, data_res, True, small_ack, counts)
        for q in (2, 1, 6):
            total = uci.ulsch_res(record)
            sizes = block_sizes(record, q, rng, min(total, 4), special_cuts(record, q, rng))
            writer.case(record, q, int(rng.integers(0, BEAT)), sizes, list(range(1, len(sizes))), ready=float(rng.choice([1.0, 0.6])))

    # Random hopping records whose counts pass the hop boundary
    for _ in range(16):
        q = int(rng.choice([1, 2, 4, 6, 18]))
        symbols = int(rng.integers(2, 15))
        dmrs, data_res = random_layout(rng, symbols, double=bool(rng.random() < 0.3), data_range=(1, 60))
        record = make_record(symbols, dmrs, data_res, True, bool(rng.random() < 0.5), [(0, 0, 0, 0)] * 2)
        record = spill_counts(rng, record)
        if record is None:
            continue
        sizes = block_sizes(record, q, rng, int(rng.integers(1, 7)), special_cuts(record, q, rng))
        writer.case(record, q, int(rng.integers(0, BEAT)), sizes, list(range(1, len(sizes))), ready=float(rng.uniform(0.4, 1.0)))

    print(f"{writer.count} cases")


if __name__ == "__main__":
    main()

"""UCI-on-PUSCH demultiplexing (NR Multiplexing and channel coding, section 6.2.7)."""

import dataclasses
import struct

import numpy as np

from . import load

# Error codes
ERR_NONE = 0x00
ERR_UCI_READ = 0x0A
ERR_NO_ULSCH = 0x0B
ERR_UCI_RANGE = 0x0C
ERR_UCI_FIT = 0x0D
ERR_UCI_ULSCH = 0x0E
ERR_UCI_OUT_RANGE = 0x0F

RECORD_BYTES = 64
OUT_ALIGN = 32
SYMBOLS_MAX = 14
RE_MAX = 3276
BEAT = load.BEAT
ADDR_MASK = (1 << 40) - 1

# RE labels of the placement
ULSCH = "U"
ACK = "A"
CSI1 = "1"
CSI2 = "2"
ACK_ON_ULSCH = "AU"
ACK_ON_CSI2 = "A2"
ACK_LABELS = (ACK, ACK_ON_ULSCH, ACK_ON_CSI2)
CSI2_LABELS = (CSI2, ACK_ON_CSI2)
BLOCK_LABELS = (ULSCH, ACK_ON_ULSCH)

# Planner classes in the standard's order: the reserved set (or HARQ-ACK of more
# than two bits), CSI part 1, CSI part 2, HARQ-ACK inside the reserved set
CLASSES = ("R", "1", "2", "A")


@dataclasses.dataclass
class UciRecord:
    """Fields of a UCI record. small_ack is bit 5 (HARQ-ACK of at most two bits), so reserved holds the
    reserved REs when it is set and the HARQ-ACK REs when it is clear. The counts are per hop."""
    symbols: int
    hopping: bool
    small_ack: bool
    dmrs_mask: int
    data_res: list
    reserved: list
    ack: list
    csi1: list
    csi2: list
    out_addr: int

    def is_dmrs(self, symbol):
        return bool(self.dmrs_mask >> symbol & 1)

    def capable(self, symbol):
        """UCI-capable REs of a symbol."""
        return 0 if self.is_dmrs(symbol) else self.data_res[symbol]

    def hops(self):
        """Symbol ranges [start, end) of the hops in use."""
        if self.hopping:
            half = self.symbols // 2
            return [(0, half), (half, self.symbols)]
        return [(0, self.symbols)]

    def harq_res(self, hop):
        """HARQ-ACK REs of a hop."""
        return self.ack[hop] if self.small_ack else self.reserved[hop]

    def uci_res(self):
        """UCI REs of the output area over both hops."""
        return sum(self.harq_res(h) + self.csi1[h] + self.csi2[h] for h in range(2))

    def grid_res(self):
        return sum(self.data_res[:self.symbols])

    def first_after_dmrs(self, start, end):
        """l1 of the hop [start, end): the first non-DMRS symbol after its first DMRS symbol."""
        dmrs = [l for l in range(start, end) if self.is_dmrs(l)]
        if not dmrs:
            return None
        return next((l for l in range(dmrs[0] + 1, end) if not self.is_dmrs(l)), None)

    def first_csi(self, start, end):
        """lcsi of the hop [start, end): its first non-DMRS symbol."""
        return next((l for l in range(start, end) if not self.is_dmrs(l)), None)


def parse_record(words):
    """Record fields from its 16 words (or its 64 bytes)."""
    if isinstance(words, (bytes, bytearray)):
        words = struct.unpack("<16I", bytes(words))
    w = [int(word) & 0xFFFFFFFF for word in words]
    data_res = []
    for l in range(SYMBOLS_MAX):
        word = w[1 + l // 2]
        data_res.append(word & 0xFFF if l % 2 == 0 else word >> 16 & 0xFFF)
    return UciRecord(
        symbols=w[0] & 0xF, hopping=bool(w[0] >> 4 & 1), small_ack=bool(w[0] >> 5 & 1),
        dmrs_mask=w[0] >> 16 & 0x3FFF, data_res=data_res,
        reserved=[w[8] & 0xFFFF, w[10] & 0xFFFF], ack=[w[8] >> 16, w[10] >> 16],
        csi1=[w[9] & 0xFFFF, w[11] & 0xFFFF], csi2=[w[9] >> 16, w[11] >> 16],
        out_addr=(w[12] | w[13] << 32) & ADDR_MASK)


def pack_record(record):
    """64 bytes of a record (ignored bits zero)."""
    w = [0] * 16
    w[0] = record.symbols | record.hopping << 4 | record.small_ack << 5 | record.dmrs_mask << 16
    for l, count in enumerate(record.data_res[:SYMBOLS_MAX]):
        w[1 + l // 2] |= (count & 0xFFF) << (16 * (l % 2))
    for hop in range(2):
        w[8 + 2 * hop] = record.reserved[hop] & 0xFFFF | (record.ack[hop] & 0xFFFF) << 16
        w[9 + 2 * hop] = record.csi1[hop] & 0xFFFF | (record.csi2[hop] & 0xFFFF) << 16
    w[12] = record.out_addr & 0xFFFFFFFF
    w[13] = record.out_addr >> 32 & 0xFF
    return struct.pack("<16I", *[word & 0xFFFFFFFF for word in w])


def descriptor_uci(words14_15):
    """(UCI present, record address) of descriptor words 14 and 15."""
    low, high = (int(word) & 0xFFFFFFFF for word in words14_15)
    return bool(low & 1), (low & ~0x3F | (high & 0xFF) << 32) & ADDR_MASK


# Placement

def _step(remaining, available):
    """(m, d) of a class with remaining REs at a symbol where it has available REs."""
    if remaining == 0 or available == 0:
        return 0, 0
    if remaining >= available:
        return available, 1
    return remaining, available // remaining


def _take(count, first, end, members):
    """REs a count takes from symbol first on, past its hop if need be: dict symbol -> RE indices."""
    taken = {}
    remaining = count
    if first is not None:
        for l in range(first, end):
            if remaining == 0:
                break
            available = members(l)
            m, d = _step(remaining, len(available))
            if m:
                taken[l] = [available[j * d] for j in range(m)]
                remaining -= m
    if remaining:
        raise ValueError(f"{count} REs do not fit from symbol {first} to {end}")
    return taken


def start_symbols(record):
    """Per hop in use, (l1, lcsi), each None where the hop has none."""
    return [(record.first_after_dmrs(start, end), record.first_csi(start, end)) for start, end in record.hops()]


def place(record):
    """Label of every data RE, a list over symbols of lists over the symbol's data REs."""
    return _placement(record)[0]


def _placement(record):
    """Labels, the members of class R, and for every UCI RE the hop of the count that placed it in each of
    its planner classes: dict (symbol, RE) -> {class: hop}."""
    symbols = record.symbols
    grid = [[ULSCH] * record.data_res[l] for l in range(symbols)]
    starts = start_symbols(record)
    owner = {}
    placed = {name: [set() for _ in range(symbols)] for name in CLASSES}

    def capable(l):
        return list(range(record.capable(l)))

    def place_class(name, counts, first_of, members):
        for hop, count in enumerate(counts[:len(starts)]):
            taken = _take(count, first_of(hop), symbols, members)
            for l, res in taken.items():
                placed[name][l].update(res)
                for k in res:
                    owner.setdefault((l, k), {})[name] = hop

    def l1(hop):
        return starts[hop][0]

    def lcsi(hop):
        return starts[hop][1]

    # Class R, CSI part 1 and CSI part 2, each count over what the earlier ones left
    place_class("R", record.reserved, l1, lambda l: [k for k in capable(l) if k not in placed["R"][l]])
    place_class("1", record.csi1, lcsi,
                lambda l: [k for k in capable(l) if k not in placed["R"][l] and k not in placed["1"][l]])
    blocked = [placed["1"][l] | (set() if record.small_ack else placed["R"][l]) for l in range(symbols)]
    place_class("2", record.csi2, lcsi,
                lambda l: [k for k in capable(l) if k not in blocked[l] and k not in placed["2"][l]])

    for name, label in (("1", CSI1), ("2", CSI2)):
        for l in range(symbols):
            for k in placed[name][l]:
                grid[l][k] = label

    members = {(l, k): hops["R"] for (l, k), hops in owner.items() if "R" in hops}
    if not record.small_ack:
        for l, k in members:
            grid[l][k] = ACK
        return grid, members, owner

    place_class("A", record.ack, l1, lambda l: sorted(placed["R"][l] - placed["A"][l]))
    for l in range(symbols):
        for k in placed["A"][l]:
            grid[l][k] = ACK_ON_CSI2 if grid[l][k] == CSI2 else ACK_ON_ULSCH
    return grid, members, owner


def count_hop(owner, entry, name):
    """Hop of the count of class name that placed an RE."""
    return owner[(entry.symbol, entry.re)][name]


@dataclasses.dataclass
class SymbolPlan:
    hop: int
    symbol: int
    counts: dict


def place_counts(record):
    """Per hop, per symbol, the (m, d) of each class of CLASSES for that hop's counts, (0, 0) where it takes
    nothing. A hop's list runs over its own symbols and then over the later symbols that its counts reach."""
    hops = record.hops()
    starts = start_symbols(record)
    remaining = [{"R": record.reserved[hop], "1": record.csi1[hop], "2": record.csi2[hop],
                  "A": record.ack[hop] if record.small_ack else 0} for hop in range(len(hops))]
    plans = [[] for _ in hops]
    for l in range(record.symbols):
        capable = record.capable(l)
        taken = {name: 0 for name in CLASSES}
        counts = [{} for _ in hops]
        for name in CLASSES:
            for hop, (start, end) in enumerate(hops):
                first = starts[hop][1 if name in ("1", "2") else 0]
                if first is None or l < first:
                    counts[hop][name] = (0, 0)
                    continue
                if name == "R":
                    available = capable - taken["R"]
                elif name == "1":
                    available = capable - taken["R"] - taken["1"]
                elif name == "2":
                    available = capable - taken["1"] - taken["2"] - (0 if record.small_ack else taken["R"])
                else:
                    available = taken["R"] - taken["A"] if record.small_ack else 0
                counts[hop][name] = _step(remaining[hop][name], available)
                taken[name] += counts[hop][name][0]
                remaining[hop][name] -= counts[hop][name][0]
        for hop, (start, end) in enumerate(hops):
            if start <= l < end or l >= end and any(step != (0, 0) for step in counts[hop].values()):
                plans[hop].append(SymbolPlan(hop, l, counts[hop]))
    # A spill may skip a symbol where the hop's counts take nothing, which stays in its list
    for hop, (start, end) in enumerate(hops):
        if plans[hop] and plans[hop][-1].symbol >= end:
            last = plans[hop][-1].symbol
            present = {plan.symbol for plan in plans[hop]}
            for l in range(end, last):
                if l not in present:
                    plans[hop].append(SymbolPlan(hop, l, {name: (0, 0) for name in CLASSES}))
            plans[hop].sort(key=lambda plan: plan.symbol)
    return plans


# Validation

def capable_sum(record, first, end=None):
    """U(first, end): UCI-capable REs of symbols first to end - 1, with None for a missing start taken as N."""
    end = record.symbols if end is None else end
    first = record.symbols if first is None else first
    return sum(record.capable(l) for l in range(first, end))


def fits(record):
    """The closed-form fit conditions of UCI_FIT, which hold exactly when every count is placed within the
    record's symbols."""
    r, a, csi1, csi2 = record.reserved, record.ack, record.csi1, record.csi2
    starts = start_symbols(record)
    if not record.hopping:
        l1 = starts[0][0]
        return (r[0] <= capable_sum(record, l1)
                and csi1[0] <= capable_sum(record, 0) - r[0]
                and csi2[0] <= capable_sum(record, 0) - csi1[0] - (0 if record.small_ack else r[0])
                and (not record.small_ack or a[0] <= r[0]))

    half = record.symbols // 2
    l1_0 = record.symbols if starts[0][0] is None else starts[0][0]
    l1_1 = record.symbols if starts[1][0] is None else starts[1][0]
    if starts[0][1] is None and (csi1[0] or csi2[0]):
        return False
    if r[0] > capable_sum(record, l1_0):
        return False
    if r[1] > capable_sum(record, l1_1) - max(0, r[0] - capable_sum(record, l1_0, l1_1)):
        return False

    hop0 = capable_sum(record, 0, half)
    hop1 = capable_sum(record, half)
    r_in0 = min(r[0], capable_sum(record, l1_0, half))
    r_in1 = r[0] + r[1] - r_in0
    if csi1[0] > hop0 + hop1 - r[0] - r[1]:
        return False
    spill1 = max(0, csi1[0] - (hop0 - r_in0))
    if csi1[1] > hop1 - r_in1 - spill1:
        return False

    c1_in1 = csi1[1] + spill1
    c1_in0 = csi1[0] + csi1[1] - c1_in1
    o_in0 = c1_in0 + (0 if record.small_ack else r_in0)
    o_in1 = c1_in1 + (0 if record.small_ack else r_in1)
    if csi2[0] > hop0 + hop1 - o_in0 - o_in1:
        return False
    if csi2[1] > hop1 - o_in1 - max(0, csi2[0] - (hop0 - o_in0)):
        return False
    return not record.small_ack or (a[0] <= r[0] and a[1] <= r[1])


def placement_fits(record):
    """Whether the placement itself places every count within the record's symbols."""
    try:
        _placement(record)
    except ValueError:
        return False
    return True


def ulsch_res(record):
    """UL-SCH REs of the grid, punctured ones included."""
    taken = sum(record.csi1) + sum(record.csi2) + (0 if record.small_ack else sum(record.reserved))
    return record.grid_res() - taken


def output_bytes(record, q):
    """T, the bytes of the UCI output area."""
    return q * record.uci_res()


def e_list(desc):
    """E of every code block of a descriptor."""
    return [desc.e_of(index) for index in range(desc.c)]


def validate_early(desc, read_error=False):
    """UCI_READ and NO_ULSCH, checked ahead of the descriptor's own rules."""
    if read_error:
        return ERR_UCI_READ
    if desc.c < 1:
        return ERR_NO_ULSCH
    return ERR_NONE


def validate(desc, record, res_base, res_limit):
    """First failing UCI rule: NO_ULSCH, then UCI_RANGE, UCI_FIT, UCI_ULSCH and UCI_OUT_RANGE."""
    if desc.c < 1:
        return ERR_NO_ULSCH

    if not 1 <= record.symbols <= SYMBOLS_MAX:
        return ERR_UCI_RANGE
    if any(count > RE_MAX for count in record.data_res[:record.symbols]):
        return ERR_UCI_RANGE
    if record.hopping and record.symbols < 2:
        return ERR_UCI_RANGE
    if not record.hopping and (record.reserved[1] or record.ack[1] or record.csi1[1] or record.csi2[1]):
        return ERR_UCI_RANGE
    if not record.small_ack and any(record.ack):
        return ERR_UCI_RANGE

    if not fits(record):
        return ERR_UCI_FIT

    q = desc.layers * desc.qm
    if ulsch_res(record) != sum(e // q for e in e_list(desc)):
        return ERR_UCI_ULSCH

    total = output_bytes(record, q)
    if record.out_addr % OUT_ALIGN or not (res_base <= record.out_addr and record.out_addr + total <= res_limit):
        return ERR_UCI_OUT_RANGE
    return ERR_NONE


# Walk and extraction

@dataclasses.dataclass
class Entry:
    symbol: int
    re: int
    offset: int
    label: str
    block: int


def walk(record, q, es, grid=None):
    """Every data RE in grid order with its byte offset, label and code block (None for UCI alone)."""
    grid = place(record) if grid is None else grid
    sizes = [e // q for e in es]
    if any(e % q for e in es) or sum(sizes) != ulsch_res(record):
        raise ValueError(f"E {es} at Q {q} does not match {ulsch_res(record)} UL-SCH REs")
    entries = []
    block = 0
    taken = 0
    offset = 0
    for l, labels in enumerate(grid):
        for k, label in enumerate(labels):
            owner = None
            if label in BLOCK_LABELS:
                while sizes[block] == taken:
                    block += 1
                    taken = 0
                owner = block
                taken += 1
            entries.append(Entry(l, k, offset, label, owner))
            offset += q
    return entries


def load_grid(raw, shift):
    """Grid LLRs as the loader leaves them: memory bytes scaled and saturated."""
    return load.scale(np.frombuffer(bytes(raw), dtype=np.int8), shift).astype(np.int8)


def extract(record, grid_bytes, q, es, read_errors=(), llr_addr=0):
    """(LLRs of each code block, UCI output bytes) of a loaded grid. read_errors holds (code block, beat)
    for each beat that a code block's read returned with an error, whose bytes in its range count as zero."""
    llrs = np.array(grid_bytes if not isinstance(grid_bytes, (bytes, bytearray)) else
                    np.frombuffer(bytes(grid_bytes), dtype=np.int8)).astype(np.int32)
    if len(llrs) < q * record.grid_res():
        raise ValueError(f"grid of {len(llrs)} LLRs, {q * record.grid_res()} needed")

    if read_errors:
        ranges = block_ranges(record, q, es, llr_addr)
        phase = llr_addr % BEAT
        for block, beat in read_errors:
            first = max(ranges[block].start, beat * BEAT - phase)
            last = min(ranges[block].end, (beat + 1) * BEAT - phase)
            llrs[first:max(first, last)] = 0
    zeros = np.zeros(q, dtype=np.int32)
    blocks = [[] for _ in es]
    grid, _, owner = _placement(record)
    ack, csi1, csi2 = [], [], []

    for entry in walk(record, q, es, grid):
        values = llrs[entry.offset:entry.offset + q]
        if entry.label == ULSCH:
            blocks[entry.block].append(values)
            continue
        ack_hop = count_hop(owner, entry, "A" if record.small_ack else "R") if entry.label in ACK_LABELS else None
        if entry.label == ACK_ON_ULSCH:
            blocks[entry.block].append(zeros)
            ack.append((ack_hop, entry.offset, values))
        elif entry.label == ACK:
            ack.append((ack_hop, entry.offset, values))
        elif entry.label == ACK_ON_CSI2:
            ack.append((ack_hop, entry.offset, values))
            csi2.append((count_hop(owner, entry, "2"), entry.offset, zeros))
        elif entry.label == CSI1:
            csi1.append((count_hop(owner, entry, "1"), entry.offset, values))
        else:
            csi2.append((count_hop(owner, entry, "2"), entry.offset, values))

    streams = [np.concatenate(parts) if parts else np.zeros(0, dtype=np.int32) for parts in blocks]
    uci = [values for part in (ack, csi1, csi2) for _, _, values in sorted(part, key=lambda item: item[:2])]
    out = np.concatenate(uci).astype(np.int8).tobytes() if uci else b""
    return streams, out


# Code-block ranges and beats

def _no_carry():
    return {name: 0 for name in CLASSES}


@dataclasses.dataclass
class Cursor:
    """The walk ahead of an RE: its hop and place, each class's REs still to come for the counts of that hop,
    and in hop 1 the REs still to come for the hop-0 counts that passed the hop boundary (carry)."""
    hop: int
    symbol: int
    re: int
    offset: int
    remaining: dict
    carry: dict = dataclasses.field(default_factory=_no_carry)


@dataclasses.dataclass
class BlockRange:
    """Bytes [start, end) of the grid and the beats that overlap them, split by what the block's own
    bytes of each beat hold: its UL-SCH LLRs, UCI LLRs, or UCI LLRs alone."""
    block: int
    start: int
    end: int
    beats: range
    ulsch_beats: set
    uci_beats: set
    uci_only_beats: set
    cursor: Cursor


def beat_of(offset, phase):
    """Beat holding grid byte offset when the grid starts phase bytes into its first beat."""
    return (offset + phase) // BEAT


def _classes_of(label, member):
    """Planner classes an RE counts toward."""
    names = ["R"] if member is not None else []
    if label in (ACK_ON_ULSCH, ACK_ON_CSI2):
        names.append("A")
    if label in CSI2_LABELS:
        names.append("2")
    if label == CSI1:
        names.append("1")
    return names


def _cursor(record, entries, index, hop_of, size, members, owner):
    """Cursor ahead of entries[index]: the next RE to walk and the REs of each class still to come."""
    if index >= len(entries):
        return Cursor(len(record.hops()) - 1, record.symbols, 0, size, _no_carry())
    entry = entries[index]
    hop = hop_of[entry.symbol]
    remaining = _no_carry()
    carry = _no_carry()
    for later in entries[index:]:
        for name in _classes_of(later.label, members.get((later.symbol, later.re))):
            placed_for = owner[(later.symbol, later.re)][name]
            if placed_for == hop:
                remaining[name] += 1
            elif placed_for < hop:
                carry[name] += 1
    return Cursor(hop, entry.symbol, entry.re, entry.offset, remaining, carry)


def block_ranges(record, q, es, llr_addr=0):
    """Grid range, beats and end cursor of every code block."""
    grid, members, owner = _placement(record)
    entries = walk(record, q, es, grid)
    phase = llr_addr % BEAT
    size = q * record.grid_res()
    hop_of = {}
    for hop, (start, end) in enumerate(record.hops()):
        for l in range(start, end):
            hop_of[l] = hop
    # An RE of at most 32 bytes touches two beats at most
    ulsch_beats = {}
    uci_beats = []
    for entry in entries:
        touched = {beat_of(entry.offset, phase), beat_of(entry.offset + q - 1, phase)}
        if entry.label == ULSCH:
            for beat in touched:
                ulsch_beats.setdefault(beat, set()).add(entry.block)
        else:
            uci_beats.append((entry.offset, touched))

    last_entry = {}
    for index, entry in enumerate(entries):
        if entry.block is not None:
            last_entry[entry.block] = index

    ranges = []
    start = 0
    for block in range(len(es)):
        final = block == len(es) - 1
        if final:
            end, after = size, len(entries)
        else:
            after = last_entry[block] + 1
            end = entries[after - 1].offset + q
        beats = range(beat_of(start, phase), beat_of(end - 1, phase) + 1) if end > start else range(0)
        own = {b for b in beats if block in ulsch_beats.get(b, ())}
        uci = set().union(*[touched for offset, touched in uci_beats if start <= offset < end])
        cursor = _cursor(record, entries, after, hop_of, size, members, owner)
        ranges.append(BlockRange(block, start, end, beats, own, uci, set(beats) - own, cursor))
        start = end
    return ranges


def beat_labels(record, q, phase, grid=None):
    """Label of every byte of a grid read in 32-byte beats from byte phase of its first beat; None outside it."""
    grid = place(record) if grid is None else grid
    labels = [None] * phase
    for symbol in grid:
        for label in symbol:
            labels += [label] * q
    labels += [None] * (-len(labels) % BEAT)
    return [labels[b:b + BEAT] for b in range(0, len(labels), BEAT)]


# Outcome of a job's first loads

@dataclasses.dataclass
class Outcome:
    streams: list
    output: bytes
    failed: set
    complete: bool
    unknown: list


def output_owners(record, q, es, llr_addr=0):
    """Code block whose range holds each UCI RE of the output area, in output order."""
    ranges = block_ranges(record, q, es, llr_addr)
    ends = [item.end for item in ranges]
    grid, _, owner = _placement(record)
    ack, csi1, csi2 = [], [], []
    block = 0
    for entry in walk(record, q, es, grid):
        while entry.offset >= ends[block]:
            block += 1
        if entry.label in ACK_LABELS:
            ack.append((count_hop(owner, entry, "A" if record.small_ack else "R"), entry.offset, block))
        if entry.label in CSI2_LABELS:
            csi2.append((count_hop(owner, entry, "2"), entry.offset, block))
        if entry.label == CSI1:
            csi1.append((count_hop(owner, entry, "1"), entry.offset, block))
    return [block for part in (ack, csi1, csi2) for _, _, block in sorted(part)]


def outcome(record, grid_bytes, q, es, llr_addr=0, read_errors=(), write_error=False, unloaded=()):
    """What a job's first loads give: code-block LLRs, UCI bytes, the code blocks that fail with LLR_READ,
    UCI complete, and the byte spans [first, end) of the output area that may or may not be written."""
    ranges = block_ranges(record, q, es, llr_addr)
    streams, output = extract(record, grid_bytes, q, es, read_errors, llr_addr)
    failed = {block for block, beat in read_errors if beat in ranges[block].ulsch_beats}
    uci_error = any(beat in ranges[block].uci_beats for block, beat in read_errors)
    complete = not (uci_error or write_error or unloaded)

    # A failed UCI write may be any of the area's bursts
    unknown = []
    if write_error and output:
        unknown.append((0, len(output)))
    else:
        for index, block in enumerate(output_owners(record, q, es, llr_addr)):
            if block in unloaded:
                if unknown and unknown[-1][1] == q * index:
                    unknown[-1] = (unknown[-1][0], q * (index + 1))
                else:
                    unknown.append((q * index, q * (index + 1)))
    return Outcome(streams, output, failed, complete, unknown)

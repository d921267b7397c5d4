"""UCI placement on PUSCH after NR Multiplexing and channel coding, section 6.2.7 (Rel-15), over sets of REs."""

from dataclasses import dataclass

MAX_SYMBOLS = 14


@dataclass
class Record:
    symbols: int
    hopping: bool
    ack_small: bool
    dmrs: list
    data_res: list
    reserved: list
    ack: list
    csi1: list
    csi2: list


def decode(words):
    """Fields of a 16-word record."""
    if len(words) != 16:
        raise ValueError(f"a record has 16 words, not {len(words)}")
    words = [int(word) & 0xFFFFFFFF for word in words]
    head = words[0]
    symbols = head & 0xF
    mask = (head >> 16) & 0x3FFF
    dmrs = [bool(mask >> l & 1) for l in range(symbols)]
    data_res = []
    for l in range(symbols):
        word = words[1 + l // 2]
        data_res.append((word >> 16 if l % 2 else word) & 0xFFF)

    # per hop counts
    reserved, ack, csi1, csi2 = [], [], [], []
    for hop in range(2):
        counts, csi = words[8 + 2 * hop], words[9 + 2 * hop]
        reserved.append(counts & 0xFFFF)
        ack.append(counts >> 16)
        csi1.append(csi & 0xFFFF)
        csi2.append(csi >> 16)
    return Record(symbols, bool(head >> 4 & 1), bool(head >> 5 & 1), dmrs, data_res, reserved, ack, csi1, csi2)


def encode(record, address=0):
    """Inverse of decode, with the UCI output address in words 12 and 13."""
    mask = sum(1 << l for l in range(record.symbols) if record.dmrs[l])
    words = [0] * 16
    words[0] = record.symbols | record.hopping << 4 | record.ack_small << 5 | mask << 16
    for l in range(record.symbols):
        words[1 + l // 2] |= record.data_res[l] << (16 if l % 2 else 0)
    for hop in range(2):
        words[8 + 2 * hop] = record.reserved[hop] | record.ack[hop] << 16
        words[9 + 2 * hop] = record.csi1[hop] | record.csi2[hop] << 16
    words[12] = address & 0xFFFFFFFF
    words[13] = address >> 32 & 0xFFFFFFFF
    return words


def hop_bounds(record):
    """Symbol range [start, end) of each hop."""
    if record.hopping:
        half = record.symbols // 2
        return [(0, half), (half, record.symbols)]
    return [(0, record.symbols)]


def first_after_dmrs(record, start, end):
    """l(i), the symbol after the first run of DMRS symbols of the hop, or None."""
    l = start
    while l < end and not record.dmrs[l]:
        l += 1
    if l == end:
        return None
    while l < end and record.dmrs[l]:
        l += 1
    return l if l < end else None


def first_non_dmrs(record, start, end):
    """l_CSI(i), the first symbol of the hop without DMRS, or None."""
    for l in range(start, end):
        if not record.dmrs[l]:
            return l
    return None


class Placement:
    """The sets of section 6.2.7 for one record, the labels following them."""

    def __init__(self, record):
        self.record = record
        symbols = record.symbols
        self.ulsch = [list(range(record.data_res[l])) for l in range(symbols)]
        self.uci = [[] if record.dmrs[l] else list(self.ulsch[l]) for l in range(symbols)]
        self.rvd = [[] for _ in range(symbols)]
        self.labels = [[None] * record.data_res[l] for l in range(symbols)]
        self.hops = hop_bounds(record)

    def start(self, which, hop, count):
        start, end = self.hops[hop]
        l = first_after_dmrs(self.record, start, end) if which == "ack" else first_non_dmrs(self.record, start, end)
        if l is None and count > 0:
            raise ValueError(f"hop {hop} has no start symbol for {which}")
        return l

    def check_symbol(self, l, name, hop):
        if l >= self.record.symbols:
            raise ValueError(f"{name} of hop {hop} runs past the last symbol")

    @staticmethod
    def spread(available, remaining):
        """Step d and m_RE,count of a symbol with `available` REs and `remaining` REs still to place."""
        if remaining >= available:
            return 1, available
        return available // remaining, remaining

    def take(self, l, chosen):
        """Remove chosen REs from the UCI and UL-SCH sets of symbol l."""
        gone = set(chosen)
        self.uci[l] = [k for k in self.uci[l] if k not in gone]
        self.ulsch[l] = [k for k in self.ulsch[l] if k not in gone]

    # Step 1. A hop's loop runs on past its hop until the count is placed, and the REs that hop 0 reserved
    # are not reserved again for hop 1
    def reserve(self):
        for hop, target in enumerate(self.record.reserved[:len(self.hops)]):
            l = self.start("ack", hop, target)
            count = 0
            while count < target:
                self.check_symbol(l, "reserved set", hop)
                reserved = set(self.rvd[l])
                free = [k for k in self.uci[l] if k not in reserved]
                if free:
                    d, res = self.spread(len(free), target - count)
                    self.rvd[l] = sorted(self.rvd[l] + [free[j * d] for j in range(res)])
                    count += res
                l += 1

    # Step 2
    def place_ack(self):
        for hop, target in enumerate(self.record.reserved[:len(self.hops)]):
            l = self.start("ack", hop, target)
            count = 0
            while count < target:
                self.check_symbol(l, "HARQ-ACK", hop)
                available = len(self.uci[l])
                if available > 0:
                    d, res = self.spread(available, target - count)
                    chosen = [self.uci[l][j * d] for j in range(res)]
                    for k in chosen:
                        self.labels[l][k] = "A"
                    count += res
                    self.take(l, chosen)
                l += 1

    # Step 3, CSI part 1 outside the reserved set
    def place_csi1(self):
        for hop, target in enumerate(self.record.csi1[:len(self.hops)]):
            l = self.start("csi", hop, target)
            if target == 0:
                continue
            count = 0
            while l < self.record.symbols and len(self.uci[l]) - len(self.rvd[l]) <= 0:
                l += 1
            while count < target:
                self.check_symbol(l, "CSI part 1", hop)
                available = len(self.uci[l]) - len(self.rvd[l])
                if available > 0:
                    d, res = self.spread(available, target - count)
                    reserved = set(self.rvd[l])
                    temp = [k for k in self.uci[l] if k not in reserved]
                    chosen = [temp[j * d] for j in range(res)]
                    for k in chosen:
                        self.labels[l][k] = "1"
                    count += res
                    self.take(l, chosen)
                l += 1

    # Step 3, CSI part 2 over every UCI RE left, the reserved set included
    def place_csi2(self):
        for hop, target in enumerate(self.record.csi2[:len(self.hops)]):
            l = self.start("csi", hop, target)
            if target == 0:
                continue
            count = 0
            while l < self.record.symbols and len(self.uci[l]) <= 0:
                l += 1
            while count < target:
                self.check_symbol(l, "CSI part 2", hop)
                available = len(self.uci[l])
                if available > 0:
                    d, res = self.spread(available, target - count)
                    chosen = [self.uci[l][j * d] for j in range(res)]
                    for k in chosen:
                        self.labels[l][k] = "2"
                    count += res
                    self.take(l, chosen)
                l += 1

    # Step 4
    def place_ulsch(self):
        for l in range(self.record.symbols):
            for k in self.ulsch[l]:
                self.labels[l][k] = "U"

    # Step 5, hop 1 over the reserved REs that hop 0's HARQ-ACK left
    def puncture_ack(self):
        for hop, target in enumerate(self.record.ack[:len(self.hops)]):
            l = self.start("ack", hop, target)
            count = 0
            while count < target:
                self.check_symbol(l, "HARQ-ACK", hop)
                free = [k for k in self.rvd[l] if not self.labels[l][k].startswith("A")]
                if free:
                    d, res = self.spread(len(free), target - count)
                    for j in range(res):
                        k = free[j * d]
                        self.labels[l][k] = "A" + self.labels[l][k]
                    count += res
                l += 1

    def run(self):
        if self.record.ack_small:
            self.reserve()
        else:
            self.place_ack()
        self.place_csi1()
        self.place_csi2()
        self.place_ulsch()
        if self.record.ack_small:
            self.puncture_ack()
        return self.labels


def place(record):
    """Label of every data RE of every symbol: U, A, 1, 2, AU or A2."""
    if not 1 <= record.symbols <= MAX_SYMBOLS:
        raise ValueError(f"{record.symbols} symbols")
    return Placement(record).run()

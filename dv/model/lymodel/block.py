"""Transaction model of the whole block: registers, descriptors, jobs and results."""

import dataclasses
import struct

import numpy as np

from . import basegraph, crc, decoder, load, uci

# Error codes
ERR_NONE = 0x00
ERR_DESC_READ = 0x01
ERR_GRAPH = 0x02
ERR_RATE = 0x03
ERR_SIZE = 0x04
ERR_ITER = 0x06
ERR_SB_RANGE = 0x07
ERR_RESULT_RANGE = 0x08
ERR_DEADLINE_RANGE = 0x09
ERR_UCI_READ = uci.ERR_UCI_READ
ERR_NO_ULSCH = uci.ERR_NO_ULSCH
ERR_UCI_RANGE = uci.ERR_UCI_RANGE
ERR_UCI_FIT = uci.ERR_UCI_FIT
ERR_UCI_ULSCH = uci.ERR_UCI_ULSCH
ERR_UCI_OUT_RANGE = uci.ERR_UCI_OUT_RANGE
ERR_LLR_READ = 0x10
ERR_SB_READ = 0x11
ERR_SB_WRITE = 0x12
ERR_SB_WINDOW = 0x13
ERR_RESULT_WRITE = 0x14
ERR_DEADLINE = 0x20
ERR_CB_FAIL = 0x30
ERR_TB_CRC = 0x31

# Contexts are per engine slice; large_one is the large build with one slice
BUILDS = {
    "large": {"lanes": 384, "contexts": 4, "engines": 2, "stage_buffers": 3, "ues": 64},
    "small": {"lanes": 96, "contexts": 2, "engines": 1, "stage_buffers": 2, "ues": 16},
    "large_one": {"lanes": 384, "contexts": 4, "engines": 1, "stage_buffers": 3, "ues": 64},
    "reduced": {"lanes": 96, "contexts": 1, "engines": 1, "stage_buffers": 2, "ues": 4},
}
C_MAX = 152
HARQ_PROCESSES = 16
TAGS_PER_UE = 4
DESC_BYTES = 64
RECORD_BYTES = 8
CPL_BYTES = 32
ADDR_MASK = (1 << 40) - 1
ID_VALUE = 0x4C590100
HORIZON_RESET = 0x40000000

# Global registers
REG_ID = 0x0000
REG_BUILD = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_CYCLE_LO = 0x0010
REG_CYCLE_HI = 0x0014
REG_HORIZON = 0x0018
REG_IRQ_STATUS = 0x0020
REG_IRQ_ENABLE = 0x0024
REG_CPL_ERR = 0x0028
REG_CPL_PENDING_0 = 0x0030
REG_CPL_PENDING_1 = 0x0034
COUNTERS = {
    0x40: "jobs_accepted", 0x44: "jobs_rejected", 0x48: "tb_pass", 0x4C: "tb_fail",
    0x50: "cb_pass", 0x54: "cb_fail", 0x58: "deadline_aborts", 0x5C: "evictions",
    0x60: "mem_errors", 0x64: "cpl_write_errors", 0x68: "engine_busy", 0x6C: "engine_issue",
    0x70: "engine_multi", 0x74: "engine_multi_issue",
}
# Issue counters of the second engine slice, present only in a build with two
SLICE1_COUNTERS = {0x78: "engine1_busy", 0x7C: "engine1_issue", 0x80: "engine1_multi", 0x84: "engine1_multi_issue"}
# Counters that depend on timing or on how many bursts an injected error hits
TIMING_COUNTERS = {"evictions", "engine_busy", "engine_issue", "engine_multi", "engine_multi_issue"} | set(
    SLICE1_COUNTERS.values())
# Jobs completed with UCI present and UCI complete clear. The model always counts them, but only the
# builds listed here show the counter in the register map, because the testbench reads every counter
# of the map and only those builds' RTL has it.
UCI_COUNTERS = {0x88: "uci_incomplete"}
UCI_COUNTER_BUILDS = frozenset()


def counters(build, uci_counter=None):
    """Counter addresses and names of a build."""
    found = dict(COUNTERS)
    if BUILDS[build]["engines"] > 1:
        found.update(SLICE1_COUNTERS)
    if uci_counter is None:
        uci_counter = build in UCI_COUNTER_BUILDS
    if uci_counter:
        found.update(UCI_COUNTERS)
    return found

# Per-UE registers
UE_BASE = 0x1000
UE_STRIDE = 0x80
UE_FIELDS = {
    0x00: "enable", 0x04: "cfg", 0x08: "desc_base_lo", 0x0C: "desc_base_hi", 0x10: "desc_size",
    0x14: "desc_prod", 0x18: "desc_cons", 0x1C: "status", 0x20: "cpl_base_lo", 0x24: "cpl_base_hi",
    0x28: "cpl_size", 0x2C: "cpl_idx", 0x30: "cpl_read", 0x38: "sb_base_lo", 0x3C: "sb_base_hi",
    0x40: "sb_limit_lo", 0x44: "sb_limit_hi", 0x48: "res_base_lo", 0x4C: "res_base_hi",
    0x50: "res_limit_lo", 0x54: "res_limit_hi",
}
UE_WRITABLE_MASK = {
    "enable": 0x1, "cfg": 0x1FF07, "desc_base_lo": 0xFFFFFFC0, "desc_base_hi": 0xFF, "desc_size": 0xFFFF,
    "cpl_base_lo": 0xFFFFFFE0, "cpl_base_hi": 0xFF, "cpl_size": 0xFFFF,
    "sb_base_lo": 0xFFFFFFE0, "sb_base_hi": 0xFF, "sb_limit_lo": 0xFFFFFFE0, "sb_limit_hi": 0xFF,
    "res_base_lo": 0xFFFFFFE0, "res_base_hi": 0xFF, "res_limit_lo": 0xFFFFFFE0, "res_limit_hi": 0xFF,
}
RING_FIELDS = {"desc_base_lo", "desc_base_hi", "desc_size", "cpl_base_lo", "cpl_base_hi", "cpl_size"}


class Memory:
    """Sparse byte memory; unwritten bytes read as zero."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def _page(self, number, create):
        page = self.pages.get(number)
        if page is None and create:
            page = self.pages[number] = np.zeros(self.PAGE, dtype=np.uint8)
        return page

    def write(self, address, data):
        """Store bytes at address."""
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        offset = 0
        while offset < len(data):
            number, start = divmod(address + offset, self.PAGE)
            count = min(self.PAGE - start, len(data) - offset)
            self._page(number, True)[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, address, length):
        """Bytes at address."""
        out = np.zeros(length, dtype=np.uint8)
        offset = 0
        while offset < length:
            number, start = divmod(address + offset, self.PAGE)
            count = min(self.PAGE - start, length - offset)
            page = self._page(number, False)
            if page is not None:
                out[offset:offset + count] = page[start:start + count]
            offset += count
        return out.tobytes()

    def runs(self):
        """Contiguous written runs as (address, bytes), for pages that were touched."""
        result = []
        for number in sorted(self.pages):
            result.append((number * self.PAGE, self.pages[number].tobytes()))
        return result


class Expected:
    """Bytes the block must write, each with a compare mask (1 bits are checked)."""

    def __init__(self):
        self.data = Memory()
        self.mask = Memory()
        self.touched = Memory()

    def put(self, address, data, mask=None):
        """Record a write of data at address; mask None checks every bit."""
        data = bytes(data)
        self.data.write(address, data)
        self.mask.write(address, bytes([0xFF]) * len(data) if mask is None else bytes(mask))
        self.touched.write(address, bytes([1]) * len(data))

    def unknown(self, address, length):
        """A range the block may or may not write (compared with mask 0)."""
        self.put(address, bytes(length), bytes(length))

    def regions(self):
        """Dict address -> (data, mask) of maximal written runs."""
        out = {}
        for base, flags in self.touched.runs():
            flags = np.frombuffer(flags, dtype=np.uint8)
            edges = np.flatnonzero(np.diff(np.concatenate(([0], flags, [0]))))
            for start, end in zip(edges[0::2], edges[1::2]):
                address = base + int(start)
                out[address] = (self.data.read(address, int(end - start)), self.mask.read(address, int(end - start)))
        return _merge_adjacent(out)


def _merge_adjacent(regions):
    merged = {}
    for address in sorted(regions):
        data, mask = regions[address]
        if merged:
            last = max(merged)
            last_data, last_mask = merged[last]
            if last + len(last_data) == address:
                merged[last] = (last_data + data, last_mask + mask)
                continue
        merged[address] = (data, mask)
    return merged


@dataclasses.dataclass
class Descriptor:
    zc: int
    bg2: int
    rv: int
    qm: int
    layers: int
    tbcrc24: int
    kp: int
    filler: int
    c: int
    c_first: int
    harq: int
    ndi: int
    iter_cap: int
    ncb: int
    e_first: int
    e_rest: int
    deadline: int
    sw_tag: int
    sb_offset: int
    llr_addr: int
    out_addr: int
    status_addr: int
    uci_present: int = 0
    uci_addr: int = 0

    @property
    def graph(self):
        return 2 if self.bg2 else 1

    @property
    def payload_bits(self):
        return self.kp - 24 * (self.c > 1)

    @property
    def stride(self):
        return load.stride(self.ncb, load.FORMAT_8)

    def stride_of(self, form):
        """Stride of the soft buffers in a format."""
        return load.stride(self.ncb, form)

    def e_of(self, index):
        """E of code block index."""
        return self.e_first if index < self.c_first else self.e_rest

    def used_e(self):
        """E values in use by this job."""
        used = []
        if self.c_first > 0:
            used.append(self.e_first)
        if self.c_first < self.c:
            used.append(self.e_rest)
        return used


def parse_descriptor(raw):
    """Descriptor fields from its 64 bytes."""
    w = struct.unpack("<16I", bytes(raw))
    return Descriptor(
        zc=w[0] & 0x1FF, bg2=(w[0] >> 12) & 1, rv=(w[0] >> 16) & 3, qm=(w[0] >> 20) & 0xF,
        layers=(w[0] >> 24) & 7, tbcrc24=(w[0] >> 28) & 1,
        kp=w[1] & 0x3FFF, filler=(w[1] >> 16) & 0x3FFF,
        c=w[2] & 0xFF, c_first=(w[2] >> 8) & 0xFF, harq=(w[2] >> 16) & 0xF, ndi=(w[2] >> 20) & 1,
        iter_cap=(w[2] >> 24) & 0x1F, ncb=w[3] & 0x7FFF, e_first=w[4] & 0xFFFF, e_rest=w[4] >> 16,
        deadline=w[5], sw_tag=w[6], sb_offset=w[7],
        llr_addr=(w[8] | w[9] << 32) & ADDR_MASK, out_addr=(w[10] | w[11] << 32) & ADDR_MASK,
        status_addr=(w[12] | w[13] << 32) & ADDR_MASK, uci_present=int(uci.descriptor_uci(w[14:16])[0]),
        uci_addr=uci.descriptor_uci(w[14:16])[1])


def pack_descriptor(d):
    """64 bytes of a descriptor (ignored words zero)."""
    words = [
        d.zc | d.bg2 << 12 | d.rv << 16 | d.qm << 20 | d.layers << 24 | d.tbcrc24 << 28,
        d.kp | d.filler << 16,
        d.c | d.c_first << 8 | d.harq << 16 | d.ndi << 20 | d.iter_cap << 24,
        d.ncb, d.e_first | d.e_rest << 16, d.deadline, d.sw_tag, d.sb_offset,
        d.llr_addr & 0xFFFFFFFF, d.llr_addr >> 32, d.out_addr & 0xFFFFFFFF, d.out_addr >> 32,
        d.status_addr & 0xFFFFFFFF, d.status_addr >> 32,
        d.uci_present | d.uci_addr & 0xFFFFFFC0, d.uci_addr >> 32 & 0xFF,
    ]
    return struct.pack("<16I", *[word & 0xFFFFFFFF for word in words])


def _signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def _inside(start, length, base, limit):
    return base <= start and start + length <= limit


def validate(d, snap, cycle, horizon, open_deadlines=(), uci_record=None, uci_read_error=False):
    """Error code of the first failing validation rule, ERR_NONE when accepted. A job with UCI present
    takes its parsed record, or a read error of the record."""
    if d.uci_present:
        error = uci.validate_early(d, uci_read_error)
        if error != ERR_NONE:
            return error

    graph = d.graph
    shape = basegraph.SHAPE[graph]
    if basegraph.set_index(d.zc) is None or d.kp + d.filler != shape["info"] * d.zc or d.kp < 2 * d.zc:
        return ERR_GRAPH

    if d.c == 0 or d.c > C_MAX or d.c_first > d.c:
        return ERR_SIZE
    if d.payload_bits <= 0 or d.payload_bits % 8:
        return ERR_SIZE
    if d.c > 1 and not d.tbcrc24:
        return ERR_SIZE

    full = load.FULL_COLUMNS[graph] * d.zc
    if d.qm not in (1, 2, 4, 6, 8) or not 1 <= d.layers <= 4:
        return ERR_RATE
    if d.ncb > full or d.ncb < (shape["info"] + 2) * d.zc:
        return ERR_RATE
    if any(e == 0 or e % (d.layers * d.qm) for e in d.used_e()):
        return ERR_RATE

    if d.iter_cap == 0:
        return ERR_ITER

    extent = d.c * d.stride_of(snap.get("sb_format", load.FORMAT_8))
    if d.sb_offset % 32 or not _inside(snap["sb_base"] + d.sb_offset, extent, snap["sb_base"], snap["sb_limit"]):
        return ERR_SB_RANGE

    payload_bytes = d.payload_bits // 8
    if d.status_addr % 8:
        return ERR_RESULT_RANGE
    if not _inside(d.out_addr, d.c * payload_bytes, snap["res_base"], snap["res_limit"]):
        return ERR_RESULT_RANGE
    if not _inside(d.status_addr, RECORD_BYTES * d.c, snap["res_base"], snap["res_limit"]):
        return ERR_RESULT_RANGE

    ahead = _signed32(d.deadline - cycle)
    if ahead <= 0 or ahead > horizon:
        return ERR_DEADLINE_RANGE
    if any(_signed32(d.deadline - other) < 0 for other in open_deadlines):
        return ERR_DEADLINE_RANGE

    if d.uci_present:
        return uci.validate(d, uci_record, snap["res_base"], snap["res_limit"])
    return ERR_NONE


@dataclasses.dataclass
class Record:
    index: int
    passed: bool = False
    crc24b_ok: bool = False
    combined: bool = False
    flushed: bool = False
    iterations: int = 0
    weight: int = decoder.WEIGHT_NONE
    error: int = ERR_NONE
    decoded: bool = False
    partial_crc: int = 0
    reloaded: bool = False
    open_counts: bool = False

    def pack(self):
        """8 bytes of the status record and its compare mask."""
        flags = self.passed | self.crc24b_ok << 1 | self.combined << 2 | self.flushed << 3 | self.reloaded << 4
        data = struct.pack("<BBHBBH", flags, self.iterations, self.weight, self.error, 0, self.index)
        mask = bytearray([0xFF] * RECORD_BYTES)
        if self.open_counts:
            mask[1:4] = bytes(3)
        return data, bytes(mask)


@dataclasses.dataclass
class Completion:
    ue: int
    sequence: int
    index: int
    slot: int
    sw_tag: int
    phase: int
    tb_pass: bool
    tb_crc_ok: bool
    rejected: bool
    error: int
    c: int
    passed: int
    iterations: int
    mask_tb_crc: bool = False
    mask_descriptor: bool = False
    write_failed: bool = False
    loose: tuple = ()
    uci_present: bool = False
    uci_complete: bool = False

    def pack(self):
        """32 bytes of the completion entry and its compare mask."""
        data, mask = self._pack()
        words = list(struct.unpack("<8I", mask))
        for word, bits in self.loose:
            words[word] &= ~bits & 0xFFFFFFFF
        return data, struct.pack("<8I", *words)

    def _pack(self):
        word1 = (self.phase | self.tb_pass << 1 | self.tb_crc_ok << 2 | self.rejected << 3 | self.uci_present << 4 |
                 self.uci_complete << 5 | self.error << 8 | self.slot << 16)
        data = struct.pack("<8I", self.sw_tag, word1, self.c | self.passed << 16, self.iterations, 0, 0, 0, 0)
        word1_mask = 0xFFFFFFFF & ~(0x4 if self.mask_tb_crc else 0)
        tag_mask = 0 if self.mask_descriptor else 0xFFFFFFFF
        count_mask = 0xFFFF0000 if self.mask_descriptor else 0xFFFFFFFF
        mask = struct.pack("<8I", tag_mask, word1_mask, count_mask, 0xFFFFFFFF, 0, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF)
        return data, mask


@dataclasses.dataclass
class UciLoads:
    streams: list
    failed: set
    complete: bool = None


class UserEquipment:
    def __init__(self):
        self.regs = {name: 0 for name in UE_FIELDS.values()}
        self.harq = [load.HarqEntry() for _ in range(HARQ_PROCESSES)]
        self.fetched = 0
        self.completed = 0
        self.recent = []

    def address(self, low, high):
        return (self.regs[low] | self.regs[high] << 32) & ADDR_MASK

    def snapshot(self):
        return {
            "scale": self.regs["cfg"] & 7,
            "sb_format": self.regs["cfg"] >> 16 & 1,
            "sb_base": self.address("sb_base_lo", "sb_base_hi"),
            "sb_limit": self.address("sb_limit_lo", "sb_limit_hi"),
            "res_base": self.address("res_base_lo", "res_base_hi"),
            "res_limit": self.address("res_limit_lo", "res_limit_hi"),
        }

    def unread(self):
        size = self.regs["cpl_size"]
        return (self.regs["cpl_idx"] - self.regs["cpl_read"]) % size if size else 0


# Injected events, keyed with sequence = the UE's count of fetched descriptors since reset:
#   ("desc_read", ue, sequence): True
#   ("uci_read", ue, sequence): True when a beat of the UCI record reads with an error
#   ("llr_read" | "sb_read" | "sb_write", ue, sequence, cb): True. In a job with UCI, llr_read is a read error
#       of the reload from the LLRs after an eviction, and llr_beats below places the first load's errors
#   ("llr_beats", ue, sequence, cb): grid beats whose read by the code block's first load returned an error,
#       numbered from 0 at the aligned beat that holds the grid's first byte
#   ("deadline", ue, sequence, cb): "waiting" (never loaded), "loading", the layer boundaries passed before
#       the stop, or "stopped" when timing decides whether the stop came in the load or in decoding, which
#       leaves the record's iteration count and weight and the job's iteration count open (new data only)
#   ("result_write" | "cpl_write" | "uci_write", ue, sequence): True
#   ("reload", ue, sequence, cb): True when a code block of a 4-bit retransmission decodes after a reload
#   ("cycle", ue, sequence): CYCLE_LO when the descriptor is validated
#   ("open", ue, sequence): sequences of the UE's accepted jobs still unfinished at that fetch.
# Without "open" we take the accepted jobs among the UE's three previous fetches, the most
# that can still hold a tag, so tests with decreasing deadlines must say which are open.
class Block:
    """The block as seen at its ports, advanced from one quiet point to the next."""

    def __init__(self, build="large", memory=None, uci_counter=None):
        self.build = BUILDS[build]
        self.counter_map = counters(build, uci_counter)
        self.memory = memory if memory is not None else Memory()
        self.expected = Expected()
        self.ues = [UserEquipment() for _ in range(self.build["ues"])]
        self.ctrl = 0
        self.horizon = HORIZON_RESET
        self.irq_status = 0
        self.irq_enable = 0
        self.cpl_err = 0
        self.counters = {name: 0 for name in self.counter_map.values()}
        self.counters.update({name: 0 for name in UCI_COUNTERS.values()})
        self.masked_counters = set(TIMING_COUNTERS)
        self.completions = []
        self.reload_variants = []
        self.records = {}
        self.deadlines = {}

    # Registers

    def write_reg(self, address, value, strobe=0xF):
        """AXI4-Lite write as the block takes it."""
        # No strobe changes nothing, and W1C bits take only the strobed bytes
        if not strobe & 0xF:
            return
        current, _ = self.read_reg(address)
        bytes_mask = sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)
        written = value & bytes_mask
        value = written | (current & ~bytes_mask)
        if address == REG_CTRL:
            self.ctrl = value & 1
        elif address == REG_HORIZON:
            self.horizon = value
        elif address == REG_IRQ_STATUS:
            cleared = written & 0x1E
            self.irq_status &= ~cleared
            if cleared & 0x2:
                self.cpl_err = 0
        elif address == REG_IRQ_ENABLE:
            self.irq_enable = value & 0x1F
        elif address in self.counter_map:
            name = self.counter_map[address]
            self.counters[name] = 0
            if name not in TIMING_COUNTERS:
                self.masked_counters.discard(name)
        elif UE_BASE <= address < UE_BASE + UE_STRIDE * len(self.ues):
            ue = self.ues[(address - UE_BASE) // UE_STRIDE]
            name = UE_FIELDS.get((address - UE_BASE) % UE_STRIDE)
            if name is None:
                return
            if name in RING_FIELDS and ue.regs["enable"]:
                return
            if name == "desc_prod":
                if (value & 0xFFFF) < ue.regs["desc_size"]:
                    ue.regs["desc_prod"] = value & 0xFFFF
            elif name == "cpl_read":
                if (value & 0xFFFF) < ue.regs["cpl_size"]:
                    ue.regs["cpl_read"] = value & 0xFFFF
            elif name in ("desc_size", "cpl_size"):
                # A ring of fewer than two entries is refused, and the register keeps its value
                if (value & 0xFFFF) >= 2:
                    ue.regs[name] = value & 0xFFFF
            elif name in UE_WRITABLE_MASK:
                ue.regs[name] = value & UE_WRITABLE_MASK[name]

    def irq_cpl(self):
        return any(ue.regs["enable"] and ue.regs["cpl_idx"] != ue.regs["cpl_read"] for ue in self.ues)

    def read_reg(self, address):
        """(value, compare mask) of a register read at a quiet point."""
        if address == REG_ID:
            return ID_VALUE, 0xFFFFFFFF
        if address == REG_BUILD:
            build = self.build
            return build["lanes"] | build["contexts"] << 16 | build["engines"] << 20 | build["ues"] << 24, 0xFFFFFFFF
        if address == REG_CTRL:
            return self.ctrl, 0xFFFFFFFF
        if address == REG_STATUS:
            return 1, 0xFFFFFFFF
        if address in (REG_CYCLE_LO, REG_CYCLE_HI):
            return 0, 0
        if address == REG_HORIZON:
            return self.horizon, 0xFFFFFFFF
        if address == REG_IRQ_STATUS:
            return self.irq_status | self.irq_cpl(), 0xFFFFFFFF
        if address == REG_IRQ_ENABLE:
            return self.irq_enable, 0xFFFFFFFF
        if address == REG_CPL_ERR:
            return self.cpl_err, 0xFFFFFFFF
        if address in (REG_CPL_PENDING_0, REG_CPL_PENDING_1):
            first = 0 if address == REG_CPL_PENDING_0 else 32
            bits = 0
            for u in range(first, min(first + 32, len(self.ues))):
                ue = self.ues[u]
                if ue.regs["enable"] and ue.regs["cpl_idx"] != ue.regs["cpl_read"]:
                    bits |= 1 << (u - first)
            return bits, 0xFFFFFFFF
        if address in self.counter_map:
            name = self.counter_map[address]
            return self.counters[name] & 0xFFFFFFFF, 0 if name in self.masked_counters else 0xFFFFFFFF
        if UE_BASE <= address < UE_BASE + UE_STRIDE * len(self.ues):
            ue = self.ues[(address - UE_BASE) // UE_STRIDE]
            name = UE_FIELDS.get((address - UE_BASE) % UE_STRIDE)
            if name is None:
                return 0, 0xFFFFFFFF
            if name == "status":
                return 0, 0xFFFFFFFF
            return ue.regs[name], 0xFFFFFFFF
        return 0, 0xFFFFFFFF

    def irq(self):
        """Level of the interrupt output at a quiet point."""
        value, _ = self.read_reg(REG_IRQ_STATUS)
        return bool(value & self.irq_enable)

    # Jobs

    def run(self, cycle=0, events=None):
        """Fetch and complete every descriptor the fetch rules allow; returns the new completions."""
        events = events or {}
        done = []
        progress = True
        while progress and self.ctrl:
            progress = False
            for number, ue in enumerate(self.ues):
                if self._may_fetch(ue):
                    done.append(self._job(number, ue, cycle, events))
                    progress = True
        self.completions += done
        return done

    def _may_fetch(self, ue):
        regs = ue.regs
        if not regs["enable"] or regs["desc_size"] < 2 or regs["cpl_size"] < 2:
            return False
        if regs["desc_cons"] == regs["desc_prod"]:
            return False
        return ue.unread() + 1 <= regs["cpl_size"] - 1

    def _job(self, number, ue, cycle, events):
        sequence = ue.fetched
        ue.fetched += 1
        slot = ue.regs["desc_cons"]
        ue.regs["desc_cons"] = (slot + 1) % ue.regs["desc_size"]
        address = ue.address("desc_base_lo", "desc_base_hi") + DESC_BYTES * slot
        d = parse_descriptor(self.memory.read(address, DESC_BYTES))
        snap = ue.snapshot()
        record = uci.parse_record(self.memory.read(d.uci_addr, uci.RECORD_BYTES)) if d.uci_present else None

        if events.get(("desc_read", number, sequence)):
            error = ERR_DESC_READ
        else:
            open_jobs = events.get(("open", number, sequence))
            if open_jobs is None:
                open_jobs = [s for s in ue.recent if s >= sequence - (TAGS_PER_UE - 1)]
            open_deadlines = [self.deadlines[(number, s)] for s in open_jobs if (number, s) in self.deadlines]
            error = validate(d, snap, events.get(("cycle", number, sequence), cycle), self.horizon, open_deadlines,
                             record, events.get(("uci_read", number, sequence), False))

        if error != ERR_NONE:
            self.counters["jobs_rejected"] += 1
            self.irq_status |= 0x8
            completion = Completion(number, sequence, 0, slot, d.sw_tag, 0, False, False, True, error, d.c, 0, 0,
                                    mask_descriptor=error == ERR_DESC_READ)
        else:
            self.counters["jobs_accepted"] += 1
            self.deadlines[(number, sequence)] = d.deadline
            ue.recent.append(sequence)
            completion = self._decode_job(number, ue, sequence, slot, d, snap, events, record)
        self._complete(number, ue, completion, events)
        return completion

    def _decode_job(self, number, ue, sequence, slot, d, snap, events, uci_record=None):
        graph = d.graph
        form = snap.get("sb_format", load.FORMAT_8)
        shape = load.CodeShape(graph, d.zc, d.kp, d.ncb)
        start = load.k0(graph, d.rv, d.ncb, d.zc)
        entry = ue.harq[d.harq]
        shape_key = (d.bg2, d.zc, d.c, d.ncb, snap["sb_base"] + d.sb_offset)
        l_old, combined, flushed = load.harq_lookup(entry, d.ndi, shape_key, form)
        l_new = max([l_old] + [load.fill_end(shape, start, e) for e in d.used_e()])
        layers = load.layer_count(graph, d.zc, l_new)
        payload_bytes = d.payload_bits // 8
        result_error = events.get(("result_write", number, sequence))
        written_bytes = load.extent(l_new, form)

        # A 4-bit retransmission has no copy of its combined values but the quantized one
        reloadable = form == load.FORMAT_4 and combined
        loads = self._uci_loads(number, sequence, d, snap, uci_record, events) if d.uci_present else None

        records = []
        variants = {}
        entry_valid = True
        llr_offset = 0
        for index in range(d.c):
            e = d.e_of(index)
            llr_address = d.llr_addr + llr_offset
            llr_offset += e
            sb_address = snap["sb_base"] + d.sb_offset + index * d.stride_of(form)
            record = Record(index, combined=combined, flushed=flushed)
            records.append(record)
            key = (number, sequence, index)
            stop = events.get(("deadline",) + key)

            # A code block that is never decoded combined nothing
            if stop in ("waiting", "loading", "stopped"):
                if stop == "stopped" and combined:
                    raise ValueError(f"code block {index} combines, so a stop in decoding would show it")
                record.error = ERR_DEADLINE
                record.combined = False
                record.open_counts = stop == "stopped"
                self.counters["deadline_aborts"] += 1
                entry_valid = False
                if stop != "waiting":
                    self.expected.unknown(sb_address, written_bytes)
                # A block stopped in decoding may write its payload
                if stop == "stopped":
                    self.expected.unknown(d.out_addr + index * payload_bytes, payload_bytes)
                continue
            # In a job with UCI, llr_read is an error on the reload from the LLRs after an eviction,
            # which only a 4-bit job of new data has. Its first load had already written the soft buffer.
            reload_failed = loads is not None and bool(events.get(("llr_read",) + key))
            if reload_failed and (form != load.FORMAT_4 or combined):
                raise ValueError(f"code block {index} of a job with UCI reloads from its soft buffer, not its LLRs")
            if events.get(("llr_read",) + key) or (loads is not None and index in loads.failed):
                record.error = ERR_LLR_READ
                record.combined = False
                self._memory_error()
                entry_valid = False
                if reload_failed:
                    self.expected.unknown(sb_address, written_bytes)
                continue

            if events.get(("sb_read",) + key):
                record.error = ERR_SB_READ
                record.combined = False
                self._memory_error()
                entry_valid = False
                self.expected.unknown(sb_address, written_bytes)
                continue

            if loads is not None:
                llrs = loads.streams[index]
            else:
                llrs = load.scale(np.frombuffer(self.memory.read(llr_address, e), dtype=np.int8), snap["scale"])
            staged = load.stage(shape, start, llrs, d.qm)
            soft = load.unpack(self.memory.read(sb_address, load.extent(l_old, form)), l_old, form)
            buffer = load.combine(soft, staged, l_old, l_new)
            written = load.pack(buffer, form)
            self.memory.write(sb_address, written)
            if events.get(("sb_write",) + key):
                record.error = ERR_SB_WRITE
                self._memory_error()
                entry_valid = False
                self.expected.unknown(sb_address, written_bytes)
            else:
                self.expected.put(sb_address, written)

            abort_after = stop if isinstance(stop, int) else None
            out_address = d.out_addr + index * payload_bytes
            reload = reloadable and events.get(("reload",) + key, False)
            record.reloaded = reload
            data = self._decode_block(record, shape, load.requantize(buffer) if reload else buffer, l_new, layers, d,
                                      abort_after)
            if record.error != ERR_NONE:
                entry_valid = False

            self.memory.write(out_address, data)
            if record.error == ERR_NONE and not result_error:
                self.expected.put(out_address, data)
            else:
                self.expected.unknown(out_address, payload_bytes)

            # The other outcome, taken when the code block is evicted and reloaded
            if reloadable and not reload and record.iterations:
                other = Record(index, combined=combined, flushed=flushed, reloaded=True)
                other_data = self._decode_block(other, shape, load.requantize(buffer), l_new, layers, d, abort_after,
                                                count=False)
                variants[index] = (other, other_data)

        for record in records:
            data, mask = record.pack()
            self.memory.write(d.status_addr + RECORD_BYTES * record.index, data)
            self.expected.put(d.status_addr + RECORD_BYTES * record.index, data, bytes(len(mask)) if result_error else mask)
            self.counters["cb_pass" if record.passed else "cb_fail"] += 1
        self.records[(number, sequence)] = records

        # HARQ entry
        if entry_valid:
            ue.harq[d.harq] = load.HarqEntry(True, d.ndi, shape_key, l_new, form)
        else:
            ue.harq[d.harq] = load.HarqEntry()

        completion = self._verdict(number, sequence, slot, d, records, result_error)
        if any(record.open_counts for record in records):
            completion.loose += ((3, 0xFFFFFFFF),)
        if loads is not None:
            completion.uci_present = True
            completion.uci_complete = loads.complete is not False
            if loads.complete is None:
                completion.loose += ((1, 0x20),)
                self.masked_counters.add("uci_incomplete")
            elif not loads.complete:
                self.counters["uci_incomplete"] += 1
        if variants and not result_error:
            self._add_variants(d, records, variants, completion, number, sequence, slot, result_error)
        return completion

    def _uci_loads(self, number, sequence, d, snap, record, events):
        """First loads of a job with UCI: the LLRs of each code block, the code blocks that fail with LLR_READ
        and UCI complete (None when it depends on how far a stopped load got). Writes the UCI area."""
        q = d.layers * d.qm
        es = uci.e_list(d)
        grid = uci.load_grid(self.memory.read(d.llr_addr, q * record.grid_res()), snap["scale"])
        ranges = uci.block_ranges(record, q, es, d.llr_addr)
        stops = [events.get(("deadline", number, sequence, index)) for index in range(d.c)]
        unread = {index for index, stop in enumerate(stops) if stop == "waiting"}
        partial = {index for index, stop in enumerate(stops) if stop in ("loading", "stopped")}

        # A range starts where the one before it ended, so nothing loads behind a block that never did
        if unread and any(index > min(unread) for index in set(range(d.c)) - unread):
            raise ValueError(f"code blocks of job {sequence} load after code block {min(unread)}, which never did")

        read_errors = set()
        for index in range(d.c):
            beats = set(events.get(("llr_beats", number, sequence, index), ()))
            if beats - set(ranges[index].beats) or (beats and index in unread):
                raise ValueError(f"code block {index} reads no beat {sorted(beats)} of the grid")
            read_errors |= {(index, beat) for beat in beats}

        write_error = bool(events.get(("uci_write", number, sequence)))
        if write_error and not uci.output_bytes(record, q):
            raise ValueError(f"job {sequence} has no UCI byte to write")
        found = uci.outcome(record, grid, q, es, d.llr_addr, read_errors, write_error, unread | partial)
        uci_error = any(beat in ranges[index].uci_beats for index, beat in read_errors)
        complete = not (uci_error or write_error or unread)
        if complete and partial:
            complete = None
        if write_error:
            self.irq_status |= 0x4

        # The model leaves the bytes of a block that never loaded unwritten, which is one of the outcomes allowed
        if found.output:
            area = bytearray(self.memory.read(record.out_addr, len(found.output)))
            for position, owner in enumerate(uci.output_owners(record, q, es, d.llr_addr)):
                if owner not in unread:
                    area[q * position:q * (position + 1)] = found.output[q * position:q * (position + 1)]
            self.memory.write(record.out_addr, area)
            self.expected.put(record.out_addr, found.output)
            for first, end in found.unknown:
                self.expected.unknown(record.out_addr + first, end - first)
        return UciLoads(found.streams, found.failed, complete)

    def _decode_block(self, record, shape, buffer, l_new, layers, d, abort_after, count=True):
        """Decode one code block into its record; returns its output bytes."""
        app = load.app_columns(shape, buffer, l_new, layers)
        outcome = decoder.decode(app, d.graph, d.zc, layers, d.iter_cap, abort_after)
        verdict = decoder.finish(outcome, d.kp, d.c, d.tbcrc24)
        record.iterations = outcome.iterations
        record.weight = outcome.weight
        record.crc24b_ok = verdict.crc24b_ok
        record.partial_crc = verdict.partial_crc
        record.decoded = not outcome.aborted
        if outcome.aborted:
            record.error = ERR_DEADLINE
            self.counters["deadline_aborts"] += count
        record.passed = verdict.passed and record.error == ERR_NONE

        # Stopped with no iteration since its last load (also during a reload): only the flush flag is kept
        if not outcome.iterations:
            record.crc24b_ok = record.combined = record.reloaded = False
        return np.packbits(verdict.payload).tobytes()

    def _verdict(self, number, sequence, slot, d, records, result_error):
        every_decoded = all(record.decoded for record in records)
        tb_crc_ok = every_decoded and crc.combine([r.partial_crc for r in records], d.payload_bits,
                                                  "24A" if d.tbcrc24 else "16") == 0
        first_error = next((record.error for record in records if record.error != ERR_NONE), ERR_NONE)
        if result_error:
            error = ERR_RESULT_WRITE
            self.irq_status |= 0x4
        elif first_error != ERR_NONE:
            error = first_error
        elif not all(record.passed for record in records):
            error = ERR_CB_FAIL
        elif not tb_crc_ok:
            error = ERR_TB_CRC
        else:
            error = ERR_NONE
        passed = sum(record.passed for record in records)
        iterations = max(record.iterations for record in records)
        return Completion(number, sequence, 0, slot, d.sw_tag, 0, error == ERR_NONE, tb_crc_ok, False, error, d.c, passed,
                          iterations, mask_tb_crc=not all(record.passed for record in records))

    def _add_variants(self, d, records, variants, completion, number, sequence, slot, result_error):
        """Reloaded outcomes of a 4-bit retransmission: records and outputs the testbench takes when the
        record's reload flag is set, and the completion fields on which the outcomes disagree left open."""
        payload_bytes = d.payload_bits // 8
        for index, (other, data) in variants.items():
            flag = d.status_addr + RECORD_BYTES * index
            record_data, record_mask = other.pack()
            self.reload_variants.append((flag, flag, record_data, record_mask))
            if other.error == ERR_NONE:
                self.reload_variants.append((flag, d.out_addr + index * payload_bytes, data, None))

        # Every mix of outcomes when few code blocks can differ, else each one alone and all of them
        indices = sorted(variants)
        if len(indices) <= 6:
            mixes = [[i for n, i in enumerate(indices) if choice >> n & 1] for choice in range(1, 1 << len(indices))]
        else:
            mixes = [[i] for i in indices] + [indices]
        main_data, _ = completion.pack()
        main_words = struct.unpack("<8I", main_data)
        loose = [0] * 8
        irq = self.irq_status
        for mix in mixes:
            mixed = [variants[r.index][0] if r.index in mix else r for r in records]
            other = self._verdict(number, sequence, slot, d, mixed, result_error)
            other.uci_present, other.uci_complete = completion.uci_present, completion.uci_complete
            other_words = struct.unpack("<8I", other.pack()[0])
            for word in range(8):
                loose[word] |= main_words[word] ^ other_words[word]
            if sum(r.passed for r in mixed) != sum(r.passed for r in records):
                self.masked_counters |= {"cb_pass", "cb_fail"}
            if other.tb_pass != completion.tb_pass:
                self.masked_counters |= {"tb_pass", "tb_fail"}
        self.irq_status = irq
        # The iteration count is the largest of a mix, which can be neither outcome's
        if loose[3]:
            loose[3] = 0xFFFFFFFF
        completion.loose = tuple((word, bits) for word, bits in enumerate(loose) if bits)

    def _memory_error(self):
        self.irq_status |= 0x10
        self.masked_counters.add("mem_errors")

    def _complete(self, number, ue, completion, events):
        size = ue.regs["cpl_size"]
        index = ue.regs["cpl_idx"]
        completion.index = index
        completion.phase = (ue.completed // size + 1) & 1
        ue.completed += 1
        address = ue.address("cpl_base_lo", "cpl_base_hi") + CPL_BYTES * index
        data, mask = completion.pack()
        if events.get(("cpl_write", number, completion.sequence)):
            completion.write_failed = True
            self.expected.unknown(address, CPL_BYTES)
            self.counters["cpl_write_errors"] += 1
            self.irq_status |= 0x2
            self.cpl_err = 1 | number << 8 | index << 16
        else:
            self.memory.write(address, data)
            self.expected.put(address, data, mask)
        ue.regs["cpl_idx"] = (index + 1) % size
        if not completion.rejected:
            self.counters["tb_pass" if completion.tb_pass else "tb_fail"] += 1

    def register_expectations(self):
        """Dict register address -> (value, mask) over every defined register."""
        addresses = [REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_HORIZON, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CPL_ERR,
                     REG_CPL_PENDING_0, REG_CPL_PENDING_1] + list(self.counter_map)
        for u in range(len(self.ues)):
            addresses += [UE_BASE + UE_STRIDE * u + offset for offset in UE_FIELDS]
        return {address: self.read_reg(address) for address in addresses}

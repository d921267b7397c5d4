#!/usr/bin/env python3
"""Top-level cases: memory image, register program and expected results from the model.

Usage: gen.py OUTDIR BUILD CASE [SEED] (writes OUTDIR/CASE/).
"""

import copy
import json
import pathlib
import struct
import sys
import types
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "model"))

from lymodel import block, decoder, load, transmit, uci  # noqa: E402
import uci_standard  # noqa: E402

LINE = 32
UE_SPACE = 0x400_0000
SPACE_BASE = 0x12_0000_0000
EPOCH_SPACE = 0x10_0000_0000
DESC_OFFSET = 0x000_0000
CPL_OFFSET = 0x001_0000
RECORD_OFFSET = 0x002_0000
LLR_OFFSET = 0x010_0000
SB_OFFSET = 0x100_0000
SB_SIZE = 0x100_0000
HARQ_SPACE = 0x10_0000
RES_OFFSET = 0x200_0000
RES_SIZE = 0x100_0000
FAR_DEADLINE = 0x1000_0000
PREFILL_LIMIT = 0x8000
TARGET_MBPS = {"large": 2300, "small": 450, "large_one": 2300}
# Deadline bound a + b * T of each build, T the largest memory latency seen
# The reduced build has fewer contexts than the small build, so the small build's bound covers it
DEADLINE_BOUND = {"large": (4000, 25), "large_one": (4000, 16), "small": (4000, 11), "reduced": (4000, 11)}
UTILIZATION_TARGET = 85
ISOLATION_SHARE = 0.70
ISOLATION_JOBS = 8
MIXED_SNR = 2.5
MIXED_NOISE_JOBS = 40
CAP_FLIP_CASE = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases" / "ldpc_cap_flip.json"
# Retransmissions: job position -> position of the failed first transmission they combine with
RETX_PATTERN_LENGTH = 8
RETX_FROM = {4: 0, 7: 3}
RETX_RVS = (2, 3, 1)
RETX_SNR = 5
CAP_FLIP_DRAWN = {"graph": 2, "zc": 40, "kp": 376, "e": 752, "iter_cap": 4, "snr": 3.0}
# Weighted sharing: jobs per unit of weight, and the rule's relative limit
SHARE_JOBS = 12
SHARE_MARGIN = 4
SHARE_SNR = 9
SHARE_TOLERANCE = 20
SHARE_LEAST = 8
GRAPH_INFO = {1: 22, 2: 10}
GRAPH_COLUMNS = {1: 66, 2: 50}


def ue_reg(ue, offset):
    return block.UE_BASE + block.UE_STRIDE * ue + offset


class Image:
    """Initial memory of the testbench, byte masks per 32-byte line."""

    def __init__(self):
        self.lines = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            line, start = divmod(address + offset, LINE)
            count = min(LINE - start, len(data) - offset)
            mask, content = self.lines.setdefault(line, [0, bytearray(LINE)])
            content[start:start + count] = data[offset:offset + count]
            self.lines[line][0] = mask | (((1 << count) - 1) << start)
            offset += count

    def save(self, path):
        with open(path, "w") as out:
            for line in sorted(self.lines):
                mask, content = self.lines[line]
                out.write(f"{line * LINE:010x} {mask:08x} {bytes(reversed(content)).hex()}\n")


class Ue:
    """Address plan and ring state of one UE in one epoch."""

    def __init__(self, number, epoch, ring, cpl):
        self.number = number
        self.base = SPACE_BASE + EPOCH_SPACE * epoch + UE_SPACE * number
        self.ring = ring
        self.cpl = cpl
        self.slot = 0
        self.prod = 0
        self.llr = self.base + LLR_OFFSET
        self.res = self.base + RES_OFFSET
        self.sb_base = self.base + SB_OFFSET
        self.sb_limit = self.sb_base + SB_SIZE
        self.res_base = self.base + RES_OFFSET
        self.res_limit = self.res_base + RES_SIZE
        self.consumed = 0
        self.held = False
        self.ndi = {}
        self.next_harq = 0
        self.used_harq = set()
        self.cfg = 0
        self.record = self.base + RECORD_OFFSET


class Case:
    def __init__(self, build, name, seed=None):
        self.build = build
        self.name = name
        # Without a seed the key stays the one every committed figure was measured on
        key = f"{name}/{build}" if seed is None else f"{name}/{build}/{seed}"
        self.rng = np.random.default_rng(zlib.crc32(key.encode()))
        self.memory = block.Memory()
        self.model = block.Block(build, self.memory)
        self.image = Image()
        self.program = []
        self.completions = []
        self.unknown = []
        self.epoch = 0
        self.ues = {}
        self.ue_count = block.BUILDS[build]["ues"]
        self.engines = block.BUILDS[build]["engines"]
        self.contexts = self.engines * block.BUILDS[build]["contexts"]
        self.events = {}
        self.desc_slots = set()
        self.tb_bits = {}
        self.watchdog = 400_000
        self.uci_counter = None
        self.uci_posted = []
        self.parts = []

    def show_uci_counter(self):
        """Expect counter 0x0088 in the register map, before anything is programmed."""
        self.uci_counter = True
        self.model = block.Block(self.build, self.memory, uci_counter=True)

    # Register and memory access, mirrored into the model

    def write(self, address, value, strobe=0xF):
        if strobe == 0xF:
            self.program.append(f"wr {address:04x} {value & 0xFFFFFFFF:08x}")
        else:
            self.program.append(f"wrs {address:04x} {value & 0xFFFFFFFF:08x} {strobe:x}")
        self.model.write_reg(address, value & 0xFFFFFFFF, strobe)

    def expect_reg(self, address):
        value, mask = self.model.read_reg(address)
        if mask:
            self.program.append(f"rd {address:04x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    def put(self, address, data):
        self.image.write(address, data)
        self.memory.write(address, data)

    def cmd(self, text):
        self.program.append(text)

    # Setup

    def start(self, irq_enable=1):
        self.cmd(f"watchdog {self.watchdog}")
        self.cmd("bound {} {}".format(*DEADLINE_BOUND[self.build]))
        self.expect_reg(block.REG_ID)
        self.expect_reg(block.REG_BUILD)
        self.write(block.REG_IRQ_ENABLE, irq_enable)
        self.write(block.REG_CTRL, 1)

    def add_ue(self, number, ring=16, cpl=16, scale=0, weight=1, form=0, sb_base=None):
        ue = Ue(number, self.epoch, ring, cpl)
        if sb_base is not None:
            ue.sb_base, ue.sb_limit = sb_base, sb_base + SB_SIZE
        self.ues[number] = ue
        ue.cfg = scale | weight << 8 | form << 16
        self.write(ue_reg(number, 0x04), ue.cfg)
        self.write(ue_reg(number, 0x08), ue.base + DESC_OFFSET)
        self.write(ue_reg(number, 0x0C), (ue.base + DESC_OFFSET) >> 32)
        self.write(ue_reg(number, 0x10), ring)
        self.write(ue_reg(number, 0x20), ue.base + CPL_OFFSET)
        self.write(ue_reg(number, 0x24), (ue.base + CPL_OFFSET) >> 32)
        self.write(ue_reg(number, 0x28), cpl)
        self.write(ue_reg(number, 0x38), ue.sb_base)
        self.write(ue_reg(number, 0x3C), ue.sb_base >> 32)
        self.write(ue_reg(number, 0x40), ue.sb_limit)
        self.write(ue_reg(number, 0x44), ue.sb_limit >> 32)
        self.write(ue_reg(number, 0x48), ue.res_base)
        self.write(ue_reg(number, 0x4C), ue.res_base >> 32)
        self.write(ue_reg(number, 0x50), ue.res_limit)
        self.write(ue_reg(number, 0x54), ue.res_limit >> 32)
        self.write(ue_reg(number, 0x00), 1)
        # Completion rings start cleared, as driver software would leave them
        self.put(ue.base + CPL_OFFSET, bytes(32 * cpl))
        return ue

    # Transport blocks

    def new_tb(self, graph, zc, kp, c=1, tbcrc24=None):
        if tbcrc24 is None:
            tbcrc24 = c > 1
        tb = transmit.transport_block(self.rng, graph, zc, kp, c, tbcrc24)
        tb.graph, tb.zc, tb.kp, tb.c, tb.tbcrc24 = graph, zc, kp, c, int(tbcrc24)
        return tb

    def post(self, ue, tb, qm=2, rv=0, layers=1, e=None, g=None, ncb=None, harq=None, ndi=None, iter_cap=8,
             snr=12.0, amplitude=10.0, llr_mode="awgn", sw_tag=None, sb_offset=None, deadline=FAR_DEADLINE,
             bound=False, out=None, status=None, overrides=None, scale=None, cb_snr=None, record=None, record_edit=None,
             uci_out=None, phase=None, poke_deadline=True):
        """Write one descriptor and its LLRs; the doorbell comes separately. With a UCI record the LLRs are the
        PUSCH grid it places, the E values follow from its UL-SCH REs unless given, and record_edit may change the
        record that goes to memory after the grid is made. Without poke_deadline the deadline word is taken as it
        stands, as a count of CYCLE_LO, and the program spends no register read on it."""
        graph, zc, kp, c = tb.graph, tb.zc, tb.kp, tb.c
        # Unrelated jobs spread over the processes, so their soft buffers don't overlap
        if harq is None:
            harq = ue.next_harq
            ue.next_harq = (ue.next_harq + 1) % block.HARQ_PROCESSES
        # A new transport block on a process toggles its NDI, a retransmission keeps it
        if ndi is None:
            last_tb, last_ndi = ue.ndi.get(harq, (None, 1))
            ndi = last_ndi if last_tb is tb else 1 - last_ndi
        if overrides is None:
            ue.ndi[harq] = (tb, ndi)
        n_full = GRAPH_COLUMNS[graph] * zc
        ncb = ncb or n_full
        shape = load.CodeShape(graph, zc, kp, ncb)
        unit = qm * layers
        if record is not None and e is None:
            g = unit * uci.ulsch_res(record)
        if e is None:
            g = g or 2 * c * kp
            symbols = g // unit
            c_first = c - symbols % c
            e_first = unit * (symbols // c)
            e_rest = unit * -(-symbols // c)
        else:
            e_first, e_rest = (e, e) if isinstance(e, int) else e
            c_first = c if e_first == e_rest else c // 2

        # LLRs of every code block, back to back at any alignment
        if scale is None:
            scale = 0
        llr_start = ue.llr + (int(self.rng.integers(0, 32)) if phase is None else phase)
        stream = []
        for index in range(c if record is None else 0):
            e_cb = e_first if index < c_first else e_rest
            bits = transmit.rate_match(tb.codewords[index], shape, rv, e_cb, qm) if e_cb else np.zeros(0, np.int8)
            level = amplitude * (1 << scale)
            if llr_mode == "zero":
                values = np.zeros(e_cb, dtype=np.int8)
            elif llr_mode == "wrong":
                values = np.where(bits == 0, -127, 127).astype(np.int8)
            elif llr_mode == "noise":
                values = np.clip(np.round(self.rng.normal(0.0, level, e_cb)), -127, 127).astype(np.int8)
            else:
                cb_level = snr if cb_snr is None else cb_snr[index]
                sigma = level / 10 ** (cb_level / 20)
                values = np.clip(transmit.llrs(self.rng, bits, level, sigma).astype(np.int16), -127, 127).astype(np.int8)
            stream.append(values.tobytes())
        llr_bytes = b"".join(stream)
        if record is not None:
            record = copy.deepcopy(record)
            level = amplitude * (1 << scale)
            sigma = level / 10 ** (snr / 20)
            if llr_mode == "noise":
                level, sigma = 0.0, level
            rates = types.SimpleNamespace(graph=graph, zc=zc, kp=kp, ncb=ncb, rv=rv, qm=qm, layers=layers,
                                          e_of=lambda index: e_first if index < c_first else e_rest)
            grid = transmit.uci_grid(self.rng, rates, record, tb.codewords, level, sigma)
            llr_bytes = grid.llrs
        self.put(llr_start, llr_bytes)
        ue.llr = (llr_start + len(llr_bytes) + 64) & ~31

        payload_bytes = (kp - 24 * (c > 1)) // 8
        if record is not None:
            if uci_out is None:
                uci_out = ue.res
                ue.res = (uci_out + uci.output_bytes(record, unit) + 63) & ~31
            record.out_addr = uci_out
            stored = record_edit(copy.deepcopy(record)) if record_edit else record
            record_address = ue.record
            ue.record += uci.RECORD_BYTES
            self.put(record_address, uci.pack_record(stored))
        if out is None:
            out = ue.res + int(self.rng.integers(0, 32))
            ue.res = (out + c * payload_bytes + 63) & ~31
        if status is None:
            status = ue.res
            ue.res = (status + 8 * c + 63) & ~31
        if sb_offset is None:
            sb_offset = harq * HARQ_SPACE
        # A soft buffer not used before starts with garbage, which new data must never combine with
        stride = load.stride(ncb, self.model.ues[ue.number].regs["cfg"] >> 16 & 1)
        if (ue.number, harq) not in ue.used_harq and c * stride <= PREFILL_LIMIT:
            self.put(ue.sb_base + sb_offset, self.rng.integers(-127, 128, c * stride).astype(np.int8).tobytes())
        ue.used_harq.add((ue.number, harq))
        slot = ue.slot
        ue.slot = (ue.slot + 1) % ue.ring
        if sw_tag is None:
            sw_tag = 0xA000_0000 | ue.number << 16 | self.epoch << 12 | len(self.tb_bits)
        fields = dict(zc=zc, bg2=int(graph == 2), rv=rv, qm=qm, layers=layers, tbcrc24=tb.tbcrc24, kp=kp,
                      filler=GRAPH_INFO[graph] * zc - kp, c=c, c_first=c_first, harq=harq, ndi=ndi,
                      iter_cap=iter_cap, ncb=ncb, e_first=e_first, e_rest=e_rest, deadline=deadline,
                      sw_tag=sw_tag, sb_offset=sb_offset, llr_addr=llr_start, out_addr=out, status_addr=status)
        if record is not None:
            fields.update(uci_present=1, uci_addr=record_address)
        fields.update(overrides or {})
        descriptor = block.Descriptor(**fields)
        address = ue.base + DESC_OFFSET + block.DESC_BYTES * slot
        raw = block.pack_descriptor(descriptor)
        if address in self.desc_slots:
            # A reused slot is written when it is posted, not in the initial image
            self.memory.write(address, raw)
            for word in range(0, block.DESC_BYTES, 4):
                self.cmd(f"memw {address + word:010x} {int.from_bytes(raw[word:word + 4], 'little'):08x}")
        else:
            self.put(address, raw)
            self.desc_slots.add(address)
        bound_ue, bound_tag = (ue.number, sw_tag) if bound else (-1, 0)
        relative = descriptor.deadline if descriptor.deadline < 1 << 31 else descriptor.deadline - (1 << 32)
        if poke_deadline:
            self.cmd(f"deadline {address + 20:010x} {relative} {bound_ue} {bound_tag}")
        self.tb_bits[(ue.number, sw_tag)] = c * payload_bytes * 8 - (24 if tb.tbcrc24 else 16)
        descriptor.record = record
        if record is not None:
            self.uci_posted.append((ue.number, descriptor))
        return descriptor

    def set_format(self, ue, form):
        """Soft-buffer format of UE_CFG, for jobs fetched from now on."""
        ue.cfg = ue.cfg & ~(1 << 16) | form << 16
        self.write(ue_reg(ue.number, 0x04), ue.cfg)

    def doorbell(self, ue):
        self.write(ue_reg(ue.number, 0x14), ue.slot)

    # Quiet points

    def sync(self, events=None, wait=True):
        """Let the model finish everything fetchable, and make the program wait for the same."""
        self.events.update(events or {})
        while True:
            done = self.model.run(events=self.events)
            for completion in done:
                data, mask = completion.pack()
                bits = self.tb_bits.get((completion.ue, completion.sw_tag), 0) if completion.tb_pass else 0
                self.completions.append((self.epoch, completion.ue, int(completion.write_failed), bits, data, mask))
            progress = False
            for number, ue in self.ues.items():
                regs = self.model.ues[number].regs
                if ue.held:
                    continue
                unread = (regs["cpl_idx"] - regs["cpl_read"]) % ue.cpl
                if unread:
                    self.model.write_reg(ue_reg(number, 0x30), regs["cpl_idx"])
                    progress = True
            if not done and not progress:
                break
        if not wait:
            return
        for number, ue in self.ues.items():
            regs = self.model.ues[number].regs
            total = self.model.ues[number].completed
            if ue.held:
                self.cmd(f"poll {ue_reg(number, 0x2C):04x} {regs['cpl_idx']:08x} 0000ffff 200000")
            elif total > ue.consumed:
                self.cmd(f"wait {number} {total}")
                ue.consumed = total
        self.cmd(f"poll {block.REG_STATUS:04x} 00000001 00000001 200000")

    def check_epoch(self):
        """Compare now what the finished jobs of this epoch wrote, which a later reset would leave open."""
        name = f"expect_part{len(self.parts)}.txt"
        self.parts.append((name, self.model.expected.regions()))
        self.cmd(f"checkpart {name}")

    def hold(self, ue, held):
        ue.held = held
        self.cmd(f"hold {ue.number} {int(held)}")

    def reset(self, cycles=20, command=None):
        """Reset in mid-traffic: what the old epoch may write is left open."""
        for address, (data, _) in self.model.expected.regions().items():
            self.unknown.append((address, len(data)))
        self.cmd(command or f"reset {cycles}")
        self.epoch += 1
        self.model = block.Block(self.build, self.memory, uci_counter=self.uci_counter)
        self.ues = {}

    def reset_in(self, phase, count, delay, cycles=20, limit=200_000):
        """Reset at a point of one phase of the traffic, then a first access and a fence on the old addresses."""
        numbers = list(self.ues)
        self.reset(cycles, f"resetat {phase} {count} {delay} {cycles} {limit}")
        self.cmd(f"first {block.REG_ID:04x} {block.ID_VALUE:08x} ffffffff {block.REG_IRQ_ENABLE:04x} 00000001")
        self.model.write_reg(block.REG_IRQ_ENABLE, 1)
        self.cmd(f"fence {SPACE_BASE:010x} {SPACE_BASE + EPOCH_SPACE * self.epoch:010x}")
        # Control state back at its reset value, counters included
        for address in (block.REG_CTRL, block.REG_STATUS, block.REG_IRQ_STATUS, block.REG_CPL_ERR, block.REG_CPL_PENDING_0,
                        block.REG_CPL_PENDING_1):
            self.expect_reg(address)
        for address in self.model.counter_map:
            self.cmd(f"rd {address:04x} 00000000 ffffffff")
        for number in numbers:
            for offset in block.UE_FIELDS:
                self.expect_reg(ue_reg(number, offset))

    def finish(self):
        self.sync()
        for address in (block.REG_STATUS, block.REG_IRQ_STATUS, block.REG_CPL_ERR, block.REG_CPL_PENDING_0,
                        block.REG_CPL_PENDING_1, block.REG_CTRL, block.REG_HORIZON, block.REG_IRQ_ENABLE):
            self.expect_reg(address)
        for address in self.model.counter_map:
            self.expect_reg(address)
        for number in self.ues:
            for offset in (0x00, 0x04, 0x10, 0x14, 0x18, 0x1C, 0x28, 0x2C, 0x30):
                self.expect_reg(ue_reg(number, offset))
        self.cmd("check")

    # Output

    def save(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        self.image.save(folder / "mem.txt")
        (folder / "program.txt").write_text("\n".join(self.program) + "\n")
        with open(folder / "cpl.txt", "w") as out:
            for epoch, ue, stale, bits, data, mask in self.completions:
                words = np.frombuffer(data, dtype="<u4")
                masks = np.frombuffer(mask, dtype="<u4")
                entry = " ".join(f"{w:08x}" for w in words)
                entry_mask = " ".join(f"{m:08x}" for m in masks)
                out.write(f"{epoch} {ue} {stale} {bits} {entry} {entry_mask}\n")
        self._save_expected(folder / "expect.txt")
        self._save_reloads(folder / "reload.txt")
        for name, regions in self.parts:
            self._save_regions(folder / name, regions, [])

    def _save_reloads(self, path):
        with open(path, "w") as out:
            for flag, address, data, mask in self.model.reload_variants:
                lines = {}
                self._add_lines(lines, address, data, bytes([0xFF]) * len(data) if mask is None else mask)
                for line in sorted(lines):
                    touch, line_data, line_mask = lines[line]
                    out.write(f"r {flag:010x} {line * LINE:010x} {touch:08x} {bytes(reversed(line_mask)).hex()} "
                              f"{bytes(reversed(line_data)).hex()}\n")

    def _save_expected(self, path):
        self._save_regions(path, self.model.expected.regions(), self.unknown)

    def _save_regions(self, path, regions, unknown):
        touched = {}
        for address, (data, mask) in regions.items():
            self._add_lines(touched, address, data, mask)
        for address, length in unknown:
            self._add_lines(touched, address, bytes(length), bytes(length), keep=True)
        with open(path, "w") as out:
            for line in sorted(touched):
                touch, data, mask = touched[line]
                out.write(f"c {line * LINE:010x} {touch:08x} {bytes(reversed(mask)).hex()} {bytes(reversed(data)).hex()}\n")

    @staticmethod
    def _add_lines(touched, address, data, mask, keep=False):
        offset = 0
        while offset < len(data):
            line, start = divmod(address + offset, LINE)
            count = min(LINE - start, len(data) - offset)
            touch, line_data, line_mask = touched.setdefault(line, [0, bytearray(LINE), bytearray(LINE)])
            touched[line][0] = touch | (((1 << count) - 1) << start)
            if not keep:
                line_data[start:start + count] = data[offset:offset + count]
                line_mask[start:start + count] = mask[offset:offset + count]
            offset += count


# Cases

def registers(case):
    case.start()
    # Fetching stays off, so enabling a UE below starts nothing
    case.write(block.REG_CTRL, 0)
    last = case.ue_count - 1
    for address in (block.REG_STATUS, block.REG_HORIZON, block.REG_IRQ_STATUS, block.REG_CPL_ERR, 0x001C, 0x0F00, 0x7FFC):
        case.expect_reg(address)
    case.write(block.REG_HORIZON, 0x1234_5678)
    case.write(block.REG_HORIZON, 0xAB00_0000, strobe=0x8)
    case.expect_reg(block.REG_HORIZON)
    case.write(0x0F00, 0xFFFF_FFFF)
    case.expect_reg(0x0F00)
    for ue in (0, last):
        for offset, value in ((0x04, 0xFFFF_FFFF), (0x08, 0xFFFF_FFFF), (0x0C, 0xFFFF_FFFF), (0x10, 0x0000_0008),
                              (0x20, 0xFFFF_FFFF), (0x24, 0x0000_01FF), (0x28, 0x0000_0004), (0x38, 0xFFFF_FFFF),
                              (0x3C, 0xFFFF_FFFF), (0x40, 0x1234_567F), (0x44, 0x0000_0012), (0x48, 0xFFFF_FFFF),
                              (0x4C, 0xFFFF_FFFF), (0x50, 0x8765_4321), (0x54, 0x0000_0034), (0x14, 0x0000_0009),
                              (0x14, 0x0000_0003), (0x30, 0x0000_0004), (0x30, 0x0000_0002), (0x34, 0xFFFF_FFFF),
                              (0x7C, 0xFFFF_FFFF)):
            case.write(ue_reg(ue, offset), value)
        case.write(ue_reg(ue, 0x04), 0x0000_0305, strobe=0x1)
        for offset in sorted(block.UE_FIELDS) + [0x34, 0x7C]:
            case.expect_reg(ue_reg(ue, offset))
    # Ring registers hold while the UE is enabled
    case.write(ue_reg(0, 0x00), 1)
    case.write(ue_reg(0, 0x10), 0x20)
    case.write(ue_reg(0, 0x20), 0x4000)
    for offset in (0x00, 0x10, 0x20, 0x28):
        case.expect_reg(ue_reg(0, offset))
    case.write(ue_reg(0, 0x00), 0)
    case.write(ue_reg(0, 0x10), 0x20)
    case.expect_reg(ue_reg(0, 0x10))
    for address in case.model.counter_map:
        case.expect_reg(address)
    case.expect_reg(block.REG_CTRL)
    case.cmd("check")


def bg2_single(case):
    case.start()
    ue = case.add_ue(0)
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, g=752, snr=14)
    case.doorbell(ue)
    case.finish()


def sweep_sizes(build):
    small = build == "small"
    return [
        # graph, zc, kp, qm, rv, ncb fraction, snr
        (2, 16, 136, 1, 0, 1.0, 14),
        (2, 64, 616, 4, 1, 1.0, 12),
        (1, 32, 680, 6, 2, 1.0, 14),
        (2, 104, 1024, 8, 3, 1.0, 16),
        (1, 120 if small else 96, 2608 if small else 2088, 2, 0, 0.75, 10),
        (2, 192, 1912, 4, 0, 1.0, 8),
        (1, 240, 5256, 2, 0, 1.0, 9),
        (2, 384, 3816, 6, 0, 0.9, 15),
        (2, 56, 544, 2, 0, 1.0, 3),
    ]


def sweep(case):
    case.watchdog = 1_500_000
    case.start()
    ue = case.add_ue(1, scale=2)
    for number, (graph, zc, kp, qm, rv, fraction, snr) in enumerate(sweep_sizes(case.build)):
        tb = case.new_tb(graph, zc, kp)
        n_full = GRAPH_COLUMNS[graph] * zc
        ncb = max(int(n_full * fraction) // 8 * 8, (GRAPH_INFO[graph] + 2) * zc)
        # Redundancy versions past 0 miss systematic bits, so they get more of the buffer
        g = (kp * (2 if rv == 0 else 3)) // qm * qm
        case.post(ue, tb, qm=qm, rv=rv, g=g, ncb=ncb, harq=number % 16, snr=snr, amplitude=10)
        if number % 3 == 2:
            case.doorbell(ue)
    case.doorbell(ue)
    case.finish()


def multi_cb(case):
    case.watchdog = 1_500_000
    case.start()
    ue = case.add_ue(2)
    tb = case.new_tb(1, 64, 1376, c=4)
    # Code block 0 is noisier, so it tends to finish after the others
    descriptor = case.post(ue, tb, qm=4, layers=2, g=4 * 1376 * 3 // 2 + 8, snr=12, cb_snr=[4.5, 14, 14, 14], iter_cap=12)
    case.doorbell(ue)
    case.sync()
    case.cmd(f"order {descriptor.status_addr:010x} {tb.c}")
    case.finish()


def illegal_mix(case):
    case.start()
    ue = case.add_ue(3, ring=32, cpl=32)

    def valid(tag):
        tb = case.new_tb(2, 24, 224)
        case.post(ue, tb, qm=2, g=448, sw_tag=tag)

    def illegal(tag, **overrides):
        tb = case.new_tb(2, 24, 224)
        case.post(ue, tb, qm=2, g=448, sw_tag=tag, overrides=overrides)

    valid(0x100)
    illegal(0x101, zc=25)
    illegal(0x102, filler=20)
    valid(0x103)
    illegal(0x104, c=0)
    illegal(0x105, c_first=3)
    illegal(0x106, kp=220, filler=20)
    illegal(0x107, qm=3)
    illegal(0x108, layers=5)
    illegal(0x109, ncb=50 * 24 + 8)
    illegal(0x10A, e_first=447, e_rest=447)
    valid(0x10B)
    illegal(0x10C, iter_cap=0)
    illegal(0x10D, sb_offset=HARQ_SPACE + 8)
    illegal(0x10E, sb_offset=SB_SIZE - 64)
    illegal(0x10F, status_addr=ue.res_base + 4)
    illegal(0x110, deadline=(1 << 32) - 100)
    illegal(0x111, deadline=0x7000_0000)
    valid(0x112)
    case.doorbell(ue)
    case.finish()


def result_window(case):
    case.start()
    ue = case.add_ue(4)
    other = case.add_ue(5)
    tb = case.new_tb(2, 24, 224)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x200)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x201, out=other.res_base + 0x100)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x202, status=other.res_base + 0x200)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x203, out=ue.res_limit - 10)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x204, status=ue.res_base - 8)
    case.post(ue, tb, qm=2, g=448, sw_tag=0x205)
    case.doorbell(ue)
    case.finish()


def zero_llr(case):
    case.start()
    ue = case.add_ue(6)
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, g=752, llr_mode="zero", iter_cap=6)
    tb = case.new_tb(1, 64, 1376, c=3)
    case.post(ue, tb, qm=2, g=3 * 1376 * 2, llr_mode="zero", iter_cap=4)
    case.doorbell(ue)
    case.finish()


def wrong_sign(case):
    case.start()
    ue = case.add_ue(7)
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, g=752, llr_mode="wrong", iter_cap=5)
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, g=752, snr=14)
    case.doorbell(ue)
    case.finish()


def ring_full(case):
    case.watchdog = 1_000_000
    case.start()
    stuck = case.add_ue(0, ring=16, cpl=4)
    busy = case.add_ue(1, ring=16, cpl=16)
    case.hold(stuck, True)
    for _ in range(6):
        case.post(stuck, case.new_tb(2, 24, 224), qm=2, g=448)
    case.doorbell(stuck)
    for _ in range(8):
        case.post(busy, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(busy)
    case.sync()
    case.cmd(f"rd {ue_reg(stuck.number, 0x18):04x} {case.model.ues[stuck.number].regs['desc_cons']:08x} 0000ffff")
    case.hold(stuck, False)
    case.finish()


def cpl_slverr(case):
    case.start()
    ue = case.add_ue(2, cpl=4)
    for _ in range(3):
        case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
    slot = ue.base + CPL_OFFSET + 32 * 1
    case.cmd(f"errw {slot:010x} {slot + 32:010x} 1")
    case.doorbell(ue)
    case.sync(events={("cpl_write", ue.number, 1): True})
    case.expect_reg(block.REG_IRQ_STATUS)
    case.expect_reg(block.REG_CPL_ERR)
    case.write(block.REG_IRQ_STATUS, 0x2)
    case.expect_reg(block.REG_CPL_ERR)
    for _ in range(3):
        case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
    case.doorbell(ue)
    case.finish()


def sb_slverr(case):
    case.start()
    ue = case.add_ue(3)
    tb = case.new_tb(2, 64, 616)
    case.post(ue, tb, qm=2, rv=0, g=900, harq=5, ndi=1, snr=1)
    sb = ue.sb_base + 5 * HARQ_SPACE
    case.cmd(f"errw {sb:010x} {sb + 32:010x} 1")
    case.doorbell(ue)
    case.sync(events={("sb_write", ue.number, 0, 0): True})
    case.cmd("errclr")
    case.post(ue, tb, qm=2, rv=2, g=900, harq=5, ndi=1, snr=6)
    case.post(ue, tb, qm=2, rv=3, g=900, harq=5, ndi=1, snr=6)
    case.doorbell(ue)
    case.finish()


def repetition(case):
    case.start()
    ue = case.add_ue(8)
    # QPSK with E = 2 (Ncb - F): the two sub-streams land in the same staging words throughout
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, e=2 * (2000 - 24), snr=2)
    tb = case.new_tb(1, 16, 336)
    case.post(ue, tb, qm=4, e=3 * (1056 - 16) // 4 * 4, snr=2)
    case.doorbell(ue)
    case.finish()


def llr_slverr(case):
    case.start()
    ue = case.add_ue(5)
    tb = case.new_tb(1, 64, 1376, c=3)
    descriptor = case.post(ue, tb, qm=2, g=3 * 1376 * 2, harq=4)
    # One line well inside code block 1's LLRs, so no burst of another block touches it
    middle = (descriptor.llr_addr + descriptor.e_first + descriptor.e_first // 2) & ~31
    case.cmd(f"errr {middle:010x} {middle + 32:010x} 1")
    case.doorbell(ue)
    case.sync(events={("llr_read", ue.number, 0, 1): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.post(ue, tb, qm=2, rv=2, g=3 * 1376 * 2, harq=4)
    case.doorbell(ue)
    case.finish()


def result_slverr(case):
    case.start()
    ue = case.add_ue(6)
    tb = case.new_tb(2, 40, 376)
    descriptor = case.post(ue, tb, qm=2, g=752)
    case.cmd(f"errw {descriptor.out_addr & ~31:010x} {(descriptor.out_addr & ~31) + 32:010x} 1")
    case.doorbell(ue)
    case.sync(events={("result_write", ue.number, 0): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x4)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()


def rv3_filler(case):
    case.start()
    ue = case.add_ue(4)
    # BG2, Zc 64: k0(RV3) = 43 Zc of a 50 Zc buffer, so an E of 20 Zc wraps
    # past Ncb, restarts at 0 and runs into the filler at K' - 2 Zc.
    tb = case.new_tb(2, 64, 456)
    case.post(ue, tb, qm=2, rv=0, g=1200, harq=2, ndi=0, snr=2)
    case.post(ue, tb, qm=2, rv=3, g=20 * 64, harq=2, ndi=0, snr=4)
    case.post(ue, tb, qm=4, rv=3, e=2 * 3200, harq=3, ndi=1, snr=2)
    case.doorbell(ue)
    case.finish()


def ndi_resident(case):
    case.start()
    ue = case.add_ue(5, scale=1)
    first = case.new_tb(1, 128 if case.build == "large" else 192, 2800 if case.build == "large" else 4200)
    case.post(ue, first, qm=2, g=first.kp + 200, harq=7, ndi=0, snr=0.5, iter_cap=20)
    # Same shape, so only the NDI tells the second job from a retransmission
    second = case.new_tb(first.graph, first.zc, first.kp)
    case.post(ue, second, qm=2, g=first.kp + 200, harq=7, ndi=1, snr=14)
    case.post(ue, second, qm=2, g=first.kp + 200, harq=7, ndi=1, rv=2, snr=14)
    case.doorbell(ue)
    case.finish()


def reset_mid(case):
    case.start()
    ue = case.add_ue(0)
    for _ in range(4):
        case.post(ue, case.new_tb(1, 64, 1376, c=2), qm=2, g=2 * 1376 * 2, snr=6)
    case.doorbell(ue)
    case.sync()
    # The completions of the first epoch are compared only as far as they come
    case.program = [line for line in case.program if not line.startswith(("wait ", "poll "))]
    case.cmd("idle 1500")
    case.reset(20)
    # A read and a doorbell in the first cycle after reset. The ring size is
    # zero then, so the doorbell must be ignored.
    case.cmd(f"both {block.REG_ID:04x} {block.ID_VALUE:08x} ffffffff {ue_reg(1, 0x14):04x} 00000001")
    case.cmd(f"rd {ue_reg(1, 0x14):04x} 00000000 0000ffff")
    case.write(block.REG_IRQ_ENABLE, 1)
    case.write(block.REG_CTRL, 1)
    fresh = case.add_ue(1)
    case.post(fresh, case.new_tb(2, 40, 376), qm=2, g=752)
    case.post(fresh, case.new_tb(2, 40, 376), qm=4, g=752)
    case.doorbell(fresh)
    case.finish()


def deadline_abort(case):
    case.watchdog = 600_000
    case.start()
    ue = case.add_ue(6)
    case.cmd("latid 0 5 20")
    case.cmd("latid 1 3000 3000")
    tb = case.new_tb(1, 64, 1376, c=3)
    case.post(ue, tb, qm=2, g=3 * 1376 * 2, deadline=900, bound=True, harq=1)
    case.doorbell(ue)
    events = {("deadline", ue.number, 0, cb): "loading" for cb in range(3)}
    case.sync(events=events)
    case.cmd("latid 1 -1 -1")
    case.post(ue, tb, qm=2, g=3 * 1376 * 2, harq=1, snr=10)
    case.doorbell(ue)
    case.finish()


def staging_hold(case):
    case.start()
    first = case.add_ue(0)
    # The first transmission wraps, so the retransmission reads and writes all Ncb positions
    tb = case.new_tb(1, 96, 2088)
    case.post(first, tb, qm=2, rv=0, g=96 * 66 + 400, harq=0, snr=3)
    case.doorbell(first)
    case.sync()
    case.post(first, tb, qm=2, rv=2, g=96 * 40, harq=0, snr=6)
    others = [case.add_ue(1 + number) for number in range(block.BUILDS[case.build]["stage_buffers"])]
    for ue in others:
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(first)
    for ue in others:
        case.doorbell(ue)
    case.finish()


def eviction(case):
    case.watchdog = 2_000_000
    case.start()
    hog = case.add_ue(0)
    late = case.add_ue(1)
    tb = case.new_tb(1, 64, 1376, c=8)
    case.post(hog, tb, qm=2, g=8 * 1376 * 5 // 4, snr=1.5, iter_cap=25)
    case.doorbell(hog)
    case.cmd("idle 4000")
    case.post(late, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(late)
    case.finish()


def random_mix(case):
    """Random small jobs on several UEs: shapes, modulation, RV, HARQ reuse and a few broken descriptors."""
    case.watchdog = 3_000_000
    case.start()
    rng = case.rng
    ues = [case.add_ue(number, ring=8, cpl=8, scale=int(rng.integers(0, 3)), weight=int(rng.integers(0, 4)))
           for number in rng.choice(case.ue_count, 5, replace=False)]
    recent = {}
    for _ in range(3):
        for ue in ues:
            for _ in range(int(rng.integers(1, 4))):
                harq = int(rng.integers(0, 4))
                previous = recent.get((ue.number, harq))
                if previous is not None and rng.random() < 0.4:
                    tb, qm = previous
                    rv = int(rng.choice([2, 3, 1]))
                else:
                    graph = int(rng.choice([1, 2]))
                    zc = int(rng.choice([8, 12, 20, 36, 52, 72, 104, 144, 208]))
                    info = GRAPH_INFO[graph] * zc
                    c = int(rng.choice([1, 1, 2, 3]))
                    kp = (info - int(rng.integers(0, max(1, info // 8)))) // 8 * 8
                    if c > 1:
                        kp = max(kp, 2 * zc + 32) // 8 * 8
                    kp = max(kp, ((2 * zc + 7) // 8) * 8 + (24 if c > 1 else 0))
                    tb = case.new_tb(graph, zc, kp, c=c)
                    qm = int(rng.choice([1, 2, 4, 6, 8]))
                    rv = 0
                    recent[(ue.number, harq)] = (tb, qm)
                layers = int(rng.choice([1, 1, 2, 4]))
                g = int(tb.c * tb.kp * rng.uniform(1.1, 2.5))
                g = max(g, tb.c * qm * layers)
                if rng.random() < 0.1:
                    case.post(ue, tb, qm=qm, rv=rv, layers=layers, g=g, harq=harq, snr=float(rng.uniform(4, 14)),
                              overrides={"qm": 3})
                else:
                    case.post(ue, tb, qm=qm, rv=rv, layers=layers, g=g, harq=harq, snr=float(rng.uniform(4, 14)))
            case.doorbell(ue)
        case.sync()
    case.finish()


def deadline_resident(case):
    """A deadline that passes while the block decodes: the stop layer depends on timing."""
    case.watchdog = 600_000
    case.start()
    ue = case.add_ue(7)
    tb = case.new_tb(1, 64, 1376)
    case.post(ue, tb, qm=2, g=66 * 64, llr_mode="noise", iter_cap=31, deadline=6000, bound=True)
    case.doorbell(ue)
    # Any stop inside the decode gives the same record apart from iterations
    # and syndrome weight, so those are left open.
    case.sync(events={("deadline", ue.number, 0, 0): 100})
    records = case.model.records[(ue.number, 0)]
    descriptor = block.parse_descriptor(case.memory.read(ue.base + DESC_OFFSET, block.DESC_BYTES))
    for record in records:
        data, mask = record.pack()
        mask = mask[:1] + bytes(3) + mask[4:]
        case.model.expected.put(descriptor.status_addr + block.RECORD_BYTES * record.index, data, mask)
    epoch, number, stale, bits, data, mask = case.completions[-1]
    mask = mask[:12] + bytes(4) + mask[16:]
    case.completions[-1] = (epoch, number, stale, bits, data, mask)
    case.model.expected.put(ue.base + CPL_OFFSET, data, mask)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()


def traffic(case, ues, jobs, noisy=None, snr=11):
    """Full-size code blocks near rate 0.9 on several UEs at once."""
    for _ in range(jobs):
        for ue in ues:
            tb = case.new_tb(1, 384, 8448, c=2)
            mode = "noise" if ue is noisy else "awgn"
            case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, llr_mode=mode, snr=snr, amplitude=10, iter_cap=8)
    for ue in ues:
        case.doorbell(ue)


def throughput(case):
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16, weight=1 + number) for number in range(4)]
    case.cmd("tput_start")
    traffic(case, ues, 3)
    case.sync()
    mask = sum(1 << ue.number for ue in ues)
    case.cmd(f"tput {mask:x} {TARGET_MBPS[case.build]} all")
    case.cmd("util 0")
    case.finish()


def utilization(case):
    """Blocks that run to the iteration cap, so that contexts stay resident side by side."""
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16) for number in range(4)]
    case.cmd("tput_start")
    traffic(case, ues, 3, snr=7)
    case.sync()
    mask = sum(1 << ue.number for ue in ues)
    case.cmd(f"tput {mask:x} 0 at_the_cap")
    case.cmd(f"util {UTILIZATION_TARGET}")
    case.finish()


def isolation(case):
    case.watchdog = 5_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16) for number in range(4)]
    good = ues[:3]
    mask = sum(1 << ue.number for ue in good)
    # Each run counts from its doorbells to the last completion of the three UEs
    case.cmd(f"print isolation ({case.build} build): {ISOLATION_JOBS} jobs of two code blocks per UE in each run")
    case.cmd("tput_start")
    traffic(case, good, ISOLATION_JOBS)
    case.sync()
    case.cmd(f"tput {mask:x} 0 alone")
    case.cmd("tput_start")
    traffic(case, ues, ISOLATION_JOBS, noisy=ues[3])
    case.sync()
    case.cmd(f"tput {mask:x} 0 beside_noise")
    case.cmd(f"ues {mask | 1 << ues[3].number:x}")
    case.cmd(f"share {mask:x} {int(ISOLATION_SHARE * 100)}")
    case.finish()


def mixed_traffic(case, ues, jobs, noisy=None):
    """Rate 1/3 code blocks of BG1, about 7 circulants a layer, and noise at rate 0.9 from one UE.

    The noise UE sends MIXED_NOISE_JOBS jobs, so it stays backlogged while the others decode and the share
    rather than its own load decides what it takes.
    """
    for turn in range(max(jobs, MIXED_NOISE_JOBS if noisy else 0)):
        for ue in ues:
            if turn >= (MIXED_NOISE_JOBS if ue is noisy else jobs):
                continue
            tb = case.new_tb(1, 384, 8448, c=2)
            if ue is noisy:
                case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, llr_mode="noise", amplitude=10, iter_cap=8)
            else:
                case.post(ue, tb, qm=8, g=2 * 66 * 384, snr=MIXED_SNR, amplitude=10, iter_cap=8)
    for ue in ues:
        case.doorbell(ue)


def isolation_mixed(case):
    """The isolation measurement with rate 1/3 blocks beside noise at rate 0.9, all of weight 1."""
    case.watchdog = 10_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16) for number in range(3)] + [case.add_ue(3, ring=64, cpl=64)]
    good = ues[:3]
    mask = sum(1 << ue.number for ue in good)
    case.cmd(f"print isolation_mixed ({case.build} build): {ISOLATION_JOBS} jobs of two code blocks per UE in each run, "
             f"{MIXED_NOISE_JOBS} from the noise UE")
    case.cmd("tput_start")
    mixed_traffic(case, good, ISOLATION_JOBS)
    case.sync()
    case.cmd(f"tput {mask:x} 0 alone")
    case.cmd("tput_start")
    mixed_traffic(case, ues, ISOLATION_JOBS, noisy=ues[3])
    case.sync()
    case.cmd(f"tput {mask:x} 0 beside_noise")
    case.cmd(f"ues {mask | 1 << ues[3].number:x}")
    case.cmd(f"share {mask:x} {int(ISOLATION_SHARE * 100)}")
    case.finish()
    iterations = [record.iterations for ue in good for entry in case.model.completions if entry.ue == ue.number
                  for record in case.model.records[(ue.number, entry.sequence)]]
    print(f"rate 1/3 code blocks: {len(iterations)}, {sum(iterations) / len(iterations):.1f} iterations on average")


def retransmission_traffic(case, ue, turn):
    """Eight jobs of one UE, a quarter of them retransmissions at RV 2, 3 or 1.

    The first transmission of each retransmitted block comes at an SNR at which it fails at the cap, and its
    retransmission follows four jobs later on the same process, so the two combine.
    """
    pending = {}
    rvs = []
    for position in range(RETX_PATTERN_LENGTH):
        if position in RETX_FROM:
            first = RETX_FROM[position]
            tb, harq = pending.pop(first)
            rv = RETX_RVS[(turn + len(rvs)) % len(RETX_RVS)]
            case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, rv=rv, harq=harq, snr=RETX_SNR, iter_cap=8)
            rvs.append(rv)
            continue
        tb = case.new_tb(1, 384, 8448, c=2)
        snr = RETX_SNR if position in RETX_FROM.values() else 11
        descriptor = case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, snr=snr, iter_cap=8)
        pending[position] = (tb, descriptor.harq)
    return rvs


def throughput_retx(case, form=0):
    case.watchdog = 5_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16, weight=1 + number % 2, form=form) for number in (0, 5, 9, 14)]
    mask = sum(1 << ue.number for ue in ues)
    case.cmd(f"print throughput_retx ({case.build} build, {'4-bit' if form else '8-bit'} soft buffers): {len(ues)} UEs, "
             f"{RETX_PATTERN_LENGTH} jobs each, {len(RETX_FROM)} of them retransmissions")
    case.cmd("tput_start")
    retransmissions = [rv for turn, ue in enumerate(ues) for rv in retransmission_traffic(case, ue, turn)]
    for ue in ues:
        case.doorbell(ue)
    case.sync()
    case.cmd(f"tput {mask:x} 0 retx_mix")
    case.cmd(f"ues {mask:x}")
    case.finish()

    # The mix must be what it claims: every first transmission of a retransmitted block fails, every
    # retransmission combines with it and passes
    firsts = set(RETX_FROM.values())
    for ue in ues:
        done = [entry for entry in case.model.completions if entry.ue == ue.number]
        records = [case.model.records[(ue.number, entry.sequence)] for entry in done]
        for position, (entry, job_records) in enumerate(zip(done, records)):
            if position in firsts and entry.tb_pass:
                raise RuntimeError(f"UE {ue.number} job {position}: the first transmission passed")
            if position in RETX_FROM and not (entry.tb_pass and all(record.combined for record in job_records)):
                raise RuntimeError(f"UE {ue.number} job {position}: the retransmission did not combine and pass")
    counts = {rv: retransmissions.count(rv) for rv in RETX_RVS}
    print(f"retransmissions: {len(retransmissions)} of {len(ues) * RETX_PATTERN_LENGTH} jobs, by RV {counts}")


def cap_flip(case):
    """Code blocks whose last iteration at the cap changes hard decisions, beside three busy UEs.

    The saved block from the engine's own cases flips a parity decision in its last iteration, which turns a
    zero final syndrome weight into one, so it fails only because of that iteration. A second block, drawn
    here, flips decoded payload bits in its last iteration, so the output bytes show the flip as well.
    """
    saved = json.loads(CAP_FLIP_CASE.read_text())
    llrs = bytes.fromhex(saved["llr_hex"])
    saved_shape = load.CodeShape(saved["graph"], saved["zc"], saved["kp"], saved["ncb"])
    saved_flips = last_iteration_flips(saved_shape, saved["rv"], saved["qm"], saved["scale"], saved["e"],
                                       saved["iter_cap"], llrs)
    if not saved_flips or not saved_flips[0]:
        raise RuntimeError("the saved block no longer flips a hard decision in its last iteration")

    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    others = [case.add_ue(number, ring=16, cpl=16) for number in (0, 1, 3)]
    flip = case.add_ue(2, scale=saved["scale"])
    traffic(case, others, 1, snr=7)

    # The descriptor's LLRs are replaced by the saved ones, so its random payload never decodes
    tb = case.new_tb(saved["graph"], saved["zc"], saved["kp"])
    descriptor = case.post(flip, tb, qm=saved["qm"], rv=saved["rv"], e=saved["e"], ncb=saved["ncb"],
                           iter_cap=saved["iter_cap"], llr_mode="zero")
    case.put(descriptor.llr_addr, llrs)

    drawn_flips = payload_flip(case, flip)
    case.post(flip, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(flip)
    case.finish()

    record = case.model.records[(flip.number, 0)][0]
    if (record.passed, record.iterations, record.weight) != (False, saved["iter_cap"], saved["expected"]["weight"]):
        raise RuntimeError(f"the model's record {record} is not the saved cap-flip outcome")
    record = case.model.records[(flip.number, 1)][0]
    if record.iterations != CAP_FLIP_DRAWN["iter_cap"]:
        raise RuntimeError(f"the model's record {record} of the drawn block did not run to the cap")
    print(f"cap flip: the saved block changes {saved_flips[0]} hard decisions ({saved_flips[1]} in the payload) "
          f"in iteration {saved['iter_cap']}, final syndrome weight {saved_flips[2]}; the drawn block changes "
          f"{drawn_flips[0]} ({drawn_flips[1]} in the payload) in iteration {CAP_FLIP_DRAWN['iter_cap']}")


def payload_flip(case, ue):
    """Post a block at low SNR whose last iteration at the cap changes decoded payload bits."""
    graph, zc, kp, e, cap = (CAP_FLIP_DRAWN[key] for key in ("graph", "zc", "kp", "e", "iter_cap"))
    shape = load.CodeShape(graph, zc, kp, GRAPH_COLUMNS[graph] * zc)
    sigma = 10 / 10 ** (CAP_FLIP_DRAWN["snr"] / 20)
    for _ in range(100):
        tb = case.new_tb(graph, zc, kp)
        bits = transmit.rate_match(tb.codewords[0], shape, 0, e, 2)
        llrs = np.clip(transmit.llrs(case.rng, bits, 10, sigma).astype(np.int16), -127, 127).astype(np.int8).tobytes()
        flips = last_iteration_flips(shape, 0, 2, 0, e, cap, llrs)
        if flips and flips[1]:
            descriptor = case.post(ue, tb, qm=2, e=e, iter_cap=cap, llr_mode="zero")
            case.put(descriptor.llr_addr, llrs)
            return flips
    raise RuntimeError("no drawn block flips a payload bit in its last iteration")


def last_iteration_flips(shape, rv, qm, scale, e, cap, llrs):
    """Hard decisions, and payload decisions among them, that iteration cap changes, with the final weight.

    None when the block terminates early, since it then never reaches its last iteration.
    """
    graph, zc = shape.graph, shape.zc
    start = load.k0(graph, rv, shape.ncb, zc)
    staged = load.stage(shape, start, load.scale(np.frombuffer(llrs, dtype=np.int8), scale), qm)
    l_new = load.fill_end(shape, start, e)
    layers = load.layer_count(graph, zc, l_new)
    app = load.app_columns(shape, load.combine(np.zeros(0, np.int8), staged, 0, l_new), l_new, layers)
    before = decoder.decode(app, graph, zc, layers, cap - 1)
    after = decoder.decode(app, graph, zc, layers, cap)
    if before.terminated or after.terminated:
        return None
    changed = before.hard_bits() != after.hard_bits()
    return int(np.count_nonzero(changed)), int(np.count_nonzero(changed[:shape.kp])), after.weight


def weights(case):
    """Four backlogged UEs of weights 1, 2, 3 and 2 with the same code blocks."""
    share_run(case, dict(zip((2, 7, 11, 13), (1, 2, 3, 2))))


def weights_many(case):
    """Eight backlogged UEs, twice the large build's contexts, one of them with the weight field at 0."""
    share_run(case, dict(zip((2, 7, 11, 13, 20, 33, 41, 60), (1, 2, 3, 2, 0, 2, 3, 2))))


def share_run(case, plan):
    """Give each UE work in proportion to its weight, then compare the shares of decoded bits."""
    case.watchdog = 5_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=64, cpl=64, weight=weight) for number, weight in plan.items()]
    mask = sum(1 << ue.number for ue in ues)
    effective = {number: max(weight, 1) for number, weight in plan.items()}
    for ue in ues:
        case.cmd(f"weight {ue.number} {effective[ue.number]}")
    case.cmd(f"print {case.name} ({case.build} build): weights {', '.join(str(weight) for weight in plan.values())}, "
             f"{SHARE_JOBS} jobs per unit of weight and {SHARE_MARGIN} more per UE")
    case.cmd("tput_start")
    for ue in ues:
        for _ in range(SHARE_JOBS * effective[ue.number] + SHARE_MARGIN):
            case.post(ue, case.new_tb(1, 384, 8448), qm=8, g=9400, snr=SHARE_SNR, iter_cap=8)
    for ue in ues:
        case.doorbell(ue)
    case.sync()
    case.cmd(f"tput {mask:x} 0 weighted")
    case.cmd(f"ues {mask:x}")
    case.cmd(f"shares {mask:x} {SHARE_TOLERANCE} {SHARE_LEAST}")
    case.finish()


# Error responses and requester IDs on the memory port
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3
ID_DESC = 0
ID_LLR = 1
ID_SB_READ = 2
ID_SB_WRITE = 3
ID_RESULT = 4


def error_line(address):
    """The 32-byte line that holds address, as the range of an injected error."""
    line = address & ~31
    return f"{line:010x} {line + 32:010x}"


def llr_line(descriptor, index):
    """A line in the middle of code block index's LLRs, touched by no burst of another block."""
    start = descriptor.llr_addr + sum(descriptor.e_of(i) for i in range(index))
    return error_line(start + descriptor.e_of(index) // 2)


def desc_rderr(case):
    """Descriptor reads that fail: SLVERR on both beats of one, DECERR on the second beat of another."""
    case.start()
    ue = case.add_ue(1)
    for _ in range(5):
        case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
    first = ue.base + DESC_OFFSET + block.DESC_BYTES
    second = ue.base + DESC_OFFSET + 3 * block.DESC_BYTES
    case.cmd(f"errr {first:010x} {first + 64:010x} 1 {RESP_SLVERR} {ID_DESC} 1")
    case.cmd(f"errr {second + 32:010x} {second + 64:010x} 1 {RESP_DECERR} {ID_DESC} 1")
    case.doorbell(ue)
    case.sync(events={("desc_read", ue.number, 1): True, ("desc_read", ue.number, 3): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x8)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()


def llr_decerr(case):
    """DECERR on one beat of the LLRs of the first of three code blocks; the retransmission then starts afresh."""
    case.start()
    ue = case.add_ue(7)
    tb = case.new_tb(1, 32, 680, c=3)
    descriptor = case.post(ue, tb, qm=2, g=3 * 680 * 2, harq=9)
    case.cmd(f"errr {llr_line(descriptor, 0)} 1 {RESP_DECERR} {ID_LLR} 1")
    case.doorbell(ue)
    case.sync(events={("llr_read", ue.number, 0, 0): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.post(ue, tb, qm=2, rv=2, g=3 * 680 * 2, harq=9)
    case.doorbell(ue)
    case.finish()


def sb_rderr(case):
    """Soft-buffer reads of retransmissions that fail, SLVERR on one and DECERR on another."""
    case.start()
    ue = case.add_ue(4)
    tb = case.new_tb(1, 32, 680, c=2)
    g = 2 * 680 * 3 // 2
    sb = ue.sb_base + 6 * HARQ_SPACE
    stride = 66 * 32
    # The DECERR comes on one beat of its burst only
    steps = [(0, None, None), (2, 1, RESP_SLVERR), (0, None, None), (3, 0, RESP_DECERR), (1, None, None)]
    events = {}
    for sequence, (rv, index, resp) in enumerate(steps):
        case.post(ue, tb, qm=2, rv=rv, g=g, harq=6, ndi=0, snr=1.5)
        if index is not None:
            case.cmd(f"errr {error_line(sb + index * stride + 96)} 1 {resp} {ID_SB_READ} {int(resp == RESP_DECERR)}")
            events[("sb_read", ue.number, sequence, index)] = True
        case.doorbell(ue)
        case.sync(events=events)
        case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()


def sb_decerr(case):
    """DECERR on a soft-buffer write of the second code block; the next job on the process must not combine."""
    case.start()
    ue = case.add_ue(11)
    tb = case.new_tb(1, 32, 680, c=2)
    g = 2 * 680 * 3 // 2
    case.post(ue, tb, qm=2, rv=0, g=g, harq=12, ndi=1, snr=1.5)
    stride = 66 * 32
    line = ue.sb_base + 12 * HARQ_SPACE + stride + 512
    case.cmd(f"errw {error_line(line)} 1 {RESP_DECERR} {ID_SB_WRITE}")
    case.doorbell(ue)
    case.sync(events={("sb_write", ue.number, 0, 1): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.post(ue, tb, qm=2, rv=2, g=g, harq=12, ndi=1, snr=4)
    case.post(ue, tb, qm=2, rv=3, g=g, harq=12, ndi=1, snr=4)
    case.doorbell(ue)
    case.finish()


def result_wrerr(case):
    """Result writes that fail: DECERR on decoded data, SLVERR and DECERR on status records.

    No status record carries the error, so the process stays valid and a
    retransmission of the first job still combines.
    """
    case.start()
    ue = case.add_ue(9)
    targets = [("out_addr", RESP_DECERR), ("status_addr", RESP_SLVERR), ("status_addr", RESP_DECERR)]
    tbs = []
    for sequence, (field, resp) in enumerate(targets):
        tbs.append(case.new_tb(1, 32, 680, c=2))
        descriptor = case.post(ue, tbs[-1], qm=2, g=2 * 680 * 2, harq=sequence, snr=10)
        # Code block 1's record, or its first data bytes
        offset = 8 if field == "status_addr" else descriptor.payload_bits // 8 + 4
        case.cmd(f"errw {error_line(getattr(descriptor, field) + offset)} 1 {resp} {ID_RESULT}")
        case.doorbell(ue)
        case.sync(events={("result_write", ue.number, sequence): True})
        case.cmd("errclr")
        case.expect_reg(block.REG_IRQ_STATUS)
        case.write(block.REG_IRQ_STATUS, 0x4)
    case.post(ue, tbs[0], qm=2, rv=2, g=2 * 680 * 2, harq=0, snr=10)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()


def cpl_decerr(case):
    """DECERR on the completion write of the ring's last slot, just before the phase flips."""
    case.start()
    ue = case.add_ue(12 % case.ue_count, cpl=4)
    for _ in range(4):
        case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
    slot = ue.base + CPL_OFFSET + 32 * 3
    case.cmd(f"errw {slot:010x} {slot + 32:010x} 1 {RESP_DECERR} {ID_RESULT}")
    case.doorbell(ue)
    case.sync(events={("cpl_write", ue.number, 3): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.expect_reg(block.REG_CPL_ERR)
    case.write(block.REG_IRQ_STATUS, 0x2)
    case.expect_reg(block.REG_CPL_ERR)
    for _ in range(3):
        case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
    case.doorbell(ue)
    case.finish()


def exokay(case):
    """EXOKAY on every read and write response, which counts as OKAY."""
    case.start()
    case.cmd(f"errr 0000000000 ffffffffff 0 {RESP_EXOKAY}")
    case.cmd(f"errw 0000000000 ffffffffff 0 {RESP_EXOKAY}")
    ue = case.add_ue(2)
    tb = case.new_tb(1, 32, 680, c=2)
    g = 2 * 680 * 3 // 2
    case.post(ue, tb, qm=2, rv=0, g=g, harq=1, ndi=0, snr=1.5)
    case.doorbell(ue)
    case.sync()
    case.post(ue, tb, qm=2, rv=2, g=g, harq=1, ndi=0, snr=3)
    case.post(ue, case.new_tb(2, 40, 376), qm=4, g=752)
    case.doorbell(ue)
    case.finish()


def harq_lost_last(case):
    """A job whose last code block is lost in the first load phase leaves its process not valid.

    The next job on the process keeps the NDI and loses exactly the code blocks
    that the first one loaded, so its remaining block arrives where the first
    job's lost one would have. The job after that must decode without combining.
    Jobs go one at a time, so that each is likely to take the tag of the one before.
    """
    case.watchdog = 800_000
    case.start()
    ue = case.add_ue(5)
    sequence = 0
    for c, harq in ((2, 3), (3, 8)):
        tb = case.new_tb(2, 24, 224, c=c)
        g = c * 448
        lost = [[c - 1], list(range(c - 1)), []]
        for rv, blocks in zip((0, 2, 3), lost):
            descriptor = case.post(ue, tb, qm=2, rv=rv, g=g, harq=harq, ndi=0, snr=2)
            for index in blocks:
                case.cmd(f"errr {llr_line(descriptor, index)} 1 {RESP_DECERR} {ID_LLR}")
            case.doorbell(ue)
            case.sync(events={("llr_read", ue.number, sequence, index): True for index in blocks})
            case.cmd("errclr")
            sequence += 1
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()


def harq_every_tag(case):
    """The hazard of harq_lost_last spread over every job tag.

    Four UEs first post as many jobs as the build has tags, each losing its
    last code block, so that every tag is left by such a job whatever order
    the tags are handed out in. Then each process used gets a job with the
    same NDI that loses its first block, and a last job that must not combine.
    """
    case.watchdog = 3_000_000
    case.start()
    ues = [case.add_ue(number) for number in (0, 5, 9, 14)]
    tags = 2 * case.ue_count
    first_round = tags // len(ues)
    processes = list(range(min(first_round, block.HARQ_PROCESSES)))
    tbs = {(ue.number, harq): case.new_tb(2, 24, 224, c=2) for ue in ues for harq in processes}
    posted = {ue.number: 0 for ue in ues}
    events = {}
    spread = [processes[j % len(processes)] for j in range(first_round)]
    rounds = [(0, 1, spread), (2, 0, processes), (3, None, processes)]
    for rv, lost, order in rounds:
        for batch in range(0, len(order), 8):
            for ue in ues:
                for harq in order[batch:batch + 8]:
                    descriptor = case.post(ue, tbs[(ue.number, harq)], qm=2, rv=rv, g=2 * 448, harq=harq, ndi=0, snr=4)
                    if lost is not None:
                        case.cmd(f"errr {llr_line(descriptor, lost)} 1 {RESP_DECERR} {ID_LLR}")
                        events[("llr_read", ue.number, posted[ue.number], lost)] = True
                    posted[ue.number] += 1
                case.doorbell(ue)
            case.sync(events=events)
        case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()


def every_ue(case):
    """Every UE of the build at once, two small jobs each on two processes."""
    case.watchdog = 1_000_000
    case.start()
    ues = [case.add_ue(number, ring=8, cpl=8) for number in range(case.ue_count)]
    for ue in ues:
        for harq in (13, 14):
            case.post(ue, case.new_tb(2, 24, 224, c=2), qm=2, g=2 * 448, harq=harq, snr=4)
        case.doorbell(ue)
    case.finish()


def move_window(case, ue, base, limit):
    """Write a UE's soft-buffer window, base first."""
    for offset, value in ((0x38, base), (0x3C, base >> 32), (0x40, limit), (0x44, limit >> 32)):
        case.write(ue_reg(ue.number, offset), value)
    ue.sb_base, ue.sb_limit = base, limit


def stale_buffer(case, address, length):
    """Random bytes where a moved soft buffer lands, so a wrong combine shows up."""
    case.put(address, case.rng.integers(-127, 128, length).astype(np.int8).tobytes())


def sb_window_move(case):
    """A UE's soft-buffer window moved between a transmission and its retransmission on one process.

    A retransmission combines only when SB_BASE plus its offset is where the stored buffer starts, and one
    whose extent left the window is rejected and leaves the process as it was. A move while a job is fetched
    or loading changes nothing for that job, whose code blocks keep the window it was fetched with.
    """
    case.watchdog = 1_500_000
    case.start()
    ue = case.add_ue(2)
    home, home_limit = ue.sb_base, ue.sb_limit
    stride = 66 * 32
    half = HARQ_SPACE // 2

    def transmit(tb, harq, offset, rv=0, snr=1.5):
        return case.post(ue, tb, qm=2, rv=rv, g=tb.c * 680 * 3 // 2, harq=harq, ndi=0, snr=snr, sb_offset=offset)

    def alone(tb, harq, offset, rv=0, snr=1.5):
        transmit(tb, harq, offset, rv, snr)
        case.doorbell(ue)
        case.sync()

    # Limit moved, start kept: combines
    tb = case.new_tb(1, 32, 680, c=2)
    alone(tb, 1, HARQ_SPACE)
    move_window(case, ue, home, home + HARQ_SPACE + 2 * stride)
    alone(tb, 1, HARQ_SPACE, rv=2, snr=4)

    # Base moved and the offset makes up for it: combines
    move_window(case, ue, home, home_limit)
    tb = case.new_tb(1, 32, 680, c=2)
    alone(tb, 2, 2 * HARQ_SPACE)
    move_window(case, ue, home + HARQ_SPACE, home_limit + HARQ_SPACE)
    alone(tb, 2, HARQ_SPACE, rv=2, snr=4)

    # Base moved with the same offset: flushed at the new start, which the next retransmission combines with
    move_window(case, ue, home, home_limit)
    tb = case.new_tb(1, 32, 680, c=2)
    alone(tb, 3, 3 * HARQ_SPACE)
    move_window(case, ue, home + half, home_limit)
    stale_buffer(case, home + half + 3 * HARQ_SPACE, 2 * stride)
    alone(tb, 3, 3 * HARQ_SPACE, rv=0, snr=3)
    alone(tb, 3, 3 * HARQ_SPACE, rv=2, snr=3)

    # Extent outside the moved window: rejected with no soft-buffer or result burst, process kept
    move_window(case, ue, home, home_limit)
    tb = case.new_tb(1, 32, 680, c=2)
    alone(tb, 4, 4 * HARQ_SPACE)
    case.cmd(f"fence {ue.base + SB_OFFSET:010x} {1 << 40:010x}")
    move_window(case, ue, home, home + 4 * HARQ_SPACE + stride)
    transmit(tb, 4, 4 * HARQ_SPACE, rv=2)
    move_window(case, ue, home + HARQ_SPACE, home + 5 * HARQ_SPACE + stride)
    transmit(tb, 4, 4 * HARQ_SPACE, rv=2)
    case.doorbell(ue)
    case.sync()
    # The same at the top of the address space, where the end or the start of the extent passes 2^40
    top = (1 << 40) - 0x1_0000
    move_window(case, ue, top, (1 << 40) - 32)
    transmit(tb, 4, 0x1_0000 - stride, rv=2)
    transmit(tb, 4, 0xFFFF_FFE0, rv=2)
    case.doorbell(ue)
    case.sync()
    case.cmd("fence 0000000000 0000000000")
    move_window(case, ue, home, home_limit)
    alone(tb, 4, 4 * HARQ_SPACE, rv=3, snr=4)

    # Slow LLR reads keep the first transmission's code blocks loading across the moves below
    case.cmd(f"latid {ID_LLR} 1500 2500")

    # Base moved while loading, so the old extent lies outside the new window
    tb = case.new_tb(1, 32, 680, c=4)
    transmit(tb, 6, 6 * HARQ_SPACE)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {ue.slot:08x} 0000ffff 20000")
    case.cmd("idle 300")
    move_window(case, ue, home + 6 * HARQ_SPACE + half, home_limit)
    case.sync()
    stale_buffer(case, ue.sb_base, 4 * stride)
    alone(tb, 6, 0, rv=2, snr=4)

    # Limit moved through the extent after both transmissions were fetched: they keep the old window
    move_window(case, ue, home, home_limit)
    tb = case.new_tb(1, 32, 680, c=2)
    transmit(tb, 7, 7 * HARQ_SPACE)
    transmit(tb, 7, 7 * HARQ_SPACE, rv=2, snr=4)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {ue.slot:08x} 0000ffff 20000")
    move_window(case, ue, home, home + 7 * HARQ_SPACE + stride)
    case.sync()
    case.cmd(f"latid {ID_LLR} -1 -1")

    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x8)
    case.finish()

    # The steps must show what they claim
    flags = [[(r.combined, r.flushed, r.error) for r in case.model.records.get((ue.number, s), [])]
             for s in range(case.model.ues[ue.number].fetched)]
    rejected = [entry.error for entry in case.model.completions if entry.rejected]
    expected_flags = {1: (True, False), 3: (True, False), 5: (False, True), 6: (True, False), 12: (True, False),
                      14: (False, True), 16: (True, False)}
    for sequence, want in expected_flags.items():
        if any((combined, flushed) != want or error for combined, flushed, error in flags[sequence]):
            raise RuntimeError(f"job {sequence} records {flags[sequence]}, expected combined and flushed {want}")
    if rejected != [block.ERR_SB_RANGE] * 4:
        raise RuntimeError(f"rejections {rejected}, expected four with SB_RANGE")
    # Combining must decide the outcome: first transmissions and the flushed RV 2 job fail, combined ones pass
    passed = {entry.sequence: entry.tb_pass for entry in case.model.completions}
    if any(passed[sequence] for sequence in (0, 2, 4, 7, 13, 14, 15)) or not all(
            passed[sequence] for sequence in (1, 3, 6, 12, 16)):
        raise RuntimeError(f"transport block verdicts {passed} do not show the combining")


# Resets in mid-traffic. Each case resets twice in its phase, at points drawn
# from the case's own seed, and each time checks jobs posted after the reset
# on the same UEs and processes with the same NDI and shape, which must be new
# data. The latency stretches the phase so that its bursts stay open.
RESET_PHASES = {
    # phase: (requester slowed down, bursts of the phase drawn from, delay drawn below)
    "desc": (ID_DESC, (1, 3), 40),
    "load1": (ID_LLR, (1, 6), 40),
    "load2": (ID_SB_WRITE, (1, 10), 60),
    "resident": (None, (1, 4), 3000),
    "resident_all": (None, (1, 4), 3000),
    "result": (ID_RESULT, (1, 7), 40),
    "cpl": (ID_RESULT, (1, 4), 40),
}
RESET_UES = (3, 10)


def reset_jobs(case, ues, processes, noisy=False):
    """A two-block job per UE and process, the first on its process in the epoch."""
    for ue in ues:
        for harq in processes:
            tb = case.new_tb(1, 32, 680, c=2)
            if noisy:
                case.post(ue, tb, qm=2, g=2 * 680 * 2, harq=harq, llr_mode="noise", iter_cap=20)
            else:
                case.post(ue, tb, qm=2, g=2 * 680 * 2, harq=harq, snr=8)
        case.doorbell(ue)


def reset_in_phase(case, phase):
    requester, bursts, delays = RESET_PHASES[phase]
    case.watchdog = 1_500_000
    case.start()
    ues = [case.add_ue(number) for number in RESET_UES]
    for processes in ((0, 1), (2, 3)):
        if requester is not None:
            case.cmd(f"latid {requester} 150 400")
        reset_jobs(case, ues, processes, noisy=phase.startswith("resident"))
        case.sync(wait=False)
        case.reset_in(phase, int(case.rng.integers(*bursts)), int(case.rng.integers(0, delays)))
        if requester is not None:
            case.cmd(f"latid {requester} -1 -1")
        case.write(block.REG_CTRL, 1)
        ues = [case.add_ue(number) for number in RESET_UES]
        reset_jobs(case, ues, processes)
        case.sync()
    if phase == "resident_all":
        case.cmd(f"slices {case.engines}")
    case.finish()


def reset_desc(case):
    reset_in_phase(case, "desc")


def reset_load1(case):
    reset_in_phase(case, "load1")


def reset_load2(case):
    reset_in_phase(case, "load2")


def reset_resident(case):
    reset_in_phase(case, "resident")


def reset_result(case):
    reset_in_phase(case, "result")


def reset_cpl(case):
    reset_in_phase(case, "cpl")


# Engine slices

# Largest memory latency for which the deadline bound holds
DEADLINE_LATENCY = 2000
SLICE_COUNTERS = (0x68, 0x6C, 0x70, 0x74, 0x78, 0x7C, 0x80, 0x84)
CAP8_JOBS = 8
CAP8_SNR = 6
PAIR_JOBS = 24


def full_blocks(case, ue, jobs, snr, iter_cap=8, llr_mode="awgn"):
    """Jobs of two BG1 code blocks at Zc 384 near rate 0.9."""
    for _ in range(jobs):
        tb = case.new_tb(1, 384, 8448, c=2)
        case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, snr=snr, amplitude=10, iter_cap=iter_cap, llr_mode=llr_mode)


def build_registers(case):
    """BUILD against the build, and the issue counters of a second slice present or absent."""
    case.start()
    case.cmd(f"show {block.REG_BUILD:04x}")
    for address in SLICE_COUNTERS:
        case.cmd(f"rd {address:04x} 00000000 ffffffff")
    absent = [address for address in SLICE_COUNTERS if address not in case.model.counter_map]
    for address in absent:
        case.write(address, 0xFFFF_FFFF)
        case.expect_reg(address)

    # More code blocks at once than one slice has contexts
    ues = [case.add_ue(number) for number in range(4)]
    for ue in ues:
        for _ in range(2):
            case.post(ue, case.new_tb(1, 64, 1376, c=2), qm=2, g=2 * 1376 * 2, snr=3, iter_cap=8)
        case.doorbell(ue)
    case.sync()
    case.cmd(f"slices {case.engines}")
    for slice_index in range(case.engines):
        for address in (0x68, 0x6C):
            case.cmd(f"atleast {address + 0x10 * slice_index:04x} 1")
    for address in absent:
        case.cmd(f"rd {address:04x} 00000000 ffffffff")
    # Counters stand still once the block is idle, so a clear holds
    for address in SLICE_COUNTERS:
        if address not in absent:
            case.write(address, 0)
            case.cmd(f"rd {address:04x} 00000000 ffffffff")
    case.finish()


def slices_back_to_back(case):
    """Short loads of many shapes one after another, so both slices take loads back to back."""
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 30")
    case.cmd("stall 10 5 10 10 5")
    shapes = [(1, 384, 8448), (2, 384, 3840), (1, 160, 3520), (2, 208, 2080), (1, 64, 1376), (2, 96, 960),
              (1, 104, 2280), (2, 56, 544)]
    ues = [case.add_ue(number, ring=16, cpl=16) for number in (4, 9, 17, 30)]
    rng = case.rng
    for _ in range(5):
        for ue in ues:
            graph, zc, kp = shapes[int(rng.integers(0, len(shapes)))]
            c = int(rng.integers(1, 4))
            if c > 1 and kp < 2 * zc + 32:
                c = 1
            tb = case.new_tb(graph, zc, kp, c=c)
            qm = int(rng.choice([2, 4, 6, 8]))
            g = c * kp * 4 // 3 // qm * qm
            case.post(ue, tb, qm=qm, g=max(g, c * qm), snr=14, iter_cap=8)
    for ue in ues:
        case.doorbell(ue)
    case.sync()
    case.cmd(f"slices {case.engines}")
    case.finish()


def slices_same_cycle(case):
    """One job of two code blocks at a time, so its blocks take one context on each slice.

    Both blocks run the same shape. The second block's E and both blocks' SNR change from job to job, which moves
    the second block's load end and both decode lengths against each other, so that in some jobs the two finish
    together.
    """
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 60")
    ue = case.add_ue(6, ring=8, cpl=8)
    for job in range(PAIR_JOBS):
        tb = case.new_tb(1, 384, 8448, c=2)
        e_second = (9400 + job * 480) // 8 * 8
        snrs = [8 + (job % 4) * 0.5, 9 + (job // 4 % 3)]
        descriptor = case.post(ue, tb, qm=8, e=(9400, e_second), cb_snr=snrs, amplitude=10, iter_cap=8)
        # Issue counters cleared per job, so that each job shows a block on every slice
        for slice_index in range(case.engines):
            case.write(0x6C + 0x10 * slice_index, 0)
        case.doorbell(ue)
        case.sync()
        case.cmd(f"slices {case.engines}")
        case.cmd(f"pair {descriptor.out_addr:010x} {descriptor.payload_bits // 8} 2")
    case.cmd("pairs 1")
    case.finish()


def slices_deadline(case):
    """Two jobs of two code blocks, one block of each on each slice, both stopped by their deadlines while decoding."""
    case.watchdog = 1_000_000
    case.start()
    ues = [case.add_ue(number) for number in (3, 8)]
    tbs = []
    for ue, deadline in zip(ues, (6000, 7000)):
        tbs.append(case.new_tb(1, 64, 1376, c=2))
        case.post(ue, tbs[-1], qm=2, g=2 * 66 * 64, harq=2, ndi=0, llr_mode="noise", iter_cap=31, deadline=deadline,
                  bound=True)
    for ue in ues:
        case.doorbell(ue)
    events = {("deadline", ue.number, 0, index): 100 for ue in ues for index in range(2)}
    case.sync(events=events)
    mask_stopped(case, ues, 0)
    case.cmd(f"slices {case.engines}")
    # The process of a stopped job is empty, so the retransmission must not combine
    for ue, tb in zip(ues, tbs):
        case.post(ue, tb, qm=2, rv=2, g=2 * 66 * 64, harq=2, ndi=0, snr=6)
        case.doorbell(ue)
    case.finish()
    for ue in ues:
        if any(record.combined for record in case.model.records[(ue.number, 1)]):
            raise RuntimeError(f"UE {ue.number}: the job after the stopped one combined")


def mask_stopped(case, ues, sequence):
    """Leave open the iterations and syndrome weight of records stopped at a layer boundary, which depend on timing."""
    for ue in ues:
        records = case.model.records[(ue.number, sequence)]
        slot = sequence % ue.ring
        descriptor = block.parse_descriptor(case.memory.read(ue.base + DESC_OFFSET + block.DESC_BYTES * slot,
                                                             block.DESC_BYTES))
        for record in records:
            if record.error != block.ERR_DEADLINE:
                raise RuntimeError(f"UE {ue.number} code block {record.index} was not stopped by its deadline")
            data, mask = record.pack()
            mask = mask[:1] + bytes(3) + mask[4:]
            case.model.expected.put(descriptor.status_addr + block.RECORD_BYTES * record.index, data, mask)
        for position, (epoch, number, stale, bits, data, mask) in enumerate(case.completions):
            if number == ue.number and epoch == case.epoch and data[:4] == descriptor.sw_tag.to_bytes(4, "little"):
                mask = mask[:12] + bytes(4) + mask[16:]
                case.completions[position] = (epoch, number, stale, bits, data, mask)
                entry = next(entry for entry in case.model.completions
                             if entry.ue == ue.number and entry.sequence == sequence)
                case.model.expected.put(ue.base + CPL_OFFSET + block.CPL_BYTES * entry.index, data, mask)


def slices_evict_reload(case):
    """A UE holding every context is evicted on one slice, and the evicted block is reloaded on the other.

    Loads alternate between the slices, so the eighth block, which is evicted for the late UE, sits on the other
    slice from the first, whose context is the first to come free. The late UE's block runs to its cap too, so it
    does not free its context first.
    """
    case.watchdog = 3_000_000
    case.start()
    hog = case.add_ue(0)
    late = case.add_ue(1)
    tb = case.new_tb(1, 64, 1376, c=case.contexts)
    case.post(hog, tb, qm=2, g=case.contexts * 1376 * 5 // 4, snr=1.5, iter_cap=25)
    case.doorbell(hog)
    case.cmd("idle 4000")
    case.post(late, case.new_tb(1, 64, 1376), qm=2, g=1376 * 5 // 4, snr=1.5, iter_cap=25)
    case.doorbell(late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")
    case.cmd(f"slices {case.engines}")
    case.finish()


def deadline_all_contexts(case):
    """One job on every context, stopped by its deadline while the memory answers at the longest latency of the bound."""
    case.watchdog = 2_000_000
    case.start()
    ue = case.add_ue(5)
    tb = case.new_tb(1, 384, 8448, c=case.contexts)
    case.post(ue, tb, qm=8, g=case.contexts * 9400 // 8 * 8, harq=3, llr_mode="noise", amplitude=10, iter_cap=31,
              deadline=8000, bound=True)
    case.doorbell(ue)
    # Every block is loaded well before the deadline; from here on the memory answers at the bound's latency
    case.cmd("idle 5500")
    case.cmd(f"lat {DEADLINE_LATENCY} {DEADLINE_LATENCY}")
    case.sync(events={("deadline", ue.number, 0, index): 100 for index in range(case.contexts)})
    mask_stopped(case, [ue], 0)
    case.cmd("lat -1 -1")
    case.cmd(f"slices {case.engines}")
    case.finish()


def slices_reset(case):
    reset_in_phase(case, "resident_all")


def cap8_ratio(case, ue_count=4, jobs=CAP8_JOBS):
    """Every code block at the iteration cap of 8, for the code-block rate of one build against another."""
    case.watchdog = 4_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16) for number in range(ue_count)]
    mask = sum(1 << ue.number for ue in ues)
    case.cmd(f"print {case.name} ({case.build} build): {len(ues)} UEs, {jobs} jobs of two code blocks each")
    for ue in ues:
        full_blocks(case, ue, jobs, CAP8_SNR)
    case.cmd("tput_start")
    for ue in ues:
        case.doorbell(ue)
    case.sync()
    case.cmd(f"rate {mask:x} 2 cap8_code_blocks")
    case.cmd("util 0")
    case.cmd(f"slices {case.engines}")
    case.finish()
    iterations = [record.iterations for ue in ues for entry in case.model.completions if entry.ue == ue.number
                  for record in case.model.records[(ue.number, entry.sequence)]]
    if any(count != 8 for count in iterations):
        raise RuntimeError(f"{sum(count != 8 for count in iterations)} code blocks stop before the cap of 8")
    print(f"{case.name}: {len(iterations)} code blocks, each at the cap of 8")


def cap8_ratio_wide(case):
    """The same code blocks over eight UEs, one for each context of the large build, so that no UE needs a
    second context while another waits."""
    cap8_ratio(case, ue_count=8, jobs=CAP8_JOBS // 2)


# 4-bit soft buffers

FOUR = 1


def evict_late(case, late, snr=0.0, idle=4000):
    """A late UE's job that runs to its cap, posted while another UE holds every context."""
    case.cmd(f"idle {idle}")
    case.post(late, case.new_tb(1, 64, 1376), qm=2, g=1376 * 5 // 4, snr=snr, iter_cap=25)
    case.doorbell(late)


def sb4_retx_chain(case):
    case.watchdog = 1_500_000
    case.start()
    ue = case.add_ue(3, form=FOUR)
    tb = case.new_tb(1, 32, 680, c=2)
    one = case.new_tb(2, 40, 376)
    for rv in (0, 2, 3, 1):
        case.post(ue, tb, qm=2, rv=rv, g=2 * 680 * 3 // 4, harq=4, ndi=0, snr=0.5, iter_cap=10)
        case.post(ue, one, qm=4, rv=rv, g=400, harq=9, ndi=1, snr=1.5, iter_cap=10)
        case.doorbell(ue)
        case.sync()
    case.finish()
    chain = [case.model.records[(ue.number, sequence)] for sequence in range(0, 8, 2)]
    if any(record.combined for record in chain[0]) or not all(record.combined for records in chain[1:] for record in records):
        raise RuntimeError("the chain did not combine from its second transmission on")
    if not all(record.passed for record in chain[-1]):
        raise RuntimeError("the chain's last transmission did not pass")


def sb4_mixed(case):
    """UEs of both formats with first transmissions and retransmissions, under random latency and backpressure."""
    case.watchdog = 4_000_000
    case.start()
    case.cmd("lat 0 300")
    case.cmd("stall 20 10 20 20 10")
    ues = [case.add_ue(number, ring=16, cpl=16, form=number % 2) for number in (1, 2, 6, 11)]
    rng = case.rng
    for turn in range(3):
        for ue in ues:
            for harq in range(3):
                tb, graph = ((case.new_tb(2, 52, 496), 2) if (ue.number + harq) % 2 else (case.new_tb(1, 24, 512, c=2), 1))
                g = tb.c * tb.kp * 3 // 2 // 4 * 4
                key = (ue.number, harq)
                if turn and rng.random() < 0.7:
                    tb, g = ue.retx[key]
                    case.post(ue, tb, qm=4, rv=int(rng.choice([2, 3, 1])), g=g, harq=harq, snr=float(rng.uniform(0, 3)))
                else:
                    case.post(ue, tb, qm=4, g=g, harq=harq, snr=float(rng.uniform(-1, 3)))
                    ue.retx = getattr(ue, "retx", {})
                    ue.retx[key] = (tb, g)
            case.doorbell(ue)
        case.sync()
    case.finish()


def sb4_format_change(case):
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(4)
    tb = case.new_tb(1, 32, 680, c=2)

    def send(rv, snr=1.0):
        case.post(ue, tb, qm=2, rv=rv, g=2 * 680, harq=3, ndi=1, snr=snr)
        case.doorbell(ue)
        case.sync()

    send(0)
    case.set_format(ue, FOUR)
    send(2)
    send(3, snr=2.0)

    # A change after the fetch leaves the job in the format of its snapshot
    case.post(ue, tb, qm=2, rv=1, g=2 * 680, harq=3, ndi=1, snr=2.0)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {ue.slot:08x} 0000ffff 20000")
    case.set_format(ue, 0)
    case.sync()
    send(0, snr=2.0)
    case.finish()
    flags = [[(r.combined, r.flushed) for r in case.model.records[(ue.number, s)]] for s in range(5)]
    want = [(False, False), (False, True), (True, False), (True, False), (False, True)]
    if any(set(job) != {pair} for job, pair in zip(flags, want)):
        raise RuntimeError(f"records {flags}, expected combined and flushed {want}")


def sb4_odd_ncb(case, form=FOUR):
    """Odd Ncb and odd fill lengths: a zero upper nibble, a partial last byte and a partial last beat."""
    case.start()
    ue = case.add_ue(5, form=form)
    # Ncb 1001 takes 501 bytes in 4 bits, and the stride of 512 leaves the next 11 bytes of the beat alone
    tb = case.new_tb(2, 40, 376, c=2)
    case.post(ue, tb, qm=2, rv=0, e=1200, ncb=1001, harq=1, ndi=0, snr=1.0)
    case.post(ue, tb, qm=2, rv=2, e=1200, ncb=1001, harq=1, ndi=0, snr=3.0)
    # One BPSK layer of 301 LLRs ends past the filler at the odd position 325
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=1, rv=0, e=301, ncb=1001, harq=2, ndi=0, snr=4.0)
    case.post(ue, tb, qm=1, rv=3, e=301, ncb=1001, harq=2, ndi=0, snr=4.0)
    case.doorbell(ue)
    case.finish()
    lengths = [entry.length for entry in (case.model.ues[ue.number].harq[1], case.model.ues[ue.number].harq[2])]
    if lengths[0] != 1001 or lengths[1] % 2 == 0:
        raise RuntimeError(f"fill lengths {lengths}, expected 1001 and an odd one")


def sb8_odd_ncb(case):
    sb4_odd_ncb(case, form=0)


def sb4_rv3_filler(case):
    case.start()
    ue = case.add_ue(4, form=FOUR)
    tb = case.new_tb(2, 64, 456)
    case.post(ue, tb, qm=2, rv=0, g=1200, harq=2, ndi=0, snr=2)
    case.post(ue, tb, qm=2, rv=3, g=20 * 64, harq=2, ndi=0, snr=4)
    case.post(ue, tb, qm=4, rv=3, e=2 * 3200, harq=3, ndi=1, snr=2)
    case.post(ue, tb, qm=4, rv=2, e=2 * 3200, harq=3, ndi=1, snr=2)
    case.doorbell(ue)
    case.finish()


def sb4_window(case):
    """A window that holds the 4-bit extent of a job but not its 8-bit one."""
    case.start()
    ues = [case.add_ue(number, form=form) for number, form in ((7, FOUR), (8, 0))]
    tb = case.new_tb(1, 32, 680, c=3)
    for ue in ues:
        case.write(ue_reg(ue.number, 0x40), ue.sb_base + 3 * load.stride(66 * 32, FOUR))
        case.write(ue_reg(ue.number, 0x44), (ue.sb_base + 3 * load.stride(66 * 32, FOUR)) >> 32)
        case.post(ue, tb, qm=2, g=3 * 680 * 2, harq=0, sb_offset=0, snr=8)
        case.doorbell(ue)
    case.sync()
    # The same UE in the other format, the other way round
    for ue in ues:
        case.set_format(ue, 1 - (ue.cfg >> 16 & 1))
        case.post(ue, tb, qm=2, g=3 * 680 * 2, harq=0, sb_offset=0, snr=8)
        case.doorbell(ue)
    case.sync()
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x8)
    case.finish()
    errors = [(entry.ue, entry.error) for entry in case.model.completions]
    if errors != [(7, 0), (8, block.ERR_SB_RANGE), (7, block.ERR_SB_RANGE), (8, 0)]:
        raise RuntimeError(f"outcomes {errors}")


def sb4_eviction(case):
    """Evictions of a 4-bit first transmission and of a 4-bit retransmission.

    The first reloads from its LLRs and decodes as without eviction, the second reloads from its nibbles and is
    checked against the model's reloaded outcome wherever its record carries the reload flag.
    """
    case.watchdog = 4_000_000
    case.start()
    hog = case.add_ue(0, form=FOUR)
    late = case.add_ue(1, form=FOUR)
    tb = case.new_tb(1, 64, 1376, c=case.contexts)
    g = case.contexts * 1376 * 5 // 4
    case.post(hog, tb, qm=2, g=g, harq=0, ndi=0, snr=1.5, iter_cap=25)
    case.doorbell(hog)
    evict_late(case, late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")
    case.post(hog, tb, qm=2, rv=2, g=g, harq=0, ndi=0, snr=-1.0, iter_cap=25)
    case.doorbell(hog)
    evict_late(case, late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 2")
    case.finish()
    case.cmd("reloads 1")
    if not all(record.combined for record in case.model.records[(hog.number, 1)]):
        raise RuntimeError("the retransmission did not combine")


def sb4_eviction_zc384(case):
    """The two evictions of sb4_eviction with code blocks at Zc 384, which take four passes a layer in the small
    build."""
    case.watchdog = 6_000_000
    case.start()
    hog = case.add_ue(0, form=FOUR)
    late = case.add_ue(1, form=FOUR)
    tb = case.new_tb(1, 384, 8416, c=case.contexts)
    g = case.contexts * 8416 * 5 // 4

    # The late job must come once every context holds a code block and before the first of them ends. With eight
    # contexts at this Zc that is later than in sb4_eviction, and later still for the retransmission, whose loads
    # also read its soft buffer.
    first_idle, retx_idle = (8000, 12000) if case.contexts > 2 else (4000, 4000)

    case.post(hog, tb, qm=2, g=g, harq=0, ndi=0, snr=1.5, iter_cap=25)
    case.doorbell(hog)
    evict_late(case, late, idle=first_idle)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")
    case.post(hog, tb, qm=2, rv=2, g=g, harq=0, ndi=0, snr=-1.0, iter_cap=25)
    case.doorbell(hog)
    evict_late(case, late, idle=retx_idle)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 2")
    case.finish()
    case.cmd("reloads 1")
    if not all(record.combined for record in case.model.records[(hog.number, 1)]):
        raise RuntimeError("the retransmission did not combine")


def sb4_extremes(case):
    """All-zero and saturated wrong-sign LLRs through the quantizer, each read back by a retransmission."""
    case.start()
    ue = case.add_ue(6, form=FOUR)
    tb = case.new_tb(2, 40, 376)
    case.post(ue, tb, qm=2, g=752, harq=0, ndi=0, llr_mode="zero", iter_cap=6)
    case.post(ue, tb, qm=2, rv=2, g=752, harq=0, ndi=0, llr_mode="zero", iter_cap=6)
    case.post(ue, tb, qm=2, rv=0, g=752, harq=0, ndi=0, snr=14)
    wrong = case.new_tb(2, 40, 376)
    case.post(ue, wrong, qm=2, g=752, harq=1, ndi=0, llr_mode="wrong", iter_cap=5)
    case.post(ue, wrong, qm=2, rv=0, g=752, harq=1, ndi=0, llr_mode="wrong", iter_cap=5)
    case.post(ue, wrong, qm=2, rv=0, g=3 * 752, harq=1, ndi=0, snr=14, amplitude=40)
    case.doorbell(ue)
    case.finish()


def sb4_slverr(case):
    case.start()
    ue = case.add_ue(3, form=FOUR)
    tb = case.new_tb(2, 64, 616)
    case.post(ue, tb, qm=2, rv=0, g=900, harq=5, ndi=1, snr=1)
    sb = ue.sb_base + 5 * HARQ_SPACE
    case.cmd(f"errw {sb:010x} {sb + 32:010x} 1")
    case.doorbell(ue)
    case.sync(events={("sb_write", ue.number, 0, 0): True})
    case.cmd("errclr")
    case.post(ue, tb, qm=2, rv=2, g=900, harq=5, ndi=1, snr=6)
    case.post(ue, tb, qm=2, rv=3, g=900, harq=5, ndi=1, snr=6)
    case.doorbell(ue)
    case.finish()


def sb4_reset(case):
    """A reset while 4-bit soft buffers are written, then the same processes in the next epoch."""
    requester, bursts, delays = RESET_PHASES["load2"]
    case.watchdog = 1_500_000
    case.start()
    ues = [case.add_ue(number, form=FOUR) for number in RESET_UES]
    case.cmd(f"latid {requester} 150 400")
    reset_jobs(case, ues, (0, 1))
    case.sync(wait=False)
    case.reset_in("load2", int(case.rng.integers(*bursts)), int(case.rng.integers(0, delays)))
    case.cmd(f"latid {requester} -1 -1")
    case.write(block.REG_CTRL, 1)
    ues = [case.add_ue(number, form=FOUR) for number in RESET_UES]
    reset_jobs(case, ues, (0, 1))
    case.sync()
    case.finish()


def sb4_traffic(case):
    """Soft-buffer beats of one retransmission in each format, counted at the port."""
    case.start()
    tb = case.new_tb(1, 64, 1376, c=2)
    jobs = []
    for number, form, label in ((2, 0, "eight"), (3, FOUR, "four")):
        ue = case.add_ue(number, form=form)
        case.post(ue, tb, qm=2, rv=0, g=2 * 66 * 64 * 3 // 4, harq=1, ndi=0, snr=1.0)
        case.doorbell(ue)
        case.sync()
        # The whole window, so that beats past the job's extent count too
        case.cmd(f"sbcount {ue.sb_base:010x} {ue.sb_limit:010x}")
        case.post(ue, tb, qm=2, rv=2, g=2 * 66 * 64 * 3 // 4, harq=1, ndi=0, snr=1.0)
        case.doorbell(ue)
        case.sync()
        length = case.model.ues[number].harq[1].length
        case.cmd(f"sbbeats {label} {2 * -(-load.extent(length, form) // 32)}")
        jobs.append(length)
    case.cmd("sbhalf eight four")
    case.finish()
    if jobs[0] != jobs[1]:
        raise RuntimeError(f"fill lengths {jobs} differ")


def sb4_back_to_back(case):
    """RV 0 and RV 2 of one block posted together on one process, in each format."""
    case.start()
    ues = [case.add_ue(number, form=form) for number, form in ((9, 0), (10, FOUR))]
    tb = case.new_tb(1, 32, 680, c=2)
    for ue in ues:
        case.post(ue, tb, qm=2, rv=0, g=2 * 680, harq=6, ndi=0, snr=3.0)
        case.post(ue, tb, qm=2, rv=2, g=2 * 680, harq=6, ndi=0, snr=3.0)
        case.doorbell(ue)
    case.finish()
    for ue in ues:
        first, second = (case.model.records[(ue.number, s)] for s in (0, 1))
        if any(r.passed for r in first) or not all(r.combined and r.passed for r in second):
            raise RuntimeError(f"UE {ue.number}: the first transmission must fail and the second combine and pass")


def sb4_ndi_resident(case):
    """A 4-bit retransmission evicted while the next job on its process, with NDI toggled, waits behind it."""
    case.watchdog = 4_000_000
    case.start()
    hog = case.add_ue(5, form=FOUR)
    late = case.add_ue(6, form=FOUR)
    first = case.new_tb(1, 64, 1376, c=case.contexts)
    g = case.contexts * 1376 * 5 // 4
    case.post(hog, first, qm=2, g=g, harq=7, ndi=0, snr=-1.0, iter_cap=25)
    case.doorbell(hog)
    case.sync()
    case.post(hog, first, qm=2, rv=2, g=g, harq=7, ndi=0, snr=-1.0, iter_cap=25)
    # Same shape, so only the NDI tells the next job from a retransmission
    second = case.new_tb(1, 64, 1376, c=case.contexts)
    case.post(hog, second, qm=2, g=g, harq=7, ndi=1, snr=14)
    case.post(hog, second, qm=2, rv=2, g=g, harq=7, ndi=1, snr=14)
    case.doorbell(hog)
    evict_late(case, late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")
    case.finish()
    case.cmd("reloads 1")


def sb4_window_move(case):
    """A 4-bit retransmission evicted and reloaded after its UE's window moved, and the next one after the move."""
    case.watchdog = 4_000_000
    case.start()
    ue = case.add_ue(2, form=FOUR)
    late = case.add_ue(3, form=FOUR)
    home, home_limit = ue.sb_base, ue.sb_limit
    tb = case.new_tb(1, 64, 1376, c=case.contexts)
    g = case.contexts * 1376 * 5 // 4
    offset = 6 * HARQ_SPACE
    case.post(ue, tb, qm=2, g=g, harq=6, ndi=0, snr=-1.0, iter_cap=25, sb_offset=offset)
    case.doorbell(ue)
    case.sync()

    # The window moves once the retransmission is fetched, and garbage waits where the buffer would now start
    case.post(ue, tb, qm=2, rv=2, g=g, harq=6, ndi=0, snr=-1.0, iter_cap=25, sb_offset=offset)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {ue.slot:08x} 0000ffff 20000")
    move_window(case, ue, home + HARQ_SPACE // 2, home_limit)
    stale_buffer(case, ue.sb_base + offset, case.contexts * load.stride(66 * 64, FOUR))
    evict_late(case, late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")

    # Under the moved window the same offset starts elsewhere, so the next retransmission flushes
    case.post(ue, tb, qm=2, rv=3, g=g, harq=6, ndi=0, snr=3.0, iter_cap=25, sb_offset=offset)
    case.doorbell(ue)
    case.finish()
    case.cmd("reloads 1")
    flags = [{(r.combined, r.flushed) for r in case.model.records[(ue.number, s)]} for s in range(3)]
    if flags != [{(False, False)}, {(True, False)}, {(False, True)}]:
        raise RuntimeError(f"records {flags}")


SB4_MIX_ROUNDS = 4
SB4_MIX_CHAIN = (0, 2, 3, 1)


def sb4_random_mix(case):
    """Both soft-buffer formats at once: retransmission chains on several processes, NDI toggles, format changes
    between transmissions and evictions, under random latency and backpressure.

    Each round a hog UE posts one transmission of its chain with a code block for every context, and once it has
    loaded them the other UEs post theirs, so that they wait and evict the hog's code blocks. The hog sends RV 0 in
    8 bits, RV 2 in 4 bits (flushed, so an evicted block reloads from its LLRs), RV 3 in 4 bits (combined, so an
    evicted block reloads from its nibbles) and RV 1 in 8 bits (flushed again). The format is set back to 8 bits
    once RV 2 and RV 3 are fetched, which their reloads must not follow.
    """
    case.watchdog = 6_000_000
    case.start()
    rng = case.rng
    numbers = [int(n) for n in rng.choice(case.ue_count, 5, replace=False)]
    hog = case.add_ue(numbers[0], ring=8, cpl=8, weight=1)
    others = [case.add_ue(n, ring=16, cpl=16, scale=int(rng.integers(0, 2)), weight=int(rng.integers(0, 3)), form=k % 2)
              for k, n in enumerate(numbers[1:])]
    hog_tb = case.new_tb(1, 64, 1376, c=case.contexts)
    hog_g = case.contexts * 1376 * 5 // 4
    # A short odd Ncb, so that every transmission wraps and ends on a lone nibble, and the layer count stays low
    hog_ncb = int(rng.integers(800, 1000)) * 2 + 1
    hog_harq = int(rng.integers(0, block.HARQ_PROCESSES))
    # The same decoding per slice in every build, so that the hog still holds its contexts when the others arrive
    hog_cap = min(31, 64 // block.BUILDS[case.build]["contexts"])
    flipped = others[int(rng.integers(0, len(others)))]

    def new_chain():
        graph = int(rng.choice([1, 2]))
        zc = int(rng.choice([16, 24, 32]) if graph == 1 else rng.choice([20, 36, 52, 64]))
        info = GRAPH_INFO[graph] * zc
        c = int(rng.choice([1, 1, 2, 3]))
        kp = (info - int(rng.integers(0, info // 8))) // 8 * 8
        kp = max(kp, ((2 * zc + 7) // 8) * 8 + (24 if c > 1 else 0))
        tb = case.new_tb(graph, zc, kp, c=c)
        n_full = GRAPH_COLUMNS[graph] * zc
        ncb = n_full if rng.random() < 0.7 else max(int(n_full * rng.uniform(0.6, 0.95)), (info + 2) * zc)
        qm = int(rng.choice([2, 4, 6]))
        layers = int(rng.choice([1, 1, 2]))
        unit = qm * layers
        g = max(int(c * kp * rng.uniform(1.1, 1.6)) // (unit * c) * unit * c, unit * c)
        return {"tb": tb, "ncb": ncb, "qm": qm, "layers": layers, "g": g, "sent": 0, "tag": None}

    def send(ue, harq, chain, ndi=None):
        rv = SB4_MIX_CHAIN[chain["sent"] % len(SB4_MIX_CHAIN)]
        descriptor = case.post(ue, chain["tb"], qm=chain["qm"], rv=rv, layers=chain["layers"], g=chain["g"],
                               ncb=chain["ncb"], harq=harq, ndi=ndi, snr=float(rng.uniform(0, 4)),
                               iter_cap=int(rng.integers(6, 13)))
        chain["sent"] += 1
        chain["tag"] = descriptor.sw_tag

    # Chains per UE and process
    chains = {}
    for ue in others:
        for harq in rng.choice(block.HARQ_PROCESSES, int(rng.integers(2, 4)), replace=False):
            chains[(ue.number, int(harq))] = None

    for turn in range(SB4_MIX_ROUNDS):
        case.cmd(f"lat 0 {int(rng.integers(100, 400))}")
        case.cmd("stall {} {} {} {} {}".format(*(int(rng.integers(5, 30)) for _ in range(5))))

        # The hog first, on every context
        case.write(0x5C, 0)
        if turn in (1, 2):
            case.set_format(hog, FOUR)
        case.post(hog, hog_tb, qm=2, rv=SB4_MIX_CHAIN[turn], g=hog_g, ncb=hog_ncb, harq=hog_harq, ndi=0, snr=-2.0,
                  iter_cap=hog_cap)
        case.doorbell(hog)
        case.sync(wait=False)
        case.cmd(f"poll {ue_reg(hog.number, 0x18):04x} {hog.slot:08x} 0000ffff 20000")
        if turn in (1, 2):
            case.set_format(hog, 0)
        case.cmd(f"idle {250 * case.contexts + int(rng.integers(1500, 2300))}")

        # One UE changes format between rounds, and its chains go on, so they flush
        if turn == 2:
            case.set_format(flipped, 1 - (flipped.cfg >> 16 & 1))

        order = list(others)
        rng.shuffle(order)
        for ue in order:
            for (number, harq), chain in chains.items():
                if number != ue.number:
                    continue
                keep = ue is flipped and turn == 2
                if chain is None:
                    chain = chains[(number, harq)] = new_chain()
                    send(ue, harq, chain)
                    continue
                done = next(entry for entry in case.model.completions if entry.ue == number and entry.sw_tag == chain["tag"])
                draw = rng.random()
                if keep or not (done.tb_pass or chain["sent"] >= len(SB4_MIX_CHAIN) or draw < 0.25):
                    # A retransmission, now and then with the next one right behind it on the process
                    send(ue, harq, chain)
                    if chain["sent"] < len(SB4_MIX_CHAIN) and rng.random() < 0.25:
                        send(ue, harq, chain)
                elif draw < 0.1:
                    # Another shape under the same NDI, which flushes
                    chain = chains[(number, harq)] = new_chain()
                    send(ue, harq, chain, ndi=ue.ndi[harq][1])
                else:
                    chain = chains[(number, harq)] = new_chain()
                    send(ue, harq, chain)
            case.doorbell(ue)
            case.cmd(f"idle {int(rng.integers(0, 600))}")
        case.sync()
        case.cmd(f"atleast {0x5C:04x} 1")
    case.finish()
    case.cmd("reloads 1")

    # The mix must be what it claims
    hog_records = [case.model.records[(hog.number, sequence)] for sequence in range(SB4_MIX_ROUNDS)]
    flags = [{(r.combined, r.flushed) for r in records} for records in hog_records]
    if flags != [{(False, False)}, {(False, True)}, {(True, False)}, {(False, True)}]:
        raise RuntimeError(f"hog records {flags}")
    if any(r.iterations != hog_cap for records in hog_records for r in records):
        raise RuntimeError("a hog code block ended before its cap")
    records = [r for (number, _), job in case.model.records.items() if number != hog.number for r in job]
    combined = sum(r.combined for r in records)
    flushed = sum(r.flushed for r in records)
    forms = {ue.number: ue.cfg >> 16 & 1 for ue in others}
    if not combined or not flushed or len(set(forms.values())) != 2:
        raise RuntimeError(f"{combined} combined and {flushed} flushed code blocks of the other UEs, formats {forms}")
    print(f"other UEs: {len(records)} code blocks, {combined} combined, {flushed} flushed, "
          f"{sum(r.passed for r in records)} passed")


def throughput_retx_sb4(case):
    throughput_retx(case, form=FOUR)


# Register rules, interrupt causes and validation seen at the ports

def irq_causes(case):
    """Each interrupt cause under its own enable bit, the write rules of IRQ_STATUS and the counters, and the UE
    block just past the build's UEs, which must reach no UE."""
    case.start()

    # A UE block past the build reads zero and its writes reach no UE
    case.write(block.REG_CTRL, 0)
    phantom = case.ue_count
    for offset in sorted(block.UE_FIELDS):
        case.write(ue_reg(phantom, offset), 0xFFFF_FFFF)
    for number in (phantom, 0, case.ue_count - 1):
        for offset in sorted(block.UE_FIELDS):
            case.expect_reg(ue_reg(number, offset))
    case.write(block.REG_CTRL, 1)

    # Holes in the global map
    for address in (0x002C, 0x0038, 0x003C, 0x0088, 0x0FFC):
        case.write(address, 0xFFFF_FFFF)
        case.expect_reg(address)

    # One job for each cause, between two good ones
    ue = case.add_ue(0)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, overrides={"iter_cap": 0})
    lost = case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.cmd(f"errr {llr_line(lost, 0)} 1 {RESP_SLVERR} {ID_LLR}")
    unwritten = case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.cmd(f"errw {error_line(unwritten.out_addr)} 1 {RESP_SLVERR} {ID_RESULT}")
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    slot = ue.base + CPL_OFFSET + 32 * 4
    case.cmd(f"errw {error_line(slot)} 1 {RESP_SLVERR} {ID_RESULT}")
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.sync(events={("llr_read", ue.number, 2, 0): True, ("result_write", ue.number, 3): True,
                      ("cpl_write", ue.number, 4): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.expect_reg(block.REG_CPL_ERR)
    if case.model.read_reg(block.REG_IRQ_STATUS)[0] != 0x1E:
        raise RuntimeError("the jobs do not raise IRQ_STATUS bits 1 to 4")

    # The output follows each cause under its enable bit alone
    case.write(block.REG_IRQ_ENABLE, 0)
    case.cmd("irq 0")
    for bit in range(1, 5):
        case.write(block.REG_IRQ_ENABLE, 1 << bit)
        case.cmd("irq 1")
    case.write(block.REG_IRQ_ENABLE, 1)
    case.cmd("irq 0")

    # No strobe, or strobes on bytes without a field, clear nothing, and bit 0 can't be cleared by a write
    case.write(block.REG_IRQ_STATUS, 0x1E, strobe=0x0)
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0xFFFF_FF00, strobe=0xE)
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x1)
    case.expect_reg(block.REG_IRQ_STATUS)

    # Clearing one bit at a time, the output stays high until the last goes
    case.write(block.REG_IRQ_ENABLE, 0x1E)
    for bit in range(1, 5):
        case.cmd("irq 1")
        case.write(block.REG_IRQ_STATUS, 1 << bit)
        case.expect_reg(block.REG_IRQ_STATUS)
        case.expect_reg(block.REG_CPL_ERR)
    case.cmd("irq 0")
    case.write(block.REG_IRQ_ENABLE, 1)

    # A read in the cycle of a write to the same register returns the old value
    for address, value in ((block.REG_HORIZON, 0x3000_0000), (0x0040, 0)):
        old_value, _ = case.model.read_reg(address)
        case.cmd(f"both {address:04x} {old_value:08x} ffffffff {address:04x} {value:08x}")
        case.model.write_reg(address, value)
        case.expect_reg(address)

    # Counters keep their count under a write without strobes and clear under any other
    for address, name in sorted(block.COUNTERS.items()):
        if name in block.TIMING_COUNTERS:
            continue
        case.expect_reg(address)
        if name == "mem_errors":
            case.cmd(f"atleast {address:04x} 1")
        case.write(address, 0xFFFF_FFFF, strobe=0x0)
        case.expect_reg(address)
        if name == "mem_errors":
            case.cmd(f"atleast {address:04x} 1")
        case.write(address, 0x1234_5678)
        case.expect_reg(address)

    # and count again from zero
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()


def ue_disable(case):
    """A UE disabled, and then the whole block, while jobs are in flight.

    Slow LLR reads keep four jobs in flight, as many as one UE holds tags for, when four more are posted. No
    descriptor may be fetched while the UE or CTRL.enable is off, the jobs in flight must complete, and a
    disabled UE's completions must neither show in CPL_PENDING nor raise the interrupt. The ring registers of a
    disabled UE still ignore writes while it is busy.
    """
    case.watchdog = 1_000_000
    case.start()
    case.cmd(f"latid {ID_LLR} 4000 4000")

    def post_four(ue):
        for _ in range(4):
            case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
        case.doorbell(ue)

    # A tag is taken when the fetch is decided, and DESC_CONS moves once the descriptor has been read
    def in_flight(ue):
        case.cmd(f"poll {ue_reg(ue.number, 0x1C):04x} 00000104 000001ff 20000")
        case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} 00000004 0000ffff 2000")
        case.cmd(f"rd {block.REG_STATUS:04x} 00000000 00000001")

    # UE disabled
    first = case.add_ue(3)
    case.hold(first, True)
    post_four(first)
    case.sync(wait=False)
    in_flight(first)
    post_four(first)
    case.write(ue_reg(first.number, 0x00), 0)
    rings = (0x08, 0x0C, 0x10, 0x20, 0x24, 0x28)
    for offset, value in zip(rings, (0x40, 0x01, 0x04, 0x20, 0x01, 0x04)):
        case.cmd(f"wrx {ue_reg(first.number, offset):04x} {value:08x}")
    for offset in rings:
        case.expect_reg(ue_reg(first.number, offset))
    case.cmd(f"poll {ue_reg(first.number, 0x1C):04x} 00000000 000001ff 100000")
    case.cmd("idle 2000")
    for offset in (0x00, 0x18, 0x2C, 0x30):
        case.expect_reg(ue_reg(first.number, offset))
    for address in (block.REG_STATUS, block.REG_CPL_PENDING_0, block.REG_IRQ_STATUS):
        case.expect_reg(address)
    case.cmd("irq 0")

    # CTRL.enable cleared
    second = case.add_ue(9)
    post_four(second)
    case.sync(wait=False)
    in_flight(second)
    post_four(second)
    case.write(block.REG_CTRL, 0)
    case.cmd(f"wait {second.number} 4")
    case.cmd(f"poll {block.REG_STATUS:04x} 00000001 00000001 100000")
    case.cmd("idle 2000")
    for offset in (0x18, 0x1C, 0x2C):
        case.expect_reg(ue_reg(second.number, offset))

    # Both back on: the waiting descriptors are fetched where the rings stopped
    case.write(block.REG_CTRL, 1)
    case.write(ue_reg(first.number, 0x00), 1)
    case.hold(first, False)
    case.cmd(f"latid {ID_LLR} -1 -1")
    case.finish()
    if [case.model.ues[ue.number].completed for ue in (first, second)] != [8, 8]:
        raise RuntimeError("the model did not complete eight jobs of each UE")


def tags_reserved(case):
    """A UE keeps its reserved job tag while the other UEs hold every shared one.

    The early UEs ask for exactly the shared tags, three each beside their reserved one and the remainder from one
    more UE, so each holds what it asked for. The first of them posts a fifth job, which must wait. A late UE that
    posts two jobs then holds exactly one tag. Slow LLR reads keep every early job in flight meanwhile.
    """
    case.watchdog = 2_000_000
    case.start()
    case.cmd(f"latid {ID_LLR} 20000 20000")
    shared = 2 * case.ue_count - case.ue_count
    demand = [block.TAGS_PER_UE] * (shared // 3) + ([shared % 3 + 1] if shared % 3 else [])
    early = [case.add_ue(number, ring=8, cpl=8) for number in range(len(demand))]
    late = case.add_ue(len(demand), ring=8, cpl=8)
    for ue, count in zip(early, demand):
        for _ in range(count + (ue is early[0])):
            case.post(ue, case.new_tb(2, 24, 224), qm=2, g=448)
        case.doorbell(ue)
    case.sync(wait=False)
    for ue, count in zip(early, demand):
        case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {count:08x} 0000ffff 20000")
        case.cmd(f"rd {ue_reg(ue.number, 0x1C):04x} {0x100 | count:08x} 000001ff")

    # The late UE gets its reserved tag and no more
    for _ in range(2):
        case.post(late, case.new_tb(2, 24, 224), qm=2, g=448)
    case.doorbell(late)
    case.cmd(f"poll {ue_reg(late.number, 0x18):04x} 00000001 0000ffff 5000")
    case.cmd("idle 500")
    case.cmd(f"rd {ue_reg(late.number, 0x1C):04x} 00000101 000001ff")
    case.cmd(f"rd {ue_reg(late.number, 0x18):04x} 00000001 0000ffff")
    case.cmd(f"rd {ue_reg(early[0].number, 0x18):04x} {block.TAGS_PER_UE:08x} 0000ffff")
    case.cmd(f"latid {ID_LLR} -1 -1")
    case.finish()


def slot_reuse(case):
    """Descriptor slots written again as soon as DESC_CONS has passed them, while their jobs are still loading.

    The ring has two entries, so every new job overwrites the descriptor of the job before the last, which slow LLR
    reads keep in flight with code blocks not yet dispatched. The jobs alternate between two shapes, so a job
    that read its descriptor again would decode the wrong one.
    """
    case.watchdog = 1_000_000
    case.start()
    case.cmd(f"latid {ID_LLR} 1500 2000")
    ue = case.add_ue(2, ring=2)
    for job in range(6):
        if job % 2:
            case.post(ue, case.new_tb(2, 40, 376), qm=4, g=752, snr=12)
        else:
            case.post(ue, case.new_tb(1, 64, 1376, c=3), qm=2, g=3 * 1376 * 2, snr=12)
        case.doorbell(ue)
        case.sync(wait=False)
        case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} {ue.slot:08x} 0000ffff 20000")
    case.cmd(f"rd {ue_reg(ue.number, 0x1C):04x} 00000100 00000100")
    case.cmd(f"latid {ID_LLR} -1 -1")
    case.finish()


def deadline_rules(case):
    """DEADLINE_HORIZON as written, and deadlines compared with the UE's unfinished jobs only.

    A horizon far below its reset value rejects a deadline that the reset value lets through. Slow LLR reads keep
    the first job unfinished while the next ones are fetched, so a deadline before its own is rejected. Once it
    has completed, an earlier deadline is accepted again.
    """
    case.watchdog = 1_000_000
    case.start()
    horizon = 0x0010_0000
    case.write(block.REG_HORIZON, horizon)
    case.expect_reg(block.REG_HORIZON)
    case.cmd(f"latid {ID_LLR} 3000 3000")
    ue = case.add_ue(6)
    plan = (horizon // 2, horizon // 4, horizon // 2 + 0x1_0000, 2 * horizon, horizon - 0x1_0000)
    for deadline in plan:
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, deadline=deadline)
    case.doorbell(ue)
    case.sync()
    case.cmd(f"latid {ID_LLR} -1 -1")

    # Earlier than every deadline above, all of whose jobs have completed
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, deadline=horizon // 8)
    case.doorbell(ue)
    case.sync(events={("open", ue.number, len(plan)): []})
    case.finish()
    errors = [entry.error for entry in case.model.completions]
    if errors != [0, block.ERR_DEADLINE_RANGE, 0, block.ERR_DEADLINE_RANGE, 0, 0]:
        raise RuntimeError(f"error codes {errors} do not follow the plan")


def validation_edges(case):
    """Validation rules and boundaries beyond illegal_mix, the order of the rules, and the smallest and odd
    lifting sizes."""
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(4, ring=64, cpl=64)
    other = case.add_ue(5)
    expected = []

    # Rejected jobs take their LLRs from a region that no burst may touch
    fenced = ue.base + LLR_OFFSET + 0x80_0000
    case.cmd(f"fence {fenced:010x} {fenced + 0x10_0000:010x}")
    spare = [fenced]

    def job(tag, error, tb=None, owner=None, qm=2, **options):
        owner = owner or ue
        tb = tb or case.new_tb(2, 24, 224)
        if "e" not in options and "g" not in options:
            options["g"] = 448 * tb.c
        if error:
            owner.llr, spare[0] = spare[0], owner.llr
        case.post(owner, tb, qm=qm, sw_tag=tag, **options)
        if error:
            owner.llr, spare[0] = spare[0], owner.llr
        expected.append((tag, error))

    def pair():
        return case.new_tb(2, 24, 224, c=2)

    job(0x300, 0)

    # Words 14 and 15 are ignored while UCI present is clear
    slot = ue.slot
    job(0x317, 0)
    case.put(ue.base + DESC_OFFSET + block.DESC_BYTES * slot + 56, bytes([0xFE]) + bytes([0xFF]) * 7)

    # Rules of their own
    job(0x301, block.ERR_GRAPH, overrides={"zc": 416, "filler": 10 * 416 - 224})
    job(0x302, block.ERR_GRAPH, overrides={"kp": 40, "filler": 200})
    job(0x303, block.ERR_SIZE, tb=pair(), overrides={"c": 153, "c_first": 153})
    job(0x304, block.ERR_SIZE, tb=pair(), overrides={"tbcrc24": 0})
    job(0x305, block.ERR_RATE, overrides={"ncb": 12 * 24 - 8})
    job(0x306, 0, ncb=12 * 24)
    job(0x307, block.ERR_RATE, overrides={"layers": 0})
    job(0x308, block.ERR_RATE, overrides={"e_first": 0})
    job(0x309, block.ERR_RATE, tb=pair(), e=(448, 448), overrides={"c_first": 1, "e_rest": 447})

    # An E that no code block uses may be zero
    job(0x30A, 0, e=(0, 448))
    job(0x30B, 0, e=448, overrides={"e_rest": 0})

    # Order of the rules
    job(0x30C, block.ERR_GRAPH, overrides={"zc": 25, "c": 0})
    job(0x30D, block.ERR_SIZE, overrides={"c": 0, "qm": 3})
    job(0x30E, block.ERR_RATE, overrides={"qm": 3, "iter_cap": 0})
    job(0x30F, block.ERR_ITER, overrides={"iter_cap": 0, "sb_offset": HARQ_SPACE + 8})
    job(0x310, block.ERR_SB_RANGE, overrides={"sb_offset": HARQ_SPACE + 8, "status_addr": ue.res_base + 4})
    job(0x311, block.ERR_RESULT_RANGE, overrides={"status_addr": ue.res_base + 4, "deadline": (1 << 32) - 100})

    # Extents that end exactly at the window limits
    job(0x312, 0, sb_offset=SB_SIZE - load.stride(50 * 24, load.FORMAT_8))
    job(0x313, 0, out=ue.res_limit - 28)
    job(0x314, 0, owner=other, status=other.res_limit - 8)

    # One code block with CRC24A, and the smallest and odd lifting sizes
    job(0x315, 0, tb=case.new_tb(1, 384, 8448, tbcrc24=True), qm=8, g=9400 // 8 * 8, snr=14)
    job(0x316, 0, tb=case.new_tb(2, 160, 1600, tbcrc24=True), qm=4, g=2400, snr=14)
    for tag, (graph, zc) in enumerate(((1, 2), (2, 3), (2, 5), (1, 7), (2, 9), (1, 11), (2, 13), (1, 15)), 0x320):
        info = GRAPH_INFO[graph] * zc
        job(tag, 0, tb=case.new_tb(graph, zc, info // 8 * 8), g=2 * (info // 8 * 8), snr=14)
    job(0x330, 0)
    case.doorbell(ue)
    case.doorbell(other)
    case.finish()

    seen = {entry.sw_tag: entry.error for entry in case.model.completions}
    wrong = [(hex(tag), seen.get(tag), error) for tag, error in expected if seen.get(tag) != error]
    if wrong:
        raise RuntimeError(f"the model's error codes differ from the plan: {wrong}")
    failed = [hex(entry.sw_tag) for entry in case.model.completions if not entry.rejected and not entry.tb_pass]
    if failed:
        raise RuntimeError(f"accepted jobs {failed} do not pass, so they show nothing of the decoding")


def snapshot_in_flight(case):
    """The scale shift and the result window changed after two jobs were fetched and before their LLRs arrive.

    The two jobs keep their snapshot, so their soft buffers hold the old scaling and their results go to the old
    window, which the new one no longer holds. The job fetched after the change takes the new settings.
    """
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(7, scale=1)
    case.cmd(f"latid {ID_LLR} 1500 2500")
    for _ in range(2):
        case.post(ue, case.new_tb(1, 32, 680, c=2), qm=2, g=2 * 680 * 3 // 2, snr=6, scale=1)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} 00000002 0000ffff 20000")

    # New scale and a result window above the old one
    ue.cfg = 3 | 1 << 8
    case.write(ue_reg(ue.number, 0x04), ue.cfg)
    ue.res_base, ue.res_limit = ue.res_limit, ue.res_limit + RES_SIZE
    ue.res = ue.res_base
    for offset, value in ((0x48, ue.res_base), (0x4C, ue.res_base >> 32), (0x50, ue.res_limit),
                          (0x54, ue.res_limit >> 32)):
        case.write(ue_reg(ue.number, offset), value)
    case.sync()
    case.cmd(f"latid {ID_LLR} -1 -1")

    case.post(ue, case.new_tb(1, 32, 680, c=2), qm=2, g=2 * 680 * 3 // 2, snr=6, scale=3)
    case.doorbell(ue)
    case.finish()
    if not all(entry.tb_pass for entry in case.model.completions):
        raise RuntimeError("a job of the plan fails, so its settings show only in its soft buffer")


# Registers meeting events of the block in one cycle
MEET_LATENCY = 16
COUNTED_GAPS = (1, 2, 3, 5, 64)


def serve(case, ue):
    """Read a held UE's new completions, compared with the model's, and move CPL_READ up to them."""
    case.cmd(f"serve {ue.number}")
    case.model.write_reg(ue_reg(ue.number, 0x30), case.model.ues[ue.number].regs["cpl_idx"])


def quiet_memory(case):
    """Fixed latency and no stalls, so that an event keeps its distance from the anchor at every step of a sweep."""
    case.cmd("stall 0 0 0 0 0")
    case.cmd(f"lat {MEET_LATENCY} {MEET_LATENCY}")


def counter_clear_cycle(case):
    """Residency counters cleared and read a set number of cycles apart while they count in every cycle.

    The clear's own cycle counts, so each read returns exactly the cycles from the write to the read. Two code
    blocks of noise on each slice stay resident at the cap meanwhile. Before that, CYCLE_LO must follow the cycles
    between reads, CYCLE_HI must hold zero, and a register read in the cycle of its write returns the old value
    and one a cycle later the new one.
    """
    case.watchdog = 1_000_000
    case.start()
    case.cmd("ticks 4 0")
    for address in (block.REG_CYCLE_LO, block.REG_CYCLE_HI):
        case.write(address, 0xFFFF_FFFF)
    case.cmd("ticks 4 0")

    for gap, value in ((0, 0x2345_6789), (1, 0x3456_789A), (2, block.HORIZON_RESET)):
        old, _ = case.model.read_reg(block.REG_HORIZON)
        want = old if gap == 0 else value
        case.cmd(f"gap {block.REG_HORIZON:04x} {value:08x} {block.REG_HORIZON:04x} {gap} {want:08x} ffffffff")
        case.model.write_reg(block.REG_HORIZON, value)
    case.expect_reg(block.REG_HORIZON)

    ue = case.add_ue(0)
    blocks = 2 * case.engines
    tb = case.new_tb(1, 384, 8448, c=blocks)
    case.post(ue, tb, qm=8, g=blocks * 9400 // 8 * 8, llr_mode="noise", iter_cap=16)
    case.doorbell(ue)
    counters = [0x68 + 0x10 * index for index in range(case.engines)] + [0x70 + 0x10 * index for index in range(case.engines)]
    for address in counters:
        case.cmd(f"grow {address:04x} 1 100000")
    for gap in COUNTED_GAPS:
        for address in counters:
            case.cmd(f"count {address:04x} {gap}")
            case.model.write_reg(address, 0)
    case.finish()


def reject_clear_meet(case):
    """IRQ_STATUS.REJECT and the rejected-descriptor counter cleared at every offset around a rejection.

    Each step posts a descriptor with an iteration cap of zero and clears the register a set number of cycles
    after the block asks for the descriptor, with a read in the same cycle. A read of the event already counted
    must leave it cleared, and an event in or after the clear's cycle must be there afterwards. The sweep must
    show both outcomes at neighbouring offsets.
    """
    case.watchdog = 1_000_000
    case.start(irq_enable=0)
    quiet_memory(case)
    ue = case.add_ue(1)
    case.hold(ue, True)
    prod = ue_reg(ue.number, 0x14)
    for label, address, clear, mask, seen in (("reject_bit", block.REG_IRQ_STATUS, 0x8, 0x8, 0x8),
                                              ("reject_count", 0x0044, 0x0, 0xFFFF_FFFF, 0x1)):
        for delay in range(MEET_LATENCY + 2, MEET_LATENCY + 14):
            case.write(address, clear)
            case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, overrides={"iter_cap": 0})
            case.model.write_reg(prod, ue.slot)
            case.cmd(f"meet {label} desc {prod:04x} {ue.slot:08x} {delay} {address:04x} {address:04x} {clear:08x} {mask:08x} "
                     f"00000000 {seen:08x}")
            case.sync()
            case.cmd(f"meetafter {label} {address:04x} {mask:08x} {seen:08x} 00000000")
            serve(case, ue)
        case.cmd(f"meetcheck {label}")
        case.write(address, clear)
    case.finish()
    if any(not entry.rejected for entry in case.model.completions):
        raise RuntimeError("a descriptor of the sweep was accepted")


def prod_fetch_meet(case):
    """DESC_PROD written again at every offset around the fetch that its last write started.

    Each step rings the doorbell for one descriptor and then for a second, with a read of UE_STATUS in the cycle of
    the second write. The read shows whether the first fetch had taken its tag by then. Every descriptor must be
    read exactly once and decode as the model says.
    """
    case.watchdog = 1_000_000
    case.start(irq_enable=0)
    quiet_memory(case)
    ue = case.add_ue(2)
    case.hold(ue, True)
    prod = ue_reg(ue.number, 0x14)
    status = ue_reg(ue.number, 0x1C)
    case.cmd(f"beats {ID_DESC} {ue.base + DESC_OFFSET:x} {ue.base + DESC_OFFSET + block.DESC_BYTES * ue.ring:x}")
    steps = range(2, 10)
    for delay in steps:
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
        first = ue.slot
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
        case.model.write_reg(prod, first)
        case.model.write_reg(prod, ue.slot)
        case.cmd(f"meet prod self {prod:04x} {first:08x} {delay} {status:04x} {prod:04x} {ue.slot:08x} 000001ff 00000000 00000101")
        case.sync()
        serve(case, ue)
    case.cmd("meetcheck prod")
    case.cmd(f"beatcheck {2 * 2 * len(steps)}")
    case.finish()


def cpl_read_meet(case):
    """CPL_READ written at every offset around the completion that leaves a UE's ring without room.

    The completion ring has four entries. Two rejected descriptors complete unread, and then a job and another
    rejected descriptor are posted. The job takes the last room, so the descriptor after it waits. CPL_READ is written, with a read of CPL_IDX in the same cycle, a set
    number of cycles after the first one's completion entry goes out. Both must take effect, and the second job
    must then be fetched.
    """
    case.watchdog = 1_000_000
    case.start(irq_enable=0)
    quiet_memory(case)
    ue = case.add_ue(3, cpl=4)
    case.hold(ue, True)
    prod = ue_reg(ue.number, 0x14)
    regs = case.model.ues[ue.number].regs
    rejected = {"iter_cap": 0}
    for delay in range(MEET_LATENCY, MEET_LATENCY + 12):
        for _ in range(2):
            case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, overrides=rejected)
        case.doorbell(ue)
        case.sync()
        index = regs["cpl_idx"]
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
        case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752, overrides=rejected)
        case.model.write_reg(prod, ue.slot)
        case.sync(wait=False)
        if regs["cpl_idx"] != (index + 1) % ue.cpl:
            raise RuntimeError("the second job was not held back by the ring")
        read_addr = ue_reg(ue.number, 0x2C)
        case.cmd(f"meet cpl_read ring {prod:04x} {ue.slot:08x} {delay} {read_addr:04x} {ue_reg(ue.number, 0x30):04x} "
                 f"{index:08x} 0000ffff {index:08x} {(index + 1) % ue.cpl:08x}")
        case.model.write_reg(ue_reg(ue.number, 0x30), index)
        case.sync()
        case.expect_reg(ue_reg(ue.number, 0x30))
        serve(case, ue)
    case.cmd("meetcheck cpl_read")
    case.finish()


def weight_change(case):
    """Four backlogged UEs of weights 1, 2, 1 and 2 swap to 2, 1, 2 and 1 in mid-run, with jobs of each in flight.

    The weight is read at each decision, so the shares after the change must follow the new weights. Each UE is
    posted the jobs of both stretches at once, in proportion to its weight in each.
    """
    case.watchdog = 5_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    before = {2: 1, 7: 2, 11: 1, 13: 2}
    after = {number: 3 - weight for number, weight in before.items()}
    ues = [case.add_ue(number, ring=64, cpl=64, weight=weight) for number, weight in before.items()]
    mask = sum(1 << ue.number for ue in ues)
    first_jobs = 4
    for ue in ues:
        jobs = first_jobs * before[ue.number] + 10 * after[ue.number] + SHARE_MARGIN
        for _ in range(jobs):
            case.post(ue, case.new_tb(1, 384, 8448), qm=8, g=9400, snr=SHARE_SNR, iter_cap=8)
    case.cmd("tput_start")
    for ue in ues:
        case.doorbell(ue)
    case.cmd(f"wait {ues[0].number} {first_jobs}")

    # Swapped while every UE still has queued and fetched jobs
    for ue in ues:
        ue.cfg = ue.cfg & ~0xFF00 | after[ue.number] << 8
        case.write(ue_reg(ue.number, 0x04), ue.cfg)
        case.cmd(f"weight {ue.number} {after[ue.number]}")
    case.cmd("tput_start")
    case.sync()
    case.cmd(f"ues {mask:x}")
    case.cmd(f"shares {mask:x} {SHARE_TOLERANCE} {SHARE_LEAST}")
    case.finish()


def ring_size_min(case):
    """DESC_SIZE and CPL_SIZE refuse values below 2, and a UE with either size below 2 fetches nothing.

    UE 5 is enabled with a descriptor posted and CPL_SIZE still at its reset value of zero, then again after a
    write of 1. No burst may touch its space. With a size of four it must fetch and complete the job. Writes of 0
    and 1 to both sizes of an idle, disabled UE leave them as they were.
    """
    case.watchdog = 100_000
    case.start()
    number = 5
    ue = Ue(number, case.epoch, 8, 4)
    case.ues[number] = ue
    case.put(ue.base + CPL_OFFSET, bytes(32 * ue.cpl))
    ue.cfg = 1 << 8
    for offset, value in ((0x04, ue.cfg), (0x08, ue.base + DESC_OFFSET), (0x0C, (ue.base + DESC_OFFSET) >> 32),
                          (0x10, ue.ring), (0x20, ue.base + CPL_OFFSET), (0x24, (ue.base + CPL_OFFSET) >> 32),
                          (0x38, ue.sb_base), (0x3C, ue.sb_base >> 32), (0x40, ue.sb_limit), (0x44, ue.sb_limit >> 32),
                          (0x48, ue.res_base), (0x4C, ue.res_base >> 32), (0x50, ue.res_limit),
                          (0x54, ue.res_limit >> 32)):
        case.write(ue_reg(number, offset), value)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.write(ue_reg(number, 0x14), ue.slot)
    case.cmd(f"fence {ue.base:x} {ue.base + UE_SPACE:x}")

    # Enabled with CPL_SIZE at 0, then after a refused write of 1
    for size in (None, 1):
        if size is not None:
            case.write(ue_reg(number, 0x00), 0)
            case.cmd(f"wrx {ue_reg(number, 0x28):04x} {size:08x}")
            case.model.write_reg(ue_reg(number, 0x28), size)
        case.write(ue_reg(number, 0x00), 1)
        case.cmd("idle 3000")
        for offset in (0x14, 0x18, 0x1C, 0x28, 0x2C):
            case.expect_reg(ue_reg(number, offset))
        case.expect_reg(block.REG_STATUS)
        case.expect_reg(0x0040)

    # A size of four lets the job through
    case.write(ue_reg(number, 0x00), 0)
    case.write(ue_reg(number, 0x28), ue.cpl)
    case.cmd("fence 0 0")
    case.write(ue_reg(number, 0x00), 1)
    case.sync()
    case.expect_reg(ue_reg(number, 0x18))

    # Refused sizes on an idle, disabled UE
    case.write(ue_reg(number, 0x00), 0)
    for offset in (0x10, 0x28):
        for value in (1, 0, 0x0001_0000):
            case.cmd(f"wrx {ue_reg(number, offset):04x} {value:08x}")
            case.model.write_reg(ue_reg(number, offset), value)
            case.expect_reg(ue_reg(number, offset))

    # Set again, so that a refused write taken by the block fails only the reads above
    case.write(ue_reg(number, 0x10), ue.ring)
    case.write(ue_reg(number, 0x28), ue.cpl)
    case.write(ue_reg(number, 0x00), 1)
    case.post(ue, case.new_tb(2, 40, 376), qm=2, g=752)
    case.doorbell(ue)
    case.finish()



# Phases of the deadline scan swept by deadline_at_dispatch, all of them unless listed. Two runs over the large
# build's 128 phases dropped no commit, so it keeps the first 16, whose last step is the first not to dispatch.
# The outcome of a step depends on the steps before it, so the list must start at phase 0.
DROP_PHASES = {"large": range(16)}
DROP_LLR_LATENCY = 100
DROP_SPACING = 20


def deadline_at_dispatch(case):
    """A job whose deadline passes as its code block is dispatched, over every phase of the deadline scan.

    Slow LLR reads of one block from each of other UEs hold every staging buffer, so the block of UE 4 waits for the
    first to come free. A first step measures when it is then dispatched, from its first LLR read. In each later
    step the deadline passes half a scan period before that, and the doorbells move one cycle further along the
    scan, which checks one job tag a cycle. The expiry then falls before, at or after the dispatch, so some steps
    must read the block's LLRs and some must not, and every result must be one of the model's for a deadline
    that stops a block waiting or loading.
    """
    case.watchdog = 2_000_000
    case.start(irq_enable=0)
    quiet_memory(case)
    case.cmd(f"latid {ID_LLR} {DROP_LLR_LATENCY} {DROP_LLR_LATENCY}")
    period = 2 * case.ue_count
    blockers = [case.add_ue(8 + index) for index in range(block.BUILDS[case.build]["stage_buffers"])]
    ue = case.add_ue(4)
    for each in blockers + [ue]:
        case.hold(each, True)
    llr_range = f"{ue.base + LLR_OFFSET:x} {ue.base + SB_OFFSET:x}"

    def step(phase, after):
        for position, each in enumerate(blockers + [ue]):
            ours = each is ue
            case.post(each, case.new_tb(2, 40, 376), qm=2, g=752, deadline=1000 if ours else FAR_DEADLINE)
            address = each.base + DESC_OFFSET + block.DESC_BYTES * ((each.slot - 1) % each.ring)
            prod = ue_reg(each.number, 0x14)
            case.cmd(f"bellat {period} {(phase + DROP_SPACING * position) % period} {address + 20:x} "
                     f"{after if ours else FAR_DEADLINE} {prod:04x} {each.slot:08x}")
            case.model.write_reg(prod, each.slot)

    step(0, FAR_DEADLINE)
    case.cmd(f"pickfrom {ID_LLR} {llr_range}")
    case.sync()
    for each in blockers + [ue]:
        serve(case, each)

    for phase in DROP_PHASES.get(case.build, range(period)):
        case.cmd(f"beats {ID_LLR} {llr_range}")
        sequence = case.model.ues[ue.number].fetched
        step(phase, -(period // 2))
        case.sync(events={("deadline", ue.number, sequence, 0): "loading", ("open", ue.number, sequence): []})
        case.cmd(f"beatnote dispatch {phase}")
        for each in blockers + [ue]:
            serve(case, each)
    case.cmd("beatboth dispatch")
    case.finish()


# Stops, records and counters

STOP_PHASE_STEP = 8
STOP_AFTER = 160
STOP_W_STALL = 90
FLUSH_DEADLINE = 900


def sb_beats(descriptor, ue, index=0):
    """First and end address of a code block's soft buffer, and its beats for the process's stored length."""
    entry = ue.harq[descriptor.harq]
    first = ue.snapshot()["sb_base"] + descriptor.sb_offset + index * descriptor.stride
    return first, first + descriptor.stride, -(-load.extent(entry.length, entry.form) // LINE)


def harq_stop_resume(case):
    """Retransmissions stopped while their first block reads the soft buffer, each followed by new data on
    another process.

    The block issues its soft-buffer reads within a few cycles, and the stop follows the deadline at the scan of
    the job's tag, so the doorbells move along the scan in steps of a few cycles with the deadline fixed just
    before the reads. Slow write data keeps the block in its load whatever the step. Some step must read part of
    the soft buffer before the stop, and nothing of it may be read after the stop, by the stopped block or by the
    next job's first block.
    """
    case.watchdog = 3_000_000
    case.start()
    quiet_memory(case)
    ue = case.add_ue(1)
    period = block.TAGS_PER_UE * case.ue_count
    prod = ue_reg(ue.number, 0x14)
    shape = dict(qm=4, layers=2, e=2640, ncb=4224, snr=10)
    stopped = None
    for step, phase in enumerate(range(0, period, STOP_PHASE_STEP)):
        harq = step % block.HARQ_PROCESSES
        tb = case.new_tb(1, 64, 1320, c=3)
        if stopped is not None:
            case.cmd(f"beats {ID_SB_READ} {stopped[0]:x} {stopped[1]:x}")
        case.post(ue, tb, harq=harq, **shape)
        case.doorbell(ue)
        case.sync()
        if stopped is not None:
            case.cmd("beatcheck 0")

        sequence = case.model.ues[ue.number].fetched
        retx = case.post(ue, tb, rv=2, harq=harq, deadline=1000, **shape)
        first, end, beats = sb_beats(retx, case.model.ues[ue.number])
        address = ue.base + DESC_OFFSET + block.DESC_BYTES * ((ue.slot - 1) % ue.ring)
        case.cmd(f"stall 0 0 0 {STOP_W_STALL} 0")
        case.cmd(f"beats {ID_SB_READ} {first:x} {end:x}")
        case.cmd(f"bellat {period} {phase} {address + 20:x} {STOP_AFTER} {prod:04x} {ue.slot:08x}")
        case.model.write_reg(prod, ue.slot)
        events = {("deadline", ue.number, sequence, cb): "loading" for cb in range(3)}
        case.sync(events={**events, ("open", ue.number, sequence): []})
        case.cmd(f"beatpart stopped {step} {beats}")
        case.cmd("stall 0 0 0 0 0")
        stopped = (first, first + 3 * retx.stride)

    case.cmd(f"beats {ID_SB_READ} {stopped[0]:x} {stopped[1]:x}")
    case.post(ue, case.new_tb(1, 64, 1320, c=3), harq=(harq + 1) % block.HARQ_PROCESSES, **shape)
    case.doorbell(ue)
    case.sync()
    case.cmd("beatcheck 0")
    case.cmd("some stopped")
    case.finish()


def flush_fail_records(case):
    """The flush flag on records formed without a decode: an LLR read error and deadlines before the load.

    Each job is another Ncb under the NDI of a valid buffer, so every one of its records carries the flush flag.
    """
    case.watchdog = 600_000
    case.start()
    ue = case.add_ue(5)
    tb = case.new_tb(1, 64, 1376, c=3)
    g = 3 * 1376 * 2
    case.post(ue, tb, qm=2, g=g, harq=4, ndi=0, snr=8)
    case.doorbell(ue)
    case.sync()
    descriptor = case.post(ue, tb, qm=2, rv=2, g=g, ncb=4096, harq=4, ndi=0, snr=8)
    case.cmd(f"errr {llr_line(descriptor, 1)} 1")
    case.doorbell(ue)
    case.sync(events={("llr_read", ue.number, 1, 1): True})
    case.cmd("errclr")
    case.write(block.REG_IRQ_STATUS, 0x10)

    case.post(ue, tb, qm=2, g=g, harq=4, ndi=1, snr=8)
    case.doorbell(ue)
    case.sync()
    case.cmd("latid 0 5 20")
    case.cmd(f"latid {ID_LLR} 3000 3000")
    case.post(ue, tb, qm=2, rv=2, g=g, ncb=4096, harq=4, ndi=1, snr=8, deadline=FLUSH_DEADLINE, bound=True)
    case.doorbell(ue)
    events = {("deadline", ue.number, 3, cb): "loading" for cb in range(3)}
    case.sync(events={**events, ("open", ue.number, 3): []})
    case.cmd("latid 0 -1 -1")
    case.cmd(f"latid {ID_LLR} -1 -1")
    for sequence in (1, 3):
        if not all(record.flushed for record in case.model.records[(ue.number, sequence)]):
            raise RuntimeError(f"job {sequence} does not flush")
    case.finish()


FLUSH_SHAPE = dict(qm=2, g=3 * 1376 * 2, snr=8)
FLUSH_NCB = 4096
# Soft-buffer write latency, with stalled write data, that keeps the second load phases open while a failed
# block's record forms
FLUSH_SB_WRITE_LATENCY = 1500
# Deadline of a job and of the one it waits behind on the same process, and the result latency that holds the
# earlier job unfinished well past that deadline once its code blocks have decoded
WAIT_DEADLINE = 1500
WAIT_RESULT_LATENCY = 3000


def check_flags(case, ue, wanted):
    """Stop unless the model gives each job's records the combined and flush flags and the errors named."""
    for sequence, want in wanted.items():
        seen = [(record.combined, record.flushed, record.error) for record in case.model.records[(ue.number, sequence)]]
        if seen != want:
            raise RuntimeError(f"job {sequence}: records {seen}, expected {want}")


def first_llr_line(descriptor, index):
    """The first line of code block index's LLRs that no other block reads."""
    start = descriptor.llr_addr + sum(descriptor.e_of(i) for i in range(index))
    return error_line((start + LINE - 1) & ~(LINE - 1) if index else start)


def flush_llr_errors(case):
    """LLR read errors in flushed jobs, on code block 1 alone and on every code block, beside jobs that don't flush.

    The errors sit on the first line that only the block reads, and stalled write data keeps the other blocks in
    their second load phase, so a failed block's record forms before any block of its job has been loaded.
    """
    case.watchdog = 800_000
    case.start()
    ue = case.add_ue(5)
    tbs = {harq: case.new_tb(1, 64, 1376, c=3) for harq in (4, 5, 6, 7)}
    for harq, tb in tbs.items():
        case.post(ue, tb, harq=harq, ndi=0, **FLUSH_SHAPE)
    case.doorbell(ue)
    case.sync()

    # Another Ncb under the same NDI flushes, the same shape combines and a new NDI is new data
    quiet_memory(case)
    case.cmd(f"stall 0 0 0 {STOP_W_STALL} 0")
    case.cmd(f"latid {ID_SB_WRITE} {FLUSH_SB_WRITE_LATENCY} {FLUSH_SB_WRITE_LATENCY}")
    jobs = {
        4: case.post(ue, tbs[4], rv=2, ncb=FLUSH_NCB, harq=4, ndi=0, **FLUSH_SHAPE),
        5: case.post(ue, tbs[5], rv=2, ncb=FLUSH_NCB, harq=5, ndi=0, **FLUSH_SHAPE),
        6: case.post(ue, tbs[6], rv=2, harq=6, ndi=0, **FLUSH_SHAPE),
        7: case.post(ue, case.new_tb(1, 64, 1376, c=3), harq=7, ndi=1, **FLUSH_SHAPE),
    }
    failing = {4: (1,), 5: (0, 1, 2), 6: (1,), 7: (1,)}
    events = {}
    for position, (harq, descriptor) in enumerate(jobs.items()):
        for index in failing[harq]:
            response = RESP_DECERR if index == 2 else RESP_SLVERR
            case.cmd(f"errr {first_llr_line(descriptor, index)} 1 {response} {ID_LLR} 1")
            events[("llr_read", ue.number, 4 + position, index)] = True
    case.doorbell(ue)
    case.sync(events=events)
    case.cmd("errclr")
    case.cmd("stall 0 0 0 0 0")
    case.cmd(f"latid {ID_SB_WRITE} -1 -1")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)

    # The failed job left no valid buffer, so the same NDI with the first Ncb is new data without the flag
    case.post(ue, tbs[4], harq=4, ndi=0, **FLUSH_SHAPE)
    case.doorbell(ue)
    case.finish()

    llr, none = block.ERR_LLR_READ, block.ERR_NONE
    check_flags(case, ue, {
        4: [(False, True, none), (False, True, llr), (False, True, none)],
        5: [(False, True, llr)] * 3,
        6: [(True, False, none), (False, False, llr), (True, False, none)],
        7: [(False, False, none), (False, False, llr), (False, False, none)],
        8: [(False, False, none)] * 3,
    })


def flush_deadline_waiting(case):
    """Deadlines that pass while a job waits behind an earlier job of its UE and HARQ process.

    A job's deadline can't be earlier than that of the unfinished job before it, so both share one deadline. The
    earlier job decodes well before it, and slow result writes keep that job unfinished until long after it, so
    the later job's code blocks never start and every one gets a DEADLINE record. Its flush flag follows the
    stored buffer of the earlier job: set for another Ncb under the same NDI, clear for the same shape or a new NDI.
    """
    case.watchdog = 800_000
    case.start()
    quiet_memory(case)
    ue = case.add_ue(9)
    shape = dict(qm=2, g=2 * 1376 * 2, snr=10)
    plans = ((2, dict(rv=2, ncb=FLUSH_NCB, ndi=0)), (3, dict(rv=2, ndi=0)), (8, dict(ndi=1)))
    for harq, later in plans:
        tb = case.new_tb(1, 64, 1376, c=2)
        case.post(ue, tb, harq=harq, ndi=0, deadline=WAIT_DEADLINE, **shape)
        waiting = case.post(ue, tb if later["ndi"] == 0 else case.new_tb(1, 64, 1376, c=2), harq=harq,
                            deadline=WAIT_DEADLINE, **later, **shape)
        sequence = case.model.ues[ue.number].fetched + 1
        case.cmd(f"latid {ID_RESULT} {WAIT_RESULT_LATENCY} {WAIT_RESULT_LATENCY}")
        case.cmd(f"beats {ID_LLR} {waiting.llr_addr & ~(LINE - 1):x} {ue.llr:x}")
        case.doorbell(ue)
        case.sync(events={("deadline", ue.number, sequence, index): "waiting" for index in range(2)})
        case.cmd("beatcheck 0")
        case.cmd(f"latid {ID_RESULT} -1 -1")
    case.finish()

    none, late = block.ERR_NONE, block.ERR_DEADLINE
    check_flags(case, ue, {
        0: [(False, False, none)] * 2,
        1: [(False, True, late)] * 2,
        2: [(False, False, none)] * 2,
        3: [(False, False, late)] * 2,
        4: [(False, False, none)] * 2,
        5: [(False, False, late)] * 2,
    })


def flush_deadline_after_stop(case):
    """A job with another Ncb under the same NDI waits behind a retransmission that its deadline stops in the load.

    The stop leaves the process without a valid buffer, so the waiting job is new data, and its DEADLINE records
    carry no flush flag although the buffer before the stop would have flushed it. Slow result writes keep the
    stopped job unfinished while the waiting job's deadline passes.
    """
    case.watchdog = 800_000
    case.start()
    quiet_memory(case)
    ue = case.add_ue(12)
    shape = dict(qm=2, g=2 * 1376 * 2, snr=10)
    tb = case.new_tb(1, 64, 1376, c=2)
    case.post(ue, tb, harq=4, ndi=0, **shape)
    case.doorbell(ue)
    case.sync()

    case.cmd(f"latid {ID_LLR} {WAIT_RESULT_LATENCY} {WAIT_RESULT_LATENCY}")
    case.cmd(f"latid {ID_RESULT} {WAIT_RESULT_LATENCY} {WAIT_RESULT_LATENCY}")
    case.post(ue, tb, rv=2, harq=4, ndi=0, deadline=FLUSH_DEADLINE, **shape)
    waiting = case.post(ue, tb, rv=2, ncb=FLUSH_NCB, harq=4, ndi=0, deadline=FLUSH_DEADLINE, **shape)
    case.cmd(f"beats {ID_LLR} {waiting.llr_addr & ~(LINE - 1):x} {ue.llr:x}")
    case.doorbell(ue)
    events = {("deadline", ue.number, 1, index): "loading" for index in range(2)}
    events.update({("deadline", ue.number, 2, index): "waiting" for index in range(2)})
    events.update({("open", ue.number, 1): [], ("open", ue.number, 2): [1]})
    case.sync(events=events)
    case.cmd("beatcheck 0")
    case.cmd(f"latid {ID_LLR} -1 -1")
    case.cmd(f"latid {ID_RESULT} -1 -1")
    case.finish()

    none, late = block.ERR_NONE, block.ERR_DEADLINE
    check_flags(case, ue, {
        0: [(False, False, none)] * 2,
        1: [(False, False, late)] * 2,
        2: [(False, False, late)] * 2,
    })


def flush_format_change(case):
    """A flush by a changed soft-buffer format, with an LLR read error on code block 0, beside jobs that don't flush."""
    case.watchdog = 800_000
    case.start()
    ue = case.add_ue(6)
    tbs = {harq: case.new_tb(1, 64, 1376, c=3) for harq in (1, 2, 3)}
    for harq in (1, 3):
        case.post(ue, tbs[harq], harq=harq, ndi=0, **FLUSH_SHAPE)
    case.doorbell(ue)
    case.sync()
    case.set_format(ue, FOUR)
    case.post(ue, tbs[2], harq=2, ndi=0, **FLUSH_SHAPE)
    case.doorbell(ue)
    case.sync()

    # 8-bit buffer read as 4-bit flushes, a 4-bit one combines, and a new NDI is new data
    jobs = [case.post(ue, tbs[1], rv=2, harq=1, ndi=0, **FLUSH_SHAPE),
            case.post(ue, tbs[2], rv=2, harq=2, ndi=0, **FLUSH_SHAPE),
            case.post(ue, case.new_tb(1, 64, 1376, c=3), harq=3, ndi=1, **FLUSH_SHAPE)]
    events = {}
    for position, descriptor in enumerate(jobs):
        case.cmd(f"errr {first_llr_line(descriptor, 0)} 1 {RESP_SLVERR} {ID_LLR} 1")
        events[("llr_read", ue.number, 3 + position, 0)] = True
    case.doorbell(ue)
    case.sync(events=events)
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()

    llr, none = block.ERR_LLR_READ, block.ERR_NONE
    check_flags(case, ue, {
        3: [(False, True, llr), (False, True, none), (False, True, none)],
        4: [(False, False, llr), (True, False, none), (True, False, none)],
        5: [(False, False, llr), (False, False, none), (False, False, none)],
    })


def flush_window_move(case):
    """A flush by a moved soft-buffer window, with an LLR read error on code block 0, beside jobs that don't flush.

    The base moves by half a process's space. On one process the offset stays, so the buffer would start elsewhere
    and the job flushes at the new start. On another the offset makes up for the move and the job combines.
    """
    case.watchdog = 800_000
    case.start()
    ue = case.add_ue(11)
    home, home_limit = ue.sb_base, ue.sb_limit
    half = HARQ_SPACE // 2
    tbs = {harq: case.new_tb(1, 64, 1376, c=3) for harq in (1, 2, 3)}
    for harq in tbs:
        case.post(ue, tbs[harq], harq=harq, ndi=0, **FLUSH_SHAPE)
    case.doorbell(ue)
    case.sync()

    move_window(case, ue, home + half, home_limit + half)
    jobs = [case.post(ue, tbs[1], rv=2, harq=1, ndi=0, **FLUSH_SHAPE),
            case.post(ue, tbs[2], rv=2, harq=2, ndi=0, sb_offset=2 * HARQ_SPACE - half, **FLUSH_SHAPE),
            case.post(ue, case.new_tb(1, 64, 1376, c=3), harq=3, ndi=1, **FLUSH_SHAPE)]
    events = {}
    for position, descriptor in enumerate(jobs):
        case.cmd(f"errr {first_llr_line(descriptor, 0)} 1 {RESP_DECERR} {ID_LLR} 1")
        events[("llr_read", ue.number, 3 + position, 0)] = True
    case.doorbell(ue)
    case.sync(events=events)
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()

    llr, none = block.ERR_LLR_READ, block.ERR_NONE
    check_flags(case, ue, {
        3: [(False, True, llr), (False, True, none), (False, True, none)],
        4: [(False, False, llr), (True, False, none), (True, False, none)],
        5: [(False, False, llr), (False, False, none), (False, False, none)],
    })


RESIDENT_STEPS = 32
RESIDENT_PHASE_STEP = 8
# First deadline after the doorbell and its step, which cover the end of the write-back with the stop's lag
RESIDENT_AFTER = {"large": (180, 4), "small": (280, 1), "large_one": (180, 4)}


def record_stop_resident(case):
    """Combined retransmissions whose block is stopped around the end of its soft-buffer write-back.

    The block starts its first layer within a few cycles of its write-back, so the deadline moves a cycle or a
    few a step over the end of the write-back, and the doorbells move along the scan. A step may stop the block
    while it loads, before its first layer or while it decodes, so flags, iterations and weight of its record are
    left to a rule: a record with zero iterations carries no flag and weight 0xFFFF. Some step must give such a
    record after every soft-buffer beat of the block was written.
    """
    case.watchdog = 3_000_000
    case.start()
    quiet_memory(case)
    ue = case.add_ue(2)
    period = block.TAGS_PER_UE * case.ue_count
    prod = ue_reg(ue.number, 0x14)
    after, stride = RESIDENT_AFTER[case.build]
    for step in range(RESIDENT_STEPS):
        phase = step * RESIDENT_PHASE_STEP % period
        harq = step % block.HARQ_PROCESSES
        tb = case.new_tb(1, 48, 1000)
        case.post(ue, tb, qm=2, g=2000, harq=harq, snr=8)
        case.doorbell(ue)
        case.sync()

        sequence = case.model.ues[ue.number].fetched
        stored = case.model.ues[ue.number].harq[harq].length
        retx = case.post(ue, tb, qm=2, rv=2, g=2000, harq=harq, snr=8, deadline=1000)
        first, end, _ = sb_beats(retx, case.model.ues[ue.number])
        shape = load.CodeShape(1, 48, 1000, retx.ncb)
        written = -(-max(stored, load.fill_end(shape, load.k0(1, 2, retx.ncb, 48), retx.e_first)) // LINE)
        address = ue.base + DESC_OFFSET + block.DESC_BYTES * ((ue.slot - 1) % ue.ring)
        case.cmd(f"sbcount {first:x} {end:x}")
        case.cmd(f"bellat {period} {phase} {address + 20:x} {after + step * stride} {prod:04x} {ue.slot:08x}")
        case.model.write_reg(prod, ue.slot)
        case.sync(events={("deadline", ue.number, sequence, 0): 0, ("open", ue.number, sequence): []})
        case.cmd(f"zerorec resident {step} {retx.status_addr:x} 0 {written}")

        # What the rule checks, and the soft buffer of a load that may have stopped
        case.model.expected.unknown(first, end - first)
        data, mask = case.model.records[(ue.number, sequence)][0].pack()
        case.model.expected.put(retx.status_addr, data, bytes(4) + mask[4:])
        epoch, number, stale, bits, entry, entry_mask = case.completions[-1]
        entry_mask = entry_mask[:12] + bytes(4) + entry_mask[16:]
        case.completions[-1] = (epoch, number, stale, bits, entry, entry_mask)
        index = (case.model.ues[ue.number].regs["cpl_idx"] - 1) % ue.cpl
        case.model.expected.put(ue.base + CPL_OFFSET + 32 * index, entry, entry_mask)
    case.cmd("some resident")
    case.finish()


DEADLINE_STEPS = 14
DEADLINE_STEP = 20
DEADLINE_FIRST = 3360


def deadline_count(case):
    """One noise block at a time, whose deadline sweeps over the last cycles of its decode.

    Whether a block is stopped or ends at its cap depends on timing, so iterations, weight and error of each
    record are left open, and counter 0x0058 must equal the number of DEADLINE records.
    """
    case.watchdog = 1_000_000
    case.start()
    quiet_memory(case)
    ue = case.add_ue(6)
    records = ue.res
    ue.res += 8 * DEADLINE_STEPS + 64
    for step in range(DEADLINE_STEPS):
        descriptor = case.post(ue, case.new_tb(1, 32, 680), qm=2, g=66 * 32, llr_mode="noise", iter_cap=6,
                               harq=step, status=records + 8 * step,
                               deadline=DEADLINE_FIRST + DEADLINE_STEP * step)
        case.doorbell(ue)
        case.sync(events={("open", ue.number, step): []})
        case.model.expected.unknown(descriptor.out_addr, descriptor.payload_bits // 8)
        record = case.model.records[(ue.number, step)][0]
        data, mask = record.pack()
        case.model.expected.put(records + 8 * step, data, mask[:1] + bytes(4) + mask[5:])

        # Error code and iterations of the completion
        epoch, number, stale, bits, entry, entry_mask = case.completions[-1]
        entry_mask = bytearray(entry_mask)
        entry_mask[5] = 0
        entry_mask[12:16] = bytes(4)
        case.completions[-1] = (epoch, number, stale, bits, entry, bytes(entry_mask))
        case.model.expected.put(ue.base + CPL_OFFSET + 32 * step, entry, bytes(entry_mask))
    case.model.masked_counters.add("deadline_aborts")
    case.cmd(f"stopcount {records:x} {DEADLINE_STEPS} 0058")
    case.finish()


def sb_write_evict(case):
    """Every soft-buffer write of an 8-bit UE fails while its blocks are evicted and reloaded. The records must
    carry SB_WRITE with the results of a decode without eviction."""
    case.watchdog = 4_000_000
    case.start()
    hog = case.add_ue(0)
    late = [case.add_ue(1), case.add_ue(2)]
    zc, kp = (64, 1376) if case.build != "small" else (32, 680)
    count = case.contexts + 3
    case.cmd(f"errw {hog.sb_base:010x} {hog.sb_limit:010x} 0")
    case.post(hog, case.new_tb(1, zc, kp, c=count), qm=2, g=count * kp * 2, snr=1.0, iter_cap=16)
    case.doorbell(hog)
    for ue in late:
        evict_late(case, ue, idle=2000)
    case.sync(events={("sb_write", hog.number, 0, cb): True for cb in range(count)})
    case.cmd("errclr")
    case.cmd(f"atleast {0x5C:04x} 1")
    case.finish()


# Deadline steps before the first reload read, and the cycles the retransmission decodes alone
RELOAD_STOP_STEPS = 9
RELOAD_STOP_IDLE = 4000


def sb4_reload_stop(case):
    """A 4-bit retransmission on every context, evicted by other UEs, with its deadline swept over the reload.

    The first step runs to the end and measures the cycles from the retransmission's doorbell to the first
    soft-buffer read of a block that had loaded before the other UEs posted, which can only be a reload. Each
    later step sets the deadline a few cycles to over a scan period before that read, so an evicted block is
    stopped in the reload pool, or after its reload has begun within the scan's lag. Which records end with no
    iteration depends on timing, so only the rule for those is checked. Some step must give such a record for
    a block whose first load wrote all of its soft buffer before the other UEs posted. That block had been
    decoding for thousands of cycles, so only an eviction can leave it with no iteration.
    """
    case.watchdog = 3_000_000
    case.start()
    quiet_memory(case)
    hog = case.add_ue(0, form=FOUR)
    others = [case.add_ue(number, form=FOUR) for number in range(1, 4 if case.contexts > 2 else 2)]
    count = case.contexts + 4
    early = case.contexts
    e = 1376 * 5 // 4
    period = block.TAGS_PER_UE * case.ue_count
    prod = ue_reg(hog.number, 0x14)
    offsets = [4 + period * step // 8 for step in range(RELOAD_STOP_STEPS)]

    for step, offset in enumerate([None] + offsets):
        harq = step % block.HARQ_PROCESSES
        tb = case.new_tb(1, 64, 1376, c=count)
        case.post(hog, tb, qm=2, e=e, harq=harq, llr_mode="noise", iter_cap=1)
        case.doorbell(hog)
        case.sync()

        # Soft-buffer beats of the early blocks' first loads
        entry = case.model.ues[hog.number].harq[harq]
        sequence = case.model.ues[hog.number].fetched
        retx = case.post(hog, tb, qm=2, rv=2, e=e, harq=harq, llr_mode="noise", iter_cap=25, deadline=1000)
        shape = load.CodeShape(1, 64, 1376, retx.ncb)
        length = max(entry.length, load.fill_end(shape, load.k0(1, 2, retx.ncb, 64), e))
        stride = retx.stride_of(FOUR)
        first = hog.sb_base + retx.sb_offset
        end = first + early * stride
        written = early * -(-load.extent(length, FOUR) // LINE)

        case.write(0x5C, 0)
        case.cmd(f"sbcount {first:x} {end:x}")
        address = hog.base + DESC_OFFSET + block.DESC_BYTES * ((hog.slot - 1) % hog.ring)
        after = FAR_DEADLINE if offset is None else -offset
        case.cmd(f"bellat {period} 0 {address + 20:x} {after} {prod:04x} {hog.slot:08x}")
        case.model.write_reg(prod, hog.slot)
        case.cmd(f"idle {RELOAD_STOP_IDLE}")

        # Any later read of an early block is a reload
        case.cmd(f"beats {ID_SB_READ} {first:x} {end:x}")
        for ue in others:
            case.post(ue, case.new_tb(1, 64, 1376), qm=2, e=e, llr_mode="zero", iter_cap=2)
            case.doorbell(ue)
        if offset is None:
            case.cmd(f"pickfrom {ID_SB_READ} {first:x} {end:x}")
            case.sync(events={("open", hog.number, sequence): []})
            case.cmd(f"atleast {0x5C:04x} 1")
            continue

        events = {("deadline", hog.number, sequence, index): "waiting" for index in range(count)}
        case.sync(events={**events, ("open", hog.number, sequence): []})
        case.cmd(f"atleast {0x5C:04x} 1")
        case.cmd(f"beatnote reload {step}")

        # Flags, iterations and weight are left to the rule, and what a stopped load or decode may write is open
        case.model.expected.unknown(first, count * stride)
        case.model.expected.unknown(retx.out_addr, count * retx.payload_bits // 8)
        for record in case.model.records[(hog.number, sequence)]:
            data, mask = record.pack()
            record_address = retx.status_addr + block.RECORD_BYTES * record.index
            case.model.expected.put(record_address, data, bytes(4) + mask[4:])
            label = "evicted" if record.index < early else "late"
            case.cmd(f"zerorec {label} {step} {record_address:x} {data[0]:x} {written}")
        position = max(n for n, item in enumerate(case.completions) if item[1] == hog.number)
        epoch, number, stale, bits, data, mask = case.completions[position]
        mask = mask[:12] + bytes(4) + mask[16:]
        case.completions[position] = (epoch, number, stale, bits, data, mask)
        index = (case.model.ues[hog.number].regs["cpl_idx"] - 1) % hog.cpl
        case.model.expected.put(hog.base + CPL_OFFSET + 32 * index, data, mask)

    case.cmd("some evicted")
    case.finish()


def reset_one_cycle(case):
    """A reset of one cycle while jobs of three UEs decode, an access in the first cycle after it, and new jobs."""
    case.watchdog = 1_500_000
    case.start()
    numbers = (3, 7, 10)
    ues = [case.add_ue(number) for number in numbers]
    reset_jobs(case, ues, (0, 1), noisy=True)
    case.sync(wait=False)
    case.reset_in("resident", int(case.rng.integers(1, 4)), int(case.rng.integers(0, 3000)), cycles=1)
    case.write(block.REG_CTRL, 1)
    ues = [case.add_ue(number) for number in numbers]
    reset_jobs(case, ues, (0, 1))
    case.sync()
    case.finish()


# UCI on the PUSCH

# NL * Qm -> (Qm, layers)
UCI_SHAPES = {1: (1, 1), 2: (2, 1), 6: (6, 1), 8: (8, 1), 18: (6, 3), 24: (8, 3), 32: (8, 4)}
UCI_SNR = 12
UCI_BLOCK_E = 448
UCI_LOAD_TARGET = 85
UCI_LOAD_BEATS = 64
ID_UCI = 5


def uci_record(data_res, dmrs=(), hopping=False, small_ack=False, reserved=(0, 0), ack=(0, 0), csi1=(0, 0),
               csi2=(0, 0)):
    res = list(data_res) + [0] * (uci.SYMBOLS_MAX - len(data_res))
    return uci.UciRecord(len(data_res), hopping, small_ack, sum(1 << l for l in dmrs), res, list(reserved), list(ack),
                         list(csi1), list(csi2), 0)


def padded(record, res, symbol=0):
    """The record with the data REs of one symbol set so that the grid holds res UL-SCH REs."""
    found = copy.deepcopy(record)
    found.data_res[symbol] += res - uci.ulsch_res(found)
    if found.data_res[symbol] < 0:
        raise RuntimeError(f"symbol {symbol} can't take the UL-SCH REs that the record leaves")
    return found


def spread_record(res, ack=0, csi1=0, csi2=0, symbols=14, dmrs=(2, 11)):
    """Data REs spread evenly over the symbols, the first DMRS symbol taking what the UL-SCH count leaves."""
    each = (res + ack + csi1 + csi2) // symbols
    record = uci_record([each] * symbols, dmrs, reserved=(ack, 0), csi1=(csi1, 0), csi2=(csi2, 0))
    return padded(record, res, dmrs[0])


def block_res(q, c, e=UCI_BLOCK_E):
    return c * -(-e // q)


def uci_job(case, ue, record, q=2, c=1, tb=None, res=None, pad=0, **options):
    """A UCI job at Q = q, by default of c small code blocks with the record padded on symbol pad to fit them."""
    qm, layers = UCI_SHAPES[q]
    tb = tb or case.new_tb(2, 24, 224, c=c)
    if res is None and "e" not in options:
        res = max(block_res(q, tb.c), uci.ulsch_res(record))
    if res:
        record = padded(record, res, pad)
    options.setdefault("snr", UCI_SNR)
    return case.post(ue, tb, qm=qm, layers=layers, record=record, **options)


def labels_of(record, symbols=None):
    grid = uci.place(record)
    return {label for l, row in enumerate(grid) if symbols is None or l in symbols for label in row}


def expect(condition, text):
    if not condition:
        raise RuntimeError(text)


def uci_all_clean(case):
    """Every job accepted, passed and, where it has UCI, complete with a UCI byte written."""
    bad = [hex(entry.sw_tag) for entry in case.model.completions
           if entry.rejected or not entry.tb_pass or (entry.uci_present and not entry.uci_complete)]
    expect(not bad, f"jobs {bad} are not clean, so they show little of the demultiplexing")
    expect(any(entry.uci_present for entry in case.model.completions), "no job carries UCI")


def watch_grids(case, ue):
    """Count the LLR beats read from the UE's grids from here on."""
    low = ue.base + LLR_OFFSET
    case.cmd(f"beats {ID_LLR} {low:010x} {low + 0x80_0000:010x}")


def check_grids(case, ue):
    """Every first load reads each beat of its range once, and no other beat of the UE's grids is read."""
    accepted = {(entry.ue, entry.sw_tag) for entry in case.model.completions if not entry.rejected}
    count = 0
    for number, descriptor in case.uci_posted:
        if number == ue.number and (number, descriptor.sw_tag) in accepted:
            ranges = uci.block_ranges(descriptor.record, descriptor.layers * descriptor.qm, uci.e_list(descriptor),
                                      descriptor.llr_addr)
            count += sum(len(item.beats) for item in ranges)
    case.cmd(f"beatcheck {count}")


def uci_harq_ack(case):
    """HARQ-ACK of more than two bits, placed directly from l1 ahead of CSI, within a symbol and across two."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(2)
    watch_grids(case, ue)
    spread = uci_record([0, 24, 24, 24], dmrs=[0], reserved=(11, 0), csi1=(6, 0), csi2=(9, 0))
    across = uci_record([0, 20, 20, 20], dmrs=[0], reserved=(30, 0), csi2=(4, 0))
    for record, q in ((spread, 2), (across, 6), (spread, 24)):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        labels = labels_of(descriptor.record)
        expect(uci.ACK in labels and not labels & {uci.ACK_ON_ULSCH, uci.ACK_ON_CSI2}, f"labels {labels}")
    expect(sum(row.count(uci.ACK) > 0 for row in uci.place(descriptor.record)) >= 1, "no HARQ-ACK")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_small_ack(case):
    """HARQ-ACK of at most two bits in the reserved set, punctured over UL-SCH and over CSI part 2."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(3)
    watch_grids(case, ue)
    mixed = uci_record([0, 12, 12, 12], dmrs=[0], small_ack=True, reserved=(6, 0), ack=(4, 0), csi1=(5, 0),
                       csi2=(3, 0))
    every = uci_record([0, 24, 24, 24], dmrs=[0], small_ack=True, reserved=(16, 0), ack=(16, 0), csi1=(8, 0),
                       csi2=(20, 0))
    for record, q in ((mixed, 2), (every, 2), (mixed, 18)):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        grid = uci.place(descriptor.record)
        labels = labels_of(descriptor.record)
        expect(uci.ACK not in labels, f"labels {labels}")
        if record is mixed:
            expect({uci.ACK_ON_ULSCH, uci.ACK_ON_CSI2} <= labels, f"labels {labels}")
        else:
            expect(sum(row.count(uci.ACK_ON_CSI2) for row in grid) == 16, "HARQ-ACK does not take every reserved RE")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_csi1(case):
    """CSI part 1 alone, on a grid without DMRS (no l1) and on one with a DMRS symbol."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(4)
    watch_grids(case, ue)
    bare = uci_record([40, 40, 40], csi1=(50, 0))
    with_dmrs = uci_record([0, 30, 30], dmrs=[0], csi1=(45, 0))
    for record, q, pad in ((bare, 2, 2), (with_dmrs, 6, 0)):
        descriptor = uci_job(case, ue, record, q=q, c=2, pad=pad)
        expect(labels_of(descriptor.record) == {uci.ULSCH, uci.CSI1}, "not CSI part 1 alone")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_csi1_csi2(case):
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(5)
    watch_grids(case, ue)
    record = uci_record([0, 30, 30, 30], dmrs=[0], csi1=(20, 0), csi2=(35, 0))
    for q in (2, 24):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        expect(labels_of(descriptor.record) == {uci.ULSCH, uci.CSI1, uci.CSI2}, "not CSI parts 1 and 2")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_hopping(case):
    """HARQ-ACK, CSI part 1 and CSI part 2 in both hops, with an odd symbol count and either HARQ-ACK size."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(6)
    watch_grids(case, ue)
    large = uci_record([0, 20, 20, 10, 20, 20, 20], dmrs=[0, 3], hopping=True, reserved=(8, 6), csi1=(10, 14),
                       csi2=(12, 20))
    small = uci_record([0, 20, 20, 10, 20, 20, 20], dmrs=[0, 3], hopping=True, small_ack=True, reserved=(6, 4),
                       ack=(3, 4), csi1=(5, 5), csi2=(6, 6))
    for record, q in ((large, 2), (small, 6), (large, 32)):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        for symbols in ((0, 1, 2), (3, 4, 5, 6)):
            labels = labels_of(descriptor.record, symbols)
            expect(labels & set(uci.ACK_LABELS) and uci.CSI1 in labels and uci.CSI2 in labels,
                   f"hop of symbols {symbols} lacks a class: {labels}")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_symbol_end(case):
    """HARQ-ACK and CSI part 1 that each end exactly at the end of a symbol."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(7)
    watch_grids(case, ue)
    record = uci_record([0, 16, 16, 16], dmrs=[0], reserved=(16, 0), csi1=(16, 0), csi2=(5, 0))
    for q in (2, 18):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        grid = uci.place(descriptor.record)
        expect(set(grid[1]) == {uci.ACK} and set(grid[2]) == {uci.CSI1} and uci.CSI1 not in grid[3],
               "the classes do not end at the symbols' ends")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_one_re(case):
    """Classes whose last symbol holds one RE of them."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(8)
    watch_grids(case, ue)
    record = uci_record([0, 16, 16, 16], dmrs=[0], reserved=(17, 0), csi1=(16, 0), csi2=(1, 0))
    for q in (2, 6):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        grid = uci.place(descriptor.record)
        expect(grid[2].count(uci.ACK) == 1 and grid[3].count(uci.CSI1) == 1 and grid[3].count(uci.CSI2) == 1,
               "a class's last symbol holds more than one of its REs")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_dmrs_data(case):
    """DMRS symbols with data REs, which carry UL-SCH only, between symbols with UCI."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(9)
    watch_grids(case, ue)
    record = uci_record([0, 24, 24, 24, 18, 24, 24, 24], dmrs=[0, 4], reserved=(30, 0), csi1=(20, 0), csi2=(60, 0))
    for q in (2, 18):
        descriptor = uci_job(case, ue, record, q=q, c=2)
        grid = uci.place(descriptor.record)
        expect(set(grid[4]) == {uci.ULSCH} and labels_of(descriptor.record, (5,)) - {uci.ULSCH},
               "the DMRS symbol with data REs is not passed over by UCI")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_two_dmrs(case):
    """Two DMRS groups: l1 follows the first, and HARQ-ACK steps over the second."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(10)
    watch_grids(case, ue)
    record = uci_record([16, 16, 0, 16, 16, 16, 16, 16, 16, 6, 16, 16], dmrs=[2, 9], reserved=(100, 0), csi1=(20, 0),
                        csi2=(10, 0))
    for q in (2, 6):
        descriptor = uci_job(case, ue, record, q=q, c=2, pad=2)
        grid = uci.place(descriptor.record)
        expect(uci.ACK not in grid[1] + grid[2] + grid[9] and grid[3][0] == uci.ACK and uci.ACK in grid[10],
               "HARQ-ACK does not start after the first DMRS group and step over the second")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_double_dmrs(case):
    """Double-symbol DMRS, so l1 is the symbol after the pair."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(11)
    watch_grids(case, ue)
    record = uci_record([16, 16, 0, 8, 16, 16, 16, 16, 16, 16], dmrs=[2, 3], reserved=(20, 0), csi1=(10, 0),
                        csi2=(12, 0))
    small = uci_record([16, 16, 0, 8, 16, 16, 16, 16, 16, 16], dmrs=[2, 3], small_ack=True, reserved=(20, 0),
                       ack=(7, 0), csi1=(10, 0), csi2=(12, 0))
    for each, q in ((record, 2), (small, 24)):
        descriptor = uci_job(case, ue, each, q=q, c=2, pad=2)
        grid = uci.place(descriptor.record)
        first = min(l for l, row in enumerate(grid) if set(row) & set(uci.ACK_LABELS))
        expect(first == 4 and set(grid[3]) == {uci.ULSCH}, f"HARQ-ACK starts at symbol {first}")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_ptrs(case):
    """PT-RS shown only through the per-symbol RE counts, so the classes step differently in each symbol."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(12)
    watch_grids(case, ue)
    record = uci_record([48, 44, 0, 47, 44, 48, 43, 44, 48, 44, 45, 44], dmrs=[2], reserved=(60, 0), csi1=(70, 0),
                        csi2=(80, 0))
    for q in (2, 6):
        descriptor = uci_job(case, ue, record, q=q, c=3, pad=2)
        steps = {plan.counts[name] for hop in uci.place_counts(descriptor.record) for plan in hop
                 for name in ("R", "1", "2") if plan.counts[name][0]}
        expect(len({d for _, d in steps}) >= 3, f"steps {sorted(steps)} are too few to show the counts")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_q(case):
    """Every class at NL * Qm of 1, 2, 6, 18, 24 and 32, the grid at a random phase, three code blocks a job."""
    case.show_uci_counter()
    case.watchdog = 800_000
    case.start()
    ue = case.add_ue(13 % case.ue_count)
    watch_grids(case, ue)
    record = uci_record([0, 24, 24, 24, 24], dmrs=[0], small_ack=True, reserved=(10, 0), ack=(6, 0), csi1=(12, 0),
                        csi2=(4, 0))
    for q in (1, 2, 6, 18, 24, 32):
        descriptor = uci_job(case, ue, record, q=q, c=3)
        expect(labels_of(descriptor.record) == {uci.ULSCH, uci.ACK_ON_ULSCH, uci.ACK_ON_CSI2, uci.CSI1, uci.CSI2},
               "a class is missing")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_cb_boundary(case):
    """Code-block boundaries inside a mixed symbol, on a UCI RE and between UL-SCH REs, and trailing UCI.

    With hopping, hop 1's only symbol that is not DMRS is full of CSI part 1, so the grid ends in UCI after the
    last UL-SCH RE and the last code block's range takes it.
    """
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(14 % case.ue_count)
    watch_grids(case, ue)
    on_uci = uci_record([220, 40, 204, 16], dmrs=[0, 2], hopping=True, csi1=(20, 16))
    between = uci_record([220, 40, 204, 16], dmrs=[0, 2], hopping=True, csi1=(10, 16))
    for record, q, first, kind in ((on_uci, 2, 223, uci.CSI1), (on_uci, 6, 223, uci.CSI1),
                                   (between, 2, 222, uci.ULSCH)):
        rest = uci.ulsch_res(record) - first
        descriptor = uci_job(case, ue, record, q=q, tb=case.new_tb(2, 24, 224, c=2), e=(q * first, q * rest))
        es = uci.e_list(descriptor)
        entries = uci.walk(record, q, es)
        ranges = uci.block_ranges(record, q, es, descriptor.llr_addr)
        after = next(entry for entry in entries if entry.offset == ranges[0].end)
        last_ulsch = max(entry.offset for entry in entries if entry.block is not None)
        expect(after.symbol == 1 and after.label == kind, f"block 1 starts at {after}")
        expect(all(entry.label == uci.CSI1 for entry in entries if entry.offset > last_ulsch),
               "the grid does not end in UCI")
        expect(ranges[-1].end == q * record.grid_res() and ranges[-1].end > last_ulsch + q,
               "the last block's range does not take the trailing UCI")
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)


def uci_evict_reload(case):
    """A 4-bit first transmission with UCI evicted and reloaded from its LLRs, which writes no UCI again."""
    case.show_uci_counter()
    case.watchdog = 4_000_000
    case.start()
    hog = case.add_ue(0, form=FOUR)
    late = case.add_ue(1, form=FOUR)
    tb = case.new_tb(1, 64, 1376, c=case.contexts)
    res = case.contexts * 1376 * 5 // 8
    record = spread_record(res, ack=res // 30, csi1=res // 25, csi2=res // 30)
    case.post(hog, tb, qm=2, record=record, harq=0, ndi=0, snr=1.5, iter_cap=25)
    case.doorbell(hog)
    evict_late(case, late)
    case.sync()
    case.cmd(f"atleast {0x5C:04x} 1")
    case.finish()
    entry = case.model.completions[0]
    expect(entry.uci_present and entry.uci_complete, "the UCI job is not complete")


def grid_line(descriptor, beat):
    """Address range of a grid beat, beats counted from the one that holds the grid's first byte."""
    line = (descriptor.llr_addr & ~31) + 32 * beat
    return f"{line:010x} {line + 32:010x}"


def lone_beats(ranges, block):
    """Beats of a block's range that no other block's range overlaps."""
    others = set().union(*[set(item.beats) for item in ranges if item.block != block])
    return sorted(set(ranges[block].beats) - others)


def uci_read_errors(case):
    """LLR read errors on a UCI-only beat, on a beat with UL-SCH and UCI, and on trailing UCI."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(5)
    watch_grids(case, ue)
    # Hop 0 has a run of CSI part 1 in symbol 1, and hop 1 ends the grid with symbols full of UCI
    record = uci_record([200, 100, 100, 200, 40, 40], dmrs=[0, 3], hopping=True, csi1=(70, 40), csi2=(0, 40))
    plans = (("uci only", 1), ("mixed", 1), ("trailing", 2))
    for sequence, (kind, block_index) in enumerate(plans):
        descriptor = uci_job(case, ue, record, q=2, tb=case.new_tb(2, 24, 224, c=3), harq=sequence)
        es = uci.e_list(descriptor)
        ranges = uci.block_ranges(descriptor.record, 2, es, descriptor.llr_addr)
        last_ulsch = max(entry.offset for entry in uci.walk(descriptor.record, 2, es) if entry.block is not None)
        lone = lone_beats(ranges, block_index)
        item = ranges[block_index]
        if kind == "mixed":
            beats = [b for b in lone if b in item.ulsch_beats and b in item.uci_beats]
        else:
            beats = [b for b in lone if b in item.uci_only_beats]
        if kind == "trailing":
            beats = [b for b in beats if b > uci.beat_of(last_ulsch + 1, descriptor.llr_addr % 32)]
        expect(beats, f"no {kind} beat in block {block_index}")
        beat = beats[len(beats) // 2]
        case.cmd(f"errr {grid_line(descriptor, beat)} 1 {RESP_SLVERR} {ID_LLR} 1")
        case.doorbell(ue)
        case.sync(events={("llr_beats", ue.number, sequence, block_index): [beat]})
        case.cmd("errclr")
        case.expect_reg(block.REG_IRQ_STATUS)
        case.write(block.REG_IRQ_STATUS, 0x10)
    case.finish()
    check_grids(case, ue)
    outcomes = [(entry.error, entry.uci_complete) for entry in case.model.completions]
    expect(outcomes == [(0, False), (block.ERR_LLR_READ, False), (0, False)], f"outcomes {outcomes}")


def uci_write_error(case):
    """SLVERR on a UCI write: IRQ_STATUS bit 2, UCI complete clear and the job's error code unchanged."""
    case.show_uci_counter()
    case.start()
    ue = case.add_ue(9)
    watch_grids(case, ue)
    record = uci_record([0, 40, 40, 40], dmrs=[0], reserved=(20, 0), csi1=(30, 0), csi2=(40, 0))
    descriptor = uci_job(case, ue, record, q=6, c=2)
    middle = descriptor.record.out_addr + uci.output_bytes(descriptor.record, 6) // 2
    case.cmd(f"errw {error_line(middle)} 1 {RESP_SLVERR} {ID_UCI}")
    case.doorbell(ue)
    case.sync(events={("uci_write", ue.number, 0): True})
    case.cmd("errclr")
    case.expect_reg(block.REG_IRQ_STATUS)
    case.write(block.REG_IRQ_STATUS, 0x4)
    uci_job(case, ue, record, q=6, c=2)
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    outcomes = [(entry.error, entry.uci_complete) for entry in case.model.completions]
    expect(outcomes == [(0, False), (0, True)], f"outcomes {outcomes}")


def uci_deadline(case):
    """A deadline that passes while code block 0 loads, so blocks 1 and 2 never load and UCI is incomplete."""
    case.show_uci_counter()
    case.watchdog = 600_000
    case.start()
    ue = case.add_ue(6)
    case.cmd("latid 0 5 20")
    case.cmd("latid 1 3000 3000")
    tb = case.new_tb(1, 64, 1376, c=3)
    record = spread_record(3 * 1376, ack=100, csi1=150, csi2=120)
    case.post(ue, tb, qm=2, record=record, deadline=900, bound=True, harq=1)
    case.doorbell(ue)
    # A UE has one code block at most in its first load phase, and block 0's reads return after the deadline
    case.sync(events={("deadline", ue.number, 0, 0): "loading", ("deadline", ue.number, 0, 1): "waiting",
                      ("deadline", ue.number, 0, 2): "waiting"})
    case.cmd("latid 1 -1 -1")
    case.post(ue, tb, qm=2, record=record, harq=1, snr=10)
    case.doorbell(ue)
    case.finish()
    outcomes = [(entry.error, entry.uci_complete) for entry in case.model.completions]
    expect(outcomes == [(block.ERR_DEADLINE, False), (0, True)], f"outcomes {outcomes}")


def uci_validation(case):
    """The UCI validation rules at their boundaries, their order, and UCI record read errors."""
    case.show_uci_counter()
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(4, ring=64, cpl=64)
    watch_grids(case, ue)
    other = case.add_ue(5)
    other.res = other.res_base + 0x1000
    expected = []

    fenced = ue.base + LLR_OFFSET + 0x80_0000
    case.cmd(f"fence {fenced:010x} {fenced + 0x10_0000:010x}")
    spare = [fenced]
    accepted = [0]

    # Rejected jobs keep to process 15, so that the NDI toggles of the others follow their own entries
    def job(tag, error, record, owner=None, q=2, edit=None, **options):
        owner = owner or ue
        if error:
            options.setdefault("harq", block.HARQ_PROCESSES - 1)
        else:
            options.setdefault("harq", accepted[0] % (block.HARQ_PROCESSES - 1))
            accepted[0] += 1
        if error:
            owner.llr, spare[0] = spare[0], owner.llr
        descriptor = uci_job(case, owner, record, q=q, sw_tag=tag, record_edit=edit, **options)
        if error:
            owner.llr, spare[0] = spare[0], owner.llr
        expected.append((tag, error))
        return descriptor

    def edit(**fields):
        def change(found):
            for name, value in fields.items():
                if isinstance(value, dict):
                    for index, item in value.items():
                        getattr(found, name)[index] = item
                else:
                    setattr(found, name, value)
            return found
        return change

    base = uci_record([0, 12, 12, 12], dmrs=[0], reserved=(4, 0), csi1=(6, 0), csi2=(6, 0))
    job(0x400, 0, base)

    # Record read errors, and the order DESC_READ, UCI_READ, NO_ULSCH, GRAPH
    record_address = ue.record
    case.cmd(f"errr {record_address:010x} {record_address + 64:010x} 1 {RESP_SLVERR} {ID_DESC}")
    job(0x401, block.ERR_UCI_READ, base)
    record_address = ue.record
    case.cmd(f"errr {record_address + 32:010x} {record_address + 64:010x} 1 {RESP_DECERR} {ID_DESC} 1")
    job(0x402, block.ERR_UCI_READ, base, overrides={"c": 0, "c_first": 0})
    record_address = ue.record
    slot = ue.base + DESC_OFFSET + block.DESC_BYTES * ue.slot
    case.cmd(f"errr {slot:010x} {slot + 64:010x} 1 {RESP_SLVERR} {ID_DESC}")
    case.cmd(f"errr {record_address:010x} {record_address + 64:010x} 1 {RESP_SLVERR} {ID_DESC}")
    job(0x403, block.ERR_DESC_READ, base)
    job(0x404, block.ERR_NO_ULSCH, base, overrides={"c": 0, "c_first": 0})
    job(0x405, block.ERR_NO_ULSCH, base, overrides={"c": 0, "c_first": 0, "zc": 25})
    job(0x406, 0, base)

    # UCI_RANGE
    job(0x410, block.ERR_UCI_RANGE, base, edit=edit(symbols=0))
    job(0x411, block.ERR_UCI_RANGE, base, edit=edit(symbols=15))
    fourteen = uci_record([0] + [4] * 13, dmrs=[0, 7], reserved=(6, 0), csi1=(9, 0), csi2=(8, 0))
    job(0x412, 0, fourteen)
    job(0x413, block.ERR_UCI_RANGE, base, edit=edit(data_res={2: 3277}))
    widest = uci_record([3276, 12, 12], dmrs=[0], csi1=(6, 0), csi2=(6, 0))
    job(0x414, 0, widest, q=1, res=False)
    job(0x415, 0, base, edit=edit(data_res={4: 4095}))
    job(0x416, block.ERR_UCI_RANGE, base, edit=edit(symbols=1, hopping=True, data_res={0: 40}))
    pair = uci_record([200, 30], hopping=True, csi1=(5, 6))
    job(0x417, 0, pair, res=224)
    job(0x418, block.ERR_UCI_RANGE, base, edit=edit(reserved={1: 1}))
    job(0x419, block.ERR_UCI_RANGE, base, edit=edit(csi2={1: 1}))
    job(0x41A, block.ERR_UCI_RANGE, base, edit=edit(ack={0: 1}))
    job(0x41B, block.ERR_UCI_RANGE, base, edit=edit(ack={1: 1}))

    # UCI_FIT, with l1 at symbol 2, so U = 30 and U1 = 20
    shape = [10, 0, 10, 10]
    job(0x420, 0, uci_record(shape, dmrs=[1], reserved=(20, 0)), pad=1)
    job(0x421, block.ERR_UCI_FIT, uci_record(shape, dmrs=[1], reserved=(20, 0)), pad=1, edit=edit(reserved={0: 21}))
    job(0x422, 0, uci_record(shape, dmrs=[1], reserved=(5, 0), csi1=(25, 0)), pad=1)
    job(0x423, block.ERR_UCI_FIT, uci_record(shape, dmrs=[1], reserved=(5, 0), csi1=(25, 0)), pad=1,
        edit=edit(csi1={0: 26}))
    job(0x424, 0, uci_record(shape, dmrs=[1], reserved=(5, 0), csi1=(10, 0), csi2=(15, 0)), pad=1)
    job(0x425, block.ERR_UCI_FIT, uci_record(shape, dmrs=[1], reserved=(5, 0), csi1=(10, 0), csi2=(15, 0)), pad=1,
        edit=edit(csi2={0: 16}))
    reserved_free = uci_record(shape, dmrs=[1], small_ack=True, reserved=(5, 0), ack=(5, 0), csi1=(10, 0), csi2=(20, 0))
    job(0x426, 0, reserved_free, pad=1)
    job(0x427, block.ERR_UCI_FIT, reserved_free, pad=1, edit=edit(csi2={0: 21}))
    job(0x428, block.ERR_UCI_FIT, reserved_free, pad=1, edit=edit(ack={0: 6}))
    # No DMRS symbol, so no l1 and R must be zero
    job(0x429, block.ERR_UCI_FIT, uci_record([300, 10], csi1=(4, 0)), edit=edit(reserved={0: 1}))
    # Hop 1 over its own REs while the sums over both hops fit
    hops = uci_record([100, 20, 100, 20], dmrs=[0, 2], hopping=True, csi1=(2, 20))
    job(0x42A, 0, hops)
    job(0x42B, block.ERR_UCI_FIT, hops, edit=edit(csi1={1: 21}))

    # UCI_ULSCH: reserved REs count as UL-SCH with bit 5 set, HARQ-ACK REs don't with it clear
    small = uci_record([0, 12, 12, 12], dmrs=[0], small_ack=True, reserved=(6, 0), ack=(3, 0), csi1=(5, 0),
                       csi2=(4, 0))
    res = block_res(2, 1)
    job(0x430, block.ERR_UCI_ULSCH, base, overrides={"e_first": 2 * res + 2, "e_rest": 2 * res + 2})
    job(0x431, block.ERR_UCI_ULSCH, base, overrides={"e_first": 2 * res - 2, "e_rest": 2 * res - 2})
    job(0x432, 0, small)
    job(0x433, block.ERR_UCI_ULSCH, small, overrides={"e_first": 2 * (res - 6), "e_rest": 2 * (res - 6)})

    # UCI_OUT_RANGE, with an area of exactly one beat
    beat = uci_record([0, 12, 12, 12], dmrs=[0], reserved=(4, 0), csi1=(6, 0), csi2=(6, 0))
    expect(uci.output_bytes(beat, 2) == 32, "the area is not one beat")
    job(0x440, block.ERR_UCI_OUT_RANGE, beat, edit=edit(out_addr=ue.res_base + 0x8000 + 16))
    job(0x441, block.ERR_UCI_OUT_RANGE, beat, edit=edit(out_addr=ue.res_base + 0x8000 + 1))
    job(0x442, 0, beat, owner=other, uci_out=other.res_limit - 32)
    job(0x443, block.ERR_UCI_OUT_RANGE, beat, uci_out=ue.res_limit)
    job(0x444, 0, beat, owner=other, uci_out=other.res_base)
    job(0x445, block.ERR_UCI_OUT_RANGE, beat, uci_out=ue.res_base - 32)

    # Order of the rules after DEADLINE_RANGE
    job(0x450, block.ERR_DEADLINE_RANGE, base, edit=edit(symbols=0), overrides={"deadline": (1 << 32) - 100})
    job(0x451, block.ERR_RESULT_RANGE, base, edit=edit(symbols=0), overrides={"status_addr": ue.res_base + 4})
    job(0x452, block.ERR_UCI_RANGE, base, edit=edit(symbols=1, hopping=True, csi1={0: 40}))
    job(0x453, block.ERR_UCI_FIT, base, edit=edit(csi1={0: 40}), overrides={"e_first": 2, "e_rest": 2})
    job(0x454, block.ERR_UCI_ULSCH, base, edit=edit(out_addr=ue.res_base + 8),
        overrides={"e_first": 2 * res + 2, "e_rest": 2 * res + 2})
    job(0x455, 0, base)
    case.doorbell(ue)
    case.doorbell(other)
    case.sync(events={("uci_read", ue.number, 1): True, ("uci_read", ue.number, 2): True,
                      ("desc_read", ue.number, 3): True})
    case.cmd("errclr")
    case.finish()
    check_grids(case, ue)

    seen = {entry.sw_tag: entry.error for entry in case.model.completions}
    wrong = [(hex(tag), seen.get(tag), error) for tag, error in expected if seen.get(tag) != error]
    expect(not wrong, f"the model's error codes differ from the plan: {wrong}")
    failed = [hex(entry.sw_tag) for entry in case.model.completions
              if not entry.rejected and not (entry.tb_pass and entry.uci_complete)]
    expect(not failed, f"accepted jobs {failed} are not clean")
    flagged = [hex(entry.sw_tag) for entry in case.model.completions if entry.rejected and entry.uci_present]
    expect(not flagged, f"rejected jobs {flagged} show UCI present")


def uci_scale_change(case):
    """A new scale shift written while UCI jobs wait for their LLRs: their UCI bytes keep the old one."""
    case.show_uci_counter()
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(7, scale=1)
    watch_grids(case, ue)
    case.cmd(f"latid {ID_LLR} 1500 2500")
    record = uci_record([0, 20, 20, 20], dmrs=[0], reserved=(8, 0), csi1=(12, 0), csi2=(16, 0))
    for _ in range(2):
        uci_job(case, ue, record, q=6, c=2, scale=1, amplitude=20)
    case.doorbell(ue)
    case.sync(wait=False)
    case.cmd(f"poll {ue_reg(ue.number, 0x18):04x} 00000002 0000ffff 20000")
    ue.cfg = 3 | 1 << 8
    case.write(ue_reg(ue.number, 0x04), ue.cfg)
    case.sync()
    case.cmd(f"latid {ID_LLR} -1 -1")
    uci_job(case, ue, record, q=6, c=2, scale=3, amplitude=20)
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)
    uci_all_clean(case)
    # Under the new shift no byte could pass 16
    for _, descriptor in case.uci_posted[:2]:
        area = np.frombuffer(case.model.expected.data.read(descriptor.record.out_addr,
                                                           uci.output_bytes(descriptor.record, 6)), dtype=np.int8)
        expect(np.abs(area.astype(int)).max() > 16, "the UCI bytes do not show the old shift")


def uci_reset(case):
    """Reset while UCI jobs of two UEs load their grids, then fresh UCI jobs."""
    requester, bursts, delays = RESET_PHASES["load1"]
    case.show_uci_counter()
    case.watchdog = 1_500_000
    case.start()
    record = uci_record([0, 40, 40, 40, 40], dmrs=[0], small_ack=True, reserved=(20, 0), ack=(6, 0), csi1=(25, 0),
                        csi2=(30, 0))

    def jobs(ues, processes):
        for ue in ues:
            for harq in processes:
                uci_job(case, ue, record, q=6, tb=case.new_tb(1, 32, 680, c=2), res=2 * 680 * 2 // 6, harq=harq, snr=8)
            case.doorbell(ue)

    ues = [case.add_ue(number) for number in RESET_UES]
    for processes in ((0, 1), (2, 3)):
        case.cmd(f"latid {requester} 150 400")
        jobs(ues, processes)
        case.sync(wait=False)
        case.reset_in("load1", int(case.rng.integers(*bursts)), int(case.rng.integers(0, delays)))
        case.cmd(f"latid {requester} -1 -1")
        case.write(block.REG_CTRL, 1)
        ues = [case.add_ue(number) for number in RESET_UES]
        jobs(ues, processes)
        case.sync()
    case.finish()
    uci_all_clean(case)


# Short resets. The traffic of every epoch uses the same soft-buffer windows, below 4 GB, so that a job after a
# reset can repeat the shape of a job before it, soft-buffer start included, and differ from it only in that the
# HARQ pointer table was cleared in between. A UE set up in a hurry keeps its rings and results below 4 GB as well,
# so that none of its high address registers needs a write.
SHARED_SB = 0x8000_0000
LOW_BASE = 0x4000_0000
LOW_EPOCH = 0x400_0000
# Anchors of the resets of reset_short: channel and ID of a handshake on the memory port, and the range the count
# of handshakes is drawn from, which every round's traffic reaches well before its end
SHORT_ANCHORS = (
    ("b", ID_SB_WRITE, (1, 30)),
    ("b", ID_RESULT, (1, 20)),
    ("r", ID_DESC, (1, 4)),
    ("r", ID_LLR, (1, 30)),
    ("r", ID_SB_READ, (1, 10)),
    ("aw", ID_UCI, (1, 1)),
    ("b", ID_UCI, (1, 1)),
    ("ar", ID_LLR, (1, 30)),
)
SHORT_LENGTHS = (1, 2, 3)
SHORT_DELAY = 5
SHORT_SHAPE = dict(qm=2, g=2 * 680 * 2)
SHORT_FIRST_SNR = 3
SHORT_RETX_SNR = 8
# Rounds of reset_harq_table: reset length and the cycles from the last soft-buffer write response to the reset
TABLE_ROUNDS = ((1, 0), (2, 0), (3, 0), (1, 1), (2, 1), (3, 1), (1, 2), (2, 2), (3, 2), (1, 3), (2, 3), (1, 4), (1, 5),
                (1, 6))
TABLE_SB_LATENCY = 250
TABLE_SHAPE = dict(qm=2, g=752)
# A read of CYCLE_LO this soon after the reset must still show it
FRESH_CYCLES = 512


def shared_sb(number):
    return SHARED_SB + SB_SIZE * number


def shared_ue(case, number, prefilled):
    """A UE set up as usual, with the soft-buffer window it has in every epoch."""
    ue = case.add_ue(number, sb_base=shared_sb(number))
    ue.used_harq = prefilled[number]
    return ue


def hurried_ue(case, number, prefilled):
    """A UE set up with the fewest register writes, each as quick as the port allows: ring and window bases
    below 4 GB leave the high halves at their reset value of zero, and UE_CFG stays zero."""
    ue = Ue(number, case.epoch, 16, 16)
    ue.base = LOW_BASE + LOW_EPOCH * case.epoch
    ue.llr = ue.base + LLR_OFFSET
    ue.res = ue.res_base = ue.base + RES_OFFSET
    ue.res_limit = ue.res_base + RES_SIZE
    ue.record = ue.base + RECORD_OFFSET
    ue.sb_base = shared_sb(number)
    ue.sb_limit = ue.sb_base + SB_SIZE
    ue.used_harq = prefilled[number]
    case.ues[number] = ue
    for offset, value in ((0x08, ue.base + DESC_OFFSET), (0x10, ue.ring), (0x20, ue.base + CPL_OFFSET), (0x28, ue.cpl),
                          (0x38, ue.sb_base), (0x40, ue.sb_limit), (0x48, ue.res_base), (0x50, ue.res_limit),
                          (0x00, 1)):
        quick(case, ue_reg(number, offset), value)
    quick(case, block.REG_CTRL, 1)
    case.put(ue.base + CPL_OFFSET, bytes(32 * ue.cpl))
    return ue


def quick(case, address, value):
    case.cmd(f"quick {address:04x} {value:08x}")
    case.model.write_reg(address, value)


def edge_stimulus(case, numbers):
    """A register write that must not be taken in the last cycle of the reset, to a register whose reset value is
    read afterwards, and a read of BUILD. The memory port carries no response then, because the memory subsystem
    is reset with the block."""
    targets = [(block.REG_HORIZON, 0x0000_1234)]
    for number in numbers:
        targets += [(ue_reg(number, 0x00), 1), (ue_reg(number, 0x10), 8), (ue_reg(number, 0x38), 0xFFFF_FFE0)]
    address, value = targets[int(case.rng.integers(len(targets)))]
    return address, value, block.REG_BUILD, -1, -1


def short_reset(case, anchor, count, delay, cycles, edge, limit=300_000):
    """Reset after a handshake on the memory port, with the edge stimulus in its last cycle, then the first access
    of the register port in the first cycle after it."""
    case.cmd("edge {:04x} {:08x} {:04x} {} {}".format(*edge))
    case.reset(cycles, f"resetafter {anchor[0]} {anchor[1]} {count} {delay} {cycles} {limit}")
    case.cmd(f"first {block.REG_ID:04x} {block.ID_VALUE:08x} ffffffff {block.REG_IRQ_ENABLE:04x} 00000001")
    case.model.write_reg(block.REG_IRQ_ENABLE, 1)


def fresh_counter(case):
    """CYCLE_LO counts from zero again, and CYCLE_HI reads zero."""
    case.cmd(f"rd {block.REG_CYCLE_LO:04x} 00000000 {~(FRESH_CYCLES - 1) & 0xFFFFFFFF:08x}")
    case.cmd(f"rd {block.REG_CYCLE_HI:04x} 00000000 ffffffff")


def fences(case):
    """No burst may reach what an earlier epoch used, apart from the shared soft-buffer windows."""
    case.cmd(f"fence {SPACE_BASE:010x} {SPACE_BASE + EPOCH_SPACE * case.epoch:010x}")
    case.cmd(f"fence {LOW_BASE:010x} {LOW_BASE + LOW_EPOCH * case.epoch:010x}")


def records_of(case, number, descriptor):
    for entry in case.model.completions:
        if entry.ue == number and entry.sw_tag == descriptor.sw_tag:
            return case.model.records[(number, entry.sequence)]
    raise RuntimeError(f"UE {number}: no completion of tag {descriptor.sw_tag:#x}")


def expect_new_data(case, number, descriptor, text):
    expect(all(not record.combined and not record.flushed for record in records_of(case, number, descriptor)),
           f"UE {number} tag {descriptor.sw_tag:#x}: {text} is not new data")


def expect_combined(case, number, descriptor, text):
    expect(all(record.combined for record in records_of(case, number, descriptor)),
           f"UE {number} tag {descriptor.sw_tag:#x}: {text} does not combine")


def reset_short(case):
    short_resets(case, 3)


def reset_edge(case):
    short_resets(case, 1)


def short_resets(case, repeats):
    """Resets of one, two and three cycles, each length repeats times, at points of busy traffic, each a few
    cycles after a handshake of one requester. After each reset come retransmissions that repeat the shape and
    NDI of the last job on a process before it, which run to their completion before the next traffic starts."""
    case.show_uci_counter()
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 100")
    numbers = (1, 6, case.ue_count - 1)
    prefilled = {number: set() for number in numbers}
    record = uci_record([0, 40, 40, 40, 40], dmrs=[0], small_ack=True, reserved=(20, 0), ack=(6, 0), csi1=(25, 0),
                        csi2=(30, 0))
    lengths = [int(cycles) for cycles in case.rng.permutation(SHORT_LENGTHS * repeats)]
    others = [SHORT_ANCHORS[int(index)] for index in 1 + case.rng.permutation(len(SHORT_ANCHORS) - 1)]
    anchors = ([SHORT_ANCHORS[0]] + others) * repeats
    anchors = anchors[:len(lengths)]
    anchors = [anchors[int(index)] for index in case.rng.permutation(len(anchors))]
    history = {}
    for round_number in range(len(lengths) + 1):
        ues = [shared_ue(case, number, prefilled) for number in numbers]

        # The last transmission on each process of the epoch before, and one more that combines with it
        if history:
            repeated, follows = [], []
            for ue in ues:
                for tb, harq, ndi in history[ue.number]:
                    repeated.append((ue.number, case.post(ue, tb, rv=2, harq=harq, ndi=ndi, snr=SHORT_RETX_SNR,
                                                          **SHORT_SHAPE)))
                tb, harq, ndi = history[ue.number][0]
                follows.append((ue.number, case.post(ue, tb, rv=3, harq=harq, ndi=ndi, snr=SHORT_RETX_SNR,
                                                     **SHORT_SHAPE)))
                case.doorbell(ue)
            case.sync()
            case.check_epoch()
            for number, descriptor in repeated:
                expect_new_data(case, number, descriptor, "the first retransmission after the reset")
            for number, descriptor in follows:
                expect_combined(case, number, descriptor, "the retransmission after it")
        if round_number == len(lengths):
            break

        # Busy traffic: a UCI job, a first transmission with its combining retransmission, and one more first
        # transmission on a process of its own
        harq = 4 * round_number % block.HARQ_PROCESSES
        follows, history = [], {}
        for index, ue in enumerate(ues):
            if index == round_number % len(ues):
                uci_job(case, ue, record, q=6, tb=case.new_tb(1, 32, 680, c=2), res=2 * 680 * 2 // 6, harq=harq + 2,
                        snr=8)
            tb = case.new_tb(1, 32, 680, c=2)
            first = case.post(ue, tb, rv=0, harq=harq, snr=SHORT_FIRST_SNR, **SHORT_SHAPE)
            follows.append((ue.number, case.post(ue, tb, rv=2, harq=harq, ndi=first.ndi, snr=SHORT_RETX_SNR,
                                                 **SHORT_SHAPE)))
            other_tb = case.new_tb(1, 32, 680, c=2)
            other = case.post(ue, other_tb, rv=0, harq=harq + 1, snr=SHORT_RETX_SNR, **SHORT_SHAPE)
            history[ue.number] = [(tb, harq, first.ndi), (other_tb, harq + 1, other.ndi)]
        # Every doorbell after every descriptor, so that the anchor's count starts with the traffic
        for ue in ues:
            case.doorbell(ue)
        case.sync(wait=False)
        for number, descriptor in follows:
            expect_combined(case, number, descriptor, "a retransmission before the reset")

        channel, requester, counts = anchors[round_number]
        count = int(case.rng.integers(counts[0], counts[1] + 1))
        short_reset(case, (channel, requester), count, int(case.rng.integers(0, SHORT_DELAY)), lengths[round_number],
                    edge_stimulus(case, numbers))
        fresh_counter(case)
        fences(case)
        for address in (block.REG_CTRL, block.REG_STATUS, block.REG_HORIZON, block.REG_IRQ_STATUS, block.REG_CPL_ERR,
                        block.REG_CPL_PENDING_0, block.REG_CPL_PENDING_1):
            case.expect_reg(address)
        for address in case.model.counter_map:
            case.cmd(f"rd {address:04x} 00000000 ffffffff")
        for number in numbers:
            for offset in block.UE_FIELDS:
                case.expect_reg(ue_reg(number, offset))
        case.write(block.REG_CTRL, 1)
    case.finish()


def reset_harq_table(case):
    """A reset of one to three cycles just after the last soft-buffer write response of a retransmission, whose
    process then gets the same transport block, NDI and shape again, first in a job whose UE is set up right
    after the reset and then in one that follows. Both must be new data."""
    case.watchdog = 2_000_000
    case.start()
    case.cmd("lat 0 40")
    numbers = (case.ue_count - 1, 0)
    prefilled = {number: set() for number in numbers}
    processes = (block.HARQ_PROCESSES - 1, 0, 9, block.HARQ_PROCESSES - 1, 6)
    ue = shared_ue(case, numbers[0], prefilled)
    before = []
    for round_number, (cycles, delay) in enumerate(TABLE_ROUNDS):
        number = numbers[round_number % 2]
        harq = processes[round_number % len(processes)]
        other = harq ^ 1

        # Valid entries on both processes, then a retransmission that combines
        tb = case.new_tb(2, 40, 376)
        first = case.post(ue, tb, rv=0, harq=harq, snr=1, **TABLE_SHAPE)
        other_tb = case.new_tb(2, 40, 376)
        other_first = case.post(ue, other_tb, rv=0, harq=other, snr=10, **TABLE_SHAPE)
        case.doorbell(ue)
        case.sync()
        case.check_epoch()
        for address in case.model.counter_map:
            case.expect_reg(address)
        case.cmd(f"latid {ID_SB_WRITE} {TABLE_SB_LATENCY} {TABLE_SB_LATENCY}")
        combined = case.post(ue, tb, rv=2, harq=harq, ndi=first.ndi, snr=4, **TABLE_SHAPE)
        case.doorbell(ue)
        case.sync(wait=False)
        expect_combined(case, number, combined, "the retransmission before the reset")

        # The entry is written a few cycles after the last soft-buffer write response
        others = [previous for previous in before if previous != number]
        short_reset(case, ("bidle", ID_SB_WRITE), 1, delay, cycles, edge_stimulus(case, others))
        case.cmd(f"latid {ID_SB_WRITE} -1 -1")
        case.cmd(f"latid {ID_DESC} 1 2")
        case.cmd(f"latid {ID_LLR} 1 2")
        ue = hurried_ue(case, number, prefilled)
        early = case.post(ue, tb, rv=3, harq=harq, ndi=first.ndi, snr=10, poke_deadline=False, **TABLE_SHAPE)
        quick(case, ue_reg(number, 0x14), ue.slot)
        fresh_counter(case)
        case.cmd(f"latid {ID_DESC} -1 -1")
        case.cmd(f"latid {ID_LLR} -1 -1")
        fences(case)
        for address in (block.REG_HORIZON, block.REG_CPL_ERR):
            case.expect_reg(address)
        case.cmd(f"rd {block.REG_IRQ_STATUS:04x} 00000000 0000001e")
        for previous in others:
            for offset in block.UE_FIELDS:
                case.expect_reg(ue_reg(previous, offset))

        # A job after the restart, and one that combines with the first after the reset
        later = case.post(ue, other_tb, rv=2, harq=other, ndi=other_first.ndi, snr=10, **TABLE_SHAPE)
        again = case.post(ue, tb, rv=2, harq=harq, ndi=first.ndi, snr=10, **TABLE_SHAPE)
        case.doorbell(ue)
        case.sync()
        expect_new_data(case, number, early, "the job right after the reset")
        expect_new_data(case, number, later, "the job after the restart")
        expect_combined(case, number, again, "the retransmission after the first job of the epoch")
        before = [number]
        if round_number + 1 < len(TABLE_ROUNDS):
            ue = shared_ue(case, numbers[(round_number + 1) % 2], prefilled)
            before.append(ue.number)
    case.finish()


# Deadline bound a + b * T of a job with UCI in each build
UCI_DEADLINE_BOUND = {"large": (4000, 25), "large_one": (4000, 18), "small": (4000, 18)}
# Deadlines of the walk cases, 150 + 20 i cycles after a job's doorbell for i from WALK_FIRST on. The first
# leaves room for the descriptor and record reads at the slowest memory, so that every job passes validation.
# Which deadline falls between the dispatch of block 1 and its walk depends on the memory's timing, so each
# case runs its sweep twice.
WALK_FIRST = 20
WALK_JOBS = 20
WALK_ROUNDS = 14
WALK_PASSES = 2


def walk_record():
    """Twelve symbols of 40 data REs, DMRS in symbols 0 and 6, and 444 UL-SCH REs, three blocks of E 1184 at Q 8."""
    return uci_record([40] * 12, dmrs=[0, 6], reserved=(6, 0), csi1=(20, 0), csi2=(10, 0))


def walk_job(case, ue, deadline=FAR_DEADLINE, noise=False, bound=False):
    """A job of three BG2 code blocks of Zc 12 at Qm 4 and two layers, iteration cap 20."""
    tb = case.new_tb(2, 12, 104, c=3)
    options = dict(llr_mode="noise") if noise else dict(snr=UCI_SNR)
    # The descriptor override keeps post from toggling NDI, so every job toggles it here as new data
    harq = ue.next_harq
    ue.next_harq = (harq + 1) % block.HARQ_PROCESSES
    ndi = 1 - ue.ndi.get(harq, (None, 1))[1]
    ue.ndi[harq] = (tb, ndi)
    descriptor = case.post(ue, tb, qm=4, layers=2, ncb=600, iter_cap=20, record=walk_record(), deadline=deadline,
                           bound=bound, harq=harq, ndi=ndi, overrides={"c_first": 0}, **options)
    expect(uci.e_list(descriptor) == [1184] * 3, f"E {uci.e_list(descriptor)}")
    return descriptor


def check_walk_outcomes(case, stopped, clean):
    """Every stopped job accepted with three DEADLINE records and UCI incomplete, every other job clean."""
    by_tag = {entry.sw_tag: entry for entry in case.model.completions}
    for descriptor in stopped:
        entry = by_tag[descriptor.sw_tag]
        records = [record.error for record in case.model.records[(entry.ue, entry.sequence)]]
        # UCI complete is left open, because every block may have loaded before the deadline
        expect(not entry.rejected and entry.error == block.ERR_DEADLINE and (1, 0x20) in entry.loose,
               f"job {descriptor.sw_tag:#x}: rejected {entry.rejected} error {entry.error:#x}")
        expect(records == [block.ERR_DEADLINE] * 3, f"job {descriptor.sw_tag:#x} records {records}")
    for descriptor in clean:
        entry = by_tag[descriptor.sw_tag]
        expect(entry.tb_pass and entry.uci_complete, f"job {descriptor.sw_tag:#x} is not clean")


def uci_deadline_walk(case):
    """UCI jobs posted one at a time with deadlines 150 + 20 i cycles after their doorbells and pure-noise LLRs,
    so that the deadline passes while code block 0 decodes and code block 1 is dispatched, loading or not yet
    walked. Every job must complete within the UCI deadline bound with a DEADLINE record for each block."""
    case.show_uci_counter()
    case.watchdog = 1_000_000
    case.start()
    case.cmd("bound {} {}".format(*UCI_DEADLINE_BOUND[case.build]))
    ue = case.add_ue(0)
    case.cmd("lat 4 200")
    case.cmd("stall 20 10 20 20 10")
    # Timing decides whether each block stops in its load, before it, or in decoding, so the model leaves
    # what differs between those open
    stopped = []
    steps = [step for _ in range(WALK_PASSES) for step in range(WALK_FIRST, WALK_FIRST + WALK_JOBS)]
    for sequence, step in enumerate(steps):
        descriptor = walk_job(case, ue, 150 + 20 * step, noise=True, bound=True)
        case.doorbell(ue)
        # The job before has completed, so a deadline earlier than its own is no DEADLINE_RANGE
        events = {("deadline", ue.number, sequence, index): "stopped" for index in range(3)}
        events[("open", ue.number, sequence)] = []
        case.sync(events=events)
        stopped.append(descriptor)
    case.finish()
    check_walk_outcomes(case, stopped, [])


def uci_deadline_walk_mixed(case):
    """The jobs of uci_deadline_walk, each followed by a UCI job with a far deadline on the same UE and one on
    another UE, which must decode with every UCI byte in place."""
    case.show_uci_counter()
    case.watchdog = 2_000_000
    case.start()
    case.cmd("bound {} {}".format(*UCI_DEADLINE_BOUND[case.build]))
    ue = case.add_ue(0)
    other = case.add_ue(1)
    watch_grids(case, other)
    case.cmd("lat 4 200")
    case.cmd("stall 20 10 20 20 10")
    stopped, clean = [], []
    steps = [step for _ in range(WALK_PASSES) for step in range(WALK_FIRST, WALK_FIRST + WALK_ROUNDS)]
    for round_index, step in enumerate(steps):
        descriptor = walk_job(case, ue, 150 + 20 * step, noise=True, bound=True)
        stopped.append(descriptor)
        clean.append(walk_job(case, ue))
        clean.append(walk_job(case, other))
        case.doorbell(ue)
        case.doorbell(other)
        # The far job of the round before has completed, so it can't make the short deadline look early
        sequence = 2 * round_index
        events = {("deadline", ue.number, sequence, index): "stopped" for index in range(3)}
        events[("open", ue.number, sequence)] = []
        case.sync(events=events)
    case.finish()
    check_grids(case, other)
    check_walk_outcomes(case, stopped, clean)


def uci_hop_spill(case):
    """UCI counts that run past the end of hop 0: the specification's example, each class spilling, an odd
    symbol count, HARQ-ACK over a spilled reserved set, and the UCI_FIT edge that a spill leaves in hop 1."""
    case.show_uci_counter()
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(7)
    watch_grids(case, ue)
    short_hop = dict(dmrs=[0, 2], hopping=True)
    odd = dict(dmrs=[0, 2], hopping=True)

    def spills(record):
        """Whether a hop-0 count places an RE in a symbol of hop 1."""
        _, _, owner = uci._placement(record)
        return any(symbol >= record.symbols // 2 and 0 in hops.values() for (symbol, _), hops in owner.items())

    posted = []

    # The example of the specification: one BG2 code block of Zc 2 with E = 60
    example = uci_record([12, 4, 12, 12], csi1=(5, 5), **short_hop)
    descriptor = case.post(ue, case.new_tb(2, 2, 16), qm=2, record=example, snr=UCI_SNR)
    expect(uci.e_list(descriptor) == [60], f"E {uci.e_list(descriptor)}")
    expect(uci.place(descriptor.record)[3] == "1 1 U 1 U 1 U 1 U 1 U U".split(), "not the example's placement")
    posted.append((descriptor, 0))

    plans = [
        (uci_record([12, 4, 12, 12], csi1=(6, 5), **short_hop), 2, 2),
        (uci_record([12, 4, 12, 12], csi2=(6, 2), **short_hop), 6, 2),
        (uci_record([6, 3, 6, 6, 6], reserved=(4, 2), csi1=(3, 2), csi2=(1, 0), **odd), 2, 2),
        (uci_record([6, 3, 6, 6, 6], small_ack=True, reserved=(4, 2), ack=(4, 1), csi1=(3, 2), csi2=(2, 0), **odd),
         6, 2),
        # Thirteen symbols, hop 0 of six and hop 1 of seven, each class split as the standard splits it
        (uci_record([12] * 13, dmrs=[0, 6], hopping=True, reserved=(30, 30), csi1=(30, 30), csi2=(10, 2)), 32, 3),
        (uci_record([12] * 13, dmrs=[0, 6], hopping=True, small_ack=True, reserved=(40, 40), ack=(4, 2),
                    csi1=(25, 25), csi2=(30, 30)), 18, 3),
    ]
    for record, q, c in plans:
        descriptor = uci_job(case, ue, record, q=q, c=c)
        expect(spills(descriptor.record), f"record {descriptor.record} does not spill")
        posted.append((descriptor, 0))

    # UCI_FIT: hop 0's spill leaves hop 1 eleven REs of symbol 3, and a hop 0 of DMRS alone has no lcsi
    edge = uci_record([12, 4, 12, 12], csi1=(5, 11), **short_hop)
    posted.append((uci_job(case, ue, edge, q=2), 0))

    def over(found):
        found.csi1[1] = 12
        return found
    posted.append((uci_job(case, ue, edge, q=2, record_edit=over), block.ERR_UCI_FIT))

    def csi_in_hop0(found):
        found.csi1[0] = 1
        return found
    dmrs_hop = uci_record([10, 12, 12], dmrs=[0], hopping=True, csi1=(0, 4))
    posted.append((uci_job(case, ue, dmrs_hop, q=2, record_edit=csi_in_hop0), block.ERR_UCI_FIT))
    case.doorbell(ue)
    case.finish()
    check_grids(case, ue)

    found = {entry.sw_tag: entry for entry in case.model.completions}
    wrong = [hex(d.sw_tag) for d, error in posted if found[d.sw_tag].error != error]
    expect(not wrong, f"the model's error codes differ from the plan for {wrong}")
    unclean = [hex(d.sw_tag) for d, error in posted
               if not error and not (found[d.sw_tag].tb_pass and found[d.sw_tag].uci_complete)]
    expect(not unclean, f"accepted jobs {unclean} are not clean")


def uci_traffic(case, ues, jobs, record, q, noisy=None, snr=11, with_uci=None):
    """The throughput workload's code blocks, with the record's UCI on the grids of the UEs in with_uci."""
    qm, layers = UCI_SHAPES[q]
    with_uci = ues if with_uci is None else with_uci
    for _ in range(jobs):
        for ue in ues:
            tb = case.new_tb(1, 384, 8448, c=2)
            mode = "noise" if ue is noisy else "awgn"
            if ue in with_uci:
                case.post(ue, tb, qm=qm, layers=layers, record=record, llr_mode=mode, snr=snr, amplitude=10,
                          iter_cap=8)
            else:
                case.post(ue, tb, qm=8, g=2 * 9400 // 8 * 8, llr_mode=mode, snr=snr, amplitude=10, iter_cap=8)
    for ue in ues:
        case.doorbell(ue)


def throughput_record(q):
    """About 15% UCI on a grid of 14 symbols whose UL-SCH REs give two code blocks near E = 9400."""
    res = 2 * (9400 // q)
    grid = res * 100 // 85
    uci_res = grid - res
    record = spread_record(res, ack=uci_res * 2 // 10, csi1=uci_res * 4 // 10,
                           csi2=uci_res - uci_res * 2 // 10 - uci_res * 4 // 10)
    share = record.uci_res() / record.grid_res()
    expect(0.14 <= share <= 0.16, f"UCI takes {share:.3f} of the grid")
    return record


def uci_throughput(case):
    """The throughput case with about 15% of every grid's REs carrying UCI, at 256QAM and four layers."""
    case.show_uci_counter()
    case.watchdog = 3_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    record = throughput_record(32)
    ues = [case.add_ue(number, ring=16, cpl=16, weight=1 + number) for number in range(4)]
    case.cmd(f"print uci_throughput ({case.build} build): UCI on {100 * record.uci_res() / record.grid_res():.1f}% "
             f"of each grid's REs at Q = 32")
    case.cmd("tput_start")
    uci_traffic(case, ues, 3, record, 32)
    case.sync()
    mask = sum(1 << ue.number for ue in ues)
    case.cmd(f"tput {mask:x} {TARGET_MBPS[case.build]} uci")
    case.finish()


def uci_isolation(case):
    """The isolation measurement with UCI jobs on two of the three UEs beside a UE without UCI and the noise UE."""
    case.show_uci_counter()
    case.watchdog = 5_000_000
    case.start()
    case.cmd("lat 0 200")
    case.cmd("stall 20 10 20 20 10")
    record = throughput_record(8)
    ues = [case.add_ue(number, ring=16, cpl=16) for number in range(4)]
    good = ues[:3]
    carriers = ues[1:3]
    mask = sum(1 << ue.number for ue in good)
    case.cmd(f"print uci_isolation ({case.build} build): {ISOLATION_JOBS} jobs of two code blocks per UE in each run, "
             f"UCI on UEs 1 and 2")
    case.cmd("tput_start")
    uci_traffic(case, good, ISOLATION_JOBS, record, 8, with_uci=carriers)
    case.sync()
    case.cmd(f"tput {mask:x} 0 alone")
    case.cmd("tput_start")
    uci_traffic(case, ues, ISOLATION_JOBS, record, 8, noisy=ues[3], with_uci=carriers)
    case.sync()
    case.cmd(f"tput {mask:x} 0 beside_noise")
    case.cmd(f"ues {mask | 1 << ues[3].number:x}")
    case.cmd(f"share {mask:x} {int(ISOLATION_SHARE * 100)}")
    case.finish()


def load_rate_record(q):
    """Twelve data symbols of UCI_LOAD_BEATS beats and two DMRS symbols, with 60% of symbols 0, 3 and 7 in UCI:
    CSI part 1 in hop 0, HARQ-ACK after hop 0's DMRS and CSI part 2 in hop 1, 15% of the grid's REs."""
    each = UCI_LOAD_BEATS * 32 // q
    data_res = [each] * 14
    data_res[2] = data_res[11] = 0
    part = each * 6 // 10
    record = uci_record(data_res, dmrs=[2, 11], hopping=True, reserved=(part, 0), csi1=(part, 0), csi2=(0, part))
    grid = uci.place(record)
    held = {l for l, row in enumerate(grid) if set(row) - {uci.ULSCH}}
    expect(held == {0, 3, 7}, f"UCI in symbols {sorted(held)}")
    share = record.uci_res() / record.grid_res()
    expect(0.145 <= share <= 0.155, f"UCI takes {share:.3f} of the grid")
    return record


# Memory timings of uci_load_rate: label suffix, latency and stall commands. First the testbench's random
# latency and backpressure, then every burst answered after 600 ns with no backpressure at all. The ratio
# falls as latency rises and as backpressure falls: the job without UCI streams a beat a cycle after its
# first, while the UCI job's fetch waits on write-buffer room that stays held across two memory round trips.
UCI_LOAD_MEMORY = (("", "lat 0 200", "stall 20 10 20 20 10"), ("_600ns", "lat 200 200", "stall 0 0 0 0 0"))


def uci_load_rate(case):
    """LLR beats a cycle of one UCI job against the same job without UCI, at Q of 2 and 18, at each memory
    timing of UCI_LOAD_MEMORY."""
    case.show_uci_counter()
    case.watchdog = 1_000_000
    case.start()
    ue = case.add_ue(2)
    for suffix, lat, stall in UCI_LOAD_MEMORY:
        case.cmd(lat)
        case.cmd(stall)
        for q in (2, 18):
            qm, layers = UCI_SHAPES[q]
            record = load_rate_record(q)
            e = q * uci.ulsch_res(record)
            tb = case.new_tb(1, 384, 8448)
            case.cmd(f"print uci_load_rate ({case.build} build), Q = {q}, {lat}, {stall}: {record.grid_res()} REs, "
                     f"{record.uci_res()} of them UCI, E = {e}")
            case.cmd("llrrate_start")
            case.post(ue, tb, qm=qm, layers=layers, e=e, snr=UCI_SNR)
            case.doorbell(ue)
            case.sync()
            case.cmd(f"llrrate plain_q{q}{suffix}")
            case.cmd("llrrate_start")
            case.post(ue, tb, qm=qm, layers=layers, record=record, snr=UCI_SNR)
            case.doorbell(ue)
            case.sync()
            case.cmd(f"llrrate uci_q{q}{suffix}")
            case.cmd(f"llrratio uci_q{q}{suffix} plain_q{q}{suffix} {UCI_LOAD_TARGET}")
    case.finish()
    uci_all_clean(case)


# UCI stress: UEs, rounds, jobs of a UE in a round, the range E is drawn from, and transport blocks (graph, Zc, K')
STRESS_UES = 4
# The large build simulates much slower, so it runs fewer rounds to stay near five minutes
STRESS_ROUNDS = {"large": 3, "small": 5, "large_one": 3}
STRESS_JOBS = (2, 4)
STRESS_E = (480, 1200)
# Share of a code block's REs that HARQ-ACK may puncture, so that every block still decodes
STRESS_PUNCTURED = 0.12
STRESS_TBS = ((2, 24, 224), (2, 16, 152), (1, 12, 240))
# (Qm, layers): pi/2-BPSK on one layer, and every other modulation on one to four layers
STRESS_SHAPES = ((1, 1),) + tuple((qm, layers) for layers in range(1, 5) for qm in (2, 4, 6, 8))


def stress_dmrs(rng, symbols, hopping):
    """DMRS symbols of a drawn record: one symbol, a double symbol, two groups, or none at all."""
    kind = rng.choice(["single", "double", "groups", "none"], p=[0.35, 0.2, 0.35, 0.1])
    first = int(rng.integers(0, 3))
    if kind == "none":
        return set(), kind
    if kind == "single":
        return {first}, kind
    if kind == "double":
        return {first, first + 1}, kind
    # With hopping the second group usually opens hop 1, as a configured grid would place it
    if hopping and rng.random() < 0.7:
        second = symbols // 2 + int(rng.integers(0, 2))
    else:
        second = int(rng.integers(first + 2, max(symbols, first + 3)))
    width = 1 + int(rng.random() < 0.25)
    return {first, second} | ({first + 1, second + 1} if width == 2 else set()), kind


def stress_split(rng, total, hopping):
    """Hop counts of one class: half and half as the standard splits them, hop 0 heavy enough to spill, or any."""
    if not hopping:
        return [total, 0]
    mode = rng.choice(["even", "spill", "any"])
    if mode == "even":
        hop0 = total // 2
    elif mode == "spill":
        hop0 = int(total * rng.uniform(0.7, 1.0))
    else:
        hop0 = int(rng.integers(0, total + 1))
    return [hop0, total - hop0]


def stress_spills(record):
    """Whether a hop-0 count places an RE in a symbol of hop 1."""
    if not record.hopping:
        return False
    _, _, owner = uci._placement(record)
    return any(symbol >= record.symbols // 2 and 0 in hops.values() for (symbol, _), hops in owner.items())


def stress_boundaries(record, q, es):
    """For each code block after the first, the label of the RE its range starts on and whether that RE's
    symbol holds both UL-SCH and UCI."""
    grid = uci.place(record)
    entries = {entry.offset: entry for entry in uci.walk(record, q, es, grid)}
    starts = [entries[item.end] for item in uci.block_ranges(record, q, es)[:-1]]
    mixed = [bool(set(row) & set(uci.BLOCK_LABELS) and set(row) - {uci.ULSCH}) for row in grid]
    return [(entry.label, mixed[entry.symbol]) for entry in starts]


def same_as_standard(record):
    """The model's placement against the separate transcription of the standard, RE by RE."""
    words = struct.unpack("<16I", uci.pack_record(record))
    return [list(row) for row in uci.place(record)] == uci_standard.place(uci_standard.decode(words))


def stress_record(rng, q, c, want=None):
    """A legal record at Q = q whose UL-SCH REs give c code blocks with E from STRESS_E[0] to twice STRESS_E[1],
    because the symbol sizes are rounded. With want at "spill" a hop-0 count spills into hop 1, at "punctured"
    HARQ-ACK punctures CSI part 2, and at "boundary" a code block's range starts on a UCI RE of a symbol that also
    holds UL-SCH."""
    spill = want == "spill"
    for _ in range(2000):
        symbols = int(rng.integers(4, uci.SYMBOLS_MAX + 1))
        hopping = spill or bool(rng.random() < 0.5)
        dmrs, kind = stress_dmrs(rng, symbols, hopping)
        dmrs = {l for l in dmrs if l < symbols}
        share = rng.uniform(0.08, 0.65)
        e_target = rng.uniform(*STRESS_E)
        data_symbols = symbols - len(dmrs)
        if data_symbols < 1:
            continue
        base = max(1, round(c * e_target / q / (1 - share) / data_symbols))
        dmrs_data = bool(dmrs) and rng.random() < 0.3
        ptrs = rng.random() < 0.5
        data_res = []
        for l in range(symbols):
            if l in dmrs:
                data_res.append(base // 2 if dmrs_data else 0)
            elif ptrs:
                data_res.append(max(1, base - int(rng.integers(0, base // 6 + 2))))
            else:
                data_res.append(base)

        # Class sizes out of the UCI share of the capable REs
        capable = sum(data_res[l] for l in range(symbols) if l not in dmrs)
        weights = rng.dirichlet([1.0, 1.0, 1.0])
        present = rng.random(3) < (0.8, 0.85, 0.7)
        if want == "punctured":
            present[0] = present[2] = True
        if not dmrs:
            present[0] = False
        totals = [int(capable * share * w) if p else 0 for w, p in zip(weights, present)]
        counts = [stress_split(rng, total, hopping) for total in totals]

        # A spill: one class's hop-0 count near or past what hop 0 can hold
        if hopping and present.any() and (spill or rng.random() < 0.5):
            hop0 = sum(data_res[l] for l in range(symbols // 2) if l not in dmrs)
            name = int(rng.choice(np.flatnonzero(present)))
            counts[name] = [int(hop0 * rng.uniform(0.6, 1.3)), int(rng.integers(0, hop0 // 4 + 1))]

        small_ack = want == "punctured" or bool(rng.random() < 0.5)
        reserved = counts[0]
        ack = [0, 0]
        if small_ack:
            for hop in range(2):
                ack[hop] = int(rng.choice([0, reserved[hop], rng.integers(0, reserved[hop] + 1)]))
        record = uci_record(data_res, sorted(dmrs), hopping=hopping, small_ack=small_ack, reserved=reserved, ack=ack,
                            csi1=counts[1], csi2=counts[2])
        if uci.fits(record) != uci.placement_fits(record):
            raise RuntimeError(f"the fit conditions and the placement disagree on {record}")
        if not uci.fits(record) or not record.uci_res() or spill and not stress_spills(record):
            continue
        if want == "punctured" and uci.ACK_ON_CSI2 not in labels_of(record):
            continue
        ulsch = uci.ulsch_res(record)
        if not STRESS_E[0] <= q * (ulsch // c) <= 2 * STRESS_E[1]:
            continue

        # E values as the descriptor will carry them
        sizes = [ulsch // c] * (c - ulsch % c) + [-(-ulsch // c)] * (ulsch % c)
        punctured = [0] * c
        for entry in uci.walk(record, q, [q * size for size in sizes]):
            if entry.label == uci.ACK_ON_ULSCH:
                punctured[entry.block] += 1
        if any(count > STRESS_PUNCTURED * size for count, size in zip(punctured, sizes)):
            continue
        if want == "boundary" and not any(label not in uci.BLOCK_LABELS and mixed
                                          for label, mixed in stress_boundaries(record, q, [q * s for s in sizes])):
            continue
        expect(same_as_standard(record), f"the model's placement differs from the standard's on {record}")
        return record, dict(kind=kind, dmrs_data=dmrs_data, ptrs=ptrs)
    raise RuntimeError(f"no legal record drawn at Q {q} with {c} code blocks")


def stress_memory(case):
    """Memory latency and stalls of one round, with slow UCI write responses now and then."""
    rng = case.rng
    low = int(rng.integers(0, 40))
    case.cmd(f"lat {low} {low + int(rng.integers(20, 560))}")
    case.cmd("stall " + " ".join(str(int(value)) for value in rng.integers(0, 35, 5)))
    if rng.random() < 0.4:
        slow = int(rng.integers(100, 400))
        case.cmd(f"latid {ID_UCI} {slow} {slow + int(rng.integers(0, 300))}")
    else:
        case.cmd(f"latid {ID_UCI} -1 -1")


def uci_stress(case):
    """UCI jobs of several UEs with records drawn over the legal range, several code blocks a job, under random
    memory latency and stalls."""
    case.show_uci_counter()
    case.watchdog = 4_000_000
    case.start()
    rng = case.rng
    numbers = sorted(int(n) for n in rng.choice(case.ue_count, STRESS_UES, replace=False))
    ues = [case.add_ue(number, ring=16, cpl=16, scale=int(rng.integers(0, 3))) for number in numbers]
    low = min(ue.base for ue in ues) + LLR_OFFSET
    case.cmd(f"beats {ID_LLR} {low:010x} {max(ue.base for ue in ues) + LLR_OFFSET + 0x80_0000:010x}")

    drawn = []
    for _ in range(STRESS_ROUNDS[case.build]):
        stress_memory(case)
        for ue in ues:
            for _ in range(int(rng.integers(STRESS_JOBS[0], STRESS_JOBS[1] + 1))):
                qm, layers = STRESS_SHAPES[int(rng.integers(0, len(STRESS_SHAPES)))]
                c = int(rng.integers(2, 5))
                graph, zc, kp = STRESS_TBS[int(rng.integers(0, len(STRESS_TBS)))]
                want = {0: "spill", 2: "punctured", 4: "boundary"}.get(len(drawn) % 5)
                record, traits = stress_record(rng, qm * layers, c, want)
                descriptor = case.post(ue, case.new_tb(graph, zc, kp, c=c), qm=qm, layers=layers, record=record,
                                       snr=UCI_SNR)
                drawn.append((descriptor, traits))
        for index in rng.permutation(len(ues)):
            case.doorbell(ues[index])
        case.sync()
    case.finish()

    # Beats of every first load, each read once
    count = 0
    boundaries = []
    for descriptor, _ in drawn:
        q = descriptor.layers * descriptor.qm
        es = uci.e_list(descriptor)
        ranges = uci.block_ranges(descriptor.record, q, es, descriptor.llr_addr)
        count += sum(len(item.beats) for item in ranges)
        boundaries += stress_boundaries(descriptor.record, q, es)
    case.cmd(f"beatcheck {count}")
    uci_all_clean(case)

    # What the draw must have reached
    records = [descriptor.record for descriptor, _ in drawn]
    labels = set().union(*[labels_of(record) for record in records])
    shapes = {(descriptor.qm, descriptor.layers) for descriptor, _ in drawn}
    kinds = {traits["kind"] for _, traits in drawn}
    expect({True, False} <= {record.hopping for record in records}, "hopping is not drawn both ways")
    expect({True, False} <= {record.small_ack for record in records}, "HARQ-ACK is not drawn in both sizes")
    expect(set(uci.ACK_LABELS) | {uci.CSI1, uci.CSI2} <= labels, f"labels {sorted(labels)}")
    expect(sum(stress_spills(record) for record in records) >= 3, "fewer than three records spill past hop 0")
    expect({"single", "double", "groups"} <= kinds, f"DMRS patterns {sorted(kinds)}")
    expect(any(traits["dmrs_data"] for _, traits in drawn), "no DMRS symbol with data REs")
    expect(any(traits["ptrs"] for _, traits in drawn), "no PT-RS counts")
    expect(len(shapes) >= 10, f"only {len(shapes)} modulation and layer shapes")
    expect(any(label not in uci.BLOCK_LABELS and mixed for label, mixed in boundaries),
           "no code block starts on a UCI RE of a mixed symbol")
    expect(any(label in uci.BLOCK_LABELS and mixed for label, mixed in boundaries),
           "no code block starts on a UL-SCH RE of a mixed symbol")


CASES = {
    "registers": registers,
    "bg2_single": bg2_single,
    "sweep": sweep,
    "multi_cb": multi_cb,
    "illegal_mix": illegal_mix,
    "result_window": result_window,
    "zero_llr": zero_llr,
    "wrong_sign": wrong_sign,
    "ring_full": ring_full,
    "cpl_slverr": cpl_slverr,
    "sb_slverr": sb_slverr,
    "repetition": repetition,
    "llr_slverr": llr_slverr,
    "result_slverr": result_slverr,
    "rv3_filler": rv3_filler,
    "ndi_resident": ndi_resident,
    "staging_hold": staging_hold,
    "eviction": eviction,
    "reset_mid": reset_mid,
    "deadline_abort": deadline_abort,
    "deadline_resident": deadline_resident,
    "random_mix": random_mix,
    "throughput": throughput,
    "utilization": utilization,
    "isolation": isolation,
    "isolation_mixed": isolation_mixed,
    "throughput_retx": throughput_retx,
    "cap_flip": cap_flip,
    "weights": weights,
    "weights_many": weights_many,
    "desc_rderr": desc_rderr,
    "llr_decerr": llr_decerr,
    "sb_rderr": sb_rderr,
    "sb_decerr": sb_decerr,
    "result_wrerr": result_wrerr,
    "cpl_decerr": cpl_decerr,
    "exokay": exokay,
    "harq_lost_last": harq_lost_last,
    "harq_every_tag": harq_every_tag,
    "every_ue": every_ue,
    "sb_window_move": sb_window_move,
    "reset_desc": reset_desc,
    "reset_load1": reset_load1,
    "reset_load2": reset_load2,
    "reset_resident": reset_resident,
    "reset_result": reset_result,
    "reset_cpl": reset_cpl,
    "build_registers": build_registers,
    "slices_back_to_back": slices_back_to_back,
    "slices_same_cycle": slices_same_cycle,
    "slices_deadline": slices_deadline,
    "slices_evict_reload": slices_evict_reload,
    "deadline_all_contexts": deadline_all_contexts,
    "slices_reset": slices_reset,
    "cap8_ratio": cap8_ratio,
    "cap8_ratio_wide": cap8_ratio_wide,
    "sb4_retx_chain": sb4_retx_chain,
    "sb4_mixed": sb4_mixed,
    "sb4_format_change": sb4_format_change,
    "sb4_odd_ncb": sb4_odd_ncb,
    "sb8_odd_ncb": sb8_odd_ncb,
    "sb4_rv3_filler": sb4_rv3_filler,
    "sb4_window": sb4_window,
    "sb4_eviction": sb4_eviction,
    "sb4_eviction_zc384": sb4_eviction_zc384,
    "sb4_extremes": sb4_extremes,
    "sb4_slverr": sb4_slverr,
    "sb4_reset": sb4_reset,
    "sb4_traffic": sb4_traffic,
    "sb4_back_to_back": sb4_back_to_back,
    "sb4_ndi_resident": sb4_ndi_resident,
    "sb4_window_move": sb4_window_move,
    "sb4_random_mix": sb4_random_mix,
    "throughput_retx_sb4": throughput_retx_sb4,
    "irq_causes": irq_causes,
    "ue_disable": ue_disable,
    "tags_reserved": tags_reserved,
    "slot_reuse": slot_reuse,
    "deadline_rules": deadline_rules,
    "validation_edges": validation_edges,
    "snapshot_in_flight": snapshot_in_flight,
    "counter_clear_cycle": counter_clear_cycle,
    "reject_clear_meet": reject_clear_meet,
    "prod_fetch_meet": prod_fetch_meet,
    "cpl_read_meet": cpl_read_meet,
    "weight_change": weight_change,
    "ring_size_min": ring_size_min,
    "deadline_at_dispatch": deadline_at_dispatch,
    "harq_stop_resume": harq_stop_resume,
    "record_stop_resident": record_stop_resident,
    "flush_fail_records": flush_fail_records,
    "flush_llr_errors": flush_llr_errors,
    "flush_deadline_waiting": flush_deadline_waiting,
    "flush_deadline_after_stop": flush_deadline_after_stop,
    "flush_format_change": flush_format_change,
    "flush_window_move": flush_window_move,
    "deadline_count": deadline_count,
    "sb_write_evict": sb_write_evict,
    "sb4_reload_stop": sb4_reload_stop,
    "reset_one_cycle": reset_one_cycle,
    "uci_harq_ack": uci_harq_ack,
    "uci_small_ack": uci_small_ack,
    "uci_csi1": uci_csi1,
    "uci_csi1_csi2": uci_csi1_csi2,
    "uci_hopping": uci_hopping,
    "uci_symbol_end": uci_symbol_end,
    "uci_one_re": uci_one_re,
    "uci_dmrs_data": uci_dmrs_data,
    "uci_two_dmrs": uci_two_dmrs,
    "uci_double_dmrs": uci_double_dmrs,
    "uci_ptrs": uci_ptrs,
    "uci_q": uci_q,
    "uci_cb_boundary": uci_cb_boundary,
    "uci_evict_reload": uci_evict_reload,
    "uci_read_errors": uci_read_errors,
    "uci_write_error": uci_write_error,
    "uci_deadline": uci_deadline,
    "uci_validation": uci_validation,
    "uci_scale_change": uci_scale_change,
    "uci_reset": uci_reset,
    "reset_short": reset_short,
    "reset_harq_table": reset_harq_table,
    "reset_edge": reset_edge,
    "uci_deadline_walk": uci_deadline_walk,
    "uci_deadline_walk_mixed": uci_deadline_walk_mixed,
    "uci_hop_spill": uci_hop_spill,
    "uci_isolation": uci_isolation,
    "uci_load_rate": uci_load_rate,
    "uci_throughput": uci_throughput,
    "uci_stress": uci_stress,
}


# Listed cases kept at a fixed generator seed, under names of their own: name -> (case, seed)
SEEDED = {
    "slices_same_cycle_gen3": ("slices_same_cycle", 3),
    "isolation_mixed_gen3": ("isolation_mixed", 3),
}


def main():
    known = set(CASES) | set(SEEDED)
    if len(sys.argv) not in (4, 5) or sys.argv[3] not in known or sys.argv[2] not in block.BUILDS:
        print(f"usage: gen.py OUTDIR large|small CASE [SEED], CASE one of {', '.join(list(CASES) + list(SEEDED))}")
        return 1
    if len(sys.argv) == 5 and not sys.argv[4].isdigit():
        print(f"gen.py: the seed must be a whole number, not {sys.argv[4]}")
        return 1
    folder, build, name = pathlib.Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    # A seeded variant keeps its own seed whatever seed the run gives
    base, seed = SEEDED.get(name, (name, int(sys.argv[4]) if len(sys.argv) == 5 else None))
    case = Case(build, base, seed)
    CASES[base](case)
    case.save(folder / name)
    passed = sum(1 for entry in case.completions if entry[3])
    print(f"{name} ({build}): {len(case.completions)} completions, {passed} passing transport blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())

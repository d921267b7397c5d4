"""Whole-block transactions: jobs, HARQ, validation, rings and registers."""

import dataclasses
import json
import pathlib
import struct
import sys
import unittest

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from lymodel import basegraph, block, crc, decoder, load, transmit  # noqa: E402

UE = 3
DESC_BASE = 0x10000
CPL_BASE = 0x20000
SB_BASE, SB_LIMIT = 0x100000, 0x200000
RES_BASE, RES_LIMIT = 0x300000, 0x400000
LLR_BASE = 0x500000
OUT, STATUS = 0x300000, 0x380000


def ue_reg(offset, ue=UE):
    return block.UE_BASE + block.UE_STRIDE * ue + offset


def configure(model, ue=UE, desc_size=8, cpl_size=8, scale=0):
    settings = {0x04: scale, 0x08: DESC_BASE, 0x10: desc_size, 0x20: CPL_BASE, 0x28: cpl_size,
                0x38: SB_BASE, 0x40: SB_LIMIT, 0x48: RES_BASE, 0x50: RES_LIMIT}
    for offset, value in settings.items():
        model.write_reg(ue_reg(offset, ue), value)
    model.write_reg(ue_reg(0x00, ue), 1)
    model.write_reg(block.REG_CTRL, 1)


def descriptor(**fields):
    base = dict(zc=16, bg2=1, rv=0, qm=2, layers=1, tbcrc24=0, kp=144, filler=16, c=1, c_first=0, harq=0, ndi=0,
                iter_cap=8, ncb=800, e_first=0, e_rest=600, deadline=100000, sw_tag=0x1234, sb_offset=0,
                llr_addr=LLR_BASE, out_addr=OUT, status_addr=STATUS)
    base.update(fields)
    return block.Descriptor(**base)


def transmit_job(rng, d, sigma=4.0, amplitude=20, tb=None):
    """LLR bytes of a job's code blocks, one transport block drawn from rng."""
    shape = load.CodeShape(d.graph, d.zc, d.kp, d.ncb)
    if tb is None:
        tb = transmit.transport_block(rng, d.graph, d.zc, d.kp, d.c, d.tbcrc24)
    stream = b""
    for index, codeword in enumerate(tb.codewords):
        bits = transmit.rate_match(codeword, shape, d.rv, d.e_of(index), d.qm)
        stream += transmit.llrs(rng, bits, amplitude, sigma).tobytes()
    return tb, stream


def post(model, d, llrs=None, slot=None, ue=UE):
    slot = model.ues[ue].regs["desc_prod"] if slot is None else slot
    model.memory.write(DESC_BASE + block.DESC_BYTES * slot, block.pack_descriptor(d))
    if llrs is not None:
        model.memory.write(d.llr_addr, llrs)
    model.write_reg(ue_reg(0x14, ue), (slot + 1) % model.ues[ue].regs["desc_size"])


def acknowledge(model, ue=UE):
    """Software reads every completion of the UE."""
    model.write_reg(ue_reg(0x30, ue), model.ues[ue].regs["cpl_idx"])


def record_fields(data):
    flags, iterations, weight, error, zero, index = struct.unpack("<BBHBBH", data)
    return {"pass": flags & 1, "crc24b": flags >> 1 & 1, "combined": flags >> 2 & 1, "flush": flags >> 3 & 1,
            "iterations": iterations, "weight": weight, "error": error, "zero": zero, "index": index}


def completion_fields(data):
    w = struct.unpack("<8I", data)
    return {"tag": w[0], "phase": w[1] & 1, "tb_pass": w[1] >> 1 & 1, "tb_crc": w[1] >> 2 & 1, "rejected": w[1] >> 3 & 1,
            "error": w[1] >> 8 & 0xFF, "slot": w[1] >> 16, "c": w[2] & 0xFFFF, "passed": w[2] >> 16,
            "iterations": w[3] & 0xFF, "rest": w[5:]}


class JobTest(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(41)
        self.model = block.Block("small")
        configure(self.model)

    def test_single_code_block_job(self):
        d = descriptor()
        tb, llrs = transmit_job(self.rng, d)
        post(self.model, d, llrs)
        done = self.model.run(cycle=100)
        self.assertEqual(len(done), 1)

        memory = self.model.memory
        self.assertEqual(memory.read(OUT, 18), np.packbits(tb.payloads[0]).tobytes())
        self.assertTrue(crc.check(tb.payloads[0], "16"))
        record = record_fields(memory.read(STATUS, 8))
        self.assertEqual((record["pass"], record["crc24b"], record["combined"], record["weight"], record["error"]),
                         (1, 0, 0, 0, 0))
        entry = completion_fields(memory.read(CPL_BASE, 32))
        self.assertEqual((entry["tag"], entry["phase"], entry["tb_pass"], entry["tb_crc"], entry["rejected"],
                          entry["error"], entry["slot"], entry["c"], entry["passed"]),
                         (0x1234, 1, 1, 1, 0, 0, 0, 1, 1))
        self.assertEqual(entry["iterations"], record["iterations"])

        # Soft buffer holds positions 0 .. L_new - 1 only
        l_new = 600 + 16
        regions = self.model.expected.regions()
        self.assertEqual(sorted((address, len(data)) for address, (data, _) in regions.items()),
                         [(CPL_BASE, 32), (SB_BASE, l_new), (OUT, 18), (STATUS, 8)])
        self.assertEqual(self.model.ues[UE].harq[0], load.HarqEntry(True, 0, (1, 16, 1, 800, SB_BASE), l_new))

        registers = self.model.register_expectations()
        self.assertEqual(registers[ue_reg(0x18)][0], 1)
        self.assertEqual(registers[ue_reg(0x2C)][0], 1)
        self.assertEqual(registers[0x40][0], 1)
        self.assertEqual(registers[0x48][0], 1)
        self.assertEqual(registers[0x50][0], 1)
        self.assertEqual(registers[block.REG_IRQ_STATUS][0], 1)
        self.assertEqual(registers[block.REG_CPL_PENDING_0][0], 1 << UE)
        self.assertEqual(registers[0x68][1], 0)

    def test_segmentation_addresses(self):
        d = descriptor(bg2=0, zc=8, kp=168, filler=8, c=3, c_first=1, e_first=208, e_rest=216, tbcrc24=1, ncb=66 * 8,
                       qm=2, layers=2, sb_offset=64, out_addr=OUT + 3, status_addr=STATUS + 8)
        tb, llrs = transmit_job(self.rng, d, sigma=3.0)
        self.assertEqual(len(llrs), 208 + 2 * 216)
        post(self.model, d, llrs)
        self.model.run(cycle=100)

        payload = 168 - 24
        data = self.model.memory.read(OUT + 3, 3 * payload // 8)
        self.assertEqual(data, np.packbits(np.concatenate(tb.payloads)).tobytes())
        stride = (66 * 8 + 31) // 32 * 32
        regions = self.model.expected.regions()
        for index in range(3):
            record = record_fields(self.model.memory.read(STATUS + 8 + 8 * index, 8))
            self.assertEqual((record["pass"], record["crc24b"], record["index"]), (1, 1, index))
            self.assertIn(SB_BASE + 64 + index * stride, regions)
        entry = completion_fields(self.model.memory.read(CPL_BASE, 32))
        self.assertEqual((entry["tb_pass"], entry["tb_crc"], entry["passed"], entry["c"]), (1, 1, 3, 3))

    def test_retransmission_combines(self):
        d = descriptor(e_rest=240, iter_cap=2)
        tb, llrs = transmit_job(self.rng, d, sigma=30.0)
        post(self.model, d, llrs)
        self.model.run(cycle=100)
        shape = load.CodeShape(2, 16, 144, 800)
        first = np.frombuffer(self.model.memory.read(SB_BASE, 800), dtype=np.int8).astype(int)
        l_first = load.fill_end(shape, 0, 240)

        again = dataclasses.replace(d, rv=2, e_rest=400, llr_addr=LLR_BASE + 0x1000, out_addr=OUT + 0x100,
                                    status_addr=STATUS + 0x100, sw_tag=2)
        _, llrs2 = transmit_job(self.rng, again, sigma=30.0, tb=tb)
        post(self.model, again, llrs2)
        self.model.run(cycle=200)

        start = load.k0(2, 2, 800, 16)
        staged = load.stage(shape, start, load.scale(np.frombuffer(llrs2, dtype=np.int8), 0), 2)
        l_new = max(l_first, load.fill_end(shape, start, 400))
        expected = np.clip(np.where(np.arange(800) < l_first, first, 0) + staged, -127, 127)[:l_new]
        combined = np.frombuffer(self.model.memory.read(SB_BASE, l_new), dtype=np.int8)
        np.testing.assert_array_equal(combined, expected)
        self.assertEqual(record_fields(self.model.memory.read(STATUS + 0x100, 8))["combined"], 1)
        self.assertEqual(self.model.ues[UE].harq[0].length, l_new)

        # NDI toggle flushes without the warning, a new shape with the same NDI warns
        toggled = dataclasses.replace(again, ndi=1, status_addr=STATUS + 0x200, sw_tag=3)
        post(self.model, toggled, llrs2)
        self.model.run(cycle=300)
        record = record_fields(self.model.memory.read(STATUS + 0x200, 8))
        self.assertEqual((record["combined"], record["flush"]), (0, 0))
        reshaped = dataclasses.replace(toggled, ncb=720, status_addr=STATUS + 0x300, sw_tag=4)
        post(self.model, reshaped, llrs2)
        self.model.run(cycle=400)
        record = record_fields(self.model.memory.read(STATUS + 0x300, 8))
        self.assertEqual((record["combined"], record["flush"]), (0, 1))

        # Another shape together with a toggled NDI is plain new data
        toggled_reshaped = dataclasses.replace(reshaped, ndi=0, ncb=800, status_addr=STATUS + 0x400, sw_tag=5)
        post(self.model, toggled_reshaped, llrs2)
        self.model.run(cycle=500)
        record = record_fields(self.model.memory.read(STATUS + 0x400, 8))
        self.assertEqual((record["combined"], record["flush"]), (0, 0))
        self.assertEqual(self.model.ues[UE].harq[0].shape, (1, 16, 1, 800, SB_BASE))

    def test_soft_buffer_write_error_empties_process(self):
        d = descriptor(harq=5)
        _, llrs = transmit_job(self.rng, d)
        post(self.model, d, llrs)
        done = self.model.run(cycle=100, events={("sb_write", UE, 0, 0): True})
        self.assertEqual(done[0].error, block.ERR_SB_WRITE)
        self.assertFalse(self.model.ues[UE].harq[5].valid)
        self.assertEqual(self.model.read_reg(block.REG_IRQ_STATUS)[0] & 0x10, 0x10)
        self.assertEqual(self.model.read_reg(0x60)[1], 0)

        post(self.model, dataclasses.replace(d, rv=1, status_addr=STATUS + 0x40), llrs)
        self.model.run(cycle=200)
        self.assertEqual(record_fields(self.model.memory.read(STATUS + 0x40, 8))["combined"], 0)

    def test_smallest_code_block_decodes(self):
        # K' = 2 Zc leaves no channel position before the filler
        d = descriptor(bg2=0, zc=16, kp=32, filler=320, ncb=66 * 16, e_rest=400)
        tb, llrs = transmit_job(self.rng, d, sigma=3.0)
        post(self.model, d, llrs)
        done = self.model.run(cycle=100)
        self.assertEqual((done[0].rejected, done[0].error, done[0].tb_pass), (False, block.ERR_NONE, True))
        self.assertEqual(self.model.memory.read(OUT, 4), np.packbits(tb.payloads[0]).tobytes())
        shape = load.CodeShape(1, 16, 32, 66 * 16)
        self.assertEqual(shape.filler_range, (0, 320))
        self.assertEqual(self.model.ues[UE].harq[0].length, 320 + 400)

    def test_all_zero_llrs_fail_at_cap(self):
        d = descriptor(iter_cap=4)
        post(self.model, d, bytes(600))
        done = self.model.run(cycle=100)
        record = record_fields(self.model.memory.read(STATUS, 8))
        layers = load.layer_count(2, 16, 616)
        self.assertEqual((record["pass"], record["iterations"], record["weight"]), (0, 4, layers * 16))
        self.assertEqual((done[0].error, done[0].tb_pass), (block.ERR_CB_FAIL, False))
        _, mask = done[0].pack()
        self.assertEqual(mask[4] & 0x4, 0)

    def test_deadline_stops(self):
        d = descriptor(bg2=0, zc=8, kp=168, filler=8, c=3, c_first=0, e_rest=216, tbcrc24=1, ncb=528, harq=2, iter_cap=6)
        _, llrs = transmit_job(self.rng, d, sigma=40.0)
        post(self.model, d, llrs)
        events = {("deadline", UE, 0, 0): 10, ("deadline", UE, 0, 1): "loading", ("deadline", UE, 0, 2): "waiting"}
        done = self.model.run(cycle=100, events=events)
        records = [record_fields(self.model.memory.read(STATUS + 8 * i, 8)) for i in range(3)]
        self.assertEqual([r["error"] for r in records], [block.ERR_DEADLINE] * 3)
        shape = load.CodeShape(1, 8, 168, 528)
        layers = load.layer_count(1, 8, load.fill_end(shape, 0, 216))
        self.assertEqual(layers, 8)
        self.assertEqual(records[0]["iterations"], 1 + 10 // layers)
        self.assertEqual((records[2]["iterations"], records[2]["weight"]), (0, 0xFFFF))
        self.assertEqual(done[0].error, block.ERR_DEADLINE)
        self.assertFalse(self.model.ues[UE].harq[2].valid)
        self.assertEqual(self.model.read_reg(0x58)[0], 3)

    def test_records_of_load_and_write_errors(self):
        d = descriptor(bg2=0, zc=8, kp=168, filler=8, c=3, c_first=0, e_rest=216, tbcrc24=1, ncb=528, harq=4)
        _, llrs = transmit_job(self.rng, d, sigma=3.0)
        clean = block.Block("small")
        configure(clean)
        post(clean, d, llrs)
        clean.run(cycle=100)
        reference = record_fields(clean.memory.read(STATUS + 16, 8))
        self.assertEqual((reference["pass"], reference["error"]), (1, 0))

        post(self.model, d, llrs)
        events = {("llr_read", UE, 0, 0): True, ("sb_read", UE, 0, 1): True, ("sb_write", UE, 0, 2): True}
        done = self.model.run(cycle=100, events=events)
        records = [record_fields(self.model.memory.read(STATUS + 8 * i, 8)) for i in range(3)]
        self.assertEqual([(r["pass"], r["iterations"], r["weight"], r["error"]) for r in records[:2]],
                         [(0, 0, 0xFFFF, block.ERR_LLR_READ), (0, 0, 0xFFFF, block.ERR_SB_READ)])
        self.assertEqual((records[2]["pass"], records[2]["error"]), (0, block.ERR_SB_WRITE))
        self.assertEqual((records[2]["iterations"], records[2]["weight"], records[2]["crc24b"]),
                         (reference["iterations"], reference["weight"], 1))
        for index in range(3):
            _, mask = self.model.records[(UE, 0)][index].pack()
            self.assertEqual(mask[1:], bytes([0xFF] * 7))
        self.assertEqual((done[0].error, done[0].passed, done[0].iterations),
                         (block.ERR_LLR_READ, 0, reference["iterations"]))
        self.assertEqual(done[0].pack()[1][12:16], bytes([0xFF] * 4))
        self.assertFalse(self.model.ues[UE].harq[4].valid)

    def test_never_decoded_blocks_combined_nothing(self):
        d = descriptor(bg2=0, zc=8, kp=168, filler=8, c=3, c_first=0, e_rest=216, tbcrc24=1, ncb=528, harq=7)
        tb, llrs = transmit_job(self.rng, d, sigma=3.0)
        post(self.model, d, llrs)
        self.model.run(cycle=100)
        self.assertTrue(self.model.ues[UE].harq[7].valid)

        again = dataclasses.replace(d, rv=2, llr_addr=LLR_BASE + 0x1000, status_addr=STATUS + 0x40, sw_tag=2)
        _, llrs2 = transmit_job(self.rng, again, sigma=3.0, tb=tb)
        post(self.model, again, llrs2)
        self.model.run(cycle=200, events={("llr_read", UE, 1, 0): True, ("sb_read", UE, 1, 1): True})
        records = [record_fields(self.model.memory.read(STATUS + 0x40 + 8 * i, 8)) for i in range(3)]
        self.assertEqual([r["combined"] for r in records], [0, 0, 1])
        for record in self.model.records[(UE, 1)]:
            self.assertEqual(record.pack()[1], bytes([0xFF] * block.RECORD_BYTES))
        self.assertFalse(self.model.ues[UE].harq[7].valid)

    def test_no_iteration_since_load_clears_flags(self):
        d = descriptor(bg2=0, zc=8, kp=168, filler=8, c=3, c_first=0, e_rest=216, tbcrc24=1, ncb=528, harq=9)
        tb, llrs = transmit_job(self.rng, d, sigma=1.0)
        post(self.model, d, llrs)
        self.model.run(cycle=100)

        # Clean LLRs, so the CRC24B of the channel's own decisions holds before any iteration
        again = dataclasses.replace(d, rv=2, llr_addr=LLR_BASE + 0x1000, status_addr=STATUS + 0x40, sw_tag=2)
        _, llrs2 = transmit_job(self.rng, again, sigma=1.0, tb=tb)
        post(self.model, again, llrs2)
        events = {("deadline", UE, 1, 0): 0, ("deadline", UE, 1, 1): 1, ("deadline", UE, 1, 2): "waiting"}
        done = self.model.run(cycle=200, events=events)
        records = [record_fields(self.model.memory.read(STATUS + 0x40 + 8 * i, 8)) for i in range(3)]
        self.assertEqual(self.model.memory.read(STATUS + 0x40, 1), bytes(1))
        self.assertEqual((records[0]["iterations"], records[0]["weight"], records[0]["error"]),
                         (0, 0xFFFF, block.ERR_DEADLINE))
        self.assertEqual((records[1]["iterations"], records[1]["combined"]), (1, 1))
        self.assertEqual(records[2]["combined"], 0)
        self.assertEqual(done[0].error, block.ERR_DEADLINE)
        self.assertEqual(self.model.read_reg(0x58)[0], 3)

        # The flush flag stays on a record with no iteration
        post(self.model, dataclasses.replace(d, status_addr=STATUS + 0x80, sw_tag=3), llrs)
        self.model.run(cycle=250)
        reshaped = dataclasses.replace(again, ncb=520, status_addr=STATUS + 0xC0, sw_tag=4)
        post(self.model, reshaped, llrs2)
        self.model.run(cycle=300, events={("deadline", UE, 3, 0): 0, ("deadline", UE, 3, 1): "loading",
                                          ("deadline", UE, 3, 2): "waiting"})
        flags = self.model.memory.read(STATUS + 0xC0, 24)[0::8]
        self.assertEqual(flags, bytes([0x08] * 3))

    def test_reload_stopped_before_iteration(self):
        model = block.Block("small")
        configure(model)
        model.write_reg(ue_reg(0x04), 1 << 16)
        d = descriptor(harq=3, iter_cap=4)
        tb, llrs = transmit_job(self.rng, d, sigma=30.0)
        post(model, d, llrs)
        model.run(cycle=100)
        again = dataclasses.replace(d, rv=2, llr_addr=LLR_BASE + 0x1000, status_addr=STATUS + 0x40, sw_tag=2)
        _, llrs2 = transmit_job(self.rng, again, sigma=30.0, tb=tb)
        post(model, again, llrs2)
        model.run(cycle=200, events={("deadline", UE, 1, 0): 0, ("reload", UE, 1, 0): True})
        record = record_fields(model.memory.read(STATUS + 0x40, 8))
        self.assertEqual(model.memory.read(STATUS + 0x40, 1), bytes(1))
        self.assertEqual((record["iterations"], record["weight"], record["error"]), (0, 0xFFFF, block.ERR_DEADLINE))
        self.assertEqual(model.reload_variants, [])

    def test_deadline_in_read_only_pass(self):
        d = descriptor(iter_cap=3, harq=6)
        _, llrs = transmit_job(self.rng, d, sigma=40.0)
        shape = load.CodeShape(2, 16, 144, 800)
        l_new = load.fill_end(shape, 0, 600)
        layers = load.layer_count(2, 16, l_new)
        staged = load.stage(shape, 0, load.scale(np.frombuffer(llrs, dtype=np.int8), 0), 2)
        app = load.app_columns(shape, load.combine(np.zeros(0, np.int8), staged, 0, l_new), l_new, layers)
        full = decoder.decode(app, 2, 16, layers, 3)
        self.assertFalse(full.terminated)
        third = sum(layer.weight for layer in full.trace if layer.iteration == 3)
        self.assertNotEqual(third, full.weight)

        post(self.model, d, llrs)
        done = self.model.run(cycle=100, events={("deadline", UE, 0, 0): 3 * layers + 2})
        record = record_fields(self.model.memory.read(STATUS, 8))
        self.assertEqual((record["pass"], record["iterations"], record["weight"], record["error"]),
                         (0, 3, third, block.ERR_DEADLINE))
        self.assertEqual(done[0].error, block.ERR_DEADLINE)
        self.assertFalse(self.model.ues[UE].harq[6].valid)

    def test_cap_flip_case(self):
        case = json.loads((HERE.parent / "tests" / "cases" / "ldpc_cap_flip.json").read_text())
        d = descriptor(zc=case["zc"], bg2=case["graph"] - 1, kp=case["kp"], filler=case["filler"], ncb=case["ncb"],
                       qm=case["qm"], e_rest=case["e"], iter_cap=case["iter_cap"], tbcrc24=case["tbcrc24"])
        post(self.model, d, bytes.fromhex(case["llr_hex"]))
        done = self.model.run(cycle=100)
        record = record_fields(self.model.memory.read(STATUS, 8))
        self.assertEqual((record["pass"], record["iterations"], record["weight"]),
                         (0, case["iter_cap"], case["expected"]["weight"]))
        self.assertEqual(done[0].error, block.ERR_CB_FAIL)
        self.assertNotEqual(self.model.memory.read(OUT, case["kp"] // 8).hex(), case["payload_hex"])


class ValidationTest(unittest.TestCase):
    def setUp(self):
        self.model = block.Block("large")
        configure(self.model)

    def outside_ring(self):
        ring_end = CPL_BASE + block.CPL_BYTES * self.model.ues[UE].regs["cpl_size"]
        return [address for address, (data, _) in self.model.expected.regions().items()
                if address < CPL_BASE or address + len(data) > ring_end]

    def reject(self, d, cycle=100, events=None):
        before = [dataclasses.replace(entry) for entry in self.model.ues[UE].harq]
        post(self.model, d)
        done = self.model.run(cycle=cycle, events=events)
        acknowledge(self.model)
        self.assertTrue(done[0].rejected)
        self.assertEqual(self.model.ues[UE].harq, before)
        self.assertEqual(self.outside_ring(), [])
        data, _ = self.model.expected.regions()[CPL_BASE]
        offset = block.CPL_BYTES * done[0].index
        self.assertEqual(data[offset:offset + block.CPL_BYTES], done[0].pack()[0])
        return done[0].error

    def test_rules_in_order(self):
        cases = [
            (dict(zc=17), block.ERR_GRAPH),
            (dict(kp=150), block.ERR_GRAPH),
            (dict(zc=17, c=0), block.ERR_GRAPH),
            (dict(c=0), block.ERR_SIZE),
            (dict(c=153), block.ERR_SIZE),
            (dict(c_first=2), block.ERR_SIZE),
            (dict(kp=140, filler=20), block.ERR_SIZE),
            (dict(c=2, e_rest=600), block.ERR_SIZE),
            (dict(kp=24, filler=136, c=2, tbcrc24=1), block.ERR_GRAPH),
            (dict(zc=8, kp=24, filler=56, c=2, tbcrc24=1), block.ERR_SIZE),
            (dict(qm=3), block.ERR_RATE),
            (dict(layers=0), block.ERR_RATE),
            (dict(layers=5), block.ERR_RATE),
            (dict(ncb=801), block.ERR_RATE),
            (dict(ncb=12 * 16 - 1), block.ERR_RATE),
            (dict(e_rest=602, layers=4), block.ERR_RATE),
            (dict(c_first=1, e_first=0), block.ERR_RATE),
            (dict(qm=3, iter_cap=0), block.ERR_RATE),
            (dict(iter_cap=0), block.ERR_ITER),
            (dict(iter_cap=0, sb_offset=16), block.ERR_ITER),
            (dict(sb_offset=16), block.ERR_SB_RANGE),
            (dict(sb_offset=SB_LIMIT - SB_BASE - 800 + 32), block.ERR_SB_RANGE),
            (dict(status_addr=STATUS + 4), block.ERR_RESULT_RANGE),
            (dict(out_addr=RES_LIMIT - 17), block.ERR_RESULT_RANGE),
            (dict(status_addr=RES_BASE - 8), block.ERR_RESULT_RANGE),
            (dict(status_addr=STATUS + 4, deadline=50), block.ERR_RESULT_RANGE),
            (dict(deadline=100), block.ERR_DEADLINE_RANGE),
            (dict(deadline=100 + block.HORIZON_RESET + 1), block.ERR_DEADLINE_RANGE),
        ]
        for fields, code in cases:
            with self.subTest(fields=fields):
                self.assertEqual(self.reject(descriptor(**fields)), code)
        self.assertEqual(self.model.read_reg(0x44)[0], len(cases))
        self.assertEqual(self.model.read_reg(block.REG_IRQ_STATUS)[0] & 0x8, 0x8)
        self.assertEqual(self.model.read_reg(0x4C)[0], 0)

    def test_limits_that_pass(self):
        fine = [dict(ncb=12 * 16), dict(out_addr=RES_LIMIT - 18, status_addr=RES_LIMIT - 8),
                dict(sb_offset=SB_LIMIT - SB_BASE - 800), dict(deadline=100 + block.HORIZON_RESET),
                dict(deadline=(100 - 5) & 0xFFFFFFFF, sw_tag=7)]
        for fields in fine[:4]:
            post(self.model, descriptor(**fields))
            done = self.model.run(cycle=100, events={("open", UE, self.model.ues[UE].fetched): []})
            acknowledge(self.model)
            self.assertFalse(done[0].rejected, fields)
        post(self.model, descriptor(deadline=(1 << 32) - 10))
        self.assertFalse(self.model.run(cycle=(1 << 32) - 20, events={("open", UE, 4): []})[0].rejected)
        post(self.model, descriptor(deadline=5))
        self.assertFalse(self.model.run(cycle=(1 << 32) - 20, events={("open", UE, 5): [4]})[0].rejected)

    def test_smallest_code_block_size(self):
        # K' of 2 Zc is the smallest accepted; one byte less is a GRAPH error though P is legal
        cases = [
            (dict(zc=8, kp=16, filler=64, ncb=400), False),
            (dict(zc=8, kp=8, filler=72, ncb=400), True),
            (dict(zc=20, bg2=0, kp=40, filler=400, c=2, tbcrc24=1, ncb=1320), False),
            (dict(zc=20, bg2=0, kp=32, filler=408, c=2, tbcrc24=1, ncb=1320), True),
        ]
        for fields, rejected in cases:
            with self.subTest(fields=fields):
                post(self.model, descriptor(**fields))
                done = self.model.run(cycle=100, events={("open", UE, self.model.ues[UE].fetched): []})
                acknowledge(self.model)
                if rejected:
                    self.assertEqual((done[0].rejected, done[0].error), (True, block.ERR_GRAPH))
                else:
                    self.assertFalse(done[0].rejected)

    def test_descriptor_read_error(self):
        post(self.model, descriptor())
        done = self.model.run(cycle=100, events={("desc_read", UE, 0): True})
        self.assertEqual((done[0].rejected, done[0].error), (True, block.ERR_DESC_READ))
        _, mask = done[0].pack()
        self.assertEqual(mask[0:4], bytes(4))

    def test_deadline_before_open_job(self):
        post(self.model, descriptor(deadline=5000))
        post(self.model, descriptor(deadline=4000, sw_tag=2))
        post(self.model, descriptor(deadline=4000, sw_tag=3))
        done = self.model.run(cycle=100, events={("open", UE, 2): []})
        self.assertEqual([c.rejected for c in done], [False, True, False])
        self.assertEqual(done[1].error, block.ERR_DEADLINE_RANGE)


class RingTest(unittest.TestCase):
    def test_completion_room_and_phase(self):
        model = block.Block("small")
        configure(model, desc_size=8, cpl_size=3)
        for slot in range(5):
            post(model, descriptor(sw_tag=slot, deadline=1000 + slot), slot=slot)
        # A ring of three holds two unread entries
        self.assertEqual(len(model.run(cycle=100)), 2)
        self.assertEqual(len(model.run(cycle=100)), 0)
        for read in (1, 2, 0):
            model.write_reg(ue_reg(0x30), read)
            self.assertEqual(len(model.run(cycle=100)), 1)
        phases = [(c.index, c.phase, c.slot) for c in model.completions]
        self.assertEqual(phases, [(0, 1, 0), (1, 1, 1), (2, 1, 2), (0, 0, 3), (1, 0, 4)])
        entry = completion_fields(model.memory.read(CPL_BASE, 32))
        self.assertEqual((entry["phase"], entry["tag"], entry["slot"]), (0, 3, 3))
        self.assertEqual(model.read_reg(ue_reg(0x18))[0], 5)
        self.assertEqual(model.read_reg(ue_reg(0x2C))[0], 2)

    def test_completion_write_error(self):
        model = block.Block("small")
        configure(model)
        post(model, descriptor())
        model.run(cycle=100, events={("cpl_write", UE, 0): True})
        self.assertEqual(model.read_reg(block.REG_CPL_ERR)[0], 1 | UE << 8)
        self.assertEqual(model.read_reg(ue_reg(0x2C))[0], 1)
        model.write_reg(block.REG_IRQ_STATUS, 0x2)
        self.assertEqual(model.read_reg(block.REG_CPL_ERR)[0], 0)
        _, mask = model.expected.regions()[CPL_BASE]
        self.assertEqual(mask, bytes(32))


class RegisterTest(unittest.TestCase):
    def test_fixed_and_ring_rules(self):
        model = block.Block("large")
        self.assertEqual(model.read_reg(block.REG_ID)[0], 0x4C590100)
        self.assertEqual(model.read_reg(block.REG_BUILD)[0], 384 | 4 << 16 | 2 << 20 | 64 << 24)
        self.assertEqual(block.Block("small").read_reg(block.REG_BUILD)[0], 96 | 2 << 16 | 1 << 20 | 16 << 24)
        self.assertEqual(block.Block("large_one").read_reg(block.REG_BUILD)[0], 384 | 4 << 16 | 1 << 20 | 64 << 24)
        self.assertEqual(model.read_reg(block.REG_HORIZON)[0], block.HORIZON_RESET)
        self.assertEqual(model.read_reg(block.REG_STATUS)[0], 1)

        # Counters of the second slice, timing-dependent where present, an unused address where not
        self.assertEqual(model.read_reg(0x7C), (0, 0))
        for build in ("small", "large_one"):
            self.assertEqual(block.Block(build).read_reg(0x7C), (0, 0xFFFFFFFF))
        self.assertEqual(block.Block("large").read_reg(0x88), (0, 0xFFFFFFFF))

        model.write_reg(ue_reg(0x08), 0x12345)
        self.assertEqual(model.read_reg(ue_reg(0x08))[0], 0x12340)
        model.write_reg(ue_reg(0x10), 4)
        model.write_reg(ue_reg(0x14), 4)
        self.assertEqual(model.read_reg(ue_reg(0x14))[0], 0)
        model.write_reg(ue_reg(0x14), 3)
        self.assertEqual(model.read_reg(ue_reg(0x14))[0], 3)
        model.write_reg(ue_reg(0x00), 1)
        model.write_reg(ue_reg(0x10), 6)
        self.assertEqual(model.read_reg(ue_reg(0x10))[0], 4)
        model.write_reg(ue_reg(0x04), 0xFFFFFFFF, strobe=0x1)
        self.assertEqual(model.read_reg(ue_reg(0x04))[0], 0x07)

        model.write_reg(block.REG_IRQ_ENABLE, 0xFF)
        self.assertEqual(model.read_reg(block.REG_IRQ_ENABLE)[0], 0x1F)
        self.assertFalse(model.irq())

    def test_ring_sizes_below_two(self):
        model = block.Block("small")
        configure(model, desc_size=8, cpl_size=0)
        post(model, descriptor())
        # A UE with a completion ring below two entries fetches nothing
        self.assertEqual(model.run(cycle=100), [])
        model.write_reg(ue_reg(0x00), 0)
        for offset in (0x10, 0x28):
            for value in (1, 0, 0x10000):
                model.write_reg(ue_reg(offset), value)
        self.assertEqual(model.read_reg(ue_reg(0x10))[0], 8)
        self.assertEqual(model.read_reg(ue_reg(0x28))[0], 0)
        model.write_reg(ue_reg(0x28), 2)
        model.write_reg(ue_reg(0x00), 1)
        self.assertEqual(len(model.run(cycle=100)), 1)


if __name__ == "__main__":
    unittest.main()

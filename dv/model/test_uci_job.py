"""Jobs with UCI through the block model: decoding, the UCI area, UCI complete and the UCI error outcomes."""

import dataclasses
import pathlib
import struct
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import block, load, transmit, uci  # noqa: E402

UE = 1
DESC_BASE, CPL_BASE = 0x10000, 0x20000
SB_BASE, SB_LIMIT = 0x100000, 0x200000
RES_BASE, RES_LIMIT = 0x300000, 0x400000
OUT, STATUS, UCI_OUT = 0x300000, 0x380000, 0x3C0000
LLR_BASE, RECORD_BASE = 0x500000, 0x600000
# The grid starts 12 bytes into a beat, so that beat edges fall inside REs
GRID_PHASE = 12

# Q -> (Qm, layers)
SHAPES = {1: (1, 1), 2: (2, 1), 6: (6, 1), 18: (6, 3), 24: (8, 3), 32: (8, 4)}
AMPLITUDE = 10
SNR_DB = 20


def record(data_res, dmrs, hopping=False, small_ack=False, reserved=(0, 0), ack=(0, 0), csi1=(0, 0), csi2=(0, 0)):
    res = list(data_res) + [0] * (uci.SYMBOLS_MAX - len(data_res))
    return uci.UciRecord(len(data_res), hopping, small_ack, sum(1 << l for l in dmrs), res, list(reserved), list(ack),
                         list(csi1), list(csi2), UCI_OUT)


# Symbol 0 carries DMRS, and its data REs (UL-SCH only) are sized per job to fit the code blocks
RECORDS = {
    "harq_ack": record([0, 12, 12, 12], [0], reserved=(7, 0), csi2=(3, 0)),
    "small_ack": record([0, 12, 12, 12], [0], small_ack=True, reserved=(6, 0), ack=(4, 0), csi1=(5, 0), csi2=(3, 0)),
    "csi1": record([0, 8, 8], [0], csi1=(16, 0)),
    "csi1_csi2": record([0, 10, 10, 10], [0], csi1=(7, 0), csi2=(9, 0)),
    "hopping": record([0, 8, 8, 0, 8, 8], [0, 3], hopping=True, reserved=(3, 2), csi1=(4, 3), csi2=(3, 5)),
    "hop_spill": record([0, 4, 12, 12], [0, 2], hopping=True, csi1=(5, 5), csi2=(3, 2)),
    "reserved_spill": record([0, 3, 6, 6, 6], [0, 2], hopping=True, small_ack=True, reserved=(4, 2), ack=(4, 1),
                             csi1=(3, 2), csi2=(2, 0)),
}


def ue_reg(offset):
    return block.UE_BASE + block.UE_STRIDE * UE + offset


@dataclasses.dataclass
class Job:
    desc: block.Descriptor
    record: uci.UciRecord
    tb: transmit.TransportBlock
    grid: transmit.UciGrid
    scale: int

    @property
    def q(self):
        return self.desc.layers * self.desc.qm

    @property
    def area(self):
        return uci.output_bytes(self.record, self.q)

    def ranges(self):
        return uci.block_ranges(self.record, self.q, uci.e_list(self.desc), self.desc.llr_addr)

    def loaded_area(self):
        """UCI area of a clean load, built from where the grid put each UCI bit."""
        grid = load.scale(np.frombuffer(self.grid.llrs, dtype=np.int8), self.scale)
        sources = self.grid.sources
        return np.where(sources >= 0, grid[np.maximum(sources, 0)], 0).astype(np.int8)


def make_job(rng, name, q, blocks=2, scale=0, first_symbol=None, **fields):
    """A job of the record with symbol 0 sized so that every code block takes about 360 LLRs, unless given."""
    found = dataclasses.replace(RECORDS[name], data_res=list(RECORDS[name].data_res))
    others = uci.ulsch_res(found)
    per_block = max(-(-others // blocks), -(-360 // q))
    found.data_res[0] = blocks * per_block + 1 - others if first_symbol is None else first_symbol
    qm, layers = SHAPES[q]
    total = uci.ulsch_res(found)
    base = dict(zc=16, bg2=1, rv=0, qm=qm, layers=layers, tbcrc24=int(blocks > 1), kp=144, filler=16, c=blocks,
                c_first=blocks - total % blocks, harq=0, ndi=0, iter_cap=8, ncb=800, e_first=q * (total // blocks),
                e_rest=q * -(-total // blocks), deadline=100000, sw_tag=0x55, sb_offset=0,
                llr_addr=LLR_BASE + GRID_PHASE, out_addr=OUT, status_addr=STATUS, uci_present=1, uci_addr=RECORD_BASE)
    base.update(fields)
    d = block.Descriptor(**base)
    tb = transmit.transport_block(rng, d.graph, d.zc, d.kp, d.c, d.tbcrc24)
    level = AMPLITUDE << scale
    grid = transmit.uci_grid(rng, d, found, tb.codewords, level, level / 10 ** (SNR_DB / 20))
    return Job(d, found, tb, grid, scale)


def new_model(scale=0, form=0):
    model = block.Block("small", uci_counter=True)
    settings = {0x04: scale | form << 16, 0x08: DESC_BASE, 0x10: 8, 0x20: CPL_BASE, 0x28: 8, 0x38: SB_BASE,
                0x40: SB_LIMIT, 0x48: RES_BASE, 0x50: RES_LIMIT}
    for offset, value in settings.items():
        model.write_reg(ue_reg(offset), value)
    model.write_reg(ue_reg(0x00), 1)
    model.write_reg(block.REG_CTRL, 1)
    return model


def run(model, job, events=None, slot=None):
    slot = model.ues[UE].regs["desc_prod"] if slot is None else slot
    model.memory.write(job.desc.llr_addr, job.grid.llrs)
    model.memory.write(RECORD_BASE, uci.pack_record(job.record))
    model.memory.write(DESC_BASE + block.DESC_BYTES * slot, block.pack_descriptor(job.desc))
    model.write_reg(ue_reg(0x14), (slot + 1) % 8)
    done = model.run(cycle=100, events=events)
    model.write_reg(ue_reg(0x30), model.ues[UE].regs["cpl_idx"])
    return done[0]


def statuses(model, job):
    found = []
    for index in range(job.desc.c):
        flags, _, _, error, _, _ = struct.unpack("<BBHBBH", model.memory.read(job.desc.status_addr + 8 * index, 8))
        found.append((flags & 1, error))
    return found


def word1(completion):
    data, mask = completion.pack()
    return struct.unpack("<8I", data)[1], struct.unpack("<8I", mask)[1]


class Decoding(unittest.TestCase):
    def check_clean(self, job, model, completion):
        desc = job.desc
        self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * desc.c)
        payload = desc.payload_bits // 8
        for index, bits in enumerate(job.tb.payloads):
            self.assertEqual(model.memory.read(desc.out_addr + index * payload, payload), np.packbits(bits).tobytes())
        self.assertEqual((completion.error, completion.tb_pass, completion.passed), (block.ERR_NONE, True, desc.c))

        # The area holds the grid's UCI LLRs, and their signs give back the UCI coded bits
        expected = job.loaded_area()
        self.assertEqual(len(expected), job.area)
        self.assertEqual(model.memory.read(UCI_OUT, job.area), expected.tobytes())
        self.assertEqual(model.expected.data.read(UCI_OUT, job.area), expected.tobytes())
        self.assertEqual(model.expected.mask.read(UCI_OUT, job.area), bytes([0xFF]) * job.area)
        sent = job.grid.sources >= 0
        np.testing.assert_array_equal(expected[sent] < 0, job.grid.uci_bits[sent] == 1)
        self.assertTrue(np.all(expected[~sent] == 0))
        touched = model.expected.touched
        self.assertEqual(touched.read(UCI_OUT - 1, 1) + touched.read(UCI_OUT + job.area, 1), bytes(2))

        value, mask = word1(completion)
        self.assertEqual((value >> 4 & 3, mask >> 4 & 3), (3, 3))
        self.assertEqual(model.read_reg(0x88)[0], 0)

    def test_each_record(self):
        rng = np.random.default_rng(5)
        for name, q in (("harq_ack", 2), ("small_ack", 6), ("csi1", 18), ("csi1_csi2", 24), ("hopping", 32),
                        ("hop_spill", 2), ("reserved_spill", 6)):
            with self.subTest(record=name, q=q):
                job = make_job(rng, name, q)
                model = new_model()
                self.check_clean(job, model, run(model, job))

    def test_each_q(self):
        rng = np.random.default_rng(6)
        for q in SHAPES:
            with self.subTest(q=q):
                job = make_job(rng, "small_ack", q, blocks=3)
                model = new_model()
                self.check_clean(job, model, run(model, job))

    def test_labels_of_the_records(self):
        # Each record shows what it is there for
        labels = {name: {label for row in uci.place(found) for label in row} - {uci.ULSCH}
                  for name, found in RECORDS.items()}
        self.assertEqual(labels["small_ack"], {uci.ACK_ON_ULSCH, uci.ACK_ON_CSI2, uci.CSI1, uci.CSI2})
        self.assertEqual(labels["harq_ack"], {uci.ACK, uci.CSI2})
        self.assertEqual(labels["csi1"], {uci.CSI1})
        self.assertEqual(labels["csi1_csi2"], {uci.CSI1, uci.CSI2})
        self.assertEqual(labels["hopping"], {uci.ACK, uci.CSI1, uci.CSI2})

    def test_scale_shift(self):
        # The snapshot's shift scales UCI LLRs as it does UL-SCH LLRs
        job = make_job(np.random.default_rng(7), "hopping", 6, scale=2)
        model = new_model(scale=2)
        self.check_clean(job, model, run(model, job))
        raw = np.frombuffer(job.grid.llrs, dtype=np.int8)
        self.assertTrue(np.abs(raw).max() > load.CH_MAX)


class Errors(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(9)

    def beats(self, job, kind):
        """(code block, beat) pairs of one kind of beat in the first loads."""
        found = []
        ranges = job.ranges()
        for item in ranges:
            ulsch_only = item.ulsch_beats - item.uci_beats
            mixed = item.ulsch_beats & item.uci_beats
            last = max(item.ulsch_beats, default=-1)
            trailing = {beat for beat in item.uci_only_beats if beat > last}
            if item.block != len(ranges) - 1:
                trailing = set()
            chosen = {"ulsch": ulsch_only, "mixed": mixed, "uci": item.uci_only_beats - trailing,
                      "trailing": trailing}[kind]
            found += [(item.block, beat) for beat in sorted(chosen)]
        self.assertTrue(found, kind)
        return found

    def zeroed(self, job, block_index, beat):
        """Clean area with the UCI bytes of one failed read set to zero."""
        expected = job.loaded_area()
        item = job.ranges()[block_index]
        sources = job.grid.sources
        hit = (sources >= item.start) & (sources < item.end) & ((sources + GRID_PHASE) // 32 == beat)
        self.assertTrue(hit.any())
        expected[hit] = 0
        return expected

    def check_area(self, model, expected, unknown=()):
        self.assertEqual(model.memory.read(UCI_OUT, len(expected)), expected.tobytes())
        mask = np.full(len(expected), 0xFF, dtype=np.uint8)
        for first, end in unknown:
            mask[first:end] = 0
        data = np.frombuffer(model.expected.data.read(UCI_OUT, len(expected)), dtype=np.int8)
        self.assertEqual(model.expected.mask.read(UCI_OUT, len(expected)), mask.tobytes())
        np.testing.assert_array_equal(data[mask == 0xFF], expected[mask == 0xFF])

    def read_error(self, name, q, kind, pick=0):
        job = make_job(self.rng, name, q)
        where = self.beats(job, kind)[pick]
        model = new_model()
        completion = run(model, job, {("llr_beats", UE, 0, where[0]): [where[1]]})
        return job, where, model, completion

    def test_uci_only_beat(self):
        for name, q in (("small_ack", 6), ("hopping", 18), ("harq_ack", 32)):
            with self.subTest(record=name, q=q):
                job, (index, beat), model, completion = self.read_error(name, q, "uci")
                self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * job.desc.c)
                self.assertEqual((completion.error, completion.tb_pass), (block.ERR_NONE, True))
                self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
                self.check_area(model, self.zeroed(job, index, beat))
                self.assertEqual(model.read_reg(block.REG_IRQ_STATUS)[0] & 0x14, 0)
                self.assertEqual(model.read_reg(0x60), (0, 0xFFFFFFFF))
                self.assertEqual(model.read_reg(0x88), (1, 0xFFFFFFFF))

    def test_trailing_uci(self):
        # CSI part 1 fills the last two symbols, after every UL-SCH RE
        job, (index, beat), model, completion = self.read_error("csi1", 6, "trailing")
        self.assertEqual(index, job.desc.c - 1)
        self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * job.desc.c)
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
        self.check_area(model, self.zeroed(job, index, beat))
        self.assertEqual(model.read_reg(0x88)[0], 1)

    def test_mixed_beat(self):
        for name, q in (("small_ack", 2), ("csi1_csi2", 18)):
            with self.subTest(record=name, q=q):
                job, (index, beat), model, completion = self.read_error(name, q, "mixed")
                expected = [(1, block.ERR_NONE)] * job.desc.c
                expected[index] = (0, block.ERR_LLR_READ)
                self.assertEqual(statuses(model, job), expected)
                self.assertEqual((completion.error, completion.tb_pass), (block.ERR_LLR_READ, False))
                self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
                self.check_area(model, self.zeroed(job, index, beat))
                self.assertEqual(model.read_reg(block.REG_IRQ_STATUS)[0] & 0x10, 0x10)
                self.assertEqual(model.read_reg(0x88)[0], 1)

    def test_ulsch_only_beat(self):
        job, (index, beat), model, completion = self.read_error("harq_ack", 2, "ulsch")
        self.assertEqual(statuses(model, job)[index], (0, block.ERR_LLR_READ))
        self.assertEqual(completion.error, block.ERR_LLR_READ)
        self.assertEqual(word1(completion)[0] >> 4 & 3, 3)
        self.check_area(model, job.loaded_area())
        self.assertEqual(model.read_reg(0x88)[0], 0)

    def test_shared_beat_acts_on_the_reader(self):
        # Block 0 takes all of symbol 0, so block 1 starts with HARQ-ACK in the beat where block 0 ends
        job = make_job(self.rng, "harq_ack", 24, first_symbol=26)
        first, second = job.ranges()
        shared = set(first.beats) & set(second.beats) & second.uci_only_beats
        self.assertEqual(len(shared), 1)
        beat = shared.pop()
        self.assertIn(beat, first.ulsch_beats)
        model = new_model()
        completion = run(model, job, {("llr_beats", UE, 0, 1): [beat]})
        self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * 2)
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
        self.check_area(model, self.zeroed(job, 1, beat))

    def test_beat_outside_the_range(self):
        job = make_job(self.rng, "harq_ack", 2)
        beyond = job.ranges()[0].beats.stop + 1
        with self.assertRaises(ValueError):
            run(new_model(), job, {("llr_beats", UE, 0, 0): [beyond]})

    def test_uci_write_error(self):
        job = make_job(self.rng, "hopping", 2)
        model = new_model()
        completion = run(model, job, {("uci_write", UE, 0): True})
        self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * job.desc.c)
        self.assertEqual((completion.error, completion.tb_pass), (block.ERR_NONE, True))
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
        self.assertEqual(model.read_reg(block.REG_IRQ_STATUS)[0] & 0x14, 0x4)
        self.assertEqual(model.read_reg(0x60), (0, 0xFFFFFFFF))
        self.assertEqual(model.read_reg(0x88)[0], 1)
        self.check_area(model, job.loaded_area(), [(0, job.area)])

    def test_block_never_loaded(self):
        # Block 0 ends inside symbol 2, so each block's range holds some of the UCI
        job = make_job(self.rng, "hopping", 32, first_symbol=6)
        model = new_model()
        last = job.desc.c - 1
        completion = run(model, job, {("deadline", UE, 0, last): "waiting"})
        self.assertEqual(statuses(model, job), [(1, block.ERR_NONE)] * last + [(0, block.ERR_DEADLINE)])
        self.assertEqual(completion.error, block.ERR_DEADLINE)
        self.assertEqual(word1(completion)[1] >> 4 & 3, 3)
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
        self.assertEqual(model.read_reg(0x88)[0], 1)

        # Bytes of the last range may or may not be written, the others hold their value
        item = job.ranges()[last]
        sources = job.grid.sources
        owned = (sources >= item.start) & (sources < item.end)
        owned |= (sources < 0) & np.repeat(np.array(uci.output_owners(job.record, job.q, uci.e_list(job.desc),
                                                                      job.desc.llr_addr)) == last, job.q)
        self.assertTrue(owned.any() and not owned.all())
        mask = np.frombuffer(model.expected.mask.read(UCI_OUT, job.area), dtype=np.uint8)
        np.testing.assert_array_equal(mask == 0, owned)
        expected = job.loaded_area()
        data = np.frombuffer(model.expected.data.read(UCI_OUT, job.area), dtype=np.int8)
        np.testing.assert_array_equal(data[~owned], expected[~owned])

    def test_block_without_uci_never_loaded(self):
        # Block 0 runs past the UCI of symbol 1, so the last range holds UL-SCH alone, and UCI complete still clears
        job = make_job(self.rng, "harq_ack", 18, first_symbol=20)
        owners = uci.output_owners(job.record, job.q, uci.e_list(job.desc), job.desc.llr_addr)
        self.assertEqual(set(owners), {0})
        model = new_model()
        completion = run(model, job, {("deadline", UE, 0, 1): "waiting"})
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)
        self.check_area(model, job.loaded_area())

    def test_nothing_loads_behind_a_block_that_never_did(self):
        job = make_job(self.rng, "harq_ack", 2)
        with self.assertRaises(ValueError):
            run(new_model(), job, {("deadline", UE, 0, 0): "waiting"})

    def test_stopped_load(self):
        # A load stopped by the deadline may or may not have read its whole range
        job = make_job(self.rng, "small_ack", 2)
        model = new_model()
        completion = run(model, job, {("deadline", UE, 0, 1): "loading", ("deadline", UE, 0, 0): 2})
        value, mask = word1(completion)
        self.assertEqual((value >> 4 & 1, mask >> 4 & 3), (1, 1))
        self.assertIn("uci_incomplete", model.masked_counters)
        self.assertEqual(model.read_reg(0x88)[1], 0)

        # With a UCI write error as well the bit is clear either way
        model = new_model()
        completion = run(model, job, {("deadline", UE, 0, 1): "loading", ("uci_write", UE, 0): True})
        self.assertEqual(word1(completion)[1] >> 4 & 3, 3)
        self.assertEqual(word1(completion)[0] >> 4 & 3, 1)

    def test_stop_at_an_open_point(self):
        # "stopped" leaves open whether the stop came in the load or in decoding: each record's iteration count
        # and weight, the job's iteration count, UCI complete and the bytes of every block's range
        job = make_job(self.rng, "small_ack", 2)
        model = new_model()
        completion = run(model, job, {("deadline", UE, 0, 0): "stopped", ("deadline", UE, 0, 1): "stopped"})
        self.assertEqual(statuses(model, job), [(0, block.ERR_DEADLINE), (0, block.ERR_DEADLINE)])
        for index in range(job.desc.c):
            address = job.desc.status_addr + block.RECORD_BYTES * index
            self.assertEqual(model.expected.mask.read(address, block.RECORD_BYTES), bytes([0xFF]) + bytes(3) +
                             bytes([0xFF] * 4))
        data, mask = completion.pack()
        self.assertEqual(struct.unpack("<8I", mask)[3], 0)
        self.assertEqual(word1(completion)[1] >> 4 & 3, 1)
        self.assertEqual(model.expected.mask.read(UCI_OUT, job.area), bytes(job.area))

        # A retransmission combines, and a stop in decoding would show that in its flags, which the event
        # can't cover
        model = new_model()
        run(model, job)
        with self.assertRaises(ValueError):
            run(model, job, {("deadline", UE, 1, 0): "stopped", ("deadline", UE, 1, 1): "stopped"}, slot=1)

    def test_reload_from_llrs(self):
        # A 4-bit job of new data reads its LLRs again after an eviction, and an error there fails the block alone
        job = make_job(self.rng, "small_ack", 6)
        model = new_model(form=load.FORMAT_4)
        completion = run(model, job, {("llr_read", UE, 0, 0): True})
        self.assertEqual(statuses(model, job), [(0, block.ERR_LLR_READ), (1, block.ERR_NONE)])
        self.assertEqual(word1(completion)[0] >> 4 & 3, 3)
        self.check_area(model, job.loaded_area())
        # The first load wrote the soft buffer, and the reload may or may not rewrite it
        expected = model.expected
        self.assertEqual((expected.touched.read(SB_BASE, 1), expected.mask.read(SB_BASE, 1)), (b"\x01", b"\x00"))

        # An 8-bit job reloads from its soft buffer, which reads no LLRs
        with self.assertRaises(ValueError):
            run(new_model(), job, {("llr_read", UE, 0, 0): True})

    def test_reloaded_retransmission_writes_no_uci(self):
        # A 4-bit retransmission may be evicted and reloaded from its soft buffer: only its decode is left open
        job = make_job(self.rng, "hopping", 2)
        model = new_model(form=load.FORMAT_4)
        run(model, job)
        again = dataclasses.replace(job, desc=dataclasses.replace(job.desc, rv=2, sw_tag=0x66))
        again.grid = transmit.uci_grid(self.rng, again.desc, job.record, job.tb.codewords, AMPLITUDE,
                                       AMPLITUDE / 10 ** (SNR_DB / 20))
        completion = run(model, again, {("reload", UE, 1, 0): True})
        self.assertEqual(word1(completion)[0] >> 4 & 3, 3)
        self.check_area(model, again.loaded_area())
        touched = [address for _, address, _, _ in model.reload_variants]
        self.assertFalse(any(UCI_OUT <= address < UCI_OUT + again.area for address in touched))


class Counter(unittest.TestCase):
    def test_register_view(self):
        # The model counts in every build, and shows 0x0088 only where asked
        job = make_job(np.random.default_rng(10), "csi1", 2)
        hidden, shown = block.Block("small"), new_model()
        self.assertNotIn(0x88, hidden.counter_map)
        for model in (hidden, shown):
            for offset, value in ((0x08, DESC_BASE), (0x10, 8), (0x20, CPL_BASE), (0x28, 8), (0x38, SB_BASE),
                                  (0x40, SB_LIMIT), (0x48, RES_BASE), (0x50, RES_LIMIT), (0x00, 1)):
                model.write_reg(ue_reg(offset), value)
            model.write_reg(block.REG_CTRL, 1)
            run(model, job, {("uci_write", UE, 0): True})
            run(model, job, {("uci_write", UE, 1): True}, slot=1)
            self.assertEqual(model.counters["uci_incomplete"], 2)
        self.assertEqual(hidden.read_reg(0x88), (0, 0xFFFFFFFF))
        self.assertNotIn(0x88, hidden.register_expectations())
        self.assertEqual(shown.read_reg(0x88), (2, 0xFFFFFFFF))
        shown.write_reg(0x88, 0x1234)
        self.assertEqual(shown.read_reg(0x88), (0, 0xFFFFFFFF))

        # A clean job and a job without UCI leave it alone
        run(shown, job, slot=2)
        plain = dataclasses.replace(job.desc, uci_present=0, uci_addr=0)
        shown.memory.write(DESC_BASE + block.DESC_BYTES * 3, block.pack_descriptor(plain))
        shown.write_reg(ue_reg(0x14), 4)
        completion = shown.run(cycle=100)[0]
        self.assertEqual(word1(completion)[0] >> 4 & 3, 0)
        self.assertEqual(shown.read_reg(0x88)[0], 0)


if __name__ == "__main__":
    unittest.main()
